#!/usr/bin/env python3
"""Unit layouts and their sign-off checks"""
import argparse
import concurrent.futures
import os
import re
import shutil
import subprocess
import sys
import threading
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
CONFIG = ROOT / "syn" / "pnr" / "config.mk"
SIGNOFF = ROOT / "syn" / "pnr" / "signoff.tcl"
SDC = ROOT / "syn" / "alp.sdc"

# Units of build G
UNITS_G = ["alp_next", "alp_ec", "alp_ffe", "alp_dfe", "alp_regs", "alp_diag", "alp_tx",
           "alp_timing", "alp_seq", "alp_afe_ctl", "alp_deskew", "alp_coef_ctl"]
# Units that build T changes through their BUILD_T parameter
UNITS_T = ["alp_dfe", "alp_regs", "alp_tx", "alp_seq", "alp_afe_ctl", "alp_deskew"]

# Processor minutes of each layout's flow as last measured (doc/layout.rst, Results); they
# set only the order in which the layouts start, longest first, so that the long ones do not
# start last and run on alone
MINUTES = {"alp_next_g": 263, "alp_tx_t": 251, "alp_ec_g": 238, "alp_regs_g": 159,
           "alp_ffe_g": 147, "alp_tx_g": 140, "alp_regs_t": 127, "alp_dfe_g": 103,
           "alp_dfe_t": 71, "alp_seq_g": 70, "alp_diag_g": 64, "alp_seq_t": 54,
           "alp_timing_g": 48, "alp_afe_ctl_t": 39, "alp_deskew_g": 38, "alp_deskew_t": 36,
           "alp_afe_ctl_g": 34, "alp_coef_ctl_g": 6}

SLACKS = [f"{check}_slack_{corner}" for corner in ("slow", "fast") for check in ("setup", "hold")]
COUNTS = ["unrouted_nets", "partial_nets", "grid_faults_VDD", "grid_faults_VSS",
          "slew_violations", "cap_violations", "antenna_nets"]
SIGNOFF_LINE = re.compile(r"signoff: (\S+)(?: (.*))?")
# Separate minimum and maximum delays on every port but the clock
PORT_DELAYS = [re.compile(r"set_input_delay\s+-max\s.*\[all_inputs -no_clocks\]"),
               re.compile(r"set_input_delay\s+-min\s.*\[all_inputs -no_clocks\]"),
               re.compile(r"set_output_delay\s+-max\s.*\[all_outputs\]"),
               re.compile(r"set_output_delay\s+-min\s.*\[all_outputs\]")]

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def run_logged(command, log, env, cwd):
    """Run a command with its output in a log; return its exit code."""
    with open(log, "w") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, env=env,
                              cwd=cwd).returncode


def parse_signoff(text):
    """Map each sign-off key to its value text, and collect the lines of check_setup."""
    values = {}
    setup_lines = []
    inside = False
    for line in text.splitlines():
        if line.startswith("signoff: check_setup begin"):
            inside = True
            continue
        if line.startswith("signoff: check_setup end"):
            inside = False
            values["check_setup"] = "done"
            continue
        if inside:
            if line.strip():
                setup_lines.append(line.strip())
            continue
        match = SIGNOFF_LINE.match(line)
        if match and match[1] not in ("unrouted", "check_setup"):
            values[match[1]] = (match[2] or "").strip()
    return values, setup_lines


def count_drc(report):
    """Violations in the router's DRC report, or None where it is missing."""
    if not report.exists():
        return None
    return sum(1 for line in report.read_text().splitlines() if line.startswith("violation type"))


def judge(values, setup_lines, drc):
    """List every check that failed or could not be read."""
    misses = []
    if values.get("done") is None:
        misses.append("sign-off script did not finish")
    if values.get("check_setup") != "done":
        misses.append("check_setup not reported")
    for line in setup_lines:
        misses.append(f"check_setup: {line}")
    if drc is None:
        misses.append("router DRC report missing")
    elif drc:
        misses.append(f"{drc} router DRC violations")
    for key in SLACKS:
        field = values.get(key, "").split()
        try:
            slack = float(field[0])
        except (IndexError, ValueError):
            misses.append(f"{key} not reported ({values.get(key, 'missing')})")
            continue
        if slack < 0:
            misses.append(f"{key} {slack:+.3f} ns at {field[1] if len(field) > 1 else '?'}")
    for key in COUNTS:
        try:
            count = int(values[key])
        except (KeyError, ValueError):
            misses.append(f"{key} not reported")
            continue
        if count:
            misses.append(f"{key} {count}")
    try:
        if int(values["signal_nets"]) == 0:
            misses.append("no signal nets")
    except (KeyError, ValueError):
        misses.append("signal_nets not reported")
    return misses


