#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# pnr_stamp.py: clears a block's layout when its inputs change
# ----------------------------------------------------------------------------
"""Clear a block's flow folders when the hash of its layout inputs changes.

With --check, only tell whether the block's stamp matches its inputs now, so
that results laid out from other inputs are never signed off.
"""
import argparse
import hashlib
import os
import shutil
import subprocess
import sys
from pathlib import Path

from filelist import REPO, expand

PLATFORM = "asap7"
FLOW_FOLDERS = ("logs", "objects", "reports", "results")


def flow_inputs(filelist):
    sources, includes = [], []
    expand(filelist, sources, includes)
    files = [REPO / "syn" / "config.mk", REPO / "syn" / "constraint.sdc",
             *sorted((REPO / "syn").glob("*.tcl")), REPO / "scripts" / "pnr_report.tcl",
             REPO / "scripts" / "cut_glue.py", *sources]
    for directory in includes:
        if not directory.is_dir():
            raise SystemExit(f"pnr_stamp.py: include directory {directory} not found")
        files += sorted(path for path in directory.rglob("*") if path.is_file())
    return files


# The flow names its folders by block and size only and rebuilds by file
# time, so a new parameter set, setting or source would reuse older results.
def tool_versions():
    """The flow's tools and platform settings, which the repository does not hold."""
    lines = []
    for command in (["openroad", "-version"], ["yosys", "-V"]):
        try:
            result = subprocess.run(command, capture_output=True, text=True, timeout=60)
        except (OSError, subprocess.TimeoutExpired) as error:
            raise SystemExit(f"pnr_stamp.py: {command[0]} did not run: {error}")
        lines.append(f"{command[0]} {result.stdout.strip()}")
    platform = Path(os.environ.get("FLOW_HOME", "")) / "platforms" / PLATFORM / "config.mk"
    if not platform.is_file():
        raise SystemExit(f"pnr_stamp.py: platform settings {platform} not found (FLOW_HOME)")
    lines.append(f"platform {hashlib.sha256(platform.read_bytes()).hexdigest()}")
    return "\n".join(lines) + "\n"


def input_hash(filelist, params):
    digest = hashlib.sha256()
    digest.update(("params " + " ".join(params.split()) + "\n").encode())
    digest.update(tool_versions().encode())
    for path in flow_inputs(filelist):
        if not path.is_file():
            raise SystemExit(f"pnr_stamp.py: {path} not found")
        digest.update(f"{path.relative_to(REPO)} {hashlib.sha256(path.read_bytes()).hexdigest()}\n".encode())
    return digest.hexdigest()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0], allow_abbrev=False)
    parser.add_argument("--check", action="store_true",
                        help="exit 1 unless the stamp matches the inputs, and clear nothing")
    parser.add_argument("work_home", type=Path)
    parser.add_argument("block")
    parser.add_argument("filelist")
    parser.add_argument("params", help="the block's parameter set and cut list, empty for the test size")
    args = parser.parse_args()

    stamp = args.work_home / f"{args.block}.stamp"
    new = input_hash(args.filelist, args.params)
    old = stamp.read_text().strip() if stamp.is_file() else None
    if old == new:
        return 0
    if args.check:
        state = "has no stamp" if old is None else "was laid out from other inputs"
        print(f"{args.block}: FAIL, {state}" + ("" if old is None else " than the present ones"))
        return 1

    print(f"{args.block}: layout inputs changed, clearing its flow folders")
    for folder in FLOW_FOLDERS:
        path = args.work_home / folder / PLATFORM / f"{args.block}_test"
        if path.exists():
            shutil.rmtree(path)
    args.work_home.mkdir(parents=True, exist_ok=True)
    stamp.write_text(new + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
