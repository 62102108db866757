# ----------------------------------------------------------------------------
# ovf_build.py: Verilator build and cocotb run helpers for pytest
# ----------------------------------------------------------------------------
import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

REPO = Path(__file__).resolve().parents[3]

TEST_SIZE = {"N_BEAM": 4, "N_CHAN": 64, "N_DM": 128, "STREAM_WORDS": 6144}

# Verilator warnings that are not errors in simulation builds; lint runs -Wall.
SIM_WAIVERS = ["-Wno-fatal", "-Wno-DECLFILENAME", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL"]


def read_filelist(name):
    """Expand a .f list (paths relative to the repository root) into sources and include dirs."""
    sources, includes = [], []
    for raw in (REPO / name).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("+incdir+"):
            includes.append(REPO / line[len("+incdir+"):])
        elif line.startswith("-f "):
            more_sources, more_includes = read_filelist(line[3:].strip())
            sources += [s for s in more_sources if s not in sources]
            includes += [i for i in more_includes if i not in includes]
        else:
            path = REPO / line
            if path not in sources:
                sources.append(path)
    return sources, includes


def run_cocotb(toplevel, filelists, test_module, build_name, parameters=None,
               extra_sources=(), defines=None, testcase=None, seed=1, plusargs=(),
               test_dir=None, extra_env=None, build=True):
    """Build with Verilator (assertions on, random initial state) and run the cocotb module.

    With build=False the simulator already in build/<build_name> is run, so
    several pytest entries can share one build. OVF_BUILD_ROOT moves the
    build folder, so that separate checkouts or runs do not share one, and
    OVF_EXTRA_BUILD_ARGS adds Verilator options (coverage, tracing).
    """
    sources, includes = [], []
    for filelist in filelists:
        more_sources, more_includes = read_filelist(filelist)
        sources += [s for s in more_sources if s not in sources]
        includes += [i for i in more_includes if i not in includes]
    sources += [Path(s) for s in extra_sources]
    build_dir = Path(os.environ.get("OVF_BUILD_ROOT", REPO / "build")) / build_name
    runner = get_runner("verilator")
    if build:
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            defines=defines or {},
            build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique",
                        "-O2", "--timing"] + SIM_WAIVERS
                       + os.environ.get("OVF_EXTRA_BUILD_ARGS", "").split(),
            build_dir=build_dir,
            always=True,
        )
    elif not (build_dir / toplevel).exists() and not (build_dir / "Vtop").exists():
        raise FileNotFoundError(f"no simulator built in {build_dir}")
    paths = [str(REPO / "dv"), str(REPO / "dv" / "model"), str(REPO / "dv" / "tests" / "common")]
    if test_dir is not None:
        paths.insert(0, str(test_dir))
    env = {"PYTHONPATH": os.pathsep.join(paths)}
    if extra_env:
        env.update(extra_env)
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + list(plusargs),
        extra_env=env,
    )
    total, failed = get_results(results)
    assert total > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {total} cocotb tests failed"
