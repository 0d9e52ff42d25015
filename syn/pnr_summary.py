#!/usr/bin/env python3
"""Sign-off summary of the units laid out, failing on any miss or unread report."""

import json
import pathlib
import re
import sys

PLATFORM = "asap7"
VARIANT = "base"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

NUMBER = r"-?[0-9]+(?:\.[0-9]+)?(?:[eE][-+]?[0-9]+)?"


class Miss(Exception):
    pass


def read_text(path):
    try:
        return path.read_text()
    except OSError as error:
        raise Miss("missing report %s (%s)" % (path, error.strerror))


def metric(unit_dir, stage, key):
    path = unit_dir / "logs" / PLATFORM / ("tdr_" + unit_dir.name) / VARIANT / (stage + ".json")
    try:
        values = json.loads(read_text(path))
    except ValueError as error:
        raise Miss("unreadable %s (%s)" % (path, error))
    if key not in values:
        raise Miss("%s has no %s" % (path, key))
    return values[key]


def report_path(unit_dir, name):
    return unit_dir / "reports" / PLATFORM / ("tdr_" + unit_dir.name) / VARIANT / name


def unparsed(path, line):
    raise Miss("unparsed line in %s: %r" % (path, line))


def worst_slack(path):
    """Worst slack over the path groups of a slack_only timing report."""
    slacks = []
    for line in read_text(path).splitlines():
        if not line.strip() or re.fullmatch(r"Group\s+Slack|-+", line.strip()):
            continue
        match = re.fullmatch(r"(\S+)\s+(%s)" % NUMBER, line.strip())
        if not match:
            unparsed(path, line)
        slacks.append(float(match.group(2)))
    if not slacks:
        raise Miss("no path group in %s" % path)
    return min(slacks)


def unrouted_nets(path):
    lines = read_text(path).splitlines()
    match = re.fullmatch(r"unrouted ([0-9]+)", lines[0]) if lines else None
    if not match:
        unparsed(path, lines[0] if lines else "")
    count = int(match.group(1))
    if len(lines) != count + 1:
        raise Miss("%s lists %d nets, not %d" % (path, len(lines) - 1, count))
    return count


def port_delays(path):
    """Number of ports in the report and the ports lacking a minimum or maximum delay."""
    fields = {}
    missing = []
    for line in read_text(path).splitlines():
        match = re.fullmatch(r"(inputs|outputs|missing) ([0-9]+)", line)
        if match:
            fields[match.group(1)] = int(match.group(2))
            continue
        match = re.fullmatch(r"missing (input|output) (min|max) (\S+)", line)
        if not match:
            unparsed(path, line)
        missing.append(line)
    for field in ("inputs", "outputs", "missing"):
        if field not in fields:
            raise Miss("%s has no %s line" % (path, field))
    if fields["missing"] != len(missing):
        raise Miss("%s lists %d ports, not %d" % (path, len(missing), fields["missing"]))
    if fields["inputs"] == 0 or fields["outputs"] == 0:
        raise Miss("%s counts no input or no output" % path)
    return fields["inputs"] + fields["outputs"], missing


def verdict(unit_dir):
    path = unit_dir / "equivalence" / "verdict.txt"
    lines = read_text(path).splitlines()
    if len(lines) != 1:
        unparsed(path, "\\n".join(lines))
    return lines[0]


def unit_row(unit_dir):
    failures = []
    row = {"unit": unit_dir.name}
    row["cells"] = metric(unit_dir, "6_report", "finish__design__instance__count__stdcell")
    row["area"] = "%.1f" % metric(unit_dir, "6_report", "finish__design__instance__area")
    for corner in CORNERS:
        for check in CHECKS:
            slack = worst_slack(report_path(unit_dir, "6_slack_%s_%s.rpt" % (corner, check)))
            row["%s %s" % (check, corner)] = "%.1f" % slack
            if slack < 0:
                failures.append("%s slack %.1f ps at %s" % (check, slack, corner))
    row["drc"] = metric(unit_dir, "5_2_route", "detailedroute__route__drc_errors")
    if row["drc"] != 0:
        failures.append("%d router DRC violations" % row["drc"])
    drc_report = report_path(unit_dir, "5_route_drc.rpt")
    if row["drc"] == 0 and read_text(drc_report).strip():
        failures.append("%s lists violations that the router did not count" % drc_report)
    row["unrouted"] = unrouted_nets(report_path(unit_dir, "5_route_unrouted.rpt"))
    if row["unrouted"] != 0:
        failures.append("%d unrouted nets" % row["unrouted"])
    row["ports"], missing = port_delays(report_path(unit_dir, "6_port_delays.rpt"))
    failures.extend(missing)
    row["equivalence"] = verdict(unit_dir)
    if row["equivalence"] != "equivalent":
        failures.append("equivalence " + row["equivalence"])
    return row, failures


def main(unit_dirs):
    columns = ["unit", "cells", "area", "setup WC", "hold WC", "setup BC", "hold BC", "drc",
               "unrouted", "ports", "equivalence"]
    rows = []
    notes = []
    for unit_dir in map(pathlib.Path, unit_dirs):
        try:
            row, failures = unit_row(unit_dir)
        except Miss as miss:
            row, failures = {"unit": unit_dir.name}, [str(miss)]
        rows.append(row)
        notes.extend("%s: %s" % (unit_dir.name, failure) for failure in failures)
    if not rows:
        notes.append("no unit given")

    print("  ".join("%-11s" % column for column in columns))
    for row in rows:
        print("  ".join("%-11s" % row.get(column, "-") for column in columns))
    print("slack in ps, area in um2")
    for note in notes:
        print("FAIL " + note)
    return 1 if notes else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
