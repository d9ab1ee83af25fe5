"""Instances and parameters in netlists written by Yosys"""

import re

MODULE_RE = re.compile(r"^module (\S+)\s*\(")
INSTANCE_RE = re.compile(r"^  (\S+)\s+(\S+)\s*\($")
PARAM_START_RE = re.compile(r"^  (\S+)\s+#\($")
PARAM_RE = re.compile(r"^\s*\.(\w+)\((.*)\),?$")
PARAM_END_RE = re.compile(r"^  \)\s+(\S+)\s*\($")
NUMBER_RE = re.compile(r"^(?:(\d+)?'s?([bdh]))?([0-9a-fA-F_]+)$")


def unescape(token):
    return token[1:] if token.startswith("\\") else token


def parse_number(text):
    # Read a sized or plain constant, or give None for anything else
    match = NUMBER_RE.match(text.strip())
    if not match:
        return None
    base = {"b": 2, "d": 10, "h": 16, None: 10}[match.group(2)]
    try:
        return int(match.group(3).replace("_", ""), base)
    except ValueError:
        return None


def read_parameters(lines, index):
    # Read the parameter list that opens at lines[index], as written, up to the line that names
    # the instance (len(lines) if none does), and give the first line that does not parse
    params = {}
    index += 1
    while index < len(lines) and not PARAM_END_RE.match(lines[index]):
        param = PARAM_RE.match(lines[index])
        if not param:
            return params, index, lines[index]
        params[param.group(1)] = param.group(2)
        index += 1
    return params, index, None


def read_instances(lines, wanted):
    # Find the instances whose cell type passes wanted, each as (first line, line of the instance
    # name, cell type, parent module, instance name, parameters as written)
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
        if start and wanted(start.group(1)):
            params, end, bad = read_parameters(lines, index)
            if bad is not None:
                raise ValueError(f"unparsed parameter line {end + 1}: {bad}")
            if end == len(lines):
                raise ValueError(f"parameter list at line {index + 1} does not end")
            name = PARAM_END_RE.match(lines[end]).group(1)
            found.append((index, end, start.group(1), module, name, params))
            index = end
        elif plain and wanted(plain.group(1)):
            found.append((index, index, plain.group(1), module, plain.group(2), {}))
        index += 1
    return found
