#!/usr/bin/env python3
# ============================================================================
# netlist_units.py : unit modules and top level of a kept-module netlist
# ============================================================================
"""Read a Yosys netlist with kept modules.

units <netlist> <top>        print each module instantiated by the top level,
                             the cell name of its timing model and its
                             number of cells, largest first
top <netlist> <top> <output> [<name>]
                             write the top-level module alone, with every
                             unit type replaced by its model cell name, and
                             the module renamed if a name is given
module <netlist> <module> <output> <name>
                             write a module and its submodules, with the
                             module renamed, because OpenSTA does not link a
                             top module by an escaped name
"""

import re
import sys

MODULE = re.compile(r"^module (\S+?)\s*\(")
INSTANCE = re.compile(r"^  (\\\S+|[A-Za-z_]\w*) +(\\\S+ |[A-Za-z_]\w*) *\($")


def model_name(module):
    return re.sub(r"[^A-Za-z0-9_]", "_", module.lstrip("\\")).strip("_")


def read(path, top, texts=None):
    modules = {}
    top_lines = []
    name = None
    with open(path, encoding="utf-8") as file:
        for line in file:
            match = MODULE.match(line)
            if match:
                name = match.group(1).lstrip("\\")
                modules[name] = []
                if texts is not None:
                    texts[name] = []
            match = INSTANCE.match(line)
            if match and name is not None:
                modules[name].append(match.group(1).lstrip("\\"))
            if name == top:
                top_lines.append(line)
            if texts is not None and name is not None:
                texts[name].append(line)
            if line.startswith("endmodule"):
                name = None
    return modules, top_lines


def write_module(path, module, output, new_name):
    texts = {}
    modules, lines = read(path, module, texts)
    if not lines:
        sys.exit("netlist_units: no module %s in %s" % (module, path))
    lines[0] = "module " + new_name + lines[0][MODULE.match(lines[0]).end(1):]

    # Submodules once each, below the renamed module
    order = []
    pending = [module]
    while pending:
        name = pending.pop()
        for child in modules[name]:
            if child in modules and child not in order:
                order.append(child)
                pending.append(child)
    with open(output, "w", encoding="utf-8") as file:
        file.writelines(lines)
        for child in order:
            file.writelines(texts[child])


def cell_count(modules, name, counts):
    if name not in counts:
        counts[name] = sum(
            cell_count(modules, child, counts) if child in modules else 1
            for child in modules[name])
    return counts[name]


def main():
    mode, path, top = sys.argv[1:4]
    if mode == "module":
        write_module(path, top, sys.argv[4], sys.argv[5])
        return
    modules, top_lines = read(path, top)
    if not top_lines:
        sys.exit("netlist_units: no module %s in %s" % (top, path))

    # Instances of kept modules in the top level, in order of appearance
    units = []
    lines = []
    for line in top_lines:
        match = INSTANCE.match(line)
        if match and match.group(1).lstrip("\\") in modules:
            module = match.group(1).lstrip("\\")
            if module not in units:
                units.append(module)
            line = "  " + model_name(module) + line[len(match.group(1)) + 2:]
        lines.append(line)

    if mode == "units":
        counts = {}
        units.sort(key=lambda module: -cell_count(modules, module, counts))
        for module in units:
            print(module, model_name(module), counts[module])
    elif mode == "top":
        if len(sys.argv) > 5:
            lines[0] = "module " + sys.argv[5] + lines[0][MODULE.match(lines[0]).end(1):]
        with open(sys.argv[4], "w", encoding="utf-8") as file:
            file.writelines(lines)
    else:
        sys.exit("netlist_units: unknown mode " + mode)


if __name__ == "__main__":
    main()
