#!/usr/bin/env python3
# Mahina-LEC layout summary

import argparse
import glob
import os
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def find_one(run, kind, name):
    matches = glob.glob(os.path.join(run, kind, "asap7", "*", "*", name))
    if len(matches) != 1:
        raise ReportError(f"expected one {kind}/.../{name} under {run}, found {len(matches)}")
    return matches[0]


def parse_signoff(path):
    figures = {}
    slacks = {}
    with open(path) as stream:
        text = stream.read()
    if "end of report" not in text:
        raise ReportError(f"{path}: report is cut short")

    for line in text.splitlines():
        fields = line.split()
        if len(fields) < 2:
            continue
        if fields[0] in ("design", "cells", "macros", "area_um2", "utilization_percent",
                         "signal_nets", "unrouted_nets", "parasitics"):
            figures[fields[0]] = fields[1]
        elif fields[0] == "parameters":
            figures["parameters"] = line.split(None, 1)[1].strip("{}") or "default"
        elif fields[0] == "slack":
            match = re.match(r"slack (\w+) (setup|hold) (-?[\d.]+) endpoints (\d+) failing (\d+) "
                             r"worst_endpoint (\S+)", line)
            if not match:
                raise ReportError(f"{path}: unreadable slack line '{line}'")
            corner, check, worst, endpoints, failing, pin = match.groups()
            slacks[(corner, check)] = (float(worst), int(endpoints), int(failing), pin)

    missing = [key for key in ("design", "parameters", "cells", "macros", "area_um2",
                               "utilization_percent", "signal_nets", "unrouted_nets", "parasitics")
               if key not in figures]
    missing += [f"{corner} {check}" for corner in CORNERS for check in CHECKS
                if (corner, check) not in slacks]
    if missing:
        raise ReportError(f"{path}: no {', '.join(missing)}")
    return figures, slacks


def count_drc(report, log):
    with open(report) as stream:
        violations = sum(1 for line in stream if line.startswith("violation type:"))

    # Cross-check against the router's own last count
    with open(log) as stream:
        counts = re.findall(r"Number of violations = (\d+)", stream.read())
    if not counts:
        raise ReportError(f"{log}: no violation count from the detailed router")
    if int(counts[-1]) != violations:
        raise ReportError(f"{report} lists {violations} violations, {log} ends with {counts[-1]}")
    return violations


def summarize(run):
    signoff = find_one(run, "reports", "signoff.rpt")
    print(f"report: reading {signoff}")
    figures, slacks = parse_signoff(signoff)

    drc_report = find_one(run, "reports", "5_route_drc.rpt")
    route_log = find_one(run, "logs", "5_2_route.log")
    print(f"report: reading {drc_report} and {route_log}")
    figures["drc"] = count_drc(drc_report, route_log)
    return figures, slacks


def failures(figures, slacks):
    found = []
    if int(figures["unrouted_nets"]) != 0:
        found.append(f"{figures['unrouted_nets']} unrouted nets")
    if figures["drc"] != 0:
        found.append(f"{figures['drc']} DRC violations")
    if figures["parasitics"] != "spef":
        found.append("timed without extracted parasitics")
    for (corner, check), (worst, _, failing, pin) in sorted(slacks.items()):
        if failing:
            found.append(f"{failing} {check} endpoints fail at {corner}, worst {worst:.1f} ps at {pin}")
    return found


def size_name(parameters):
    if parameters == "default":
        return "shipped"
    words = parameters.split()
    names = {"NUM_CHANNELS": "channels", "MAX_TAPS": "taps", "SLOT_FIRST": "first slot",
             "SLOT_PITCH": "slot pitch"}
    return ", ".join(f"{value} {names.get(name, name)}" for name, value in zip(words[::2], words[1::2]))


def markdown_row(figures, slacks):
    nets = int(figures["signal_nets"])
    routed = nets - int(figures["unrouted_nets"])
    timing = [f"{slacks[(corner, check)][0]:+,.0f} ps" for corner in CORNERS for check in CHECKS]
    cells = [figures["design"], size_name(figures["parameters"]), f"{int(figures['cells']):,}",
             figures["macros"], f"{float(figures['area_um2']):,.0f} um2",
             f"{float(figures['utilization_percent']):.1f}%", *timing, f"{routed:,} of {nets:,}",
             f"{figures['drc']:,}"]
    return "| " + " | ".join(cells) + " |"


def main():
    parser = argparse.ArgumentParser(description="Summarize Mahina-LEC layout runs")
    parser.add_argument("runs", nargs="+", help="flow build folders, one per layout run")
    parser.add_argument("--markdown", action="store_true",
                        help="also print each run as a row of the layout table in the README")
    args = parser.parse_args()

    rows = []
    status = 0
    for run in args.runs:
        try:
            figures, slacks = summarize(run)
        except (OSError, ReportError) as error:
            print(f"report: FAIL: {error}")
            status = 1
            continue
        rows.append((figures, slacks, failures(figures, slacks)))

    # Print the unit table
    header = (f"{'unit':<9} {'parameters':<28} {'cells':>7} {'macros':>6} {'area um2':>10} "
              f"{'util %':>6} " + " ".join(f"{corner + ' ' + check:>10}" for corner in CORNERS
                                          for check in CHECKS)
              + f" {'nets':>7} {'unrouted':>8} {'drc':>5}")
    print()
    print(header)
    for figures, slacks, _ in rows:
        timing = " ".join(f"{slacks[(corner, check)][0]:>10.1f}" for corner in CORNERS
                          for check in CHECKS)
        print(f"{figures['design']:<9} {figures['parameters']:<28} {figures['cells']:>7} "
              f"{figures['macros']:>6} {float(figures['area_um2']):>10.1f} "
              f"{float(figures['utilization_percent']):>6.1f} {timing} "
              f"{figures['signal_nets']:>7} {figures['unrouted_nets']:>8} {figures['drc']:>5}")
    print()

    if args.markdown:
        for figures, slacks, _ in rows:
            print(markdown_row(figures, slacks))
        print()

    for figures, _, found in rows:
        for line in found:
            print(f"report: FAIL: {figures['design']}: {line}")
            status = status or 2
    if status == 0:
        print(f"report: passed, {len(rows)} layouts routed and clean with no negative slack")
    return status


if __name__ == "__main__":
    sys.exit(main())
