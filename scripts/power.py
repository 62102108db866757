#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# power.py: activity dump and per-unit power summary
# ----------------------------------------------------------------------------
"""Usage: power.py activity POWER_HOME CYCLES
       power.py scope POWER_HOME INSTANCE
       power.py summary POWER_HOME REPORT...
       power.py macros POWER_HOME

activity runs the full-rate pulse test with a SAIF dump of its first CYCLES
clock cycles and writes the toggle counts of each unit instance to
POWER_HOME/top/<instance>.act. scope writes those of an instance inside a
unit (u_mf.u_stats), with names relative to it, from its unit's file.
summary reads each report_power output (WC), named by unit or by
unit@instance, and fails on a missing report or a line it cannot read.
macros gives each unit's macro clock edges and enable duty from the dump.
"""
import json
import os
import re
import resource
import sys
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[1]
CLOCK_PS = 1667
TOP = "ovf_top"
TEST = "test_pulses_full_rate"


# ============================================================================
# SAIF reading
# ============================================================================
TOKEN = re.compile(r"\(|\)|(?:\\.|[^\s()\\])+")


def unescape(name):
    return re.sub(r"\\(.)", r"\1", name)


def read_saif(path):
    """Return the duration and, per net, its hierarchical name and (T1, TC).

    Names are joined with '.', as synthesis joins the names of flattened
    instances, and the SAIF root instance is left out.
    """
    tokens = TOKEN.findall(path.read_text(errors="replace"))
    duration, nets, scope = None, {}, []
    depth_of_scope, index = [], 0
    depth = 0
    while index < len(tokens):
        token = tokens[index]
        if token == "(":
            depth += 1
            keyword = tokens[index + 1]
            if keyword == "DURATION":
                duration = int(tokens[index + 2])
            elif keyword == "INSTANCE":
                scope.append(unescape(tokens[index + 2]))
                depth_of_scope.append(depth)
                index += 3
                continue
            elif keyword == "NET":
                index += 2
                index = read_nets(tokens, index, scope, nets)
                depth -= 1
                continue
            index += 2
            continue
        if token == ")":
            if depth_of_scope and depth_of_scope[-1] == depth:
                depth_of_scope.pop()
                scope.pop()
            depth -= 1
        index += 1
    if duration is None or depth != 0:
        raise ValueError(f"{path} is not a complete SAIF file")
    return duration, nets


def read_nets(tokens, index, scope, nets):
    """Read the entries of one NET group up to its closing bracket."""
    prefix = ".".join(scope[1:] + [""]) if len(scope) > 1 else ""
    while tokens[index] == "(":
        name = unescape(tokens[index + 1])
        index += 2
        values = {}
        while tokens[index] == "(":
            values[tokens[index + 1]] = int(tokens[index + 2])
            if tokens[index + 3] != ")":
                raise ValueError(f"net {name}: unexpected {tokens[index + 3]}")
            index += 4
        if tokens[index] != ")" or "T1" not in values or "TC" not in values:
            raise ValueError(f"net {name}: T1 or TC missing")
        nets[prefix + name] = (values["T1"], values["TC"])
        index += 1
    if tokens[index] != ")":
        raise ValueError(f"NET group in {'.'.join(scope)} not closed")
    return index + 1


ELEMENT = re.compile(r"^(.*)\[(\d+)\]\[(\d+)\]$")


def add_flat_names(nets):
    """Add the names that synthesis gives to the flops of unpacked arrays.

    Where an array of registers becomes flops, synthesis may join its
    entries into one vector, entry after entry from the lowest index, and
    name its bits name[f] or name[low][f].
    """
    arrays = {}
    for name in nets:
        match = ELEMENT.match(name)
        if match:
            arrays.setdefault(match.group(1), []).append(
                (int(match.group(2)), int(match.group(3)), name))
    for base, bits in arrays.items():
        first_entry = min(entry for entry, _, _ in bits)
        first_bit = min(bit for _, bit, _ in bits)
        width = max(bit for _, bit, _ in bits) - first_bit + 1
        for entry, bit, name in bits:
            flat = (entry - first_entry) * width + bit - first_bit
            for alias in (f"{base}[{flat}]", f"{base}[{first_entry}][{flat}]"):
                nets.setdefault(alias, nets[name])


