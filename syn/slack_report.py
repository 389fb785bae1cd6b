#!/usr/bin/env python3
"""Worst setup slack from an OpenSTA log of syn/sta_top.tcl; fails on negative slack or no figure."""
import re
import sys


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: slack_report.py STA_LOG")
    text = open(sys.argv[1]).read()
    match = re.findall(r"^worst slack (?:max )?(-?[0-9.]+)", text, re.MULTILINE)
    if not match:
        print(f"sta: no worst slack found in {sys.argv[1]}")
        sys.exit(1)
    slack = float(match[-1])
    print(f"sta: worst setup slack {slack:.3f} ns")
    if slack < 0:
        print("sta: negative setup slack")
        sys.exit(1)


if __name__ == "__main__":
    main()
