#!/usr/bin/env python3
"""Draw one-line RTL mutants and append them to the mutant table."""

import argparse
import re
import subprocess
import sys
from pathlib import Path

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    (" > ", " >= "),
    (" < ", " <= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (">>>", ">>"),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|enable|strobe|accept|credit|busy|pending|"
    r"restart|clear|mode|last|taken|done|parity|slot|phase|flag|write|we\b|en\b",
    re.IGNORECASE,
)

SKIP = re.compile(r"^\s*(//|`|module|endmodule|input|output|parameter|localparam|wire\b|reg\b|integer|genvar|end\b|begin\b|else\b)")


def mutate(text):
    code = text.split("//")[0]
    for old, new in OPERATORS:
        index = code.find(old)
        if index < 0:
            continue
        if old in (">=",) and code[index - 1:index] in ("<", ">"):
            continue
        if old == "!" and code[index:index + 2] == "!=":
            continue
        return old, new, text[:index] + new + text[index + len(old):]
    return None


def candidates(files):
    pools = {"control": [], "data": []}
    for path in files:
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            if SKIP.match(text) or not text.strip():
                continue
            if "assert" in text or "$" in text:
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            pools[kind].append(f"{path}:{number}")
    return pools


def shuffle(items, seed):
    source = subprocess.run(
        ["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True, check=True
    ).stdout
    seed_file = Path("/tmp/mh_mutant_seed")
    seed_file.write_bytes(source)
    result = subprocess.run(
        ["shuf", f"--random-source={seed_file}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--seed", default="mahina")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = Path(args.table)
    rows = table.read_text().splitlines() if table.exists() else []
    if not rows:
        rows = ["id\tunit\tfile\tline\tclass\ttest\told\tnew"]
    taken = {tuple(row.split("\t")[2:4]) for row in rows[1:]}
    next_id = len(rows)

    pools = candidates(args.files)
    control_count = (args.count + 1) // 2
    wanted = {"control": control_count, "data": args.count - control_count}

    # Draw each class with shuf and skip lines already in the table
    for kind in ("control", "data"):
        drawn = 0
        for place in shuffle(pools[kind], f"{args.seed}-{args.unit}-{kind}"):
            if drawn == wanted[kind]:
                break
            path, number = place.rsplit(":", 1)
            if (path, number) in taken:
                continue
            text = Path(path).read_text().splitlines()[int(number) - 1]
            _, _, mutated = mutate(text)
            rows.append(
                f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t{args.test}\t{text.strip()}\t{mutated.strip()}"
            )
            next_id += 1
            drawn += 1
        print(f"draw: {args.unit} {kind}: {drawn} of {wanted[kind]} from {len(pools[kind])} lines")

    table.write_text("\n".join(rows) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
