#!/usr/bin/env python3
"""Merge the runs' coverage data and report RTL line and branch coverage and cover points."""

import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
COVER_SOURCES = ["dv/checkers/*.sv", "dv/tb/*.sv", "dv/unit/*/*.sv"]


def merge(build, verilator_coverage):
    inputs = sorted(glob.glob(os.path.join(build, "runs", "*", "coverage.dat")))
    if not inputs:
        sys.exit(f"no coverage data under {build}/runs")

    # A run that timed out or crashed leaves no data, so name it
    for folder in sorted(glob.glob(os.path.join(build, "runs", "*"))):
        if not os.path.exists(os.path.join(folder, "coverage.dat")):
            print(f"no coverage data from run {os.path.basename(folder)}")
    # The merge passes over a line it cannot read, so each input is read here first
    for path in inputs:
        collections.deque(read_points(path), maxlen=0)

    merged = os.path.join(build, "merged.dat")
    command = [verilator_coverage, "--write", merged] + inputs
    if subprocess.call(command) != 0:
        sys.exit("coverage merge failed")
    return merged, len(inputs)


def read_points(path):
    """Yield the fields and count of every coverage point in a Verilator data file."""
    record = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            match = record.match(text)
            if not match:
                sys.exit(f"{path}:{number}: unreadable coverage record")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            yield fields, int(match.group(2))


def line_span(fields):
    """Source lines a point stands for, from its S field (such as 42-45 or 7,9-10)."""
    span = fields.get("S", fields.get("l", ""))
    lines = set()
    for part in span.split(","):
        if "-" in part:
            first, last = part.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif part.strip():
            lines.add(int(part))
    return lines


def read_exclusions(path):
    rules = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            kind = fields[0]
            wanted = {"file": 3, "line": 4, "function": 4, "cover": 4}
            if kind not in wanted or len(fields) != wanted[kind] or not fields[-1]:
                sys.exit(f"{path}:{number}: expected 'file | FILE | REASON', "
                         "'line | FILE | SOURCE TEXT | REASON', 'function | FILE | NAME | REASON' "
                         "or 'cover | FILE | LABEL | REASON'")
            rules.append({"kind": kind, "file": fields[1], "key": fields[2] if kind != "file" else None,
                          "reason": fields[-1], "where": f"{path}:{number}", "used": 0})
    return rules


def source_lines(path, cache={}):
    """Stripped text of a source file. The data names files relative to the top of the
    tree, so the report must run from there or no line rule could match."""
    if path not in cache:
        try:
            with open(path, errors="replace") as handle:
                cache[path] = [text.strip() for text in handle]
        except OSError as error:
            sys.exit(f"cannot read {path} named in the coverage data: {error}")
    return cache[path]


def excluded_point(rules, path, line):
    for rule in rules:
        if not fnmatch.fnmatchcase(path, rule["file"]):
            continue
        if rule["kind"] == "file":
            rule["used"] += 1
            return True
        if rule["kind"] == "line":
            text = source_lines(path)
            if 0 < line <= len(text) and text[line - 1] == rule["key"]:
                rule["used"] += 1
                return True
        if rule["kind"] == "function":
            first, last = function_span(path, rule["key"])
            if first <= line <= last:
                rule["used"] += 1
                return True
    return False


