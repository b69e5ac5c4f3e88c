#!/usr/bin/env python3
"""Run a list of testbench runs on the simulator or under Verilator and summarize them."""

import argparse
import concurrent.futures
import hashlib
import itertools
import os
import queue
import re
import shlex
import subprocess
import sys
import threading
import time

BUILD_PARAMS = {
    "default": [],
    "no_glonass": ["-GHAS_GLONASS=0"],
    "no_fine": ["-GHAS_FINE_FREQ=0"],
}

# Largest generated C++ function of a Verilator model, in statements
SPLIT_STATEMENTS = 1000

# Run time assumed for a run without a duration= hint, as a share of its time limit,
# and the time of one Verilator build, both only for the order of the runs and the plan
UNHINTED_SHARE = 1 / 3
BUILD_SECONDS = 270


def seed_number(name):
    """Seeds have readable names; the number is derived from the name."""
    if name.isdigit():
        return int(name)
    return int(hashlib.sha256(name.encode()).hexdigest()[:7], 16) + 1


def error_pattern(text, where):
    try:
        return re.compile(text)
    except re.error as error:
        sys.exit(f"{where}: errors= is no regular expression: {error}")


def parse_list(path, marks=None, swaps=None):
    """Runs of a list. "include FILE" reads another list (relative to this one),
    "known NAME BUILD SEED [errors=REGEX] REASON" marks a run of an included list as a
    known failure, and "instead NAME BUILD SEED VARIANT REASON" drops a run of an
    included list in favour of the listed run or runs named VARIANT."""
    runs = []
    marks = {} if marks is None else marks
    swaps = {} if swaps is None else swaps
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            if words[0] == "include" and len(words) == 2:
                runs += parse_list(os.path.join(os.path.dirname(path), words[1]), marks, swaps)
                continue
            if words[0] == "instead":
                if len(words) < 6:
                    sys.exit(f"{path}:{number}: expected instead, name, build, seed, variant, reason")
                swaps[tuple(words[1:4])] = {"where": f"{path}:{number}", "variant": words[4],
                                            "used": False}
                continue
            if words[0] == "known":
                where = f"{path}:{number}"
                patterns = [w.split("=", 1)[1] for w in words[4:] if w.startswith("errors=")]
                reason = [w for w in words[4:] if not w.startswith("errors=")]
                if len(words) < 5 or not reason or len(patterns) > 1:
                    sys.exit(f"{where}: expected known, name, build, seed, "
                             "errors= at most once, reason")
                marks[tuple(words[1:4])] = {
                    "where": where, "used": False,
                    "errors": error_pattern(patterns[0], where) if patterns else None}
                continue
            if len(words) < 5:
                sys.exit(f"{path}:{number}: expected name, file list, top, build, seed")
            run = {
                "name": words[0],
                "filelist": words[1],
                "top": words[2],
                "build": words[3],
                "seed": words[4],
                "known": False,
                "errors": None,
                "random": False,
                "timeout": 900,
                "duration": None,
                "args": [],
                "params": [],
            }
            if run["build"] not in BUILD_PARAMS:
                sys.exit(f"{path}:{number}: unknown build {run['build']}")
            for word in words[5:]:
                if word == "known":
                    run["known"] = True
                elif word.startswith("errors="):
                    run["errors"] = error_pattern(word.split("=", 1)[1], f"{path}:{number}")
                elif word.startswith("random="):
                    run["random"] = word.split("=", 1)[1]
                elif word.startswith("timeout="):
                    run["timeout"] = int(word.split("=", 1)[1])
                elif word.startswith("duration="):
                    run["duration"] = int(word.split("=", 1)[1])
                elif word.startswith("-G"):
                    run["params"].append(word)
                else:
                    run["args"].append(word)
            if run["errors"] and not run["known"]:
                sys.exit(f"{path}:{number}: errors= names the failure of a known run only")
            runs.append(run)
    for run in runs:
        mark = marks.get((run["name"], run["build"], run["seed"]))
        if mark:
            run["known"] = True
            run["errors"] = mark["errors"] or run["errors"]
            mark["used"] = True
    return runs


def check_marks(marks):
    for mark in marks.values():
        if not mark["used"]:
            sys.exit(f"{mark['where']}: known run is not in the list")


