#!/usr/bin/env python3
# ============================================================================
# apply.py : write one mutant into a copy of an RTL file
# ============================================================================
"""usage: apply.py FILE LINE OLD NEW

The drawn text is compared with whitespace ignored, so a row still applies
after the file is reformatted or lines above it change. It is taken at its
line number, else as the one line of the file with that text, else as the
one place where the text runs on within a line or over several lines. Where
the text is found more than once, the place nearest the line number is
taken. Exit status 1 means the text is gone.
"""
import re
import sys


def squeezed(text):
    return re.sub(r"\s+", "", text)


def main():
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    source = open(path).read()
    lines = source.split("\n")
    key = squeezed(old)
    if not key:
        sys.exit(1)

    # Whole lines
    index = line - 1
    if not (0 <= index < len(lines) and squeezed(lines[index]) == key):
        matches = [k for k, text in enumerate(lines) if squeezed(text) == key]
        index = min(matches, key=lambda k: abs(k - (line - 1))) if matches else None
    if index is not None:
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + new.strip()
        open(path, "w").write("\n".join(lines))
        return

    # Part of a line, or a statement wrapped over several lines. The match
    # must start and end on a token boundary.
    pattern = r"\s*".join(re.escape(c) for c in key)
    pattern = r"(?<![\w$'`])" + pattern + r"(?![\w$])"
    spans = [m.span() for m in re.finditer(pattern, source)]
    if not spans:
        sys.exit(1)
    start, end = min(spans, key=lambda s: abs(source.count("\n", 0, s[0]) - (line - 1)))
    open(path, "w").write(source[:start] + new.strip() + source[end:])


if __name__ == "__main__":
    main()
