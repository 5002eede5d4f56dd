#!/usr/bin/env python3
import argparse
import os
import re
import shutil
import subprocess
import sys
from collections import defaultdict

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from known import expected_failure, read_known  # noqa: E402

TARGET_PERCENT = 90.0
KNOWN_NAME = "coverage-target"
EXCLUDED_FOLDERS = ("rtl/check/", "rtl/ram/macros/")
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")


def parse_points(path, problems):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT_LINE.match(text)
            if not match:
                problems.append(f"{path}:{number}: unparsed line")
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if not item:
                    continue
                key, _, value = item.partition("\x02")
                fields[key] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                problems.append(f"{path}:{number}: point without file, line or type")
                continue
            points.append((fields, int(match.group(2))))
    return points


def span_lines(span, first):
    lines = set()
    for part in (span or str(first)).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def in_scope(path):
    return path.startswith("rtl/") and not path.startswith(EXCLUDED_FOLDERS)


def read_exclusions(path, problems):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split("|")]
            if len(parts) != 4 or not all(parts) or not parts[2].isdigit():
                problems.append(f"{path}:{number}: expected 'file | text | lines | reason'")
                continue
            file_name, anchor, count, _ = parts
            try:
                with open(file_name, encoding="utf-8") as source:
                    found = [index for index, line in enumerate(source, 1) if anchor in line]
            except OSError:
                problems.append(f"{path}:{number}: {file_name} not found")
                continue
            if len(found) != 1:
                problems.append(f"{path}:{number}: '{anchor}' is on {len(found)} lines of {file_name}")
                continue
            exclusions.append((file_name, found[0], found[0] + int(count) - 1, number))
    return exclusions


def point_keys(fields, excluded):
    """The cover point, branch and lines that one point of a data file counts for."""
    file_name = fields["f"]
    first = int(fields["l"])
    kind = fields["t"]
    comment = fields.get("o", "")
    if kind == "user" and file_name.startswith("rtl/"):
        # Like lines, a cover point counts once per source line, summed over instances and builds.
        return [("cover", (file_name, first))]
    if kind not in ("line", "branch") or not in_scope(file_name):
        return []
    if excluded(file_name, first):
        return []
    keys = []
    if kind == "branch" or comment == "case":
        keys.append(("branch", (file_name, first, fields.get("n", ""), comment)))
    for line in span_lines(fields.get("S"), first):
        if not excluded(file_name, line):
            keys.append(("line", (file_name, line)))
    return keys


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{hit}/{total} {percent(hit, total):5.1f}%"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--write", required=True)
    parser.add_argument("--since", required=True)
    parser.add_argument("tests", nargs="+")
    options = parser.parse_args()
    problems = []

    # RUNS
    data_files = []
    for test in options.tests:
        data_file = os.path.join(options.data, test + ".dat")
        result_file = os.path.join(options.results, test + ".result")
        result = "no result"
        if os.path.isfile(result_file):
            with open(result_file, encoding="utf-8") as handle:
                result = handle.read().strip()
        if not os.path.isfile(data_file):
            problems.append(f"{test}: no data file ({result})")
            continue
        data_files.append(data_file)
        if result != "PASS":
            print(f"run {test}: {result}, its data is counted")

    # MERGE
    if os.path.exists(options.write):
        os.remove(options.write)
    merger = shutil.which("verilator_coverage")
    if merger is None:
        problems.append("verilator_coverage not found")
    elif data_files:
        status = subprocess.run([merger, "--write", options.write] + data_files,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        if status.returncode != 0 or not os.path.isfile(options.write):
            problems.append("verilator_coverage could not merge: " + status.stdout.strip())
    if not os.path.isfile(options.write) or not data_files:
        for problem in problems:
            print("error: " + problem)
        print("coverage: not measured")
        return 1
    points = parse_points(options.write, problems)
    started = os.path.getmtime(options.since)
    for file_name in sorted({fields["f"] for fields, _ in points}):
        if not file_name.startswith("rtl/"):
            continue
        if not os.path.isfile(file_name) or os.path.getmtime(file_name) > started:
            problems.append(f"{file_name} changed after the builds started")

    # EXCLUSIONS
    exclusions = read_exclusions(options.exclusions, problems)
    used = set()

    def excluded(file_name, line):
        for index, (name, first, last, _) in enumerate(exclusions):
            if name == file_name and first <= line <= last:
                used.add(index)
                return True
        return False

    # LINES, BRANCHES AND COVER POINTS
    branch_counts = defaultdict(int)
    line_counts = defaultdict(int)
    cover_counts = defaultdict(int)
    for fields, count in points:
        for kind, key in point_keys(fields, excluded):
            if kind == "cover":
                cover_counts[key] += count
            elif kind == "branch":
                branch_counts[key] += count
            else:
                line_counts[key] = max(line_counts[key], count)
    for index, exclusion in enumerate(exclusions):
        if index not in used:
            problems.append(f"{options.exclusions}:{exclusion[3]}: excludes no coverage point")

    # TABLES
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (file_name, _), count in line_counts.items():
        per_file[file_name][0] += count > 0
        per_file[file_name][1] += 1
    for (file_name, _, _, _), count in branch_counts.items():
        per_file[file_name][2] += count > 0
        per_file[file_name][3] += 1
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    print(f"{'file':38} {'lines':>18} {'branches':>18}")
    for file_name in sorted(per_file):
        row = per_file[file_name]
        unit = file_name.split("/")[1]
        per_unit[unit] = [total + value for total, value in zip(per_unit[unit], row)]
        print(f"{file_name:38} {figure(row[0], row[1]):>18} {figure(row[2], row[3]):>18}")
    print()
    print(f"{'unit':38} {'lines':>18} {'branches':>18}")
    for unit in sorted(per_unit):
        row = per_unit[unit]
        print(f"{unit:38} {figure(row[0], row[1]):>18} {figure(row[2], row[3]):>18}")

    # POINTS NOT HIT
    print()
    for (file_name, line, column, comment), count in sorted(branch_counts.items()):
        if count == 0:
            print(f"branch not hit: {file_name}:{line}:{column} {comment}")
    for (file_name, line), count in sorted(line_counts.items()):
        if count == 0:
            print(f"line not hit: {file_name}:{line}")

    # TARGETS
    print()
    below = []
    if not cover_counts:
        below.append("no cover property in the checkers")
    for (file_name, line), count in sorted(cover_counts.items()):
        print(f"cover {file_name}:{line} hit {count}")
        if count == 0:
            below.append(f"cover point {file_name}:{line} never hit")
    line_hit = sum(count > 0 for count in line_counts.values())
    branch_hit = sum(count > 0 for count in branch_counts.values())
    line_percent = percent(line_hit, len(line_counts))
    branch_percent = percent(branch_hit, len(branch_counts))
    if line_percent < TARGET_PERCENT:
        below.append(f"lines below {TARGET_PERCENT:.0f}%")
    if branch_percent < TARGET_PERCENT:
        below.append(f"branches below {TARGET_PERCENT:.0f}%")
    known, list_problems = read_known(options.known)
    problems.extend(list_problems)
    for problem in problems:
        print("error: " + problem)
    missed = 0
    for item in below:
        if expected_failure(known, KNOWN_NAME, item):
            print("known issue: " + item)
        else:
            print("missed: " + item)
            missed += 1
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%")
    return 1 if problems or missed else 0


if __name__ == "__main__":
    sys.exit(main())
