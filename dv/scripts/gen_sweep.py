#!/usr/bin/env python3
"""Write the robustness sweep into the long list, or report the share of its runs that linked."""
import argparse
import os
import re
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
LONG_LIST = os.path.join(ROOT, "dv", "tests", "long.list")
TIMEOUTS = os.path.join(ROOT, "dv", "tests", "timeouts.txt")
KNOWN = os.path.join(ROOT, "dv", "tests", "known_failures.txt")
BEGIN = "# Robustness sweep, written by dv/scripts/gen_sweep.py"
END = "# End of the robustness sweep"
CHANNELS = ("short_5m", "long_100m", "long_100m_refl", "long_100m_rmax", "long_100m_inv")
OFFSETS_PPM = (0, 10, -10, 50, -50, 200, -200)
# Start of the slave's pair A in grid steps (1/128 symbol) after its best phase; 64 is half a symbol
PHASES = (0, 32, 64, 96)
FIRST_SEED = 200
TIMEOUT_SECONDS = 3600
LINK_LINE = re.compile(r"first link, link up (\d+) symbols after the master's first training symbol")
# The testbench's last line; a failed check also prints FAIL, so match the test's own end only
END_LINE = re.compile(r"^(PASS|FAIL): top_robust( with \d+ errors| watchdog expired after \d+ clocks)?$", re.MULTILINE)
TARGET_SYMBOLS = 1 << 20


def sweep_name(channel, ppm, phase):
    sign = "p" if ppm >= 0 else "m"
    return f"robust_{channel}_{sign}{abs(ppm)}_g{phase}"


def sweep_lines():
    # Start from the register reset values, whose cursor presets follow the channel
    lines, seed = [], FIRST_SEED
    for channel in CHANNELS:
        for ppm in OFFSETS_PPM:
            for phase in PHASES:
                name = sweep_name(channel, ppm, phase)
                lines.append(f"{name}: bash dv/tb/run.sh probe +test=top_robust +channel=dv/tests/cases/{channel} "
                             f"+verilator+seed+{seed} +seed={seed} +max_cycles=700000 "
                             f"+ppb_slave={ppm * 1000} +slave_start_grid={phase}")
                seed += 1
    return lines


def replace_block(path, lines):
    with open(path) as handle:
        text = handle.read().splitlines()
    # Replace the block where it stands, so that the lines after it keep their place
    block = [BEGIN] + lines + [END] if lines else []
    if BEGIN in text:
        start = text.index(BEGIN)
        stop = text.index(END, start)
        text = text[:start] + block + text[stop + 1:]
    else:
        text += block
    with open(path, "w") as handle:
        handle.write("\n".join(text) + "\n")


def write(known_reason):
    lines = sweep_lines()
    replace_block(LONG_LIST, lines)
    names = [line.split(":", 1)[0] for line in lines]
    replace_block(TIMEOUTS, [f"{name}: {TIMEOUT_SECONDS}" for name in names])
    print(f"gen_sweep: {len(lines)} runs written to {os.path.relpath(LONG_LIST, ROOT)}")

    # List every run as a known failure with one reason, or keep the reasons of the runs still swept
    if known_reason:
        known = [f"{name}: {known_reason}" for name in names]
    else:
        with open(KNOWN) as handle:
            listed = {line.split(":", 1)[0]: line for line in handle.read().splitlines()}
        known = [listed[name] for name in names if name in listed]
    replace_block(KNOWN, known)
    print(f"gen_sweep: {len(known)} runs listed in {os.path.relpath(KNOWN, ROOT)}")
    return 0


def run_outcome(path):
    """Return "linked", "failed", "incomplete" or "not run" for a run's log, and whether the test passed."""
    if not os.path.exists(path):
        return "not run", False
    with open(path, errors="replace") as handle:
        text = handle.read()
    found = LINK_LINE.search(text)
    ended = END_LINE.search(text)
    if found is not None and int(found.group(1)) <= TARGET_SYMBOLS:
        return "linked", ended is not None and ended.group(1) == "PASS"
    return ("failed" if ended else "incomplete"), False


def report(log_dir, update_known):
    # Count a run as linked only when its log gives a link-up within the target
    rows = {}
    outcomes = {}
    for line in sweep_lines():
        name = line.split(":", 1)[0]
        channel, offset = name[len("robust_"):].rsplit("_", 2)[:2]
        outcome, passed = run_outcome(os.path.join(log_dir, name + ".log"))
        outcomes[name] = (outcome, passed)
        row = rows.setdefault((channel, offset), {"linked": 0, "failed": 0, "incomplete": 0, "not run": 0})
        row[outcome] += 1

    # Print the share per channel and offset in sweep order
    for channel in CHANNELS:
        for ppm in OFFSETS_PPM:
            offset = ("p" if ppm >= 0 else "m") + str(abs(ppm))
            row = rows[(channel, offset)]
            ran = row["linked"] + row["failed"] + row["incomplete"]
            print(f"gen_sweep: {channel} {offset}: {row['linked']} of {ran} linked within 2^20 symbols, "
                  f"{row['incomplete']} without an end, {row['not run']} not run")
    for name, (outcome, passed) in outcomes.items():
        if outcome in ("failed", "incomplete") or (outcome == "linked" and not passed):
            print(f"gen_sweep: {name}: {outcome}{', test failed after the link' if outcome == 'linked' else ''}")
    totals = {key: sum(row[key] for row in rows.values()) for key in ("linked", "failed", "incomplete", "not run")}
    ran = totals["linked"] + totals["failed"] + totals["incomplete"]
    print(f"gen_sweep: {totals['linked']} of {ran} runs linked, {totals['incomplete']} logs without an end, "
          f"{totals['not run']} runs have no log in {log_dir}")

    # Take the runs whose test passed out of the known failures, and keep every other line as it is
    if update_known:
        with open(KNOWN) as handle:
            text = handle.read().splitlines()
        kept = [line for line in text if not outcomes.get(line.split(":", 1)[0], ("", False))[1]]
        with open(KNOWN, "w") as handle:
            handle.write("\n".join(kept) + "\n")
        print(f"gen_sweep: {len(text) - len(kept)} passing runs taken out of {os.path.relpath(KNOWN, ROOT)}")
    if ran == 0:
        print("FAIL: no sweep log found")
        return 1
    return 0 if totals["linked"] == len(outcomes) else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--report", metavar="LOG_DIR", help="report the share linked from a run's log folder")
    parser.add_argument("--known-reason", help="list every run in known_failures.txt with this reason")
    parser.add_argument("--update-known", action="store_true",
                        help="with --report, take the runs whose test passed out of known_failures.txt")
    args = parser.parse_args()
    if args.report:
        return report(args.report, args.update_known)
    return write(args.known_reason)


if __name__ == "__main__":
    sys.exit(main())
