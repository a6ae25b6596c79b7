#!/usr/bin/env python3
# RTL coverage report
import argparse
import collections
import os
import re
import subprocess
import sys

KINDS = ("line", "branch")


def read_points(path, prefix, suffix):
    points = {}
    with open(path, encoding="utf-8", errors="replace") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            name = fields.get("f", "")
            if not (name.startswith(prefix) and name.endswith(suffix)):
                continue

            # Fold every parameter set and instance onto its source point
            point = (name, int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
            points[point] = points.get(point, 0) + int(count)
    return points


def read_cover_hits(path, source):
    hits = collections.Counter()
    with open(path, encoding="utf-8", errors="replace") as data:
        for row in data:
            if not row.startswith("C '"):
                continue
            key, count = row[3:].rstrip().rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
            if fields.get("t") == "user" and fields.get("f") == source:
                hits[fields.get("o", "")] += int(count)
    return hits


def cover_names(source):
    with open(source, encoding="utf-8") as text:
        return re.findall(r"^\s*(\w+)\s*:\s*\n\s*cover property", text.read(), re.MULTILINE)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cell(hit, total):
    return f"{percent(hit, total):5.1f}% {hit:4}/{total:<4}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--prefix", default="rtl/")
    parser.add_argument("--suffix", default=".v")
    parser.add_argument("--merged", required=True)
    parser.add_argument("--annotate")
    parser.add_argument("--cover-points", help="checker file whose cover properties must all be hit")
    parser.add_argument("--known-unhit", default="", help="cover points listed as not yet hit")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    # Merge the runs, noting any that left no data
    found = [path for path in args.data if os.path.exists(path)]
    for path in args.data:
        if path not in found:
            print(f"coverage: no data from {path}")
    if not found:
        print("coverage: FAILED, no coverage data")
        return 1
    print(f"coverage: merging {len(found)} runs into {args.merged}")
    subprocess.run(["verilator_coverage", "--write", args.merged, *found], check=True)
    if args.annotate:
        print(f"coverage: annotating sources into {args.annotate}")
        subprocess.run(["verilator_coverage", "--annotate", args.annotate, "--annotate-min", "1",
                        args.merged], check=True, stdout=subprocess.DEVNULL)

    # Count points per file and kind
    points = read_points(args.merged, args.prefix, args.suffix)
    counts = collections.defaultdict(lambda: [0, 0])
    for (name, _, _, kind, _), count in points.items():
        counts[(name, kind)][1] += 1
        counts[(name, kind)][0] += count > 0
    names = sorted({name for name, _ in counts})
    if not names:
        print(f"coverage: FAILED, no points under {args.prefix}")
        return 1

    # Print the table
    totals = {kind: [0, 0] for kind in KINDS}
    print(f"{'file':28} {'line':>16} {'branch':>16}")
    for name in names:
        for kind in KINDS:
            totals[kind][0] += counts[(name, kind)][0]
            totals[kind][1] += counts[(name, kind)][1]
        print(f"{name:28} {cell(*counts[(name, 'line')]):>16} {cell(*counts[(name, 'branch')]):>16}")
    print(f"{'total':28} {cell(*totals['line']):>16} {cell(*totals['branch']):>16}")

    # List the points that no run reached
    for (name, line, column, kind, arm), count in sorted(points.items()):
        if count == 0:
            print(f"uncovered: {name}:{line}:{column} {kind} {arm}")

    # Check the cover points, folded over every parameter set
    missed = []
    if args.cover_points:
        names = cover_names(args.cover_points)
        hits = read_cover_hits(args.merged, args.cover_points)
        for name in names:
            print(f"cover: {name:40} {hits.get(name, 0)}")
        known = set(args.known_unhit.split())
        missed = [name for name in names if hits.get(name, 0) == 0 and name not in known]
        for name in missed:
            print(f"cover: MISSED {name}")

        # Keep the list of known misses current
        for name in sorted(known):
            if name not in names:
                print(f"cover: MISSED {name} is listed as known but is not a cover point")
                missed.append(name)
            elif hits.get(name, 0) == 0:
                print(f"cover: known miss {name}")
            else:
                print(f"cover: note {name} is listed as known but was hit, so it can leave the list")
        unhit = [name for name in names if hits.get(name, 0) == 0]
        print(f"cover: {len(names) - len(unhit)} of {len(names)} cover points hit")
        if not names:
            print(f"coverage: FAILED, no cover points in {args.cover_points}")
            missed = ["(none found)"]

    # Check the targets
    status = 0
    short = [kind for kind in KINDS if percent(*totals[kind]) < args.target]
    if short:
        print(f"coverage: FAILED, {' and '.join(short)} below {args.target:g}%")
        status = 1
    if missed:
        print(f"coverage: FAILED, {len(missed)} cover points missed or listed wrongly")
        status = 1
    if status == 0:
        print(f"coverage: passed, line and branch at or above {args.target:g}% and every cover point hit"
              + (f" except the {len(known)} known misses" if known else ""))
    return status


if __name__ == "__main__":
    sys.exit(main())
