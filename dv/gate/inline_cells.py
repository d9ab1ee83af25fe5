#!/usr/bin/env python3
# Netlist cell inlining for simulation

import argparse
import itertools
import re
import sys
import time

MODULE = re.compile(r"^module (\S+)\(")
PORT = re.compile(r"^\s*(input|output)\s+(?:\[[^]]*\]\s*)?(\w+);")
ASSIGN = re.compile(r"^\s*assign (\w+) = (.*);$")
FLOP = re.compile(r"^\s*always @\(posedge (\w+)\)$")
LATCH = re.compile(r"^\s*always @\*$")
FLOP_UPDATE = re.compile(r"^\s*(\w+) <= (\w+);$")
LATCH_UPDATE = re.compile(r"^\s*if \((\w+)\) (\w+) = (\w+);$")
TOKEN = re.compile(r"\d+'[bdh][0-9a-fA-F]+|[A-Za-z_]\w*")
INSTANCE = re.compile(r"^  (\w+) (\\\S+ |\S+) \($")
PIN = re.compile(r"^    \.(\w+)\((.*)\),?$")
EDGES = ((0, 1), (0, None), (None, 1), (1, 0), (1, None), (None, 0))


class Model:
    """Function of one cell, from the models that Yosys writes from the Liberty files.

    A combinational cell has one expression per output. A flop has a clock and a data
    expression and takes the data on a rising clock. A latch has an enable and a data
    expression and follows the data while the enable is 1.
    """

    def __init__(self, kind, inputs, outputs, control=None, data=None):
        self.kind = kind
        self.inputs = inputs
        self.outputs = outputs
        self.control = control
        self.data = data


def read_models(path):
    """Return every cell whose function the models give."""
    cells = {}
    name = None
    for line in open(path):
        match = MODULE.match(line)
        if match:
            name = match.group(1)
            inputs, outputs, assigns, processes, pending = [], [], {}, [], None
            continue
        if name is None:
            continue

        # Keep the cell if its function is one of the three known forms
        if line.startswith("endmodule"):
            def full(net):
                return expand(net, assigns, inputs)

            if not outputs:
                pass
            elif not processes and all(o in assigns for o in outputs):
                cells[name] = Model("comb", inputs, {o: full(o) for o in outputs})
            elif len(processes) == 1 and len(outputs) == 1 and processes[0][2] == outputs[0]:
                kind, control, _, data = processes[0]
                cells[name] = Model(kind, inputs, {outputs[0]: None}, full(control), full(data))
            name = None
            continue

        # Gather ports, assignments and processes
        match = PORT.match(line)
        if match:
            (inputs if match.group(1) == "input" else outputs).append(match.group(2))
            continue
        match = ASSIGN.match(line)
        if match:
            assigns[match.group(1)] = match.group(2)
            continue
        if FLOP.match(line):
            pending = FLOP.match(line).group(1)
        elif LATCH.match(line):
            pending = "latch"
        elif pending == "latch" and LATCH_UPDATE.match(line):
            control, target, data = LATCH_UPDATE.match(line).groups()
            processes.append(("latch", control, target, data))
            pending = None
        elif pending and pending != "latch" and FLOP_UPDATE.match(line):
            target, data = FLOP_UPDATE.match(line).groups()
            processes.append(("flop", pending, target, data))
            pending = None
        elif "always" in line or "<=" in line or " = " in line:
            processes.append(("other", None, None, None))
    return cells


def expand(net, assigns, inputs):
    """Substitute internal wires until only input pins remain."""
    if net in inputs:
        return net

    def replace(match):
        word = match.group(0)
        if word in inputs or "'" in word:
            return word
        return "(" + expand(word, assigns, inputs) + ")"

    return TOKEN.sub(replace, assigns[net])


def substitute(expression, pins):
    """Put the connected nets in place of the pins of one cell."""
    return TOKEN.sub(lambda m: "(" + pins[m.group(0)] + ")" if m.group(0) in pins else m.group(0),
                     expression)


