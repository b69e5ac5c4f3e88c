#!/usr/bin/env python3
"""The test runner counts a run of a known issue as KNOWN only when it fails as listed."""

import argparse
import os
import re
import shutil
import subprocess
import sys

# Faults planted in a copy of the top-level testbench, each switched on by a plusarg of
# the copy alone. Every replacement must find its text exactly once.
PLANTS = [
    ("tb_top.sv", "  task automatic finish_test();\n",
     "  bit planted_fire;\n"
     "  planted_check :\n"
     "  assert property (@(posedge clk_core) !planted_fire) else $error(\"planted check fired\");\n"
     "\n"
     "  task automatic finish_test();\n"),
    ("tb_top.sv", "    model_errors = kap_dpi_check();\n",
     "    if ($test$plusargs(\"PLANT_LISTED\")) fail(\"listed: carrier lost\");\n"
     "    if ($test$plusargs(\"PLANT_UNLISTED\")) fail(\"unlisted: record dropped\");\n"
     "    if ($test$plusargs(\"PLANT_SCOREBOARD\") && records.size() > 0)\n"
     "      records[0][0][50] = ~records[0][0][50];\n"
     "    if ($test$plusargs(\"PLANT_ASSERTION\")) begin\n"
     "      planted_fire = 1'b1;\n"
     "      @(negedge clk_core);\n"
     "      @(negedge clk_core);\n"
     "      planted_fire = 1'b0;\n"
     "    end\n"
     "    if ($test$plusargs(\"PLANT_HANG\")) begin\n"
     "      time_limit_ps = $time;\n"
     "      forever @(negedge clk_core);\n"
     "    end\n"
     "    if ($test$plusargs(\"PLANT_STALL\")) begin\n"
     "      time_limit_ps = 64'h7FFF_FFFF_FFFF_FFFF;\n"
     "      forever @(negedge clk_core);\n"
     "    end\n"
     "    model_errors = kap_dpi_check();\n"),
    ("kap_tb_pkg.sv", "          kap_dpi_read(t_ar, t_r, int'(addr), int'(data), resp);\n",
     "          if (addr == REG_STATUS && $test$plusargs(\"PLANT_MODEL\")) data[3] = ~data[3];\n"
     "          kap_dpi_read(t_ar, t_r, int'(addr), int'(data), resp);\n"),
]

# Runs of the copy: seed, options and plusargs, and the state the runner must give. The
# hang meets the testbench's own time limit and the stall the runner's. The stall's
# duration= only makes the runner start it first, so its time limit runs beside the
# other runs.
RUN = "one_channel  {filelist}  tb_top  default  {seed}  {options}\n"
LISTED = 'known errors="^listed: "'
ACCEPTED = [
    ("listed", f"{LISTED} +PLANT_LISTED", "KNOWN"),
    ("clean", "known", "PASS"),
]
REFUSED = [
    ("unlisted", f"{LISTED} +PLANT_UNLISTED", "FAIL"),
    ("model", f"{LISTED} +PLANT_LISTED +PLANT_MODEL", "FAIL"),
    ("scoreboard", f"{LISTED} +PLANT_LISTED +PLANT_SCOREBOARD", "FAIL"),
    ("assertion", f"{LISTED} +PLANT_LISTED +PLANT_ASSERTION", "FAIL"),
    ("hang", f"{LISTED} +PLANT_LISTED +PLANT_HANG", "FAIL"),
    ("stall", f"{LISTED} timeout=60 duration=1000 +PLANT_LISTED +PLANT_STALL", "FAIL"),
]


def copy_testbench(folder):
    """dv/tb copied with the plants, and file lists that name the copy."""
    tb = os.path.join(folder, "tb")
    shutil.rmtree(tb, ignore_errors=True)
    shutil.copytree("dv/tb", tb)
    for name, old, new in PLANTS:
        path = os.path.join(tb, name)
        with open(path) as handle:
            text = handle.read()
        if text.count(old) != 1:
            sys.exit(f"FAIL cannot plant in {path}: {old.strip()!r} found {text.count(old)} times")
        with open(path, "w") as handle:
            handle.write(text.replace(old, new))
    for name in ("tb_top.f", "tb_top_ch4.f"):
        path = os.path.join(tb, name)
        with open(path) as handle:
            text = handle.read()
        text = text.replace("dv/tb/", tb + "/").replace("+incdir+dv/tb\n", f"+incdir+{tb}\n")
        if re.search(r"dv/tb\b", text):
            sys.exit(f"FAIL {path} still names dv/tb")
        with open(path, "w") as handle:
            handle.write(text)
    return os.path.join(tb, "tb_top_ch4.f")


def run_list(name, cases, filelist, folder, options):
    """One runner call on a list of the cases. Returns the problems found."""
    path = os.path.join(folder, name + ".list")
    with open(path, "w") as handle:
        for seed, run_options, _ in cases:
            handle.write(RUN.format(filelist=filelist, seed=seed, options=run_options))
    command = [sys.executable, options.runner, "--sim", options.sim, "--build", folder,
               "--jobs", str(options.jobs), path]
    if options.random:
        command[4:4] = ["--random", options.random]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    print(result.stdout, end="", flush=True)

    problems = []
    states = {label: state for state, label in
              re.findall(r"^(PASS|FAIL|KNOWN)\s+(\S+)\s+[\d.]+ s", result.stdout, re.M)}
    for seed, _, wanted in cases:
        label = f"one_channel.default.{seed}"
        if label not in states:
            problems.append(f"{label}: no result from the runner")
        elif states[label] != wanted:
            problems.append(f"{label}: {states[label]}, expected {wanted}")
    code = 1 if any(wanted == "FAIL" for _, _, wanted in cases) else 0
    if result.returncode != code:
        problems.append(f"runner on {path} exited {result.returncode}, expected {code}")
    return problems


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--random")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--runner", default="dv/run_tests.py")
    options = parser.parse_args()

    folder = os.path.join(options.build, "known_check")
    os.makedirs(folder, exist_ok=True)
    filelist = copy_testbench(folder)

    # The accepted runs go first, so the copy is compiled before the stall's time limit runs
    problems = run_list("accepted", ACCEPTED, filelist, folder, options)
    problems += run_list("refused", REFUSED, filelist, folder, options)
    for problem in problems:
        print("FAIL " + problem)
    if problems:
        print(f"FAIL known-run check: {len(problems)} problems")
        return 1
    print(f"PASS known-run check: {len(ACCEPTED)} runs accepted and {len(REFUSED)} refused, "
          "as expected")
    return 0


if __name__ == "__main__":
    sys.exit(main())
