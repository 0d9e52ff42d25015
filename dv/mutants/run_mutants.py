#!/usr/bin/env python3
"""Apply mutants from mutants.tsv to copies of the design and run their tests."""

import argparse
import os
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from draw import TABLE, read_table  # noqa: E402

BUILD = ROOT / "build" / "mutants"
COPIED = ("rtl", "dv", "sw", "tools", "syn")
MAX_WAIVED = 2
TEST_TIMEOUT = 1800


def make_copy(row):
    folder = BUILD / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in COPIED:
        if (ROOT / name).exists():
            shutil.copytree(ROOT / name, folder / name,
                            ignore=shutil.ignore_patterns("build", "__pycache__", "*.o"))
    shutil.copy(ROOT / "Makefile", folder / "Makefile")
    return folder


def apply(folder, row):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    text = lines[index]
    indent = text[:len(text) - len(text.lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


# A mutant that no longer elaborates is a build error, never a kill
def elaborates(folder, environment):
    command = ["verilator", "--lint-only", "-Wno-fatal", "-f",
               str(folder / "rtl" / "tdr_sim.f"), "--top-module", "tdr_top"]
    result = subprocess.run(command, env=environment, capture_output=True, text=True)
    return result.returncode == 0


def run_one(row):
    if row["waiver"]:
        return "waived"
    if not row["test"]:
        return "no test"
    folder = make_copy(row)
    if not apply(folder, row):
        return "line gone"
    environment = dict(os.environ, TDR_ROOT=str(folder))
    if not elaborates(folder, environment):
        return "build error"
    command = ["make", "-C", str(folder), "-f", "dv/dv.mk", "TDR_ROOT=" + str(folder)]
    command += row["test"].split()
    log = folder / "test.log"
    try:
        with log.open("w") as output:
            result = subprocess.run(command, env=environment, stdout=output,
                                    stderr=subprocess.STDOUT, timeout=TEST_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "killed (time-out)"
    return "killed" if result.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="*", help="mutant ids, such as M07")
    parser.add_argument("--all", action="store_true", help="run every row")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE, help="mutant table")
    arguments = parser.parse_args()

    rows = read_table(arguments.table)
    if not rows:
        print("the mutant table is empty")
        return 1
    if not arguments.all:
        rows = [row for row in rows if row["id"] in arguments.ids]

    results = {}
    for row in rows:
        results[row["id"]] = run_one(row)
        print("%-4s %-28s %5s  %s" % (row["id"], row["file"], row["line"], results[row["id"]]))

    counts = {}
    for outcome in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print(", ".join("%s %d" % item for item in sorted(counts.items())))

    # Survivors and rows still without a test fail the run
    bad = counts.get("survived", 0) + counts.get("no test", 0)
    if counts.get("waived", 0) > MAX_WAIVED:
        print("more than %d mutants are waived" % MAX_WAIVED)
        bad += 1
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
