#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# pnr_stamp.py: clears a block's layout when its inputs change
# ----------------------------------------------------------------------------
"""Clear a block's flow folders when the hash of its layout inputs changes."""
import argparse
import hashlib
import shutil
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
def input_hash(filelist, params):
    digest = hashlib.sha256()
    digest.update(("params " + " ".join(params.split()) + "\n").encode())
    for path in flow_inputs(filelist):
        if not path.is_file():
            raise SystemExit(f"pnr_stamp.py: {path} not found")
        digest.update(f"{path.relative_to(REPO)} {hashlib.sha256(path.read_bytes()).hexdigest()}\n".encode())
    return digest.hexdigest()


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("work_home", type=Path)
    parser.add_argument("block")
    parser.add_argument("filelist")
    parser.add_argument("params", help="the block's parameter set, empty for the test size")
    args = parser.parse_args()

    stamp = args.work_home / f"{args.block}.stamp"
    new = input_hash(args.filelist, args.params)
    old = stamp.read_text().strip() if stamp.is_file() else None
    if old == new:
        return 0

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
