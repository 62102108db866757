#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# check_pnr.py: sign-off checks on one routed unit
# ----------------------------------------------------------------------------
"""Check a finished OpenROAD flow run for routing, DRC and slack.

Usage: check_pnr.py WORK_HOME NICKNAME

The reports are read from PLATFORM/NICKNAME/base under WORK_HOME. A missing
report, value or section is a failure.
"""
import json
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
NUMBER = r"-?\d+(?:\.\d+)?(?:[Ee][+-]?\d+)?"


class CheckError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise CheckError(f"{path} missing")
    return path.read_text()


def value(text, name, source):
    match = re.search(rf"^{re.escape(name)}\s+({NUMBER}|\S+)\s*$", text, re.MULTILINE)
    if not match:
        raise CheckError(f"{name} not found in {source}")
    return match.group(1)


def number(text, name, source):
    raw = value(text, name, source)
    if not re.fullmatch(NUMBER, raw):
        raise CheckError(f"{name} in {source} is '{raw}', not a number")
    return float(raw)


def check(work_home, nickname):
    reports = work_home / "reports" / PLATFORM / nickname / "base"
    logs = work_home / "logs" / PLATFORM / nickname / "base"
    failures = []
    rows = []

    # Sizes, routing and slack from the project's report
    signoff_file = reports / "6_ovf_signoff.rpt"
    signoff = read(signoff_file)
    cells = int(number(signoff, "cells", signoff_file.name))
    area = number(signoff, "core_area_um2", signoff_file.name)
    unrouted = int(number(signoff, "unrouted_nets", signoff_file.name))
    routed = int(number(signoff, "design_is_routed", signoff_file.name))
    rows.append(("cells", f"{cells}"))
    rows.append(("core area", f"{area:.1f} um^2"))
    rows.append(("unrouted nets", f"{unrouted}"))
    if unrouted != 0 or routed != 1:
        failures.append(f"{unrouted} unrouted nets (design_is_routed {routed})")

    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = number(signoff, f"{kind}_slack_{corner}", signoff_file.name)
            tns = number(signoff, f"{kind}_tns_{corner}", signoff_file.name)
            rows.append((f"{kind} slack {corner}", f"{slack:.2f} ps (tns {tns:.2f})"))
            if slack < 0 or tns < 0:
                failures.append(f"negative {kind} slack at {corner}: {slack:.2f} ps")

    power = re.search(rf"^Total\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})\s", signoff,
                      re.MULTILINE)
    if not power:
        raise CheckError(f"power total not found in {signoff_file.name}")
    rows.append(("power WC", f"{float(power.group(4)) * 1e3:.3f} mW, default activity"))

    # Timing setup problems
    check_file = reports / "6_ovf_check_setup.rpt"
    lines = [line for line in read(check_file).splitlines() if line.strip()]
    if not lines or not lines[0].startswith("check_setup "):
        raise CheckError(f"{check_file.name} has no title line")
    if len(lines) > 1:
        failures.append(f"check_setup reported {len(lines) - 1} lines, see {check_file}")

    # Detailed router DRC
    route_file = logs / "5_2_route.json"
    try:
        metrics = json.loads(read(route_file))
    except json.JSONDecodeError as error:
        raise CheckError(f"{route_file.name} is not valid JSON: {error}") from error
    if "detailedroute__route__drc_errors" not in metrics:
        raise CheckError(f"DRC count not found in {route_file.name}")
    drc = int(metrics["detailedroute__route__drc_errors"])
    rows.append(("router DRC", f"{drc}"))
    if drc != 0:
        failures.append(f"{drc} router DRC violations")

    return rows, failures


def main():
    if len(sys.argv) != 3:
        raise SystemExit(__doc__.strip().splitlines()[2])
    work_home, nickname = Path(sys.argv[1]), sys.argv[2]
    try:
        rows, failures = check(work_home, nickname)
    except CheckError as error:
        print(f"check_pnr: {nickname}: FAIL, {error}")
        return 1
    print(f"check_pnr: {nickname}")
    for name, text in rows:
        print(f"  {name:<16} {text}")
    for failure in failures:
        print(f"  FAIL {failure}")
    print(f"check_pnr: {nickname}: {'FAIL' if failures else 'pass'}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
