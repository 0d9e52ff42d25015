#!/usr/bin/env python3
"""Apply mutants from mutants.tsv to copies of the design and run their tests."""

import argparse
import concurrent.futures
import difflib
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
from draw import TABLE, code_of, read_table, unit_of, write_table  # noqa: E402

BUILD = ROOT / "build" / "mutants"
COPIED = ("rtl", "dv", "sw", "tools", "syn")
MAX_WAIVED = 2
TEST_TIMEOUT = 1800

# Lines may move while others edit the RTL. A row is found by its old text,
# at its recorded line or at the nearest line that holds exactly that text,
# within this many lines. Two matches at the same distance are ambiguous.
SEARCH_WINDOW = 300

# Evidence in a failing run's log. A kill needs a check of the testbench, an
# assertion, the cycle watchdog or a failed proof. A compile error is a build
# error and anything else (a crash, a time-out) is no kill.
RUNTIME_FAILURE = re.compile(r"^(ERROR|FATAL): |DONE \(FAIL, rc=", re.M)
COMPILE_ERROR = re.compile(r"^\S+:\d+:(\d+:)? error: |DONE \(ERROR", re.M)
FAILED_RUN = re.compile(r"^FAIL .*?\((/[^ ,()]+\.log)", re.M)

KILLED = "killed"
SURVIVED = "survived"
EQUIVALENT = "equivalent"


def normal(text):
    # Realignment by the formatter and comment edits leave a line in place
    return " ".join(code_of(text).split())


def git(*arguments):
    result = subprocess.run(["git", "-C", str(ROOT)] + list(arguments), capture_output=True,
                            text=True)
    return result.stdout if result.returncode == 0 else None


def table_commit(table):
    """The last commit of the table and its rows, or (None, {}) without git."""
    relative = os.path.relpath(table, ROOT)
    commit = git("log", "-1", "--format=%H", "--", relative)
    if not commit:
        return None, {}
    text = git("show", "%s:%s" % (commit.strip(), relative)) or ""
    committed = {}
    for line in text.splitlines():
        fields = line.split("\t")
        if len(fields) >= 4 and not line.startswith("#"):
            committed[fields[0]] = fields[1:4]
    return commit.strip(), committed


def expected_line(row, lines, base):
    """Carry the recorded line through the edits made since the table's commit.

    The recorded line is exact at the commit that last wrote the table. A
    line that sits in an unchanged stretch of the file since then is mapped
    to where that stretch is now, so that repeated lines (such as the same
    assignment in several case items) keep their own place.
    """
    recorded = int(row["line"])
    commit, committed = base
    if commit is None or committed.get(row["id"]) != [row["file"], row["line"], row["old"]]:
        return recorded
    then = git("show", "%s:%s" % (commit, row["file"]))
    if then is None:
        return recorded
    then = then.splitlines()
    if recorded > len(then) or normal(then[recorded - 1]) != normal(row["old"]):
        return recorded
    matcher = difflib.SequenceMatcher(None, then, lines, autojunk=False)
    for tag, first, last, other_first, _ in matcher.get_opcodes():
        if tag == "equal" and first < recorded <= last:
            return other_first + recorded - first
    return recorded


def locate_in_file(row, root=ROOT, base=(None, {})):
    """Return (line number or None, note) of the row's old text in its file."""
    path = root / row["file"]
    if not path.exists():
        return None, "line gone (file %s is gone)" % row["file"]
    lines = path.read_text().splitlines()
    recorded = int(row["line"])
    expected = expected_line(row, lines, base)
    old = normal(row["old"])
    matches = [number for number, text in enumerate(lines, start=1)
               if normal(text) == old and abs(number - expected) <= SEARCH_WINDOW]
    if not matches:
        return None, "line gone"
    distance = min(abs(number - expected) for number in matches)
    nearest = [number for number in matches if abs(number - expected) == distance]
    if len(nearest) > 1:
        return None, "ambiguous (lines %s)" % ", ".join(str(number) for number in nearest)
    if nearest[0] == recorded:
        return recorded, ""
    return nearest[0], "moved from %d to %d" % (recorded, nearest[0])


