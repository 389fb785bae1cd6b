#!/usr/bin/env python3
"""Area per unit from a Yosys stat report of syn/synth.tcl."""
import re
import sys
from collections import defaultdict

UNIT_INSTANCES = {
    "u_tx": "alp_tx", "u_timing": "alp_timing", "u_deskew": "alp_deskew",
    "u_diag": "alp_diag", "u_seq": "alp_seq", "u_coef_ctl": "alp_coef_ctl",
    "u_regs": "alp_regs", "u_afe_ctl": "alp_afe_ctl", "u_ec": "alp_ec",
    "u_next": "alp_next", "u_ffe": "alp_ffe", "u_dfe": "alp_dfe",
}


def unit_of(path):
    parts = path.split(".")
    for part in parts[1:]:
        if part in UNIT_INSTANCES:
            return UNIT_INSTANCES[part]
    if len(parts) > 1 and "u_slice" in parts:
        return "alp_pair_slice (own logic)"
    return parts[0] + " (own logic)"


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: area_report.py YOSYS_LOG")
    text = open(sys.argv[1]).read()
    own = re.findall(r"Chip area for module '\\([^']+)': ([0-9.]+)", text)
    top = re.findall(r"Chip area for top module '\\([^']+)': ([0-9.]+)", text)
    if not own or not top:
        print(f"area: no stat section found in {sys.argv[1]}")
        sys.exit(1)
    top_name, top_area = top[-1][0], float(top[-1][1])
    units = defaultdict(float)
    for name, area in own:
        path = name.split("$", 1)[1] if "$" in name else name
        units[unit_of(path)] += float(area)
    print(f"area: {top_name} total {top_area / 1e6:.4f} mm^2")
    for unit, area in sorted(units.items(), key=lambda item: -item[1]):
        print(f"area:   {unit:<32} {area / 1e6:.4f} mm^2")
    if abs(sum(units.values()) - top_area) > 0.01 * top_area:
        print(f"area: unit areas add up to {sum(units.values()) / 1e6:.4f} mm^2, not the total")
        sys.exit(1)


if __name__ == "__main__":
    main()
