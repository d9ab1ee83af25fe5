#!/usr/bin/env python3
"""Netlist and hold models of the joined back end"""

import argparse
import re
import sys
from pathlib import Path

INSTANCE_RE = re.compile(r"^  (\S+)\s+(\S+)\s*\($")
PARAM_START_RE = re.compile(r"^  (\S+)\s+#\($")
PARAM_RE = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
PARAM_END_RE = re.compile(r"^  \)\s+(\S+)\s*\($")
MODULE_RE = re.compile(r"^module (\S+)\s*\(")
CONFIG_PARAMS_RE = re.compile(r"^FL_PARAMS_(\w+)\s*=\s*(.*)$")
NUMBER_RE = re.compile(r"^(\d+)?'s?([bdh])([0-9a-fA-F_]+)$")


def fail(message):
    print(f"pnr-timing: FAIL: {message}")
    sys.exit(2)


def parameter_value(text):
    match = NUMBER_RE.match(text.strip())
    if not match:
        return text.strip()
    return int(match.group(3).replace("_", ""), {"b": 2, "d": 10, "h": 16}[match.group(2)])


def write_wrapper(config, units, out):
    # Instantiate every unit with the parameters of its layout run
    params = {}
    for line in config.read_text().splitlines():
        match = CONFIG_PARAMS_RE.match(line.strip())
        if match:
            words = match.group(2).split()
            if len(words) % 2:
                fail(f"odd parameter list in {config}: {line}")
            params[match.group(1)] = list(zip(words[0::2], words[1::2]))
    lines = ["module fl_layout_params;"]
    for unit in units:
        overrides = ", ".join(f".{name}({value})" for name, value in params.get(unit, []))
        lines.append(f"  {unit} {'#(' + overrides + ') ' if overrides else ''}u_{unit} ();")
    lines.append("endmodule")
    out.write_text("\n".join(lines) + "\n")


def read_instances(lines, units):
    # Find the unit instances, as (first line, last line, unit, parent module, name, parameters)
    found = []
    module = None
    index = 0
    while index < len(lines):
        line = lines[index]
        match = MODULE_RE.match(line)
        if match:
            module = match.group(1)
        start = PARAM_START_RE.match(line)
        plain = INSTANCE_RE.match(line)
        if start and start.group(1) in units:
            params = {}
            end = index + 1
            while not PARAM_END_RE.match(lines[end]):
                param = PARAM_RE.match(lines[end])
                if not param:
                    fail(f"unparsed parameter line {end + 1}: {lines[end]}")
                params[param.group(1)] = parameter_value(param.group(2))
                end += 1
            name = PARAM_END_RE.match(lines[end]).group(1)
            found.append((index, end, start.group(1), module, name, params))
            index = end
        elif plain and plain.group(1) in units:
            found.append((index, index, plain.group(1), module, plain.group(2), {}))
        index += 1
    return found


def write_netlist(netlist, reference, models, units, index_params, out, listing):
    # Take the parameters of each layout run from the elaborated wrapper
    layout_params = {}
    for _, _, unit, _, _, params in read_instances(reference.read_text().splitlines(), units):
        layout_params[unit] = params
    missing = [unit for unit in units if unit not in layout_params]
    if missing:
        fail(f"no layout parameters for {' '.join(missing)}")

    # Point each instance at its unit's model, or at a cell of another name that stays a black box
    lines = netlist.read_text().splitlines()
    instances = read_instances(lines, units)
    if not instances:
        fail(f"no unit instances in {netlist}")
    output = []
    rows = []
    last = 0
    for first, end, unit, module, name, params in instances:
        output.extend(lines[last:first])
        # Time an instance that differs in index parameters only with the model of its unit
        differ = [key for key in sorted(set(params) | set(layout_params[unit])) if params.get(key) != layout_params[unit].get(key)]
        settings = " ".join(f"{key}={params.get(key)}" for key in differ)
        if any(key not in index_params for key in differ):
            cell, status = f"{unit}__other_parameters", f"no_model, parameters differ from the layout run: {settings}"
        elif not all((models / f"{unit}_{corner}{kind}.lib").is_file() for corner in ("WC", "BC") for kind in ("", "_shortest")):
            cell, status = f"{unit}__not_placed", "no_model, no finished layout run"
        elif differ:
            cell, status = unit, f"model of the layout run, other index parameters: {settings}"
            print(f"pnr-timing: {module} {name} timed with the model of {unit}, whose layout run has other {settings}")
        else:
            cell, status = unit, "model"
        suffix = " " if name.startswith("\\") else ""
        output.append(f"  {cell} {name}{suffix} (")
        rows.append(f"{module} {name} {unit} {status}")
        last = end + 1
    output.extend(lines[last:])
    out.write_text("\n".join(output) + "\n")
    listing.write_text("\n".join(rows) + "\n")
    modelled = sum(1 for row in rows if "no_model" not in row)
    print(f"pnr-timing: {len(rows)} unit instances in the netlist's modules, {modelled} with a model")


