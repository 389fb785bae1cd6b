"""Channel case reader."""
import os

import numpy as np

OSR = 128


def read_meta(folder):
    meta = {}
    with open(os.path.join(folder, "meta.txt")) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line:
                continue
            if " = " not in line:
                raise ValueError(f"{folder}/meta.txt:{number}: unparsed line: {line}")
            key, value = line.split(" = ", 1)
            meta[key] = value
    return meta


class Case:
    """Pulse responses of one case, in ADC LSB per DAC LSB at PGA gain 1.0."""

    def __init__(self, folder):
        self.folder = folder
        self.meta = read_meta(folder)
        self.name = self.meta["case"]
        self.scale = float(1 << int(self.meta["scale_log2"]))
        self.noise_rms = int(self.meta["noise_rms_q16"]) / self.scale
        self.paths = {}
        for key in self.meta:
            if key.endswith("_len"):
                path = key[:-4]
                samples = np.loadtxt(os.path.join(folder, path + ".txt"), dtype=np.int64, ndmin=1)
                if samples.size != int(self.meta[key]):
                    raise ValueError(f"{folder}/{path}.txt has {samples.size} lines, meta says {self.meta[key]}")
                self.paths[path] = (int(self.meta[path + "_start"]), samples)

    def response(self, path):
        """Return the response from step 0 as floats."""
        start, samples = self.paths[path]
        return np.concatenate([np.zeros(start), samples / self.scale])

    def symbol_response(self, path, phase, length=None):
        """Return the response sampled once per symbol at the given step offset, 0 to 127."""
        taps = self.response(path)[phase::OSR]
        if length is None:
            return taps
        taps = taps[:length]
        return np.pad(taps, (0, length - taps.size))

    def best_phase(self, path):
        """Sampling phase with the largest symbol-spaced energy."""
        full = self.response(path)
        return int(np.argmax([np.sum(full[phase::OSR] ** 2) for phase in range(OSR)]))
