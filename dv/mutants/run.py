#!/usr/bin/env python3
"""Run the mutant table, each fault on its own copy of rtl/ and dv/ against its test."""

import argparse
import concurrent.futures
import importlib.util
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

import table

LISTS = ["dv/tests/cases/units.list", "dv/tests/cases/regression.list"]
MAX_WAIVERS = 2
NOT_KILLED = ("survived", "time-out")
LOG_LIMIT = 1 << 30

# Simulator and prover processes at once, set from --jobs
SLOTS = threading.BoundedSemaphore(1)


def find_runs(root, runner, test):
    if test in table.SCRIPT_TESTS:
        script, filelist, top = table.SCRIPT_TESTS[test]
        return script, [{"name": test, "filelist": filelist, "top": top, "build": "default"}]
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


def locate(lines, number, old):
    """Line number that holds the old text: the row's own line, else the
    nearest line with exactly that text. None if the text is gone, and 0 if
    two lines are equally near."""
    if number <= len(lines) and lines[number - 1].strip() == old:
        return number
    found = [index + 1 for index, line in enumerate(lines) if line.strip() == old]
    if not found:
        return None
    distance = min(abs(index - number) for index in found)
    nearest = [index for index in found if abs(index - number) == distance]
    return nearest[0] if len(nearest) == 1 else 0


