#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_mutants.py: applies each mutant to a copy and runs its test
# ----------------------------------------------------------------------------
"""Run the rows of dv/mutants/mutants.tsv.

Each distinct test command of the selected rows first runs on an unmutated
copy in build/mutants/baseline_<n>/. A row whose command fails there, or
passes no pytest entry, is "baseline failed" and is not mutated, because a
test that does not run or fails already would kill every mutant. Each other
row is applied to its own copy of the tree in build/mutants/<id>/ by exact
replacement of its old text on its line, and its test command runs there. A
failing test (a testbench cycle watchdog included) kills the mutant. A mutant
that does not build, whose line is gone, or whose test runs past the wall-clock
limit is undecided, never killed. Results go to build/mutants/results.tsv. The
exit status is non-zero when a selected mutant survives, is undecided or has a
failed baseline. OVF_BUILD_ROOT moves build/ to another folder.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import draw_mutants  # noqa: E402
import filelist  # noqa: E402

REPO = Path(__file__).resolve().parents[1]
ENABLED = REPO / "dv" / "mutants" / "enabled_units.txt"
WAIVERS = REPO / "dv" / "mutants" / "waivers.tsv"
EQUIVALENT = REPO / "dv" / "mutants" / "equivalent.tsv"
MAX_WAIVERS = 2
BUILD = Path(os.environ.get("OVF_BUILD_ROOT", REPO / "build")) / "mutants"
COPIED = ["rtl", "dv", "scripts", "Makefile", "pytest.ini"]


def enabled_units():
    if not ENABLED.is_file():
        raise SystemExit(f"run_mutants: {ENABLED.relative_to(REPO)} missing")
    units = []
    for line in ENABLED.read_text().splitlines():
        line = line.split("#")[0].strip()
        if line:
            units.append(line)
    return units


def waivers():
    """Rows shown equivalent to the design, with the reason for each."""
    waived = {}
    if WAIVERS.is_file():
        for line in WAIVERS.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            row_id, reason = line.split("\t", 1)
            waived[row_id] = reason
    if len(waived) > MAX_WAIVERS:
        raise SystemExit(f"run_mutants: {len(waived)} waivers, at most {MAX_WAIVERS} allowed")
    return waived


def equivalence_rows():
    """Rows checked with eqy instead of a test: id, top module, its file list."""
    rows = {}
    if EQUIVALENT.is_file():
        for line in EQUIVALENT.read_text().splitlines():
            if line.startswith("#") or not line.strip():
                continue
            row_id, top, filelist_name = line.split("\t")[:3]
            rows[row_id] = (top, filelist_name)
    return rows


def prove_equivalent(tree, row, top, filelist_name, log, timeout):
    """eqy between the module in the sources and in the mutated copy, at the test size."""
    def read(root):
        saved = filelist.REPO
        sources, includes = [], []
        try:
            filelist.REPO = root
            filelist.expand(filelist_name, sources, includes)
        finally:
            filelist.REPO = saved
        return ("read_slang " + " ".join(f"-I{d}" for d in includes) + " "
                + " ".join(str(s) for s in sources)
                + f" --top {top} -U SYNTHESIS -G N_CHAN=64 -G N_DM=128 -G STREAM_WORDS=6144\n"
                + f"prep -top {top}\n")
    work = tree / "eqy"
    work.mkdir(exist_ok=True)
    (work / "mutant.eqy").write_text("[gold]\n" + read(REPO) + "\n[gate]\n" + read(tree)
                                     + "\n[strategy sat]\nuse sat\ndepth 5\n")
    env = dict(os.environ, TMPDIR="/tmp")
    try:
        result = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work, env=env, stdout=log,
                                stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "timeout"
    return "equivalent" if result.returncode == 0 else "unproved"


def copy_tree(target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build", "results.xml")
    for name in COPIED:
        source = REPO / name
        if source.is_dir():
            shutil.copytree(source, target / name, ignore=ignore)
        elif source.is_file():
            shutil.copy2(source, target / name)


def unit_sources(tree, folder):
    """Sources and include directories of the lists of one rtl/ folder, inside the copy."""
    lists = sorted((tree / "rtl" / folder).glob("*.f"))
    if not lists:
        return None, None
    sources, includes = [], []
    saved = filelist.REPO
    try:
        filelist.REPO = tree
        for path in lists:
            filelist.expand(str(path.relative_to(tree)), sources, includes)
    finally:
        filelist.REPO = saved
    return sources, includes


def builds(tree, folder, log):
    """Verilator must parse and elaborate the mutated unit without an error."""
    sources, includes = unit_sources(tree, folder)
    if sources is None:
        log.write(f"no file list in rtl/{folder}\n")
        return False
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-Wno-MULTITOP"] + [f"-I{d}" for d in includes] + [str(s) for s in sources]
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    log.write("$ " + " ".join(command) + "\n" + result.stdout + result.stderr)
    return result.returncode == 0


def passed_entries(log_path):
    """pytest entries passed, or None when a test failed or no summary was printed."""
    text = log_path.read_text(errors="replace") if log_path.is_file() else ""
    summaries = [line for line in text.splitlines()
                 if re.search(r"\b\d+ (passed|failed|errors?|skipped|deselected|xfailed)\b", line)
                 and " in " in line]
    if not summaries:
        return None
    last = summaries[-1]
    if re.search(r"\b\d+ (failed|errors?|xpassed)\b", last):
        return None
    found = re.search(r"\b(\d+) passed\b", last)
    return int(found.group(1)) if found else 0


def run_test(tree, command, log, timeout):
    """Run a test command in a tree copy; return (exit status or None on timeout, seconds)."""
    # Each copy builds in its own folder, whatever OVF_BUILD_ROOT the caller
    # set, because copies that shared one build would run each other's model.
    env = dict(os.environ, PYTHONDONTWRITEBYTECODE="1", OVF_BUILD_ROOT=str(tree / "build"))
    start = time.monotonic()
    try:
        result = subprocess.run(command, shell=True, cwd=tree, env=env, stdout=log,
                                stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return None, time.monotonic() - start
    return result.returncode, time.monotonic() - start


def run_baseline(number, command, timeout):
    """Run one test command on an unmutated copy; return (ok, reason, seconds)."""
    name = f"baseline_{number}"
    tree = BUILD / name
    copy_tree(tree)
    log_path = BUILD / f"{name}.log"
    with open(log_path, "w") as log:
        log.write(f"$ {command}\n")
        log.flush()
        status, elapsed = run_test(tree, command, log, timeout)
    if status is None:
        return False, "timeout", elapsed
    passed = passed_entries(log_path)
    if status != 0:
        return False, f"exit status {status}", elapsed
    if not passed:
        return False, "no test passed", elapsed
    return True, f"{passed} passed", elapsed


def run_row(row, timeout):
    tree = BUILD / row["id"]
    copy_tree(tree)
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / f"{row['id']}.log", "w") as log:
        target = tree / row["file"]
        if not target.is_file():
            return "line gone", 0.0
        lines = target.read_text().split("\n")
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index] != row["old"]:
            # Edits above a drawn line move it; the row applies to the nearest
            # line that still holds its text.
            matches = [number for number, text in enumerate(lines) if text == row["old"]]
            if not matches:
                log.write("old text not found in the file\n")
                return "line gone", 0.0
            index = min(matches, key=lambda number: abs(number - index))
            log.write(f"old text moved to line {index + 1}\n")
        lines[index] = row["new"]
        target.write_text("\n".join(lines))
        if not builds(tree, Path(row["file"]).parts[1], log):
            return "build error", 0.0
        equivalent = equivalence_rows()
        if row["id"] in equivalent:
            start = time.monotonic()
            top, filelist_name = equivalent[row["id"]]
            log.flush()
            return prove_equivalent(tree, row, top, filelist_name, log, timeout), time.monotonic() - start
        log.flush()
        status, elapsed = run_test(tree, row["test"], log, timeout)
        if status is None:
            return "timeout", elapsed
        return ("killed" if status != 0 else "survived"), elapsed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--all", action="store_true", help="every row, not only enabled units")
    parser.add_argument("--id", action="append", default=[], help="run these rows only")
    parser.add_argument("--jobs", type=int, default=min(4, os.cpu_count() or 1))
    parser.add_argument("--timeout", type=float, default=1200.0, help="wall-clock seconds per row")
    parser.add_argument("--keep", action="store_true", help="keep the copies")
    parser.add_argument("--table", type=Path, help="another table of the same columns")
    args = parser.parse_args()

    units = enabled_units()
    if not (args.all or args.id or units):
        print("run_mutants: no unit enabled in dv/mutants/enabled_units.txt")
        return 0
    rows = draw_mutants.read_table(args.table)
    if not rows:
        raise SystemExit(f"run_mutants: {args.table or 'dv/mutants/mutants.tsv'} has no rows")
    if args.id:
        rows = [row for row in rows if row["id"] in args.id]
    elif not args.all:
        rows = [row for row in rows if row["unit"] in units]
    if not rows:
        raise SystemExit("run_mutants: no rows of the selected units or ids")

    waived = waivers()
    BUILD.mkdir(parents=True, exist_ok=True)
    proved = equivalence_rows()
    commands = sorted({row["test"] for row in rows
                       if row["id"] not in waived and row["id"] not in proved})

    # The baselines are queued ahead of every row, so a row that waits for
    # its baseline never holds up one that has not started.
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baselines = {command: pool.submit(run_baseline, number, command, args.timeout)
                     for number, command in enumerate(commands)}

        def outcome(row):
            if row["id"] in waived:
                return "waived", 0.0
            if row["id"] not in proved and not baselines[row["test"]].result()[0]:
                return "baseline failed", 0.0
            return run_row(row, args.timeout)

        futures = [pool.submit(outcome, row) for row in rows]
        for number, command in enumerate(commands):
            ok, reason, seconds = baselines[command].result()
            print(f"baseline_{number}  {'passed' if ok else 'FAILED'} ({reason}, {seconds:.0f} s): "
                  f"{command}")
            if ok and not args.keep:
                shutil.rmtree(BUILD / f"baseline_{number}", ignore_errors=True)
        outcomes = [future.result() for future in futures]

    lines = ["id\tunit\tclass\toperator\tresult\tseconds"]
    counts = {}
    for row, (result, seconds) in zip(rows, outcomes):
        counts[result] = counts.get(result, 0) + 1
        lines.append(f"{row['id']}\t{row['unit']}\t{row['class']}\t{row['operator']}\t{result}\t{seconds:.0f}")
        print(f"{row['id']}  {row['unit']:<10} {row['class']:<8} {result}")
        if not args.keep and result in ("killed", "equivalent"):
            shutil.rmtree(BUILD / row["id"], ignore_errors=True)
    (BUILD / "results.tsv").write_text("\n".join(lines) + "\n")
    summary = ", ".join(f"{count} {result}" for result, count in sorted(counts.items()))
    print(f"run_mutants: {len(rows)} mutants: {summary}")
    settled = counts.get("killed", 0) + counts.get("waived", 0) + counts.get("equivalent", 0)
    return 0 if settled == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
