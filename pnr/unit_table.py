#!/usr/bin/env python3

import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
TIMING = [f"{corner}_{check}_{kind}" for corner in CORNERS for check in CHECKS for kind in ("wns", "tns")]
FIELDS = ["cells", "area", "utilization"] + TIMING + ["unrouted_nets", "wiring_faults"]
HEADINGS = ["unit", "cells", "area um2", "util %"] + [
    f"{corner} {check} {kind.upper()}" for corner in CORNERS for check in CHECKS for kind in ("wns", "tns")
] + ["DRC", "unrouted", "result"]


class ReportError(Exception):
    pass


def read_summary(path):
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match or match.group(1) not in FIELDS or match.group(1) in values:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        value = float(match.group(2))
        # A negative slack that rounds to zero in the summary is still a miss.
        if match.group(2).startswith("-") and value == 0:
            value = -sys.float_info.min
        values[match.group(1)] = value
    missing = [field for field in FIELDS if field not in values]
    if missing:
        raise ReportError(f"{path}: no value for {', '.join(missing)}")
    return values


def count_violations(path):
    # A violation starts with its type; the indented lines below it are its
    # sources, comment and box. A report with text but no violation is not
    # understood, so it fails rather than count as clean.
    count = 0
    text = path.read_text()
    for number, line in enumerate(text.splitlines(), 1):
        if line.strip().startswith("violation type:"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    if text.strip() and not count:
        raise ReportError(f"{path}: text but no violation in it")
    return count


def router_count(path):
    counts = re.findall(r"Number of violations = (\d+)\.", path.read_text())
    if not counts:
        raise ReportError(f"{path}: no violation count from the router")
    return int(counts[-1])


def unit_row(build, unit):
    folder = build / unit
    reports = folder / "flow" / "reports" / "asap7" / unit / "base"
    logs = folder / "flow" / "logs" / "asap7" / unit / "base"
    summary = reports / "6_unit_summary.txt"
    if not summary.exists():
        if not (folder / "flow.log").exists():
            return [unit] + ["-"] * (len(HEADINGS) - 2) + ["not run"], False
        # The router's count still tells how far a unit got that stopped later.
        route_log = logs / "5_2_route.log"
        drc = str(router_count(route_log)) if route_log.exists() else "-"
        return [unit] + ["-"] * (len(HEADINGS) - 4) + [drc, "-", "failed in the flow"], False
    for needed in (folder / "synth.v", folder / "stages", folder / "final.v",
                   reports / "5_route_drc.rpt", reports / "6_unit_drc.rpt", logs / "5_2_route.log"):
        if not needed.exists():
            raise ReportError(f"{needed} is missing")
    values = read_summary(summary)
    routed = max(router_count(logs / "5_2_route.log"), count_violations(reports / "5_route_drc.rpt"))
    drc = routed + count_violations(reports / "6_unit_drc.rpt")
    misses = []
    if any(values[field] < 0 for field in TIMING):
        misses.append("timing")
    if drc:
        misses.append("DRC")
    if values["unrouted_nets"] or values["wiring_faults"]:
        misses.append("routing")
    row = [unit, f"{values['cells']:.0f}", f"{values['area']:.0f}", f"{values['utilization']:.1f}"]
    row += [f"{values[field]:.1f}" for field in TIMING]
    row += [str(drc), f"{values['unrouted_nets'] + values['wiring_faults']:.0f}"]
    row.append("met" if not misses else "missed " + ", ".join(misses))
    return row, not misses


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: unit_table.py BUILD_FOLDER UNIT...")
    build = pathlib.Path(sys.argv[1])
    rows = []
    passed = True
    for unit in sys.argv[2:]:
        try:
            row, met = unit_row(build, unit)
        except (ReportError, OSError) as error:
            print(f"FAIL {unit}: {error}", file=sys.stderr)
            row, met = [unit] + ["?"] * (len(HEADINGS) - 2) + ["unreadable"], False
        rows.append(row)
        passed = passed and met
    widths = [max(len(row[column]) for row in rows + [HEADINGS]) for column in range(len(HEADINGS))]
    for row in [HEADINGS] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    print("PASS: every unit met every criterion" if passed else "FAIL: a unit missed a criterion or did not run")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
