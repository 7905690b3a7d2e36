#!/usr/bin/env python3
"""Draw one-line RTL mutants into dv/mutants/mutants.tsv with shuf on a fixed seed."""

import argparse
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent.parent
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
SEED = "llanfyllin-mutants"
TOTAL = 30
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "test", "old", "new", "note"]

# Units in build order, each with its default test and the files that another test covers better
UNITS = {
    "sample_in": ("sample_in_stream", {}),
    "code_gen": ("code_gen_window", {"lfg_code_gen_seek.sv": "code_gen_seek",
                                     "lfg_code_gen_powers.sv": "code_gen_seek",
                                     "lfg_code_gen_regs.sv": "code_gen_regs",
                                     "lfg_code_gen_fill.sv": "code_gen_fill"}),
    "corr_engine": ("corr_engine_smoke", {}),
    "chan_sched": ("chan_sched_basic", {"lfg_chan_sched_regs.sv": "chan_sched_regs"}),
    "loop_proc": ("loop_proc_basic", {}),
    "meas": ("meas_grid_1khz", {"lfg_meas_seq.sv": "meas_start_prop",
                                "lfg_meas_mul.sv": "meas_start_prop"}),
    "dma": ("dma_random", {}),
    "regs": ("regs_sweep", {"lfg_regs_global.sv": "regs_globals"}),
    "time": ("time_pps_out", {"lfg_time_regs.sv": "time_regs"}),
    "acq": ("acq_reduced", {}),
    "reconfig": ("chan_sched_commit", {"lfg_reconfig_regs.sv": "chan_sched_rcfg_regs"}),
}

# Tests for lines drawn with --since, which hold the bank switch, commits, snapshots and restores,
# the re-pipelined lines of the DMA and the register block, and the two-bit samples and gain loop
SINCE_TESTS = {
    "chan_sched": ("chan_sched_commit", {"lfg_chan_sched_regs.sv": "chan_sched_rcfg_regs",
                                         "lfg_chan_sched_ctrl.sv": "chan_sched_halt_switch"}),
    "code_gen": ("code_gen_switch", {"lfg_code_gen_regs.sv": "code_gen_regs",
                                     "lfg_code_gen_fill.sv": "code_gen_fill"}),
    "corr_engine": ("engine_model_switch", {"lfg_corr_front.sv": "engine_two_bit",
                                            "lfg_corr_accum.sv": "engine_two_bit_sat"}),
    "loop_proc": ("loop_bank_flip", {"lfg_loop_filter.sv": "loop_rate_change",
                                     "lfg_loop_status.sv": "loop_guard"}),
    "meas": ("meas_rollback", {"lfg_meas_queue.sv": "meas_queue"}),
    "reconfig": ("chan_sched_guard_snap_fail", {"lfg_reconfig_regs.sv": "chan_sched_rcfg_regs",
                                                "lfg_reconfig.sv": "chan_sched_halt_switch"}),
    "acq": ("acq_handover", {}),
    "dma": ("dma_random", {}),
    "regs": ("regs_sweep", {"lfg_regs_global.sv": "regs_globals"}),
    "sample_in": ("sample_in_two_bit", {"lfg_sample_width.sv": "sample_in_width",
                                        "lfg_sample_regs.sv": "sample_in_width",
                                        "lfg_sample_gain_count.sv": "gain_auto",
                                        "lfg_sample_gain_loop.sv": "gain_auto",
                                        "lfg_sample_gain_regs.sv": "gain_auto",
                                        "lfg_sample_gain_out.sv": "gain_resets",
                                        "lfg_sample_gain.sv": "gain_resets"}),
}

HEADER = """\
# Deliberate test bugs. Each row is a one-line fault in the RTL that run.py applies
# to a copy of the tree under build/mutants/<id>/, never to the product, and then
# runs the named test there. A row is killed when that test fails in simulation
# (a check, an assertion or the testbench's cycle watchdog); a build error or a
# wall-clock time-out is no kill.
#
# draw.py drew the lines with shuf on a fixed random source, per unit and class,
# from lines that hold an expression. Comments, blank lines, declarations, headers,
# loops, reset conditions and lines that no operator changes are left out. A line
# is control when it is a condition or drives a state, valid, ready, enable,
# counter or pointer, and datapath otherwise. Its fault is picked by a hash of the
# line from the operators that apply. Rows are only added. A row leaves only if it
# does not build or its line is gone, and then it is kept on a "# removed:" line
# with its reason, so that no later draw takes the line again. The note holds
# "waived: reason" for a survivor that no test can kill, and otherwise the
# history of the row.
# A later draw adds rows with --extra and is kept on a "# draw:" line. With --since
# it draws only from lines added or changed after the given commit, and names the
# tests that exercise those lines. With --files it draws only from the named files.
"""

