#!/usr/bin/env python3
# ----------------------------------------------------------------------------
# gls_netlist.py: lean cell models and netlist rewrite for Icarus
# ----------------------------------------------------------------------------
"""Usage: gls_netlist.py [--two-state] CELL_MODEL_DIR NETLIST OUT_DIR

Icarus needs about 11 kB of elaboration memory for every instance of a
platform cell model, too much for the test-size netlist. Every combinational
cell output therefore becomes a user-defined primitive whose table is the
four-state behaviour of the cell's own gate network, and the primitives of
every sequential cell are placed in the netlist without its timing checks.

With --two-state the netlist suits Verilator, which inlines every cell
model and slows down on a module of hundreds of thousands of instances.
Each combinational output becomes a continuous assignment of the cell's own
gate network, and each flop or latch table a process on a register of its
own, so that no cell instance is left. Flop outputs get no delay, because
Verilator evaluates gated clocks before it updates any flop.
"""
import itertools
import random
import re
import sys
from pathlib import Path

GATES = ("and", "or", "not", "buf", "nand", "nor", "xor", "xnor")
TRITS = (0, 1, "x")
SEQUENCE_STEPS = 40000
PREFIX = "ovf_gls_"
FANOUT = 32
INSTANCE_HEADER = re.compile(r"^\s*(\w+)\s+(\\\S+\s|\w+)\s*\(")

# Two-state stand-ins for the platform's flop and latch tables, written into
# the netlist as processes, keyed by the tables' ports in order. The notifier
# and clock-check inputs only produce X, so they are ignored, and the check
# primitives are left out. A flop with set and reset both asserted takes the
# other one's value when one is released, as the tables do, hence the second
# process.
TWO_STATE_PROCESSES = {
    "altos_dff": ("q v clk d xcr",
                  ["always @(posedge {clk}) {q} <= {d};"]),
    "altos_dff_r": ("q v clk d r xcr",
                    ["always @(posedge {clk} or posedge {r}) {q} <= {r} ? 1'b0 : {d};"]),
    "altos_dff_s": ("q v clk d s xcr",
                    ["always @(posedge {clk} or posedge {s}) {q} <= {s} ? 1'b1 : {d};"]),
    "altos_dff_sr_0": ("q v clk d s r xcr",
                       ["always @(posedge {clk} or posedge {s} or posedge {r}) "
                        "{q} <= {r} ? 1'b0 : ({s} ? 1'b1 : {d});",
                        "always @(negedge {r}) if ({s}) {q} <= 1'b1;"]),
    "altos_dff_sr_1": ("q v clk d s r xcr",
                       ["always @(posedge {clk} or posedge {s} or posedge {r}) "
                        "{q} <= {s} ? 1'b1 : ({r} ? 1'b0 : {d});",
                        "always @(negedge {s}) if ({r}) {q} <= 1'b0;"]),
    "altos_latch": ("q v clk d",
                    ["always @({clk} or {d}) if ({clk}) {q} <= {d};"]),
    "altos_latch_r": ("q v clk d r",
                      ["always @({clk} or {d} or {r}) if ({r}) {q} <= 1'b0; "
                       "else if ({clk}) {q} <= {d};"]),
    "altos_latch_s": ("q v clk d s",
                      ["always @({clk} or {d} or {s}) if ({s}) {q} <= 1'b1; "
                       "else if ({clk}) {q} <= {d};"]),
    "altos_latch_sr_0": ("q v clk d s r",
                         ["always @({clk} or {d} or {s} or {r}) if ({r}) {q} <= 1'b0; "
                          "else if ({s}) {q} <= 1'b1; else if ({clk}) {q} <= {d};"]),
    "altos_latch_sr_1": ("q v clk d s r",
                         ["always @({clk} or {d} or {s} or {r}) if ({s}) {q} <= 1'b1; "
                          "else if ({r}) {q} <= 1'b0; else if ({clk}) {q} <= {d};"]),
}
TWO_STATE_CHECKS = ("altos_dff_err", "altos_dff_r_err", "altos_dff_s_err", "altos_dff_sr_err")


