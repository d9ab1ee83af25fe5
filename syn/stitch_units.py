#!/usr/bin/env python3
"""Join the unit netlists of the back end into one hierarchical netlist."""

import argparse
import os
import re
import sys

from yosys_netlist import INSTANCE_RE, MODULE_RE, PARAM_END_RE, PARAM_START_RE, parse_number, read_parameters, unescape

PLAIN_NAME_RE = re.compile(r"^[A-Za-z_][A-Za-z0-9_$]*$")
STAT_HEADER_RE = re.compile(r"^=== (.+) ===$")
STAT_BLACK_BOX_RE = re.compile(r"^\s*(\d+)\s+-\s+(\S+)$")
STAT_CHILD_RE = re.compile(r"^(\s*\d+\s+-\s+)(\S+)$")
STAT_AREA_RE = re.compile(r"^(\s*Chip area for module '\\?)([^']+)('.*)$")
STAT_UNKNOWN_AREA_RE = re.compile(r"^\s*Area for cell type \\?(\S+) is unknown!$")


def fail(message):
    print(f"stitch: FAIL: {message}")
    sys.exit(2)


def escape(name):
    return name if PLAIN_NAME_RE.match(name) else f"\\{name} "


def read_table(path):
    units = []
    with open(path, encoding="utf-8") as table:
        for line in table:
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if len(fields) != 5:
                fail(f"row of the unit table has {len(fields)} fields: {line.strip()}")
            module, variant, parent, instances, parameters = fields
            params = {}
            if parameters != "-":
                for pair in parameters.split(","):
                    key, _, value = pair.partition("=")
                    params[key] = int(value)
            units.append({
                "module": module,
                "variant": variant,
                "parent": None if parent == "-" else parent,
                "instances": [] if instances == "-" else instances.split(","),
                "params": params,
                "top": module if variant == "base" else f"{module}${variant}",
                "found": 0,
            })
    roots = [unit for unit in units if unit["parent"] is None]
    if len(roots) != 1:
        fail(f"the unit table has {len(roots)} roots, not one")
    return units


def stitch_unit(unit, units, path, defined):
    # Rename the modules of a unit that has variants, so that its copies stay apart
    with open(path, encoding="utf-8") as netlist:
        lines = netlist.read().split("\n")
    own = {}
    for line in lines:
        match = MODULE_RE.match(line)
        if match:
            name = unescape(match.group(1))
            own[name] = name if unit["variant"] == "base" else f"{name}${unit['variant']}"
    if unit["module"] not in own:
        fail(f"{path} does not define {unit['module']}")
    for name in own.values():
        if name in defined:
            fail(f"module {name} is defined twice")
        defined.add(name)

    children = {}
    for child in units:
        if child["parent"] == unit["module"]:
            for instance in child["instances"]:
                children[instance] = child

    output = []
    index = 0
    while index < len(lines):
        line = lines[index]
        index += 1
        match = MODULE_RE.match(line)
        if match:
            name = unescape(match.group(1))
            output.append(line.replace(match.group(1), escape(own[name]).rstrip(), 1))
            continue

        # Point a black box at the netlist of its unit, checking its parameters
        match = PARAM_START_RE.match(line)
        if match:
            cell_type = unescape(match.group(1))
            params, index, bad = read_parameters(lines, index - 1)
            if bad is not None:
                fail(f"unparsed parameter line in {path}: {bad}")
            if index == len(lines):
                fail(f"parameter list of a {cell_type} in {path} does not end")
            instance = unescape(PARAM_END_RE.match(lines[index]).group(1))
            index += 1
            child = children.get(instance)
            if child is None or child["module"] != cell_type:
                fail(f"{cell_type} {instance} in {path} belongs to no unit of the table")
            for key, value in child["params"].items():
                if parse_number(params.get(key, "")) != value:
                    fail(f"{instance} has {key} = {params.get(key)}, the table says {value}")
            child["found"] += 1
            output.append(f"  {escape(child['top'])} {escape(instance)} (")
            continue

        match = INSTANCE_RE.match(line)
        if match:
            cell_type = unescape(match.group(1))
            instance = unescape(match.group(2))
            if cell_type in own:
                line = f"  {escape(own[cell_type])} {match.group(2)} ("
            elif instance in children and children[instance]["module"] == cell_type:
                children[instance]["found"] += 1
                line = f"  {escape(children[instance]['top'])} {match.group(2)} ("
            elif cell_type.startswith("fl_"):
                fail(f"{cell_type} {instance} in {path} is defined nowhere")
        output.append(line)
    return "\n".join(output)


