#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from known import expected_failure, read_known  # noqa: E402

COLUMNS = ["id", "unit", "kind", "file", "line", "operator", "old", "new", "test", "waiver"]
COPIED = ["rtl", "dv", "tools", "pnr", "Makefile"]
MAX_WAIVED = 2


def read_table(path):
    with open(path) as handle:
        lines = [line.rstrip("\n") for line in handle if line.strip() and not line.startswith("#")]
    if not lines or lines[0].split("\t") != COLUMNS:
        sys.exit("%s: header is not %s" % (path, " ".join(COLUMNS)))
    rows = []
    for number, line in enumerate(lines[1:], start=2):
        fields = line.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit("%s: row %d has %d fields" % (path, number, len(fields)))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def selected(rows, units):
    wanted = units.split()
    return [row for row in rows if not wanted or row["unit"] in wanted]


def copy_design(folder):
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    for name in COPIED:
        if os.path.isdir(name):
            shutil.copytree(name, os.path.join(folder, name), ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(name, folder)
    # Some unit builds write their log beside the build folder before anything creates it.
    os.makedirs(os.path.join(folder, "build"))


def apply_fault(row, folder):
    """Changes the row's line in the copy and returns why it could not, or None."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return "file gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not found:
        return "line gone"
    # The nearest copy of the text to the recorded line wins if the file has moved on.
    index = min(found, key=lambda i: abs(i + 1 - int(row["line"])))
    text = lines[index]
    lines[index] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return None


def make(folder, targets, jobs, timeout, log):
    # The copy gets its own make, so no variable of the calling make leaks into it.
    environment = {k: v for k, v in os.environ.items() if k not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL")}
    environment["TEST_TIMEOUT"] = str(timeout)
    with open(log, "w") as handle:
        subprocess.run(["make", "-C", folder, "-k", "-j%d" % jobs, "BUILD=build"] + targets,
                       stdout=handle, stderr=subprocess.STDOUT, env=environment)


def judge(folder, test):
    result = os.path.join(folder, "build", "results", test + ".result")
    if not os.path.exists(result):
        return "build error"
    with open(result) as handle:
        text = handle.read().strip()
    if text == "PASS":
        return "survived"
    match = re.search(r"exit (\d+)", text)
    code = int(match.group(1)) if match else -1
    if code == 124:
        return "time-out"
    with open(os.path.join(folder, "build", "results", test + ".log"), errors="replace") as handle:
        log = handle.read()
    # A signal with no failed check or assertion in the log is a crash, not a kill.
    if code < 0 or (code > 128 and not re.search(r"FAIL|Assertion failed|%Error", log)):
        return "crash"
    return "killed"


def run_row(args):
    rows = {row["id"]: row for row in read_table(args.table)}
    row = rows[args.id]
    folder = os.path.join(args.work, row["id"])
    outcome_path = os.path.join(args.work, row["id"] + ".outcome")
    copy_design(folder)
    problem = apply_fault(row, folder)
    if problem:
        outcome = problem
    else:
        make(folder, [row["test"]], 1, args.timeout, os.path.join(args.work, row["id"] + ".log"))
        outcome = judge(folder, row["test"])
    with open(outcome_path, "w") as handle:
        handle.write(outcome + "\n")
    print("%s %s" % (row["id"], outcome))
    return 0


def run_baseline(args):
    tests = sorted({row["test"] for row in selected(read_table(args.table), args.units)})
    folder = os.path.join(args.work, "baseline")
    copy_design(folder)
    make(folder, tests, args.jobs, args.timeout, os.path.join(args.work, "baseline.log"))
    with open(os.path.join(args.work, "baseline.outcome"), "w") as handle:
        for test in tests:
            outcome = judge(folder, test)
            handle.write("%s %s\n" % (test, "passes" if outcome == "survived" else outcome))
    return 0


def summary(args):
    rows = selected(read_table(args.table), args.units)
    # A known issue counts only with its expected outcome and its reason.
    known, problems = read_known(args.known)
    for problem in problems:
        print(problem)
    baseline = {}
    path = os.path.join(args.work, "baseline.outcome")
    if os.path.exists(path):
        with open(path) as handle:
            baseline = dict(line.rstrip("\n").split(" ", 1) for line in handle if line.strip())

    killed = survived = unexpected = waived_survivors = 0
    waived = [row for row in read_table(args.table) if row["waiver"] != "-"]
    for row in rows:
        path = os.path.join(args.work, row["id"] + ".outcome")
        outcome = open(path).read().strip() if os.path.exists(path) else "no outcome"
        if outcome in ("killed", "survived", "time-out", "crash") and baseline.get(row["test"]) != "passes":
            outcome = "not judged, %s %s unmutated" % (row["test"], baseline.get(row["test"], "not run"))
        note = ""
        if outcome == "killed":
            killed += 1
        elif outcome in ("survived", "time-out", "crash"):
            survived += 1
        if outcome != "killed":
            if row["waiver"] != "-" and outcome in ("survived", "time-out", "crash"):
                note = " (waived: %s)" % row["waiver"]
                waived_survivors += 1
            elif expected_failure(known, "mutant-" + row["id"], outcome):
                note = " (known issue)"
            else:
                unexpected += 1
        print("%s %-8s %-22s %s:%s %s%s" % (row["id"], row["unit"], row["test"], row["file"], row["line"],
                                           outcome, note))
    if len(waived) > MAX_WAIVED:
        print("%d rows are waived, at most %d may be" % (len(waived), MAX_WAIVED))
        unexpected += 1
    if not rows:
        print("no mutant selected")
        unexpected += 1
    if problems:
        unexpected += 1
    print("mutants: %d killed, %d survived, %d of them waived" % (killed, survived, waived_survivors))
    return 1 if unexpected else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("command", choices=["ids", "run", "baseline", "summary"])
    parser.add_argument("id", nargs="?")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--units", default="")
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--timeout", type=int, default=300)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "ids":
        print(" ".join(row["id"] for row in selected(read_table(args.table), args.units)))
        return 0
    os.makedirs(args.work, exist_ok=True)
    if args.command == "run":
        return run_row(args)
    if args.command == "baseline":
        return run_baseline(args)
    return summary(args)


if __name__ == "__main__":
    sys.exit(main())
