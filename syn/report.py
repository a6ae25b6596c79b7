#!/usr/bin/env python3
# Mahina-LEC synthesis summary

import argparse
import glob
import os
import re
import sys

UNITS = ["mh_frame", "mh_mem", "mh_filt", "mh_norm", "mh_dtd", "mh_tone", "mh_nlp", "mh_regs"]
TOP = "mh_lec"
MACROS = ("fakeram7_2048x39", "fakeram_256x64")


class ReportError(Exception):
    pass


def find_report(build, name):
    matches = glob.glob(os.path.join(build, "reports", "*", TOP, "*", name))
    if len(matches) != 1:
        raise ReportError(f"expected one {name} under {build}/reports, found {len(matches)}")
    return matches[0]


def parse_stat(path):
    modules = {}
    current = None
    in_submodules = False
    total = None
    in_hierarchy = False

    with open(path) as stream:
        for line in stream:
            header = re.match(r"^=== (.+) ===$", line.strip())
            if header:
                name = header.group(1)
                in_hierarchy = name == "design hierarchy"
                current = None if in_hierarchy else {"cells": None, "macros": 0, "children": {}}
                if current is not None:
                    modules[name] = current
                in_submodules = False
                continue

            fields = line.split()
            if len(fields) < 3 or not fields[0].isdigit():
                continue
            count = int(fields[0])

            # Take the total from the hierarchy summary
            if in_hierarchy:
                if fields[-1] == "cells":
                    total = count
                continue
            if current is None:
                continue

            if fields[-1] == "cells":
                current["cells"] = count
            elif fields[-1] == "submodules":
                in_submodules = True
            elif in_submodules and fields[1] == "-":
                current["children"][fields[-1]] = count
            elif fields[-1] in MACROS:
                current["macros"] += count

    if TOP not in modules:
        raise ReportError(f"{path}: no section for {TOP}")
    # Yosys leaves out the cell line of a module whose cells are all in submodules
    for name, module in modules.items():
        if module["cells"] is None and module["children"]:
            module["cells"] = 0
        if module["cells"] is None:
            raise ReportError(f"{path}: no cell count for {name}")
    if total is None:
        raise ReportError(f"{path}: no design hierarchy total")
    return modules, total


def fold(modules, name, seen=()):
    if name not in modules:
        raise ReportError(f"synth_stat.txt: submodule {name} has no section")
    if name in seen:
        raise ReportError(f"synth_stat.txt: {name} contains itself")
    module = modules[name]
    cells = module["cells"] - module["macros"]
    macros = module["macros"]
    for child, count in module["children"].items():
        child_cells, child_macros = fold(modules, child, seen + (name,))
        cells += count * child_cells
        macros += count * child_macros
    return cells, macros


def unit_cells(modules, total):
    top = modules[TOP]
    units = {unit: [0, 0] for unit in UNITS}
    top_cells = top["cells"] - top["macros"]
    top_macros = top["macros"]

    # Fold every child of the top into its unit
    bases = {child.split("$", 1)[0] for child in top["children"]}
    missing = [unit for unit in UNITS if unit not in bases]
    if missing:
        raise ReportError(f"synth_stat.txt: no module for {' '.join(missing)} under {TOP}")

    for child, count in top["children"].items():
        base = child.split("$", 1)[0]
        cells, macros = fold(modules, child)
        if base in units:
            units[base][0] += count * cells
            units[base][1] += count * macros
        else:
            top_cells += count * cells
            top_macros += count * macros

    # Check the fold against the flow's own total
    folded = top_cells + top_macros + sum(cells + macros for cells, macros in units.values())
    if folded != total:
        raise ReportError(f"synth_stat.txt: units add up to {folded} cells, hierarchy total is {total}")
    return units, top_cells, top_macros


