#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# power.py: activity dump and per-unit power summary
# ----------------------------------------------------------------------------
"""Usage: power.py activity POWER_HOME CYCLES
       power.py summary POWER_HOME UNIT...

activity runs the full-rate pulse test with a SAIF dump of its first CYCLES
clock cycles. summary reads each unit's report_power output (WC) and fails
on a missing report or a value it cannot read.
"""
import json
import os
import re
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
CLOCK_PS = 1667


# ============================================================================
# Activity
# ============================================================================
def activity(power_home, cycles):
    power_home.mkdir(parents=True, exist_ok=True)
    dump = power_home / "top" / "activity.saif"
    dump.unlink(missing_ok=True)
    os.environ["OVF_BUILD_ROOT"] = str(power_home)
    # The cocotb main enables tracing only under VM_TRACE, which a SAIF-only
    # build leaves at 0, so it is set by hand. The wrapper scope ($rootio) is
    # left out because read_saif stops on its name.
    os.environ["OVF_EXTRA_BUILD_ARGS"] = " ".join([
        "--trace-saif", "--trace-underscore", "--no-trace-top", "-CFLAGS", "-DVM_TRACE=1",
        f"-DOVF_DUMP_CYCLES={cycles}",
        str(REPO / "dv" / "gls" / "ovf_activity_dump.sv")])
    # The cocotb runner hands this process's sys.path to the simulator.
    for folder in ("dv/tests/top", "dv/tests/common", "dv/bfm", "dv/model", "dv"):
        sys.path.insert(0, str(REPO / folder))
    from ovf_build import TEST_SIZE, run_cocotb

    # The dump ends the simulation, so the test is cut off and fails by design.
    try:
        run_cocotb("ovf_top", ["rtl/ovf_top.f"], ["test_top"], "top", parameters=TEST_SIZE,
                   test_dir=REPO / "dv" / "tests" / "top", testcase="test_pulses_full_rate")
    except AssertionError as error:
        print(f"power: test cut off at the end of the dump ({error})")
    if not dump.is_file():
        raise SystemExit(f"power: {dump} was not written")
    match = re.search(r"\(DURATION (\d+)\)", dump.read_text(errors="replace")[:4096])
    if not match or int(match.group(1)) != cycles * CLOCK_PS:
        raise SystemExit(f"power: {dump} does not cover {cycles} cycles")
    print(f"power: {dump} covers 0 to {cycles * CLOCK_PS / 1e6:.1f} us")
    return 0


# ============================================================================
# Summary
# ============================================================================
def unit_power(power_home, unit):
    """Internal, switching, leakage and total power in W, and the share of pins from the dump."""
    path, annotation = power_home / f"{unit}.rpt.json", power_home / f"{unit}.rpt"
    for report in (path, annotation):
        if not report.is_file():
            raise ValueError(f"{report.name} missing")
    try:
        total = json.loads(path.read_text())["Total"]
        values = [float(total[key]) for key in ("internal", "switching", "leakage", "total")]
    except (json.JSONDecodeError, KeyError, TypeError, ValueError) as error:
        raise ValueError(f"{path.name} not understood: {error}") from error
    counts = dict(re.findall(r"^(saif|unannotated)\s+(\d+)\s*$", annotation.read_text(),
                             re.MULTILINE))
    if set(counts) != {"saif", "unannotated"} or int(counts["saif"]) == 0:
        raise ValueError(f"{annotation.name}: no pin took its activity from the dump")
    saif, rest = int(counts["saif"]), int(counts["unannotated"])
    return values, saif / (saif + rest)


def summary(power_home, units):
    print(f"{'unit':<18} {'internal mW':>12} {'switching mW':>13} {'leakage mW':>11} "
          f"{'total mW':>9} {'pins from dump':>15}")
    sums = [0.0] * 4
    failed = 0
    for unit in units:
        try:
            values, share = unit_power(power_home, unit)
        except ValueError as error:
            print(f"{unit:<18} FAIL, {error}")
            failed += 1
            continue
        sums = [a + b for a, b in zip(sums, values)]
        print(f"{unit:<18} " + " ".join(f"{value * 1e3:>{width}.3f}" for value, width
                                        in zip(values, (12, 13, 11, 9)))
              + f" {share:>14.0%}")
    print(f"{'sum of units':<18} " + " ".join(f"{value * 1e3:>{width}.3f}" for value, width
                                              in zip(sums, (12, 13, 11, 9))))
    return 1 if failed else 0


def main():
    args = sys.argv[1:]
    if len(args) == 3 and args[0] == "activity":
        return activity(Path(args[1]), int(args[2]))
    if len(args) >= 3 and args[0] == "summary":
        return summary(Path(args[1]), args[2:])
    raise SystemExit(__doc__.strip())


if __name__ == "__main__":
    sys.exit(main())
