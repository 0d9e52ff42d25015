#!/usr/bin/env python3
"""Layout results of each unit from the flow's metrics, failing on any miss."""

import json
import pathlib
import sys

PLATFORM = "asap7"
VARIANT = "base"


def metrics(unit_dir, stage):
    design = "tdr_" + unit_dir.name
    path = unit_dir / "logs" / PLATFORM / design / VARIANT / (stage + ".json")
    return json.loads(path.read_text())


def main(unit_dirs):
    header = ("unit", "cells", "area um2", "setup ps", "hold ps", "drc", "nets",
              "unrouted", "equivalence")
    rows = []
    failed = False
    for unit_dir in map(pathlib.Path, unit_dirs):
        try:
            finish = metrics(unit_dir, "6_report")
            route = metrics(unit_dir, "5_2_route")
            verdict = (unit_dir / "equivalence" / "verdict.txt").read_text().strip()
        except (OSError, ValueError) as error:
            rows.append((unit_dir.name, "missing: " + str(error)))
            failed = True
            continue
        setup = finish["finish__timing__setup__ws"]
        hold = finish["finish__timing__hold__ws"]
        drc = route["detailedroute__route__drc_errors"]
        unrouted_report = (unit_dir / "reports" / PLATFORM / ("tdr_" + unit_dir.name)
                           / VARIANT / "5_route_unrouted.rpt")
        unrouted = int(unrouted_report.read_text().split()[1])
        failed |= setup < 0 or hold < 0 or drc != 0 or unrouted != 0
        failed |= verdict != "equivalent"
        rows.append((unit_dir.name,
                     finish["finish__design__instance__count__stdcell"],
                     "%.1f" % finish["finish__design__instance__area"],
                     "%.1f" % setup, "%.1f" % hold, drc,
                     route["detailedroute__route__net"], unrouted, verdict))
    for row in [header] + rows:
        print("  ".join("%-11s" % field for field in row))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
