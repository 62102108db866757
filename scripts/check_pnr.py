#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_pnr.py: sign-off checks on routed units
# ----------------------------------------------------------------------------
"""Check finished OpenROAD flow runs for routing, DRC, slack, slew and
capacitance limits and port clocks.

Usage: check_pnr.py WORK_HOME UNIT
       check_pnr.py --summary WORK_HOME UNIT...

Reports are read from reports/asap7/UNIT_test/base under WORK_HOME, and the
final SDC from results/asap7/UNIT_test/base. A missing report or value, and a
line that is not understood, fail the unit.
"""
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
NUMBER = r"-?\d+(?:\.\d+)?(?:[Ee][+-]?\d+)?"
SIGNOFF_KEYS = (["design", "cells", "macros", "cell_area_um2", "core_area_um2",
                 "unrouted_nets", "design_is_routed", "max_slew_violations",
                 "max_cap_violations"]
                + [f"{kind}_{what}_{corner}" for corner in CORNERS
                   for kind in ("setup", "hold") for what in ("slack", "tns")])


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"{path.name} missing")
    return path.read_text()


def as_number(raw, name):
    if not re.fullmatch(NUMBER, raw):
        raise CheckError(f"{name} is '{raw}', not a number")
    return float(raw)


# ============================================================================
# Reports
# ============================================================================
def read_signoff(path):
    values = {}
    for line in read(path).splitlines():
        match = re.fullmatch(r"(\w+)\s+(\S+)", line.strip())
        if not match or match.group(1) not in SIGNOFF_KEYS:
            raise CheckError(f"{path.name}: unparsed line '{line}'")
        if match.group(1) in values:
            raise CheckError(f"{path.name}: {match.group(1)} given twice")
        values[match.group(1)] = match.group(2)
    missing = [key for key in SIGNOFF_KEYS if key not in values]
    if missing:
        raise CheckError(f"{path.name}: missing {', '.join(missing)}")
    return {key: raw if key == "design" else as_number(raw, key) for key, raw in values.items()}


def read_port_clock(path):
    """Insertion delay of clk and the port clock's latency on each corner's input hold path."""
    text = read(path)
    tree = re.search(rf"^Clock clk\s*\nrise -> rise\s*\n(?:.*\n)*?\s*({NUMBER})\s+({NUMBER})\s+latency\s*$",
                     text, re.MULTILINE)
    if not tree:
        raise CheckError(f"{path.name}: no clock latency line for clk")
    paths = re.findall(rf"^\s*({NUMBER})\s+({NUMBER})\s+clock clk_io \(rise edge\)\s*\n"
                       rf"\s*({NUMBER})\s+({NUMBER})\s+clock (?:network delay|source latency)",
                       text, re.MULTILINE)
    corners = re.findall(r"^Corner: (\w+)", text, re.MULTILINE)
    if len(paths) < len(corners) or sorted(set(corners)) != sorted(CORNERS):
        raise CheckError(f"{path.name}: {len(paths)} input paths launched by clk_io "
                         f"in {len(corners)} path reports, corners {sorted(set(corners))}")
    return float(tree.group(1)), float(tree.group(2)), sorted({float(p[2]) for p in paths})


def inter_clock_uncertainty(path):
    """set_clock_uncertainty commands of the final SDC that name a clock pair."""
    commands = re.split(r"[;\n]", read(path).replace("\\\n", " "))
    return [command.strip() for command in commands
            if re.match(r"\s*set_clock_uncertainty\b", command)
            and re.search(r"(?<!\S)-(?:rise_|fall_)?(?:from|to)(?!\S)", command)]


