#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# cut_glue.py: split unit's top module without its sub-blocks
# ----------------------------------------------------------------------------
"""Cut the sub-block instances out of a split unit's synthesized netlist.

Usage: cut_glue.py --unit UNIT --block BLOCK --cut "MODULE..." --source NETLIST
                   --output NETLIST --report REPORT --stat STAT

The source is the unit's netlist from the flow with the cut modules as black
boxes. Every net between a cut instance and the kept logic becomes a port of
BLOCK. Liberty files come from LIB_FILES and the buffer from
MIN_BUF_CELL_AND_PORTS, as the flow exports them. Anything that the cut
cannot place (a net with two drivers, an unknown cell, a missing module)
stops the script.
"""
import argparse
import collections
import json
import os
import re
import subprocess
import sys
import tempfile
from pathlib import Path

SEQUENTIAL = re.compile(r"^(DFF|DHL|DLL|SDF|ICG)")
CLOCK_GATE = re.compile(r"^ICG")
CLOCK_PINS = ("CLK",)


class CutError(Exception):
    pass


def yosys(script, log):
    command = [os.environ.get("YOSYS_EXE", "yosys"), "-q", "-l", str(log), "-p", script]
    if subprocess.run(command).returncode != 0:
        raise CutError(f"yosys failed, see {log}")


def liberty_files():
    files = os.environ.get("LIB_FILES", "").split()
    if not files:
        raise CutError("LIB_FILES is empty")
    return " ".join(files)


# ============================================================================
# Netlist
# ============================================================================
class Netlist:
    """Drivers and loads of every bit of the unit's top module."""

    def __init__(self, module, cut):
        self.module = module
        self.drivers = collections.defaultdict(list)
        self.loads = collections.defaultdict(list)
        self.cut_pins = collections.defaultdict(list)
        self.cut_cells = collections.Counter()
        self.port_bits = set()
        self.clock_bits = set()

        for name, port in module["ports"].items():
            for index, bit in enumerate(port["bits"]):
                self.port_bits.add(bit)
                side = self.drivers if port["direction"] == "input" else self.loads
                side[bit].append(("port", name, index))
        for name, cell in module["cells"].items():
            if cell["type"] in cut:
                self.cut_cells[cell["type"]] += 1
                for pin, bits in cell["connections"].items():
                    for index, bit in enumerate(bits):
                        self.cut_pins[bit].append((name, pin, index))
                        if pin == "clk":
                            self.clock_bits.add(bit)
                continue
            directions = cell.get("port_directions")
            if directions is None:
                raise CutError(f"cell {name} of unknown type {cell['type']}")
            for pin, bits in cell["connections"].items():
                side = self.drivers if directions[pin] == "output" else self.loads
                for index, bit in enumerate(bits):
                    side[bit].append((name, pin, index, cell["type"]))
                    if pin in CLOCK_PINS or (pin == "GCLK" and CLOCK_GATE.match(cell["type"])):
                        self.clock_bits.add(bit)

        self.names = collections.defaultdict(list)
        for name, net in module["netnames"].items():
            # names such as _01234_ are the mapper's own
            if not net["hide_name"] and name not in module["ports"] and not re.fullmatch(r"_\d+_", name):
                for index, bit in enumerate(net["bits"]):
                    self.names[bit].append((name, index, len(net["bits"])))

    def port_name(self, bit):
        """Base name and index of a new port bit: its RTL net, else its cut pin."""
        names = sorted(self.names.get(bit, []), key=lambda item: ("." in item[0], len(item[0])))
        for name, index, width in names:
            match = re.fullmatch(r"(\w+)\[(\d+)\]", name)
            if width == 1 and match:
                return match.group(1), int(match.group(2))
            if re.fullmatch(r"\w+", name):
                return name, index
        cell, pin, index = sorted(self.cut_pins[bit])[0]
        return re.sub(r"\W+", "_", f"{cell}_{pin}").strip("_"), index


