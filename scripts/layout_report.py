#!/usr/bin/env python3
# =============================================================================
# layout_report.py : layout figures of the routed units
# =============================================================================
"""Usage: layout_report.py [--build DIR] UNIT...

Prints one row per unit from the reports that make pnr leaves, then every
missed target. Exits 1 when a report is missing, a line cannot be parsed or a
unit misses a target.
"""

import argparse
import json
import os
import re
import sys

PLATFORM = "asap7"
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

COLUMNS = [
    ("Unit", "unit"),
    ("Commit", "commit"),
    ("Syn cells", "syn_cells"),
    ("Cells", "cells"),
    ("Cell um2", "cell_area"),
    ("Macros", "macros"),
    ("Macro um2", "macro_area"),
    ("Core um2", "core_area"),
    ("WC setup", "WC_setup"),
    ("WC hold", "WC_hold"),
    ("BC setup", "BC_setup"),
    ("BC hold", "BC_hold"),
    ("DRC", "drc"),
    ("Unrouted", "unrouted"),
    ("Equivalence", "equivalence"),
    ("Layout s", "layout_wall"),
    ("Eq s", "eq_wall"),
]


class ReportError(Exception):
    pass


# -----------------------------------------------------------------------------
# Readers
# -----------------------------------------------------------------------------
def read_lines(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle if line.strip()]


def read_json(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path) as handle:
        return json.load(handle)


def metric(data, key, path):
    if key not in data:
        raise ReportError(f"{path}: no {key}")
    return data[key]


def read_wall(path):
    lines = read_lines(path)
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one line")
    match = re.fullmatch(r"wall (\d+(?:\.\d+)?) s", lines[0].strip())
    if not match:
        raise ReportError(f"{path}: unparsed line {lines[0]!r}")
    return float(match.group(1))


def read_summary(path):
    figures = {}
    for line in read_lines(path):
        match = re.fullmatch(r"([a-z ]+?) (-?\d+(?:\.\d+)?)(?: (s|MB))?", line.strip())
        if not match:
            raise ReportError(f"{path}: unparsed line {line!r}")
        figures[match.group(1)] = float(match.group(2))
    if "cells" not in figures:
        raise ReportError(f"{path}: no cell count")
    return figures


def read_commit(path):
    lines = read_lines(path)
    match = re.fullmatch(r"([0-9a-f]{7,40}) (clean|modified)", lines[0].strip()) if lines else None
    if len(lines) != 1 or not match:
        raise ReportError(f"{path}: unparsed commit line")
    return match.group(1) + ("" if match.group(2) == "clean" else "+")


def read_corners(path):
    slack = {}
    nets = None
    lines = read_lines(path)
    if lines[0].split() != ["corner", "check", "worst", "total"]:
        raise ReportError(f"{path}: unparsed header {lines[0]!r}")
    for line in lines[1:]:
        words = line.split()
        row = re.fullmatch(r"(\w+) (setup|hold) (-?\d+\.\d+) (-?\d+\.\d+)", " ".join(words))
        net_row = re.fullmatch(r"nets (\d+) unrouted (\d+)", " ".join(words))
        if row:
            slack[(row.group(1), row.group(2))] = (float(row.group(3)), float(row.group(4)))
        elif net_row:
            nets = (int(net_row.group(1)), int(net_row.group(2)))
        else:
            raise ReportError(f"{path}: unparsed line {line!r}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack at {corner}")
    if nets is None:
        raise ReportError(f"{path}: no unrouted net count")
    return slack, nets


def read_macro_types(path, count):
    if not os.path.isfile(path):
        raise ReportError(f"missing netlist {path}")
    types = {}
    with open(path) as handle:
        for line in handle:
            match = re.match(r"\s*(fake\w+)\s+\S+\s*\(", line)
            if match:
                types[match.group(1)] = types.get(match.group(1), 0) + 1
    if sum(types.values()) != count:
        raise ReportError(f"{path}: {sum(types.values())} macro instances, the report gives {count}")
    return ", ".join(f"{types[name]} {name}" for name in sorted(types)) or "none"


