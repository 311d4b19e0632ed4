#!/usr/bin/env python3
"""Replace the old text of one mutant row with its new text: apply.py FILE LINE OLD NEW."""

import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
with open(path) as fh:
    lines = fh.read().split("\n")


def code(text):
    return text.split("//", 1)[0]


# A line moved by later edits is the line holding the old text nearest to the recorded one.
# No such line, or two at the same distance, stops the row.
matches = [n for n, text in enumerate(lines, 1) if old in code(text)]
if not matches:
    sys.exit(f"{path}: old text {old!r} is on no line (recorded at {line})")
distance = min(abs(n - line) for n in matches)
nearest = [n for n in matches if abs(n - line) == distance]
if len(nearest) != 1:
    sys.exit(f"{path}: old text {old!r} is on lines {nearest[0]} and {nearest[1]}, "
             f"both {distance} from the recorded line {line}")
target = nearest[0]

lines[target - 1] = lines[target - 1].replace(old, new, 1)
with open(path, "w") as fh:
    fh.write("\n".join(lines))
print(target)
