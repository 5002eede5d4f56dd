#!/usr/bin/env python3
import argparse
import hashlib
import os
import re
import subprocess
import sys

UNITS = ["ing", "cls", "pol", "buf", "qm", "sch", "dem", "map", "dba", "tl", "csr", "stat"]

COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "waiver"]

# DEFAULT TEST PER FILE
TESTS = {
    "rtl/ing/ask_ing.sv": "unit-ing-random",
    "rtl/ing/ask_ing_member.sv": "unit-ing-directed",
    "rtl/ing/ask_ing_stage.sv": "unit-ing-back-to-back",
    "rtl/cls/ask_cls.sv": "unit-cls",
    "rtl/pol/ask_pol.sv": "unit-pol-agg-random",
    "rtl/pol/ask_pol_lane.sv": "unit-pol-agg-random",
    "rtl/pol/ask_pol_mul.sv": "unit-pol-accuracy",
    "rtl/buf/ask_buf.sv": "unit-buf-traffic",
    "rtl/buf/ask_buf_alloc.sv": "unit-buf-traffic",
    "rtl/buf/ask_buf_arb.sv": "unit-buf-traffic",
    "rtl/buf/ask_buf_fifo.sv": "unit-buf-traffic",
    "rtl/buf/ask_buf_free.sv": "unit-buf-exhaust",
    "rtl/buf/ask_buf_reader.sv": "unit-buf-read-rate",
    "rtl/buf/ask_buf_reclaim.sv": "unit-buf-reclaim-rate",
    "rtl/qm/ask_qm.sv": "unit-qmsch-random",
    "rtl/qm/ask_qm_adm.sv": "unit-qmsch-random",
    "rtl/qm/ask_qm_list.sv": "unit-qmsch-random",
    "rtl/sch/ask_sch.sv": "unit-qmsch-random",
    "rtl/sch/ask_sch_drr.sv": "unit-qmsch-drr",
    "rtl/sch/ask_sch_tx.sv": "unit-qmsch-line-rate",
    "rtl/dem/ask_dem.sv": "unit-mapdem-dem",
    "rtl/dem/ask_dem_bank.sv": "unit-mapdem-dem",
    "rtl/dem/ask_dem_estimate.sv": "unit-mapdem-dem",
    "rtl/map/ask_map.sv": "unit-mapdem-map",
    "rtl/map/ask_map_scale.sv": "unit-mapdem-map",
    "rtl/dba/ask_dba.sv": "unit-dba-random",
    "rtl/dba/ask_dba_cut.sv": "unit-dba-clip",
    "rtl/dba/ask_dba_divide.sv": "unit-dba-share",
    "rtl/dba/ask_dba_fill.sv": "unit-dba-share",
    "rtl/dba/ask_dba_grant.sv": "unit-dba-random",
    "rtl/dba/ask_dba_place.sv": "unit-dba-random",
    "rtl/dba/ask_dba_share.sv": "unit-dba-share",
    "rtl/dba/ask_dba_tally.sv": "unit-dba-share",
    "rtl/tl/ask_tl.sv": "unit-tl-grant-path",
    "rtl/tl/ask_tl_delim.sv": "unit-tl-grant-path",
    "rtl/tl/ask_tl_next.sv": "unit-tl-grant-path",
    "rtl/tl/ask_tl_terminal.sv": "unit-tl-grant-path",
    "rtl/tl/ask_tl_timeline.sv": "unit-tl-grant-path",
    "rtl/tl/ask_tl_timer.sv": "unit-tl-grant-path",
    "rtl/csr/ask_csr.sv": "unit-csr",
    "rtl/csr/ask_csr_commit.sv": "unit-csr-commit",
    "rtl/csr/ask_csr_ports.sv": "unit-csr",
    "rtl/csr/ask_csr_table.sv": "unit-csr-table-commands",
    "rtl/stat/ask_stat.sv": "unit-stat-random",
    "rtl/stat/ask_stat_bank.sv": "unit-stat-agg-line-rate",
    "rtl/stat/ask_stat_grant.sv": "unit-stat-grant",
}

