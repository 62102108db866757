#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_coverage.py: Verilator coverage run, merge and checks
# ----------------------------------------------------------------------------
"""Merge the Verilator coverage data of make test and check the figures.

make test builds every simulator with coverage and leaves one data file a
simulation run in build/coverage/data, with pytest's exit status in
build/coverage/tests.status. verilator_coverage merges the data and writes an
lcov trace, the exclusions of dv/coverage/exclusions.txt are taken out of the
rtl/ records, and lcov sums lines and branches. The cover points are the names
in the cover point table of doc/verification.rst, looked up in the merged
data. The exit status is non-zero when the data or its status is missing, the
tests that wrote it failed or did not finish, a figure is below the target, a
cover point is missed, or an exclusion no longer matches its line.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
RTL = REPO / "rtl"
EXCLUSIONS = REPO / "dv" / "coverage" / "exclusions.txt"
PLAN = REPO / "doc" / "verification.rst"
TARGET = 90.0
LCOV_RC = ["--rc", "branch_coverage=1"]
BUILD = Path(os.environ.get("OVF_BUILD_ROOT", REPO / "build")) / "coverage"


# ============================================================================
# Merge and exclusions
# ============================================================================
def tool(command):
    result = subprocess.run(command, cwd=REPO, capture_output=True, text=True)
    if result.returncode != 0:
        raise SystemExit(f"coverage: {' '.join(command[:2])} failed\n{result.stdout}{result.stderr}")
    return result.stdout


def read_exclusions():
    """Rows of file, exact line text and reason, tab separated."""
    if not EXCLUSIONS.is_file():
        raise SystemExit(f"coverage: {EXCLUSIONS.relative_to(REPO)} is missing")
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not all(field.strip() for field in fields):
            raise SystemExit(f"coverage: exclusions line {number} is not file, text and reason")
        rows.append((fields[0].strip(), fields[1].strip(), fields[2].strip()))
    return rows


def excluded_lines(rows):
    """Line numbers of each file that an exclusion row matches.

    A text of the form "first .. last" takes every line from each line that
    reads first through the next line that reads last.
    """
    lines = {}
    stale = []
    for name, text, _ in rows:
        path = REPO / name
        source = [line.strip() for line in path.read_text().splitlines()] if path.is_file() else []
        first, _, last = text.partition(" .. ")
        numbers = []
        for index, line in enumerate(source):
            if line != first:
                continue
            if not last:
                numbers.append(index + 1)
                continue
            end = next((later for later in range(index, len(source)) if source[later] == last), None)
            if end is not None:
                numbers.extend(range(index + 1, end + 2))
        if not numbers:
            stale.append(f"{name}: {text}")
        lines.setdefault(str(path), set()).update(numbers)
    return lines, stale


def split_rtl_trace(info, excluded):
    """rtl/ records of the merged trace, one trace per unit, exclusions taken out.

    The LF, LH, BRF and BRH totals are dropped, and lcov counts them again
    from the remaining DA and BRDA records.
    """
    units = {}
    record = None
    for line in info.read_text().splitlines():
        if line.startswith("SF:"):
            path = Path(line[3:])
            record = None
            if path.is_relative_to(RTL):
                unit = path.relative_to(RTL).parts[0]
                record = [line]
                units.setdefault(unit, []).append(record)
                skip = excluded.get(str(path), set())
            continue
        if record is None:
            continue
        if line.startswith(("LF:", "LH:", "BRF:", "BRH:")):
            continue
        if line.startswith(("DA:", "BRDA:")):
            number = int(line.split(":", 1)[1].split(",", 1)[0])
            if number in skip:
                continue
        record.append(line)
    traces = {}
    for unit, records in units.items():
        trace = BUILD / f"rtl_{unit}.info"
        trace.write_text("\n".join("\n".join(record) for record in records) + "\n")
        traces[unit] = trace
    return traces


def summary(trace):
    """Lines and branches hit and found, as lcov counts them."""
    text = tool(["lcov", "--summary", str(trace)] + LCOV_RC)
    figures = {}
    for kind in ("lines", "branches"):
        found = re.search(rf"{kind}\.+: [\d.]+% \((\d+) of (\d+) ", text)
        if not found:
            raise SystemExit(f"coverage: no {kind} figure in the lcov summary of {trace.name}")
        figures[kind] = (int(found.group(1)), int(found.group(2)))
    return figures


def percent(hit, found):
    return 100.0 * hit / found if found else 0.0


# ============================================================================
# Cover points
# ============================================================================
def planned_cover_points():
    """Names in the first column of the cover point table of the test plan."""
    text = PLAN.read_text().splitlines()
    try:
        start = text.index("Cover points")
    except ValueError:
        raise SystemExit("coverage: no Cover points section in the test plan")
    names = []
    rules = 0
    for line in text[start + 2:]:
        if line.startswith("="):
            if not line.strip("= "):
                rules += 1
                if rules == 3:
                    break
                continue
            break
        found = re.match(r"``(\w+)``", line)
        if rules == 2 and found:
            names.append(found.group(1))
    if not names:
        raise SystemExit("coverage: the cover point table of the test plan lists no names")
    return names


def cover_hits(merged):
    """Hits of every user cover point by name, summed over instances."""
    hits = {}
    for line in merged.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, count = line[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        if fields.get("t") == "user":
            name = fields.get("o", "")
            hits[name] = hits.get(name, 0) + int(count)
    return hits


# ============================================================================
# Main
# ============================================================================
def tests_status():
    """Why the tests that wrote the data do not count, or None when they passed."""
    path = BUILD / "tests.status"
    if not path.is_file():
        raise SystemExit(f"coverage: no {path.name} in {BUILD}, run make test first")
    text = path.read_text().strip()
    if text == "running":
        return "the make test run that wrote the data did not finish"
    if text != "0":
        return f"the make test run that wrote the data failed (pytest status {text})"
    return None


def check(data):
    dat_files = sorted(data.glob("*.dat")) if data.is_dir() else []
    if not dat_files:
        raise SystemExit(f"coverage: no coverage data in {data}, run make test first")
    merged = BUILD / "merged.dat"
    info = BUILD / "merged.info"
    tool(["verilator_coverage", "--write", str(merged)] + [str(path) for path in dat_files])
    tool(["verilator_coverage", "--write-info", str(info), str(merged)])

    rows = read_exclusions()
    excluded, stale = excluded_lines(rows)
    traces = split_rtl_trace(info, excluded)
    if not traces:
        raise SystemExit("coverage: the merged data holds no rtl/ file")
    total = BUILD / "rtl.info"
    total.write_text("".join(trace.read_text() for trace in traces.values()))

    ok = True
    print(f"coverage: {len(dat_files)} data files, {len(rows)} exclusions")
    print(f"{'unit':<12}{'lines':>22}{'branches':>22}")
    for unit, trace in sorted(traces.items()) + [("total", total)]:
        figures = summary(trace)
        cells = []
        for kind in ("lines", "branches"):
            hit, found = figures[kind]
            cells.append(f"{percent(hit, found):6.1f}% {hit:>6}/{found:<6}")
        print(f"{unit:<12}{cells[0]:>22}{cells[1]:>22}")
        if unit == "total":
            for kind in ("lines", "branches"):
                value = percent(*figures[kind])
                if value < TARGET:
                    print(f"coverage: {kind} {value:.1f}% below the target of {TARGET:.0f}%")
                    ok = False
    for entry in stale:
        print(f"coverage: exclusion matches no line: {entry}")
        ok = False

    hits = cover_hits(merged)
    for name in planned_cover_points():
        count = hits.get(name)
        state = "not built" if count is None else ("hit" if count else "missed")
        print(f"cover point {name:<28} {state:<10} {count or 0}")
        ok = ok and bool(count)

    if shutil.which("genhtml"):
        subprocess.run(["genhtml", "-q", "--branch-coverage", "-o", str(BUILD / "html"), str(total)],
                       cwd=REPO, capture_output=True)
    return ok


def main():
    global BUILD
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--home", type=Path, help="folder of the data and status (build/coverage)")
    args = parser.parse_args()
    if args.home:
        BUILD = args.home.resolve()
    for command in ("verilator_coverage", "lcov"):
        if not shutil.which(command):
            raise SystemExit(f"coverage: {command} is not installed")

    problem = tests_status()
    if problem:
        print(f"coverage: {problem}")
    ok = check(BUILD / "data")
    passed = ok and not problem
    print(f"coverage: {'passed' if passed else 'FAILED'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