def merge_stat(unit, units, path, lines_out):
    # Rename the modules of a unit's cell count and list its units as submodules
    children = {}
    for child in units:
        if child["parent"] == unit["module"]:
            children[child["top"]] = len(child["instances"])
    child_modules = {child["module"] for child in units if child["parent"] == unit["module"]}

    def rename(name):
        return name if unit["variant"] == "base" else f"{name}${unit['variant']}"

    def list_children():
        lines_out.append(f"        {sum(children.values())}        - submodules")
        for top, count in children.items():
            lines_out.append(f"        {count}        -   {top}")
        lines_out.append("")

    def close_block():
        # Yosys writes no area line for a module whose every cell is a black box, so give
        # such a unit top its units and an area of zero
        if block != unit["module"] or area_seen:
            return
        strangers = sorted(set(unknown) - child_modules)
        if strangers:
            fail(f"{block} in {path} has cells of unknown area: {', '.join(strangers)}")
        if children:
            list_children()
        lines_out.append(f"   Chip area for module '\\{rename(block)}': 0.000000")
        lines_out.append("")

    with open(path, encoding="utf-8") as report:
        lines = report.read().split("\n")
    block = None
    area_seen = False
    unknown = []
    for line in lines:
        header = STAT_HEADER_RE.match(line)
        if header:
            close_block()
            block = None if header.group(1) == "design hierarchy" else header.group(1)
            area_seen = False
            unknown = []
            if block is not None:
                lines_out.append(f"=== {rename(block)} ===")
            continue
        if block is None:
            continue
        black_box = STAT_BLACK_BOX_RE.match(line)
        if black_box and black_box.group(2) in child_modules:
            continue
        child = STAT_CHILD_RE.match(line)
        if child and child.group(2) != "submodules":
            line = f"{child.group(1)}{rename(child.group(2))}"
        unknown_area = STAT_UNKNOWN_AREA_RE.match(line)
        if unknown_area:
            unknown.append(unknown_area.group(1))
        area = STAT_AREA_RE.match(line)
        if area:
            area_seen = True
            if block == unit["module"] and children:
                list_children()
            line = f"{area.group(1)}{rename(area.group(2))}{area.group(3)}"
        lines_out.append(line)
    close_block()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", required=True, help="unit table")
    parser.add_argument("--work", required=True, help="folder of the unit netlists")
    parser.add_argument("--out", required=True, help="joined netlist")
    parser.add_argument("--stat-out", help="joined cell count of the units, written when given")
    parser.add_argument("--empty", action="append", default=[],
                        help="unit, as module-variant, whose netlist without logic is read")
    args = parser.parse_args()

    units = read_table(args.table)
    defined = set()
    parts = []
    stat_lines = []
    emptied = {unit["module"] for unit in units if f"{unit['module']}-{unit['variant']}" in args.empty}
    for unit in units:
        name = f"{unit['module']}-{unit['variant']}"
        variant = unit["variant"]
        # Leave out a unit whose parent is read without its logic, since nothing instantiates it
        if unit["parent"] in emptied:
            print(f"stitch: {name} is left out with its parent {unit['parent']}")
            unit["left_out"] = True
            continue
        if name in args.empty:
            print(f"stitch: {name} is read without its logic")
            name += "-empty"
            variant += "-empty"
        path = os.path.join(args.work, f"{name}.v")
        if not os.path.exists(path):
            fail(f"no netlist {path}")
        print(f"stitch: reading {unit['top']} from {path}")
        parts.append(stitch_unit(unit, units, path, defined))
        if args.stat_out:
            stat = os.path.join(args.work, "orfs", "reports", "asap7", unit["module"], variant,
                                "synth_stat.txt")
            if not os.path.exists(stat):
                fail(f"no cell count {stat}")
            merge_stat(unit, units, stat, stat_lines)

    # Check every instance of the table was found
    for unit in units:
        if unit.get("left_out"):
            continue
        if unit["parent"] is not None and unit["found"] != len(unit["instances"]):
            fail(f"{unit['top']} replaced {unit['found']} of its "
                 f"{len(unit['instances'])} instances in {unit['parent']}")

    with open(args.out, "w", encoding="utf-8") as netlist:
        netlist.write("\n".join(parts))
    if args.stat_out:
        with open(args.stat_out, "w", encoding="utf-8") as report:
            report.write("\n".join(stat_lines) + "\n")
        print(f"stitch: cell counts of the units joined, written to {args.stat_out}")
    print(f"stitch: {len(parts)} unit netlists joined, {len(defined)} modules, written to {args.out}")


if __name__ == "__main__":
    main()
