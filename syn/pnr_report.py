#!/usr/bin/env python3
"""Layout results per unit"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read_figures(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    figures = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("cells", "unrouted_nets") and len(fields) == 2:
            figures[fields[0]] = int(fields[1])
        elif fields[0] in ("area_um2", "utilization_percent") and len(fields) == 2:
            figures[fields[0]] = float(fields[1])
        elif fields[0] in ("setup_slack_ps", "hold_slack_ps") and len(fields) == 3:
            figures[(fields[0], fields[1])] = None if fields[2] == "none" else float(fields[2])
        else:
            raise ReportError(f"unparsed line in {path}: {line}")
    wanted = ["cells", "area_um2", "utilization_percent", "unrouted_nets"]
    wanted += [(check, corner) for check in ("setup_slack_ps", "hold_slack_ps") for corner in CORNERS]
    for key in wanted:
        if key not in figures:
            raise ReportError(f"no {key} in {path}")
    return figures


def read_drc_count(path):
    if not path.is_file():
        raise ReportError(f"missing router log {path}")
    counts = re.findall(r"Number of violations = (\d+)", path.read_text())
    if not counts:
        raise ReportError(f"no violation count in {path}")
    return int(counts[-1])


def read_wall_time(path):
    if not path.is_file():
        raise ReportError(f"missing wall time {path}")
    text = path.read_text().strip()
    if not text.isdigit():
        raise ReportError(f"unparsed wall time in {path}: {text}")
    return int(text)


def read_peak_memory(folder):
    # Take the largest peak that the flow's steps logged, in GB
    peaks = [int(kb) for log in folder.glob("*.log") for kb in re.findall(r"Peak memory: (\d+)KB", log.read_text())]
    return f"{max(peaks) / 1048576:.1f}" if peaks else "none"


def slack_text(value):
    return "none" if value is None else f"{value:.1f}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path, help="folder holding one flow run per unit")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = ["unit", "cells", "area_um2", "util_%"]
    header += [f"{check}_{corner}" for corner in CORNERS for check in ("wns", "whs")]
    header += ["drc", "unrouted", "wall_s", "peak_gb", "verdict"]
    print("pnr: " + " ".join(f"{name:>10}" if i else f"{name:<22}" for i, name in enumerate(header)))

    failures = 0
    for unit in args.units:
        run = args.work / unit
        try:
            figures = read_figures(run / "reports/asap7" / unit / "base/6_figures.txt")
            drc = read_drc_count(run / "logs/asap7" / unit / "base/5_2_route.log")
            wall = read_wall_time(run / "wall_seconds.txt")
            peak = read_peak_memory(run / "logs/asap7" / unit / "base")
        except ReportError as error:
            print(f"pnr: {unit:<22} FAIL: {error}")
            failures += 1
            continue

        # Judge the run, treating a corner without paths as a failure
        slacks = [figures[(check, corner)] for corner in CORNERS for check in ("setup_slack_ps", "hold_slack_ps")]
        passed = drc == 0 and figures["unrouted_nets"] == 0 and all(s is not None and s >= 0 for s in slacks)
        failures += 0 if passed else 1
        row = [unit, str(figures["cells"]), f"{figures['area_um2']:.1f}", f"{figures['utilization_percent']:.1f}"]
        row += [slack_text(s) for s in slacks]
        row += [str(drc), str(figures["unrouted_nets"]), str(wall), peak, "PASS" if passed else "FAIL"]
        print("pnr: " + " ".join(f"{cell:>10}" if i else f"{cell:<22}" for i, cell in enumerate(row)))

    if failures:
        print(f"pnr: FAIL: {failures} of {len(args.units)} units missed or could not be read")
        return 1
    print(f"pnr: PASS: {len(args.units)} units routed without violations and with positive slack at both corners")
    return 0


if __name__ == "__main__":
    sys.exit(main())
