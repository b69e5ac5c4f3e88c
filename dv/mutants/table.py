"""Mutant table layout and reading, shared by the draw, the runner and the proofs."""

import csv
import importlib.util
import os

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))

COLUMNS = ["id", "unit", "file", "line", "old", "new", "class", "operator", "test", "status",
           "waiver"]

HEADER = """\
# Mutant table: deliberate test bugs, one RTL line each, to show that the tests
# catch them. Each is applied only to a copy of the tree, never to the RTL itself.
# Rows are added by the draw script and leave only when their line is gone or
# the mutant does not build. status holds the last recorded verdict, or
# "equivalent: <proof>" for a survivor proved equivalent. waiver holds the
# reason for one of at most two waived survivors.
"""

# Tests run by their own script rather than from a list: script, file list, top
SCRIPT_TESTS = {"acq_unit": ("dv/unit/acq/run.sh", "dv/unit/acq/tb_acq.f", "tb_acq")}


def load_runner(root):
    spec = importlib.util.spec_from_file_location("run_tests",
                                                  os.path.join(root, "dv", "run_tests.py"))
    runner = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(runner)
    return runner


def read_rows(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return [dict(row) for row in csv.DictReader(lines, delimiter="\t")]


def read_table(path):
    return [{column: row.get(column) or "" for column in COLUMNS} for row in read_rows(path)]


def write_table(path, rows):
    with open(path, "w", newline="") as handle:
        handle.write(HEADER)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def append_rows(path, rows):
    """New rows go at the end, so the rows already there stay exactly as they are."""
    if not os.path.exists(path):
        write_table(path, [])
    with open(path, "a", newline="") as handle:
        csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t",
                       lineterminator="\n").writerows(rows)
