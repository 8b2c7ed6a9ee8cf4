#!/usr/bin/env python3
# ============================================================================
# apply.py : write one mutant into a copy of an RTL file
# ============================================================================
"""usage: apply.py FILE LINE OLD NEW

The drawn line is found at its number or, after edits above it, as the one
line of the file with the same text. Exit status 1 means the line is gone.
"""
import sys

path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
index = line - 1
if index >= len(lines) or lines[index].strip() != old:
    matches = [k for k, text in enumerate(lines) if text.strip() == old]
    if len(matches) != 1:
        sys.exit(1)
    index = matches[0]
indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
lines[index] = indent + new
open(path, "w").write("\n".join(lines))