def apply_swaps(runs, swaps):
    """Drop every run named by an instead line. Its variant must be listed, so that a
    renamed or deleted variant cannot drop a run silently."""
    names = {run["name"] for run in runs}
    for key, swap in swaps.items():
        if swap["variant"] not in names:
            sys.exit(f"{swap['where']}: variant {swap['variant']} is not in the list")
        if not any((run["name"], run["build"], run["seed"]) == key for run in runs):
            sys.exit(f"{swap['where']}: replaced run is not in the list")
    return [run for run in runs if (run["name"], run["build"], run["seed"]) not in swaps]


def expected_seconds(run):
    """Measured duration of a run under Verilator with coverage, or a share of its limit."""
    if run["duration"] is not None:
        return run["duration"]
    return run["timeout"] * UNHINTED_SHARE


def longest_first(runs):
    return sorted(runs, key=lambda run: -expected_seconds(run))


def judge(code, log):
    if code != 0:
        return f"exit {code}"
    if re.search(r"^\s*(FAIL|ERROR)\b|\$error|Assertion failed|%Error", log, re.M):
        return "failure reported"
    if not re.search(r"\bPASS\b", log):
        return "no PASS line"
    return None


# The top-level testbench ends a failed run with one summary line and one $error of its
# own. Its checks print "[time] ERROR text", the model's messages are "[model] ERROR
# text" and the simulators' own errors are "ERROR: file:line: text" and "%Error: ...".
SUMMARY = re.compile(r"^FAIL \S+ seed \d+: .* \((\d+) testbench, (\d+) model, "
                     r"(\d+) scoreboard errors\)$", re.M)
RESULT = re.compile(r"^\s*(PASS|FAIL)\b.*$", re.M)
SIMULATOR_ERROR = re.compile(r"^(?:\s*ERROR\b|.*%Error|.*\$error|.*Assertion failed).*$", re.M)
OWN_ERROR = re.compile(r"^(\[[^]]*\] )?(ERROR|%Error): \S+:\d+: "
                       r"(Assertion failed in \S+: )?test failed$")
TESTBENCH_ERROR = re.compile(r"^\[\d+\] ERROR (.*)$", re.M)
MODEL_ERROR = re.compile(r"^\[model\] ERROR\b", re.M)


def unlisted_failure(code, log, errors):
    """Why a failed run of a known issue did not fail as listed, or None. A known run
    must run to its end and fail on testbench checks alone, each matching errors= where
    the list gives it: no model or scoreboard error, no assertion or other simulator
    error, no time-out and no crash. A log that does not read this way is refused."""
    if code is None:
        return "time-out"
    if code not in (0, 1):
        return f"exit {code}"
    results = RESULT.findall(log)
    summary = SUMMARY.search(log)
    if len(results) != 1 or not summary:
        return "no testbench error summary"
    testbench, model, scoreboard = (int(n) for n in summary.groups())
    if model or MODEL_ERROR.search(log):
        return f"{max(model, len(MODEL_ERROR.findall(log)))} model errors"
    if scoreboard:
        return f"{scoreboard} scoreboard errors"
    simulator = SIMULATOR_ERROR.findall(log)
    others = [line for line in simulator if not OWN_ERROR.match(line.strip())]
    if others:
        return f"simulator error: {others[0].strip()}"
    if len(simulator) != 1:
        return f"{len(simulator)} $error lines of the testbench, not one"
    lines = TESTBENCH_ERROR.findall(log)
    if testbench == 0 or len(lines) != testbench:
        return f"{len(lines)} testbench error lines for {testbench} counted"
    for line in lines:
        if errors and not errors.search(line):
            return f"testbench error not listed: {line}"
    return None


def run_sim(run, options):
    seed = seed_number(run["seed"])
    label = f"{run['name']}.{run['build']}.{run['seed']}"
    folder = os.path.join(options.build, "runs", label)
    os.makedirs(folder, exist_ok=True)
    command = shlex.split(options.sim) + ["-f", run["filelist"], "--top", run["top"], "--seed", str(seed)]
    command += BUILD_PARAMS[run["build"]] + run["params"]
    if run["random"] and options.random:
        command += shlex.split(options.random.replace("SEED", str(seed)).replace("MODULE", run["random"]))
    command += [f"+SEED={seed}", f"+TEST={run['name']}"] + run["args"]
    return execute(run, label, folder, command)


def build_key(run):
    return (run["filelist"], run["top"], run["build"], " ".join(run["params"]))