def locate(row, root=ROOT, base=(None, {})):
    """Return (file, line number or None, note) of the row's old text in root.

    A line that left its file, when a unit's logic moved into a new module,
    is looked for in the unit's other files, where it must occur exactly once.
    """
    number, note = locate_in_file(row, root, base)
    if number is not None or not note.startswith("line gone"):
        return row["file"], number, note
    unit = unit_of(pathlib.Path(row["file"]))
    old = normal(row["old"])
    found = []
    for path in sorted((root / "rtl").glob("tdr_*.sv")):
        name = str(path.relative_to(root))
        if name == row["file"] or unit_of(path) != unit:
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if normal(text) == old:
                found.append((name, number))
    if len(found) == 1:
        return found[0][0], found[0][1], "moved to %s:%d" % found[0]
    if found:
        return row["file"], None, "line gone, found %d times in other %s files" % (len(found), unit)
    return row["file"], None, note


def make_copy(row, folder):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in COPIED:
        if (ROOT / name).exists():
            shutil.copytree(ROOT / name, folder / name,
                            ignore=shutil.ignore_patterns("build", "__pycache__", "*.o"))
    shutil.copy(ROOT / "Makefile", folder / "Makefile")


def apply(folder, row, number):
    path = folder / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    text = lines[number - 1]
    if normal(text) != normal(row["old"]):
        raise RuntimeError("%s: line %d of the copy is not the old text" % (row["id"], number))
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    path.write_text("".join(lines))


def environment_for(folder):
    # The parent make's flags would override the test's own variables
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    environment["TDR_ROOT"] = str(folder)
    return environment


def builds(folder, environment):
    command = ["slang", "-q", "-f", str(folder / "rtl" / "tdr_sim.f"), "--top", "tdr_top",
               "-GSYM_PER_CLK=8"]
    result = subprocess.run(command, env=environment, capture_output=True, text=True)
    return result.returncode == 0, result.stdout + result.stderr


def classify(returncode, output):
    """Outcome of one test on a mutant from the make output and run logs."""
    if "now passes, remove from known_failures" in output:
        return "known failure passes"
    if "known failure:" in output:
        return "test holds a known failure"
    if returncode == 0:
        if not re.search(r"^pass ", output, re.M):
            return "test ran nothing"
        return SURVIVED
    runtime = False
    compile_error = False
    for log in FAILED_RUN.findall(output):
        text = pathlib.Path(log).read_text(errors="replace") if pathlib.Path(log).exists() else ""
        if RUNTIME_FAILURE.search(text):
            runtime = True
        elif COMPILE_ERROR.search(text):
            compile_error = True
    if runtime:
        return KILLED
    if compile_error:
        return "build error"
    return "failed without a check"


def run_group(command, output, timeout, environment=None):
    """Run a command in its own process group; return its exit code or None on time-out.

    On a time-out the whole group is stopped, so that no simulator or prover
    started by make or eqy is left running.
    """
    process = subprocess.Popen(command, env=environment, stdout=output, stderr=subprocess.STDOUT,
                               start_new_session=True)
    try:
        return process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGTERM)
        try:
            process.wait(timeout=30)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
        return None


def design_files(root, name="tdr_sim.f"):
    """The simulation list with the root filled in, for the equivalence checker."""
    files = []
    for text in (root / "rtl" / name).read_text().splitlines():
        text = text.strip()
        if text.startswith("-f "):
            files += design_files(root, pathlib.Path(text[3:].strip()).name)
        elif text and not text.startswith(("//", "+incdir+")):
            files.append(text.replace("${TDR_ROOT}", str(root)))
    return files


def modules_of(path):
    return re.findall(r"^\s*module\s+(?:automatic\s+)?(\w+)", path.read_text(), re.M)


