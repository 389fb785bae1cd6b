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


# Testbench clock constants, in femtoseconds
CLOCK_FS = 16000000
GRID_FS = 62500
PPB_SCALE = 1000000000
# Edges from a symbol's choice to its DAC instant, and from a sampling edge to the ADC port
DAC_EDGES = 3
ADC_EDGES = 2
UNPLACED = 1 << 60


def grid_of(time_fs):
    return (time_fs + GRID_FS // 2) // GRID_FS


def truncate_divide(value, divisor):
    """Integer division that rounds toward zero, as SystemVerilog divides."""
    return np.sign(value) * (np.abs(value) // divisor)


class EndClock:
    """Clock edges of one end per batch row, as the testbench AFE model makes them.

    Each clock's free-running period follows the end's offset in ppb, and in slave mode every step of the
    pair A code lengthens (forward) or shortens (backward) that clock by period / 256.
    """

    def __init__(self, batch, clocks, start_fs, ppb, master):
        self.batch = batch
        self.master = master
        self.ppb = np.broadcast_to(np.asarray(ppb, dtype=np.int64), (batch,)).copy()
        size = clocks + 8
        self.edge = np.zeros((batch, size), dtype=np.int64)
        self.period = np.zeros((batch, size), dtype=np.int64)
        # Periods of the testbench's ppb remainder, which keeps the sign of the offset
        total = np.arange(size + 1, dtype=np.int64)[None, :] * (CLOCK_FS * self.ppb)[:, None]
        self.period[:] = CLOCK_FS - np.diff(truncate_divide(total, PPB_SCALE), axis=1)
        self.edge[:, 0] = start_fs
        if master:
            self.edge[:, 1:] = start_fs + np.cumsum(self.period[:, :-1], axis=1)
        else:
            self.edge[:, 1] = self.edge[:, 0] + self.period[:, 0]
        self.known = 1 if not master else size - 1
        self.previous_code = np.zeros(batch, dtype=np.int64)

    def steer(self, code):
        """Take the pair A code on the port in clock c and place edge c + 2."""
        step = (np.asarray(code, dtype=np.int64) - self.previous_code) % 128
        step = np.where(step >= 64, step - 128, step)
        self.previous_code = np.asarray(code, dtype=np.int64).copy()
        e = self.known
        self.edge[:, e + 1] = self.edge[:, e] + self.period[:, e] + step * (self.period[:, e] // 256)
        self.known = e + 1

    def dac_instants(self, edge):
        """Grid instants of the two DAC symbols converted at an edge: (batch, 2)."""
        base = self.edge[:, edge][:, None] + np.arange(2)[None, :] * (self.period[:, edge] // 2)[:, None]
        return grid_of(base)

    def adc_instants(self, edge, codes):
        """Grid instants of the samples taken at an edge, codes (batch, pairs) read at that edge."""
        half = (self.period[:, edge] // 2)[:, None, None]
        offset = (np.asarray(codes, dtype=np.int64) * self.period[:, edge][:, None])[:, :, None] // 256
        return grid_of(self.edge[:, edge][:, None, None] + np.arange(2)[None, None, :] * half + offset)


class GridChannel:
    """Sums every path into the ADC samples of both ends on the 1/128-symbol grid, like the testbench channel.

    The DAC codes of every pair are given for the whole run; their grid instants are filled in as the clock
    models place the edges. Instance i uses case cases[i].
    """

    def __init__(self, cases, instance_case, dac, clocks, pairs=4):
        self.pairs = pairs
        self.instance_case = np.asarray(instance_case)
        self.instances = self.instance_case.size
        # DAC codes (ends, pairs, symbols), padded in front so a window never reaches a negative index
        self.pad = 512
        self.dac = np.concatenate([np.zeros(dac.shape[:2] + (self.pad,)), dac], axis=2)
        symbols = dac.shape[2] + self.pad
        self.instants = np.full((2, self.instances, symbols + 2 * DAC_EDGES + 8), UNPLACED, dtype=np.int64)
        self.instants[:, :, :self.pad] = -(1 << 40)

        # Own paths from step 0, and through paths from their first line
        own_len = max(c.paths[f"echo_{p}"][0] + c.paths[f"echo_{p}"][1].size for c in cases for p in range(pairs))
        next_len = max(c.paths[k][0] + c.paths[k][1].size for c in cases for k in c.paths if k.startswith("next_"))
        thr_len = max(c.paths[f"through_{p}"][1].size for c in cases for p in range(pairs))
        self.k_echo = own_len // 128 + 3
        self.k_next = next_len // 128 + 3
        self.k_thr = thr_len // 128 + 3
        self.echo = np.zeros((len(cases), pairs, own_len + 1))
        self.next = np.zeros((len(cases), pairs, pairs, next_len + 1))
        self.through = np.zeros((len(cases), pairs, thr_len + 1))
        self.thr_start = np.zeros((len(cases), pairs), dtype=np.int64)
        for index, case in enumerate(cases):
            for p in range(pairs):
                response = case.response(f"echo_{p}")
                self.echo[index, p, :response.size] = response
                start, samples = case.paths[f"through_{p}"]
                self.through[index, p, :samples.size] = samples / case.scale
                self.thr_start[index, p] = start
                for q in range(pairs):
                    if q != p:
                        response = case.response(f"next_{p}_{q}")
                        self.next[index, p, q, :response.size] = response
        self.noise = np.array([case.noise_rms for case in cases])
        # Count of the symbols sent up to each index, to skip the own paths of a silent end
        self.sent = np.concatenate([np.zeros((2, 1)), np.cumsum(np.any(self.dac != 0, axis=1), axis=1)], axis=1)
        self.far_pointer = np.full((2, self.instances, pairs), self.pad - 1, dtype=np.int64)
        self.late = np.zeros(self.instances, dtype=bool)

    def place(self, end, edge, instants):
        """Record the grid instants (instances, 2) of the DAC symbols converted at an edge."""
        symbol = 2 * (edge - DAC_EDGES) + self.pad
        if symbol >= 0:
            self.instants[end, :, symbol:symbol + 2] = instants

    @staticmethod
    def _gather(table, index):
        limit = table.shape[-1] - 1
        return np.where((index >= 0) & (index < limit), index, limit)

    def sample(self, end, edge, instants, rng=None):
        """Noise-free sums (instances, pairs, 2) at the grid instants (instances, pairs, 2) of an edge of one end."""
        n = self.instances
        case = self.instance_case
        pair_index = np.arange(self.pairs)
        total = np.zeros((n, self.pairs, 2))
        near = np.zeros((n, self.pairs, 2))

        # Own echo and NEXT from the own DAC instants up to this edge
        newest = 2 * (edge - DAC_EDGES) + 1 + self.pad
        longest = max(self.k_echo, self.k_next)
        silent = self.sent[end, max(newest + 1, 0)] == self.sent[end, max(newest + 1 - longest, 0)]
        for name, length, table in (("echo", self.k_echo, self.echo), ("next", self.k_next, self.next)):
            if silent:
                break
            window = np.arange(newest, newest - length, -1)
            window = window[window >= 0]
            times = self.instants[end][:, window]
            codes = self.dac[end][:, window]
            offset = instants[:, :, :, None] - times[:, None, None, :]
            if name == "echo":
                flat = table[case[:, None], pair_index[None, :]]
                index = self._gather(flat, offset)
                values = np.take_along_axis(flat[:, :, None, :], index, axis=3)
                near += np.einsum("npsk,pk->nps", values, codes)
            else:
                for q in range(self.pairs):
                    flat = table[case[:, None], pair_index[None, :], q]
                    index = self._gather(flat, offset)
                    values = np.take_along_axis(flat[:, :, None, :], index, axis=3)
                    near += np.einsum("npsk,k->nps", values, codes[q])
        total += near

        # Far end's through path from its DAC instants, found by a pointer that follows the sample instants
        far = 1 - end
        start = self.thr_start[case]
        latest = instants[:, :, 1] - start
        pointer = self.far_pointer[end]
        times = self.instants[far]
        rows = np.arange(n)[:, None]
        while True:
            ahead = times[rows, pointer + 1] <= latest
            if not ahead.any():
                break
            pointer = pointer + ahead
        # A far end whose next symbol is not placed yet has run ahead of this end by more than the margin
        self.late |= np.any(times[rows, pointer + 1] == UNPLACED, axis=1)
        self.far_pointer[end] = pointer
        window = pointer[:, :, None] - np.arange(self.k_thr)[None, None, :]
        window = np.maximum(window, 0)
        times_w = times[rows[:, :, None], window]
        codes_w = self.dac[far][pair_index[None, :, None], window]
        offset = instants[:, :, :, None] - times_w[:, :, None, :] - start[:, :, None, None]
        flat = self.through[case]
        index = self._gather(flat, offset)
        values = np.take_along_axis(flat[:, :, None, :], index, axis=3)
        total += np.einsum("npsk,npk->nps", values, codes_w)
        if rng is not None:
            total = total + rng.normal(0.0, 1.0, total.shape) * self.noise[case][:, None, None]
        return total, near
