#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutation lines and pick their faults
# ============================================================================
"""Draws RTL lines with shuf and appends one mutant row per line.

Half of the rows come from control logic (conditions, handshakes, counters,
pointers and states) and half from data logic. Existing rows are kept, so a
later draw only adds rows. With --unit the draw is made once for each named
unit, from its own files only (rtl/*/NAME.v and rtl/*/NAME_*.v).
"""
import argparse
import pathlib
import re
import subprocess

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" + 1'b1", " - 1'b1"),
    (" - 1'b1", " + 1'b1"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1;", "1'b0;"),
    ("1'b0;", "1'b1;"),
    (" ^ ", " | "),
    (" & ", " | "),
    (" | ", " & "),
    ("~", ""),
    ("!", ""),
]

CONTROL_WORDS = re.compile(
    r"\bif\b|\?|==|!=|&&|\|\||valid|ready|credit|count|_ptr|state|pending|grant|"
    r"free|_reg\s*<=\s*1'b")
SKIP = re.compile(r"^\s*(//|`|input|output|parameter|localparam|module|endmodule|"
                  r"integer|genvar|\.|assert|cover)")

# A net declared with its assignment is logic, a bare declaration is not
DECLARATION = re.compile(r"^\s*(wire|reg)\s[^=]*$")


def normalized(text):
    return " ".join(text.split())


def in_unit(path, unit):
    return unit is None or path.stem == unit or path.stem.startswith(unit + "_")


def candidates(root, unit=None):
    rows = []
    for path in sorted(root.glob("rtl/*/*.v")):
        if not in_unit(path, unit):
            continue
        for number, text in enumerate(path.read_text().splitlines(), start=1):
            if SKIP.match(text) or DECLARATION.match(text) or "for (" in text:
                continue
            ops = [(old, new) for old, new in OPERATORS if old in text]
            if not ops:
                continue
            kind = "control" if CONTROL_WORDS.search(text) else "data"
            rows.append((str(path.relative_to(root)), number, text, kind))
    return rows


def shuf(lines, count, seed):
    work = pathlib.Path("build/mutants")
    work.mkdir(parents=True, exist_ok=True)
    pool_file = work / "candidates.txt"
    pool_file.write_text("\n".join(lines) + "\n")
    seed_file = work / "seed.bin"
    seed_file.write_bytes((seed * 4096).encode()[:65536])
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}", str(pool_file)],
                         capture_output=True, check=True, text=True).stdout
    return [line for line in out.splitlines() if line]


def test_for(path):
    unit = path.split("/")[1]
    if path.endswith("atq_flush.v"):
        return "unit_flush_smoke"
    return {
        "common": "unit_common",
        "ing": "unit_ing",
        "rsv": "unit_rsv_smoke",
        "dc": "unit_dc_smoke",
        "fabric": "unit_plane_smoke",
        "pmon": "unit_pmon_smoke",
        "rsq": "unit_rsq",
        "egress": "unit_egress_smoke",
        "csr": "top8_regs",
        "twin": "unit_twin_smoke",
    }.get(unit, "top8_smoke")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="antequera")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--unit", action="append",
                        help="draw COUNT rows from this unit alone (repeatable), e.g. atq_dc")
    args = parser.parse_args()

    root = pathlib.Path(".")
    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else [
        "# Deliberate test bugs (mutants). Each row is applied to a copy of the RTL by run.sh, "
        "never to the product.",
        "id\tfile\tline\tkind\told\tnew\ttest"]
    rows_in = [r for r in existing if r and not r.startswith("#")][1:]
    taken = {(r.split("\t")[1], r.split("\t")[2]) for r in rows_in}
    taken_text = {(r.split("\t")[1], normalized(r.split("\t")[4])) for r in rows_in}
    next_id = max((int(r.split("\t")[0][1:]) for r in rows_in), default=0) + 1

    # A unit's draw has a seed of its own, so that a later unit does not move
    # the lines drawn for an earlier one.
    rows = []
    for unit in args.unit or [None]:
        seed = args.seed if unit is None else f"{args.seed}-{unit}"
        pool = [r for r in candidates(root, unit)
                if (r[0], str(r[1])) not in taken and (r[0], normalized(r[2])) not in taken_text]
        keyed = {f"{r[0]}:{r[1]}": r for r in pool}
        half = args.count // 2
        picks = []
        for kind, count in (("control", half), ("data", args.count - half)):
            keys = [k for k, r in keyed.items() if r[3] == kind]
            if len(keys) < count:
                print(f"draw: {unit or 'rtl'} has {len(keys)} {kind} lines, {count} wanted")
                count = len(keys)
            if count:
                picks += shuf(keys, count, f"{seed}-{kind}")

        for key in picks:
            path, number, text, kind = keyed[key]
            old, new = next((o, n) for o, n in OPERATORS if o in text)
            mutated = text.replace(old, new, 1)
            rows.append("\t".join([f"M{next_id:02d}", path, str(number), kind, text.strip(),
                                   mutated.strip(), test_for(path)]))
            next_id += 1
    table.write_text("\n".join(existing + rows) + "\n")
    print(f"{len(rows)} rows added to {table}")


if __name__ == "__main__":
    main()