def split_units(power_home, duration, nets):
    """Write each unit instance's nets as 'name duty activity', names relative to it."""
    cycles = duration / CLOCK_PS
    add_flat_names(nets)
    units = {}
    for name, (high, toggles) in nets.items():
        instance, _, rest = name.partition(".")
        if instance.startswith("u_") and rest:
            units.setdefault(instance, []).append(
                f"{rest} {high / duration:.6g} {toggles / cycles:.6g}")
    for instance, lines in units.items():
        (power_home / "top" / f"{instance}.act").write_text("\n".join(sorted(lines)) + "\n")
    return units


# ============================================================================
# Activity
# ============================================================================
def activity(power_home, cycles):
    top = power_home / "top"
    dump = top / "activity.saif"
    dump.unlink(missing_ok=True)
    for old in top.glob("u_*.act"):
        old.unlink()
    os.environ["OVF_BUILD_ROOT"] = str(power_home)
    top.mkdir(parents=True, exist_ok=True)

    # The RAM wrappers are built as for synthesis (OVF_SRAM_MACROS), so that
    # their flops and macros carry the names that the layouts give them.
    # Arrays up to the wrapper's flop limit are traced, because their bits
    # are flops in the layout, and the macro models, whose contents are no
    # net of the layout, are not. The bench's bound monitors are built as in
    # the top-level tests, which look them up, and are not traced either.
    control = top.parent / "activity.vlt"
    control.write_text('`verilator_config\ntracing_off -file "*/fakeram7_models.v"\n'
                       'tracing_off -file "*/ovf_mf_crossing_mon.sv"\n')

    # The cocotb main enables tracing only under VM_TRACE, which a SAIF-only
    # build leaves at 0, so it is set by hand. The wrapper scope ($rootio) is
    # left out because read_saif stops on its name.
    os.environ["OVF_EXTRA_BUILD_ARGS"] = " ".join([
        "--trace-saif", "--trace-underscore", "--no-trace-top", "--no-trace-params",
        "--trace-max-array", "4096", "-CFLAGS", "-DVM_TRACE=1",
        f"-DOVF_DUMP_CYCLES={cycles}", "-DOVF_SRAM_MACROS=1", str(control)])
    for folder in ("dv/tests/top", "dv/tests/common", "dv/bfm", "dv/model", "dv"):
        sys.path.insert(0, str(REPO / folder))
    from ovf_build import TEST_SIZE, build_sim, run_sim
    from ovf_top_bench import TOP_MONITORS, TOP_PUBLIC_MODULES

    build_sim(TOP, ["rtl/ovf_top.f"], "top", parameters=TEST_SIZE,
              extra_sources=[REPO / "dv" / "gls" / "fakeram7_models.v",
                             REPO / "dv" / "gls" / "ovf_activity_dump.sv", *TOP_MONITORS],
              public_modules=TOP_PUBLIC_MODULES)

    # The dump ends the simulation, so the test is cut off and its verdict
    # is not used.
    start = time.time()
    before = resource.getrusage(resource.RUSAGE_CHILDREN)
    log = top / "activity.log"
    try:
        run_sim(TOP, ["test_top"], "top", testcase=TEST, test_dir=REPO / "dv" / "tests" / "top",
                run_dir=top, log_file=log)
    except (AssertionError, SystemExit) as error:
        print(f"power: test cut off at the end of the dump ({error!r})")
    wall = time.time() - start
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    cpu = usage.ru_utime + usage.ru_stime - before.ru_utime - before.ru_stime

    if not dump.is_file():
        raise SystemExit(f"power: {dump} was not written")
    duration, nets = read_saif(dump)
    dumped = len(nets)
    if duration != cycles * CLOCK_PS:
        raise SystemExit(f"power: {dump} covers {duration} ps, not {cycles} cycles")
    units = split_units(power_home, duration, nets)
    if not units:
        raise SystemExit(f"power: {dump} holds no unit instance")
    (top / "activity.txt").write_text(
        f"test {TEST}\nwindow_us 0 {duration / 1e6:.1f}\ncycles {cycles}\n"
        f"wall_s {wall:.0f}\ncpu_s {cpu:.0f}\n"
        f"max_rss_mb {usage.ru_maxrss / 1024:.0f}\nnets {dumped}\n")
    print(f"power: {dump} covers 0 to {duration / 1e6:.1f} us, {dumped} nets in "
          f"{len(units)} instances, {wall:.0f} s of wall time, "
          f"largest process {usage.ru_maxrss / 1024:.0f} MB with the build")
    return 0


