#!/usr/bin/env python3
"""Register-file, wakeup and bypass share of the synthesized back end."""

import argparse
import re
import sys

# Each module counts with the modules under it, so the register-file slices count once, within their copies
SPLIT_MODULES = ("fl_regfile_copy", "fl_wakeup", "fl_bypass")
AREA_LIMIT = 0.40

HEADER_RE = re.compile(r"^=== (.+) ===$")
AREA_RE = re.compile(r"^\s*Chip area for module '\\?(.+)': ([0-9.eE+-]+)$")
TOP_AREA_RE = re.compile(r"^\s*Chip area for top module '\\?(.+)': ([0-9.eE+-]+)$")
CELLS_RE = re.compile(r"^\s*(\d+)\s+[0-9.eE+-]+\s+cells$")
SUBMODULES_RE = re.compile(r"^\s*\d+\s+(?:-\s+)?submodules$")
SUBMODULE_RE = re.compile(r"^\s*(\d+)\s+(?:-\s+)?(\S+)$")
CELL_TYPE_RE = re.compile(r"^\s*(\d+)\s+\d[0-9.eE+-]*\s+(\S+)$")
STD_CELL_RE = re.compile(r"_ASAP7_75t_[A-Z]+$")
LIB_CELL_RE = re.compile(r"^\s*cell\s*\(\s*\"?([^\s\")]+)\"?\s*\)")
LIB_AREA_RE = re.compile(r"^\s*area\s*:\s*([0-9.eE+-]+)\s*;")


def fail(message):
    print(f"area split: FAIL: {message}")
    sys.exit(2)


def base_name(module):
    # Take the source module name from an elaborated or parameterized name
    name = module.lstrip("\\")
    if name.startswith("$paramod"):
        name = name.split("\\")[1]
    return name.split("$")[0]


def read_macro_areas(paths):
    # Take the area of each macro from its Liberty file
    areas = {}
    for path in paths:
        cell = None
        with open(path, encoding="utf-8") as library:
            for line in library:
                name = LIB_CELL_RE.match(line)
                if name:
                    cell = name.group(1)
                    continue
                area = LIB_AREA_RE.match(line)
                if area and cell is not None and cell not in areas:
                    areas[cell] = float(area.group(1))
        if cell is None:
            fail(f"no cell in the macro library {path}")
    return areas


