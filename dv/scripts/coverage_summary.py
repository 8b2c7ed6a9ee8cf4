#!/usr/bin/env python3
# ============================================================================
# coverage_summary.py : line and branch coverage per RTL unit
# ============================================================================
"""usage: coverage_summary.py [options] DATA...

Every data file of the run is read and its points are merged by source
position, so that a line or branch counts as hit when any instance, loop
iteration or test reached it. A unit is a folder under rtl/.
"""
import argparse
import collections
import re
import sys

# ----------------------------------------------------------------------------
# Data files
# ----------------------------------------------------------------------------
# A point is written as C '<key>' <count>, its key as fields separated by
# \001, each name from its value by \002.
POINT = re.compile(r"^C '(.*)' (\d+)$")


def points(path):
    for text in open(path, encoding="utf-8", errors="replace"):
        match = POINT.match(text.rstrip("\n"))
        if not match:
            continue
        fields = {}
        for field in match.group(1).split("\001"):
            if "\002" in field:
                name, value = field.split("\002", 1)
                fields[name] = value
        yield fields, int(match.group(2))


def rtl_path(name):
    match = re.search(r"(?:^|/)(rtl/[^/]+/[^/]+)$", name)
    return match.group(1) if match else None


def span(fields):
    """Lines of a point, from its S field such as 26,28-33"""
    if "S" not in fields:
        return [int(fields.get("l", "0"))]
    numbers = []
    for part in fields["S"].split(","):
        bounds = part.split("-")
        numbers += range(int(bounds[0]), int(bounds[-1]) + 1)
    return numbers


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def exclusions(path):
    """Line ranges of the listed functions, by file"""
    ranges = collections.defaultdict(list)
    errors = []
    for text in open(path):
        if text.startswith("#") or not text.strip():
            continue
        fields = text.rstrip("\n").split("\t")
        if len(fields) < 3 or not fields[2].strip():
            errors.append(f"coverage: exclusion without a reason: {text.strip()}")
            continue
        file, function = fields[0], fields[1]
        first = last = None
        for number, line in enumerate(open(file), start=1):
            words = re.findall(r"\w+", line)
            if first is None and words[:1] == ["function"] and function in words:
                first = number
            elif first is not None and words[:1] == ["endfunction"]:
                last = number
                break
        if first is None or last is None:
            errors.append(f"coverage: function {function} not found in {file}")
            continue
        ranges[file].append((first, last))
    return ranges, errors


def excluded(ranges, file, line):
    return any(first <= line <= last for first, last in ranges.get(file, ()))


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--limit", type=float, default=90.0)
    parser.add_argument("--exclude", default="dv/coverage_exclude.txt")
    parser.add_argument("--results", help="verdict lines are appended here")
    parser.add_argument("--uncovered", help="uncovered lines and branches are written here")
    parser.add_argument("data", nargs="+")
    args = parser.parse_args()

    ranges, errors = exclusions(args.exclude)
    line_count = collections.defaultdict(int)
    branch_count = collections.defaultdict(int)
    cover_count = collections.defaultdict(int)
    dropped_lines = set()
    dropped_branches = set()

    # Merge by position
    for path in args.data:
        for fields, count in points(path):
            page = fields.get("page", "")
            if page.startswith("v_user"):
                cover_count[fields.get("o", "")] += count
                continue
            file = rtl_path(fields.get("f", ""))
            if file is None:
                continue
            line = int(fields.get("l", "0"))
            key = (file, line, fields.get("n", ""), fields.get("o", ""))
            if excluded(ranges, file, line):
                dropped_branches.add(key)
                dropped_lines.update((file, number) for number in span(fields))
                continue
            branch_count[key] += count
            for number in span(fields):
                if excluded(ranges, file, number):
                    dropped_lines.add((file, number))
                else:
                    line_count[(file, number)] = max(line_count[(file, number)], count)

    # Totals per unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in line_count.items():
        units[file.split("/")[1]][0] += 1
        units[file.split("/")[1]][1] += count > 0
    for (file, *_), count in branch_count.items():
        units[file.split("/")[1]][2] += 1
        units[file.split("/")[1]][3] += count > 0

    if not units:
        errors.append("coverage: no RTL point in the data")

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    verdicts = []
    print(f"{'unit':<8} {'lines':>20} {'branches':>20}")
    totals = [0, 0, 0, 0]
    for unit in sorted(units):
        lines, lines_hit, branches, branches_hit = units[unit]
        totals = [a + b for a, b in zip(totals, units[unit])]
        line_pct = percent(lines_hit, lines)
        branch_pct = percent(branches_hit, branches)
        print(f"{unit:<8} {lines_hit:6d}/{lines:<6d} {line_pct:5.1f}% "
              f"{branches_hit:6d}/{branches:<6d} {branch_pct:5.1f}%")
        verdicts.append((f"coverage/{unit}", line_pct >= args.limit and branch_pct >= args.limit))
    print(f"{'total':<8} {totals[1]:6d}/{totals[0]:<6d} {percent(totals[1], totals[0]):5.1f}% "
          f"{totals[3]:6d}/{totals[2]:<6d} {percent(totals[3], totals[2]):5.1f}%")
    print(f"coverage: {len(dropped_lines)} lines and {len(dropped_branches)} branches excluded "
          f"in listed functions")

    # Cover points of the test plan, summed over instances by name
    missed = sorted(name for name, count in cover_count.items() if count == 0)
    print(f"cover points {len(cover_count) - len(missed)}/{len(cover_count)}")
    if missed:
        print("cover points never hit: " + " ".join(missed))
    if not cover_count:
        print("coverage: no cover points in the data")
    verdicts.append(("coverage/cover_points", bool(cover_count) and not missed))

    if args.uncovered:
        with open(args.uncovered, "w") as out:
            for (file, number), count in sorted(line_count.items()):
                if count == 0:
                    out.write(f"line\t{file}:{number}\n")
            for (file, line, column, kind), count in sorted(branch_count.items()):
                if count == 0:
                    out.write(f"branch\t{file}:{line}:{column}\t{kind}\n")

    for error in errors:
        print(error)
    if errors:
        verdicts.append(("coverage/data", False))

    failed = False
    lines_out = []
    for name, good in verdicts:
        verdict = "PASS" if good else "FAIL"
        failed |= verdict == "FAIL"
        lines_out.append(f"{verdict} {name}")
        if verdict != "PASS":
            reason = {"coverage/cover_points": "a cover point missed or none read",
                      "coverage/data": "data unreadable"}.get(name, f"below {args.limit:g} percent")
            print(f"{verdict} {name} ({reason})")
    if args.results:
        with open(args.results, "a") as out:
            out.write("".join(text + "\n" for text in lines_out))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
