#!/usr/bin/env python3
import argparse
import os
import sys

from report import parse_points, point_keys, read_exclusions


def hit_keys(path, exclusions, problems):
    def excluded(file_name, line):
        return any(name == file_name and first <= line <= last
                   for name, first, last, _ in exclusions)

    keys = set()
    for fields, count in parse_points(path, problems):
        if count:
            keys.update(point_keys(fields, excluded))
    return keys


def read_seconds(results, test, problems):
    path = os.path.join(results, test + ".cpu")
    try:
        with open(path, encoding="utf-8") as handle:
            return max(1, int(handle.read().strip()))
    except (OSError, ValueError):
        problems.append(f"{test}: no processor time in {path}")
        return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--write", required=True)
    parser.add_argument("tests", nargs="+")
    options = parser.parse_args()
    problems = []
    exclusions = read_exclusions(options.exclusions, problems)

    # EACH RUN'S POINTS AND TIME
    hits = {}
    seconds = {}
    for test in options.tests:
        result_file = os.path.join(options.results, test + ".result")
        data_file = os.path.join(options.data, test + ".dat")
        result = ""
        if os.path.isfile(result_file):
            with open(result_file, encoding="utf-8") as handle:
                result = handle.read().strip()
        if result != "PASS":
            problems.append(f"{test}: {result or 'no result'}")
            continue
        if not os.path.isfile(data_file):
            problems.append(f"{test}: no data file")
            continue
        hits[test] = hit_keys(data_file, exclusions, problems)
        seconds[test] = read_seconds(options.results, test, problems)
    if problems:
        for problem in problems:
            print("error: " + problem)
        print("selection: not written, every run must pass and leave its counts")
        return 1

    # GREEDY COVER, CHEAPEST POINTS FIRST
    everything = set().union(*hits.values())
    chosen = []
    reached = set()
    while reached != everything:
        test = max((name for name in hits if name not in chosen),
                   key=lambda name: (len(hits[name] - reached) / seconds[name], name))
        chosen.append(test)
        reached |= hits[test]

    # DROP RUNS THAT THE OTHERS MAKE REDUNDANT, LONGEST FIRST
    for test in sorted(chosen, key=lambda name: -seconds[name]):
        others = set().union(*(hits[name] for name in chosen if name != test))
        if others == everything:
            chosen.remove(test)

    skipped = [test for test in options.tests if test not in chosen]
    with open(options.write, "w", encoding="utf-8") as handle:
        handle.write("# Tests that make coverage leaves out, written by make coverage-select from the counts\n")
        handle.write("# of a coverage run of every test: the runs it keeps reach every line, branch and cover\n")
        handle.write("# point that the whole set reaches. make test runs every test.\n")
        for test in skipped:
            handle.write(test + "\n")
    kept_seconds = sum(seconds[name] for name in chosen)
    all_seconds = sum(seconds.values())
    print(f"points reached by every run together: {len(everything)}")
    print(f"runs kept: {len(chosen)} of {len(hits)}, {kept_seconds} of {all_seconds} processor seconds")
    return 0


if __name__ == "__main__":
    sys.exit(main())