# ============================================================================
# Cut
# ============================================================================
def classify(netlist):
    """Sort the bits on cut pins into new inputs, new outputs and bits without a port."""
    kinds = collections.defaultdict(list)
    for bit, pins in netlist.cut_pins.items():
        if isinstance(bit, str):
            kinds["constant"].append(bit)
            continue
        drivers = netlist.drivers.get(bit, [])
        loads = netlist.loads.get(bit, [])
        if len(drivers) > 1:
            raise CutError(f"net of {pins[0][0]}.{pins[0][1]} has {len(drivers)} drivers")
        if drivers:
            driver = drivers[0]
            if driver[0] == "port":
                kinds["unit input"].append(bit)
            elif driver[3].startswith("TIE"):
                kinds["constant"].append(bit)
            elif bit in netlist.clock_bits:
                # A clock that reaches a cut module from a kept clock gate gets
                # no port, because the module's own layout builds its tree from
                # its clk port, and an output port would time the gated clock
                # as data against clk_io. The gate's enable is still timed here.
                kinds["gated clock"].append(bit)
            elif bit in netlist.port_bits:
                kinds["unit output"].append(bit)
            else:
                kinds["output"].append(bit)
        elif not loads:
            kinds["between cut" if len(pins) > 1 else "unconnected"].append(bit)
        elif bit in netlist.clock_bits:
            raise CutError(f"clock net of {pins[0][0]}.{pins[0][1]} is driven by a cut module")
        elif all(load[0] == "port" for load in loads):
            kinds["feedthrough"].append(bit)
        else:
            kinds["input"].append(bit)
    return kinds


def new_ports(netlist, bits, direction, taken, nets):
    """Group new port bits by name into buses, or single bits where a bus has gaps."""
    groups = collections.defaultdict(dict)
    for bit in bits:
        base, index = netlist.port_name(bit)
        if index in groups[base]:
            raise CutError(f"two new port bits are named {base}[{index}]")
        groups[base][index] = bit
    ports = {}
    for base, members in sorted(groups.items()):
        if sorted(members) == list(range(len(members))):
            named = {base: [members[index] for index in range(len(members))]}
        else:
            named = {f"{base}_{index}": [bit] for index, bit in members.items()}
        for name, port_bits in named.items():
            if name in taken or (name in nets and nets[name]["bits"] != port_bits):
                raise CutError(f"port name {name} is taken")
            taken.add(name)
            ports[name] = {"direction": direction, "bits": port_bits}
    return ports


def cut(module, netlist, cut_modules):
    kinds = classify(netlist)
    taken = set(module["ports"])
    nets = module["netnames"]
    inputs = new_ports(netlist, kinds["input"] + kinds["feedthrough"], "input", taken, nets)
    outputs = new_ports(netlist, kinds["output"], "output", taken, nets)
    module["cells"] = {name: cell for name, cell in module["cells"].items()
                       if cell["type"] not in cut_modules}
    for name, port in list(inputs.items()) + list(outputs.items()):
        module["ports"][name] = port
        module["netnames"][name] = {"hide_name": 0, "bits": port["bits"], "attributes": {}}
    return kinds, inputs, outputs


# ============================================================================
# Report
# ============================================================================
def count_cells(module):
    cells = collections.Counter(cell["type"] for cell in module["cells"].values())
    flops = sum(count for kind, count in cells.items() if SEQUENTIAL.match(kind))
    return sum(cells.values()), flops, cells