# ============================================================================
# Instances inside a unit
# ============================================================================
def scope(power_home, instance):
    """Write POWER_HOME/top/<instance>.act from the file of its unit instance."""
    top = power_home / "top"
    unit, _, rest = instance.partition(".")
    source = top / f"{unit}.act"
    if not source.is_file():
        print(f"power: {source} missing, run the activity step first")
        return 1
    if not rest:
        return 0
    prefix = rest + "."
    lines = [line[len(prefix):] for line in source.read_text().splitlines()
             if line.startswith(prefix)]
    if not lines:
        print(f"power: {source.name} holds no net of {instance}")
        return 1
    (top / f"{instance}.act").write_text("\n".join(lines) + "\n")
    print(f"power: {len(lines)} nets of {instance}")
    return 0


# ============================================================================
# Summary
# ============================================================================
SOURCE = re.compile(r"^source (layout|netlist)$")
OUTPUTS = re.compile(r"^(flops|macro_outputs) (\d+) from_dump (\d+)$")
NAMED = re.compile(r"^named_nets from_dump (\d+)$")
DRIVERS = re.compile(r"^drivers (\w+) (\d+)$")
ORIGINS = ("dump", "propagated", "clock", "constant", "other")


def unit_power(power_home, name):
    """Power in W (internal, switching, leakage, total, macros) and the activity counts."""
    path, text = power_home / f"{name}.rpt.json", power_home / f"{name}.rpt"
    for report in (path, text):
        if not report.is_file():
            raise ValueError(f"{report.name} missing")
    try:
        groups = json.loads(path.read_text())
        values = [float(groups["Total"][key])
                  for key in ("internal", "switching", "leakage", "total")]
        values.append(float(groups["Macro"]["total"]))
    except (json.JSONDecodeError, KeyError, TypeError, ValueError) as error:
        raise ValueError(f"{path.name} not understood: {error}") from error
    counts = activity_counts(text)
    if counts["dump"] == 0:
        raise ValueError(f"{text.name}: no driver took its activity from the dump")
    return values, counts


def activity_counts(report):
    """Drivers by activity origin, and register and macro outputs found in the dump.

    Origins other than the dump, propagation, the clock and tie cells (a
    default activity, for example) are counted together as other.
    """
    counts, section = {}, None
    for line in report.read_text().splitlines():
        if line.startswith("== "):
            section = line[3:].strip()
            continue
        if section != "activity" or not line.strip():
            continue
        outputs, named, drivers = OUTPUTS.match(line), NAMED.match(line), DRIVERS.match(line)
        source = SOURCE.match(line)
        if source:
            counts["source"] = source.group(1)
        elif outputs:
            counts[outputs.group(1)] = int(outputs.group(2))
            counts[outputs.group(1) + "_from_dump"] = int(outputs.group(3))
        elif named:
            counts["named_nets_from_dump"] = int(named.group(1))
        elif drivers:
            origin = drivers.group(1) if drivers.group(1) in ORIGINS else "other"
            counts[origin] = counts.get(origin, 0) + int(drivers.group(2))
        else:
            raise ValueError(f"{report.name}: line not understood: {line.strip()}")
    needed = ("source", "flops", "macro_outputs", "named_nets_from_dump", "dump")
    missing = [key for key in needed if key not in counts]
    if missing:
        raise ValueError(f"{report.name}: activity section lacks {', '.join(missing)}")
    for origin in ORIGINS:
        counts.setdefault(origin, 0)
    return counts


