#!/usr/bin/env python3
"""Black boxes, netlist and hold models of the joined back end"""

import argparse
import re
import sys
from collections import Counter
from pathlib import Path

from yosys_netlist import MODULE_RE, parse_number, read_instances, unescape

CONFIG_PARAMS_RE = re.compile(r"^FL_PARAMS_([\w-]+)\s*=\s*(.*)$")
DECLARATION_RE = re.compile(r"^\s*(?:wire|input|output|inout|reg)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
CONNECTION_RE = re.compile(r"^(\s*)\.(\w+)\((.+)\)(,?)$")
CONSTANT_RE = re.compile(r"^(\d+)'([bh])([0-9a-fA-FxXzZ_]+)$")
SELECT_RE = re.compile(r"^(\\\S+ |\w+)\s*\[(\d+)(?::(\d+))?\]$")
RTLIL_MODULE_RE = re.compile(r"^module (\S+)$")
RTLIL_CELL_RE = re.compile(r"^  cell (\S+) (\S+)$")
RTLIL_PARAM_RE = re.compile(r"^    parameter (\S+) (.+)$")
RTLIL_CONNECT_RE = re.compile(r"^    connect (\S+) (.+)$")
RTLIL_CONSTANT_RE = re.compile(r"^(\d+)'([01xzm-]*)$")
RTLIL_INTEGER_RE = re.compile(r"^-?\d+$")
RTLIL_SELECT_RE = re.compile(r"^\[(\d+)(?::(\d+))?\]$")
COMMENT_RE = re.compile(r"\s*/\*.*?\*/")


def fail(message):
    print(f"pnr-timing: FAIL: {message}")
    sys.exit(2)


def module_name(unit):
    return unit.split("-")[0]


def cell_name(unit):
    return unit.replace("-", "__")


def parameter_value(text):
    value = parse_number(text)
    return text.strip() if value is None else value


def black_box_module(cell_type):
    # Name the module of a black box of one parameter set, $paramod\module\NAME=value...
    name = unescape(cell_type)
    return name.split("\\")[1] if name.startswith("$paramod\\") else name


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
        if unit != module_name(unit) and unit not in params:
            fail(f"no FL_PARAMS_{unit} in {config}")
        overrides = ", ".join(f".{name}({value})" for name, value in params.get(unit, []))
        lines.append(f"  {module_name(unit)} {'#(' + overrides + ') ' if overrides else ''}u_{cell_name(unit)} ();")
    lines.append("endmodule")
    out.write_text("\n".join(lines) + "\n")


def read_unit_instances(lines, modules):
    # Find the instances of the laid-out modules, with their parameters as values
    try:
        found = read_instances(lines, lambda cell_type: black_box_module(cell_type) in modules)
    except ValueError as error:
        fail(str(error))
    return [(first, end, black_box_module(cell_type), parent, name,
             {key: parameter_value(value) for key, value in params.items()})
            for first, end, cell_type, parent, name, params in found]


def read_rtlil_modules(lines):
    # Find each module's line span, with the attribute lines above it, and its wire widths and ports
    modules = {}
    attributes = None
    index = 0
    while index < len(lines):
        line = lines[index]
        if line.startswith("attribute ") and attributes is None:
            attributes = index
        match = RTLIL_MODULE_RE.match(line)
        if not match:
            if not line.startswith("attribute "):
                attributes = None
            index += 1
            continue
        first = index if attributes is None else attributes
        widths, ports, params = {}, [], []
        index += 1
        while lines[index] != "end":
            words = lines[index].split()
            if words and words[0] == "wire":
                widths[words[-1]] = int(words[words.index("width") + 1]) if "width" in words else 1
                for direction in ("input", "output", "inout"):
                    if direction in words:
                        ports.append((words[-1], direction))
            elif words and words[0] == "parameter":
                params.append(lines[index])
            index += 1
        black_box = any(lines[attribute] == "attribute \\blackbox 1" for attribute in range(first, index))
        modules[match.group(1)] = {"span": (first, index), "widths": widths, "ports": ports, "params": params,
                                   "black_box": black_box}
        attributes = None
        index += 1
    return modules


def signal_width(signal, widths):
    # Count the bits of an RTLIL signal: a constant, a wire, a wire with a select, or a concatenation of them
    words = signal.replace("{", " { ").replace("}", " } ").split()
    total = 0
    index = 0
    while index < len(words):
        word = words[index]
        index += 1
        if word in ("{", "}"):
            continue
        constant = RTLIL_CONSTANT_RE.match(word)
        if constant:
            total += int(constant.group(1))
            continue
        if RTLIL_INTEGER_RE.match(word):
            total += 32
            continue
        if word not in widths:
            raise ValueError(f"no wire {word}")
        select = RTLIL_SELECT_RE.match(words[index]) if index < len(words) else None
        if select:
            index += 1
            total += 1 if select.group(2) is None else abs(int(select.group(1)) - int(select.group(2))) + 1
        else:
            total += widths[word]
    return total


def rtlil_value(text):
    # Write a parameter value for a module name, a binary constant as its decimal value
    constant = RTLIL_CONSTANT_RE.match(text)
    if constant and constant.group(2) and set(constant.group(2)) <= {"0", "1"}:
        return str(int(constant.group(2), 2))
    return text.strip('"')


def write_black_boxes(design, modules, out):
    # Give each parameter set of a laid-out module a black box of its own, with the widths of its connections
    # The front end gives every black box of one module the ports of one of its instances, and hierarchy would
    # then cut or pad the connections of the others.
    lines = design.read_text().splitlines()
    defined = read_rtlil_modules(lines)
    boxes = {name for name in defined if unescape(name) in modules and defined[name]["black_box"]}
    skipped = set()
    for name in boxes:
        first, last = defined[name]["span"]
        skipped.update(range(first, last + 1))
    output = []
    cells = []
    created = {}
    parent = None
    index = 0
    while index < len(lines):
        line = lines[index]
        if index in skipped:
            index += 1
            continue
        match = RTLIL_MODULE_RE.match(line)
        if match:
            parent = match.group(1)
        cell = RTLIL_CELL_RE.match(line)
        if not cell or cell.group(1) not in boxes:
            output.append(line)
            index += 1
            continue

        # Read the cell's parameters and the width of each connection
        end = index + 1
        params, widths = {}, {}
        while lines[end] != "  end":
            param = RTLIL_PARAM_RE.match(lines[end])
            connect = RTLIL_CONNECT_RE.match(lines[end])
            if param:
                params[param.group(1)] = param.group(2)
            elif connect:
                try:
                    widths[connect.group(1)] = signal_width(connect.group(2), defined[parent]["widths"])
                except ValueError as error:
                    fail(f"{parent} {cell.group(2)} port {connect.group(1)}: {error}")
            end += 1

        output.append(None)
        cells.append((len(output) - 1, parent, cell.group(1), cell.group(2), params, widths))
        output.extend(lines[index + 1:end + 1])
        index = end + 1

    # Name each black box after the parameters that differ among the instances of its module
    varying = {}
    for _, _, module, _, params, _ in cells:
        for key, value in params.items():
            varying.setdefault((module, key), set()).add(value)
    for position, parent, module, name, params, widths in cells:
        keys = sorted(key for key in params if len(varying[(module, key)]) > 1)
        box = module
        if keys:
            settings = "".join(f"\\{unescape(key)}={rtlil_value(params.get(key, ''))}" for key in keys)
            box = f"$paramod\\{unescape(module)}{settings}"
        ports = created.setdefault(box, {"module": module, "widths": {}})["widths"]
        for port, width in widths.items():
            if ports.setdefault(port, width) != width:
                fail(f"{name} in {parent} connects {width} bits to {port}, another instance of {box} {ports[port]}")
        output[position] = f"  cell {box} {name}"

    # Write the black boxes, each port as wide as its connections and left out where no instance connects it
    for box in sorted(created):
        original = defined[created[box]["module"]]
        widths = created[box]["widths"]
        unknown = sorted(set(widths) - {port for port, _ in original["ports"]})
        if unknown:
            fail(f"{box} is connected at ports that {created[box]['module']} does not have: {' '.join(unknown)}")
        output.append("attribute \\blackbox 1")
        output.append(f"module {box}")
        output.extend(original["params"])
        number = 0
        for port, direction in original["ports"]:
            if port in widths:
                number += 1
                output.append(f"  wire width {widths[port]} {direction} {number} {port}")
        output.append("end")
    out.write_text("\n".join(output) + "\n")
    print(f"pnr-parents: {len(created)} black boxes for the parameter sets of {len(boxes)} laid-out modules")


def read_widths(lines):
    # Find the declared range of every vector, per module
    ranges = {}
    module = None
    for line in lines:
        match = MODULE_RE.match(line)
        if match:
            module = ranges.setdefault(match.group(1), {})
        match = DECLARATION_RE.match(line)
        if match and module is not None and match.group(1) is not None:
            name = match.group(3) + (" " if match.group(3).startswith("\\") else "")
            module[name] = (int(match.group(1)), int(match.group(2)))
    return ranges


def expression_bits(text, ranges):
    # Split a connection into single bits, most significant first, an escaped name keeping its closing space
    text = text.strip()
    items = [item.strip() for item in text[1:-1].split(", ")] if text.startswith("{") else [text]
    bits = []
    for item in items:
        name = item + " " if item.startswith("\\") else item
        constant = CONSTANT_RE.match(item)
        select = SELECT_RE.match(item)
        if constant:
            size = int(constant.group(1))
            digits = constant.group(3).replace("_", "")
            if constant.group(2) == "h":
                digits = "".join(digit * 4 if digit in "xXzZ" else f"{int(digit, 16):04b}" for digit in digits)
            bits.extend(f"1'b{value}" for value in digits.rjust(size, "0")[-size:])
            continue
        if select:
            base, high = select.group(1), int(select.group(2))
            low = high if select.group(3) is None else int(select.group(3))
        elif name in ranges:
            base = name
            high, low = ranges[name]
        else:
            bits.append(name)
            continue
        step = -1 if high >= low else 1
        bits.extend(f"{base}[{index}]" for index in range(high, low + step, step))
    return bits


def read_port_widths(model):
    # Take the width of every port of a model, one bit unless it is a bus
    text = model.read_text()
    types = dict(re.findall(r'type \("?(\w+)"?\) \{\s*base_type : array;\s*data_type : bit;\s*bit_width : (\d+);', text))
    widths = {}
    for name, bus_type in re.findall(r'bus\("?(\w+)"?\) \{\s*bus_type : "?(\w+)"?;', text):
        if bus_type not in types:
            fail(f"no width of bus {name} in {model}")
        widths[name] = int(types[bus_type])
    for name in re.findall(r'^    pin\("?(\w+)"?\) \{', text, re.MULTILINE):
        widths[name] = 1
    return widths


def connect_ports(lines, first, ranges, widths, open_name):
    # Compare each connection with the width of the model's port, and list every port left open
    output = []
    differ = []
    wires = []
    index = first
    while lines[index].strip() != ");":
        match = CONNECTION_RE.match(lines[index])
        if match:
            width = len(expression_bits(match.group(3), ranges))
            if widths.get(match.group(2)) != width:
                differ.append(f"{match.group(2)} {width}/{widths.get(match.group(2), 'none')}")
        output.append(lines[index])
        index += 1

    # Give every port left open a wire of its own, because OpenSTA needs a net on each model pin
    seen = {match.group(2) for match in map(CONNECTION_RE.match, lines[first:index]) if match}
    open_ports = [port for port in sorted(widths) if port not in seen]
    for port in open_ports:
        wires.append(f"  wire [{widths[port] - 1}:0] {open_name}_{port};")
    if open_ports and output and not output[-1].endswith(","):
        output[-1] += ","
    output.extend(f"    .{port}({open_name}_{port}){',' if port != open_ports[-1] else ''}" for port in open_ports)
    return wires, output, index, differ


def write_netlist(netlist, reference, models, units, index_params, out, listing):
    # Take the parameters of each layout run from the elaborated wrapper
    modules = {module_name(unit) for unit in units}
    runs = {f"u_{cell_name(unit)}": unit for unit in units}
    layout_params = {}
    for _, _, _, _, name, params in read_unit_instances(reference.read_text().splitlines(), modules):
        if name in runs:
            layout_params[runs[name]] = params
    missing = [unit for unit in units if unit not in layout_params]
    if missing:
        fail(f"no layout parameters for {' '.join(missing)}")

    # Point each instance at the model of its run, or at a cell of another name that stays a black box
    lines = netlist.read_text().splitlines()
    instances = read_unit_instances(lines, modules)
    if not instances:
        fail(f"no unit instances in {netlist}")
    ranges = read_widths(lines)
    port_widths = {}
    output = []
    rows = []
    last = 0
    for first, end, module, parent, name, params in instances:
        attributes = first
        while lines[attributes - 1].lstrip().startswith("(*"):
            attributes -= 1
        output.extend(lines[last:attributes])

        # Pick the run that differs from the instance in the fewest parameters, index parameters only
        differ = {}
        for unit in sorted(unit for unit in units if module_name(unit) == module):
            keys = set(params) | set(layout_params[unit])
            differ[unit] = [key for key in sorted(keys) if params.get(key) != layout_params[unit].get(key)]
        matching = [unit for unit in differ if all(key in index_params for key in differ[unit])]
        unit = min(matching or differ, key=lambda candidate: len(differ[candidate]))
        settings = " ".join(f"{key}={params.get(key)}" for key in differ[unit])
        if not matching:
            cell = f"{module}__other_parameters"
            status = f"no_model, parameters differ from every layout run, from {unit} in {settings}"
        elif not all((models / f"{unit}_{corner}{kind}.lib").is_file() for corner in ("WC", "BC") for kind in ("", "_shortest")):
            cell, status = f"{cell_name(unit)}__not_placed", "no_model, no finished layout run"
        elif differ[unit]:
            cell, status = cell_name(unit), f"model of the layout run, other index parameters: {settings}"
            print(f"pnr-timing: {parent} {name} timed with the model of {unit}, whose layout run has other {settings}")
        else:
            cell, status = cell_name(unit), "model"

        # Point an instance at its model only when every connection has the width of the model's port
        wires, connections, last = [], [], end + 1
        if not status.startswith("no_model"):
            if unit not in port_widths:
                port_widths[unit] = read_port_widths(models / f"{unit}_WC.lib")
            wires, connections, last, changed = connect_ports(lines, end + 1, ranges[parent], port_widths[unit],
                                                             f"fl_open_{len(rows)}")
            if changed:
                cell = f"{cell_name(unit)}__other_ports"
                status = f"no_model, ports differ from the model's (connected/model bits): {' '.join(changed)}"
                wires, connections, last = [], [], end + 1
        output.extend(wires)
        output.extend(lines[attributes:first])
        suffix = " " if name.startswith("\\") else ""
        output.append(f"  {cell} {name}{suffix} (")
        output.extend(connections)
        rows.append(f"{parent} {name} {unit} {status}")
    output.extend(lines[last:])
    out.write_text("\n".join(output) + "\n")
    listing.write_text("\n".join(rows) + "\n")
    modelled = sum(1 for row in rows if "no_model" not in row)
    print(f"pnr-timing: {len(rows)} unit instances in the netlist's modules, {modelled} with a model")


def check_own_cells(netlist, modules, stage):
    # Count the cells of each module that are neither a module of the netlist nor a laid-out unit
    lines = [COMMENT_RE.sub("", line).rstrip() for line in netlist.read_text().splitlines()]
    defined = {unescape(match.group(1)) for match in map(MODULE_RE.match, lines) if match}
    try:
        instances = read_instances(lines, lambda cell_type: True)
    except ValueError as error:
        fail(str(error))
    own = {}
    parents = set()
    for _, _, cell_type, parent, _, _ in instances:
        module = unescape(parent).split("$")[0]
        parents.add(module)
        if unescape(cell_type) in defined or black_box_module(cell_type) in modules:
            continue
        own.setdefault(module, Counter())[unescape(cell_type)] += 1

    # Name every module with cells of its own, with its most common cell types
    for module in sorted(own):
        kinds = ", ".join(f"{kind} {count}" for kind, count in own[module].most_common(4))
        print(f"pnr-timing: {module} has {sum(own[module].values())} cells of its own in the {stage} ({kinds}), "
              f"which no layout run places")
    if own:
        fail(f"cells in {len(own)} of the {len(parents)} modules outside the layout units, in the {stage}")
    print(f"pnr-timing: none of the {len(parents)} modules outside the layout units has a cell in the {stage}")


def write_models(unit, model, shortest, out, out_shortest):
    # Name the cell after the run, so that the runs of one module stay apart
    module, cell = module_name(unit), cell_name(unit)
    text, libraries = re.subn(rf"^library \({module}_", f"library ({cell}_", model.read_text(), count=1)
    text, cells = re.subn(rf'^(\s*)cell \("{module}"\)', rf'\1cell ("{cell}")', text, count=1, flags=re.MULTILINE)
    if libraries != 1 or cells != 1:
        fail(f"no library or cell {module} in {model}")
    out.write_text(text)

    # Give every arc to an output the shortest delay to that output, from the inputs or the clock
    delays = {}
    for line in shortest.read_text().splitlines():
        fields = line.split()
        if len(fields) != 3 or fields[1] not in ("input", "register"):
            fail(f"unparsed line in {shortest}: {line}")
        delays[(fields[0], fields[1])] = max(0.0, float(fields[2]))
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
    out_shortest.write_text("\n".join(output))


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
    boxes = sub.add_parser("blackboxes", help="give each parameter set of a laid-out module a black box of its own")
    boxes.add_argument("--design", required=True, type=Path, help="RTLIL of the parents as the front end read them")
    boxes.add_argument("--out", required=True, type=Path)
    own = sub.add_parser("own-cells", help="fail on any cell outside the laid-out units")
    own.add_argument("--netlist", required=True, type=Path)
    own.add_argument("--stage", required=True, help="name of the netlist in the messages")
    model = sub.add_parser("models", help="write the models of one run, the second with the shortest delay of each output")
    model.add_argument("--model", required=True, type=Path)
    model.add_argument("--shortest", required=True, type=Path)
    model.add_argument("--out", required=True, type=Path)
    model.add_argument("--out-shortest", required=True, type=Path)
    args = parser.parse_args()

    units = set(args.units.split())
    if args.step == "wrapper":
        write_wrapper(args.config, args.units.split(), args.out)
    elif args.step == "blackboxes":
        write_black_boxes(args.design, {module_name(unit) for unit in units}, args.out)
    elif args.step == "own-cells":
        check_own_cells(args.netlist, {module_name(unit) for unit in units}, args.stage)
    elif args.step == "models":
        write_models(args.units, args.model, args.shortest, args.out, args.out_shortest)
    else:
        write_netlist(args.netlist, args.reference, args.models, units, set(args.index_params.split()), args.out, args.list)
    return 0


if __name__ == "__main__":
    sys.exit(main())