def read_report(path, macro_areas):
    modules = {}
    top_name = None
    top_area = None
    current = None
    in_submodules = False
    with open(path, encoding="utf-8") as report:
        for line in report:
            line = line.rstrip("\n")
            header = HEADER_RE.match(line)
            if header:
                current = header.group(1)
                in_submodules = False
                if current != "design hierarchy":
                    modules[current] = {"area": None, "cells": 0, "children": {}, "macros": {}}
                continue
            top = TOP_AREA_RE.match(line)
            if top:
                top_name, top_area = top.group(1), float(top.group(2))
                continue
            if current is None or current == "design hierarchy":
                continue
            cells = CELLS_RE.match(line)
            if cells:
                modules[current]["cells"] = int(cells.group(1))
                continue
            area = AREA_RE.match(line)
            if area:
                modules[current]["area"] = float(area.group(2))
                in_submodules = False
                continue
            if SUBMODULES_RE.match(line):
                in_submodules = True
                continue
            cell_type = CELL_TYPE_RE.match(line)
            if not in_submodules and cell_type:
                cell = cell_type.group(2)
                if cell in macro_areas:
                    modules[current]["macros"][cell] = int(cell_type.group(1))
                elif not STD_CELL_RE.search(cell):
                    fail(f"cell {cell} in {current} is neither a standard cell nor a listed macro")
                continue
            child = SUBMODULE_RE.match(line)
            if in_submodules and child:
                modules[current]["children"][child.group(2)] = int(child.group(1))
            elif in_submodules and line.strip():
                in_submodules = False
    return modules, top_name, top_area


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("report", help="Yosys stat report of the synthesized netlist")
    parser.add_argument("--top", default="fl_backend")
    parser.add_argument("--no-limit", action="store_true",
                        help="list the modules of a unit without the subsystem's area limit")
    parser.add_argument("--macro-lib", action="append", default=[],
                        help="Liberty file of a RAM macro, whose cells are counted apart")
    parser.add_argument("--require", action="append", default=[],
                        help="module that must be in the report")
    args = parser.parse_args()

    macro_areas = read_macro_areas(args.macro_lib)
    print(f"area split: reading {args.report}")
    modules, top_name, top_area = read_report(args.report, macro_areas)

    # Check the report is complete
    if args.top not in modules:
        fail(f"top module {args.top} is not in the report")
    for name, module in modules.items():
        if module["area"] is None:
            fail(f"module {name} has no area line")
        for child in module["children"]:
            if child not in modules:
                fail(f"submodule {child} of {name} is not in the report")
    present = {base_name(name) for name in modules}
    for name in args.require:
        if name not in present:
            fail(f"module {name} is not in the report")

    # Order the modules so that every parent comes before its submodules
    order = []
    visited = set()

    def visit(name):
        visited.add(name)
        for child in modules[name]["children"]:
            if child not in visited:
                visit(child)
        order.append(name)

    sys.setrecursionlimit(10000)
    visit(args.top)
    order.reverse()

    # Count instances from the top down
    instances = {name: 0 for name in order}
    instances[args.top] = 1
    for name in order:
        for child, count in modules[name]["children"].items():
            instances[child] += instances[name] * count

    # Sum the area under every module
    inclusive = {}
    for name in reversed(order):
        module = modules[name]
        inclusive[name] = module["area"] + sum(
            count * inclusive[child] for child, count in module["children"].items())

    # Count the standard cells under one instance of every module
    inclusive_cells = {}
    for name in reversed(order):
        module = modules[name]
        inclusive_cells[name] = module["cells"] + sum(
            count * inclusive_cells[child] for child, count in module["children"].items())

    # Count the macros under one instance of every module
    inclusive_macros = {}
    for name in reversed(order):
        module = modules[name]
        macros = dict(module["macros"])
        for child, count in module["children"].items():
            for macro, macro_count in inclusive_macros[child].items():
                macros[macro] = macros.get(macro, 0) + count * macro_count
        inclusive_macros[name] = macros

    total = inclusive[args.top]
    if top_name == args.top and top_area is not None and abs(total - top_area) > 1e-3 * top_area:
        fail(f"summed area {total:.1f} disagrees with the reported total {top_area:.1f}")
    if total <= 0:
        fail("the top module has no cell area")

    # Group by source module
    groups = {}
    for name in order:
        group = groups.setdefault(base_name(name),
                                  {"instances": 0, "local": 0.0, "inclusive": 0.0, "cells": 0,
                                   "macros": 0})
        group["instances"] += instances[name]
        group["cells"] = max(group["cells"], inclusive_cells[name])
        group["macros"] = max(group["macros"], sum(inclusive_macros[name].values()))
        group["local"] += instances[name] * modules[name]["area"]
        group["inclusive"] += instances[name] * inclusive[name]

    # Report the macros apart from the standard cells
    top_macros = inclusive_macros[args.top]
    macro_total = sum(count * macro_areas[macro] for macro, count in top_macros.items())
    macro_count = sum(top_macros.values())
    print(f"area split: cell area by module, total {total:.1f} um^2, macros included")
    print(f"area split: {macro_count} RAM macros of {macro_total:.1f} um^2 "
          f"({macro_total / total:.1%}), standard cells {total - macro_total:.1f} um^2, "
          f"{inclusive_cells[args.top] - macro_count} standard cells")
    for macro, count in sorted(top_macros.items()):
        print(f"area split: {count} x {macro} of {macro_areas[macro]:.3f} um^2 each")
    print(f"{'module':<22} {'instances':>9} {'cells_each':>10} {'macros_each':>11} "
          f"{'local_um2':>12} {'with_sub_um2':>13} {'share':>7}")
    for name, group in sorted(groups.items(), key=lambda item: -item[1]["inclusive"]):
        print(f"{name:<22} {group['instances']:>9} {group['cells']:>10} {group['macros']:>11} "
              f"{group['local']:>12.1f} {group['inclusive']:>13.1f} "
              f"{group['inclusive'] / total:>7.1%}")

    # Split the top into its units and its own glue logic
    units = {}
    for child, count in modules[args.top]["children"].items():
        unit = units.setdefault(base_name(child), {"instances": 0, "area": 0.0})
        unit["instances"] += count
        unit["area"] += count * inclusive[child]
    print(f"area split: top-level units of {args.top}")
    print(f"{'unit':<22} {'instances':>9} {'area_um2':>12} {'share':>7}")
    for name, unit in sorted(units.items(), key=lambda item: -item[1]["area"]):
        print(f"{name:<22} {unit['instances']:>9} {unit['area']:>12.1f} {unit['area'] / total:>7.1%}")
    glue = modules[args.top]["area"]
    print(f"{'(top-level logic)':<22} {1:>9} {glue:>12.1f} {glue / total:>7.1%}")

    if args.no_limit:
        print(f"area split: PASS: {args.top} listed, no area limit applies to a unit")
        return

    # Add up the three structures the requirement limits
    missing = [name for name in SPLIT_MODULES
               if name not in groups or groups[name]["inclusive"] <= 0]
    if missing:
        fail("no cell area for " + ", ".join(missing))
    split = sum(groups[name]["inclusive"] for name in SPLIT_MODULES)
    share = split / total
    print(f"area split: {' + '.join(SPLIT_MODULES)} = {split:.1f} of {total:.1f} um^2 = {share:.1%}")
    if share >= AREA_LIMIT:
        print(f"area split: FAIL: share {share:.1%} is not under {AREA_LIMIT:.0%}")
        sys.exit(1)
    print(f"area split: PASS: share {share:.1%} is under {AREA_LIMIT:.0%}")


if __name__ == "__main__":
    main()
