#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "status"]

# Unit groups with their files and their control and datapath shares
GROUPS = [
    ("tx", ["alp_tx.v"], 2, 2),
    ("deskew", ["alp_deskew.v", "alp_deskew_frame.v"], 2, 2),
    ("seq", ["alp_seq.v", "alp_seq_fsm.v", "alp_seq_timer.v", "alp_seq_link.v", "alp_seq_out.v"], 3, 1),
    ("diag", ["alp_diag.v", "alp_diag_log.v"], 1, 3),
    ("canc", ["alp_ec.v", "alp_next.v", "alp_canc_core.v", "alp_canc_lane.v",
              "alp_canc_select.v", "alp_canc_step.v", "alp_sum_tree.v"], 1, 3),
    ("eq", ["alp_ffe.v", "alp_ffe_clamp.v", "alp_ffe_tree.v", "alp_dfe.v", "alp_dfe_core.v"], 1, 3),
    ("afetim", ["alp_afe_ctl.v", "alp_afe_agc.v", "alp_afe_clamp.v", "alp_afe_fine.v",
                "alp_afe_mean.v", "alp_afe_round_shift.v", "alp_timing.v",
                "alp_timing_product.v"], 2, 1),
    ("regs", ["alp_regs.v", "alp_regs_cfg.v", "alp_regs_status.v", "alp_regs_shadow.v",
              "alp_coef_ctl.v"], 3, 0),
]

UNIT_OF_FILE = {
    "alp_deskew_frame.v": "alp_deskew",
    "alp_seq_fsm.v": "alp_seq",
    "alp_seq_timer.v": "alp_seq",
    "alp_seq_link.v": "alp_seq",
    "alp_seq_out.v": "alp_seq",
    "alp_diag_log.v": "alp_diag",
    "alp_regs_cfg.v": "alp_regs",
    "alp_regs_status.v": "alp_regs",
    "alp_regs_shadow.v": "alp_regs",
}

DEFAULT_TEST = {
    "alp_tx.v": "tx_frame_flags",
    "alp_deskew.v": "deskew_frames_flags",
    "alp_deskew_frame.v": "deskew_frames_flags",
    "alp_seq.v": "seq_link",
    "alp_seq_fsm.v": "seq_link",
    "alp_seq_timer.v": "seq_link",
    "alp_seq_link.v": "seq_link",
    "alp_seq_out.v": "seq_link",
    "alp_diag.v": "diag_unit_mse",
    "alp_diag_log.v": "diag_unit_scan",
    "alp_ec.v": "canc_ec_adapt",
    "alp_next.v": "canc_next_adapt",
    "alp_canc_core.v": "canc_ec_adapt",
    "alp_canc_lane.v": "canc_ec_adapt",
    "alp_canc_select.v": "canc_ec_adapt",
    "alp_canc_step.v": "canc_ec_adapt",
    "alp_sum_tree.v": "canc_ec_frozen",
    "alp_ffe.v": "eq_ffe_frozen",
    "alp_ffe_clamp.v": "eq_ffe_frozen",
    "alp_ffe_tree.v": "eq_ffe_frozen",
    "alp_dfe.v": "eq_dfe_serial",
    "alp_dfe_core.v": "eq_dfe_serial",
    "alp_afe_ctl.v": "afe_datapath_g",
    "alp_afe_agc.v": "afe_agc_set",
    "alp_afe_clamp.v": "afe_datapath_g",
    "alp_afe_fine.v": "afe_datapath_g",
    "alp_afe_mean.v": "afe_datapath_g",
    "alp_afe_round_shift.v": "afe_datapath_g",
    "alp_timing.v": "timing_slave_p200",
    "alp_timing_product.v": "timing_slave_p200",
    "alp_regs.v": "regs_header_g",
    "alp_regs_cfg.v": "regs_header_g",
    "alp_regs_status.v": "regs_counters",
    "alp_regs_shadow.v": "regs_snapshot_preload",
    "alp_coef_ctl.v": "regs_snapshot_preload",
}

SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|wire|reg|localparam|parameter|integer|genvar|"
    r"function|endfunction|task|endtask|generate|endgenerate|always|initial|case|casez|"
    r"endcase|default|begin|end|`|\)|\);|\(|for\s*\()")
CONTROL_NAME = re.compile(
    r"(state|count|cnt|timer|clk_reg|index|ptr|valid|ready|req|ack|busy|_en\b|enable|flag|"
    r"done|start|mode|sel|hold|load|clear|pulse|take|full|empty|irq|window|slot|lock|"
    r"seen|_ok|timeout|silen|wr_|rd_|addr|strobe|abort|pending|step_now|phase_reg|tick|go\b)")
ENABLE_NAME = re.compile(
    r"(_en|enable|valid|ready|take|req|ack|pulse|strobe|start|load|clear|hold|enter|seen|done|"
    r"flag|busy|update|tick|fire|inc|ok|go|stall|abort|freeze|_on|wr|rd)$")
LVALUE = r"[A-Za-z_][\w]*(?:\s*\[[^\]]*\])*"
CASE_LABEL = r"(?:[\w'`]+(?:\s*,\s*[\w'`]+)*\s*:\s*)?"
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?" + CASE_LABEL + r")(" + LVALUE + r")(\s*(?:<=|=)\s*)(.*);$")
TABLE_ENTRY = re.compile(r"^\s*[\w'`]+\s*:\s*\w+\s*=\s*\d+'[dbh][0-9a-fA-F_]+;$")
DECLARATION = re.compile(
    r"^\s*(?:(?:input|output|inout)\s+)?(?:wire|reg)\s+(?:signed\s+)?(\[[^\]]+\])?\s*([\w\s,]+)[;,]?\s*$")
IF_LINE = re.compile(r"^(\s*(?:end else )?if )\((.*)\)( begin)$")
SIZED = re.compile(r"\b(\d+)'([dbh])([0-9a-fA-F_]+)\b")
SHIFT = re.compile(r"(>>>|<<<|>>|<<) (\w+)")
REVISION = None
OPERATORS = ["add_sub", "and_or", "invert_cond", "eq_ne", "relational", "constant",
             "shift", "ternary", "stuck"]