def check(work_home, unit):
    reports = work_home / "reports" / PLATFORM / f"{unit}_test" / "base"
    results = work_home / "results" / PLATFORM / f"{unit}_test" / "base"
    logs = work_home / "logs" / PLATFORM / f"{unit}_test" / "base"
    result = {"unit": unit}
    failures = []

    signoff = read_signoff(reports / "6_ovf_signoff.rpt")
    if signoff["design"] != unit:
        raise CheckError(f"signoff report is for {signoff['design']}")
    result.update(signoff)
    if signoff["unrouted_nets"] != 0 or signoff["design_is_routed"] != 1:
        failures.append(f"{int(signoff['unrouted_nets'])} unrouted nets")
    for limit in ("slew", "cap"):
        if signoff[f"max_{limit}_violations"] != 0:
            failures.append(f"{int(signoff[f'max_{limit}_violations'])} max {limit} violations")
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            if signoff[f"{kind}_slack_{corner}"] < 0 or signoff[f"{kind}_tns_{corner}"] < 0:
                failures.append(f"negative {kind} slack at {corner}")

    tree_min, tree_max, port_latency = read_port_clock(reports / "6_ovf_port_clock.rpt")
    result["tree_latency"] = f"{tree_min:.0f}-{tree_max:.0f}"
    result["port_latency"] = "/".join(f"{value:.0f}" for value in port_latency)
    if min(port_latency) <= 0:
        failures.append("clk_io lost its source latency after clock tree synthesis")

    lines = [line for line in read(reports / "6_ovf_check_setup.rpt").splitlines() if line.strip()]
    if not lines or lines[0] != f"check_setup {unit}":
        raise CheckError("6_ovf_check_setup.rpt has no title line")
    if len(lines) > 1:
        failures.append(f"check_setup reported {len(lines) - 1} lines")

    # Timing repair may add an inter-clock uncertainty for a while
    # (syn/repair_buffers.tcl), and sign-off must see the constraint file's
    # margins only.
    pairs = inter_clock_uncertainty(results / "6_final.sdc")
    if pairs:
        more = f" and {len(pairs) - 1} more" if len(pairs) > 1 else ""
        failures.append(f"inter-clock uncertainty in 6_final.sdc ('{pairs[0]}'{more})")

    route_file = logs / "5_2_route.json"
    try:
        metrics = json.loads(read(route_file))
    except json.JSONDecodeError as error:
        raise CheckError(f"{route_file.name} is not valid JSON: {error}") from error
    if "detailedroute__route__drc_errors" not in metrics:
        raise CheckError(f"DRC count not found in {route_file.name}")
    drc = metrics["detailedroute__route__drc_errors"]
    if type(drc) is not int or drc < 0:
        raise CheckError(f"DRC count in {route_file.name} is {drc!r}, not a count")
    result["drc"] = drc
    if result["drc"] != 0:
        failures.append(f"{result['drc']} router DRC violations")
    return result, failures


# ============================================================================
# Output
# ============================================================================
def show(result, failures):
    print(f"check_pnr: {result['unit']}")
    for key in SIGNOFF_KEYS[1:] + ["tree_latency", "port_latency", "drc"]:
        text = f"{result[key]:g}" if isinstance(result[key], float) else result[key]
        print(f"  {key:<20} {text}")
    for failure in failures:
        print(f"  FAIL {failure}")
    print(f"check_pnr: {result['unit']}: {'FAIL' if failures else 'pass'}")


def summary(work_home, units):
    print(f"{'unit':<18} {'cells':>7} {'area um2':>9} {'setup WC':>9} {'hold WC':>8} "
          f"{'setup BC':>9} {'hold BC':>8} {'DRC':>4}  state")
    failed = 0
    for unit in units:
        try:
            result, failures = check(work_home, unit)
        except CheckError as error:
            print(f"{unit:<18} FAIL, {error}")
            failed += 1
            continue
        state = "pass" if not failures else "FAIL, " + "; ".join(failures)
        failed += bool(failures)
        print(f"{unit:<18} {int(result['cells']):>7} {result['cell_area_um2']:>9.0f} "
              f"{result['setup_slack_WC']:>9.1f} {result['hold_slack_WC']:>8.1f} "
              f"{result['setup_slack_BC']:>9.1f} {result['hold_slack_BC']:>8.1f} "
              f"{result['drc']:>4}  {state}")
    return 1 if failed else 0


def main():
    args = sys.argv[1:]
    if len(args) >= 3 and args[0] == "--summary":
        return summary(Path(args[1]), args[2:])
    if len(args) != 2:
        raise SystemExit(__doc__.strip().splitlines()[2])
    try:
        result, failures = check(Path(args[0]), args[1])
    except CheckError as error:
        print(f"check_pnr: {args[1]}: FAIL, {error}")
        return 1
    show(result, failures)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
