#!/usr/bin/env python3
"""Twin slicer SNR of a back-to-back link test for the RTL comparison."""
import argparse
import json
import os
import sys
import time

for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import numpy as np  # noqa: E402

from alphard_model.channel import Case  # noqa: E402
from alphard_model.link import Schedule  # noqa: E402
from alphard_model.timedlink import SLAVE_START_FS, TimedLink  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="long_100m")
    parser.add_argument("--ppm", type=float, default=200.0, help="slave offset, as +ppb_slave of the testbench")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "model", "twin_snr.json"))
    args = parser.parse_args()

    # Start both clocks where the testbench starts them
    case = Case(os.path.join(ROOT, "dv", "tests", "cases", args.case))
    link = TimedLink([case], [(0, int(round(args.ppm * 1000)), SLAVE_START_FS)], Schedule(), exact=True,
                     data_clocks=(1 << 15) + 2048, seed=args.seed)
    print(f"twin_snr: {args.case} at {args.ppm:+.0f} ppm, {link.clocks} clocks", flush=True)
    started = time.time()
    entry = link.timed_results(link.run())[0]

    # Report where each pair's largest FFE tap sits, against the cursor of the preset
    slave = link._rows(1)[0]
    for name, (_, _, coef) in link.phase_at.items():
        entry[f"slave largest tap at {name}"] = np.argmax(np.abs(coef[0]), axis=1).tolist()
    final = link.slice.ffe.coef
    entry["slave largest tap in link"] = np.argmax(np.abs(final[slave]), axis=1).tolist()
    entry["master largest tap in link"] = np.argmax(np.abs(final[link._rows(0)[0]]), axis=1).tolist()
    print("twin_snr: " + ", ".join(f"{key} {value}" for key, value in entry.items()))
    snr = entry["snr_master"] + entry["snr_slave"]
    os.makedirs(os.path.dirname(os.path.abspath(args.out)), exist_ok=True)
    with open(args.out, "w") as handle:
        json.dump(dict(entry, seconds=time.time() - started), handle, indent=1)
    if not entry["linked"]:
        print("FAIL: the twin did not link, so it gives no SNR figures")
        return 1
    print("twin_snr: +twin_snr=" + ",".join(f"{value:.1f}" for value in snr))
    print("PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
