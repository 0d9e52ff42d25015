#!/usr/bin/env python3
"""Line, branch and cover-point figures of the RTL from merged coverage data."""

import argparse
import collections
import pathlib
import re
import sys

def parse_points(data):
    """Yield one dict per record of a Verilator coverage data file."""
    for text in data.read_text(errors="replace").splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = {}
        for item in body.split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(count)
        yield fields


def span(text):
    """Source lines of an S field such as 12, 12-14 or 12,15-16."""
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, rtl):
    """Return {(file, line)} excluded and the list of problems in the file."""
    excluded = {}
    problems = []
    if path is None or not path.exists():
        return excluded, problems
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        if not text.strip() or text.startswith("#"):
            continue
        where, separator, reason = text.partition(" -- ")
        match = re.fullmatch(r"(\S+\.sv)(?::(\d+)(?:-(\d+))?)?", where.strip())
        if not separator or not reason.strip() or match is None:
            problems.append("%s:%d: needs FILE[:FIRST[-LAST]] -- REASON" % (path, number))
            continue
        name, first, last = match.groups()
        if not (rtl / name).exists():
            problems.append("%s:%d: %s is not in the RTL" % (path, number, name))
            continue
        if first is None:
            lines = None
        else:
            lines = range(int(first), int(last or first) + 1)
        excluded.setdefault(name, []).append(lines)
    return excluded, problems


def is_excluded(excluded, name, lines):
    for chosen in excluded.get(name, []):
        if chosen is None or lines & set(chosen):
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("data", type=pathlib.Path, help="merged coverage data")
    parser.add_argument("--rtl", type=pathlib.Path, required=True, help="RTL folder")
    parser.add_argument("--exclusions", type=pathlib.Path, help="excluded lines with reasons")
    parser.add_argument("--target", type=float, default=90.0, help="percent of lines and branches")
    parser.add_argument("--files", type=int, default=15, help="files listed by misses")
    arguments = parser.parse_args()

    if not arguments.data.exists():
        print("coverage data %s is missing" % arguments.data)
        return 1
    rtl = arguments.rtl.resolve()
    excluded, problems = read_exclusions(arguments.exclusions, rtl)
    for problem in problems:
        print(problem)

    # Verilator's line points are statement blocks and case and if arms, its
    # branch points the two arms of every if and conditional operator. A point
    # counts once per source location and is hit if any instance hit it.
    points = {"line": {}, "branch": {}}
    covers = {}
    groups = 0
    skipped = {"line": 0, "branch": 0}
    unknown = collections.Counter()
    for point in parse_points(arguments.data):
        path = (pathlib.Path.cwd() / point.get("f", "")).resolve()
        kind = point.get("t", "")
        # Cover points count wherever they are, the testbench's included. A
        # cover property is named by its label and a covergroup bin by its
        # group, coverpoint and bin.
        if kind == "user":
            name = point.get("o", "") or point.get("h", "").split(".")[-1]
            covers[name] = covers.get(name, 0) + point["count"]
            continue
        if kind == "covergroup":
            groups += 1
            name = point.get("h", "")
            covers[name] = covers.get(name, 0) + point["count"]
            continue
        if rtl not in path.parents:
            continue
        name = str(path.relative_to(rtl))
        key = (name, point.get("l"), point.get("n"), point.get("o", ""))
        if kind in points:
            if is_excluded(excluded, name, span(point.get("S", "") or point.get("l", ""))):
                skipped[kind] += 1
                continue
            points[kind][key] = points[kind][key] + point["count"] if key in points[kind] \
                else point["count"]
        else:
            unknown[kind] += 1

    # A record of a kind this script does not know would be dropped silently
    if unknown:
        print("unknown coverage record types: %s" % ", ".join(
            "%s %d" % item for item in sorted(unknown.items())))
        return 1

    line_total = len(points["line"])
    line_hit = sum(1 for count in points["line"].values() if count > 0)
    branch_total = len(points["branch"])
    branch_hit = sum(1 for count in points["branch"].values() if count > 0)
    cover_hit = sum(1 for count in covers.values() if count > 0)

    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    for index, kind in enumerate(("line", "branch")):
        for (name, _, _, _), count in points[kind].items():
            per_file[name][2 * index] += 1
            per_file[name][2 * index + 1] += 1 if count > 0 else 0
    ranked = sorted(per_file.items(),
                    key=lambda item: -((item[1][0] - item[1][1]) + (item[1][2] - item[1][3])))
    print("%-24s %7s %7s %8s %9s" % ("file", "lines", "missed", "branches", "missed"))
    for name, (total, hit, branch_all, branch_seen) in ranked[:arguments.files]:
        print("%-24s %7d %7d %8d %9d" % (name, total, total - hit, branch_all,
                                          branch_all - branch_seen))

    # One line per cover point, read by the known-failures filter
    for name in sorted(covers):
        count = covers[name]
        print("%s cover %s (%d hits)" % ("pass" if count > 0 else "FAIL", name, count))

    print("lines: %d of %d (%.1f%%), %d excluded" % (line_hit, line_total,
                                                     percent(line_hit, line_total),
                                                     skipped["line"]))
    print("branches: %d of %d (%.1f%%), %d excluded" % (branch_hit, branch_total,
                                                        percent(branch_hit, branch_total),
                                                        skipped["branch"]))
    print("cover points: %d of %d reached" % (cover_hit, len(covers)))

    failed = bool(problems)
    if line_total == 0 or branch_total == 0:
        print("no RTL lines or branches in %s" % arguments.data)
        failed = True
    for title, hit, total in (("lines", line_hit, line_total),
                              ("branches", branch_hit, branch_total)):
        if percent(hit, total) < arguments.target:
            print("%s below %.0f%%" % (title, arguments.target))
            failed = True
    # A point that is not reached fails through its FAIL line above, so that
    # the known-failures list can name it. No points at all fails here.
    if not covers or groups == 0:
        print("no covergroup bins in %s" % arguments.data)
        failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