def verilator_build(run, options):
    key = hashlib.sha256("|".join(build_key(run)).encode()).hexdigest()[:10]
    folder = os.path.join(options.build, "verilator", f"{run['top']}.{run['build']}.{key}")
    binary = os.path.join(folder, "V" + run["top"])
    os.makedirs(folder, exist_ok=True)

    # A testbench's own settings for Verilator sit beside its file list
    settings = os.path.join(os.path.dirname(run["filelist"]), run["top"] + ".vlt")
    extra = [settings] if os.path.exists(settings) else []

    # Verilator skips an unchanged model and make rebuilds only what changed. We split
    # the generated functions because the flattened block otherwise gives evaluation
    # functions of over 10,000 lines, and the C++ compiler's time grows faster than
    # their length (a coverage build took about three times as long).
    command = shlex.split(options.verilator) + [
        "--binary", "--timing", "--assert"] + shlex.split(options.coverage) + [
        "--output-split-cfuncs", str(SPLIT_STATEMENTS),
        "-Wno-fatal", "-Wno-lint", "-Wno-style", "-O2", "-j", str(options.build_jobs),
        "--Mdir", folder, "--top-module", run["top"]] + extra + ["-f", run["filelist"],
    ] + BUILD_PARAMS[run["build"]] + run["params"]
    start = time.time()
    with open(os.path.join(folder, "build.log"), "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    print(f"built {folder} in {time.time() - start:.0f} s", flush=True)
    if code != 0 or not os.path.exists(binary):
        return None, f"verilator build failed, see {folder}/build.log"
    return binary, None


def run_verilator(run, options, binaries):
    seed = seed_number(run["seed"])
    label = f"{run['name']}.{run['build']}.{run['seed']}.vl"
    folder = os.path.join(options.build, "runs", label)
    os.makedirs(folder, exist_ok=True)
    binary, error = binaries[build_key(run)]
    if error:
        return label, run, "FAIL", error, 0.0
    command = [os.path.abspath(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2",
               "+verilator+error+limit+100", f"+SEED={seed}", f"+TEST={run['name']}"] + run["args"]
    command += [f"+verilator+coverage+file+{os.path.abspath(folder)}/coverage.dat"]
    return execute(run, label, folder, command)


def execute(run, label, folder, command):
    start = time.time()
    with open(os.path.join(folder, "command"), "w") as handle:
        handle.write(" ".join(shlex.quote(w) for w in command) + "\n")
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=run["timeout"], cwd=None)
        log = result.stdout.decode(errors="replace")
        code = result.returncode
    except subprocess.TimeoutExpired as expired:
        log = (expired.stdout or b"").decode(errors="replace")
        code = None
    except OSError as error:
        log = str(error)
        code = 127
    with open(os.path.join(folder, "log"), "w") as handle:
        handle.write(log)
    verdict = "time-out" if code is None else judge(code, log)
    state = "PASS" if verdict is None else "FAIL"
    if verdict and run["known"]:
        unlisted = unlisted_failure(code, log, run["errors"])
        if unlisted is None:
            state = "KNOWN"
        elif unlisted != verdict:
            verdict = f"{verdict}, not the listed failure: {unlisted}"
    return label, run, state, verdict, time.time() - start


def report(outcome, results):
    label, run, state, verdict, seconds = outcome
    print(f"{state:5} {label:60} {seconds:7.1f} s {verdict or ''}", flush=True)
    results.append((state, label, run))


def build_priorities(runs):
    """Each model's build ranks by its longest run plus the build itself, and each run by
    its own expected time, so the longest chains of build and run start first."""
    longest = {}
    for run in runs:
        key = build_key(run)
        longest[key] = max(longest.get(key, 0), expected_seconds(run))
    return {key: BUILD_SECONDS + seconds for key, seconds in longest.items()}


def plan(runs, jobs, verilator):
    """Expected finish time of the list on jobs workers, with the order the runner uses."""
    workers = [0.0] * jobs
    built_at = {}
    if verilator:
        items = [(-rank, "build", key) for key, rank in build_priorities(runs).items()]
    else:
        items = []
    items += [(-expected_seconds(run), "run", run) for run in runs]
    pending = sorted(items, key=lambda item: item[0])
    print(f"{'start':>7} {'end':>7}  item")
    while pending:
        # The next item the runner would take: the highest ranked that is ready
        free = min(range(jobs), key=lambda w: workers[w])
        now = workers[free]
        ready = [item for item in pending if item[1] == "build" or not verilator
                 or built_at.get(build_key(item[2]), float("inf")) <= now]
        if not ready:
            now = min(built_at[build_key(item[2])] for item in pending if item[1] == "run")
            workers[free] = now
            continue
        item = ready[0]
        pending.remove(item)
        seconds = BUILD_SECONDS if item[1] == "build" else expected_seconds(item[2])
        workers[free] = now + seconds
        if item[1] == "build":
            built_at[item[2]] = now + seconds
            name = f"build {item[2][1]} {item[2][2]} {os.path.basename(item[2][0])} {item[2][3]}"
        else:
            run = item[2]
            hint = "" if run["duration"] is not None else " (no duration hint)"
            name = f"{run['name']}.{run['build']}.{run['seed']}{hint}"
        print(f"{now / 60:6.1f}m {(now + seconds) / 60:6.1f}m  {name}")
    print(f"expected total on {jobs} workers: {max(workers) / 60:.0f} minutes")


def run_verilator_lists(runs, options, results):
    """Build each model and run its runs on a shared set of workers. The longest chain
    of build and run goes first, so the slowest runs do not start last."""
    ranks = build_priorities(runs)
    keys = sorted(ranks, key=lambda k: -ranks[k])
    if not options.build_jobs:
        options.build_jobs = max(2, options.jobs // len(keys))
    work = queue.PriorityQueue()
    built = {}
    lock = threading.Lock()
    left = [len(keys) + len(runs)]
    order = itertools.count()
    for key in keys:
        work.put((-ranks[key], next(order), "build", key))

    def worker():
        while True:
            _, _, kind, item = work.get()
            if kind == "stop":
                return
            if kind == "build":
                try:
                    built[item] = verilator_build({"filelist": item[0], "top": item[1], "build": item[2],
                                                   "params": item[3].split()}, options)
                except OSError as error:
                    built[item] = (None, f"verilator build failed: {error}")
                for run in longest_first(r for r in runs if build_key(r) == item):
                    work.put((-expected_seconds(run), next(order), "run", run))
            else:
                outcome = run_verilator(item, options, built)
                with lock:
                    report(outcome, results)
            with lock:
                left[0] -= 1
                if left[0] == 0:
                    for _ in range(options.jobs):
                        work.put((float("inf"), next(order), "stop", None))

    threads = [threading.Thread(target=worker) for _ in range(options.jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--sim")
    parser.add_argument("--random")
    parser.add_argument("--verilator")
    parser.add_argument("--coverage", default="",
                        help="Verilator coverage options, none unless given")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build-jobs", type=int,
                        help="compile jobs of each Verilator build, the jobs shared out unless given")
    parser.add_argument("--timeout-scale", type=float, default=1.0,
                        help="factor on every run's time limit")
    parser.add_argument("--only", help="regular expression on run names")
    parser.add_argument("--plan", action="store_true",
                        help="print the order of the runs and the expected total, run nothing")
    options = parser.parse_args()

    runs = []
    marks = {}
    swaps = {}
    for path in options.lists:
        runs += parse_list(path, marks, swaps)
    check_marks(marks)
    runs = apply_swaps(runs, swaps)
    for run in runs:
        run["timeout"] = int(run["timeout"] * options.timeout_scale)
        # A Verilator run gets at least twice the time it was measured to take
        if options.verilator and run["duration"] is not None:
            run["timeout"] = max(run["timeout"], 2 * run["duration"])
    if options.only:
        runs = [r for r in runs if re.search(options.only, r["name"])]
    if not runs:
        sys.exit("no runs listed")
    if options.plan:
        plan(runs, options.jobs, bool(options.verilator))
        return 0

    results = []
    if options.verilator:
        run_verilator_lists(runs, options, results)
    else:
        with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
            jobs = [pool.submit(run_sim, r, options) for r in longest_first(runs)]
            for job in concurrent.futures.as_completed(jobs):
                report(job.result(), results)

    failed = [r for r in results if r[0] == "FAIL"]
    known = [r for r in results if r[0] == "KNOWN"]
    fixed = [r for r in results if r[0] == "PASS" and r[2]["known"]]
    print(f"{len(results)} runs: {len(results) - len(failed) - len(known)} passed, "
          f"{len(failed)} failed, {len(known)} failed as listed known issues")
    for _, label, _ in fixed:
        print(f"note: {label} is listed as a known issue but passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