# ============================================================================
# Cell models
# ============================================================================
class Cell:
    def __init__(self, name, outputs, inputs, primitives):
        self.name = name
        self.outputs = outputs
        self.inputs = inputs
        self.primitives = primitives

    @property
    def sequential(self):
        return any(kind not in GATES for kind, _ in self.primitives)

    @property
    def combinational(self):
        return bool(self.inputs) and all(kind in GATES for kind, _ in self.primitives)

    def expression(self, output):
        """The output as one expression, with @n@ standing for input n."""
        drivers = {args[0]: (kind, args[1:]) for kind, args in self.primitives}

        def term(net):
            if net in self.inputs:
                return f"@{self.inputs.index(net)}@"
            if net.startswith("1'b"):
                return net
            kind, args = drivers[net]
            operands = [term(arg) for arg in args]
            if kind == "buf":
                return operands[0]
            if kind == "not":
                return f"~{operands[0]}"
            operator = {"and": " & ", "nand": " & ", "or": " | ", "nor": " | ",
                        "xor": " ^ ", "xnor": " ^ "}[kind]
            joined = f"({operator.join(operands)})"
            return f"~{joined}" if kind in ("nand", "nor", "xnor") else joined

        return term(output)


def split_names(text):
    return [name.strip() for name in text.split(",") if name.strip()]


def read_cells(cell_dir):
    files = sorted(Path(cell_dir).glob("*_RVT_*.v"))
    if not files:
        raise SystemExit(f"gls_netlist: no RVT cell models in {cell_dir}")
    cells = {}
    udps = {}
    for path in files:
        text = path.read_text()
        for match in re.finditer(r"`ifdef (_udp_def_\w+)\s*`else.*?`endif", text, flags=re.S):
            udps.setdefault(match.group(1), match.group(0))
        for match in re.finditer(r"\bmodule\s+(\w+)\s*\([^)]*\);(.*?)\bendmodule", text, flags=re.S):
            name, body = match.groups()
            function = body.split("// Function", 1)[-1].split("// Timing", 1)[0]
            if "specify" in function:
                raise SystemExit(f"gls_netlist: timing inside the function of {name}")
            primitives = []
            for kind, args in re.findall(r"^\s*(\w+)\s*\(([^;]*)\);", function, flags=re.M):
                args = [re.sub(r"^delayed_", "", arg) for arg in split_names(args)]
                args = ["1'b0" if arg == "notifier" else arg for arg in args]
                primitives.append((kind, args))
            outputs = [n for d in re.findall(r"\boutput\s+([^;]*);", body) for n in split_names(d)]
            inputs = [n for d in re.findall(r"\binput\s+([^;]*);", body) for n in split_names(d)]
            cells[name] = Cell(name, outputs, inputs, primitives)
    return cells, list(udps.values())


# ============================================================================
# Four-state tables
# ============================================================================
def gate_value(kind, values):
    if kind in ("buf", "not"):
        value = values[0]
        if kind == "not" and value != "x":
            value = 1 - value
        return value
    if kind in ("and", "nand"):
        value = 0 if 0 in values else ("x" if "x" in values else 1)
    elif kind in ("or", "nor"):
        value = 1 if 1 in values else ("x" if "x" in values else 0)
    else:
        value = "x" if "x" in values else sum(values) % 2
    if kind in ("nand", "nor", "xnor") and value != "x":
        value = 1 - value
    return value


def evaluate(cell, inputs):
    nets = dict(zip(cell.inputs, inputs))
    nets.update({"1'b0": 0, "1'b1": 1})
    pending = list(cell.primitives)
    while pending:
        ready = [p for p in pending if all(arg in nets for arg in p[1][1:])]
        if not ready:
            raise SystemExit(f"gls_netlist: {cell.name} has a loop or an undriven net")
        for kind, args in ready:
            nets[args[0]] = gate_value(kind, [nets[arg] for arg in args[1:]])
            pending.remove((kind, args))
    return [nets[name] for name in cell.outputs]


def udp_name(cell, output):
    return f"{PREFIX}{cell.name}__{output}"