CONTROL_WORDS = {
    "valid", "ready", "en", "enable", "we", "go", "done", "open", "pending", "busy", "state",
    "start", "stall", "ack", "req", "full", "empty", "error", "init", "hit", "match", "fire",
    "pop", "push", "clear", "drop", "flush", "accept", "active", "idle", "last", "wrap",
    "strobe", "suppress", "hold", "block", "apply", "take", "issue", "load", "late", "new",
    "seen", "fits", "over", "write", "read", "sel", "select", "stop", "run", "kill", "due", "phase",
}

DECLARATION = re.compile(
    r"^\s*(logic|wire|reg|bit|int|integer|genvar|input|output|inout|localparam|parameter|"
    r"typedef|function|endfunction|module|endmodule|import|always_ff|always_comb|for|case|"
    r"unique|priority|assert|assume|cover|default)\b")
LVALUE = r"(?:[A-Za-z_]\w*(?:\[[^\]]*\])*(?:\.[A-Za-z_]\w*(?:\[[^\]]*\])*)*|\{[^}]*\})"
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?(" + LVALUE + r")\s*(?:<=|=)\s*)(.*);\s*$")
CONDITION = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")
PORT = re.compile(r"^\s*\.(\w+)\s*\(")
RETURN = re.compile(r"^(\s*return\s+)(.*);\s*$")
OPERATOR_TOKEN = re.compile(r" (==|!=|<|<=|>|>=|&&|\|\||\+|-|&|\||\^|<<|>>|\?) |![\w(]|~[\w(]")


def split_comment(text):
    index = text.find("//")
    return (text, "") if index < 0 else (text[:index].rstrip(), text[index:])


def closing_paren(text, start):
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def statement(code):
    """Returns (is_condition, target name, start, end) of the expression a fault may change."""
    if CONDITION.match(code):
        start = code.index("(")
        end = closing_paren(code, start)
        if end < 0 or re.match(r"\s*begin\s*:", code[end + 1:]):
            return None
        return True, "", start + 1, end
    match = PORT.match(code)
    if match:
        start = code.index("(", match.end() - 1)
        end = closing_paren(code, start)
        if end < 0 or code[end + 1:].strip() not in ("", ","):
            return None
        return False, match.group(1), start + 1, end
    match = RETURN.match(code) or ASSIGN.match(code)
    if match:
        target = match.group(2) if match.re is ASSIGN else "return"
        return False, target, match.end(1), match.end(1) + len(match.group(match.lastindex))
    return None


def depth_map(text):
    """Nesting depth of every character, counting (), [] and {}."""
    depths = []
    depth = 0
    for char in text:
        if char in "([{":
            depth += 1
            depths.append(depth)
            continue
        if char in ")]}":
            depths.append(depth)
            depth -= 1
            continue
        depths.append(depth)
    return depths


def top_level(text, token):
    depths = depth_map(text)
    return [m.start() for m in re.finditer(re.escape(token), text) if depths[m.start()] == 0]


# FAULT OPERATORS
def replace_first(old, new):
    def apply(expression, condition):
        index = expression.find(old)
        if index < 0:
            return None
        return expression[:index] + new + expression[index + len(old):]
    return apply


def drop_prefix(symbol):
    def apply(expression, condition):
        match = re.search(re.escape(symbol) + r"(?=[\w(])", expression)
        if not match or expression[match.start():match.start() + 2] in ("!=", "~^", "~&", "~|"):
            return None
        return expression[:match.start()] + expression[match.end():]
    return apply


def invert_condition(expression, condition):
    return "!(" + expression + ")" if condition else None


def drop_term(expression, condition):
    if top_level(expression, " || ") or top_level(expression, " ? "):
        return None
    cuts = top_level(expression, " && ")
    return expression[:cuts[-1]] if cuts else None


def flip_constant(expression, condition):
    match = re.search(r"1'b[01]|(?<![\w'])'[01]\b", expression)
    if not match:
        return None
    swap = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}
    return expression[:match.start()] + swap[match.group(0)] + expression[match.end():]