def apply_fault(folder, row):
    """Puts the fault on its line in the copy and returns the line number it
    went on, None if the old text is gone or 0 if its place is ambiguous."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = locate(lines, int(row["line"]), row["old"])
    if not number:
        return number
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    lines[number - 1] = indent + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return number


def renumber(path, root):
    """Rewrites the line column of every row whose old text has moved, and
    nothing else in the file. Returns the moves and the rows whose text is gone
    or ambiguous."""
    with open(path, newline="") as handle:
        lines = handle.read().split("\n")
    header = None
    moves, lost = [], []
    for index, line in enumerate(lines):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if header is None:
            header = fields
            continue
        row = dict(zip(header, fields))
        source = os.path.join(root, row["file"])
        text = open(source).read().split("\n") if os.path.exists(source) else []
        number = locate(text, int(row["line"]), row["old"])
        label = f"{fields[0]} {row['file']}:{row['line']}"
        if not number:
            lost.append(f"{label} {'ambiguous' if number == 0 else 'gone'}")
        elif number != int(row["line"]):
            moves.append(f"{label} -> {number}")
            fields[header.index("line")] = str(number)
            lines[index] = "\t".join(fields)
    with open(path, "w", newline="") as handle:
        handle.write("\n".join(lines))
    return moves, lost


def call(command, folder, log_path, timeout, watch=None):
    """Run a command in its own process group; None on a time-out. With watch
    (a pattern and the logs to search), the run is stopped once the pattern
    appears in a log, and "seen" is returned."""
    with SLOTS, open(log_path, "w") as log:
        deadline = time.time() + timeout
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        while True:
            try:
                return process.wait(timeout=2 if watch else timeout)
            except subprocess.TimeoutExpired:
                seen = watch and any(matches(path, *watch[:2]) for path in watch[2]())
                if seen or time.time() > deadline or os.path.getsize(log_path) > LOG_LIMIT:
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    return "seen" if seen else None


def matches(path, message, label):
    """The message and the property's label both in the log, read in pieces
    because a checker that fires every cycle writes a very long log."""
    if not os.path.exists(path):
        return False
    wanted = {"message": re.compile(message), "label": re.compile(rf"\b{label}\b")}
    tail = ""
    with open(path, errors="replace") as handle:
        while wanted:
            piece = handle.read(1 << 20)
            if not piece:
                return False
            text = tail + piece
            wanted = {key: pattern for key, pattern in wanted.items() if not pattern.search(text)}
            tail = text[-4096:]
    return True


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
    if test in table.SCRIPT_TESTS:
        return run_script(folder, list_path, test, options)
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
    results = re.findall(r"^(PASS|FAIL|KNOWN)\s+(\S+)\s+[\d.]+ s[ \t]*(.*)$", text, re.M)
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


def run_script(folder, script, test, options):
    """A test run by its own script, which ends in a PASS line or a FAIL line
    naming the check. A simulator ended by a signal is no kill."""
    log = os.path.join(folder, "test.log")
    code = call(["bash", script, options.sim, f"build/{test}", "default"], folder, log,
                options.timeout)
    if code is None:
        return "time-out", "wall-clock limit"
    with open(log) as handle:
        text = handle.read()
    if code == 0 and re.search(r"^PASS\b", text, re.M):
        return "survived", ""
    failed = re.findall(r"^FAIL\b.*$", text, re.M)
    if re.search(r"Segmentation|core dumped|Killed|Aborted", text):
        return "crash", "see " + log
    if code != 0 and failed:
        return "killed", f"{test}: {failed[-1]}"
    return "error", "script gave no result, see " + log


def judge(row, root, runner, options, baselines, moves):
    start = time.time()
    list_path, runs = find_runs(root, runner, row["test"])
    if not runs:
        return row, "no test", f"test '{row['test']}' is in no list", 0.0
    if baselines.get(row["test"]) != "passed":
        return row, "not judged", f"test fails unchanged: {baselines.get(row['test'])}", 0.0
    folder = os.path.join(options.build, row["id"])
    make_copy(root, folder)
    number = apply_fault(folder, row)
    if number is None:
        return row, "line gone", f"{row['file']} no longer holds the old text", 0.0
    if number == 0:
        return row, "ambiguous", f"two lines of {row['file']} hold the old text, equally near", 0.0
    if number != int(row["line"]):
        moves[row["id"]] = number
    built, log = compiles(folder, runs, runner, options)
    if not built:
        return row, "no-build", f"see {log}", time.time() - start
    if "checker" in row:
        verdict, detail = run_checker(folder, list_path, runs, row, root, runner, options)
    else:
        verdict, detail = run_test(folder, list_path, row["test"], options)
    if verdict == "killed" and not options.keep:
        shutil.rmtree(folder, ignore_errors=True)
    return row, verdict, detail, time.time() - start


def property_message(root, checker, label):
    """The $error text of a checker's property as a pattern, its formats as wildcards."""
    for path in sorted(os.listdir(os.path.join(root, "dv", "checkers"))):
        with open(os.path.join(root, "dv", "checkers", path)) as handle:
            text = handle.read()
        module = re.search(rf"^module {checker}\b.*?^endmodule", text, re.S | re.M)
        if not module:
            continue
        found = re.search(rf"\b{label}\s*:.*?\$error\(\s*\"((?:[^\"\\]|\\.)*)\"",
                          module.group(0), re.S)
        if found:
            parts = re.split(r"%[0-9]*[a-zA-Z]", found.group(1))
            return ".*".join(re.escape(part) for part in parts)
    return None


