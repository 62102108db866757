#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# filelist.py: expands a .f file list for make and yosys
# ----------------------------------------------------------------------------
"""Print the sources or include directories of a .f list, as absolute paths.

Paths in a list are relative to the repository root; nested lists are read
with -f. A missing list or source is an error, so that no build silently
drops a file.
"""
import argparse
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]


def expand(name, sources, includes):
    path = REPO / name
    if not path.is_file():
        raise SystemExit(f"filelist.py: file list {name} not found")
    for raw in path.read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            directory = REPO / line[len("+incdir+"):]
            if directory not in includes:
                includes.append(directory)
        elif line.startswith("-f "):
            expand(line[3:].strip(), sources, includes)
        else:
            source = REPO / line
            if not source.is_file():
                raise SystemExit(f"filelist.py: {line} (listed in {name}) not found")
            if source not in sources:
                sources.append(source)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("filelist")
    parser.add_argument("--includes", action="store_true", help="print include directories")
    args = parser.parse_args()
    sources, includes = [], []
    expand(args.filelist, sources, includes)
    print(" ".join(str(p) for p in (includes if args.includes else sources)))


if __name__ == "__main__":
    sys.exit(main())