def constant_plus_one(expression, condition):
    brackets = []
    depth = 0
    for char in expression:
        depth += char == "["
        brackets.append(depth)
        depth -= char == "]"
    for match in re.finditer(r"(?<![\w'$])(\d+)'([dh])([0-9a-fA-F_]+)\b|(?<![\w'$.])(\d+)(?![\w'.])",
                             expression):
        if brackets[match.start()] > 0 or re.match(r"[^()]*\)'", expression[match.end():]):
            continue
        if match.group(4):
            value = str(int(match.group(4)) + 1)
        else:
            width = int(match.group(1))
            base = 10 if match.group(2) == "d" else 16
            number = int(match.group(3).replace("_", ""), base) + 1
            if number >= 2 ** width:
                continue
            digits = str(number) if base == 10 else format(number, "x")
            value = match.group(1) + "'" + match.group(2) + digits
        return expression[:match.start()] + value + expression[match.end():]
    return None


def swap_mux(expression, condition):
    questions = top_level(expression, " ? ")
    colons = top_level(expression, " : ")
    if len(questions) != 1 or len(colons) != 1 or colons[0] < questions[0]:
        return None
    first = expression[questions[0] + 3:colons[0]]
    second = expression[colons[0] + 3:]
    if "?" in first or "?" in second:
        return None
    return expression[:questions[0] + 3] + second + " : " + first


OPERATORS = [
    ("eq-to-ne", replace_first(" == ", " != ")),
    ("ne-to-eq", replace_first(" != ", " == ")),
    ("lt-to-le", replace_first(" < ", " <= ")),
    ("le-to-lt", replace_first(" <= ", " < ")),
    ("gt-to-ge", replace_first(" > ", " >= ")),
    ("ge-to-gt", replace_first(" >= ", " > ")),
    ("and-to-or", replace_first(" && ", " || ")),
    ("or-to-and", replace_first(" || ", " && ")),
    ("drop-not", drop_prefix("!")),
    ("drop-invert", drop_prefix("~")),
    ("invert-condition", invert_condition),
    ("drop-term", drop_term),
    ("add-to-sub", replace_first(" + ", " - ")),
    ("sub-to-add", replace_first(" - ", " + ")),
    ("bitand-to-bitor", replace_first(" & ", " | ")),
    ("bitor-to-bitand", replace_first(" | ", " & ")),
    ("xor-to-or", replace_first(" ^ ", " | ")),
    ("shift-left-to-right", replace_first(" << ", " >> ")),
    ("shift-right-to-left", replace_first(" >> ", " << ")),
    ("flip-constant", flip_constant),
    ("constant-plus-one", constant_plus_one),
    ("swap-mux", swap_mux),
]


def control(condition, target, expression):
    if condition:
        return True
    while expression.startswith("(") and closing_paren(expression, 0) == len(expression) - 1:
        expression = expression[1:-1]
    if top_level(expression, " + ") or top_level(expression, " - "):
        return False
    name = re.sub(r"\[.*", "", target).split(".")[-1]
    words = re.sub(r"_(?:[a-z]{1,2}\d+|q|d)$", "", name).split("_")
    if words[-1] in CONTROL_WORDS:
        return True
    bitwise = any(top_level(expression, t) for t in (" ? ", " & ", " | ", " ^ "))
    logical = any(top_level(expression, t) for t in (" && ", " || ", " == ", " != ", " < ", " > ",
                                                     " <= ", " >= "))
    return logical and not bitwise


def candidates(path):
    rows = []
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines, start=1):
        code, comment = split_comment(text)
        if not code.strip() or DECLARATION.match(code) or "rst_n" in code or "_unused" in code:
            continue
        found = statement(code)
        if not found:
            continue
        condition, target, start, end = found
        expression = code[start:end]
        if not OPERATOR_TOKEN.search(expression):
            continue
        faults = []
        for name, operator in OPERATORS:
            changed = operator(expression, condition)
            if changed is not None and changed != expression:
                faults.append((name, code[:start] + changed + code[end:] + (" " + comment if comment else "")))
        if faults:
            kind = "control" if control(condition, target, expression) else "data"
            rows.append((path, number, kind, text.strip(), faults))
    return rows


