#!/usr/bin/env python3
"""Run the tests of dv/tests.list and print one line a test and a summary."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "tools"))
from known_issues import ListError, describe, judge, read_known, testbench_errors  # noqa: E402
from sim_log import read_log  # noqa: E402
TIMEOUT_S = 900
BUILD_CHECK = False


def read_list(path):
    tests = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split()
            if len(words) < 4:
                sys.exit(f"{path}:{number}: needs name, top, seed and sources")
            tests.append({"name": words[0], "top": words[1], "seed": words[2], "sources": words[3:]})
    return tests


def resolve(word):
    if word.startswith(("+", "-")) or "=" in word:
        return word
    return os.path.join(ROOT, word)


def build_check(test, workdir):
    """Elaborate the test without running it, so a broken build is told apart from a failure."""
    args = [word if word.startswith(("+", "-")) or "=" in word else resolve(word) for word in test["sources"]]
    command = [os.path.join(ROOT, "tools", "sim.sh"), test["top"], test["seed"], "--lint-only"] + args
    result = subprocess.run(command, cwd=workdir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    return result.returncode == 0


def run(test):
    workdir = os.path.join(ROOT, "build", "test", test["name"])
    os.makedirs(workdir, exist_ok=True)
    args = []
    for word in test["sources"]:
        if word == "-f":
            args.append(word)
        else:
            args.append(resolve(word))
    if BUILD_CHECK and not build_check(test, workdir):
        return test["name"], False, 0.0, 1, "BUILD FAILED\n"
    command = [os.path.join(ROOT, "tools", "sim.sh"), test["top"], test["seed"]] + args
    start = time.time()
    try:
        result = subprocess.run(command, cwd=workdir, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, timeout=TIMEOUT_S, text=True)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        output, code = (error.stdout or "") + "\nwall-clock time-out\n", 124
    with open(os.path.join(workdir, "log"), "w") as handle:
        handle.write(output)
    # A test passes only on exit 0 and its own closing TEST PASSED line.
    passed = code == 0 and re.search(r"^TEST PASSED", output, re.M) is not None
    return test["name"], passed, time.time() - start, code, output


def listed_failure(code, output):
    """Give the error lines of a failing run and every reason why it did not end on its own.

    An error line is a $error or failed assertion of the run, other than the testbench's
    closing TEST FAILED line. A $fatal (the watchdog among them), a failure of the simulator
    itself, a build failure, a time-out, an exit code other than the simulator's 1 for an
    error, and a missing closing line each keep the run from being its listed failure."""
    reports, failures = read_log(output)
    errors, abnormal = testbench_errors([(severity, message) for severity, message, _ in reports])
    abnormal += [f"the simulator failed: {line}" for line in failures]
    if output.startswith("BUILD FAILED"):
        abnormal.append("the build failed")
    elif code == 124:
        abnormal.append("wall-clock time-out")
    elif code != 1:
        abnormal.append(f"exit code {code}")
    return errors, abnormal


def main():
    global ROOT, BUILD_CHECK
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--filter", default="")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--root", default=ROOT, help="repository copy to test, for mutants")
    parser.add_argument("--build-check", action="store_true", help="elaborate each test before running it")
    options = parser.parse_args()
    default_list = parser.get_default("list")
    ROOT = os.path.abspath(options.root)
    BUILD_CHECK = options.build_check

    # Take the copy's own list when a copy is tested without a list of its own
    if options.list == default_list:
        options.list = os.path.join(ROOT, "dv", "tests.list")

    tests = [t for t in read_list(options.list) if re.search(options.filter, t["name"])]
    try:
        known = read_known(os.path.join(ROOT, "dv", "known_issues.list"))
    except (ListError, OSError) as error:
        print(f"known-issues list: {error}")
        print("0 passed, 1 failed")
        return 1
    if not tests:
        print("no test matches")
        print("0 passed, 1 failed")
        return 1

    passed = failed = known_failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for name, ok, seconds, code, output in pool.map(run, tests):
            if ok:
                passed += 1
                note = " (listed as a known issue, now passing)" if name in known else ""
                print(f"PASS {name} {seconds:.0f}s{note}", flush=True)
                continue
            # A listed test is KNOWN only when every error line is its listed failure
            if name in known:
                errors, abnormal = listed_failure(code, output)
                verdict, used, unmatched = judge(known[name], errors, abnormal)
                notes = describe(verdict, used, unmatched, abnormal, errors)
                if verdict:
                    known_failed += 1
                    print(f"KNOWN {name} {seconds:.0f}s, {notes[0]}: {known[name]['reason']}", flush=True)
                    continue
                failed += 1
                print(f"FAIL {name} {seconds:.0f}s, listed but not as its listed failure, log in build/test/{name}/log",
                      flush=True)
                if output.startswith("BUILD FAILED"):
                    print("BUILD FAILED")
                for line in notes:
                    print(f"    {line}")
                continue
            failed += 1
            print(f"FAIL {name} {seconds:.0f}s, log in build/test/{name}/log", flush=True)
            if output.startswith("BUILD FAILED"):
                print("BUILD FAILED")
            for line in output.splitlines()[-15:]:
                print(f"    {line}")
    print(f"{known_failed} known-issue tests failed as listed")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
