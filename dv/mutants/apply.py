#!/usr/bin/env python3
"""Replace the old text of one mutant row with its new text: apply.py FILE LINE OLD NEW."""

import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as fh:
    lines = fh.read().split("\n")

# A line moved by later edits is still found when its old text is on exactly one line.
if line <= len(lines) and old in lines[line - 1]:
    target = line
else:
    matches = [n for n, text in enumerate(lines, 1) if old in text.split("//", 1)[0]]
    if len(matches) != 1:
        sys.exit(1)
    target = matches[0]

lines[target - 1] = lines[target - 1].replace(old, new, 1)
with open(path, "w") as fh:
    fh.write("\n".join(lines))
print(target)
