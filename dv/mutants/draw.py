#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table (deliberate bugs, for copies only)."""

import argparse
import os
import random
import re
import subprocess
import sys

import table

# A line is control if a name it assigns or tests has a part (split at
# underscores and digits) that starts with a control word
CONTROL_WORDS = ("valid", "ready", "state", "pend", "full", "empty", "ptr", "cnt", "count",
                 "flag", "busy", "done", "req", "ack", "last", "first", "sel", "rst", "reset",
                 "start", "stop", "push", "pop", "clear", "stall", "idle", "wrap", "overflow",
                 "wait", "grant", "kill", "arm")
CONTROL_EXACT = ("en", "enable", "we", "re")

ASSIGN = re.compile(r"^(?:assign\s+|wire\s+(?:signed\s+)?(?:\[[^\]]*\]\s*)?)?"
                    r"([A-Za-z_]\w*)((?:\s*\[[^\]]*\])*)\s*(<=|=)\s*(.*);$")
CONDITION = re.compile(r"^(?:end\s+)?(?:else\s+)?if\s*\((.*)\)\s*(?:begin)?$")
ZERO_TERM = re.compile(r"^(\{.*\{\s*[0-9]*'[bdh]0+\s*\}\s*\}|[0-9]*'[bdh]0+)$")


def masked(code):
    """Character positions that no fault may touch: index brackets and replication counts."""
    hidden = set()
    for match in re.finditer(r"\[[^\[\]]*\]|\{([^{},]*)\{", code):
        first, end = match.span(1) if match.group(1) is not None else match.span()
        hidden.update(range(first, end))
    return hidden


def swaps(pairs, pattern):
    def operator(code, start):
        hidden = masked(code)
        return [(m.start(1), m.end(1), pairs[m.group(1)]) for m in re.finditer(pattern, code)
                if m.start(1) >= start and m.start(1) not in hidden]
    return operator


def negate(code, start):
    condition = CONDITION.match(code)
    if condition:
        return [(condition.start(1), condition.end(1), f"!({condition.group(1)})")]
    return [(m.start(1), m.start(1), "!") for m in re.finditer(
        r"(?:(?<=[^=!<>]=\s)|(?<=<=\s)|(?<=\?\s)|(?<=:\s)|(?<=\())([A-Za-z_]\w*)\s\?", code)]


def index(code, start):
    edits = []
    for match in re.finditer(r"[A-Za-z_]\w*\[([^\[\]:]+)\]", code):
        inner = match.group(1)
        value = str(int(inner) - 1 if int(inner) else 1) if inner.isdigit() else inner + " + 1"
        edits.append((match.start(1), match.end(1), value))
    return edits


def drop_term(code, start):
    """One term of a concatenation, but not a leading zero term, which sets only the width."""
    edits = []
    for first in [index for index, char in enumerate(code) if char == "{"]:
        depth, commas = 0, []
        for close in range(first, len(code)):
            depth += (code[close] in "([{") - (code[close] in ")]}")
            if depth == 1 and code[close] == ",":
                commas.append(close)
            if depth == 0:
                break
        if depth or not commas:
            continue
        bounds = [first] + commas + [close]
        for number in range(len(bounds) - 1):
            term = code[bounds[number] + 1:bounds[number + 1]].strip()
            if number == 0 and ZERO_TERM.match(term):
                continue
            if number == 0:
                end = bounds[1] + 1
                edits.append((first + 1, end + len(code[end:]) - len(code[end:].lstrip()), ""))
            else:
                edits.append((bounds[number], bounds[number + 1], ""))
    return edits


def drop_not(code, start):
    return [(m.start(), m.end(), "") for m in re.finditer(r"(?<![\w)\]])[!~](?=[A-Za-z_(])", code)]


OPERATORS = {
    "negate": negate,
    "eq-ne": swaps({"==": "!=", "!=": "=="}, r"(?<![=!<>])([=!]=)(?!=)"),
    "and-or": swaps({"&&": "||", "||": "&&", "&": "|", "|": "&"}, r"(?<=\s)(&&|\|\||&|\|)(?=\s)"),
    "add-sub": swaps({"+": "-", "-": "+"}, r"(?<=\s)([+-])(?=\s)"),
    "lt-le": swaps({"<": "<=", "<=": "<", ">": ">=", ">=": ">"}, r"(?<=\s)(<=?|>=?)(?=\s)"),
    "constant": swaps({"1'b0": "1'b1", "1'b1": "1'b0", "1'd0": "1'd1", "1'd1": "1'd0"},
                      r"(1'[bd][01])\b"),
    "index": index,
    "drop-term": drop_term,
    "drop-not": drop_not,
}


