#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# run_gls.py: gate-level test of the synthesized top
# ----------------------------------------------------------------------------
"""Usage: run_gls.py [--verilator] NETLIST CELL_MODEL_DIR BUILD_DIR
       run_gls.py --rtl BUILD_DIR

Icarus runs dv/gls/test_gls.py from X. With --verilator, Icarus stops after
the check at reset, and Verilator runs the whole test on the same netlist
from random initial state, with the two-state netlist of gls_netlist.py.
Every module of more than LIBRARY_PRIMITIVES primitives (gates, assignments
and processes), counted with its submodules, is then Verilated alone into a
library, and its parent sees only the library's wrapper.

With --rtl the same test runs in Verilator on the RTL at the test size, with
the bound checkers, so that it can be debugged before a netlist exists.
"""
import argparse
import hashlib
import logging
import multiprocessing
import re
import resource
import subprocess
import sys
import time
from pathlib import Path
from queue import Empty

from cocotb_tools.runner import get_results, get_runner

import gls_netlist

REPO = Path(__file__).resolve().parents[1]
TOP = "ovf_top"

sys.path.insert(0, str(REPO / "dv" / "tests" / "common"))
from ovf_build import (BASE_BUILD_ARGS, SIM_WAIVERS, TEST_SIZE,  # noqa: E402
                       _public_control, _Verilator, read_filelist)

# The netlist is not lint-clean Verilog (unused cell outputs, latches), so
# Verilator is given its simulation waivers only.
VERILATOR_ARGS = ["--x-assign", "unique", "--x-initial", "unique",
                  "-Wno-fatal", "-Wno-lint", "-Wno-style"]

# Verilator needs about 6 kB for every statement of the rewritten netlist,
# so the flat test-size top would take about 7 GB in one run. Modules past
# this size are built as libraries instead, each run holding only its own
# module and the small modules below it. Libraries whose children are built
# go in parallel, up to BUILD_JOBS at a time, each compiled on one core.
LIBRARY_PRIMITIVES = 100000
BUILD_JOBS = 2

# The C++ of the netlist is compiled without optimization. On an 8,000-cell
# unit -O0 took 81 s of CPU against 371 s at the default -Os, and the test
# is short, so compile time outweighs simulation speed.
COMPILE_OPTIONS = ["OPT_FAST=-O0", "OPT_SLOW=-O0", "OPT_GLOBAL=-O0"]

LONG_LINE = 20000

MODULE = re.compile(r"^module\s+(\\\S+|\w+)\s*\(")
INSTANCE = re.compile(r"^\s+(\\\S+|\w+)\s+(?:#\S+\s+)?(\\\S+\s|\w+)\s*\(")


class Measured:
    """One step run in a child process, reporting its time and peak memory."""

    def __init__(self, step, *args, label=""):
        self.name = step.__name__ + (f" {label}" if label else "")
        self.queue = multiprocessing.Queue()

        def child():
            result = step(*args)
            self.queue.put((result, resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss))

        self.start = time.monotonic()
        self.process = multiprocessing.Process(target=child)
        self.process.start()

    def finished(self):
        return not self.process.is_alive() or not self.queue.empty()

    def result(self):
        # A child that dies puts nothing on the queue
        while self.process.is_alive() or not self.queue.empty():
            try:
                result, peak_kb = self.queue.get(timeout=5)
                break
            except Empty:
                continue
        self.process.join()
        if self.process.exitcode != 0:
            raise SystemExit(f"run_gls: {self.name} failed (exit code {self.process.exitcode})")
        print(f"gls: {self.name} took {time.monotonic() - self.start:.0f} s, "
              f"peak simulator memory {peak_kb / 1e6:.2f} GB")
        return result


def measured(step, *args):
    return Measured(step, *args).result()


def digest(files, *options):
    """Hash of the files' contents, the options and the tool versions."""
    text = hashlib.sha256()
    for command in (["iverilog", "-V"], ["verilator", "--version"]):
        text.update(subprocess.run(command, capture_output=True, text=True).stdout.encode())
    for option in options:
        text.update(str(option).encode() + b"\0")
    for path in files:
        text.update(Path(path).read_bytes() + b"\0")
    return text.hexdigest()