SKIP_START = re.compile(
    r"^\s*(module|endmodule|package|endpackage|interface|function|endfunction|task|endtask|"
    r"import|export|typedef|localparam|parameter|input|output|inout|logic|wire|reg|bit|int|"
    r"integer|genvar|generate|endgenerate|always\w*|initial|final|for|foreach|while|repeat|"
    r"case|unique|priority|casez|casex|endcase|default\s*:\s*begin|begin|end|else\s*begin|"
    r"assert|assume|cover|`|\$)\b")
DECLARATION = re.compile(r"^\s*(const\s+)?[A-Za-z_]\w*(::\w+|\.\w+)?(\s*\[[^\]]*\])*\s+"
                         r"[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*(;|,|=[^=]|$)")
STATEMENT_WORDS = {"assign", "return", "if", "else", "case", "begin", "end", "default"}
LABEL_ITEM = r"[\w']+(?:\([^()]*\))?"
CASE_LABEL = re.compile(rf"^(\s*(?:{LABEL_ITEM}\s*,\s*)*{LABEL_ITEM}\s*:(?!:)\s*)")
ASSIGNMENT = re.compile(r"^\s*(?:assign\s+)?([A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*(?:\.\w+(?:\s*\[[^\]]*\])*)*|"
                        r"\{[^}]*\})\s*(<=|=)(?!=)\s*")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")
PORT = re.compile(r"^\s*\.(\w+)\s*\(")
RETURN = re.compile(r"^\s*return\b\s*")
CONTROL_WORDS = {
    "state", "st", "valid", "vld", "ready", "rdy", "en", "ena", "enable", "we", "re", "wen", "ren",
    "count", "cnt", "counter", "busy", "req", "ack", "start", "done", "full", "empty", "ptr",
    "pointer", "pending", "pend", "flag", "stall", "grant", "gnt", "sel", "select", "last", "first",
    "fire", "go", "idle", "active", "hold", "commit", "overrun", "lost", "irq", "err", "error", "push",
    "pop", "write", "read", "wait", "timer", "fail", "abort", "flush", "drop", "dropped", "head", "tail",
    "level", "release", "clear",
    "clr", "load", "inc", "take", "issue", "accept", "stop", "halt", "run", "step"}
ENABLE_WORDS = {"en", "ena", "enable", "we", "re", "wen", "ren", "push", "pop", "valid", "write", "read",
                "start", "req", "load", "clear", "clr", "fire", "take", "strobe"}
RESET_ONLY = re.compile(r"^\s*(end\s+else\s+|else\s+)?if\s*\(\s*!\s*\w*rst_n\w*\s*\)\s*(begin)?\s*$")
OPERATORS = ["invert_condition", "swap_equality", "swap_relation", "swap_add_sub", "flip_constant_bit",
             "drop_term", "off_by_one", "swap_ternary", "tie_enable", "drop_negation"]


def digest(*parts):
    return int(hashlib.sha256("\0".join([SEED, *map(str, parts)]).encode()).hexdigest(), 16)


def is_control_name(name):
    words = set(re.sub(r"\[.*?\]", "", name).lower().replace(".", "_").split("_"))
    return bool(words & CONTROL_WORDS)


def enable_word(name):
    """Last word of a name, past register and port suffixes."""
    words = [word for word in re.sub(r"\[.*?\]", "", name).lower().replace(".", "_").split("_") if word]
    while len(words) > 1 and words[-1] in ("q", "d", "i", "o", "r", "n"):
        words.pop()
    return words[-1] if words else ""