class Level:
    """One value of three-valued logic, with None for unknown."""

    def __init__(self, value):
        self.value = value

    def __invert__(self):
        return Level(None if self.value is None else 1 - self.value)

    def __and__(self, other):
        if self.value == 0 or other.value == 0:
            return Level(0)
        return Level(None if None in (self.value, other.value) else 1)

    def __or__(self, other):
        if self.value == 1 or other.value == 1:
            return Level(1)
        return Level(None if None in (self.value, other.value) else 0)

    def __xor__(self, other):
        return Level(None if None in (self.value, other.value) else self.value ^ other.value)


def evaluate(expression, inputs, levels):
    """Evaluate an expression of the input pins in three-valued logic."""

    def operand(match):
        word = match.group(0)
        if "'" in word:
            return f"Level({int(word.split('h')[1], 16)})"
        return f"v[{inputs.index(word)}]"

    code = TOKEN.sub(operand, expression)
    return eval(code, {"Level": Level}, {"v": [Level(level) for level in levels]}).value


def symbol(level):
    return "x" if level is None else str(level)


def primitive(name, model, output):
    """Tabulate one cell output as a UDP.

    An input pattern that no row lists gives x, so rows are written only for known results
    and for the patterns where a flop or latch holds its value. The flop takes its data on
    every rising clock edge, from 0 or to 1 through x as well, and a latch whose enable is x
    holds, as the always blocks of the cell models do.
    """
    inputs = model.inputs
    rows = []

    # Tabulate a combinational output
    if model.kind == "comb":
        for levels in itertools.product((0, 1, None), repeat=len(inputs)):
            result = evaluate(model.outputs[output], inputs, levels)
            if result is not None:
                rows.append(" ".join(map(symbol, levels)) + f" : {result}")

    # Tabulate a latch by levels
    elif model.kind == "latch":
        for levels in itertools.product((0, 1, None), repeat=len(inputs)):
            enable = evaluate(model.control, inputs, levels)
            result = "-" if enable != 1 else symbol(evaluate(model.data, inputs, levels))
            rows.append(" ".join(map(symbol, levels)) + f" : ? : {result}")

    # Tabulate a flop by the edge of each input in turn
    else:
        for edge_input in range(len(inputs)):
            others = [i for i in range(len(inputs)) if i != edge_input]
            for before, after in EDGES:
                for other_levels in itertools.product((0, 1, None), repeat=len(others)):
                    old = [None] * len(inputs)
                    new = [None] * len(inputs)
                    for i, level in zip(others, other_levels):
                        old[i] = new[i] = level
                    old[edge_input], new[edge_input] = before, after
                    clock_before = evaluate(model.control, inputs, old)
                    clock_after = evaluate(model.control, inputs, new)
                    rising = (clock_before, clock_after) in ((0, 1), (0, None), (None, 1))
                    result = symbol(evaluate(model.data, inputs, new)) if rising else "-"
                    columns = [symbol(level) for level in new]
                    columns[edge_input] = f"({symbol(before)}{symbol(after)})"
                    rows.append(" ".join(columns) + f" : ? : {result}")

    register = "" if model.kind == "comb" else f"  reg {output};\n"
    table = "".join(f"    {row};\n" for row in rows)
    return (f"primitive {name} ({output}, {', '.join(inputs)});\n  output {output};\n{register}"
            f"  input {', '.join(inputs)};\n  table\n{table}  endtable\nendprimitive\n")


