#!/usr/bin/env python3
"""Run the mutant table, each fault on its own copy of rtl/ and dv/ against its test."""

import argparse
import concurrent.futures
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time

import draw

LISTS = ["dv/tests/cases/units.list", "dv/tests/cases/regression.list"]
MAX_WAIVERS = 2
NOT_KILLED = ("survived", "time-out")


def find_runs(root, runner, test):
    for path in LISTS:
        full = os.path.join(root, path)
        if not os.path.exists(full):
            continue
        runs = [run for run in runner.parse_list(full) if run["name"] == test]
        if runs:
            return path, runs
    return None, []


def make_copy(root, folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for part in ("rtl", "dv", "sw"):
        shutil.copytree(os.path.join(root, part), os.path.join(folder, part),
                        ignore=shutil.ignore_patterns("__pycache__"))


def apply_fault(folder, row):
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        return False
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


def call(command, folder, log_path, timeout):
    """Run a command in its own process group; None on a time-out."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def compiles(folder, runs, runner, options):
    """Every distinct build of the test compiles on the copy."""
    seen = set()
    for run in runs:
        key = (run["filelist"], run["top"], run["build"])
        if key in seen:
            continue
        seen.add(key)
        command = shlex.split(options.sim) + shlex.split(options.compile_only) + [
            "-f", run["filelist"], "--top", run["top"]] + runner.BUILD_PARAMS[run["build"]]
        log = os.path.join(folder, f"compile.{run['top']}.{run['build']}.log")
        code = call(command, folder, log, options.timeout)
        if code != 0:
            return False, log
    return True, None


def run_test(folder, list_path, test, options):
    """Runs the test through the test runner. A failed check, assertion or
    cycle watchdog kills the mutant. A run past the wall-clock limit or ended
    by a signal does not, and neither does a compile error (see compiles)."""
    command = [sys.executable, "dv/run_tests.py", "--sim", options.sim, "--build", "build",
               "--jobs", "1", "--only", f"^{re.escape(test)}$", list_path]
    if options.random:
        command[4:4] = ["--random", options.random]
    log = os.path.join(folder, "test.log")
    code = call(command, folder, log, options.timeout)
    if code is None:
        return "time-out", "wall-clock limit"
    with open(log) as handle:
        text = handle.read()
    results = re.findall(r"^(PASS|FAIL|KNOWN)\s+(\S+)\s+[\d.]+ s\s*(.*)$", text, re.M)
    if not results:
        return "error", "test runner gave no result, see " + log
    failed = [(label, reason) for state, label, reason in results if state != "PASS"]
    if not failed:
        return ("survived", "") if code == 0 else ("error", "runner failed, see " + log)
    crashed = [(label, reason) for label, reason in failed
               if re.match(r"exit -\d+", reason.strip())]
    caught = [(label, reason) for label, reason in failed
              if reason.strip() != "time-out" and (label, reason) not in crashed]
    if caught:
        return "killed", f"{caught[0][0]}: {caught[0][1].strip()}"
    if crashed:
        return "crash", f"{crashed[0][0]}: {crashed[0][1].strip()}"
    return "time-out", failed[0][0]


def judge(row, root, runner, options, baselines):
    start = time.time()
    list_path, runs = find_runs(root, runner, row["test"])
    if not runs:
        return row, "no test", f"test '{row['test']}' is in no list", 0.0
    if baselines.get(row["test"]) != "passed":
        return row, "not judged", f"test fails unchanged: {baselines.get(row['test'])}", 0.0
    folder = os.path.join(options.build, row["id"])
    make_copy(root, folder)
    if not apply_fault(folder, row):
        return row, "line gone", f"{row['file']}:{row['line']} no longer holds the old text", 0.0
    built, log = compiles(folder, runs, runner, options)
    if not built:
        return row, "no-build", f"see {log}", time.time() - start
    verdict, detail = run_test(folder, list_path, row["test"], options)
    if verdict == "killed" and not options.keep:
        shutil.rmtree(folder, ignore_errors=True)
    return row, verdict, detail, time.time() - start


def baseline(test, root, runner, options):
    """The test on an unchanged copy. The mutants of a test that fails there
    are not judged."""
    list_path, runs = find_runs(root, runner, test)
    if not runs:
        return test, "in no list"
    folder = os.path.join(options.build, "unchanged", test)
    make_copy(root, folder)
    built, log = compiles(folder, runs, runner, options)
    if not built:
        return test, f"does not compile, see {log}"
    verdict, detail = run_test(folder, list_path, test, options)
    if verdict == "survived":
        return test, "passed"
    return test, f"{verdict} {detail}".strip()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help="units whose rows run")
    parser.add_argument("--all", action="store_true", help="run the rows of every unit")
    parser.add_argument("--table", default=os.path.join(draw.ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--root", default=draw.ROOT, help="repository the copies are made from")
    parser.add_argument("--build", default=os.path.join(draw.ROOT, "build", "mutants"))
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--sim", required=True, help="simulator command, as for the test runner")
    parser.add_argument("--random", default="", help="random-start options, as for the runner")
    parser.add_argument("--compile-only", required=True,
                        help="simulator options that compile and elaborate without running")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock limit in seconds for each compile and each test")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    parser.add_argument("--record", action="store_true",
                        help="write each verdict into the status column of the table")
    options = parser.parse_args()

    root = os.path.abspath(options.root)
    options.build = os.path.abspath(options.build)
    runner = draw.load_runner(root)
    rows = draw.read_table(options.table)
    if not rows:
        sys.exit(f"{options.table}: no rows")
    if not options.units and not options.all and not options.ids:
        sys.exit("no units given")
    selected = [r for r in rows
                if (not options.units or r["unit"] in options.units) and
                (not options.ids or r["id"] in options.ids)]
    if not selected:
        sys.exit("no rows for the units given")
    waived = [r for r in rows if r["waiver"].strip()]
    os.makedirs(options.build, exist_ok=True)

    tests = sorted({r["test"] for r in selected})
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        baselines = dict(pool.map(lambda t: baseline(t, root, runner, options), tests))
        for test in tests:
            print(f"unchanged  {test:24} {baselines[test]}", flush=True)
        jobs = [pool.submit(judge, row, root, runner, options, baselines) for row in selected]
        results = []
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, detail, seconds = job.result()
            print(f"{row['id']:6} {verdict:10} {seconds:7.1f} s  {detail}", flush=True)
            results.append((row, verdict, detail, seconds))

    results.sort(key=lambda r: r[0]["id"])
    print()
    print(f"{'id':6} {'unit':7} {'class':7} {'operator':9} {'test':22} {'verdict':10} where")
    failures = []
    for row, verdict, detail, seconds in results:
        note = ""
        if verdict in NOT_KILLED:
            if row["waiver"].strip():
                note = f"  (waived: {row['waiver'].strip()})"
            elif row["status"].startswith("equivalent"):
                note = f"  ({row['status']})"
            else:
                failures.append(row["id"])
        elif verdict not in ("killed", "line gone", "no-build"):
            failures.append(row["id"])
        print(f"{row['id']:6} {row['unit']:7} {row['class']:7} {row['operator']:9} "
              f"{row['test']:22} {verdict:10} {row['file']}:{row['line']}{note}")

    counts = {}
    for _, verdict, _, _ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())) +
          f", of {len(results)} mutants")
    leaving = [r[0]["id"] for r in results if r[1] in ("line gone", "no-build")]
    if leaving:
        print("rows to take out of the table (no build, or line gone): " + " ".join(leaving))

    if options.record:
        verdicts = {row["id"]: verdict for row, verdict, _, _ in results}
        for row in rows:
            if row["id"] in verdicts and not row["status"].startswith("equivalent"):
                row["status"] = verdicts[row["id"]]
        draw.write_table(options.table, rows)

    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} waivers in the table, at most {MAX_WAIVERS} are allowed")
        return 1
    if failures:
        print("not killed and not waived: " + " ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