def run_checker(folder, list_path, runs, row, root, runner, options):
    """Runs of the test one at a time, each stopped as soon as the named
    property of the named checker fires. Only that firing counts, not a failure
    of the test in some other way."""
    message = property_message(root, row["checker"], row["property"])
    if message is None:
        return "error", f"no $error message for {row['checker']}.{row['property']}"
    found = f"{row['checker']}.{row['property']} fired"
    if row["test"] in table.SCRIPT_TESTS:
        script = table.SCRIPT_TESTS[row["test"]][0]
        log = os.path.join(folder, "test.log")

        def logs():
            found = [log]
            for current, _, names in os.walk(os.path.join(folder, "build")):
                found += [os.path.join(current, name) for name in names if name.endswith(".log")]
            return found

        code = call(["bash", script, options.sim, f"build/{row['test']}", "default"], folder, log,
                    options.timeout, (message, row["property"], logs))
        if code == "seen" or any(matches(path, message, row["property"]) for path in logs()):
            return "fired", found
        return ("time-out" if code is None else "other" if code else "survived"), ""
    verdict = "survived"
    for number, run in enumerate(runs):
        seed = runner.seed_number(run["seed"])
        command = shlex.split(options.sim) + ["-f", run["filelist"], "--top", run["top"],
                                              "--seed", str(seed)]
        command += runner.BUILD_PARAMS[run["build"]] + run["params"]
        if run["random"] and options.random:
            command += shlex.split(options.random.replace("SEED", str(seed))
                                   .replace("MODULE", run["random"]))
        command += [f"+SEED={seed}", f"+TEST={run['name']}"] + run["args"]
        log = os.path.join(folder, f"run{number}.log")
        code = call(command, folder, log, options.timeout,
                    (message, row["property"], lambda: [log]))
        if code == "seen" or matches(log, message, row["property"]):
            return "fired", f"{found} in run {run['name']}.{run['build']}.{run['seed']}"
        if code is None:
            verdict = "time-out"
        elif code and verdict == "survived":
            verdict = "other"
    return verdict, ""