def function_span(path, name):
    """First and last line of a function's declaration, or (0, -1) if it is not found."""
    header = re.compile(r"^function\b.*\b" + re.escape(name) + r"\s*[;(]")
    text = source_lines(path)
    for index, line in enumerate(text):
        if header.match(line):
            for end in range(index + 1, len(text)):
                if text[end].startswith("endfunction"):
                    return index + 1, end + 1
    return 0, -1


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def cover_statements():
    """Every labelled concurrent cover in the checkers and testbenches, as (file, label, line)."""
    statement = re.compile(r"(\w+)\s*:\s*cover\s+property\b")
    found = []
    for pattern in COVER_SOURCES:
        for path in sorted(glob.glob(pattern)):
            text = open(path, errors="replace").read()
            for match in statement.finditer(text):
                line = text.count("\n", 0, match.start(1)) + 1
                found.append((path, match.group(1), line))
    return found


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/coverage")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    options = parser.parse_args()

    rules = read_exclusions(options.exclusions)
    merged, runs = merge(options.build, options.verilator_coverage)

    # Points of every instance fold onto their source. A line is hit when any
    # line or branch point that spans it was hit in any instance, and a branch
    # when it was taken in any instance.
    line_hits = collections.defaultdict(int)
    branch_hits = collections.defaultdict(int)
    cover_hits = collections.defaultdict(int)
    excluded = 0
    for fields, count in read_points(merged):
        path = fields.get("f", "")
        kind = fields.get("t", "")
        if kind == "user":
            cover_hits[(path, fields.get("o", ""))] += count
            continue
        if not path.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        start = int(fields.get("l", "0"))
        if excluded_point(rules, path, start):
            excluded += 1
            continue
        for line in line_span(fields):
            line_hits[(path, line)] += count
        if kind == "branch":
            branch_hits[(path, start, fields.get("n", ""), fields.get("o", ""))] += count

    # Per unit and total
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (path, _), count in line_hits.items():
        units[unit_of(path)][1] += 1
        units[unit_of(path)][0] += count > 0
    for (path, _, _, _), count in branch_hits.items():
        units[unit_of(path)][3] += 1
        units[unit_of(path)][2] += count > 0
    total = [sum(unit[index] for unit in units.values()) for index in range(4)]

    print(f"Coverage of rtl/ from {runs} runs, target {TARGET:.0f}% of lines and of branches")
    print()
    print(f"{'unit':10} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    for name in sorted(units):
        line_hit, line_total, branch_hit, branch_total = units[name]
        low = percent(line_hit, line_total) < TARGET or percent(branch_hit, branch_total) < TARGET
        print(f"{name:10} {line_hit:>7}/{line_total:<7} {percent(line_hit, line_total):6.1f}% "
              f"{branch_hit:>7}/{branch_total:<7} {percent(branch_hit, branch_total):6.1f}%"
              f"{'  below target' if low else ''}")
    print(f"{'total':10} {total[0]:>7}/{total[1]:<7} {percent(total[0], total[1]):6.1f}% "
          f"{total[2]:>7}/{total[3]:<7} {percent(total[2], total[3]):6.1f}%")
    print(f"{excluded} instance points excluded by {len(rules)} rules")

    # Every line and branch not reached, for the designers
    details = os.path.join(options.build, "uncovered.txt")
    with open(details, "w") as handle:
        for (path, line), count in sorted(line_hits.items()):
            if not count:
                text = source_lines(path)
                handle.write(f"line   {path}:{line}: {text[line - 1] if line <= len(text) else ''}\n")
        for (path, line, _, comment), count in sorted(branch_hits.items()):
            if not count:
                handle.write(f"branch {path}:{line}: {comment}\n")
    print(f"lines and branches not reached: {details}")

    # Cover points. A point in the data that no labelled statement accounts for (an
    # unlabelled cover, a repeated label or a file outside COVER_SOURCES) fails the report.
    print()
    print("Cover points")
    missed = []
    statements = cover_statements()
    counted = collections.Counter((path, label) for path, label, _ in statements)
    unknown = sorted(key for key in cover_hits if key not in counted)
    repeated = sorted(key for key, number in counted.items() if number > 1)
    for path, label, line in statements:
        waived = [rule for rule in rules
                  if rule["kind"] == "cover" and rule["file"] == path and rule["key"] == label]
        key = (path, label)
        if key in cover_hits and cover_hits[key] > 0:
            state = f"hit {cover_hits[key]}"
        else:
            state = "missed" if key in cover_hits else "missed (not in any run)"
            if waived:
                waived[0]["used"] += 1
                state += f", excluded: {waived[0]['reason']}"
            else:
                missed.append(f"{path}:{line} {label}")
        print(f"  {path}:{line} {label}: {state}")

    # Verdict
    failures = []
    for name in sorted(units):
        line_hit, line_total, branch_hit, branch_total = units[name]
        if percent(line_hit, line_total) < TARGET:
            failures.append(f"{name}: line coverage {percent(line_hit, line_total):.1f}% below {TARGET:.0f}%")
        if percent(branch_hit, branch_total) < TARGET:
            failures.append(f"{name}: branch coverage {percent(branch_hit, branch_total):.1f}% below {TARGET:.0f}%")
    if not total[1] or not total[3]:
        failures.append("no line or branch point of rtl/ in the data")
    if percent(total[0], total[1]) < TARGET:
        failures.append(f"line coverage {percent(total[0], total[1]):.1f}% below {TARGET:.0f}%")
    if percent(total[2], total[3]) < TARGET:
        failures.append(f"branch coverage {percent(total[2], total[3]):.1f}% below {TARGET:.0f}%")
    for entry in missed:
        failures.append(f"cover point missed: {entry}")
    for path, label in unknown:
        failures.append(f"cover point {path} {label or '(no label)'} in the data has no labelled statement")
    for path, label in repeated:
        failures.append(f"cover label {label} appears more than once in {path}")
    for rule in rules:
        if not rule["used"]:
            failures.append(f"{rule['where']}: exclusion matches nothing")
    print()
    for failure in failures:
        print(f"FAIL {failure}")
    print("PASS coverage" if not failures else f"{len(failures)} coverage checks failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
