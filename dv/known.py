#!/usr/bin/env python3
"""Reads the known-failures list and tells whether a result is the failure that an entry names."""
import fnmatch
import sys


def read_known(path):
    """Returns {name: expected result pattern} and a list of lines that do not parse."""
    entries = {}
    problems = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields, hash_mark, reason = text.partition("#")
            name, _, expected = fields.strip().partition(" ")
            expected = expected.strip()
            if not hash_mark or not reason.strip() or not expected:
                problems.append(f"{path}:{number}: an entry needs a name, its expected result and a reason")
                continue
            if name in entries:
                problems.append(f"{path}:{number}: {name} listed twice")
                continue
            entries[name] = expected
    return entries, problems


def expected_failure(entries, name, result):
    """True when name is listed and result is the failure its entry names."""
    return name in entries and fnmatch.fnmatchcase(result, entries[name])


def main():
    if len(sys.argv) not in (2, 4):
        print("usage: known.py LIST [NAME RESULT]", file=sys.stderr)
        return 2
    entries, problems = read_known(sys.argv[1])
    for problem in problems:
        print(problem)
    if problems:
        return 2
    if len(sys.argv) == 4:
        return 0 if expected_failure(entries, sys.argv[2], sys.argv[3]) else 1
    for name, expected in entries.items():
        print(f"{name}\t{expected}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