def width_spans(code):
    """Spans whose constants are widths, not logic: ranges, cast widths and replication counts."""
    spans, stack = [], []
    for index, char in enumerate(code):
        if char in "[(":
            stack.append(index)
        elif char in "])" and stack:
            start = stack.pop()
            inner = code[start + 1:index]
            after = code[index + 1:].lstrip()
            ranged = re.search(r"(?<![:+\-]):(?!:)|[+\-]:", inner) or re.fullmatch(r"\s*\d+\s*", inner)
            if char == "]" and ranged:
                spans.append((start, index + 1))
            elif char == ")" and (code[index + 1:index + 2] == "'" or after.startswith("{")):
                spans.append((start, index + 1))
    for match in re.finditer(r"\b\d+\s*(?=\{)|\b\d+(?='\()", code):
        spans.append((match.start(), match.end()))
    return spans


def in_spans(position, spans):
    return any(start <= position < end for start, end in spans)


def operand_end(code, start, stops):
    """End of the operand that begins at start, or None when the line does not close it."""
    depth, index = 0, start
    while index < len(code):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                return index
            depth -= 1
        elif depth == 0 and char in ";,":
            return index
        elif depth == 0 and code.startswith("::", index):
            index += 1
        elif depth == 0 and any(code.startswith(stop, index) for stop in stops):
            return index
        index += 1
    return None


def operand_start(code, end, stops, floor):
    depth, index = 0, end - 1
    while index >= floor:
        char = code[index]
        if char in ")]}":
            depth += 1
        elif char in "([{":
            if depth == 0:
                return index + 1
            depth -= 1
        elif depth == 0 and char in ",;=" and not code[index - 1:index + 1] in ("==", "!=", "<=", ">="):
            return index + 1
        elif depth == 0 and code[index - 1:index + 1] == "::":
            index -= 1
        elif depth == 0 and any(code.startswith(stop, index - len(stop) + 1) for stop in stops):
            return index + 1
        index -= 1
    return floor


def sites(code, region, name, bounded):
    """Every (operator, start, end, replacement) that applies to the expression in region."""
    first, last = region
    spans = width_spans(code)
    found = []

    def add(operator, start, end, text):
        if first <= start and end <= last and not in_spans(start, spans):
            found.append((operator, start, end, text))

    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code):
        add("swap_equality", match.start(), match.end(), "!=" if match.group() == "==" else "==")
    for match in re.finditer(r"(?<![<>=!\-])(<=|>=|<|>)(?![<>=])", code):
        swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group()]
        add("swap_relation", match.start(), match.end(), swap)
    for match in re.finditer(r"(?<![+\-])([+\-])(?![+\-:>])", code):
        if re.search(r"(?:^|[(,=?:]|[<>=!&|^~]=?)\s*$", code[first:match.start()]):
            continue
        add("swap_add_sub", match.start(), match.end(), "-" if match.group() == "+" else "+")
    for match in re.finditer(r"(?<![\w'])(1'b|')([01])\b", code):
        add("flip_constant_bit", match.start(2), match.end(2), "1" if match.group(2) == "0" else "0")
    for match in re.finditer(r"(?<![\w'.$])(\d+)'(s?[dh])([0-9a-fA-F_]+)\b|(?<![\w'.$])(\d+)\b(?!')", code):
        if match.group(4):
            value = int(match.group(4))
            add("off_by_one", match.start(), match.end(), str(value + 1))
            continue
        width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
        if width < 2:
            continue
        value = int(digits, 16 if "h" in base else 10)
        value = value + 1 if value + 1 < (1 << width) else value - 1
        digits = f"{value:x}" if "h" in base else str(value)
        add("off_by_one", match.start(), match.end(), f"{width}'{base}{digits}")
    for match in re.finditer(r"&&|\|\|", code):
        stops = ["||", "?", ":"] if match.group() == "||" else ["&&", "||", "?", ":"]
        right = operand_end(code, match.end(), stops)
        if right is not None and code[match.end():right].strip():
            add("drop_term", len(code[:match.start()].rstrip()), right, "")
        left = operand_start(code, match.start(), stops, first)
        if (left > first or bounded) and code[left:match.start()].strip():
            start = left + len(code[left:match.start()]) - len(code[left:match.start()].lstrip())
            add("drop_term", start, len(code) - len(code[match.end():].lstrip()), "")
    for match in re.finditer(r"\?", code):
        colon = operand_end(code, match.end(), [":", "?"])
        while colon is not None and code.startswith("?", colon):
            inner = operand_end(code, colon + 1, [":"])
            colon = None if inner is None else operand_end(code, inner + 1, [":", "?"])
        if colon is None or not code.startswith(":", colon) or code.startswith("::", colon):
            continue
        end = operand_end(code, colon + 1, [])
        if end is None:
            continue
        then_arm, else_arm = code[match.end():colon].strip(), code[colon + 1:end].strip()
        if then_arm and else_arm and then_arm != else_arm:
            add("swap_ternary", match.start(), end, f"? {else_arm} : {then_arm}")
    for match in re.finditer(r"(?<![\w)\]])([!~])(?![=^&|])\s*(?=[\w(])", code):
        add("drop_negation", match.start(), match.end(), "")
    return found