# ============================================================================
# Steps
# ============================================================================
def check_models(cell_dir, folder, two_state=False):
    cells, udps = gls_netlist.read_cells(cell_dir)
    gls_netlist.write_bench(cells, udps, folder, two_state)
    originals = sorted(Path(cell_dir).glob("*_RVT_*.v"))
    models = [] if two_state else ["eq_cells.v"]
    sources = [str(p) for p in originals] + models + ["eq_ref.v", "eq_new_rewritten.v",
                                                      "eq_bench.v"]

    # A bench that passed is not run again on the same models and stimulus
    stamp = Path(folder, "eq_passed.sha256")
    key = digest([Path(folder, source) for source in sources + ["eq_stim.mem"]])
    if stamp.exists() and stamp.read_text().split("\n")[0] == key:
        print("gls:", stamp.read_text().split("\n")[1], "(same bench as the last run)")
        return True
    stamp.unlink(missing_ok=True)

    commands = [["iverilog", "-o", "eq.vvp", "-s", "ovf_gls_eq_bench"] + sources,
                ["vvp", "-n", "eq.vvp"]]
    for command in commands:
        print("gls:", " ".join(command))
        result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
        if result.returncode != 0:
            raise SystemExit(f"run_gls: {command[0]} failed\n{result.stdout}{result.stderr}")
    summary = [line for line in result.stdout.splitlines() if line.startswith("equivalence:")]
    print("gls:", summary[0] if summary else "no equivalence summary")
    passed = bool(summary) and summary[0].endswith(" 0 mismatches")
    if passed:
        stamp.write_text(f"{key}\n{summary[0]}\n")
    return passed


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


class _LinkedVerilator(_Verilator):
    """Verilator runner that links the archives of prebuilt libraries."""

    archives = ()
    compile_options = COMPILE_OPTIONS

    def _build_command(self):
        commands = super()._build_command()
        commands[0] += [str(archive) for archive in self.archives]
        commands[1][commands[1].index("-j") + 1] = str(BUILD_JOBS)
        commands[1] += self.compile_options
        return commands


def build_verilator(sources, build_dir, archives=()):
    # Only the top's own signals are public, so that the netlist below it
    # can be optimized.
    runner = _LinkedVerilator()
    runner.archives = archives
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


def build_rtl(build_dir):
    """Build ovf_top from its file list at the test size, unless nothing changed."""
    sources, includes = read_filelist("rtl/ovf_top.f")
    sources += sorted((REPO / "dv" / "sva").glob("*.sv"))
    headers = sorted(path for folder in includes for path in folder.glob("*"))
    args = BASE_BUILD_ARGS + SIM_WAIVERS
    stamp = build_dir / "sources.sha256"
    key = digest(sources + headers, *args, *sorted(TEST_SIZE.items()))
    if (build_dir / TOP).exists() and stamp.exists() and stamp.read_text() == key:
        print("gls: RTL simulator unchanged since the last run")
        return True
    stamp.unlink(missing_ok=True)
    runner = _LinkedVerilator()
    runner.compile_options = []
    runner.public_control = _public_control(build_dir, [TOP])
    runner.build(
        sources=sources,
        includes=includes,
        hdl_toplevel=TOP,
        parameters=TEST_SIZE,
        build_dir=build_dir,
        build_args=args,
        always=True,
    )
    stamp.write_text(key)
    return True


def split_modules(netlist, folder):
    """Write every module of the netlist to a file of its own.

    Modules get plain names made from their hierarchical ones, because a
    library is named after its module and is kept from one netlist to the
    next while its sources stay the same.
    Returns the files, the submodules and the primitives of each module.
    """
    bodies, current = {}, None
    for line in Path(netlist).read_text().splitlines(keepends=True):
        match = MODULE.match(line)
        if match:
            current = match.group(1)
            bodies[current] = []
        if current is not None:
            bodies[current].append(line)
        if line.startswith("endmodule"):
            current = None
    names = {}
    for name in bodies:
        plain = re.sub(r"\W+", "_", name.lstrip("\\")).strip("_")
        while plain in names.values():
            plain += "_"
        names[name] = plain
    files, children, primitives = {}, {}, {}
    folder.mkdir(parents=True, exist_ok=True)
    for name, lines in bodies.items():
        plain, kids, count = names[name], [], 0
        for index, line in enumerate(lines):
            if line.startswith(("  assign ", "  always ")):
                count += 1
                continue
            match = MODULE.match(line) if index == 0 else INSTANCE.match(line)
            if not match:
                continue
            kind = match.group(1)
            if kind in names:
                lines[index] = line.replace(kind, names[kind] + " ", 1)
                if index:
                    kids.append(names[kind])
            elif index:
                count += 1
        # Verilator takes at most 40,000 tokens on a line, fewer than a wide
        # bus concatenated bit by bit holds, so long lines are broken after
        # their commas.
        lines = [line.replace(", ", ",\n    ") if len(line) > LONG_LINE else line
                 for line in lines]
        files[plain] = folder / f"{plain}.v"
        files[plain].write_text("`timescale 1ps/1ps\n" + "".join(lines))
        children[plain], primitives[plain] = kids, count
    return files, children, primitives