def summary(power_home, names):
    info = power_home / "top" / "activity.txt"
    if not info.is_file():
        print(f"power: {info} missing, run the activity step first")
        return 1
    fields = dict(line.split(" ", 1) for line in info.read_text().splitlines())
    start, end = fields["window_us"].split()
    label = max(18, *(len(name) for name in names))
    print(f"Activity of {fields['test']} from {start} to {end} us, WC corner")
    print(f"{'':<{label}} {'power, mW':^42} {'macros':>7} {'drivers by origin of activity':^38}"
          f" {'in dump':^14}")
    print(f"{'unit':<{label}} {'internal':>9} {'switching':>10} {'leakage':>9} {'total':>9}"
          f" {'share':>7} {'dump':>6} {'propagated':>11} {'clock':>6} {'tie':>5} {'other':>6}"
          f" {'flops':>6} {'macros':>7} {'from':>8}")
    sums = [0.0] * 5
    failed = 0
    sources = set()
    for name in names:
        try:
            values, counts = unit_power(power_home, name)
        except ValueError as error:
            print(f"{name:<{label}} FAIL, {error}")
            failed += 1
            continue
        sums = [a + b for a, b in zip(sums, values)]
        sources.add(counts["source"])
        drivers = sum(counts[origin] for origin in ORIGINS)
        shares = [counts[origin] / drivers for origin in ORIGINS]
        flops = counts["flops_from_dump"] / counts["flops"] if counts["flops"] else 1.0
        macros = (counts["macro_outputs_from_dump"] / counts["macro_outputs"]
                  if counts["macro_outputs"] else None)
        print(f"{name:<{label}} " + " ".join(f"{value * 1e3:>{width}.3f}" for value, width
                                           in zip(values, (9, 10, 9, 9)))
              + f" {values[4] / values[3]:>7.1%}"
              + "".join(f" {share:>{width}.0%}" for share, width in zip(shares, (6, 11, 6, 5, 6)))
              + f" {flops:>6.0%}" + (f" {macros:>7.0%}" if macros is not None else f" {'-':>7}")
              + f" {counts['source']:>8}")
    print(f"{'sum':<{label}} " + " ".join(f"{value * 1e3:>{width}.3f}" for value, width
                                        in zip(sums, (9, 10, 9, 9)))
          + (f" {sums[4] / sums[3]:>7.1%}" if sums[3] else ""))
    if "netlist" in sources:
        print("Rows from a netlist are before placement, with pin loads only and an ideal clock.")
    return 1 if failed else 0


# ============================================================================
# Macro clock edges
# ============================================================================
def macro_edges(power_home):
    """Print, per unit, its macros and the rising edges of their gated clocks.

    The gate's output in each macro wrapper (u_macro.macro_clk) toggles twice
    for every edge that the macro sees, and its enable (u_macro.ce) gives the
    share of cycles with an access.
    """
    top = power_home / "top"
    info = top / "activity.txt"
    if not info.is_file():
        print(f"power: {info} missing, run the activity step first")
        return 1
    cycles = int(dict(line.split(" ", 1) for line in info.read_text().splitlines())["cycles"])
    print(f"Macro clocks over {cycles} cycles")
    print(f"{'unit':<18} {'macros':>7} {'edges per cycle':>16} {'per macro':>10} {'enable duty':>12}")
    found = 0
    for path in sorted(top.glob("u_*.act")):
        if "." in path.stem:
            continue
        edges, enable, count = 0.0, 0.0, 0
        for line in path.read_text().splitlines():
            name, duty, toggles = line.split(" ")
            if name.endswith("u_macro.macro_clk"):
                edges += float(toggles) / 2
                count += 1
            elif name.endswith("u_macro.ce"):
                enable += float(duty)
        if count:
            found += 1
            print(f"{path.stem:<18} {count:>7} {edges:>16.4f} {edges / count:>10.4f}"
                  f" {enable / count:>12.4f}")
    if not found:
        print("power: the dump holds no gated macro clock")
        return 1
    return 0


def main():
    args = sys.argv[1:]
    if len(args) == 3 and args[0] == "activity":
        return activity(Path(args[1]), int(args[2]))
    if len(args) == 3 and args[0] == "scope":
        return scope(Path(args[1]), args[2])
    if len(args) == 2 and args[0] == "macros":
        return macro_edges(Path(args[1]))
    if len(args) >= 3 and args[0] == "summary":
        return summary(Path(args[1]), args[2:])
    raise SystemExit(__doc__.strip())


if __name__ == "__main__":
    sys.exit(main())