def prove(folder, test, log, timeout, mutated, jobs=1):
    """Prove the mutant equal to the design with eqy: "eqy TOP [NAME=VALUE ...]".

    Every module below the top that is defined outside the mutated file is
    the same on both sides, so it stays a black box. Its inputs are then
    outputs of the proof and its outputs are free and shared by both sides,
    which keeps the proof to the mutated module's own logic.
    """
    words = test.split()
    top = words[1]
    parameters = " ".join("-G " + word for word in words[2:])
    unchanged = set()
    for name in design_files(ROOT):
        path = pathlib.Path(name)
        if path.resolve() != (ROOT / mutated).resolve() and path.suffix == ".sv":
            unchanged.update(modules_of(path))
    unchanged.discard(top)
    sections = []
    for side, root in (("gold", ROOT), ("gate", folder)):
        # Assertions are left out, as synthesis leaves them out
        files = design_files(root)
        macros = " ".join("--blackboxed-module " + name for name in sorted(unchanged))
        sections.append("[%s]\nread_slang --ignore-assertions -I %s/rtl %s %s %s --top %s\nprep -top %s\n" % (
            side, root, parameters, macros, " ".join(files), top, top))
    sections.append("[strategy sat]\nuse sat\ndepth 5\n")
    config = folder / "equivalence.eqy"
    config.write_text("\n".join(sections))
    work = folder / "equivalence"
    shutil.rmtree(work, ignore_errors=True)
    with log.open("w") as output:
        returncode = run_group(["eqy", "-j", str(jobs), "-f", str(config), "-d", str(work)], output,
                               timeout)
    if returncode is None:
        return "time-out"
    # Only a finished proof of every partition counts
    if returncode == 0 and "Successfully proved designs equivalent" in log.read_text():
        return EQUIVALENT
    return "not proved equivalent"


def run_test(folder, test, log, timeout, mutated, proof_jobs=1):
    if test.startswith("eqy "):
        return prove(folder, test, log, timeout, mutated, proof_jobs)
    command = ["make", "-C", str(folder), "TDR_ROOT=" + str(folder)] + test.split()
    environment = environment_for(folder)
    with log.open("w") as output:
        returncode = run_group(command, output, timeout, environment)
    if returncode is None:
        return "time-out"
    return classify(returncode, log.read_text(errors="replace"))


def prepare(row, base):
    """Copy the design with the row applied.

    Returns (folder or None, outcome, note, the file that holds the line).
    """
    name, number, note = locate(row, base=base)
    if number is None:
        return None, note, "", name
    folder = BUILD / row["id"]
    make_copy(row, folder)
    apply(folder, dict(row, file=name), number)
    ok, messages = builds(folder, environment_for(folder))
    if not ok:
        (folder / "build_error.log").write_text(messages)
        return None, "build error", note, name
    return folder, "", note, name


def run_row(row, timeout, base, proof_jobs=1):
    start = time.time()
    if row["waiver"]:
        return "waived", "", 0
    if not row["test"]:
        return "no test", "", 0
    folder, outcome, note, name = prepare(row, base)
    if folder is None:
        return outcome, note, time.time() - start
    outcome = run_test(folder, row["test"], folder / "test.log", timeout, name, proof_jobs)
    return outcome, note, time.time() - start


def report(row, outcome, note, seconds):
    where = "%s:%s" % (row["file"], row["line"])
    extra = " (%s)" % note if note else ""
    print("%-4s %-4s %-30s %-9s %4.0f s  %s" % (row["id"], unit_of(pathlib.Path(row["file"])),
                                                where, outcome, seconds, row["test"] + extra),
          flush=True)


def command_run(arguments, rows):
    if arguments.tested:
        rows = [row for row in rows if row["test"] or row["waiver"]]
    if arguments.no_proofs:
        # Listed, so that the rows left out are seen
        for row in rows:
            if row["test"].startswith("eqy "):
                print("%-4s proved equivalent with %s, not proved again in this run"
                      % (row["id"], row["test"]))
        rows = [row for row in rows if not row["test"].startswith("eqy ")]
    if arguments.units:
        chosen = [row for row in rows if unit_of(pathlib.Path(row["file"])) in arguments.units]
    elif arguments.all:
        chosen = rows
    else:
        chosen = [row for row in rows if row["id"] in arguments.ids]
        missing = set(arguments.ids) - {row["id"] for row in chosen}
        if missing:
            print("not in the table: %s" % " ".join(sorted(missing)))
            return 1
    if not chosen:
        print("no rows chosen")
        return 1

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        futures = {pool.submit(run_row, row, arguments.timeout, arguments.base, arguments.proof_jobs): row
                   for row in chosen}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome, note, seconds = future.result()
            results[row["id"]] = outcome
            report(row, outcome, note, seconds)

    counts = {}
    for outcome in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    print("mutants: " + ", ".join("%s %d" % item for item in sorted(counts.items())))

    # Only kills, proofs of equivalence and waivers pass. A build error or a gone line is reported
    # so that the row gets removed from the table by hand.
    waived = sum(1 for row in rows if row["waiver"])
    bad = len(results) - sum(counts.get(outcome, 0) for outcome in (KILLED, EQUIVALENT, "waived"))
    if waived > MAX_WAIVED:
        print("%d mutants are waived, at most %d may be" % (waived, MAX_WAIVED))
        bad += 1
    return 1 if bad else 0