def plan_libraries(top, children, primitives):
    """Return the modules to build as libraries, children before parents."""
    sizes = {}

    def size(module):
        if module not in sizes:
            sizes[module] = primitives[module] + sum(size(kid) for kid in children[module])
        return sizes[module]

    order = []

    def visit(module):
        for kid in dict.fromkeys(children[module]):
            visit(kid)
        if module != top and size(module) > LIBRARY_PRIMITIVES and module not in order:
            order.append(module)

    visit(top)
    return order


def library_sources(module, files, children, libraries, folder):
    """Return the module's own file, those of its small submodules and the
    wrappers of the libraries it instantiates."""
    sources, pending = [], [module]
    while pending:
        current = pending.pop()
        if current != module and current in libraries:
            wrapper = folder / current / f"{current}.sv"
            if wrapper not in sources:
                sources.append(wrapper)
            continue
        if files[current] not in sources:
            sources.append(files[current])
            pending.extend(children[current])
    return sources


def build_library(module, sources, folder):
    build_dir = folder / module
    stamp = build_dir / "sources.sha256"
    key = digest(sources, *VERILATOR_ARGS, *COMPILE_OPTIONS)
    if (build_dir / f"lib{module}.a").exists() and stamp.exists() and stamp.read_text() == key:
        print(f"gls: library {module} unchanged since the last run")
        return True
    stamp.unlink(missing_ok=True)
    commands = [["verilator", "--cc", "--lib-create", module, "--top-module", module,
                 "--prefix", f"V{module}", "-Mdir", str(build_dir), *VERILATOR_ARGS,
                 "--timescale", "1ps/1ps", *map(str, sources)],
                ["make", "-C", str(build_dir), "-f", f"V{module}.mk",
                 *COMPILE_OPTIONS]]
    for command in commands:
        result = subprocess.run(command, capture_output=True, text=True)
        if result.returncode != 0:
            raise SystemExit(f"run_gls: {command[0]} failed for {module}\n"
                             f"{result.stdout[-4000:]}{result.stderr[-4000:]}")
    stamp.write_text(key)
    return True


def build_verilator_libraries(netlist, common, build_dir):
    """Build the libraries, then the top against their wrappers and archives."""
    files, children, primitives = split_modules(netlist, build_dir / "modules")
    if TOP not in files:
        raise SystemExit(f"run_gls: {netlist} has no module {TOP}")
    libraries = plan_libraries(TOP, children, primitives)
    folder = build_dir / "libraries"
    folder.mkdir(parents=True, exist_ok=True)
    sources = {module: library_sources(module, files, children, libraries, folder)
               for module in libraries}
    waiting = {module: {source.stem for source in sources[module] if source.suffix == ".sv"}
               for module in libraries}
    done, running = set(), {}
    while len(done) < len(libraries):
        for module in libraries:
            if module in done or module in running.values() or len(running) == BUILD_JOBS:
                continue
            if waiting[module] <= done:
                size = sum(primitives[source.stem] for source in sources[module]
                           if source.suffix == ".v")
                print(f"gls: library {module}, {size} primitives")
                job = Measured(build_library, module, sources[module] + common, folder,
                               label=module)
                running[job] = module
        if not running:
            raise SystemExit("run_gls: libraries wait on each other")
        while not any(job.finished() for job in running):
            time.sleep(2)
        for job in [job for job in running if job.finished()]:
            job.result()
            done.add(running.pop(job))
    # Static libraries are linked parents first, because a parent calls its
    # children's wrapper functions.
    archives = [folder / module / f"lib{module}.a" for module in reversed(libraries)]
    sources = library_sources(TOP, files, children, libraries, folder) + common
    measured(build_verilator, sources, build_dir, archives)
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
def main_rtl(build_dir):
    logging.basicConfig(level=logging.INFO, format="gls: %(message)s")
    build_dir = Path(build_dir).absolute()
    measured(build_rtl, build_dir)
    total, failed = measured(run, build_dir, "verilator")
    if total == 0:
        raise SystemExit("run_gls: no test ran on the RTL")
    print(f"gls: verilator on the RTL: {total - failed} of {total} tests passed")
    return 1 if failed else 0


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
                     [two_state / "netlist.v", macros]))

    failures = 0
    for simulator, part, folder, sources in runs:
        if simulator == "verilator":
            build_verilator_libraries(sources[0], sources[1:], folder)
        else:
            measured(build, sources, folder)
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
    parser.add_argument("--rtl", action="store_true")
    parser.add_argument("paths", nargs="+", metavar="PATH")
    arguments = parser.parse_args()
    if len(arguments.paths) != (1 if arguments.rtl else 3):
        parser.error("wrong number of paths")
    if arguments.rtl:
        sys.exit(main_rtl(*arguments.paths))
    sys.exit(main(*arguments.paths, arguments.verilator))
