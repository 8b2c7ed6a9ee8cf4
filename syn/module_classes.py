#!/usr/bin/env python3
# ============================================================================
# module_classes.py : content classes of the modules of an RTLIL file
# ============================================================================
"""Print one line per module: its name and a digest of its content.

Two modules get the same digest when their texts are equal once source
attributes are dropped, automatic object numbers are counted from one in
order of appearance, and every submodule type is replaced by its own digest.
"""

import hashlib
import re
import sys

CELL = re.compile(r"^(\s*cell )(\S+)( .*)$")
NUMBER = re.compile(r"\$[0-9]+")


def read_modules(path):
    modules = {}
    name = None
    body = []
    with open(path, encoding="utf-8", errors="surrogateescape") as file:
        for line in file:
            if name is None:
                if line.startswith("module "):
                    name = line.split()[1]
                    body = []
                continue
            if line.startswith("end") and line.rstrip() == "end":
                modules[name] = body
                name = None
                continue
            if line.lstrip().startswith("attribute \\src "):
                continue
            body.append(line)
    return modules


def main():
    modules = read_modules(sys.argv[1])
    digests = {}

    # Submodules first, so that a parent sees the digest of every child
    def digest(name):
        if name in digests:
            return digests[name]
        lines = []
        for line in modules[name]:
            match = CELL.match(line)
            if match and match.group(2) in modules:
                line = match.group(1) + "<" + digest(match.group(2)) + ">" + match.group(3) + "\n"
            lines.append(line)
        text = "".join(lines)

        numbers = {}

        def renumber(match):
            return numbers.setdefault(match.group(0), "$#%d" % (len(numbers) + 1))

        text = NUMBER.sub(renumber, text)
        digests[name] = hashlib.sha1(text.encode("utf-8", "surrogateescape")).hexdigest()
        return digests[name]

    sys.setrecursionlimit(10000)
    for name in modules:
        print(name, digest(name))


if __name__ == "__main__":
    main()
