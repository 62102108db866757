#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_gls.py: gate-level test of the synthesized top in Icarus
# ----------------------------------------------------------------------------
"""Usage: run_gls.py NETLIST CELL_MODEL_DIR BUILD_DIR"""
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[1]


def main(netlist, cell_dir, build_dir):
    netlist, cell_dir = Path(netlist), Path(cell_dir)
    for path in (netlist, cell_dir):
        if not path.exists():
            raise SystemExit(f"run_gls: {path} missing")
    cells = sorted(cell_dir.glob("*_RVT_*.v")) + [cell_dir / "empty.v"]
    if len(cells) < 2:
        raise SystemExit(f"run_gls: no RVT cell models in {cell_dir}")

    runner = get_runner("icarus")
    runner.build(
        sources=[netlist, REPO / "dv" / "gls" / "fakeram7_models.v"] + cells,
        hdl_toplevel="ovf_top",
        build_dir=build_dir,
        timescale=("1ps", "1ps"),
        always=True,
    )
    # The cocotb runner hands this process's sys.path to the simulator.
    for folder in ("dv/model", "dv/bfm", "dv/gls"):
        sys.path.insert(0, str(REPO / folder))
    results = runner.test(
        test_module="test_gls",
        hdl_toplevel="ovf_top",
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=1,
    )
    total, failed = get_results(results)
    if total == 0:
        raise SystemExit("run_gls: no test ran")
    print(f"gls: {total - failed} of {total} tests passed")
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) != 4:
        raise SystemExit(__doc__)
    sys.exit(main(*sys.argv[1:]))
