#!/usr/bin/env python3
"""Area per unit from a Yosys stat report of syn/synth.tcl, against the area budget."""
import argparse
import re
import sys
from collections import defaultdict

UNIT_INSTANCES = {
    "u_tx": "alp_tx", "u_timing": "alp_timing", "u_deskew": "alp_deskew",
    "u_diag": "alp_diag", "u_seq": "alp_seq", "u_coef_ctl": "alp_coef_ctl",
    "u_regs": "alp_regs", "u_afe_ctl": "alp_afe_ctl", "u_ec": "alp_ec",
    "u_next": "alp_next", "u_ffe": "alp_ffe", "u_dfe": "alp_dfe",
}

# Budget per unit over all its instances, in mm^2 (architecture, Area budget)
BUDGET_GROUPS = [
    ("alp_ec", ["alp_ec"], 1.05),
    ("alp_next", ["alp_next"], 1.10),
    ("alp_ffe", ["alp_ffe"], 0.60),
    ("alp_dfe", ["alp_dfe"], 0.20),
    ("alp_afe_ctl", ["alp_afe_ctl"], 0.08),
    ("control and registers", ["alp_tx", "alp_timing", "alp_deskew", "alp_seq", "alp_diag",
                               "alp_regs", "alp_coef_ctl", "alp_pair_slice (own logic)",
                               "alp_top (own logic)"], 0.42),
]
TARGET_MM2 = 3.5


def unit_of(path):
    parts = path.split(".")
    for part in parts[1:]:
        if part in UNIT_INSTANCES:
            return UNIT_INSTANCES[part]
    if len(parts) > 1 and "u_slice" in parts:
        return "alp_pair_slice (own logic)"
    return parts[0] + " (own logic)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--budget", action="store_true", help="compare a full build with the budget")
    args = parser.parse_args()
    text = open(args.log).read()
    own = re.findall(r"Chip area for module '\\([^']+)': ([0-9.]+)", text)
    top = re.findall(r"Chip area for top module '\\([^']+)': ([0-9.]+)", text)
    if not own or not top:
        print(f"area: no stat section found in {args.log}")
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
    if not args.budget:
        return
    print(f"area: {'unit':<24} {'measured':>10} {'budget':>10}")
    counted = set()
    for label, members, budget in BUDGET_GROUPS:
        area = sum(units.get(member, 0.0) for member in members) / 1e6
        counted.update(members)
        state = "over" if area > budget else "within"
        print(f"area: {label:<24} {area:>8.4f} mm^2 {budget:>6.2f} mm^2  {state}")
    missing = [unit for unit in units if unit not in counted]
    if missing:
        print(f"area: units outside every budget line: {', '.join(missing)}")
        sys.exit(1)
    state = "met" if top_area / 1e6 <= TARGET_MM2 else "missed"
    print(f"area: total {top_area / 1e6:.4f} mm^2 against the target of {TARGET_MM2} mm^2: {state}")


if __name__ == "__main__":
    main()
