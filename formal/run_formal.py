#!/usr/bin/env python3
"""Run every SymbiYosys proof under formal/ and print one line per proof."""

import argparse
import concurrent.futures
import configparser
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
from known_issues import ListError, describe, judge, read_known  # noqa: E402
FORMAL = ROOT / "formal"
BUILD = ROOT / "build" / "formal"
SOLVER_TOOLS = {
    "yices": "yices-smt2",
    "bitwuzla": "bitwuzla",
    "boolector": "boolector",
    "z3": "z3",
}


def proof_tasks(sby_file):
    """List the tasks of one .sby file, or the file alone when it has none."""
    tasks = []
    section = None
    for line in sby_file.read_text().splitlines():
        header = re.match(r"^\[(\w+)\]", line)
        if header:
            section = header.group(1)
            continue
        if section == "tasks" and line.strip() and not line.startswith("#"):
            tasks.append(line.split()[0].rstrip(":"))
    return tasks or [None]


def failed_assertions(log):
    """List the assertions that the counterexamples of a failing proof break, once each.
    An induction trace is left out, because its start state need not be reachable."""
    names = []
    induction = False
    for line in log.read_text(errors="replace").splitlines():
        trace = re.search(r"summary: counterexample trace( \[(\w+)\])?:", line)
        if trace:
            induction = trace.group(2) == "induction"
            continue
        found = re.search(r"summary:\s+failed assertion (.*)$", line)
        if found and not induction and found.group(1) not in names:
            names.append(found.group(1))
    return names


def needed_tools(sby_files):
    """Name the programs that the engines of the proofs call."""
    tools = {"sby", "yosys", "yosys-smtbmc", "yosys-abc"}
    for sby_file in sby_files:
        text = sby_file.read_text()
        for solver, program in SOLVER_TOOLS.items():
            if re.search(r"smtbmc.*\b%s\b" % solver, text):
                tools.add(program)
    return sorted(tools)


def run_proof(sby_file, task):
    """Run one proof and return its name, result and time."""
    name = sby_file.stem if task is None else "%s_%s" % (sby_file.stem, task)
    workdir = BUILD / name
    log = BUILD / (name + ".log")
    command = ["sby", "-f", "-d", str(workdir.relative_to(ROOT)), str(sby_file.relative_to(ROOT))]
    if task is not None:
        command.append(task)
    start = time.monotonic()
    with open(log, "w") as log_file:
        process = subprocess.run(command, cwd=ROOT, stdout=log_file, stderr=subprocess.STDOUT)
    elapsed = time.monotonic() - start
    status_file = workdir / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if process.returncode != 0 and status == "PASS":
        status = "ERROR"
    return name, status, elapsed, log


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--filter", default="", help="run only proofs whose name matches")
    args = parser.parse_args()

    sby_files = sorted(FORMAL.glob("*.sby"))
    if not sby_files:
        print("formal: no proofs found under formal/")
        return 1
    missing = [tool for tool in needed_tools(sby_files) if shutil.which(tool) is None]
    if missing:
        print("formal: missing tools %s, so the proofs cannot run" % " ".join(missing))
        return 1

    BUILD.mkdir(parents=True, exist_ok=True)
    proofs = []
    for sby_file in sby_files:
        for task in proof_tasks(sby_file):
            name = sby_file.stem if task is None else "%s_%s" % (sby_file.stem, task)
            if re.search(args.filter, name):
                proofs.append((sby_file, task))
    if not proofs:
        print("formal: no proof matches %r" % args.filter)
        return 1
    print("formal: %d proofs on %d jobs" % (len(proofs), args.jobs), flush=True)

    try:
        known = read_known(ROOT / "dv" / "known_issues.list")
    except (ListError, OSError) as error:
        print("formal: known-issues list: %s" % error)
        print("0 passed, 1 failed")
        return 1
    failures = 0
    known_failures = 0
    start = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_proof, sby_file, task) for sby_file, task in proofs]
        for future in concurrent.futures.as_completed(futures):
            name, status, elapsed, log = future.result()
            note = "" if status == "PASS" else "  (%s, log %s)" % (status, log.relative_to(ROOT))
            # A listed proof is KNOWN only when it failed on listed assertions alone; an
            # error, time-out or undecided proof never is
            entry = known.get("formal:" + name)
            if status == "PASS":
                verdict = "PASS"
                if entry:
                    note = "  (listed as a known issue, now passing)"
            elif entry:
                abnormal = [] if status == "FAIL" else ["status %s" % status]
                errors = failed_assertions(log) if status == "FAIL" else []
                listed, used, unmatched = judge(entry, errors, abnormal)
                lines = describe(listed, used, unmatched, abnormal, errors)
                if listed:
                    verdict = "KNOWN"
                    known_failures += 1
                    note += "  %s: %s" % (lines[0], entry["reason"])
                else:
                    verdict = "FAIL"
                    failures += 1
                    note += "".join("\n    " + line for line in lines)
            else:
                verdict = "FAIL"
                failures += 1
            print("%-5s  %-32s %7.1f s%s" % (verdict, name, elapsed, note), flush=True)

    passed = len(proofs) - failures - known_failures
    print("formal: %d of %d proofs passed, %d failed as listed in the known-issues list, in %.0f s" %
          (passed, len(proofs), known_failures, time.monotonic() - start))
    print("%d passed, %d failed" % (passed, failures))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