def region_of(code):
    """Expression region of a line, the name that classifies it and whether the region is bounded."""
    label = CASE_LABEL.match(code)
    offset = label.end() if label and not code.lstrip().startswith(("if", "else")) else 0
    body = code[offset:]
    if CONDITION.match(body):
        open_at = offset + body.index("(")
        close = operand_end(code, open_at + 1, [])
        if close is None or not code.startswith(")", close):
            return None
        return (open_at + 1, close), None, True, "condition"
    match = PORT.match(body)
    if match:
        close = operand_end(code, offset + match.end(), [])
        if close is None:
            return None
        return (offset + match.end(), close), match.group(1), True, "port"
    match = ASSIGNMENT.match(body)
    if match:
        end = code.rindex(";") if ";" in code else len(code)
        return (offset + match.end(), end), match.group(1), True, "assign"
    match = RETURN.match(body)
    if match:
        return (offset + match.end(), len(code)), None, True, "return"
    return (offset, len(code)), None, False, "fragment"


def candidates(path, unit):
    """Candidate lines of one file: (line number, text, class, sites)."""
    lines = path.read_text().splitlines()
    if any("generated" in line.lower() for line in lines[:2]):
        return []
    result = []
    skipping = None
    in_comment = False
    last_class = "datapath"
    for number, line in enumerate(lines, 1):
        code = line.split("//", 1)[0].rstrip()
        if in_comment or "/*" in code:
            in_comment = "*/" not in line.split("/*")[-1] if "/*" in line else "*/" not in line
            continue
        if skipping:
            if skipping.search(code):
                skipping = None
            continue
        stripped = code.strip()
        if not stripped or '"' in code or RESET_ONLY.match(code):
            continue
        word = stripped.split()[0].rstrip("(;:")
        declaration = DECLARATION.match(code) and word not in STATEMENT_WORDS
        if SKIP_START.match(code) or declaration:
            if re.match(r"^\s*(module|interface|function|task)\b", code) and not code.endswith(";"):
                skipping = re.compile(r"\)\s*;$|;$")
            elif (re.match(r"^\s*(typedef|localparam|parameter)\b", code) or declaration) and \
                    not code.endswith(";"):
                skipping = re.compile(r";$")
            if not re.match(r"^\s*(end|begin|else\s*begin|default\s*:\s*begin)\b", code):
                continue
            if not re.search(r"\bif\s*\(", code):
                continue
        found = region_of(code)
        if found is None:
            continue
        region, name, bounded, kind = found
        if kind == "fragment":
            line_class = last_class
        elif kind == "condition" or (name and is_control_name(name)):
            line_class = "control"
        else:
            line_class = "datapath"
        if kind != "fragment":
            last_class = line_class
        options = sites(code, region, name, bounded)
        if kind == "condition":
            start, end = region
            options.append(("invert_condition", start, end, f"!({code[start:end]})"))
        if kind in ("assign", "port") and name and enable_word(name) in ENABLE_WORDS and \
                code[region[0]:region[1]].strip() and region[1] < len(code):
            current = code[region[0]:region[1]].strip()
            options.append(("tie_enable", region[0], region[1], "1'b0" if current == "1'b1" else "1'b1"))
        if options:
            result.append((number, line, line_class, options))
    return result


