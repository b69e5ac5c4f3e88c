#!/usr/bin/env python3
"""Prove one synthesized or routed unit equal to its RTL with eqcheck."""

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Findings of the reference that make an x of the RTL a free choice
X_FINDINGS = {"x", "undriven", "full_case", "parallel_case"}
# Findings that no job of ours can take
REFUSED_FINDINGS = {"stop", "z", "latch"}


def cell_libraries():
    flow_home = os.environ.get("FLOW_HOME", "")
    if not flow_home:
        raise SystemExit("eqcheck_unit: FLOW_HOME is not set")
    lib_dir = Path(flow_home) / "platforms" / "asap7" / "lib" / "NLDM"
    libraries = []
    for group in ("SIMPLE", "AO", "OA", "INVBUF", "SEQ"):
        found = glob.glob(str(lib_dir / f"asap7sc7p5t_{group}_RVT_SS_nldm_2*.lib*"))
        if len(found) != 1:
            raise SystemExit(f"eqcheck_unit: expected one RVT slow library for {group}")
        libraries.append(found[0])
    macros = sorted(glob.glob(str(lib_dir / "fakeram*.lib")) + glob.glob(str(lib_dir / "fakeregfile*.lib")))
    if not macros:
        raise SystemExit("eqcheck_unit: no macro libraries")
    return libraries + macros


def run_logged(command, log_path, cwd=None, timeout=None):
    with open(log_path, "w") as log:
        try:
            return subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=cwd,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None


def top_clocks(netlist, top):
    text = Path(netlist).read_text()
    match = re.search(r"^module\s+" + re.escape(top) + r"\s*\((.*?)\);", text, re.M | re.S)
    if not match:
        raise SystemExit(f"eqcheck_unit: module {top} not found in {netlist}")
    ports = [port.strip().lstrip("\\").split("[")[0] for port in match.group(1).split(",")]
    return sorted({port for port in ports if port.startswith("clk_")})


def read_findings(path):
    kinds = {}
    for line in Path(path).read_text().splitlines():
        words = line.split(None, 1)
        if words:
            kinds.setdefault(words[0], []).append(line)
    return kinds


def yaml_list(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="folder of this unit's run")
    parser.add_argument("--top", required=True)
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--lists", required=True, help="file lists, space separated")
    parser.add_argument("--keep", default="", help="modules kept as their own level")
    parser.add_argument("--budget", type=int, default=1800, help="wall-clock budget of the proof in seconds")
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--reset", default="", help="reset inputs held at the start, as NAME=VALUE, space separated")
    parser.add_argument("--reset-cycles", type=int, default=8, help="ticks for which the reset is held")
    parser.add_argument("--netlist", default="",
                        help="routed netlist to prove instead of the synthesized one; "
                             "the synthesis still runs for its stages, the hints")
    arguments = parser.parse_args()

    work = Path(arguments.work).resolve()
    inputs = work / "in"
    shutil.rmtree(work, ignore_errors=True)
    inputs.mkdir(parents=True)
    result_path = work / "result.txt"
    repository = Path.cwd()
    top = arguments.top
    lists = arguments.lists.split()
    started = time.monotonic()

    def finish(verdict, detail):
        name = f"{top} routed" if arguments.netlist else top
        line = f"{name}: {verdict} ({detail}), {time.monotonic() - started:.0f} s"
        result_path.write_text(line + "\n")
        print(line)
        return 0 if verdict == "equivalent" else 1

    # Synthesis with the inner stages
    synth_status = run_logged(
        ["gatesyn", "tools/synth.tcl", str(inputs), top, top, arguments.sdc, " ".join(lists), "",
         arguments.keep, "medium", str(inputs / "stages")],
        work / "synth.log")
    if synth_status != 0:
        return finish("not run", f"synthesis failed, see {work / 'synth.log'}")
    if "SDC-002" in (work / "synth.log").read_text():
        return finish("not run", "a constraint was not applied (SDC-002)")

    # Candidate: the synthesized netlist, or a routed one of the same RTL
    candidate = f"{top}.v"
    if arguments.netlist:
        routed = Path(arguments.netlist)
        if not routed.is_file():
            return finish("not run", f"{routed} is missing")
        candidate = "routed.v"
        shutil.copyfile(routed, inputs / candidate)

    # Reference
    libraries = cell_libraries()
    reference = ["gatesyn", "ref", "--top", top]
    for library in libraries:
        reference += ["--lib", library]
    if arguments.keep:
        reference.append("--hierarchical")
    reference += ["-o", str(inputs / "ref.v"), "--findings", str(inputs / "ref.findings"),
                  "+incdir+rtl/include"]
    for file_list in lists:
        reference += ["-f", file_list]
    if run_logged(reference, work / "ref.log", cwd=repository) != 0:
        return finish("not run", f"the reference was refused, see {work / 'ref.log'}")
    findings = read_findings(inputs / "ref.findings")
    refused = sorted(REFUSED_FINDINGS & findings.keys())
    if refused:
        return finish("not run", "reference findings " + ", ".join(refused))

    # Job
    clocks = top_clocks(inputs / candidate, top)
    if not clocks:
        return finish("not run", "no clock port found")
    job = [
        "input_paths:",
        f"  - ['in/ref.v', 'in/ref.v.boxes']",
        f"  - ['in/{candidate}', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{top}'",
        f"verilog_design2_top: '{top}'",
        f"liberty_files: {yaml_list(libraries)}",
        "mode: replace",
        "golden_x: " + ("dont_care" if X_FINDINGS & findings.keys() else "free"),
        "coarse_cells: true",
        f"clock: {yaml_list(clocks)}",
        "hints: ['in/stages']",
        f"budget_wall_s: {arguments.budget}",
        f"threads: {arguments.threads}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    if arguments.reset:
        levels = [item.split("=") for item in arguments.reset.split()]
        job.append("reset: {" + ", ".join(f"{name}: {value}" for name, value in levels) + "}")
        job.append(f"reset_cycles: {arguments.reset_cycles}")
    # With several clocks the guard against pulses and crossings cannot hold, so
    # the crossings are left to the constraints and the formal proofs.
    if len(clocks) > 1:
        job.append("control_rule: off")
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    # Proof, in the real folder with the inputs one level below
    # The budget is the checker's own; the time-out only catches a run that ignores it.
    status = run_logged(["eqcheck", "--config", "job.yaml"], work / "run.log", cwd=work,
                        timeout=arguments.budget + 600)
    if status is None:
        return finish("timed out", f"no verdict after {arguments.budget + 600} s")
    verdicts = {0: "equivalent", 1: "not equivalent", 2: "no answer", 3: "candidate refused",
                4: "job refused", 5: "could not run"}
    verdict_line = ""
    for line in (work / "run.log").read_text().splitlines():
        if "Verdict:" in line:
            verdict_line = line.split("Verdict:", 1)[1].strip()
    detail = f"exit {status}"
    if status != 0 and verdict_line:
        detail += ": " + verdict_line[:200]
    return finish(verdicts.get(status, "failed"), detail)


if __name__ == "__main__":
    sys.exit(main())
