#!/usr/bin/env python3
"""Worst setup slack and reset-path slack from an OpenSTA log of syn/sta_top.tcl."""
import re
import sys

RESETS = ("core_rst_n", "apb_rst_n")
TARGETS = ("flops", "outputs", "every")
DELAYS = ("max", "min")
NAMES = {"flops": "flop data pins", "outputs": "output ports", "every": "every endpoint"}
CHECKS = {"max": "setup", "min": "hold"}
RESET_LINE = re.compile(r"reset slack (max|min) (\S+) (\S+) (?:(-?[0-9]+\.[0-9]+) (\S+)|(none|untimed))")


def read_resets(text):
    """Map (delay, reset, target) to (slack, endpoint), or to a word for no path; None on any bad line."""
    sections = {}
    good = True
    for line in text.splitlines():
        if not line.startswith("reset slack"):
            continue
        match = RESET_LINE.fullmatch(line.strip())
        if not match or match[1] not in DELAYS or match[2] not in RESETS or match[3] not in TARGETS:
            print(f"sta: unparsed reset line: {line}")
            good = False
            continue
        key = (match[1], match[2], match[3])
        if key in sections:
            print(f"sta: reset section given twice: {line}")
            good = False
            continue
        sections[key] = (float(match[4]), match[5]) if match[4] else match[6]
    return sections if good else None


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: slack_report.py STA_LOG")
    text = open(sys.argv[1]).read()
    failed = False

    # Worst setup slack over the flop data pins
    match = re.findall(r"^worst slack (?:max )?(-?[0-9.]+)", text, re.MULTILINE)
    if not match:
        print(f"sta: no worst slack found in {sys.argv[1]}")
        sys.exit(1)
    slack = float(match[-1])
    print(f"sta: worst setup slack {slack:.3f} ns")
    if slack < 0:
        print("sta: negative setup slack")
        failed = True

    # Reset paths, one section per reset, endpoint set and check
    sections = read_resets(text)
    if sections is None:
        sys.exit(1)
    for reset in RESETS:
        for target in TARGETS:
            for delay in DELAYS:
                key = (delay, reset, target)
                where = f"{reset} to {NAMES[target]}, {CHECKS[delay]}"
                if key not in sections:
                    print(f"sta: reset section missing: {where}")
                    failed = True
                    continue
                value = sections[key]
                if value == "none" and target == "outputs":
                    print(f"sta: reset {where}: no path")
                    continue
                if value == "none":
                    print(f"sta: reset {where}: no path found")
                    failed = True
                    continue
                if value == "untimed":
                    print(f"sta: reset {where}: paths without a constraint")
                    failed = True
                    continue
                print(f"sta: reset {where} slack {value[0]:.3f} ns at {value[1]}")
                if value[0] < 0:
                    print(f"sta: negative reset slack, {where}")
                    failed = True
    if failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
