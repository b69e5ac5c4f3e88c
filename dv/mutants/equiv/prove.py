#!/usr/bin/env python3
"""Re-run the equivalence proofs of the mutant table, each with its controls."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.dirname(HERE))

import table  # noqa: E402
import run as mutant_run  # noqa: E402

CONTROLS = os.path.join(HERE, "controls.tsv")


def read_controls(path=CONTROLS):
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def prepare(folder, root, config, gate_faults, shared_faults):
    """Original under gold/, mutant under gate/, the shared faults in both."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(root, "rtl"), os.path.join(folder, side, "rtl"))
        faults = shared_faults + (gate_faults if side == "gate" else [])
        for fault in faults:
            if not mutant_run.apply_fault(os.path.join(folder, side), fault):
                return f"{fault['file']}:{fault['line']} no longer holds the old text"
    shutil.copy(config, folder)
    with open(config) as handle:
        sources = re.findall(r"^# sources: (.*)$", handle.read(), re.M)
    for side in ("gold", "gate"):
        with open(os.path.join(folder, f"{side}.f"), "w") as handle:
            handle.write("\n".join(expand(" ".join(sources).split(), folder, side)) + "\n")
    return None


def expand(words, folder, side):
    """The proof's sources with file lists opened, each path under the side's copy."""
    lines = []
    while words:
        word = words.pop(0)
        if word == "-f":
            with open(os.path.join(folder, side, words.pop(0))) as handle:
                lines += expand(handle.read().split(), folder, side)
        elif word.startswith("+incdir+"):
            lines.append(f"+incdir+{side}/{word[len('+incdir+'):]}")
        else:
            lines.append(f"{side}/{word}")
    return lines


def equivalence(folder, name, timeout, jobs):
    """PASS or FAIL from eqy, or the reason it gave neither."""
    command = ["eqy", "-f", "-j", str(jobs), f"{name}.eqy"]
    log = os.path.join(folder, "eqy.log")
    try:
        code = mutant_run.call(command, folder, log, timeout)
    except OSError as error:
        return f"eqy did not start: {error}"
    if code is None:
        return "time-out"
    workdir = os.path.join(folder, name)
    if code == 0 and os.path.exists(os.path.join(workdir, "PASS")):
        return "PASS"
    if os.path.exists(os.path.join(workdir, "FAIL")):
        return "FAIL"
    return f"no answer (exit {code}), see {log}"


def prove(row, root, build, timeout, jobs, report=print):
    """The proof must pass on the mutant and fail under every control.
    A proof with no control has not shown that it can fail, so it does not
    count."""
    config = os.path.join(HERE, f"{row['id']}.eqy")
    if not os.path.exists(config):
        return False, f"no proof file {os.path.relpath(config, root)}"
    controls = [c for c in read_controls() if c["proof"] == row["id"]]
    if not controls:
        return False, "proof has no control"

    runs = [("proof", [], "PASS")]
    runs += [(f"control{number}", [control], "FAIL")
             for number, control in enumerate(controls, 1)]

    def attempt(run):
        label, shared, wanted = run
        start = time.time()
        folder = os.path.join(build, row["id"], label)
        verdict = (prepare(folder, root, config, [row], shared) or
                   equivalence(folder, row["id"], timeout, jobs))
        report(f"{row['id']:6} {label:9} {verdict:5} {time.time() - start:7.1f} s  "
               f"(must be {wanted})")
        return label, verdict, wanted

    # The proof and its controls are independent runs, so they go side by side
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(runs)) as pool:
        outcomes = list(pool.map(attempt, runs))
    for label, verdict, wanted in outcomes:
        if verdict != wanted:
            return False, f"{label} gave {verdict}, must be {wanted}"
    return True, f"proof re-run and passed, {len(controls)} control(s) failed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", default=os.path.join(table.ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--root", default=table.ROOT, help="repository the copies are made from")
    parser.add_argument("--build", default=os.path.join(table.ROOT, "build", "mutants-equiv"))
    parser.add_argument("--ids", nargs="*", help="prove these rows, whatever their status")
    parser.add_argument("--jobs", type=int, default=2, help="partitions proved at once")
    parser.add_argument("--timeout", type=int, default=3600,
                        help="wall-clock limit in seconds for each eqy run")
    parser.add_argument("--runs", type=int, default=2, help="eqy runs at once")
    options = parser.parse_args()
    mutant_run.SLOTS = threading.BoundedSemaphore(options.runs)

    root = os.path.abspath(options.root)
    rows = table.read_table(options.table)
    if options.ids:
        selected = [r for r in rows if r["id"] in options.ids]
    else:
        selected = [r for r in rows if r["status"].startswith("equivalent")]
    if not selected:
        print("no rows to prove")
        return 0

    failed = []
    for row in selected:
        proved, detail = prove(row, root, os.path.abspath(options.build), options.timeout,
                               options.jobs)
        print(f"{row['id']:6} {'proved' if proved else 'NOT PROVED'}: {detail}", flush=True)
        if not proved:
            failed.append(row["id"])
    if failed:
        print("not proved: " + " ".join(failed))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