def command_try(arguments, rows):
    """Run one mutant against candidate tests, without touching the table."""
    row = next((row for row in rows if row["id"] == arguments.id), None)
    if row is None:
        print("not in the table: %s" % arguments.id)
        return 1
    folder, outcome, note, name = prepare(row, arguments.base)
    if folder is None:
        report(row, outcome, note, 0)
        return 1
    caught = []
    for index, test in enumerate(arguments.tests):
        start = time.time()
        outcome = run_test(folder, test, folder / ("try%d.log" % index), arguments.timeout,
                           name, arguments.proof_jobs)
        print("%-4s %-9s %4.0f s  %s" % (row["id"], outcome, time.time() - start, test),
              flush=True)
        if outcome in (KILLED, EQUIVALENT):
            caught.append(test)
            if arguments.first:
                break
    return 0 if caught else 1


def command_locate(arguments, rows):
    """Show where each row's old text is now; with --write, store the new lines."""
    bad = 0
    changed = 0
    for row in rows:
        name, number, note = locate(row, base=arguments.base)
        if number is None:
            bad += 1
        elif name != row["file"] or number != int(row["line"]):
            changed += 1
            if arguments.write:
                row["file"] = name
                row["line"] = str(number)
        if note or arguments.verbose:
            print("%-4s %-30s %s" % (row["id"], "%s:%s" % (row["file"], row["line"]),
                                     note or "in place"))
    if arguments.write and changed:
        write_table(rows, arguments.table)
        print("%d line numbers updated in %s" % (changed, arguments.table))
    else:
        print("%d rows moved, %d not found" % (changed, bad))
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", type=pathlib.Path, default=TABLE, help="mutant table")
    commands = parser.add_subparsers(dest="command", required=True)

    run = commands.add_parser("run", help="run rows against their tests")
    run.add_argument("ids", nargs="*", help="mutant ids, such as M07")
    run.add_argument("--all", action="store_true", help="run every row")
    run.add_argument("--units", nargs="+", help="run the rows of these units")
    run.add_argument("--tested", action="store_true",
                     help="only rows that have a test or a waiver")
    run.add_argument("--no-proofs", action="store_true",
                     help="leave out the rows proved equivalent")
    run.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    run.add_argument("--timeout", type=int, default=TEST_TIMEOUT, help="seconds per test")
    run.add_argument("--proof-jobs", type=int, default=1, help="partitions each proof runs at once")

    attempt = commands.add_parser("try", help="run one row against candidate tests")
    attempt.add_argument("id", help="mutant id")
    attempt.add_argument("tests", nargs="+", help="make arguments of each candidate test")
    attempt.add_argument("--first", action="store_true", help="stop at the first kill")
    attempt.add_argument("--timeout", type=int, default=TEST_TIMEOUT, help="seconds per test")
    attempt.add_argument("--proof-jobs", type=int, default=1, help="partitions each proof runs at once")

    where = commands.add_parser("locate", help="find each row's line in the current RTL")
    where.add_argument("--write", action="store_true", help="store moved line numbers")
    where.add_argument("--verbose", action="store_true", help="list rows in place too")

    arguments = parser.parse_args()
    arguments.table = arguments.table.resolve()
    arguments.base = table_commit(arguments.table)
    rows = read_table(arguments.table)
    if not rows:
        print("the mutant table is empty")
        return 1
    handler = {"run": command_run, "try": command_try, "locate": command_locate}
    return handler[arguments.command](arguments, rows)


if __name__ == "__main__":
    sys.exit(main())
