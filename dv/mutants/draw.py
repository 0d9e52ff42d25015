#!/usr/bin/env python3
"""Draw RTL lines for mutation testing and add them to mutants.tsv."""

import argparse
import hashlib
import pathlib
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ("id", "file", "line", "old", "new", "test", "waiver")

HEADER = """\
# Mutants: deliberate one-line test bugs. Each is applied to a copy of the
# RTL in build/mutants/<id>/ by run_mutants.py, never to the product. The test
# column holds the make arguments, run from the top of the copy, of the test
# that must fail on the mutant by a check, an assertion, the cycle watchdog
# or a failed proof. A waiver holds the reason a surviving mutant is accepted.
# The line column is exact at the commit that last wrote this table, and
# "run_mutants.py locate --write" moves it after edits to the RTL.
"""

UNITS = ("fe", "cdc", "tr", "eq", "pal", "foe", "cpe", "det", "dif", "ctl", "mon", "csr")
CONTROL_UNITS = ("ctl", "csr", "mon")
CONTROL_WORDS = re.compile(
    r"state|valid|count|cfg|commit|frame|lock|slip|acq|erase|enable|load|clear|force"
    r"|mark|timeout|hold|flag|mode|select|swap|pointer|ptr|addr|we_|ce_|ready|pend|arm"
)
# Control words that hold for one unit alone (cdc's table access and
# saturation flags). They stay out of CONTROL_WORDS, so that adding a unit
# leaves the pools of the others as they were.
UNIT_CONTROL_WORDS = {
    "cdc": re.compile(r"in_range|index|standby|clipped|saturated"),
}
SKIPPED_STARTS = (
    "module", "endmodule", "input", "output", "logic", "localparam", "parameter",
    "typedef", "import", "function", "endfunction", "always_ff", "always_comb",
    "begin", "end", "else", "case", "endcase", "default", "for ", "`", "genvar",
    ")", "(", "#(",
)
CHECK_WORDS = ("assert", "assume", "cover", "$error", "$display", "$fatal")
ELABORATION_WORDS = ("rst_ni", ": g_", "_latency(")

# Fixed operator list: name, pattern, replacement. The first match in the
# line is replaced. Spaced operators only, because the formatter spaces
# binary operators and packs index arithmetic, and " <= " is never touched
# since it is also the nonblocking assignment.
OPERATORS = (
    ("eq-to-ne", r" == ", " != "),
    ("ne-to-eq", r" != ", " == "),
    ("and-to-or", r" && ", " || "),
    ("or-to-and", r" \|\| ", " && "),
    ("lt-to-le", r" < ", " <= "),
    ("gt-to-ge", r" > ", " >= "),
    ("ge-to-gt", r" >= ", " > "),
    ("add-to-sub", r" \+ ", " - "),
    ("sub-to-add", r" - ", " + "),
    ("drop-not", r"!(?!=)", ""),
    ("band-to-bor", r" & ", " | "),
    ("bor-to-band", r" \| ", " & "),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("ashr-to-lshr", r" >>> ", " >> "),
    ("xor-to-xnor", r" \^ ", " ~^ "),
)


def unit_of(path):
    match = re.fullmatch(r"tdr_([a-z]+)(_[a-z0-9_]+)?\.sv", path.name)
    if match and match.group(1) in UNITS and not path.name.endswith("_pkg.sv"):
        return match.group(1)
    return None


def code_of(text):
    return text.split("//", 1)[0].rstrip()


def operators_for(code):
    return [(name, pattern, replacement) for name, pattern, replacement in OPERATORS
            if re.search(pattern, code)]


def generate_conditions(source):
    """Numbers of the lines of generate conditions that run over several lines."""
    numbers = set()
    start = None
    depth = 0
    for number, text in enumerate(source.splitlines(), start=1):
        code = code_of(text).strip()
        if start is None and re.match(r"(end else )?if \(", code):
            start = number
            depth = 0
        if start is None:
            continue
        depth += code.count("(") - code.count(")")
        if depth <= 0:
            if number > start and ": g_" in code:
                numbers.update(range(start, number + 1))
            start = None
    return numbers


