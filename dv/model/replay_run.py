#!/usr/bin/env python3
"""Run a top-level test with its probe log, and replay the log through the reference model while it is written."""
import argparse
import os
import re
import select
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import replay_top  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))


def run_simulation(log_path, plusargs, testbench, replay):
    """Run the probe testbench and call replay(beside) once it writes its log, with beside() taking the rest of
    its output. Return the failure that stops the replay, or None, the test's verdict and what replay returned.
    """
    command = ["bash", "dv/tb/run.sh", testbench, f"+probe={log_path}"] + plusargs
    print(f"replay run: {' '.join(command)}", flush=True)
    lines = []
    result = None
    partial = [b""]

    def take(data):
        sys.stdout.write(data.decode(errors="replace"))
        sys.stdout.flush()
        text = partial[0] + data
        *whole, partial[0] = text.split(b"\n")
        lines.extend(line.decode(errors="replace") for line in whole)

    with subprocess.Popen(command, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, bufsize=0) as process:
        output = process.stdout.fileno()

        def beside():
            while True:
                data = os.read(output, 65536)
                if not data:
                    break
                take(data)

        # Start the replay as soon as the log exists, because it keeps up with the testbench while it runs. The
        # simulator's output comes in blocks, so the log is looked for between reads.
        path = os.path.join(ROOT, log_path)
        while True:
            if os.path.exists(path):
                print("replay run: the log is open, the replay starts beside the testbench", flush=True)
                result = replay(beside)
                break
            ready, _, _ = select.select([output], [], [], 0.5)
            if ready:
                data = os.read(output, 65536)
                if not data:
                    break
                take(data)
        beside()
    if partial[0]:
        lines.append(partial[0].decode(errors="replace"))
    text = "\n".join(lines)

    # Stop on a build failure, a crash, an assertion or a run that never reached its verdict
    build = re.search(r"FAIL: testbench \S+ does not \w+", text)
    if build:
        return build.group(0), None, result
    crash = re.search(r"FAIL: simulator exited with status \d+", text)
    if crash:
        return crash.group(0), None, result
    errors = [line for line in lines if "%Error" in line]
    if errors:
        return f"{len(errors)} assertion or simulator errors, the first: {errors[0]}", None, result
    verdict = next((line for line in reversed(lines)
                    if re.match(r"^(PASS|FAIL: \S+ with \d+ errors|FAIL: \S+ watchdog expired)", line)), None)
    if verdict is None:
        return "the simulation ended without the test's verdict", None, result
    return None, verdict, result


def main():
    parser = argparse.ArgumentParser(usage="%(prog)s LOG [replay options] -- PLUSARGS...")
    parser.add_argument("log", help="probe log to write and replay, relative to the repository root")
    parser.add_argument("--end", type=int, action="append", default=None, help="replay this end only (repeatable)")
    parser.add_argument("--testbench", default="probe", choices=("probe", "probe_t"),
                        help="probe build of build G or of build T")
    parser.add_argument("--skip", action="append", default=[], choices=replay_top.UNITS,
                        help="leave one unit output out of the comparison (repeatable)")
    parser.add_argument("--jobs", type=int, default=10,
                        help="replay processes; with more than the number of ends, each end's unit groups run apart")
    parser.add_argument("--readbacks", type=int, default=0,
                        help="banks read back by the test that every replayed end must compare with the model")
    argv = sys.argv[1:]
    if "--" not in argv:
        parser.error("give the plusargs of the test after --")
    split = argv.index("--")
    args = parser.parse_args(argv[:split])
    plusargs = argv[split + 1:]

    # Remove the log of an earlier run, so that a run that writes none cannot pass on it
    log_path = os.path.join(ROOT, args.log)
    os.makedirs(os.path.dirname(log_path), exist_ok=True)
    if os.path.exists(log_path):
        os.remove(log_path)

    def replay(beside):
        try:
            return replay_top.replay_log(log_path, skip=args.skip, ends=args.end, jobs=args.jobs, follow=True,
                                         beside=beside, readbacks=args.readbacks)
        except (replay_top.ProbeError, OSError, KeyError, ValueError) as error:
            return error

    failure, verdict, cases = run_simulation(args.log, plusargs, args.testbench, replay)
    if failure:
        print(f"FAIL: {failure}")
        return 1
    if cases is None or not os.path.exists(log_path):
        print(f"FAIL: the run wrote no probe log {args.log}")
        return 1
    print(f"replay run: the test ended with: {verdict}", flush=True)
    if not verdict.startswith("PASS"):
        print("replay run: the test's own checks failed; its log is replayed for bit-exactness alone", flush=True)
    if isinstance(cases, Exception):
        print(f"FAIL: replay cannot run: {cases}")
        return 1
    for case in cases:
        replay_top.report(case)
    if cases:
        print("FAIL: the design differs from the reference model")
        return 1
    print("PASS: every logged unit output, captured word, timing output and acquisition decision equals the "
          "reference model")
    return 0


if __name__ == "__main__":
    sys.exit(main())
