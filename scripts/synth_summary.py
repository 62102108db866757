#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# synth_summary.py: area, memory bits and timing after synthesis
# ----------------------------------------------------------------------------
"""Summarize an OpenROAD flow synthesis run from its reports.

Usage: synth_summary.py REPORT_DIR. A missing report or value is an error.
"""
import re
import sys
from pathlib import Path

NUMBER = r"[\d.]+(?:[Ee][+-]?\d+)?"
MACRO = re.compile(r"^\s*(\d+)\s+(?:" + NUMBER + r"\s+)?(fakeram7_(\d+)x(\d+))\s*$")


def find(pattern, text, what):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        raise SystemExit(f"synth_summary: {what} not found")
    return match.group(1)


def main(report_dir):
    reports = Path(report_dir)
    timing_file = reports / "1_Post_synthesis.rpt"
    stat_file = reports / "synth_stat.txt"
    for path in (timing_file, stat_file):
        if not path.is_file():
            raise SystemExit(f"synth_summary: {path} missing")
    timing = timing_file.read_text()
    stat = stat_file.read_text()

    area = find(r"Chip area for (?:top )?module .*?:\s*(" + NUMBER + ")", stat, "chip area")
    cells = find(r"^\s*(\d+)\s+(?:" + NUMBER + r"\s+)?cells\s*$", stat, "cell count")
    macros, bits = 0, 0
    for line in stat.splitlines():
        match = MACRO.match(line)
        if match:
            count, depth, width = int(match.group(1)), int(match.group(3)), int(match.group(4))
            macros += count
            bits += count * depth * width
    wns = find(r"^wns max (-?[\d.]+)", timing, "wns")
    tns = find(r"^tns max (-?[\d.]+)", timing, "tns")
    slack = find(r"^worst slack max (-?[\d.]+)", timing, "worst slack")
    period = find(r"period_min = ([\d.]+)", timing, "minimum period")

    print(f"cells            {cells}")
    print(f"area             {float(area):.1f} um^2 (standard cells and macros)")
    print(f"SRAM macros      {macros}")
    print(f"SRAM bits        {bits}")
    print(f"worst slack      {slack} ps (slow corner, data pins)")
    print(f"wns / tns        {wns} / {tns} ps")
    print(f"minimum period   {period} ps")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