def lines_of(path):
    """Yield (number, code) for the lines of logic that a fault can change.

    Elaboration-time text is left out: parameters and their continuation
    lines, functions that return an int or build a parameter, generate
    conditions and parameter overrides. Reset branches, comments and
    assertions are left out too.
    """
    source = path.read_text()
    conditions = generate_conditions(source)
    constant_functions = set(re.findall(r"localparam[^;=]*=\s*(\w+)\s*\(", source))
    skipping = None
    statement = ""
    for number, text in enumerate(source.splitlines(), start=1):
        code = code_of(text)
        stripped = code.strip()
        if not stripped:
            continue
        if skipping == "function":
            if stripped.startswith("endfunction"):
                skipping = None
            continue
        function = re.match(r"function\s+automatic\s+(\w+)\s+(\w+)", stripped)
        if function and (function.group(1) in ("int", "integer")
                         or function.group(2) in constant_functions):
            skipping = "function"
            continue
        if skipping == "assertion":
            skipping = None if stripped.endswith(")") or stripped.endswith(";") else skipping
            continue
        if stripped.startswith("`TDR_"):
            skipping = None if stripped.endswith(")") else "assertion"
            continue
        if skipping == "reset":
            if stripped.startswith("end"):
                skipping = None
            continue
        if re.match(r"(end else )?if \(!rst_ni\)", stripped):
            skipping = "reset"
            continue
        if not statement:
            statement = stripped
        ends = stripped.endswith((";", "begin", "end", "else", ")", ","))
        elaboration = statement.startswith(("localparam", "parameter", "typedef"))
        if ends:
            statement = ""
        if elaboration or number in conditions or stripped.startswith(SKIPPED_STARTS):
            continue
        if any(word in stripped for word in CHECK_WORDS + ELABORATION_WORDS):
            continue
        if re.match(r"\.[A-Z][A-Z0-9_]*\s*\(", stripped):
            continue
        if operators_for(code):
            yield number, code


def candidates(units=None):
    control = []
    datapath = []
    for path in sorted((ROOT / "rtl").glob("tdr_*.sv")):
        unit = unit_of(path)
        if unit is None or (units and unit not in units):
            continue
        unit_words = UNIT_CONTROL_WORDS.get(unit)
        for number, code in lines_of(path):
            key = "%s:%d" % (path.relative_to(ROOT), number)
            if (unit in CONTROL_UNITS or CONTROL_WORDS.search(code)
                    or (unit_words and unit_words.search(code))):
                control.append(key)
            else:
                datapath.append(key)
    return control, datapath


def shuffled(items, seed):
    # A random source derived from the seed makes the same RTL give the same draw
    if not items:
        return []
    with tempfile.NamedTemporaryFile() as source:
        block = seed.encode()
        for _ in range(4096):
            block = hashlib.sha256(block).digest()
            source.write(block)
        source.flush()
        result = subprocess.run(["shuf", "--random-source=" + source.name],
                                input="\n".join(items) + "\n", capture_output=True,
                                text=True, check=True)
    return result.stdout.split()


def read_table(table=TABLE):
    rows = []
    if table.exists():
        for text in table.read_text().splitlines():
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows, table):
    lines = [HEADER.rstrip("\n"), "\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(row[column] for column in COLUMNS))
    table.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=30, help="rows to add (even)")
    parser.add_argument("--pool", choices=("both", "control", "datapath"), default="both",
                        help="draw half from each pool, or every row from one")
    parser.add_argument("--seed", default="tdr-mutants", help="random source seed")
    parser.add_argument("--table", type=pathlib.Path, default=TABLE, help="table to extend")
    parser.add_argument("--units", nargs="+", choices=UNITS,
                        help="draw from these units' files only, such as a newly landed unit")
    arguments = parser.parse_args()

    # Rows already drawn stay, so a later draw only adds rows. Half of the
    # new lines come from control logic, half from the datapath, unless a
    # removed row left one pool short and the draw refills that pool alone.
    rows = read_table(arguments.table)
    taken = {"%s:%s" % (row["file"], row["line"]) for row in rows}
    control, datapath = candidates(arguments.units)
    wanted = {"control": arguments.count // 2, "datapath": arguments.count // 2}
    if arguments.pool != "both":
        wanted = {"control": 0, "datapath": 0}
        wanted[arguments.pool] = arguments.count
    draws = []
    for pool, name in ((control, "control"), (datapath, "datapath")):
        if not wanted[name]:
            continue
        fresh = [key for key in shuffled(pool, arguments.seed + name) if key not in taken]
        draws += fresh[:wanted[name]]
        if len(fresh) < wanted[name]:
            print("only %d %s lines are left to draw" % (len(fresh), name))

    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for key in draws:
        file_name, number = key.rsplit(":", 1)
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        code = code_of(text)
        choices = operators_for(code)
        _, pattern, replacement = choices[next_id % len(choices)]
        mutated = re.sub(pattern, replacement, code, count=1) + text[len(code):]
        rows.append({"id": "M%02d" % next_id, "file": file_name, "line": number,
                     "old": text.strip(), "new": mutated.strip(), "test": "", "waiver": ""})
        next_id += 1
    write_table(rows, arguments.table)
    print("%d rows added, %d in the table" % (len(draws), len(rows)))


if __name__ == "__main__":
    main()