def write_udps(cell, handle):
    rows = {output: [] for output in cell.outputs}
    for values in itertools.product(TRITS, repeat=len(cell.inputs)):
        line = " ".join(str(v) for v in values)
        for output, result in zip(cell.outputs, evaluate(cell, values)):
            rows[output].append(f"    {line} : {result};\n")
    for output in cell.outputs:
        handle.write(f"primitive {udp_name(cell, output)} ({output}, {', '.join(cell.inputs)});\n")
        handle.write(f"  output {output};\n  input {', '.join(cell.inputs)};\n  table\n")
        handle.writelines(rows[output])
        handle.write("  endtable\nendprimitive\n\n")


# ============================================================================
# Netlist rewrite
# ============================================================================
def pin_connections(statement):
    # The search starts after the instance name, because an escaped name
    # such as \u_gate.u_icg holds a dot and a word like a pin of its own.
    pins = {}
    header = INSTANCE_HEADER.match(statement)
    index = header.end() - 1 if header else 0
    while True:
        index = statement.find(".", index)
        if index < 0:
            return pins
        match = re.match(r"\.(\w+)\s*\(", statement[index:])
        if not match:
            index += 1
            continue
        index += match.end()
        depth, start = 1, index
        while depth:
            char = statement[index]
            if char == "\\":
                while not statement[index].isspace():
                    index += 1
            elif char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            index += 1
        pins[match.group(1)] = statement[start:index - 1].strip()


def suffixed(instance, suffix):
    if instance.startswith("\\"):
        return instance.rstrip() + suffix + " "
    return instance + suffix


