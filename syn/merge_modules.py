#!/usr/bin/env python3
"""Find the modules of an elaborated design that are copies of one another."""

import argparse
import re
import sys

MODULE_RE = re.compile(r"^module (\S+)$")
CELL_RE = re.compile(r"^(\s*cell )(\S+)( \S+)$")
INTERNAL_NAME_RE = re.compile(r"(?<=[ {])\$[A-Za-z_]+\$\S*")


def read_modules(path):
    modules = {}
    attributes = []
    name = None
    body = []
    with open(path, encoding="utf-8") as design:
        for line in design:
            line = line.rstrip("\n")
            if name is None:
                header = MODULE_RE.match(line)
                if header:
                    name = header.group(1)
                    body = attributes
                    attributes = []
                elif line.startswith("attribute "):
                    attributes.append(line)
                else:
                    attributes = []
            elif line == "end":
                modules[name] = body
                name = None
            else:
                body.append(line)
    if name is not None:
        raise ValueError(f"module {name} has no end line")
    return modules


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("design", help="RTLIL file of the elaborated design")
    args = parser.parse_args()

    try:
        modules = read_modules(args.design)
    except (OSError, UnicodeDecodeError, ValueError) as error:
        print(f"merge modules: FAIL: {error}", file=sys.stderr)
        sys.exit(2)

    # List the submodule types of every module
    children = {}
    for name, body in modules.items():
        children[name] = set()
        for line in body:
            cell = CELL_RE.match(line)
            if cell and cell.group(2) in modules:
                children[name].add(cell.group(2))

    # Key each module by its body, with submodules replaced by their representatives
    # Yosys numbers internal wires and cells across the whole design, so two copies of one
    # module differ only in those numbers. They are renumbered in order of appearance,
    # which keeps the key exact.
    representative = {}
    first_with_key = {}

    def visit(name):
        for child in sorted(children[name]):
            if child not in representative:
                visit(child)
        lines = []
        for line in modules[name]:
            cell = CELL_RE.match(line)
            if cell and cell.group(2) in modules:
                line = cell.group(1) + representative[cell.group(2)] + cell.group(3)
            lines.append(line)
        numbering = {}

        def renumber(match):
            return numbering.setdefault(match.group(0), f"$n${len(numbering)}")

        key = INTERNAL_NAME_RE.sub(renumber, "\n".join(lines))
        representative[name] = first_with_key.setdefault(key, name)

    sys.setrecursionlimit(10000)
    for name in modules:
        if name not in representative:
            visit(name)

    # Print each copy with the module that replaces it
    copies = 0
    for name, kept in representative.items():
        if kept != name:
            print(f"{name} {kept}")
            copies += 1
    print(f"merge modules: {len(modules)} modules, {len(modules) - copies} after merging copies",
          file=sys.stderr)


if __name__ == "__main__":
    main()