def parse_timing(path):
    with open(path) as stream:
        text = stream.read()

    corner = re.search(r"corner (\w+), times in ps", text)
    table = re.search(r"^unit\s+endpoints.*?\n(.*?)^end of unit table", text, re.S | re.M)
    if not corner or not table:
        raise ReportError(f"{path}: no unit table")

    rows = {}
    for line in table.group(1).splitlines():
        fields = line.split()
        if len(fields) < 6:
            raise ReportError(f"{path}: unreadable row '{line}'")
        try:
            rows[fields[0]] = {
                "endpoints": int(fields[1]),
                "failing": int(fields[2]),
                "worst": float(fields[3]),
                "tns": float(fields[4]),
                "internal": None if fields[5] == "-" else float(fields[5]),
            }
        except ValueError:
            raise ReportError(f"{path}: unreadable row '{line}'")

    # Read start, end and slack of the worst paths
    sections = re.search(r"^Ten worst endpoints\n(.*?)^Ten worst registers\n(.*?)^Constraint check\n(.*)",
                         text, re.S | re.M)
    if not sections:
        raise ReportError(f"{path}: no worst endpoints, worst registers or constraint check")
    paths = []
    for section in sections.group(1, 2):
        found = re.findall(r"^Startpoint: (\S+).*?^Endpoint: (\S+).*?^\s*(-?[\d.]+)\s+slack",
                           section, re.S | re.M)
        if not found:
            raise ReportError(f"{path}: a list of worst paths is empty")
        paths.append(found)
    checks = [line.strip() for line in sections.group(3).splitlines() if line.strip()]
    return corner.group(1), rows, paths, checks


def timing_columns(row):
    internal = "-" if row["internal"] is None else f"{row['internal']:.1f}"
    return (f"{row['endpoints']:>10} {row['failing']:>8} {row['worst']:>9.1f} "
            f"{row['tns']:>10.1f} {internal:>12}")


def main():
    parser = argparse.ArgumentParser(description="Summarize synthesis and timing of mh_lec")
    parser.add_argument("build", help="flow build folder")
    args = parser.parse_args()

    try:
        stat_path = find_report(args.build, "synth_stat.txt")
        print(f"report: reading {stat_path}")
        modules, total = parse_stat(stat_path)
        units, top_cells, top_macros = unit_cells(modules, total)

        timing_path = find_report(args.build, "synth_unit_timing.rpt")
        print(f"report: reading {timing_path}")
        corner, rows, paths, checks = parse_timing(timing_path)
        instances = {unit: "u_" + unit[3:] for unit in UNITS}
        missing = [instances[unit] for unit in UNITS if instances[unit] not in rows]
        if missing:
            raise ReportError(f"{timing_path}: no timing for {' '.join(missing)}")
    except (OSError, ReportError) as error:
        print(f"report: FAIL: {error}")
        return 1

    # Print the unit table
    print()
    print(f"{'unit':<10} {'cells':>8} {'macros':>7} {'endpoints':>10} {'failing':>8} "
          f"{'worst ps':>9} {'tns ps':>10} {'internal ps':>12}")
    for unit in UNITS:
        cells, macros = units[unit]
        print(f"{unit:<10} {cells:>8} {macros:>7} {timing_columns(rows[instances[unit]])}")
    print(f"{'top':<10} {top_cells:>8} {top_macros:>7}")
    if "ports" in rows:
        print(f"{'ports':<10} {'':>8} {'':>7} {timing_columns(rows['ports'])}")
    std_cells = top_cells + sum(cells for cells, _ in units.values())
    macros = top_macros + sum(count for _, count in units.values())
    print(f"{'total':<10} {std_cells:>8} {macros:>7}")

    # Print the worst paths and the constraint check
    titles = ["Worst endpoints", "Worst registers, one path from a flop or macro each"]
    for title, found in zip(titles, paths):
        print(f"\n{title} at corner {corner}")
        for start, end, slack in found:
            print(f"{float(slack):>9.1f}  {start} -> {end}")
    print("\nConstraint check")
    for line in checks or ["no warnings"]:
        print(f"  {line}")

    failing = sum(row["failing"] for row in rows.values())
    print()
    if failing:
        print(f"report: FAIL: {failing} endpoints with negative setup slack at corner {corner}")
        return 2
    print(f"report: passed, no negative setup slack at corner {corner}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