def lay_out(unit, build, args, flow_home):
    """Run the flow and the sign-off checks of one unit; return its result row."""
    # Start from an empty work folder unless asked to reuse it
    name = f"{unit}_{build}"
    work = ROOT / args.build_dir / name
    if work.exists() and not (args.keep or args.check_only):
        shutil.rmtree(work)
    work.mkdir(parents=True, exist_ok=True)
    results = work / "results" / "ihp-sg13g2" / name / "base"
    reports = work / "reports" / "ihp-sg13g2" / name / "base"

    # Give the flow the system's Python, whose packages its scripts import, not the project's venv
    env = dict(os.environ)
    venv = env.pop("VIRTUAL_ENV", None)
    if venv:
        env["PATH"] = os.pathsep.join(entry for entry in env["PATH"].split(os.pathsep)
                                      if Path(entry) != Path(venv) / "bin")
    env.update({
        "ALP_UNIT": unit,
        "ALP_BUILD": build,
        "ALP_ROOT": str(ROOT),
        "FLOW_HOME": flow_home,
        "TMPDIR": "/tmp",
    })
    # Run the flow from Verilog to GDS
    command = ["make", "-f", f"{flow_home}/Makefile", f"DESIGN_CONFIG={CONFIG}",
               f"WORK_HOME={work}", f"NUM_CORES={args.cores}"]
    if build == "t":
        command.append("VERILOG_TOP_PARAMS=BUILD_T 1")

    # Keep the log of the first run where the work folder is reused
    log = work / ("flow_check.log" if args.keep and (work / "flow.log").exists() else "flow.log")
    start = time.time()
    if args.check_only:
        log = work / "flow.log"
        code = 0 if (results / "6_final.odb").exists() else 1
        say(f"pnr: {name}: checking the finished layout")
    else:
        say(f"pnr: {name}: flow started, {args.cores} threads, log {log}")
        code = run_logged(command, log, env, work)
    minutes = (time.time() - start) / 60.0
    text = log.read_text(errors="replace") if log.exists() else ""
    # Take the run time from the flow's table of step times, which covers a reused folder too.
    # Its last row gives the total seconds and the peak memory; the router's congestion table
    # has a row named Total too, with more columns.
    in_table = False
    for line in text.splitlines():
        if re.match(r"Log\s+Elapsed", line):
            in_table = True
            continue
        match = re.fullmatch(r"Total\s+([0-9]+)\s+[0-9]+\s*", line)
        if in_table and match:
            minutes = int(match[1]) / 60.0
    row = {"name": name, "minutes": minutes, "values": {}, "misses": []}
    if code != 0:
        stage = "unknown stage"
        for line in text.splitlines():
            if line.startswith("Running "):
                stage = line.split()[-1]
        if args.check_only:
            row["misses"].append(f"no finished layout, last step {stage}")
        else:
            row["misses"].append(f"flow failed in {stage} (exit {code})")
        say(f"pnr: {name}: {row['misses'][-1]} after {minutes:.1f} min")
        return row

    # Run the sign-off checks on the final database and judge their report
    env["ALP_RESULTS"] = str(results)
    env["ALP_SDC"] = str(SDC)
    code = run_logged(["openroad", "-no_init", "-exit", str(SIGNOFF)], work / "signoff.log",
                      env, work)
    text = (work / "signoff.log").read_text(errors="replace")
    values, setup_lines = parse_signoff(text)
    if code != 0:
        row["misses"].append(f"sign-off script exit {code}")
    row["values"] = values
    row["misses"] += judge(values, setup_lines, count_drc(reports / "5_route_drc.rpt"))
    verdict = "met" if not row["misses"] else "MISSED: " + "; ".join(row["misses"])
    say(f"pnr: {name}: {minutes:.1f} min, {verdict}")
    return row