def read_rtl(path):
    """Text of an RTL file, from the work tree or from the commit given with --rev."""
    if REVISION is None:
        with open(path) as handle:
            return handle.read()
    name = os.path.relpath(path, ROOT)
    return subprocess.run(["git", "show", f"{REVISION}:{name}"], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout


def code_part(text):
    return text.split("//", 1)[0].rstrip()


def assignment_end(code):
    """Index after the assignment operator of a statement, or 0."""
    match = re.match(r"^\s*(?:assign\s+)?" + CASE_LABEL + r"(" + LVALUE + r"|\{[^}]*\})\s*(<=|=)\s", code)
    return match.end() if match else 0


def swap_first(code, pairs, start):
    best = None
    for old, new in pairs:
        at = code.find(old, start)
        if at >= 0 and (best is None or at < best[0]):
            best = (at, old, new)
    if best is None:
        return None
    at, old, new = best
    return code[:at] + new + code[at + len(old):]


def split_top(text, symbol):
    depth = 0
    for i, char in enumerate(text):
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char == symbol and depth == 0:
            return i
    return -1


def mutate(code, operator):
    start = assignment_end(code)
    if operator == "add_sub":
        return swap_first(code, [(" + ", " - "), (" - ", " + ")], start)
    if operator == "and_or":
        return swap_first(code, [(" && ", " || "), (" || ", " && "), (" & ", " | "), (" | ", " & ")],
                          start)
    if operator == "invert_cond":
        match = IF_LINE.match(code)
        if match:
            return f"{match.group(1)}(!({match.group(2)})){match.group(3)}"
        at = re.search(r"!(?!=)", code[start:]) if start else None
        if at:
            index = start + at.start()
            return code[:index] + code[index + 1:]
        return None
    if operator == "eq_ne":
        return swap_first(code, [(" == ", " != "), (" != ", " == ")], start)
    if operator == "relational":
        if not start and not IF_LINE.match(code):
            return None
        return swap_first(code, [(" <= ", " < "), (" < ", " <= "), (" >= ", " > "), (" > ", " >= ")],
                          start)
    if operator == "constant":
        for match in SIZED.finditer(code, start):
            width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
            value = int(digits, {"d": 10, "b": 2, "h": 16}[base])
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = format(value, {"d": "d", "b": "b", "h": "x"}[base])
            if base == "b":
                text = text.zfill(width)
            return code[:match.start()] + f"{width}'{base}{text}" + code[match.end():]
        return None
    if operator == "shift":
        match = SHIFT.search(code, start)
        if not match:
            return None
        amount = match.group(2)
        new_amount = str(int(amount) + 1) if amount.isdigit() else f"({amount} + 1)"
        return code[:match.start(2)] + new_amount + code[match.end(2):]
    if operator == "ternary":
        if not start:
            return None
        rest = code[start:-1] if code.endswith(";") else None
        if rest is None:
            return None
        question = split_top(rest, "?")
        if question < 0:
            return None
        colon = split_top(rest[question + 1:], ":")
        if colon < 0:
            return None
        colon += question + 1
        first, second = rest[question + 1:colon].strip(), rest[colon + 1:].strip()
        if "?" in second or not first or not second:
            return None
        return code[:start] + rest[:question] + f"? {second} : {first};"
    if operator == "stuck":
        match = ASSIGN.match(code)
        if not match or not ENABLE_NAME.search(base_name(match.group(2))):
            return None
        if match.group(4).strip() in ("1'b0", "1'b1"):
            return None
        return f"{match.group(1)}{match.group(2)}{match.group(3)}1'b0;"
    raise ValueError(operator)


def base_name(lvalue):
    name = re.match(r"\w+", lvalue).group(0)
    return re.sub(r"_(reg|next|d|q)$", "", name)


def one_bit_names(lines):
    """Names declared without a width, which the draw counts as control."""
    names = set()
    for text in lines:
        match = DECLARATION.match(code_part(text))
        if match and not match.group(1):
            names.update(word for word in re.split(r"[\s,]+", match.group(2)) if word)
    return names


def candidates(path):
    """Yield (line number, text, class, operators) for every line an operator applies to."""
    lines = read_rtl(path).split("\n")
    if any("Generated" in text for text in lines[:3]):
        return
    single = one_bit_names(lines)
    in_comment = False
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if in_comment:
            in_comment = "*/" not in stripped
            continue
        if stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        if not stripped or stripped.startswith("//"):
            continue
        if SKIP_START.match(stripped) and not IF_LINE.match(stripped):
            continue
        if "//" in text or TABLE_ENTRY.match(text) or re.search(r"begin\s*:\s*\w+$", text):
            continue
        code = code_part(text)
        operators = [op for op in OPERATORS if mutate(code, op) not in (None, code)]
        if not operators:
            continue
        target = ASSIGN.match(code)
        name = re.match(r"\w+", target.group(2)).group(0) if target else ""
        is_control = (bool(IF_LINE.match(code)) or name in single or bool(CONTROL_NAME.search(name))
                      or "state" in code)
        yield number, text, "control" if is_control else "datapath", operators


def random_source(label):
    """Write a fixed byte stream for shuf, derived from the label."""
    handle = tempfile.NamedTemporaryFile(delete=False, prefix="alp_mutants_")
    for counter in range(4096):
        handle.write(hashlib.sha256(f"{label}:{counter}".encode()).digest())
    handle.close()
    return handle.name


def shuf(items, count, label):
    source = random_source(label)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    finally:
        os.unlink(source)
    return [line for line in result.stdout.split("\n") if line]


def read_table():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith("#") or not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def draw_record(label):
    """Comment line that names the command and the RTL it drew from, so the draw can be repeated."""
    commit = subprocess.run(["git", "rev-parse", REVISION or "HEAD"], cwd=ROOT, capture_output=True,
                            text=True).stdout.strip()
    dirty = "" if REVISION else subprocess.run(["git", "status", "--porcelain", "rtl"], cwd=ROOT,
                                               capture_output=True, text=True).stdout.strip()
    command = " ".join(["python3", "dv/mutants/draw.py"] + sys.argv[1:])
    state = " with uncommitted RTL changes" if dirty else ""
    return f"# {label} on commit {commit or 'unknown'}{state}: {command}\n"


def main():
    parser = argparse.ArgumentParser(description="Draw one-line RTL mutants into dv/mutants/mutants.tsv")
    parser.add_argument("--label", default="draw1", help="draw label, which seeds the random source")
    parser.add_argument("--add", action="store_true", help="append a later draw to an existing table")
    parser.add_argument("--table", help="write to this path instead of the committed table")
    parser.add_argument("--share", action="append", default=[],
                        help="GROUP:CONTROL:DATAPATH, draw only these shares (with --add)")
    parser.add_argument("--rev", help="draw from the RTL of this commit instead of the work tree")
    args = parser.parse_args()
    global TABLE, REVISION
    if args.rev:
        REVISION = args.rev
    if args.table:
        TABLE = os.path.abspath(args.table)

    existing = []
    if os.path.exists(TABLE):
        if not args.add:
            sys.exit(f"draw: {os.path.relpath(TABLE, ROOT)} exists, and a later draw only adds rows (use --add)")
        existing = read_table()
    elif args.add:
        sys.exit("draw: --add needs an existing table")
    taken = {(row["file"], row["old"]) for row in existing}

    # Replace the fixed shares for a later draw
    groups = GROUPS
    if args.share:
        shares = {}
        for text in args.share:
            name, control, datapath = text.split(":")
            shares[name] = (int(control), int(datapath))
        groups = [(name, files) + shares[name] for name, files, _, _ in GROUPS if name in shares]

    rows = []
    for group, files, control_share, datapath_share in groups:
        pool = {"control": [], "datapath": []}
        for name in files:
            path = os.path.join(ROOT, "rtl", name)
            for number, text, kind, operators in candidates(path):
                if (f"rtl/{name}", text) in taken:
                    continue
                pool[kind].append(f"rtl/{name}\t{number}\t{','.join(operators)}")
        for kind, share in (("control", control_share), ("datapath", datapath_share)):
            print(f"draw: {group} {kind}: {len(pool[kind])} candidate lines, drawing {share}", flush=True)
            if share > len(pool[kind]):
                sys.exit(f"draw: too few {kind} lines in {group}")
            for pick in shuf(pool[kind], share, f"{args.label}:{group}:{kind}"):
                path, number, operators = pick.split("\t")
                operator = shuf(operators.split(","), 1, f"{args.label}:{path}:{number}")[0]
                old = read_rtl(os.path.join(ROOT, path)).split("\n")[int(number) - 1]
                new = mutate(old.rstrip(), operator)
                name = os.path.basename(path)
                rows.append({
                    "unit": UNIT_OF_FILE.get(name, name[:-2]),
                    "file": path,
                    "line": number,
                    "class": kind,
                    "old": old,
                    "new": new,
                    "test": DEFAULT_TEST[name],
                    "status": "pending",
                })

    # Number the rows after every id used so far, including rows that left the table
    used = [int(row["id"][1:]) for row in existing]
    if existing:
        with open(TABLE) as handle:
            used += [int(number) for number in re.findall(r"^# m(\d+) left the table", handle.read(), re.MULTILINE)]
    first = 1 + max(used or [0])
    for offset, row in enumerate(rows):
        row["id"] = f"m{first + offset:02d}"
    mode = "a" if existing else "w"
    with open(TABLE, mode) as handle:
        if not existing:
            handle.write("# Mutant table. Every row is a deliberate test bug: a one-line fault that\n"
                         "# dv/mutants/run.py applies to a copy of the repository under build/mutants/,\n"
                         "# never to rtl/. Rows come from dv/mutants/draw.py and are only ever added.\n"
                         "# Status is active (run in CI), pending (unit not yet in CI), equivalent (proved by eqy)\n"
                         "# or waived, each of the last two with its reason.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        handle.write(draw_record(args.label))
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"draw: wrote {len(rows)} rows to {os.path.relpath(TABLE, ROOT)}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
