#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# synth_summary.py: area, memory bits and timing after synthesis
# ----------------------------------------------------------------------------
"""Summarize an OpenROAD flow synthesis run from its reports.

Usage: synth_summary.py REPORT_DIR. A missing report or value, or a negative worst
slack, is an error.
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


def worst_path(timing):
    """Return the start, end, cell count and widest net of the worst setup path."""
    lines = timing.splitlines()
    heads = [i for i, line in enumerate(lines) if line.rstrip().endswith("report_checks -path_delay max")]
    if not heads:
        raise SystemExit("synth_summary: worst setup path not found")
    body = []
    for line in lines[heads[0] + 2:]:
        if line.startswith("====="):
            break
        body.append(line)
    text = "\n".join(body)
    start = find(r"^Startpoint: (\S+)", text, "startpoint")
    end = find(r"^Endpoint: (\S+)", text, "endpoint")
    # The capture clock after the arrival time is left out, because its
    # buffers would count as loads of the data path.
    data = text.split("data arrival time")[0]
    cells, widest, widest_net = 0, 0, "-"
    data_lines = data.splitlines()
    for index, line in enumerate(data_lines):
        match = re.match(r"^\s*(\d+)\s+" + NUMBER + r"\s+" + NUMBER + r"\s+-?" + NUMBER
                         + r"\s+-?" + NUMBER + r"\s+[v^]\s+\S+/\S+ \(", line)
        if not match:
            continue
        cells += 1
        net = re.match(r"^\s+(\S+) \(net\)", data_lines[index + 1]) if index + 1 < len(data_lines) else None
        if int(match.group(1)) > widest:
            widest, widest_net = int(match.group(1)), net.group(1) if net else "-"
    return start, end, cells, widest, widest_net


def main(report_dir):
    reports = Path(report_dir)
    timing_file = reports / "1_Post_synthesis.rpt"
    stat_file = reports / "synth_stat.txt"
    for path in (timing_file, stat_file):
        if not path.is_file():
            raise SystemExit(f"synth_summary: {path} missing")
    timing = timing_file.read_text()
    stat = stat_file.read_text()

    # A run with its hierarchy kept reports every module and then the whole
    # design, whose cell count includes one cell per submodule instance.
    hierarchy = stat.split("=== design hierarchy ===")
    stat = hierarchy[-1]
    area = find(r"Chip area for (?:top )?module .*?:\s*(" + NUMBER + ")", stat, "chip area")
    cells = find(r"^\s*(\d+)\s+(?:" + NUMBER + r"\s+)?cells\s*$", stat, "cell count")
    if len(hierarchy) > 1:
        submodules = re.search(r"^\s*(\d+)\s+(?:" + NUMBER + r"\s+)?submodules\s*$", stat, re.MULTILINE)
        cells = str(int(cells) - (int(submodules.group(1)) if submodules else 0))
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
    start, end, path_cells, widest, widest_net = worst_path(timing)

    print(f"cells            {cells}")
    print(f"area             {float(area):.1f} um^2 (standard cells and macros)")
    print(f"SRAM macros      {macros}")
    print(f"SRAM bits        {bits}")
    print(f"worst slack      {slack} ps (slow corner, data pins)")
    print(f"wns / tns        {wns} / {tns} ps")
    print(f"minimum period   {period} ps")
    print(f"worst path       {start} to {end}")
    print(f"path cells       {path_cells}, widest net {widest_net} with {widest} loads")
    if float(slack) < 0:
        print("synth_summary: negative slack")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