def write_shortest_model(model, shortest, out):
    # Give every arc to an output the shortest delay to that output, from the inputs or the clock
    delays = {}
    for line in shortest.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3 or fields[1] not in ("input", "register"):
            fail(f"unparsed line in {shortest}: {line}")
        delays[(fields[0], fields[1])] = max(0.0, float(fields[2]))
    text = model.read_text()
    pin_re = re.compile(r'^    pin\("([^"]+)"\) \{$')
    type_re = re.compile(r"^\s*timing_type : (\w+);$")
    table_re = re.compile(r"^(\s*)(cell_rise|cell_fall)\((\w+)\) \{$")
    lines = text.split("\n")
    output = []
    pin = None
    kind = None
    index = 0
    changed = 0
    while index < len(lines):
        line = lines[index]
        match = pin_re.match(line)
        if match:
            pin = match.group(1)
        match = type_re.match(line)
        if match:
            kind = match.group(1)
        match = table_re.match(line)
        if match and kind in ("combinational", "rising_edge", "falling_edge"):
            source = "input" if kind == "combinational" else "register"
            end = index
            while lines[end].strip() != "}":
                end += 1
            indent = match.group(1)
            output.append(f"{indent}{match.group(2)}(scalar) {{")
            output.append(f'{indent}  values("{delays.get((pin, source), 0.0):.5f}");')
            output.append(f"{indent}}}")
            changed += 1
            index = end + 1
            continue
        output.append(line)
        index += 1
    if changed == 0 and ("combinational" in text or "rising_edge" in text):
        fail(f"no delay table rewritten in {model}")
    output[0] = re.sub(r"^library \((\w+)\)", r"library (\1_shortest)", output[0])
    out.write_text("\n".join(output))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="laid-out units, separated by spaces")
    sub = parser.add_subparsers(dest="step", required=True)
    wrapper = sub.add_parser("wrapper", help="write a module with one instance of each unit")
    wrapper.add_argument("--config", required=True, type=Path)
    wrapper.add_argument("--out", required=True, type=Path)
    netlist = sub.add_parser("netlist", help="point the unit instances at their models")
    netlist.add_argument("--netlist", required=True, type=Path)
    netlist.add_argument("--reference", required=True, type=Path)
    netlist.add_argument("--models", required=True, type=Path)
    netlist.add_argument("--index-params", default="", help="parameters that only number an instance")
    netlist.add_argument("--out", required=True, type=Path)
    netlist.add_argument("--list", required=True, type=Path)
    shortest = sub.add_parser("shortest", help="write a model with the shortest delay of each output")
    shortest.add_argument("--model", required=True, type=Path)
    shortest.add_argument("--shortest", required=True, type=Path)
    shortest.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    units = set(args.units.split())
    if args.step == "wrapper":
        write_wrapper(args.config, args.units.split(), args.out)
    elif args.step == "shortest":
        write_shortest_model(args.model, args.shortest, args.out)
    else:
        write_netlist(args.netlist, args.reference, args.models, units, set(args.index_params.split()), args.out, args.list)
    return 0


if __name__ == "__main__":
    sys.exit(main())