def mutate(file, number, line, options):
    operators = sorted({option[0] for option in options}, key=OPERATORS.index)
    operator = operators[digest(file, number, line) % len(operators)]
    choices = [option for option in options if option[0] == operator]
    _, start, end, text = choices[digest(file, number, line, operator) % len(choices)]
    code_end = len(line.split("//", 1)[0].rstrip())
    new = line[:start] + text + line[end:]
    if new.split("//", 1)[0].strip() == line[:code_end].strip():
        return None
    return operator, new.strip()


def changed_lines(entry, since):
    """Line numbers of a file that were added or changed after the given commit."""
    known = subprocess.run(["git", "cat-file", "-e", f"{since}:{entry}"], cwd=REPO, capture_output=True)
    if known.returncode != 0:
        return None
    diff = subprocess.run(["git", "diff", "-U0", since, "--", entry], cwd=REPO, check=True,
                          capture_output=True, text=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, flags=re.M):
        start, count = int(match.group(1)), int(match.group(2) or "1")
        lines.update(range(start, start + count))
    return lines


def read_table():
    rows, header = [], []
    if TABLE.is_file():
        for line in TABLE.read_text().splitlines():
            if line.startswith("#"):
                header.append(line)
            elif line.strip() and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return header, rows


def shares(pools):
    """Split TOTAL over units by candidate count, then half of every share into control."""
    sizes = {unit: len(pools[unit]["control"]) + len(pools[unit]["datapath"]) for unit in UNITS}
    total = sum(sizes.values())
    exact = {unit: TOTAL * sizes[unit] / total for unit in UNITS}
    share = {unit: int(exact[unit]) for unit in UNITS}
    for unit in sorted(UNITS, key=lambda unit: share[unit] - exact[unit])[:TOTAL - sum(share.values())]:
        share[unit] += 1
    control = {unit: share[unit] // 2 for unit in UNITS}
    odd = [unit for unit in UNITS if share[unit] % 2]
    for unit in odd[:TOTAL // 2 - sum(control.values())]:
        control[unit] += 1
    return {unit: (control[unit], share[unit] - control[unit]) for unit in UNITS}


def shuffled(entries, unit, line_class, work):
    """Every candidate of a pool in the order shuf gives on the fixed random source."""
    source = Path(work) / "random.bin"
    stream = b"".join(hashlib.sha256(f"{SEED}-{unit}-{line_class}-{block}".encode()).digest()
                      for block in range(32768))
    source.write_bytes(stream)
    listing = Path(work) / "lines.txt"
    listing.write_text("".join(f"{file}:{number}\n" for file, number, *_ in entries))
    order = subprocess.run(["shuf", f"--random-source={source}", str(listing)], check=True,
                           capture_output=True, text=True).stdout.split()
    where = {f"{file}:{number}": entry for entry in entries for file, number in [entry[:2]]}
    return [where[key] for key in order]


def reanchor():
    """Follow edits above a row's line. A row whose text is gone or repeated is reported, never moved."""
    header, rows = read_table()
    status = 0
    for row in rows:
        lines = [line.strip() for line in (REPO / row["file"]).read_text().splitlines()]
        number = int(row["line"])
        if number <= len(lines) and lines[number - 1] == row["old"]:
            continue
        found = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
        if not found:
            print(f"{row['id']}: its line is gone from {row['file']}")
            status = 1
            continue
        if len(found) > 1:
            print(f"{row['id']}: lines {found} of {row['file']} hold its text, set the line by hand")
            status = 1
            continue
        row["line"] = str(found[0])
        print(f"{row['id']}: line {number} moved to {row['line']}")
    write_table(header, rows)
    return status


def write_table(header, rows):
    with TABLE.open("w") as handle:
        handle.write("\n".join(header) + "\n" + "\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="*", default=[], help="units to draw their whole share for")
    parser.add_argument("--extra", nargs=3, action="append", default=[], metavar=("UNIT", "CLASS", "N"),
                        help="add N more rows of one class to a unit, for a row that left the table")
    parser.add_argument("--list", action="store_true", help="print pool sizes and shares only")
    parser.add_argument("--since", metavar="COMMIT",
                        help="draw only from lines added or changed after COMMIT, with the tests of SINCE_TESTS")
    parser.add_argument("--files", nargs="+", default=[], metavar="FILE",
                        help="draw only from these RTL files, for a path that no earlier draw reached")
    parser.add_argument("--reanchor", action="store_true",
                        help="move each row whose line shifted to the one line that now holds its text")
    args = parser.parse_args()
    if args.reanchor:
        return reanchor()

    listed = {entry for unit in UNITS for entry in (REPO / "rtl" / unit / f"{unit}.f").read_text().split()}
    for entry in args.files:
        if entry not in listed:
            sys.exit(f"draw: {entry} is in no unit's file list")

    pools = {}
    for unit in UNITS:
        pools[unit] = {"control": [], "datapath": []}
        for entry in (REPO / "rtl" / unit / f"{unit}.f").read_text().split():
            path = REPO / entry
            if path.parent.name != unit or (args.files and entry not in args.files):
                continue
            fresh = changed_lines(entry, args.since) if args.since else None
            for number, line, line_class, options in candidates(path, unit):
                if fresh is None or number in fresh:
                    pools[unit][line_class].append((entry, number, line, options))

    header, rows = read_table()
    fixed = [line for line in header if line.startswith("# shares:")]
    if fixed:
        split = {item.split("=")[0]: tuple(map(int, item.split("=")[1].split("/")))
                 for item in fixed[0].split(":", 1)[1].split()}
    else:
        split = shares(pools)
    if args.list:
        for unit in UNITS:
            share = "/".join(map(str, split[unit])) if unit in split else "none"
            print(f"{unit:12} control {len(pools[unit]['control']):4}  datapath "
                  f"{len(pools[unit]['datapath']):4}  share {share}")
        return 0
    if args.since and args.units:
        sys.exit("draw: --since draws only with --extra")

    wanted = []
    drawn_units = {row["unit"] for row in rows}
    for unit in args.units:
        if unit not in UNITS:
            sys.exit(f"draw: unknown unit {unit}")
        if unit in drawn_units:
            sys.exit(f"draw: {unit} already has rows; later draws only add rows with --extra")
        wanted += [(unit, "control", split[unit][0]), (unit, "datapath", split[unit][1])]
    for unit, line_class, count in args.extra:
        if unit not in (SINCE_TESTS if args.since else UNITS) or line_class not in ("control", "datapath"):
            sys.exit(f"draw: bad --extra {unit} {line_class}")
        wanted.append((unit, line_class, int(count)))

    # A row that left the table stays listed in the header, so that no draw picks its line again
    removed = [line.split("\t") for line in header if line.startswith("# removed:")]
    used = {(row["file"], row["old"]) for row in rows} | {(fields[2], fields[3]) for fields in removed}
    next_id = max([int(row["id"][1:]) for row in rows] + [int(fields[1][1:]) for fields in removed] + [0]) + 1
    added = []
    with tempfile.TemporaryDirectory() as work:
        for unit, line_class, count in wanted:
            default, overrides = SINCE_TESTS[unit] if args.since else UNITS[unit]
            for entry, number, line, options in shuffled(pools[unit][line_class], unit, line_class, work):
                if count == 0:
                    break
                if (entry, line.strip()) in used:
                    continue
                mutant = mutate(entry, number, line, options)
                if mutant is None:
                    continue
                used.add((entry, line.strip()))
                test = overrides.get(Path(entry).name, default)
                added.append({"id": f"m{next_id:02}", "unit": unit, "file": entry, "line": str(number),
                              "class": line_class, "operator": mutant[0], "test": test,
                              "old": line.strip(), "new": mutant[1], "note": ""})
                next_id += 1
                count -= 1
            if count:
                sys.exit(f"draw: {unit} has too few {line_class} lines")

    if not fixed:
        header = HEADER.splitlines() + ["# shares: " + " ".join(f"{unit}={split[unit][0]}/{split[unit][1]}"
                                                                for unit in UNITS)]
    if added:
        header.append("# draw: " + " ".join(["draw.py", *sys.argv[1:]]))
    write_table(header, rows + added)
    for row in added:
        print(f"{row['id']} {row['unit']:11} {row['class']:8} {row['operator']:17} "
              f"{row['file']}:{row['line']}\n    - {row['old']}\n    + {row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
