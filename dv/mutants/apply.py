#!/usr/bin/env python3
"""Replace the old text of one mutant row with its new text: apply.py FILE LINE OLD NEW."""

import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as fh:
    lines = fh.read().split("\n")
if line > len(lines) or old not in lines[line - 1]:
    sys.exit(1)
lines[line - 1] = lines[line - 1].replace(old, new, 1)
with open(path, "w") as fh:
    fh.write("\n".join(lines))
