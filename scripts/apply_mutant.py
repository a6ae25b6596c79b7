#!/usr/bin/env python3
"""Replace one RTL line with its mutant, following the line if it has moved."""

import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")

# Find the drawn line, at its number or at the one place it moved to
if number <= len(lines) and lines[number - 1].strip() == old:
    index = number - 1
else:
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(1)
    index = matches[0]

text = lines[index]
lines[index] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
