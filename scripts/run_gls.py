#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_gls.py: gate-level test of the synthesized top
# ----------------------------------------------------------------------------
"""Usage: run_gls.py [--verilator] NETLIST CELL_MODEL_DIR BUILD_DIR

Icarus runs dv/gls/test_gls.py from X. With --verilator, Icarus stops after
the check at reset, and Verilator runs the whole test on the same netlist
from random initial state, with the two-state cell models of gls_netlist.py.
"""
import argparse
import logging
import multiprocessing
import resource
import subprocess
import sys
import time
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

import gls_netlist

REPO = Path(__file__).resolve().parents[1]
TOP = "ovf_top"

sys.path.insert(0, str(REPO / "dv" / "tests" / "common"))
from ovf_build import _public_control, _Verilator  # noqa: E402

# The netlist is not lint-clean Verilog (unused cell outputs, latches), so
# Verilator is given its simulation waivers only.
VERILATOR_ARGS = ["--x-assign", "unique", "--x-initial", "unique",
                  "-Wno-fatal", "-Wno-lint", "-Wno-style"]


def measured(step, *args):
    """Run one step in a child process and report its time and peak memory."""
    queue = multiprocessing.Queue()

    def child():
        result = step(*args)
        queue.put((result, resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss))

    start = time.monotonic()
    process = multiprocessing.Process(target=child)
    process.start()
    try:
        result, peak_kb = queue.get()
    finally:
        process.join()
    if process.exitcode != 0:
        raise SystemExit(f"run_gls: {step.__name__} failed (exit code {process.exitcode})")
    print(f"gls: {step.__name__} took {time.monotonic() - start:.0f} s, "
          f"peak simulator memory {peak_kb / 1e6:.2f} GB")
    return result


# ============================================================================
# Steps
# ============================================================================
def check_models(cell_dir, folder, two_state=False):
    cells, udps = gls_netlist.read_cells(cell_dir)
    gls_netlist.write_bench(cells, udps, folder, two_state)
    originals = sorted(Path(cell_dir).glob("*_RVT_*.v"))
    sources = [str(p) for p in originals] + ["eq_cells.v", "eq_ref.v", "eq_new_rewritten.v",
                                             "eq_bench.v"]
    commands = [["iverilog", "-o", "eq.vvp", "-s", "ovf_gls_eq_bench"] + sources,
                ["vvp", "-n", "eq.vvp"]]
    for command in commands:
        print("gls:", " ".join(command))
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
        if result.returncode != 0:
            raise SystemExit(f"run_gls: {command[0]} failed\n{result.stdout}{result.stderr}")
    summary = [line for line in result.stdout.splitlines() if line.startswith("equivalence:")]
    print("gls:", summary[0] if summary else "no equivalence summary")
    return bool(summary) and summary[0].endswith(" 0 mismatches")


def build(sources, build_dir):
    runner = get_runner("icarus")
    runner.build(
        sources=sources,
        hdl_toplevel=TOP,
        build_dir=build_dir,
        timescale=("1ps", "1ps"),
        always=True,
    )
    return True


def build_verilator(sources, build_dir):
    # Only the top's own signals are public, so that the netlist below it
    # can be optimized.
    runner = _Verilator()
    runner.public_control = _public_control(Path(build_dir), [TOP])
    runner.build(
        sources=sources,
        hdl_toplevel=TOP,
        build_dir=build_dir,
        build_args=VERILATOR_ARGS,
        timescale=("1ps", "1ps"),
        always=True,
    )
    return True


def run(build_dir, simulator="icarus", part="all"):
    # The cocotb runner hands this process's sys.path to the simulator.
    for folder in ("dv/model", "dv/bfm", "dv/gls"):
        sys.path.insert(0, str(REPO / folder))
    runner = _Verilator() if simulator == "verilator" else get_runner("icarus")
    plusargs = ["+verilator+rand+reset+2", "+verilator+seed+1"] if simulator == "verilator" else []
    results = runner.test(
        test_module="test_gls",
        hdl_toplevel=TOP,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=1,
        plusargs=plusargs,
        extra_env={"OVF_GLS_PART": part},
    )
    return get_results(results)


# ============================================================================
# Main
# ============================================================================
def main(netlist, cell_dir, build_dir, verilator=False):
    # The runner reports its build and run commands at this level.
    logging.basicConfig(level=logging.INFO, format="gls: %(message)s")
    netlist, cell_dir, build_dir = Path(netlist), Path(cell_dir), Path(build_dir)
    for path in (netlist, cell_dir):
        if not path.exists():
            raise SystemExit(f"run_gls: {path} missing")
    models = build_dir / "models"
    models.mkdir(parents=True, exist_ok=True)

    if not measured(check_models, cell_dir, models):
        raise SystemExit("run_gls: the lean cell models differ from the platform models")
    gls_netlist.main(cell_dir, netlist, models)
    macros = REPO / "dv" / "gls" / "fakeram7_models.v"
    runs = [("icarus", "reset" if verilator else "all", build_dir,
             [models / "netlist.v", models / "cells.v", macros])]

    if verilator:
        two_state = build_dir / "verilator" / "models"
        two_state.mkdir(parents=True, exist_ok=True)
        if not measured(check_models, cell_dir, two_state, True):
            raise SystemExit("run_gls: the two-state cell models differ from the platform models")
        gls_netlist.main(cell_dir, netlist, two_state, two_state=True)
        runs.append(("verilator", "all", build_dir / "verilator",
                     [two_state / "netlist.v", two_state / "cells.v", macros]))

    failures = 0
    for simulator, part, folder, sources in runs:
        measured(build_verilator if simulator == "verilator" else build, sources, folder)
        total, failed = measured(run, folder, simulator, part)
        if total == 0:
            raise SystemExit(f"run_gls: no test ran in {simulator}")
        what = "check at reset" if part == "reset" else "whole test"
        print(f"gls: {simulator}, {what}: {total - failed} of {total} tests passed")
        failures += failed
    return 1 if failures else 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser(usage=__doc__.splitlines()[0][len("Usage: "):])
    parser.add_argument("--verilator", action="store_true")
    parser.add_argument("netlist")
    parser.add_argument("cell_dir")
    parser.add_argument("build_dir")
    arguments = parser.parse_args()
    sys.exit(main(arguments.netlist, arguments.cell_dir, arguments.build_dir,
                  arguments.verilator))
