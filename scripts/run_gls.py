#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_gls.py: gate-level test of the synthesized top in Icarus
# ----------------------------------------------------------------------------
"""Usage: run_gls.py NETLIST CELL_MODEL_DIR BUILD_DIR"""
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
def check_models(cell_dir, folder):
    cells, udps = gls_netlist.read_cells(cell_dir)
    gls_netlist.write_bench(cells, udps, folder)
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


def run(build_dir):
    # The cocotb runner hands this process's sys.path to the simulator.
    for folder in ("dv/model", "dv/bfm", "dv/gls"):
        sys.path.insert(0, str(REPO / folder))
    runner = get_runner("icarus")
    results = runner.test(
        test_module="test_gls",
        hdl_toplevel=TOP,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=1,
    )
    return get_results(results)


# ============================================================================
# Main
# ============================================================================
def main(netlist, cell_dir, build_dir):
    # The runner reports its iverilog and vvp commands at this level.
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

    sources = [models / "netlist.v", models / "cells.v", REPO / "dv" / "gls" / "fakeram7_models.v"]
    measured(build, sources, build_dir)
    total, failed = measured(run, build_dir)
    if total == 0:
        raise SystemExit("run_gls: no test ran")
    print(f"gls: {total - failed} of {total} tests passed")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) != 4:
        raise SystemExit(__doc__)
    sys.exit(main(*sys.argv[1:]))