class Rewriter:
    """Rewrites cell instances into primitives, one module at a time.

    Icarus walks the whole connection ring of a net each time it looks up
    the net, so a net that drives tens of thousands of primitives directly
    (clock, reset, a memory's write enable) costs quadratic time. In the
    four-state netlist every net with more than FANOUT primitive loads is
    therefore given a tree of buffers. The zero-delay buffers add delta cycles only, and flop outputs
    change 1 ps after the clock, so the tree cannot move a capture.
    """

    def __init__(self, cells, two_state=False):
        self.cells = cells
        self.two_state = two_state
        self.nets = 0
        self.trees = 0
        self.counts = {"primitive": 0, "inlined": 0, "buffer": 0, "net": 0}
        self.used = set()
        self.primitives = []
        self.expressions = {}
        self.registers = set()

    def net(self, pins, name):
        if name.startswith("1'b"):
            return name
        if not pins.get(name):
            self.nets += 1
            self.counts["net"] += 1
            pins[name] = f"{PREFIX}net{self.nets}"
        return pins[name] + " " if "\\" in pins[name] else pins[name]

    def instance(self, cell, instance, statement):
        pins = pin_connections(statement)
        unknown = set(pins) - set(cell.inputs) - set(cell.outputs)
        if unknown:
            raise SystemExit(f"gls_netlist: {cell.name} {instance.strip()} has no pins "
                             f"{sorted(unknown)}")
        self.used.add(cell.name)
        if cell.combinational:
            self.counts["primitive"] += 1
            for output in cell.outputs:
                if output in pins:
                    args = [self.net(pins, output)] + [self.net(pins, n) for n in cell.inputs]
                    kind = udp_name(cell, output)
                    if self.two_state and kind not in self.expressions:
                        self.expressions[kind] = cell.expression(output)
                    self.primitives.append([kind, suffixed(instance, "__" + output), args])
            return
        self.counts["inlined"] += 1
        # Flop and latch outputs change 1 ps after the clock, so that no
        # capture depends on the order of delta cycles between the gated and
        # ungated clock branches or the macro models.
        for number, (kind, args) in enumerate(cell.primitives):
            if self.two_state and kind in TWO_STATE_CHECKS:
                pins[args[0]] = "1'b0"
                continue
            if self.two_state and kind in TWO_STATE_PROCESSES:
                self.registers.add(self.net(pins, args[0]).strip())
            elif cell.sequential and kind == "buf" and args[0] in cell.outputs and not self.two_state:
                kind = "buf #1"
            self.primitives.append(
                [kind, suffixed(instance, f"__{number}"), [self.net(pins, a) for a in args]])

    def buffer_tree(self, expression, loads):
        """Give each load a leaf of a buffer tree rooted at the expression."""
        lines = []
        level = loads
        while len(level) > FANOUT:
            self.trees += 1
            groups = [level[i:i + FANOUT] for i in range(0, len(level), FANOUT)]
            nodes = [f"{PREFIX}fan{self.trees}_{i}" for i in range(len(groups))]
            for node, group in zip(nodes, groups):
                for primitive, position in group:
                    primitive[2][position] = node
            level = [[["buf", f"{node}_buf", [node, expression]], 1] for node in nodes]
            lines.extend(primitive for primitive, _ in level)
        self.counts["buffer"] += len(lines)
        return lines

    def flush(self, writer):
        loads = {}
        for primitive in self.primitives:
            for position in range(1, len(primitive[2])):
                expression = primitive[2][position]
                if not expression.startswith("1'b"):
                    loads.setdefault(expression, []).append((primitive, position))
        extra = []
        for expression, users in loads.items():
            if len(users) > FANOUT and not self.two_state:
                extra.extend(self.buffer_tree(expression, users))
        if self.two_state:
            # Generated nets are declared, because a continuous assignment
            # can read a net before the gate that drives it.
            generated = sorted({arg.strip() for _, _, args in self.primitives
                                for arg in args if arg.startswith(PREFIX)})
            writer.writelines(f"  {'reg' if net in self.registers else 'wire'} {net};\n"
                              for net in generated)
            self.registers.clear()
        for kind, name, args in self.primitives + extra:
            if kind in self.expressions:
                value = re.sub(r"@(\d+)@", lambda match: args[int(match.group(1)) + 1],
                               self.expressions[kind])
                writer.write(f"  assign {args[0]} = {value};\n")
            elif kind in TWO_STATE_PROCESSES and self.two_state:
                ports, processes = TWO_STATE_PROCESSES[kind]
                nets = dict(zip(ports.split(), args))
                writer.writelines(f"  {process.format(**nets)}\n" for process in processes)
            else:
                writer.write(f"  {kind} {name} ({', '.join(args)});\n")
        # Generated names are numbered within each module, so that a module
        # reads the same whatever the modules ahead of it hold.
        self.primitives = []
        self.nets = 0
        self.trees = 0

    def rewrite(self, source, target):
        with open(source) as reader, open(target, "w") as writer:
            writer.write("`timescale 1ps/1ps\n")
            statement = cell = name = None
            for line in reader:
                if statement is not None:
                    statement.append(line)
                    if line.strip().endswith(");"):
                        self.instance(cell, name, "".join(statement))
                        statement = None
                    continue
                if line.lstrip().startswith("(*"):
                    continue
                if line.strip() == "endmodule":
                    self.flush(writer)
                match = INSTANCE_HEADER.match(line)
                if match and match.group(1) in self.cells:
                    cell, name = self.cells[match.group(1)], match.group(2)
                    statement = [line]
                    if line.strip().endswith(");"):
                        self.instance(cell, name, line)
                        statement = None
                    continue
                writer.write(line)
            if statement is not None or self.primitives:
                raise SystemExit(f"gls_netlist: {source} ends inside a module")


# ============================================================================
# Equivalence bench
# ============================================================================
def gray_code(width, trits=(0, 1, 2)):
    """Every vector of the width over the trits, one changing per step."""
    if width == 0:
        return [()]
    lower = gray_code(width - 1, trits)
    return [(trit,) + rest for number, trit in enumerate(trits)
            for rest in (lower if number % 2 == 0 else lower[::-1])]


