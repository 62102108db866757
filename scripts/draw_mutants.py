#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# draw_mutants.py: draws RTL lines and faults for the mutant table
# ----------------------------------------------------------------------------
"""Draw one-line RTL faults into dv/mutants/mutants.tsv.

Candidate lines come from rtl/**/*.v outside rtl/common and the include
files. A line is control when it holds an if or case condition, a ternary
select, or an assignment to a name that ends in one of CONTROL_SUFFIXES;
every other mutable line is datapath. Reset lines are left out, because a
broken reset fails every test and says nothing about the test of a unit. shuf with a fixed random source picks
half of the new rows from each class, and each line takes the first operator
of OPERATORS that applies to it. Existing rows are kept and new rows are
appended after them, on lines not already in the table.
"""
import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
TABLE = REPO / "dv" / "mutants" / "mutants.tsv"
HEADER = ("# Deliberate test bugs: scripts/run_mutants.py applies each row to a copy "
          "of the tree only, never to the sources.")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test"]
CONTROL_SUFFIXES = ("valid", "ready", "state", "ptr", "count", "cnt", "en", "busy",
                    "full", "empty", "stall", "last", "sel", "pending", "flag", "done",
                    "start", "wr", "rd", "push", "pop", "hit", "match", "level", "used",
                    "idx", "index")
SKIP = re.compile(r"^\s*(//|module\b|endmodule|input\b|output\b|inout\b|wire\b|reg\b|"
                  r"integer\b|genvar\b|localparam\b|parameter\b|for\b|`|\)|\(|end\b|begin\b|"
                  r"else\s*begin|default:|endcase|endgenerate|generate|endfunction|function)")


# ============================================================================
# Operators
# ============================================================================
def flip_comparison(text):
    for old, new in (("==", "!="), ("!=", "=="), (">=", ">"), (" > ", " >= "), (" < ", " >= ")):
        if old in text and (old != " > " or ">>" not in text):
            return text.replace(old, new, 1)
    return None


def swap_and_or(text):
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in text:
            return text.replace(old, new, 1)
    match = re.search(r"(?<![&|])([&|])(?![&|=])", text.split("//")[0])
    if match and "<=" in text or (match and "=" in text):
        symbol = match.group(1)
        return text[:match.start()] + ("|" if symbol == "&" else "&") + text[match.end():]
    return None


def invert_condition(text):
    match = re.search(r"\bif\s*\((.*)\)\s*(begin)?\s*$", text)
    if match:
        return text[:match.start(1)] + "!(" + match.group(1) + ")" + text[match.end(1):]
    return None


def outside_brackets(text, position):
    return text[:position].count("[") == text[:position].count("]")


def off_by_one(text):
    for match in re.finditer(r"(\d+)'d(\d+)", text):
        if outside_brackets(text, match.start()):
            width, value = int(match.group(1)), int(match.group(2))
            return text[:match.start()] + f"{width}'d{(value + 1) % (1 << width)}" + text[match.end():]
    for match in re.finditer(r"([+-]\s*)(\d+)\b(?!')", text):
        if outside_brackets(text, match.start()):
            return text[:match.start(2)] + str(int(match.group(2)) + 1) + text[match.end(2):]
    return None


def invert_bit(text):
    for old, new in (("1'b1", "1'b0"), ("1'b0", "1'b1")):
        if old in text:
            return text.replace(old, new, 1)
    return None


def swap_add_sub(text):
    match = re.search(r"(?<=\s)([+-])(?=\s)", text.split("//")[0])
    if match:
        return text[:match.start()] + ("-" if match.group(1) == "+" else "+") + text[match.end():]
    return None


OPERATORS = [
    ("flip_comparison", flip_comparison),
    ("invert_condition", invert_condition),
    ("swap_and_or", swap_and_or),
    ("off_by_one", off_by_one),
    ("invert_bit", invert_bit),
    ("swap_add_sub", swap_add_sub),
]


# ============================================================================
# Candidates
# ============================================================================
def classify(text):
    code = text.split("//")[0]
    if re.search(r"\bif\s*\(|\bcase\s*\(|\?", code):
        return "control"
    target = re.match(r"\s*(?:assign\s+)?([A-Za-z_][\w]*)", code)
    if target and target.group(1).lower().endswith(CONTROL_SUFFIXES):
        return "control"
    return "data"


def mutate(text):
    for name, operator in OPERATORS:
        new = operator(text)
        if new is not None and new != text:
            return name, new
    return None


def candidates():
    found = {"control": [], "data": []}
    for path in sorted((REPO / "rtl").rglob("*.v")):
        relative = path.relative_to(REPO)
        if relative.parts[1] in ("common", "include", "top"):
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if not text.strip() or SKIP.match(text) or "\t" in text or "rst_n" in text:
                continue
            if mutate(text) is None:
                continue
            found[classify(text)].append(f"{relative}:{number}")
    return found


def unit_test(file_name):
    """The unit test folder that exercises a file."""
    path = Path(file_name)
    folder = path.parts[1]
    if folder == "detect":
        for prefix, test in (("ovf_mf", "mf"), ("ovf_peak", "peak"), ("ovf_cluster", "cluster")):
            if path.name.startswith(prefix):
                return test
    if folder == "output":
        return "dma"
    return folder


def shuffled(items, seed, count):
    """shuf with a random source derived from the seed, so a draw repeats."""
    build = REPO / "build" / "mutants"
    build.mkdir(parents=True, exist_ok=True)
    source = build / "random_source"
    stream = b"".join(hashlib.sha256(f"{seed}:{block}".encode()).digest() for block in range(4096))
    source.write_bytes(stream)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


# ============================================================================
# Table
# ============================================================================
def read_table(table=None):
    table = table or TABLE
    if not table.is_file():
        return []
    rows = []
    for line in table.read_text().splitlines():
        if line.startswith("#") or not line.strip() or line.startswith("id\t"):
            continue
        rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(rows):
    lines = [HEADER, "\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(str(row[column]) for column in COLUMNS))
    TABLE.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=30, help="new rows, half of them control")
    parser.add_argument("--seed", default="ovf-mutants-1", help="random source seed")
    args = parser.parse_args()

    rows = read_table()
    taken = {f"{row['file']}:{row['line']}" for row in rows}
    pools = candidates()
    quotas = {"control": args.count // 2, "data": args.count - args.count // 2}
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for kind in ("control", "data"):
        pool = [item for item in pools[kind] if item not in taken]
        if len(pool) < quotas[kind]:
            raise SystemExit(f"draw_mutants: only {len(pool)} {kind} lines for {quotas[kind]} rows")
        for item in shuffled(pool, f"{args.seed}:{kind}:{len(rows)}", quotas[kind]):
            file_name, number = item.rsplit(":", 1)
            text = (REPO / file_name).read_text().splitlines()[int(number) - 1]
            operator, new = mutate(text)
            unit = unit_test(file_name)
            rows.append({
                "id": f"M{next_id:03d}", "unit": unit, "file": file_name, "line": number,
                "class": kind, "operator": operator, "old": text, "new": new,
                "test": f"python3 -m pytest dv/tests/unit/{unit} -q -x",
            })
            next_id += 1
    write_table(rows)
    print(f"draw_mutants: {len(rows)} rows in {TABLE.relative_to(REPO)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
