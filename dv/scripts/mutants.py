#!/usr/bin/env python3
"""Planted RTL faults: draw lines into the table, or run the table."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "waiver", "known"]

# Unit test that answers for each RTL file, by file name prefix
UNIT_TESTS = [
    ("fl_decode", "test-decode"),
    ("fl_decoder", "test-decode"),
    ("fl_steer", "test-steer"),
    ("fl_freelist", "test-rename"),
    ("fl_map_table", "test-rename"),
    ("fl_rename", "test-rename"),
    ("fl_busy_table", "test-rename"),
    ("fl_rob", "test-rob"),
    ("fl_ram_1r1w", "test-rob"),
    ("fl_wakeup", "test-sched"),
    ("fl_sched", "test-sched"),
    ("fl_alu", "test-alu"),
    ("fl_bru", "test-cluster"),
    ("fl_bypass", "test-cluster"),
    ("fl_cluster", "test-cluster"),
    ("fl_regfile", "test-cluster"),
    ("fl_mul", "test-muldiv"),
    ("fl_div", "test-muldiv"),
    ("fl_lsu", "test-lsu"),
    ("fl_lq", "test-lsu"),
    ("fl_sq", "test-lsu"),
    ("fl_recover", "test-recover"),
    ("fl_ckpt", "test-recover"),
    ("fl_csr", "test-csr"),
]

# Rough cost of each test in build and run minutes, so that the longest rows start first
TEST_COST = {
    "test-rename": 10,
    "test-sched": 5,
    "test-cluster": 5,
    "test-lsu": 4,
    "equiv": 3,
    "test-rob": 3,
    "test-decode": 3,
    "test-recover": 2,
    "test-steer": 1,
    "test-muldiv": 1,
    "test-csr": 1,
    "test-alu": 1,
}

# Time limit of one equivalence proof in seconds
PROOF_TIMEOUT = 1800

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?!\s*[^;]*;\s*$)", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![|&])&(?![&])", "|"),
    (r"(?<![|&])\|(?![|])", "&"),
    (r"\^", "|"),
    (r"~", ""),
    (r"if \(", "if (!"),
]

CONTROL = re.compile(r"\bif\b|\bcase\b|==|!=|&&|\|\||valid|ready|_nxt|state|count|head|tail")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|parameter|localparam|typedef|assert|assume|cover|"
                  r"property|endproperty|\)|\(|end|begin|else\s*begin|default|genvar|for\b|function|endfunction|"
                  r"logic|wire|reg|int\b)")


def unit_test(path):
    name = os.path.basename(path)
    for prefix, test in UNIT_TESTS:
        if name.startswith(prefix):
            return test
    return None


# Declarations of any type, whose faults only resize an array
DECLARATION = re.compile(r"^\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*;")


def candidates(files):
    control, data = [], []
    for path in files:
        in_assertions = False
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                if re.search(r"\bassert\b|\bproperty\b", text):
                    in_assertions = True
                if in_assertions or SKIP.match(text) or DECLARATION.match(text) or not text.strip():
                    continue
                if not any(re.search(pattern, text) for pattern, _ in OPERATORS):
                    continue
                (control if CONTROL.search(text) else data).append(f"{path}:{number}")
    return control, data


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def refresh(rows):
    """Follow lines that moved and drop rows whose line is gone."""
    kept = []
    for row in rows:
        lines = open(row["file"]).read().split("\n")
        matches = [number + 1 for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            print(f"mutants: row {row['id']} leaves the table, its line is gone")
            continue
        row["line"] = str(min(matches, key=lambda number: abs(number - int(row["line"]))))
        kept.append(row)
    return kept


def draw(control_count, data_count, units):
    # Number new rows past every row the table held, including those that leave it now
    rows = read_table()
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    rows = refresh(rows)
    taken = {(row["file"], row["line"]) for row in rows}
    files = [path for path in sorted(os.listdir("rtl")) if path.endswith(".sv")]
    files = [path for path in files if not units or path.startswith(tuple(units))]
    files = [os.path.join("rtl", path) for path in files if unit_test(path)]
    control, data = candidates(files)
    picks = []
    for pool, kind, count in ((control, "control", control_count), (data, "data", data_count)):
        pool = [place for place in pool if tuple(place.rsplit(":", 1)) not in taken]
        drawn = subprocess.run(["shuf", "-n", str(count)], input="\n".join(pool), capture_output=True,
                               text=True, check=True).stdout.split()
        picks += [(place, kind) for place in drawn]
    for place, kind in picks:
        path, number = place.rsplit(":", 1)
        old = open(path).read().splitlines()[int(number) - 1].strip()
        rows.append({"id": next_id, "file": path, "line": number, "kind": kind, "old": old, "new": mutate(old),
                     "test": unit_test(path), "waiver": "", "known": ""})
        next_id += 1
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"mutants: drew {len(picks)} lines into {TABLE}")


def run_one(row, build):
    """Apply one row to a copy of the tree and run its test: killed, survived, waived or broken."""
    work = os.path.join(build, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that only moved, to the copy of its text nearest the old place
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return "gone", "its line is gone, so the row must leave the table"
        index = min(matches, key=lambda number: abs(number - index))
    lines[index] = lines[index].replace(row["old"], row["new"])
    open(path, "w").write("\n".join(lines))
    if row["test"] == "equiv":
        return prove_equivalent(row, work, path)
    # Share one compiler cache, so that the C++ files that the fault leaves unchanged are not compiled again
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", os.path.join(build, "ccache"))
    try:
        result = subprocess.run(["make", "-C", work, row["test"], "BUILD=build", "JOBS=2", "STOP_AT_FAILURE=1"],
                                capture_output=True, text=True, timeout=1200, env=environment)
    except subprocess.TimeoutExpired:
        return "survived", "timed out, which is not a kill"
    output = result.stdout + result.stderr
    shutil.rmtree(work, ignore_errors=True)
    if re.search(r"^verilate: build failed$", output, re.MULTILINE):
        return "broken", "does not build, so the row must leave the table"
    if result.returncode != 0:
        return "killed", "killed"
    if row["waiver"]:
        return "waived", f"survived, waived ({row['waiver']})"
    return "survived", "survived"


def elaborate(module, files, output):
    """Elaborate one copy of a module without its assertions and return its netlist without source locations."""
    subprocess.run(["yosys", "-q", "-p", f"read_slang --ignore-assertions --top {module} {files}; "
                    f"prep -top {module}; write_rtlil {output}"], check=True, capture_output=True, text=True)
    return [line for line in open(output) if not line.strip().startswith("attribute \\src ")]


def write_aiger(module, netlist, output):
    """Map an elaborated netlist to an AIG whose registers all start at zero."""
    subprocess.run(["yosys", "-q", "-p", f"read_rtlil {netlist}; hierarchy -top {module}; flatten; memory_map; "
                    "opt -nosdff -nodffe; setundef -undriven -zero; setundef -zero; async2sync; techmap; "
                    "opt -fast -nosdff -nodffe; dfflegalize -cell $_DFF_P_ 01; aigmap; opt_clean; "
                    f"write_aiger -zinit {output}"], check=True, capture_output=True, text=True)


def prove_equivalent(row, work, path):
    """Prove that the faulty module behaves exactly as the original, by identical netlists or by ABC."""
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    sources = [line.split("#")[0].strip()
               for file_list in ("rtl/fl_backend.f", "rtl/macro/fl_macro_models.f")
               for line in open(file_list)]
    sources = [source for source in sources if source]
    gold = " ".join(os.path.abspath(source) for source in sources)
    gate = " ".join(os.path.abspath(source) if source != row["file"] else path for source in sources)

    # Compare the elaborated netlists
    # A fault that Yosys elaborates to the very netlist of the original is equivalent without a
    # solver.
    print(f"mutant {row['id']}: elaborating {module} with and without the fault", flush=True)
    try:
        original = elaborate(module, gold, os.path.join(work, "gold.il"))
    except subprocess.CalledProcessError:
        shutil.rmtree(work, ignore_errors=True)
        return "survived", f"the original {module} does not elaborate, so nothing was proved"
    try:
        faulty = elaborate(module, gate, os.path.join(work, "gate.il"))
    except subprocess.CalledProcessError:
        shutil.rmtree(work, ignore_errors=True)
        return "broken", "does not build, so the row must leave the table"
    if original == faulty:
        shutil.rmtree(work, ignore_errors=True)
        return "killed", "proved equivalent, both copies elaborate to the same netlist"

    # Check sequential equivalence with ABC
    # dsec proves the two AIGs equivalent from the same start state by induction over latch
    # correspondences, which closes in seconds where eqy's partitions do not.
    print(f"mutant {row['id']}: the netlists differ, running ABC's dsec on {module}", flush=True)
    try:
        for side in ("gold", "gate"):
            write_aiger(module, os.path.join(work, f"{side}.il"), os.path.join(work, f"{side}.aig"))
    except subprocess.CalledProcessError:
        shutil.rmtree(work, ignore_errors=True)
        return "survived", "Yosys could not map the netlists for dsec, so nothing was proved"
    try:
        result = subprocess.run(["yosys-abc", "-c", "dsec gold.aig gate.aig"], cwd=work, capture_output=True,
                                text=True, timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        shutil.rmtree(work, ignore_errors=True)
        return "survived", f"dsec did not finish in {PROOF_TIMEOUT} s, which is not a proof"
    shutil.rmtree(work, ignore_errors=True)
    if result.returncode == 0 and re.search(r"^Networks are equivalent", result.stdout, re.MULTILINE):
        return "killed", "proved equivalent by ABC's dsec"
    return "survived", "dsec did not prove it equivalent"


def run(build, only, jobs, ids=()):
    rows = read_table()
    if not rows:
        print("mutants: the table is empty")
        return 1
    rows = [row for row in rows if not only or row["test"] in only]
    rows = [row for row in rows if not ids or row["id"] in ids]
    known = [row for row in rows if row.get("known")]
    for row in known:
        print(f"mutant {row['id']}: {row['file']}:{row['line']} survives, a known issue, not run ({row['known']})")
    rows = [row for row in rows if not row.get("known")]
    rows.sort(key=lambda row: TEST_COST.get(row["test"], 1), reverse=True)
    print(f"mutants: running {len(rows)} rows, {jobs} at a time, longest tests first", flush=True)
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = {pool.submit(run_one, row, os.path.abspath(build)): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, text = future.result()
            counts[status] = counts.get(status, 0) + 1
            print(f"mutant {row['id']}: {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}' "
                  f"against {row['test']}: {text}", flush=True)
    killed = counts.get("killed", 0) + counts.get("waived", 0)
    failed = len(rows) - killed
    print(f"mutants: {killed} passed, {failed} failed, {len(known)} skipped")
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["draw", "run"])
    parser.add_argument("--control", type=int, default=15, help="lines to draw from control logic")
    parser.add_argument("--data", type=int, default=15, help="lines to draw from the datapath")
    parser.add_argument("--build", default="build")
    parser.add_argument("--tests", default="", help="space-separated unit test targets to run")
    parser.add_argument("--units", default="", help="space-separated file name prefixes to draw from")
    parser.add_argument("--rows", default="", help="space-separated row ids to run")
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.control, args.data, args.units.split())
        return 0
    return run(args.build, args.tests.split(), args.jobs, args.rows.split())


if __name__ == "__main__":
    sys.exit(main())
