#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_elab.py: fails on latches, loops and bad drivers
# ----------------------------------------------------------------------------
"""Check the report of scripts/elab.tcl.

Latches are allowed only inside ovf_clock_gate. The yosys check section must
end in a problem count of zero. A missing section or a line that cannot be
parsed fails the check.
"""
import re
import sys
from pathlib import Path

ALLOWED_LATCH_MODULE = re.compile(r"^(\$paramod.*\\)?ovf_clock_gate(\$.*)?$")
SUMMARY = re.compile(r"^Found and reported (\d+) problems\.$")
CHECK_LINES = (
    re.compile(r"^\d+(\.\d+)*\. Executing CHECK pass"),
    re.compile(r"^Checking module "),
    re.compile(r"^Warning: "),
    re.compile(r"^\s+\S"),
)


def sections(lines):
    found, name = {}, None
    for line in lines:
        if line.startswith("== "):
            name = line[3:].strip()
            found[name] = []
        elif name is not None:
            found[name].append(line)
    return found


def main(path):
    report = Path(path)
    if not report.is_file():
        print(f"check_elab: report {path} missing")
        return 1
    parts = sections(report.read_text().splitlines())
    errors = []
    for name in ("latches", "check", "end"):
        if name not in parts:
            errors.append(f"section '{name}' missing")
    if errors:
        print("check_elab: " + "; ".join(errors))
        return 1

    latches = 0
    for line in parts["latches"]:
        if not line.strip():
            continue
        if "/" not in line:
            errors.append(f"cannot parse latch line: {line}")
            continue
        module, cell = line.strip().split("/", 1)
        latches += 1
        if not ALLOWED_LATCH_MODULE.match(module):
            errors.append(f"unintended latch {cell} in {module}")

    problems = None
    warnings = []
    for line in parts["check"]:
        if not line.strip():
            continue
        match = SUMMARY.match(line.strip())
        if match:
            problems = int(match.group(1))
        elif any(pattern.match(line) for pattern in CHECK_LINES):
            if line.startswith("Warning: "):
                warnings.append(line)
        else:
            errors.append(f"cannot parse check line: {line}")
    if problems is None:
        errors.append("check summary line missing")
    elif problems:
        errors.append(f"{problems} problems (loops, undriven or multiply driven nets)")
        errors += warnings

    for error in errors:
        print(f"check_elab: {error}")
    print(f"check_elab: {latches} latches (clock gates), "
          f"{problems if problems is not None else '?'} check problems")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1] if len(sys.argv) > 1 else "build/elab/elab.rpt"))
