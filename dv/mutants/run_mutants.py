#!/usr/bin/env python3
"""Apply each row of the mutant table to a copy of the RTL and run its test.

These are deliberate test bugs. A mutant is killed when its test fails,
including by the testbench's cycle watchdog. A mutant that does not build or
whose test hits the wall-clock limit is not killed. Rows of units that are not
listed in enabled_units.list are reported and skipped, because those units'
own tests do not pass yet.
"""
import argparse
import concurrent.futures
import os
import shutil
import subprocess
import sys

from mutant_table import TABLE, apply, read_rows

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TIMEOUT_S = 900


def read_enabled():
    enabled = set()
    with open(os.path.join(HERE, "enabled_units.list")) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if line:
                enabled.add(line)
    return enabled


def prepare(row):
    copy = os.path.join(ROOT, "build", "mutants", row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(copy, "rtl"))
    for name in ("dv", "tools"):
        os.symlink(os.path.join(ROOT, name), os.path.join(copy, name))
    path = os.path.join(copy, row["file"])
    if not apply(row, path, path):
        return None, "line gone"
    return copy, ""


def run(row):
    copy, problem = prepare(row)
    if copy is None:
        return row, "error", problem
    command = [sys.executable, os.path.join(copy, "dv", "run_tests.py"), "--root", copy,
               "--filter", row["test"], "--jobs", "1", "--build-check"]
    try:
        result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return row, "survived", "wall-clock time-out, not a kill"
    if "BUILD FAILED" in result.stdout:
        return row, "error", "does not build"
    if result.returncode != 0:
        return row, "killed", ""
    return row, "survived", "test passed"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--table", default=TABLE)
    options = parser.parse_args()
    rows = read_rows(options.table)
    enabled = read_enabled()
    active = [r for r in rows if r["unit"] in enabled and not r["status"].startswith("equivalent")]
    proved = [r["id"] for r in rows if r["unit"] in enabled and r["status"].startswith("equivalent")]
    for row in rows:
        if row["unit"] not in enabled:
            print(f"SKIP {row['id']} {row['unit']}: the unit's own tests do not pass yet")
    killed = survived = errors = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for row, verdict, note in pool.map(run, active):
            waived = row["status"].startswith("waived")
            if verdict == "killed":
                killed += 1
            elif waived:
                print(f"WAIVED {row['id']} {row['file']}:{row['line']}: {row['status']}")
                continue
            elif verdict == "survived":
                survived += 1
            else:
                errors += 1
            print(f"{verdict.upper()} {row['id']} {row['file']}:{row['line']} [{row['test']}] {note}", flush=True)
    if proved:
        # Rows marked equivalent are proved again on every run, so a proof that stops holding fails
        result = subprocess.run([sys.executable, os.path.join(HERE, "prove_equivalent.py")] + proved,
                                stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        print(result.stdout, end="")
        if result.returncode != 0:
            errors += 1
    skipped = len([r for r in rows if r["unit"] not in enabled])
    print(f"mutants: {killed} killed, {survived} survived, {len(proved)} proved equivalent, "
          f"{errors} could not run or prove, {skipped} skipped")
    return 0 if survived == 0 and errors == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