def random_source(seed, tag, folder):
    """A byte stream for shuf --random-source, fixed by the seed."""
    path = os.path.join(folder, "random-%s-%s" % (seed, tag))
    with open(path, "wb") as handle:
        for block in range(32768):
            handle.write(hashlib.sha256(("%s/%s/%d" % (seed, tag, block)).encode()).digest())
    return path


def shuffle(items, source):
    result = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def changed_lines(revision):
    """Line numbers of the working tree that differ from the revision, per file."""
    result = subprocess.run(["git", "diff", "-U0", revision, "--", "rtl"], capture_output=True, text=True,
                            check=True)
    changed = {}
    path = None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            added = line.split(" ")[2]
            start, _, count = added[1:].partition(",")
            count = int(count) if count else 1
            changed.setdefault(path, set()).update(range(int(start), int(start) + count))
    # New files that are not yet tracked count as changed everywhere.
    untracked = subprocess.run(["git", "ls-files", "--others", "--exclude-standard", "rtl"],
                               capture_output=True, text=True, check=True).stdout.split()
    for path in untracked:
        with open(path) as handle:
            changed[path] = set(range(1, handle.read().count("\n") + 2))
    return changed


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    return [dict(zip(COLUMNS, line.split("\t"))) for line in lines[1:]]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants/draw")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--changed-since", help="draw only from lines added or changed since this revision")
    args = parser.parse_args()

    pool = {}
    for unit in UNITS:
        folder = os.path.join("rtl", unit)
        for name in sorted(os.listdir(folder)):
            if name.endswith(".sv"):
                for row in candidates(os.path.join(folder, name)):
                    pool[(row[0], row[1])] = (unit,) + row
    if args.changed_since:
        changed = changed_lines(args.changed_since)
        pool = {key: row for key, row in pool.items() if key[1] in changed.get(key[0], set())}
    if args.list:
        for unit, path, number, kind, old, faults in pool.values():
            print("%s\t%s\t%s:%d\t%s\t%s" % (unit, kind, path, number, ",".join(f[0] for f in faults), old))
        return 0

    table = read_table(args.table)
    taken = {(row["file"], row["old"]) for row in table}
    os.makedirs(args.work, exist_ok=True)

    # DRAW PER KIND
    # Units take turns, control from the first unit and data from the last, so that the
    # units left with one row fewer differ between the two kinds.
    drawn = []
    for kind, count, order in (("control", args.control, UNITS), ("data", args.data, UNITS[::-1])):
        keys = ["%s:%d" % key for key, row in pool.items()
                if row[3] == kind and (row[1], row[4]) not in taken]
        shuffled = shuffle(sorted(keys), random_source(args.seed, kind, args.work))
        queues = {unit: [] for unit in UNITS}
        for key in shuffled:
            path, number = key.rsplit(":", 1)
            queues[pool[(path, int(number))][0]].append(pool[(path, int(number))])
        picked = 0
        while picked < count and any(queues[u] for u in order):
            for unit in order:
                if picked < count and queues[unit]:
                    drawn.append(queues[unit].pop(0))
                    picked += 1

    # FAULT PER LINE
    rows = []
    # Count on from the highest id, not the row count, because rows that left the table keep their ids.
    next_id = max([int(row["id"][1:]) for row in table] + [0]) + 1
    for unit, path, number, kind, old, faults in sorted(drawn, key=lambda r: (UNITS.index(r[0]), r[1], r[2])):
        tag = "%s:%d" % (path, number)
        choice = shuffle([f[0] for f in faults], random_source(args.seed, tag.replace("/", "."), args.work))[0]
        new = dict(faults)[choice].strip()
        rows.append(["M%02d" % next_id, unit, kind, path, str(number), choice, old, new, TESTS[path], "-"])
        next_id += 1

    exists = os.path.exists(args.table)
    with open(args.table, "a") as handle:
        if not exists:
            handle.write("# Deliberate one-line RTL faults for mutation testing. They are applied to copies\n"
                         "# of the design under build/ and are never part of it.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(row) + "\n")
    print("drew %d rows into %s" % (len(rows), args.table))
    return 0


if __name__ == "__main__":
    sys.exit(main())
