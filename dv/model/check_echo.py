#!/usr/bin/env python3
"""Echo target check on the 100 m-class channel."""
import os
import sys
from multiprocessing import Pool

# Keep NumPy on one thread, the arrays are too small to gain from more
for variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(variable, "1")

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from alphard_model.channel import Case  # noqa: E402
from alphard_model.link import Link, Schedule  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
CASE = os.path.join(ROOT, "dv", "tests", "cases", "long_100m")
TARGET_DB = 45.0
# Shorten W1 and W2 so the master's W3 starts early; W3 keeps its 2^18 symbols
SHORT = dict(t_w1=1 << 13, t_w2=1 << 12)


def job(exact):
    label = "twin" if exact else "fixed point"
    schedule = Schedule(**SHORT)
    link = Link([Case(CASE)], schedule, exact=exact, progress=1 << 15)
    print(f"check_echo: {label}, master W3 of {2 * schedule.t_w3} symbols on long_100m", flush=True)
    link.run(until=link.timeline.m_w4)
    figures = link.echo_figure("master W3 end")[:4]
    return label, figures.tolist()


def main():
    with Pool(2) as pool:
        results = pool.map(job, (False, True))
    failures = 0
    for label, figures in results:
        for pair, figure in enumerate(figures):
            met = figure >= TARGET_DB
            failures += not met
            print(f"check_echo: {label}, pair {'ABCD'[pair]}: {figure:.1f} dB, target {TARGET_DB:.0f} dB: "
                  f"{'met' if met else 'MISSED'}")
    print("PASS" if failures == 0 else f"FAIL: {failures} of the figures miss the echo target")
    return 0 if failures == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
