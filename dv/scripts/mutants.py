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
import time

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

# Rough cost of each test in build and run minutes, so that the longest rows start first. A
# top-level target not named here costs as much as top-rand-alu, because each builds the same
# top-level testbench.
TEST_COST = {
    "test-rename": 10,
    "test-sched": 5,
    "test-cluster": 5,
    "test-lsu": 4,
    "equiv": 8,
    "top-rand-alu": 3,
    "miter": 3,
    "test-rob": 3,
    "test-decode": 3,
    "test-recover": 2,
    "test-steer": 1,
    "test-muldiv": 1,
    "test-csr": 1,
    "test-alu": 1,
}

# Jobs of one row's make. The top-level build takes its job count from BUILD_JOBS_top, not from
# JOBS, so the row passes both, or each top-level row would compile on every core.
ROW_JOBS = 2

# Time limits of one equivalence proof and of one test run in seconds
PROOF_TIMEOUT = 1800
TEST_TIMEOUT = 1200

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


def check_cost(check):
    name = check.split(":")[0]
    if name in TEST_COST:
        return TEST_COST[name]
    return TEST_COST["top-rand-alu"] if name.startswith("top-") else 1


def checks_of(row):
    """The checks of a row, in the order they run: unit test targets, and proofs as equiv, equiv:MODULE:...
    or miter:NAME"""
    return row["test"].split()


def proof_modules(row, check):
    names = check.split(":")[1:]
    return names or [os.path.splitext(os.path.basename(row["file"]))[0]]


