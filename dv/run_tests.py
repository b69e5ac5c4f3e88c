#!/usr/bin/env python3
"""Run a list of testbench runs on the simulator or under Verilator and summarize them."""

import argparse
import concurrent.futures
import hashlib
import os
import re
import shlex
import subprocess
import sys
import time

BUILD_PARAMS = {
    "default": [],
    "no_glonass": ["-GHAS_GLONASS=0"],
    "no_fine": ["-GHAS_FINE_FREQ=0"],
}


def seed_number(name):
    """Seeds have readable names; the number is derived from the name."""
    if name.isdigit():
        return int(name)
    return int(hashlib.sha256(name.encode()).hexdigest()[:7], 16) + 1


def parse_list(path):
    runs = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = shlex.split(line)
            if len(words) < 5:
                sys.exit(f"{path}:{number}: expected name, file list, top, build, seed")
            run = {
                "name": words[0],
                "filelist": words[1],
                "top": words[2],
                "build": words[3],
                "seed": words[4],
                "known": False,
                "random": False,
                "timeout": 900,
                "args": [],
                "params": [],
            }
            if run["build"] not in BUILD_PARAMS:
                sys.exit(f"{path}:{number}: unknown build {run['build']}")
            for word in words[5:]:
                if word == "known":
                    run["known"] = True
                elif word.startswith("random="):
                    run["random"] = word.split("=", 1)[1]
                elif word.startswith("timeout="):
                    run["timeout"] = int(word.split("=", 1)[1])
                elif word.startswith("-G"):
                    run["params"].append(word)
                else:
                    run["args"].append(word)
            runs.append(run)
    return runs


def judge(code, log):
    if code != 0:
        return f"exit {code}"
    if re.search(r"^\s*(FAIL|ERROR)\b|\$error|Assertion failed|%Error", log, re.M):
        return "failure reported"
    if not re.search(r"\bPASS\b", log):
        return "no PASS line"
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
    if os.path.exists(binary):
        return binary, None
    os.makedirs(folder, exist_ok=True)
    command = shlex.split(options.verilator) + [
        "--binary", "--timing", "--assert", "--coverage", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-O2", "-j", str(options.build_jobs), "--Mdir", folder, "--top-module", run["top"], "-f", run["filelist"],
    ] + BUILD_PARAMS[run["build"]] + run["params"]
    with open(os.path.join(folder, "build.log"), "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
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
        return label, run, error, 0.0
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
    return label, run, verdict, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("lists", nargs="+")
    parser.add_argument("--sim")
    parser.add_argument("--random")
    parser.add_argument("--verilator")
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", help="regular expression on run names")
    options = parser.parse_args()
    options.build_jobs = 2

    runs = []
    for path in options.lists:
        runs += parse_list(path)
    if options.only:
        runs = [r for r in runs if re.search(options.only, r["name"])]
    if not runs:
        sys.exit("no runs listed")

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        if options.verilator:
            keys = sorted({build_key(r) for r in runs})
            options.build_jobs = max(2, options.jobs // len(keys))
            built = dict(zip(keys, pool.map(lambda k: verilator_build(
                {"filelist": k[0], "top": k[1], "build": k[2], "params": k[3].split()}, options), keys)))
            jobs = [pool.submit(run_verilator, r, options, built) for r in runs]
        else:
            jobs = [pool.submit(run_sim, r, options) for r in runs]
        for job in concurrent.futures.as_completed(jobs):
            label, run, verdict, seconds = job.result()
            state = "PASS" if verdict is None else ("KNOWN" if run["known"] else "FAIL")
            print(f"{state:5} {label:60} {seconds:7.1f} s {verdict or ''}", flush=True)
            results.append((state, label, run))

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
