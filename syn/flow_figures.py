"""Figures of finished unit layouts, as the implementation note tables give them.

usage: flow_figures.py BUILD UNIT [UNIT ...]
"""

import glob
import os
import re
import sys

CORNERS = ("WC", "BC")
COLUMNS = ("unit", "sizes", "cut", "commit", "pins", "utilization", "cells", "macros", "die_um", "core_um2",
           "unrouted", "route_drc", "wc_setup_ps", "wc_hold_ps", "bc_setup_ps", "bc_hold_ps", "flow_min",
           "result")


class MissingReport(Exception):
    pass


def read_text(path):
    if not os.path.isfile(path):
        raise MissingReport(f"no {path}")
    with open(path) as report:
        return report.read()


def field(text, pattern, source):
    match = re.search(pattern, text, re.M)
    if match is None:
        raise MissingReport(f"no '{pattern}' in {source}")
    return match.groups() if len(match.groups()) > 1 else match.group(1)


def flow_minutes(log_dir):
    """Wall time of every flow step, summed from the steps' own logs."""
    logs = sorted(glob.glob(os.path.join(log_dir, "*.log")))
    if not logs:
        raise MissingReport(f"no step logs in {log_dir}")
    seconds = 0.0
    for log in logs:
        for match in re.finditer(r"^Elapsed time: ([0-9:.]+)\[h:\]min:sec", read_text(log), re.M):
            parts = [float(part) for part in match.group(1).split(":")]
            value = 0.0
            for part in parts:
                value = value * 60 + part
            seconds += value
    return seconds / 60


def unit_figures(build, unit):
    run = os.path.join(build, f"flow_unitpnr_{unit}")
    reports = os.path.join(run, "reports", "asap7", unit, "base")
    summary_path = os.path.join(reports, "signoff.summary.txt")
    summary = read_text(summary_path)
    die = read_text(os.path.join(run, "die_size.txt"))
    commit = read_text(os.path.join(run, "commit.txt")).strip()
    sizes = read_text(os.path.join(run, "sizes.txt")).split()
    if not commit or not sizes:
        raise MissingReport(f"no commit or sizes recorded in {run}")
    # Runs made before units were cut into pieces have no cut.txt.
    cut_path = os.path.join(run, "cut.txt")
    cut = read_text(cut_path).split() if os.path.isfile(cut_path) else []

    parasitics = field(summary, r"^parasitics (\S+)$", summary_path)
    if parasitics != "extracted":
        raise MissingReport(f"{summary_path} was timed on {parasitics} parasitics")
    route_drc = field(summary, r"^route_drc (\S+)$", summary_path)
    if not route_drc.isdigit():
        raise MissingReport(f"router DRC report missing for {unit}")

    die_x, die_y = field(summary, r"^die_um ([0-9.]+) ([0-9.]+)$", summary_path)
    row = {
        "unit": unit,
        "sizes": ",".join(f"{name}={value}" for name, value in zip(sizes[::2], sizes[1::2])) or sizes[0],
        "cut": ",".join(cut) or "none",
        "commit": commit,
        "die_um": f"{die_x}x{die_y}",
        "pins": int(field(die, r"^die: (\d+) pins", "die_size.txt")),
        "utilization": float(field(die, r"utilization ([0-9.]+) %", "die_size.txt")),
        "cells": int(field(summary, r"^std_cells (\d+)$", summary_path)),
        "macros": int(field(summary, r"^macros (\d+)$", summary_path)),
        "core_um2": float(field(summary, r"^core_area_um2 ([0-9.]+)$", summary_path)),
        "unrouted": int(field(summary, r"^unrouted_nets (\d+)$", summary_path)),
        "route_drc": int(route_drc),
    }
    for corner in CORNERS:
        setup, hold = field(summary, rf"^corner {corner} setup_ps (-?[0-9.]+) .*hold_ps (-?[0-9.]+) ",
                            summary_path)
        row[f"{corner.lower()}_setup_ps"] = float(setup)
        row[f"{corner.lower()}_hold_ps"] = float(hold)
    row["flow_min"] = round(flow_minutes(os.path.join(run, "logs", "asap7", unit, "base")))

    clean = row["unrouted"] == 0 and row["route_drc"] == 0
    clean = clean and all(row[f"{corner.lower()}_{check}_ps"] >= 0
                          for corner in CORNERS for check in ("setup", "hold"))
    row["result"] = "pass" if clean else "fail"
    return row


def main():
    if len(sys.argv) < 3:
        sys.exit(__doc__)
    build, units = sys.argv[1], sys.argv[2:]
    print(" ".join(COLUMNS))
    failures = 0
    for unit in units:
        try:
            row = unit_figures(build, unit)
        except MissingReport as error:
            print(f"{unit} missing: {error}")
            failures += 1
            continue
        print(" ".join(str(row[column]) for column in COLUMNS))
        failures += row["result"] != "pass"
    print(f"{len(units) - failures} passed, {failures} failed")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