def run_one(row, build):
    """Apply one row to a copy of the tree and run its checks: caught, proved, survived, broken or unrunnable."""
    work = os.path.join(build, "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    # Leave out every build folder, also one given by --build under another name, which would
    # otherwise copy the earlier copies into each new one
    build_path = os.path.realpath(build)
    shutil.copytree(".", work, ignore=lambda folder, names: [
        name for name in names
        if name in ("build", ".git") or os.path.realpath(os.path.join(folder, name)) == build_path])
    path = os.path.join(work, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that only moved, to the copy of its text nearest the old place
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            shutil.rmtree(work, ignore_errors=True)
            return "unrunnable", "its line is gone, so the row must leave the table"
        index = min(matches, key=lambda number: abs(number - index))
    lines[index] = lines[index].replace(row["old"], row["new"])
    open(path, "w").write("\n".join(lines))

    notes = []
    for check in checks_of(row):
        if check.startswith("equiv"):
            status, text = prove_equivalent(row, work, path, proof_modules(row, check))
        elif check.startswith("miter:"):
            status, text = prove_miter(row, check.split(":", 1)[1], work)
        else:
            status, text = run_test(row, check, work, build)
        notes.append(text)
        if status != "survived":
            break
    shutil.rmtree(work, ignore_errors=True)
    return status, "; ".join(notes)


def run_test(row, test, work, build):
    """Run one unit test target on the faulty copy."""
    # Share one compiler cache, so that the C++ files that the fault leaves unchanged are not compiled again
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", os.path.join(build, "ccache"))
    print(f"mutant {row['id']}: running {test}", flush=True)
    try:
        result = subprocess.run(["make", "-C", work, test, "BUILD=build", f"JOBS={ROW_JOBS}",
                                 f"BUILD_JOBS_top=-j {ROW_JOBS}", "STOP_AT_FAILURE=1"],
                                capture_output=True, text=True, timeout=TEST_TIMEOUT, env=environment)
    except subprocess.TimeoutExpired:
        return "survived", f"{test} ran past {TEST_TIMEOUT} s, which is not a catch"
    output = result.stdout + result.stderr
    if re.search(r"^verilate: build failed$", output, re.MULTILINE):
        return "broken", f"{test} does not build with the fault, so the row must leave the table"
    if re.search(r"No rule to make target", output):
        return "unrunnable", f"{test} is not a make target"
    if result.returncode != 0:
        return "caught", f"caught by {test}"
    return "survived", f"{test} passed"


def elaborate(module, files, output, lenient):
    """Elaborate one copy of a module without its assertions and return its netlist without source locations."""
    # A read past the end of a vector is legal SystemVerilog and returns X, but slang reports it as
    # an error by default. The faulty copy is read with those two checks off.
    options = "-Wno-range-oob -Wno-index-oob " if lenient else ""
    subprocess.run(["yosys", "-q", "-p", f"read_slang --ignore-assertions {options}--top {module} {files}; "
                    f"prep -top {module}; write_rtlil {output}"], check=True, capture_output=True, text=True)
    return [line for line in open(output) if not line.strip().startswith("attribute \\src ")]


def equivalence_script(module, work):
    """Yosys commands that match the two copies net by net and prove every match by induction."""
    # Undefined bits of either copy become free inputs, so the proof holds whatever value a read
    # past the end of a vector takes.
    steps = []
    for side in ("gold", "gate"):
        steps += [f"read_rtlil {os.path.join(work, side + '.il')}", f"hierarchy -top {module}",
                  "flatten", "memory_map", "opt_clean", "setundef -undriven -anyseq", "setundef -anyseq",
                  f"rename {module} {side}", f"design -stash {side}"]
    steps += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
              "equiv_make gold gate equiv", "hierarchy -top equiv", "async2sync",
              "equiv_simple -seq 2", "equiv_induct -seq 2", "equiv_status -assert"]
    return "\n".join(steps) + "\n"


def prove_equivalent(row, work, path, modules):
    """Prove that each faulty module behaves exactly as the original, by identical netlists or by induction."""
    sources = [line.split("#")[0].strip()
               for file_list in ("rtl/fl_backend.f", "rtl/macro/fl_macro_models.f")
               for line in open(file_list)]
    sources = [source for source in sources if source]
    gold = " ".join(os.path.abspath(source) for source in sources)
    gate = " ".join(os.path.abspath(source) if source != row["file"] else path for source in sources)
    proved = []
    for module in modules:
        # Compare the elaborated netlists
        print(f"mutant {row['id']}: elaborating {module} with and without the fault", flush=True)
        gold_netlist = os.path.join(work, "gold.il")
        gate_netlist = os.path.join(work, "gate.il")
        try:
            original = elaborate(module, gold, gold_netlist, False)
        except (subprocess.CalledProcessError, FileNotFoundError):
            return "unrunnable", f"the original {module} does not elaborate, so nothing was proved"
        try:
            faulty = elaborate(module, gate, gate_netlist, True)
        except subprocess.CalledProcessError:
            return "broken", f"{module} does not elaborate with the fault, so the row must leave the table"
        if original == faulty:
            proved.append(f"{module} elaborates to the same netlist")
            continue

        # Prove the matched nets equal by induction
        print(f"mutant {row['id']}: the netlists of {module} differ, proving them equivalent by induction",
              flush=True)
        script = os.path.join(work, f"equiv_{module}.ys")
        open(script, "w").write(equivalence_script(module, work))
        try:
            result = subprocess.run(["yosys", "-q", "-l", os.path.join(work, f"equiv_{module}.log"), "-s", script],
                                    capture_output=True, text=True, timeout=PROOF_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "survived", f"the proof on {module} ran past {PROOF_TIMEOUT} s, which is not a proof"
        log = open(os.path.join(work, f"equiv_{module}.log")).read()
        unproven = re.search(r"Found (\d+) unproven \$equiv cells", log)
        if result.returncode != 0 or not re.search(r"are proven and 0 are unproven", log):
            count = unproven.group(1) if unproven else "some"
            return "survived", f"the proof on {module} left {count} matched nets unproven"
        cells = re.search(r"Found (\d+) \$equiv cells", log)
        proved.append(f"{module} proved by induction over {cells.group(1) if cells else 'its'} matched nets")
    return "proved", "proved equivalent, " + ", ".join(proved)


def prove_miter(row, name, work):
    """Run a miter proof of the original file against the faulty copy, under its environment's assumptions."""
    target = f"formal-miter-{name}"
    print(f"mutant {row['id']}: running {target}", flush=True)
    try:
        gold = f"MITER_GOLD={os.path.abspath(row['file'])}"
        result = subprocess.run(["make", "-C", work, target, "BUILD=build", gold], capture_output=True, text=True,
                                timeout=PROOF_TIMEOUT)
    except subprocess.TimeoutExpired:
        return "survived", f"{target} ran past {PROOF_TIMEOUT} s, which is not a proof"
    output = result.stdout + result.stderr
    if re.search(r"No rule to make target", output):
        return "unrunnable", f"{target} is not a make target"
    if result.returncode != 0 or not re.search(r"DONE \(PASS", output):
        return "survived", f"{target} did not pass, so the copies differ or the proof did not finish"
    return "proved", f"proved equivalent by {target}"


# Outcomes in the order of the summary
OUTCOMES = ["caught by test", "proved equivalent", "waived", "known survivor", "survivor", "does not build",
            "cannot run"]


def outcome(row, status):
    if status == "caught":
        return "caught by test"
    if status == "proved":
        return "proved equivalent"
    if status == "broken":
        return "does not build"
    if status == "unrunnable":
        return "cannot run"
    if row.get("waiver"):
        return "waived"
    if row.get("known"):
        return "known survivor"
    return "survivor"


def missing_tools(rows):
    needed = {"make", "python3"}
    for row in rows:
        for check in checks_of(row):
            if check.startswith("equiv"):
                needed |= {"yosys"}
            elif check.startswith("miter:"):
                needed |= {"yosys", "sby"}
            else:
                needed |= {"verilator"}
    return sorted(tool for tool in needed if shutil.which(tool) is None)


def run(build, only, jobs, ids=()):
    rows = read_table()
    if not rows:
        print("mutants: the table is empty")
        return 1
    rows = [row for row in rows if not only or any(check in only for check in checks_of(row))]
    rows = [row for row in rows if not ids or row["id"] in ids]
    missing = missing_tools(rows)
    if missing:
        print(f"mutants: cannot run, {' and '.join(missing)} not found")
        return 1
    rows.sort(key=lambda row: sum(check_cost(check) for check in checks_of(row)), reverse=True)
    print(f"mutants: running {len(rows)} rows, {jobs} at a time, longest checks first", flush=True)
    start = time.monotonic()
    counts = dict.fromkeys(OUTCOMES, 0)
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool:
        futures = {pool.submit(run_one, row, os.path.abspath(build)): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            try:
                status, text = future.result()
            except (OSError, subprocess.SubprocessError) as error:
                status, text = "unrunnable", f"the check stopped with {error}"
            result = outcome(row, status)
            counts[result] += 1
            reason = (row.get("waiver") or row.get("known")) if result in ("waived", "known survivor") else ""
            if status in ("caught", "proved") and (row.get("waiver") or row.get("known")):
                reason = "its waiver or known mark can now be cleared"
            print(f"mutant {row['id']}: {row['file']}:{row['line']} '{row['old']}' -> '{row['new']}': "
                  f"{result.upper()}, {text}{f' ({reason})' if reason else ''}", flush=True)
    minutes, seconds = divmod(int(time.monotonic() - start), 60)
    print("mutants: " + ", ".join(f"{counts[name]} {name}" for name in OUTCOMES) +
          f", {len(rows)} rows in {minutes} min {seconds} s")
    failed = counts["survivor"] + counts["does not build"] + counts["cannot run"]
    if failed:
        print(f"mutants: failed, {failed} rows neither caught, proved, waived nor known")
        return 1
    print("mutants: passed")
    return 0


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