def write_bench(cells, udps, folder, two_state=False):
    """Compare the rewrite with the platform models on every ternary input
    vector, one input changing per step, then on random single-input steps.
    The two-state models are compared on 0 and 1 only."""
    trits = (0, 1) if two_state else (0, 1, 2)
    if not two_state:
        write_models(cells, udps, cells, Path(folder, "eq_cells.v"))
    width = max(len(cell.inputs) for cell in cells.values())
    combinational = [c for c in cells.values() if c.combinational]
    sequential = [c for c in cells.values() if not c.combinational]
    outputs = sum(len(c.outputs) for c in cells.values())
    body = []
    bit = 0
    for number, cell in enumerate(cells.values()):
        pins = [f".{name}(stim[{index}])" for index, name in enumerate(cell.inputs)]
        for output in cell.outputs:
            pins.append(f".{output}(out[{bit}])")
            bit += 1
        body.append(f"  {cell.name} u{number} ({', '.join(pins)});\n")
    netlist = "".join(body)
    for name in ("ref", "new"):
        Path(folder, f"eq_{name}.v").write_text(
            f"module {PREFIX}eq_{name} (\n    stim,\n    out\n);\n"
            f"  input [{width - 1}:0] stim;\n  output [{outputs - 1}:0] out;\n{netlist}endmodule\n")
    Rewriter(cells, two_state).rewrite(Path(folder, "eq_new.v"), Path(folder, "eq_new_rewritten.v"))

    vectors = gray_code(width, trits)
    rng = random.Random(1)
    vector = list(vectors[-1])
    for _ in range(SEQUENCE_STEPS):
        index = rng.randrange(width)
        vector[index] = rng.choice([t for t in trits if t != vector[index]])
        vectors.append(tuple(vector))
    with open(Path(folder, "eq_stim.mem"), "w") as handle:
        for vector in vectors:
            handle.write("".join("01x"[t] for t in reversed(vector)) + "\n")
    # Flops that start at X in the platform models start at random values in
    # a two-state simulator, so only outputs known in the reference count.
    if two_state:
        known = "ref_out[bit] !== 1'bx && "
    else:
        known = ""
    Path(folder, "eq_bench.v").write_text(f"""`timescale 1ns/10ps
module {PREFIX}eq_bench;
  localparam integer STEPS = {len(vectors)};
  reg  [{width - 1}:0] mem [0:STEPS-1];
  reg  [{width - 1}:0] stim;
  wire [{outputs - 1}:0] ref_out;
  wire [{outputs - 1}:0] new_out;
  wire [{outputs - 1}:0] bad;
  integer step;
  integer errors;
  genvar bit;

  for (bit = 0; bit < {outputs}; bit = bit + 1) begin : g_bit
    assign bad[bit] = {known}new_out[bit] !== ref_out[bit];
  end

  {PREFIX}eq_ref u_ref (.stim(stim), .out(ref_out));
  {PREFIX}eq_new u_new (.stim(stim), .out(new_out));

  initial begin
    $readmemb("eq_stim.mem", mem);
    errors = 0;
    for (step = 0; step < STEPS; step = step + 1) begin
      stim = mem[step];
      #1;
      if (|bad) begin
        errors = errors + 1;
        if (errors <= 10) $display("mismatch at step %0d: %b against %b", step, new_out, ref_out);
      end
    end
    $display("equivalence: {len(combinational)} combinational and {len(sequential)} sequential cells, %0d steps, %0d mismatches", STEPS, errors);
    $finish;
  end
endmodule
""")


def write_models(cells, udps, used, path):
    with open(path, "w") as handle:
        handle.write("`timescale 1ns/10ps\n")
        handle.writelines(udp + "\n" for udp in udps)
        for name in sorted(used):
            if cells[name].combinational:
                write_udps(cells[name], handle)


# ============================================================================
# Main
# ============================================================================
def main(cell_dir, netlist, out_dir, two_state=False):
    out_dir = Path(out_dir)
    out_dir.mkdir(parents=True, exist_ok=True)
    cells, udps = read_cells(cell_dir)
    rewriter = Rewriter(cells, two_state)
    rewriter.rewrite(netlist, out_dir / "netlist.v")
    if not two_state:
        write_models(cells, udps, rewriter.used, out_dir / "cells.v")
    counts = rewriter.counts
    print(f"gls_netlist: {counts['primitive']} cells as primitives, "
          f"{counts['inlined']} sequential cells inlined, {counts['net']} internal nets, "
          f"{counts['buffer']} fanout buffers")
    return cells


if __name__ == "__main__":
    arguments = sys.argv[1:]
    two_state = "--two-state" in arguments
    arguments = [a for a in arguments if a != "--two-state"]
    if len(arguments) != 3:
        raise SystemExit(__doc__)
    main(*arguments, two_state=two_state)
