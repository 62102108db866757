# ----------------------------------------------------------------------------
# ovf_build.py: Verilator build and cocotb run helpers for pytest
# ----------------------------------------------------------------------------
import fcntl
import os
import re
import uuid
from contextlib import contextmanager
from pathlib import Path

from cocotb_tools.runner import Verilator, get_results

REPO = Path(__file__).resolve().parents[3]

TEST_SIZE = {"N_BEAM": 4, "N_CHAN": 64, "N_DM": 128, "STREAM_WORDS": 6144}

# Verilator warnings that are not errors in simulation builds; lint runs -Wall.
SIM_WAIVERS = ["-Wno-fatal", "-Wno-DECLFILENAME", "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL"]

BASE_BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-O2"]

# Coverage builds
# OVF_COVERAGE_DATA names a folder. Every build then adds these options and
# every run writes its own data file there, for make coverage to merge.
COVERAGE_BUILD_ARGS = ["--coverage-line", "--coverage-user"]


def coverage_data():
    folder = os.environ.get("OVF_COVERAGE_DATA", "").strip()
    return Path(folder).absolute() if folder else None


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


def build_dir_of(build_name):
    return Path(os.environ.get("OVF_BUILD_ROOT", REPO / "build")) / build_name


@contextmanager
def build_lock(build_dir):
    """Hold a lock beside the build folder, so two runs never build into one folder at once."""
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    with open(f"{build_dir}.lock", "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


class _Verilator(Verilator):
    """Verilator runner whose public signals come from a control file.

    The stock runner makes every signal public (--public-flat-rw), which
    keeps Verilator from optimizing anything away. With public_modules set,
    only the signals of those modules are public.
    """

    public_control = None

    def _build_command(self):
        commands = super()._build_command()
        if self.public_control is not None:
            command = [arg for arg in commands[0] if arg != "--public-flat-rw"]
            command.insert(len(command) - len(self._sources) - len(self._verilog_sources),
                           str(self.public_control))
            commands[0] = command
        return commands


def _public_control(build_dir, modules):
    build_dir.parent.mkdir(parents=True, exist_ok=True)
    path = build_dir.parent / f"{build_dir.name}_public.vlt"
    lines = ["`verilator_config"]
    lines += [f'public_flat_rw -module "{module}" -var "*"' for module in modules]
    path.write_text("\n".join(lines) + "\n")
    return path


def build_sim(toplevel, filelists, build_name, parameters=None, extra_sources=(),
              defines=None, public_modules=None, timing=True):
    """Build the simulator in <OVF_BUILD_ROOT>/<build_name> (assertions on, random init).

    public_modules limits VPI access to the signals of the given modules.
    timing=False leaves out --timing, which a bench without delays in HDL
    does not need. OVF_EXTRA_BUILD_ARGS adds Verilator options (tracing).
    """
    sources, includes = [], []
    for filelist in filelists:
        more_sources, more_includes = read_filelist(filelist)
        sources += [s for s in more_sources if s not in sources]
        includes += [i for i in more_includes if i not in includes]
    sources += [Path(s) for s in extra_sources]
    build_dir = build_dir_of(build_name)
    runner = _Verilator()
    if public_modules:
        runner.public_control = _public_control(build_dir, public_modules)
    args = list(BASE_BUILD_ARGS) + (["--timing"] if timing else []) + SIM_WAIVERS
    if coverage_data() is not None:
        args += COVERAGE_BUILD_ARGS
    args += os.environ.get("OVF_EXTRA_BUILD_ARGS", "").split()
    with build_lock(build_dir):
        runner.build(
            sources=sources,
            includes=includes,
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            defines=defines or {},
            build_args=args,
            build_dir=build_dir,
            always=True,
        )
    return build_dir


def run_sim(toplevel, test_module, build_name, testcase=None, seed=1, plusargs=(),
            test_dir=None, extra_env=None, run_dir=None, log_file=None):
    """Run the cocotb module on the simulator already built in build_name.

    run_dir gives each run its own working folder and results file, so that
    several runs of one build can go in parallel. Returns (total, failed).
    """
    build_dir = build_dir_of(build_name)
    if not (build_dir / toplevel).exists():
        raise FileNotFoundError(f"no simulator built in {build_dir}")
    paths = [str(REPO / "dv"), str(REPO / "dv" / "model"), str(REPO / "dv" / "tests" / "common")]
    if test_dir is not None:
        paths.insert(0, str(test_dir))
    env = {"PYTHONPATH": os.pathsep.join(paths)}
    if extra_env:
        env.update(extra_env)
    work = Path(run_dir) if run_dir is not None else build_dir
    work.mkdir(parents=True, exist_ok=True)
    runner = _Verilator()
    results_xml = work / "results.xml" if run_dir is not None else None

    # One data file a run, because several runs share a build folder
    data = coverage_data()
    if data is not None:
        data.mkdir(parents=True, exist_ok=True)
        label = re.sub(r"[^\w.-]+", "_", f"{build_name}-{testcase or 'all'}-{seed}")
        plusargs = [f"+verilator+coverage+file+{data / f'{label}-{uuid.uuid4().hex[:8]}.dat'}"] \
            + list(plusargs)
    try:
        results = runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=work,
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + list(plusargs),
            extra_env=env,
            results_xml=str(results_xml) if results_xml is not None else None,
            log_file=log_file,
        )
    except SystemExit:
        # Under pytest the runner exits when a test fails. The results file, written
        # afresh by this run, tells a failed test from a simulator that died.
        if results_xml is None or not results_xml.exists():
            raise
        results = results_xml
    return get_results(results)


def run_cocotb(toplevel, filelists, test_module, build_name, parameters=None,
               extra_sources=(), defines=None, testcase=None, seed=1, plusargs=(),
               test_dir=None, extra_env=None, build=True, public_modules=None, timing=True):
    """Build with Verilator (assertions on, random initial state) and run the cocotb module.

    With build=False the simulator already in build/<build_name> is run, so
    several pytest entries can share one build. OVF_BUILD_ROOT moves the
    build folder, so that separate checkouts or runs do not share one.
    """
    if build:
        build_sim(toplevel, filelists, build_name, parameters, extra_sources, defines,
                  public_modules, timing)
    total, failed = run_sim(toplevel, test_module, build_name, testcase, seed, plusargs,
                            test_dir, extra_env)
    assert total > 0, "no cocotb test ran"
    assert failed == 0, f"{failed} of {total} cocotb tests failed"