def split_units(path, top, folder, label):
    """Write each unit below the top, with the modules under it, to a file of its own.

    A unit is renamed to a C identifier, because Verilator names its library after it.
    """
    modules = {}
    order = []
    name = None
    header = re.compile(r"^module (\\\S+ |[\w$]+)\s*\(")
    instance = re.compile(r"^  (\\\S+ |[\w$]+) (\\\S+ |\S+) \($")
    for line in open(path):
        match = header.match(line)
        if match:
            name = match.group(1).strip()
            modules[name] = [line]
            order.append(name)
        elif name is not None:
            modules[name].append(line)
            if line.startswith("endmodule"):
                name = None

    # Find the modules that each module places
    children = {}
    for name, lines in modules.items():
        children[name] = []
        for line in lines:
            match = instance.match(line)
            if match and match.group(1).strip() in modules:
                children[name].append(match.group(1).strip())

    def below(name):
        found = []
        for child in children[name]:
            for module in [child] + below(child):
                if module not in found:
                    found.append(module)
        return found

    # Rename the units where the top places them
    units = list(dict.fromkeys(children[top]))
    renamed = {unit: re.sub(r"\W", "_", unit) for unit in units}
    top_lines = []
    for line in modules[top]:
        match = instance.match(line)
        if match and match.group(1).strip() in renamed:
            line = line.replace(match.group(1), renamed[match.group(1).strip()], 1)
        top_lines.append(line)
    modules[top] = top_lines

    # Write the top, then one file per unit
    with open(f"{folder}/{top}.v", "w") as out:
        out.writelines(modules[top])
    for unit in units:
        with open(f"{folder}/{renamed[unit]}.v", "w") as out:
            out.write(modules[unit][0].replace(unit, renamed[unit], 1))
            out.writelines(modules[unit][1:])
            for module in below(unit):
                out.writelines(modules[module])
    with open(f"{folder}/units.txt", "w") as out:
        out.write("\n".join(renamed[unit] for unit in units) + "\n")
    print(f"{label}: {len(units)} units of {top} written to {folder}")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--models", required=True)
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--primitives", help="write every cell as a UDP instance, with the tables in this file")
    parser.add_argument("--split", metavar="TOP:FOLDER", help="write each unit below TOP to a file in FOLDER")
    parser.add_argument("--label", default="inline_cells", help="prefix of the progress lines")
    args = parser.parse_args()
    label = args.label

    start = time.time()
    cells = read_models(args.models)
    if not args.primitives:
        cells = {name: model for name, model in cells.items() if model.kind == "comb"}
    print(f"{label}: {len(cells)} cell models read from {args.models}")

    inlined = 0
    kept = 0
    used = set()
    with open(args.netlist) as netlist, open(args.out, "w") as out:
        lines = iter(netlist)
        for line in lines:
            # Drop attributes, which only cost the simulators memory
            stripped = line.strip()
            if stripped.startswith("(*") and stripped.endswith("*)"):
                continue

            match = INSTANCE.match(line)
            if not match or match.group(1) not in cells:
                if match:
                    kept += 1
                out.write(line)
                continue

            # Gather the pins of one cell
            pins = {}
            for pin_line in lines:
                pin = PIN.match(pin_line)
                if pin:
                    pins[pin.group(1)] = pin.group(2)
                elif pin_line.strip() == ");":
                    break
                else:
                    sys.exit(f"{label}: FAIL: unexpected line in {match.group(2)}: {pin_line.strip()}")

            # Write one assignment or primitive per connected output
            model = cells[match.group(1)]
            missing = [name for name in model.inputs if pins.get(name, "") == ""]
            if missing:
                sys.exit(f"{label}: FAIL: {match.group(2)} leaves inputs {missing} open")
            for name, expression in model.outputs.items():
                if pins.get(name, "") == "":
                    continue
                if args.primitives and model.inputs:
                    used.add((match.group(1), name))
                    connections = ", ".join(pins[pin] for pin in [name] + model.inputs)
                    out.write(f"  {match.group(1)}_{name} ({connections});\n")
                else:
                    out.write(f"  assign {pins[name]} = {substitute(expression, pins)};\n")
            inlined += 1
            if inlined % 200000 == 0:
                print(f"{label}: {inlined} cells inlined after {time.time() - start:.0f} s", flush=True)

    # Tabulate the cells in use
    if args.primitives:
        with open(args.primitives, "w") as out:
            for cell, name in sorted(used):
                out.write(primitive(f"{cell}_{name}", cells[cell], name))
        print(f"{label}: {len(used)} cell outputs tabulated as primitives in {args.primitives}")

    print(f"{label}: {inlined} cells inlined, {kept} instances kept, {time.time() - start:.0f} s")

    if args.split:
        top, folder = args.split.split(":", 1)
        split_units(args.out, top, folder, label)


if __name__ == "__main__":
    main()