def slack_text(values, key):
    field = values.get(key, "").split()
    return f"{float(field[0]):+.3f}" if field and re.fullmatch(r"-?[0-9.]+", field[0]) else "-"


def main():
    parser = argparse.ArgumentParser(
        description="Lay out every unit of both builds through OpenROAD-flow-scripts and run "
                    "the sign-off checks of syn/pnr/signoff.tcl on each.")
    parser.add_argument("--jobs", type=int, default=4, help="layouts at once")
    parser.add_argument("--cores", type=int, default=0,
                        help="threads per layout (default: twice the machine's cores over the jobs)")
    parser.add_argument("--units", nargs="*", help="lay out only these units")
    parser.add_argument("--builds", nargs="*", default=["g", "t"], help="builds to lay out")
    parser.add_argument("--build-dir", default="build/pnr", help="work folder under the root")
    parser.add_argument("--keep", action="store_true", help="reuse earlier work folders")
    parser.add_argument("--check-only", action="store_true",
                        help="run only the sign-off checks on finished layouts")
    args = parser.parse_args()

    # Check the tools and the port delays of the constraints
    flow_home = os.environ.get("FLOW_HOME", "/opt/orfs/flow")
    if not flow_home or not Path(flow_home, "Makefile").exists():
        sys.exit(f"pnr: OpenROAD-flow-scripts not found in {flow_home}: set FLOW_HOME to its flow folder")
    if shutil.which("openroad") is None:
        sys.exit("pnr: openroad not found on the path")
    sdc = "\n".join(line.split("#")[0] for line in SDC.read_text().splitlines())
    for pattern in PORT_DELAYS:
        if not pattern.search(sdc):
            sys.exit(f"pnr: {SDC.relative_to(ROOT)} lacks a port delay of the form {pattern.pattern}")
    if args.cores <= 0:
        # Many steps of the flow run on one thread, so each layout gets twice its share of the
        # cores and the machine stays busy while the last layouts run
        args.cores = max(1, 2 * (os.cpu_count() or 2) // args.jobs)

    # List the layouts
    runs = [(unit, "g") for unit in UNITS_G if "g" in args.builds]
    runs += [(unit, "t") for unit in UNITS_T if "t" in args.builds]
    if args.units:
        unknown = set(args.units) - set(UNITS_G)
        if unknown:
            sys.exit(f"pnr: unknown units: {' '.join(sorted(unknown))}")
        runs = [run for run in runs if run[0] in args.units]
    if not runs:
        sys.exit("pnr: nothing to lay out")

    # Run the layouts, longest first
    runs.sort(key=lambda run: -MINUTES.get(f"{run[0]}_{run[1]}", 0))
    say(f"pnr: {len(runs)} layouts, {args.jobs} at once, {args.cores} threads each")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(lambda run: lay_out(run[0], run[1], args, flow_home), runs))

    # Write the summary table
    lines = [f"{'layout':<18} {'cells':>7} {'area um^2':>10} "
             f"{'setup slow':>10} {'hold slow':>10} {'setup fast':>10} {'hold fast':>10} "
             f"{'flop slow':>10} {'min':>6}  result"]
    for row in rows:
        values = row["values"]
        lines.append(
            f"{row['name']:<18} {values.get('cells', '-'):>7} {values.get('cell_area', '-'):>10} "
            f"{slack_text(values, 'setup_slack_slow'):>10} {slack_text(values, 'hold_slack_slow'):>10} "
            f"{slack_text(values, 'setup_slack_fast'):>10} {slack_text(values, 'hold_slack_fast'):>10} "
            f"{slack_text(values, 'flop_setup_slack_slow'):>10} {row['minutes']:>6.1f}  {'met' if not row['misses'] else 'missed'}")
        for miss in row["misses"]:
            lines.append(f"{'':<18}   {miss}")
    summary = "\n".join(lines)
    (ROOT / args.build_dir / "summary.txt").write_text(summary + "\n")
    say("pnr: summary (also in " + str(Path(args.build_dir) / "summary.txt") + ")")
    say(summary)

    # Fail on any layout that missed a check
    failed = [row["name"] for row in rows if row["misses"]]
    if failed:
        say(f"pnr: {len(failed)} of {len(rows)} layouts missed: {' '.join(failed)}")
        sys.exit(1)
    say(f"pnr: all {len(rows)} layouts met every check")


if __name__ == "__main__":
    main()