def load_prover(root):
    spec = importlib.util.spec_from_file_location(
        "prove", os.path.join(root, "dv", "mutants", "equiv", "prove.py"))
    prover = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(prover)
    return prover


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
    parser.add_argument("--table", default=os.path.join(table.ROOT, "dv", "mutants", "mutants.tsv"))
    parser.add_argument("--root", default=table.ROOT, help="repository the copies are made from")
    parser.add_argument("--build", default=os.path.join(table.ROOT, "build", "mutants"))
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--sim", help="simulator command, as for the test runner")
    parser.add_argument("--random", default="", help="random-start options, as for the runner")
    parser.add_argument("--compile-only",
                        help="simulator options that compile and elaborate without running")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800,
                        help="wall-clock limit in seconds for each compile and each test")
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    parser.add_argument("--checkers", action="store_true",
                        help="also run the checker faults, each of which must fire its property")
    parser.add_argument("--checker-table",
                        default=os.path.join(table.ROOT, "dv", "mutants", "checkers.tsv"))
    parser.add_argument("--renumber", action="store_true",
                        help="only move the line column of each row (and of the proof "
                        "controls) to where its old text now is, and run nothing")
    parser.add_argument("--record", action="store_true",
                        help="write each verdict into the status column of the table")
    options = parser.parse_args()

    root = os.path.abspath(options.root)
    options.build = os.path.abspath(options.build)
    if options.renumber:
        lost = []
        for path in (options.table, options.checker_table,
                     os.path.join(os.path.dirname(options.table), "equiv", "controls.tsv")):
            if os.path.exists(path):
                moved, gone = renumber(path, root)
                lost += gone
                for line in moved:
                    print(f"moved  {line}")
        for line in lost:
            print(f"lost   {line}")
        return 1 if lost else 0
    runner = table.load_runner(root)
    rows = table.read_table(options.table)
    if not rows:
        sys.exit(f"{options.table}: no rows")
    if not options.units and not options.all and not options.ids and not options.checkers:
        sys.exit("no units given")
    if not options.sim or options.compile_only is None:
        sys.exit("--sim and --compile-only are needed for a run")
    selected = [r for r in rows
                if (options.units or options.all or options.ids) and
                (not options.units or r["unit"] in options.units) and
                (not options.ids or r["id"] in options.ids)]
    checks = table.read_rows(options.checker_table) if options.checkers else []
    if options.ids and checks:
        checks = [r for r in checks if r["id"] in options.ids]
    if not selected and not checks:
        sys.exit("no rows for the units given")
    waived = [r for r in rows if r["waiver"].strip()]
    os.makedirs(options.build, exist_ok=True)

    # A survivor marked equivalent counts only if its proof still holds on the
    # RTL as it is now, so the proof is run again rather than read from the table.
    # The proofs start first because they are the longest jobs.
    claimed = [row for row in selected
               if not row["waiver"].strip() and row["status"].startswith("equivalent")]
    prover = load_prover(root) if claimed else None
    tests = sorted({r["test"] for r in selected + checks})
    global SLOTS
    SLOTS = threading.BoundedSemaphore(options.jobs)
    if prover:
        prover.mutant_run.SLOTS = SLOTS
    workers = options.jobs + 2 * len(claimed)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        proving = {row["id"]: pool.submit(prover.prove, row, root,
                                          os.path.join(options.build, "equiv"),
                                          options.timeout, 1)
                   for row in claimed}
        baselines = dict(pool.map(lambda t: baseline(t, root, runner, options), tests))
        for test in tests:
            print(f"unchanged  {test:24} {baselines[test]}", flush=True)
        moves = {}
        jobs = [pool.submit(judge, row, root, runner, options, baselines, moves)
                for row in selected + checks]
        results = []
        for job in concurrent.futures.as_completed(jobs):
            row, verdict, detail, seconds = job.result()
            print(f"{row['id']:6} {verdict:10} {seconds:7.1f} s  {detail}", flush=True)
            results.append((row, verdict, detail, seconds))
        proofs = {key: job.result() for key, job in proving.items()}

    results.sort(key=lambda r: r[0]["id"])
    checked = [result for result in results if "checker" in result[0]]
    results = [result for result in results if "checker" not in result[0]]

    print()
    print(f"{'id':6} {'unit':7} {'class':7} {'operator':9} {'test':22} {'verdict':10} where")
    failures = []
    for row, verdict, detail, seconds in results:
        note = ""
        if verdict in NOT_KILLED:
            if row["waiver"].strip():
                note = f"  (waived: {row['waiver'].strip()})"
            elif row["id"] in proofs:
                proved, detail = proofs[row["id"]]
                note = f"  ({row['status']}; {detail})"
                if not proved:
                    failures.append(row["id"])
            else:
                failures.append(row["id"])
        elif verdict not in ("killed", "line gone", "no-build"):
            failures.append(row["id"])
        where = f"{row['file']}:{row['line']}"
        if row["id"] in moves:
            where += f" (now {moves[row['id']]})"
        print(f"{row['id']:6} {row['unit']:7} {row['class']:7} {row['operator']:9} "
              f"{row['test']:22} {verdict:10} {where}{note}")

    if checked:
        print()
        print(f"{'id':6} {'checker':27} {'property':24} {'test':22} verdict")
    for row, verdict, detail, seconds in checked:
        if verdict != "fired":
            failures.append(row["id"])
        print(f"{row['id']:6} {row['checker']:27} {row['property']:24} {row['test']:22} "
              f"{verdict}  {detail if verdict != 'fired' else ''}")

    counts = {}
    for _, verdict, _, _ in results:
        counts[verdict] = counts.get(verdict, 0) + 1
    print(", ".join(f"{count} {verdict}" for verdict, count in sorted(counts.items())) +
          f", of {len(results)} mutants")
    leaving = [r[0]["id"] for r in results if r[1] in ("line gone", "no-build")]
    if leaving:
        print("rows to take out of the table (no build, or line gone): " + " ".join(leaving))
    if moves:
        print("rows whose line moved (run.py --renumber updates the table): " +
              " ".join(f"{key}->{value}" for key, value in sorted(moves.items())))

    if options.record:
        verdicts = {row["id"]: verdict for row, verdict, _, _ in results}
        for row in rows:
            if row["id"] in verdicts and not row["status"].startswith("equivalent"):
                row["status"] = verdicts[row["id"]]
        table.write_table(options.table, rows)

    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} waivers in the table, at most {MAX_WAIVERS} are allowed")
        return 1
    if failures:
        print("not killed and not waived: " + " ".join(failures))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