def candidate(path, number, text, seed):
    """The line's fault and class, or None if it is no assignment or condition."""
    code = text.split("//")[0].strip()
    assign, condition = ASSIGN.match(code), CONDITION.match(code)
    if assign and assign.group(1) not in ("localparam", "parameter", "genvar", "integer"):
        names, start = [assign.group(1)], assign.end(3)
    elif condition:
        names, start = re.findall(r"[A-Za-z_]\w*", condition.group(1)), 0
    else:
        return None
    names += re.findall(r"([A-Za-z_]\w*)\s\?", code)
    chooser = random.Random(f"{seed}|{path}|{number}")
    operators = sorted(OPERATORS)
    chooser.shuffle(operators)
    for operator in operators:
        edits = [e for e in OPERATORS[operator](code, start)
                 if code[:e[0]] + e[2] + code[e[1]:] != code]
        if edits:
            first, end, replacement = chooser.choice(edits)
            parts = [p for n in names for p in re.split(r"[_0-9]+", n.lower())]
            control = any(p in CONTROL_EXACT or p.startswith(CONTROL_WORDS) for p in parts)
            return {"file": path, "line": str(number), "old": text.strip(), "operator": operator,
                    "new": (code[:first] + replacement + code[end:]) + text.strip()[len(code):],
                    "class": "control" if control else "data"}
    return None


def listed_files(root, path):
    files = set()
    for word in open(os.path.join(root, path)).read().split():
        if word.endswith(".f"):
            files |= listed_files(root, word)
        elif word.endswith((".v", ".sv")):
            files.add(os.path.normpath(word))
    return files


def pick_test(root, unit, path, tests):
    """The unit's own test if it runs the file, else any unit test that does."""
    if not tests:
        units = os.path.join(root, "dv", "tests", "cases", "units.list")
        for run in table.load_runner(root).parse_list(units):
            tests.setdefault(run["name"], listed_files(root, run["filelist"]))
        for name, script in table.SCRIPT_TESTS.items():
            tests[name] = listed_files(root, script[1])
    fitting = sorted((not name.startswith(unit + "_"), name) for name, files in tests.items()
                     if path in files)
    return fitting[0][1] if fitting else "-"


def shuffled(keys, label):
    result = subprocess.run(["bash", "-c", 'shuf --random-source=<(yes "$0")', label],
                            input="\n".join(keys) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split("\n")[:-1]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="kapuas", help="named seed of the draw")
    parser.add_argument("--table", default=os.path.join(table.ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--root", default=table.ROOT, help="repository to draw from")
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--units", nargs="+", required=True, help="folders under rtl/ to draw from")
    parser.add_argument("--test", help="test of every row drawn, in place of the unit's own")
    options = parser.parse_args()
    root = os.path.abspath(options.root)

    # Candidates by class and unit
    pool = {"control": {}, "data": {}}
    for unit in options.units:
        for path in sorted(os.listdir(os.path.join(root, "rtl", unit))):
            if not path.endswith(".v"):
                continue
            path = f"rtl/{unit}/{path}"
            lines = open(os.path.join(root, path)).read().split("\n")
            if "Generated by" in "\n".join(lines[:10]):
                continue
            for number, text in enumerate(lines, 1):
                found = candidate(path, number, text, options.seed)
                if found:
                    found["unit"] = unit
                    pool[found["class"]].setdefault(unit, {})[f"{path}:{number}"] = found

    # Each class shared over the units by their candidates, largest remainder first
    rows = table.read_table(options.table)
    taken = {(row["file"], row[key]) for row in rows for key in ("line", "old")}
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    added, tests = [], {}
    for kind, total in (("control", options.control), ("data", options.data)):
        sizes = {unit: len(found) for unit, found in pool[kind].items()}
        exact = {unit: total * size / max(sum(sizes.values()), 1) for unit, size in sizes.items()}
        share = {unit: int(value) for unit, value in exact.items()}
        for unit in sorted(exact, key=lambda u: share[u] - exact[u])[:total - sum(share.values())]:
            share[unit] += 1
        for unit, count in sorted(share.items()):
            for key in shuffled(sorted(pool[kind][unit]), f"{options.seed}-{kind}-{unit}"):
                found = pool[kind][unit][key]
                if count == 0:
                    break
                if {(found["file"], found["line"]), (found["file"], found["old"])} & taken:
                    continue
                test = options.test or pick_test(root, unit, found["file"], tests)
                found.update(id=f"M{next_id:03d}", test=test, status="", waiver="")
                added.append({c: found[c] for c in table.COLUMNS})
                next_id += 1
                count -= 1

    if any(row["test"] == "-" for row in added):
        sys.exit("no listed test runs some of the lines drawn; nothing written")
    table.append_rows(options.table, added)
    for row in added:
        print(f"{row['id']}  {row['class']:7}  {row['file']}:{row['line']}  {row['operator']:9}"
              f"  {row['test']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