def read_equivalence(path):
    lines = read_lines(path)
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one line")
    if lines[0] == "equivalence proved":
        return "proved"
    match = re.fullmatch(r"equivalence not proved, exit (\d+)", lines[0])
    if not match:
        raise ReportError(f"{path}: unparsed line {lines[0]!r}")
    return f"not proved ({match.group(1)})"


# -----------------------------------------------------------------------------
# One unit
# -----------------------------------------------------------------------------
def unit_row(build, unit):
    pnr = os.path.join(build, "pnr", unit)
    logs = os.path.join(pnr, "logs", PLATFORM, unit, "base")
    reports = os.path.join(pnr, "reports", PLATFORM, unit, "base")

    final_path = os.path.join(logs, "6_report.json")
    route_path = os.path.join(logs, "5_2_route.json")
    final = read_json(final_path)
    route = read_json(route_path)
    slack, nets = read_corners(os.path.join(reports, "6_corners.rpt"))

    row = {
        "unit": unit,
        "commit": read_commit(os.path.join(pnr, "commit.txt")),
        "syn_cells": int(read_summary(os.path.join(build, "syn", unit, "summary.txt"))["cells"]),
        "cells": int(metric(final, "finish__design__instance__count__stdcell", final_path)),
        "cell_area": float(metric(final, "finish__design__instance__area__stdcell", final_path)),
        "macros": int(metric(final, "finish__design__instance__count__macros", final_path)),
        "macro_area": float(metric(final, "finish__design__instance__area__macros", final_path)),
        "core_area": float(metric(final, "finish__design__core__area", final_path)),
        "drc": int(metric(route, "detailedroute__route__drc_errors", route_path)),
        "unrouted": nets[1],
        "equivalence": read_equivalence(os.path.join(pnr, "eq", "result.txt")),
        "layout_wall": read_wall(os.path.join(pnr, "time.txt")),
        "eq_wall": read_wall(os.path.join(pnr, "eq", "time.txt")),
    }
    row["macro_types"] = read_macro_types(
        os.path.join(pnr, "results", PLATFORM, unit, "base", "6_final.v"), row["macros"])
    misses = []
    for corner in CORNERS:
        for check in CHECKS:
            worst, total = slack[(corner, check)]
            row[f"{corner}_{check}"] = worst
            if worst < 0 or total < 0:
                misses.append(f"{check} slack {worst:+.1f} ps (total {total:+.1f} ps) at {corner}")
    if row["drc"]:
        misses.append(f"{row['drc']} router DRC violations")
    if row["unrouted"]:
        misses.append(f"{row['unrouted']} of {nets[0]} nets unrouted")
    if row["equivalence"] != "proved":
        misses.append(f"equivalence {row['equivalence']}")
    return row, misses


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def text(value):
    if isinstance(value, float):
        return f"{value:,.1f}"
    if isinstance(value, int):
        return f"{value:,}"
    return str(value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    rows = []
    problems = []
    for unit in args.units:
        try:
            row, misses = unit_row(args.build, unit)
        except (ReportError, ValueError) as error:
            problems.append(f"{unit}: {error}")
            continue
        rows.append(row)
        problems += [f"{unit}: {miss}" for miss in misses]

    cells = [[title for title, _ in COLUMNS]] + [[text(row[key]) for _, key in COLUMNS] for row in rows]
    widths = [max(len(line[index]) for line in cells) for index in range(len(COLUMNS))]
    for line in cells:
        print("  ".join(word.rjust(width) for word, width in zip(line, widths)))
    for row in rows:
        print(f"{row['unit']} macros: {row['macro_types']}")
    for problem in problems:
        print(f"FAIL {problem}")
    print(f"{len(rows)} of {len(args.units)} units read, {len(problems)} problems")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
