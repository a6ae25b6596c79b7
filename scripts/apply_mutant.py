#!/usr/bin/env python3
"""Replace one RTL line with its mutant, failing if the line has changed."""

import sys

path, number, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
if number > len(lines) or lines[number - 1].strip() != old:
    sys.exit(1)
text = lines[number - 1]
lines[number - 1] = text[: len(text) - len(text.lstrip())] + new
open(path, "w").write("\n".join(lines))