def write_report(path, args, netlist, kinds, inputs, outputs, before, after):
    width = lambda ports: sum(len(port["bits"]) for port in ports.values())
    rows = [
        ("unit", args.unit),
        ("block", args.block),
        ("cut instances", " ".join(f"{kind}:{count}" for kind, count in sorted(netlist.cut_cells.items()))),
        ("cells in unit top", before[0] - sum(netlist.cut_cells.values())),
        ("sequential cells in unit top", before[1]),
        ("cells in block", after[0]),
        ("sequential cells in block", after[1]),
        ("ports of unit", len(netlist.module["ports"]) - len(inputs) - len(outputs)),
        ("input ports added", f"{len(inputs)} ({width(inputs)} bits)"),
        ("output ports added", f"{len(outputs)} ({width(outputs)} bits)"),
    ]
    labels = {
        "input": "bits from cut pins to kept logic",
        "feedthrough": "bits from cut pins to unit outputs alone",
        "output": "bits from kept logic to cut pins",
        "unit input": "bits from unit inputs to cut pins",
        "unit output": "bits from kept logic to unit outputs and cut pins",
        "between cut": "bits between cut pins alone",
        "constant": "constant bits on cut pins",
        "unconnected": "unconnected cut pins",
        "gated clock": "gated clock bits into cut pins",
    }
    rows += [(label, len(kinds.get(kind, []))) for kind, label in labels.items()]
    Path(path).write_text("".join(f"{name:<52} {value}\n" for name, value in rows))


# ============================================================================
# Main
# ============================================================================
def main():
    parser = argparse.ArgumentParser()
    for option in ("unit", "block", "cut", "source", "output", "report", "stat"):
        parser.add_argument(f"--{option}", required=True)
    args = parser.parse_args()
    cut_modules = set(args.cut.split())
    libs = liberty_files()
    buffer = os.environ.get("MIN_BUF_CELL_AND_PORTS", "").split()
    if len(buffer) != 3:
        raise CutError("MIN_BUF_CELL_AND_PORTS must give a cell, an input and an output")

    with tempfile.TemporaryDirectory(dir=Path(args.output).parent) as work:
        source_json = Path(work) / "source.json"
        yosys(f"read_liberty -lib {libs}; read_verilog {args.source}; write_json {source_json}",
              Path(args.report).with_suffix(".read.log"))
        design = json.loads(source_json.read_text())
        if args.unit not in design["modules"]:
            raise CutError(f"{args.source} holds no module {args.unit}")
        module = design["modules"][args.unit]
        netlist = Netlist(module, cut_modules)
        missing = cut_modules - set(netlist.cut_cells)
        if missing:
            raise CutError(f"no instance of {' '.join(sorted(missing))} in {args.unit}")

        before = count_cells(module)
        kinds, inputs, outputs = cut(module, netlist, cut_modules)
        kept = count_cells(module)
        design["modules"] = {args.block: module}
        cut_json = Path(work) / "cut.json"
        cut_json.write_text(json.dumps(design))

        # A cut pin that drove a unit output directly leaves the new input and
        # the output on one net, which the buffer separates.
        yosys(f"read_liberty -lib {libs}; read_json {cut_json}; hierarchy -check -top {args.block}; "
              f"insbuf -buf {' '.join(buffer)}; opt_clean -purge; check -assert; "
              f"write_json {cut_json}; tee -q -o {args.stat} stat -liberty {' -liberty '.join(libs.split())}; "
              f"write_verilog -noattr -noexpr -nohex -nodec {args.output}",
              Path(args.report).with_suffix(".write.log"))
        after = count_cells(json.loads(cut_json.read_text())["modules"][args.block])

    if after[1] != kept[1] or kept[1] != before[1]:
        raise CutError(f"flops went from {before[1]} to {after[1]}")
    # A tie cell that fed cut pins alone drives nothing after the cut and is
    # removed, and nothing else may go.
    buffers = after[2][buffer[0]] - kept[2][buffer[0]]
    ties = sum(count for kind, count in kept[2].items() if kind.startswith("TIE")) \
        - sum(count for kind, count in after[2].items() if kind.startswith("TIE"))
    shared = [bit for port in inputs.values() for bit in port["bits"] if bit in netlist.port_bits]
    if after[0] != kept[0] + buffers - ties or buffers != len(shared):
        raise CutError(f"cells went from {kept[0]} to {after[0]} with {buffers} buffers added "
                       f"and {ties} tie cells removed")
    write_report(args.report, args, netlist, kinds, inputs, outputs, before, after)
    print(Path(args.report).read_text(), end="")


if __name__ == "__main__":
    try:
        main()
    except CutError as error:
        sys.exit(f"cut_glue: {error}")
