#!/usr/bin/env python3
"""Build the testbench configurations of the coverage list or of every test in Verilator
with coverage, run the tests, merge the databases and report line, branch and cover-point figures."""
import argparse
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "coverage"))
from coverage_db import (code_figures, cover_figures, hit_sets, merge, read_exclusions,  # noqa: E402
                         read_points)
from known_issues import ListError, describe, judge, read_known, testbench_errors  # noqa: E402
from run_tests import read_list  # noqa: E402
from scheduling import Scheduler, Tokens  # noqa: E402

OUT = os.path.join(ROOT, "build", "coverage")
# Tests run three folders below the root, as in dv/run_tests.py, because some
# testbenches open their data files at ../../../dv/tests/cases
RUNS = os.path.join(ROOT, "build", "coverage-runs")
COVER_FILE = os.path.join(ROOT, "dv", "coverage", "pvl_cover.sv")
EXCLUDE_FILE = os.path.join(ROOT, "dv", "coverage", "exclusions.list")
TIMES_FILE = os.path.join(ROOT, "dv", "coverage", "run_times.list")
# Tests that make coverage runs, written by dv/coverage/choose_tests.py, and
# those kept by hand beside them
LIST_FILE = os.path.join(ROOT, "dv", "coverage", "ci_tests.list")
EXTRA_FILE = os.path.join(ROOT, "dv", "coverage", "ci_extra.list")
TARGET_PCT = 90.0
# Probes of the top-level testbench and the plusarg that switches each off
TOP_TESTBENCH = "dv/top/tb_top.sv"
PROBES = {"dv/top/tb_eq_probe.sv": "no_eq_probe", "dv/top/tb_pilot_probe.sv": "no_pilot_probe",
          "dv/top/tb_sco_probe.sv": "no_sco_probe"}
TIMEOUT_S = 3600
TOOLS = ["verilator", "verilator_coverage", "gcc", "g++", "make"]
# Covergroups with sample() and the coverage database format of this release
VERILATOR_MIN = (5, 52)
# CPU seconds assumed for a build or test that the times file does not name
DEFAULT_BUILD_S = {"tb_top": 900, "tb_reset": 600, "tb_chest": 300}
DEFAULT_TEST_S = [(r"^top_sco_sweep", 1200), (r"^top_time_target", 900), (r"^top_timestamp", 600),
                  (r"^top_", 120), (r"", 30)]
# Verilate without building, so the C++ compile runs as its own step with its own jobs
BUILD_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "--coverage-line", "--coverage-user",
    "--x-initial", "unique", "--timescale", "1ns/1ps", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "-Wno-MULTIDRIVEN", "-Wno-TIMESCALEMOD", "-Wno-TICKCOUNT",
    # Split the large clock functions so the compile spreads over several jobs
    "--output-split", "20000", "--output-split-cfuncs", "2000",
]
# Keep gcc at -O1 for the clocked code and -O0 for the code run once, which
# builds the top level in minutes
MAKE_FLAGS = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]
# Compiler jobs of one testbench's C++ compile
COMPILE_JOBS = 4
# An initial process with timing controls is one C++ coroutine that --output-split-cfuncs
# cannot split, and tb_top's, with every test task inlined, runs to about 100,000 lines.
# gcc -O1 spends over 200 CPU seconds on that one file, most of it in incremental SSA
# updates after inlining, and the whole build waits for it. A file holding a function
# longer than this is compiled with LARGE_FUNCTION_OPT, without the precompiled header.
LARGE_FUNCTION_LINES = 20000
LARGE_FUNCTION_OPT = "-O0"
MAKE_WRAPPER = "coverage.mk"


def read_chosen(path):
    """Test names of the coverage list, first word of each line."""
    with open(path) as handle:
        return [line.split()[0] for line in handle if line.split() and not line.startswith("#")]


def read_extra(path):
    """Test names of the hand-kept list, each line a name and a reason after a #; None and the
    reason when a line has no reason."""
    names = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text, _, reason = line.partition("#")
            if not text.strip():
                continue
            if len(text.split()) != 1 or not reason.strip():
                return None, f"{os.path.relpath(path, ROOT)}:{number} needs one test name and a reason after #"
            names.append(text.split()[0])
    return names, None


def select_tests(tests, every):
    """The tests to run and a description of where they come from, or None and the reason."""
    if every:
        return tests, f"every test of dv/tests.list ({len(tests)})"
    chosen = set()
    names = []
    for path in (LIST_FILE, EXTRA_FILE):
        name = os.path.relpath(path, ROOT)
        if not os.path.exists(path):
            return None, f"{name} is missing"
        if path == EXTRA_FILE:
            listed, failure = read_extra(path)
            if failure:
                return None, failure
        else:
            listed = read_chosen(path)
        stale = sorted(set(listed) - {test["name"] for test in tests})
        if stale:
            return None, f"{name} names {', '.join(stale)}, which dv/tests.list does not hold"
        chosen |= set(listed)
        names.append(f"{name} ({len(set(listed))})")
    return ([test for test in tests if test["name"] in chosen],
            f"{' and '.join(names)}, {len(chosen)} of the {len(tests)} tests")


def read_times(path):
    """Read NAME SECONDS lines of an earlier pass: test names and build labels."""
    times = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split("#", 1)[0].split()
                if len(words) == 2:
                    times[words[0]] = float(words[1])
    return times


def write_times(path, times):
    with open(path, "w") as handle:
        handle.write("# CPU seconds of each build (by testbench configuration) and test of the last whole\n"
                     "# coverage pass, written by dv/coverage/run_coverage.py --record-times and read to\n"
                     "# start the longest work first\n")
        for name, seconds in sorted(times.items()):
            handle.write(f"{name} {seconds:.0f}\n")


def verilator_version():
    """Version of the verilator on the path as (major, minor), or None."""
    try:
        result = subprocess.run(["verilator", "--version"], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True)
    except OSError:
        return None
    match = re.search(r"Verilator (\d+)\.(\d+)", result.stdout)
    return (int(match.group(1)), int(match.group(2))) if match else None


def run_measured(command, log, cwd=None, timeout=None):
    """Run a command with its output to an open log; return its exit code, CPU seconds
    (its own and its children's) and whether it ran out of time."""
    process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT)
    deadline = None if timeout is None else time.time() + timeout
    timed_out = False
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            break
        if deadline is not None and time.time() > deadline:
            process.kill()
            pid, status, usage = os.wait4(process.pid, 0)
            timed_out = True
            break
        time.sleep(0.2)
    process.returncode = os.waitstatus_to_exitcode(status)
    return process.returncode, usage.ru_utime + usage.ru_stime, timed_out


def take_build_jobs(tokens, build_tokens, wanted):
    """Take up to the wanted jobs from the build share and from all jobs."""
    held = build_tokens.take(wanted)
    taken = tokens.take(held)
    build_tokens.give(held - taken)
    return taken


def split_sources(sources):
    """Split a test's sources into the build (files, lists, defines) and the run (plusargs)."""
    build, run, c_files, random_init = [], [], [], None
    words = iter(sources)
    for word in words:
        if word in ("-f", "-F"):
            build += ["-F", os.path.join(ROOT, next(words))]
        elif word.startswith("@random-init="):
            random_init = word.split("=", 1)[1]
        elif word.startswith(("+define+", "+incdir+", "-G")):
            build.append(word)
        elif word.startswith("+"):
            run.append(word)
        elif word.endswith(".c"):
            c_files.append(os.path.join(ROOT, word))
        else:
            build.append(os.path.join(ROOT, word))
    return build, c_files, run, random_init


def share_probes(build, run):
    """Build every top-level probe into a tb_top test and switch off, by its plusarg, each
    probe that the test does not name, so the tb_top tests share one binary a build."""
    if os.path.join(ROOT, TOP_TESTBENCH) not in build:
        return build, run
    paths = [os.path.join(ROOT, probe) for probe in PROBES]
    off = ["+" + plusarg for probe, plusarg in PROBES.items() if os.path.join(ROOT, probe) not in build]
    return [word for word in build if word not in paths] + paths, run + off


def configurations(tests):
    """Group the tests by testbench configuration, so each is built once."""
    configs = {}
    for test in tests:
        build, c_files, run, random_init = split_sources(test["sources"])
        build, run = share_probes(build, run)
        key = " ".join([test["top"]] + build + c_files)
        label = test["top"] + "_" + hashlib.sha1(key.encode()).hexdigest()[:8]
        config = configs.setdefault(key, {"label": label, "top": test["top"], "build": build,
                                          "c_files": c_files, "tests": []})
        config["tests"].append(dict(test, plusargs=run, random_init=random_init))
    return list(configs.values())


SOURCE_ENDINGS = (".v", ".sv", ".vh", ".svh", ".c", ".h", ".f")


def newest_source():
    """Time of the newest source file that a build can read: RTL, testbenches, file lists and models."""
    newest = 0.0
    for top in ("rtl", "dv"):
        for folder, _, files in os.walk(os.path.join(ROOT, top)):
            for name in files:
                if name.endswith(SOURCE_ENDINGS):
                    newest = max(newest, os.path.getmtime(os.path.join(folder, name)))
    return newest


def verilate_command(config, folder, objects):
    include_dirs = sorted({os.path.dirname(w) for w in config["build"] if w.endswith((".sv", ".v"))})
    return (["verilator"] + BUILD_FLAGS + ["--top-module", config["top"],
            "-Mdir", os.path.join(folder, "obj"), "-o", config["top"], "-I" + os.path.join(ROOT, "rtl")]
            + ["-I" + d for d in include_dirs] + config["build"] + [COVER_FILE] + objects
            + ["-LDFLAGS", "-lm"])


def same_commands(config, folder):
    """Tell whether the last build in a folder ran today's verilate and make commands."""
    objects = [os.path.join(folder, os.path.basename(c)[:-2] + ".o") for c in config["c_files"]]
    try:
        with open(os.path.join(folder, "build.log")) as handle:
            log = handle.read()
    except OSError:
        return False
    make_flags = " ".join(MAKE_FLAGS)
    return (log.startswith(" ".join(verilate_command(config, folder, objects)) + "\n")
            and re.search(f"^compiled with {re.escape(LARGE_FUNCTION_OPT)}: ", log, re.M) is not None
            and re.search(r"^make .* -f " + re.escape(MAKE_WRAPPER) + r" -j \d+ " + re.escape(make_flags) + "$",
                          log, re.M) is not None)


def up_to_date(config, folder, binary, reuse_after):
    """Tell whether the binary is newer than every source and was built with today's commands."""
    if reuse_after is None or not os.path.exists(binary) or os.path.getmtime(binary) <= reuse_after:
        return False
    return same_commands(config, folder)


def large_function_files(obj):
    """The clocked C++ files of a verilated model that hold a function longer than LARGE_FUNCTION_LINES."""
    found = []
    start = re.compile(r"^\S.*\) \{$")
    for name in sorted(os.listdir(obj)):
        if not name.endswith(".cpp") or name.endswith("__Slow.cpp"):
            continue
        longest = lines = 0
        with open(os.path.join(obj, name), errors="replace") as handle:
            for line in handle:
                lines += 1
                if start.match(line):
                    lines = 0
                longest = max(longest, lines)
        if longest > LARGE_FUNCTION_LINES:
            found.append(name)
    return found


def write_make_wrapper(config, obj):
    """Write the makefile that compiles the model with its large-function files set apart."""
    prefix = "V" + config["top"]
    large = large_function_files(obj)
    with open(os.path.join(obj, MAKE_WRAPPER), "w") as handle:
        handle.write(f"include {prefix}.mk\n")
        for name in large:
            target = name[:-4] + ".o"
            # Override OPT_FAST, because the make command's own setting wins over a plain target value
            handle.write(f"{target}: private override OPT_FAST = {LARGE_FUNCTION_OPT}\n"
                         f"{target}: private VK_PCH_I_FAST = -include {prefix}__pch.h\n")
    return large


def build(config, tokens, build_tokens, reuse_after=None):
    """Compile the C models with gcc, verilate the testbench and compile it."""
    folder = os.path.join(OUT, "build", config["label"])
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "build.log")
    binary = os.path.join(folder, "obj", config["top"])
    start = time.time()
    # Keep a binary that is newer than every source, when asked to
    if up_to_date(config, folder, binary, reuse_after):
        return config, True, 0.0, 0.0
    # Start from an empty folder when the commands changed, because make would keep
    # objects compiled with other options
    if not same_commands(config, folder):
        shutil.rmtree(os.path.join(folder, "obj"), ignore_errors=True)
    if os.path.exists(binary):
        os.remove(binary)
    cpu = 0.0
    with open(log_path, "w") as log:
        objects = []
        held = take_build_jobs(tokens, build_tokens, 1)
        try:
            for source in config["c_files"]:
                obj = os.path.join(folder, os.path.basename(source)[:-2] + ".o")
                command = ["gcc", "-O2", "-fPIC", "-c", source, "-o", obj, "-I" + os.path.dirname(source)]
                code, seconds, _ = run_measured(command, log)
                cpu += seconds
                if code != 0:
                    return config, False, time.time() - start, cpu
                objects.append(obj)
            command = verilate_command(config, folder, objects)
            log.write(" ".join(command) + "\n")
            log.flush()
            code, seconds, _ = run_measured(command, log)
            cpu += seconds
            if code != 0:
                return config, False, time.time() - start, cpu
        finally:
            tokens.give(held)
            build_tokens.give(held)
        verilated = time.time() - start
        # Drop precompiled headers, which a build stopped during their compile leaves
        # invalid and the make rules do not redo
        for name in os.listdir(os.path.join(folder, "obj")):
            if name.endswith(".gch"):
                os.remove(os.path.join(folder, "obj", name))
        large = write_make_wrapper(config, os.path.join(folder, "obj"))
        log.write(f"compiled with {LARGE_FUNCTION_OPT}: {' '.join(large) or 'no file'}\n")
        held = take_build_jobs(tokens, build_tokens, COMPILE_JOBS)
        try:
            command = (["make", "-C", os.path.join(folder, "obj"), "-f", MAKE_WRAPPER, "-j", str(held)]
                       + MAKE_FLAGS)
            log.write(" ".join(command) + "\n")
            log.flush()
            code, seconds, _ = run_measured(command, log)
            cpu += seconds
        finally:
            tokens.give(held)
            build_tokens.give(held)
        log.write(f"verilated in {verilated:.0f}s, compiled in {time.time() - start - verilated:.0f}s, "
                  f"{cpu:.0f} CPU seconds\n")
    return config, code == 0 and os.path.exists(binary), time.time() - start, cpu


def run(config, test, tokens):
    """Run one test from its configuration's binary with its own seed and plusargs."""
    folder = os.path.join(RUNS, test["name"])
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    binary = os.path.join(OUT, "build", config["label"], "obj", config["top"])
    # Random start of every register, as the simulator's random-init does for one module.
    # The testbenches draw their stimulus from +seed, the test's own seed, so it
    # matches the simulator's run.
    seed = test["seed"]
    reset = ["+verilator+rand+reset+0"]
    if test["random_init"]:
        seed = test["random_init"].split(":")[-1]
        reset = ["+verilator+rand+reset+2"]
    command = ([binary, "+verilator+seed+" + seed, "+seed=" + test["seed"], "+verilator+error+limit+100000",
                "+verilator+coverage+file+" + os.path.join(folder, "coverage.dat")] + reset + test["plusargs"])
    held = tokens.take(1)
    start = time.time()
    log_path = os.path.join(folder, "log")
    try:
        with open(log_path, "w") as log:
            code, cpu, timed_out = run_measured(command, log, cwd=folder, timeout=TIMEOUT_S)
    finally:
        tokens.give(held)
    with open(log_path, errors="replace") as handle:
        output = handle.read()
    if timed_out:
        output += "\nwall-clock time-out\n"
        code = 124
        with open(log_path, "a") as handle:
            handle.write("wall-clock time-out\n")
    # The error limit keeps a failing test running to its end, so errors are read from the log.
    passed = (code == 0 and re.search(r"^TEST PASSED", output, re.M) is not None
              and re.search(r"^%Error|^\[\d+\] %Error", output, re.M) is None)
    has_data = os.path.exists(os.path.join(folder, "coverage.dat"))
    return test["name"], passed, has_data, time.time() - start, cpu, code, output


def listed_failure(code, output, has_data):
    """Give the error lines of a failing Verilator run and every reason why it did not end on
    its own. Each %Error report of an assertion or $error is an error line, and a bare
    assertion's scope, which names it, is added to its text; a %Fatal, any other %Error or
    %Fatal line, a missing $finish, a time-out, a nonzero exit or a missing database each keep
    the run from being its listed failure."""
    reports = []
    abnormal = []
    for line in output.splitlines():
        report = re.match(r"^(?:\[\d+\] )?%(Error|Fatal)(?:-\w+)?: (.*)$", line)
        if not report:
            continue
        assertion = re.match(r"\S+:\d+: Assertion failed in (\S+): (.*)$", report.group(2))
        if report.group(1) == "Fatal":
            reports.append(("fatal", report.group(2)))
        elif assertion is None:
            abnormal.append(f"Verilator failed: {line}")
        elif assertion.group(2) == "'assert' failed.":
            reports.append(("error", f"{assertion.group(2)} ({assertion.group(1)})"))
        else:
            reports.append(("error", assertion.group(2)))
    errors, closing = testbench_errors(reports)
    abnormal += closing
    if code == 124:
        abnormal.append("wall-clock time-out")
    elif code != 0:
        abnormal.append(f"exit code {code}")
    if re.search(r"^- Verilator: \$finish", output, re.M) is None:
        abnormal.append("no $finish")
    if not has_data:
        abnormal.append("no coverage written")
    return errors, abnormal


def resumable(config, test, reuse_after):
    """Read back a test that passed in an earlier run of the same binary and sources: its
    log and database are newer than the binary, the log has TEST PASSED, Verilator's own
    $finish line and no error. Return the result that run() would give, or None."""
    folder = os.path.join(RUNS, test["name"])
    binary = os.path.join(OUT, "build", config["label"], "obj", config["top"])
    log_path = os.path.join(folder, "log")
    database = os.path.join(folder, "coverage.dat")
    if not all(os.path.exists(path) for path in (binary, log_path, database)):
        return None
    built = max(os.path.getmtime(binary), reuse_after)
    if min(os.path.getmtime(log_path), os.path.getmtime(database)) <= built:
        return None
    with open(log_path, errors="replace") as handle:
        output = handle.read()
    if (re.search(r"^TEST PASSED", output, re.M) is None or re.search(r"^- Verilator: \$finish", output, re.M) is None
            or re.search(r"%Error|%Fatal|time-out", output) is not None):
        return None
    match = re.search(r"^- Verilator: cpu ([0-9.]+) s", output, re.M)
    return test["name"], True, True, 0.0, float(match.group(1)) if match else 0.0, 0, output


def compare_left_out(databases, pattern, exclusions, full_points):
    """Merge the databases of the tests that do not match the pattern and list every point
    or bin that only the matching tests reach. Return that count, or None on a failed merge."""
    kept = [path for path in databases if not re.search(pattern, os.path.basename(os.path.dirname(path)))]
    print(f"Comparison: {len(databases) - len(kept)} databases of tests matching {pattern!r} left out, "
          f"{len(kept)} kept")
    merged = os.path.join(OUT, "merged_without.dat")
    failure = merge(kept, merged)
    if failure:
        print("coverage: verilator_coverage could not merge the kept databases\n" + failure)
        return None
    only = sorted(hit_sets(full_points, exclusions) - hit_sets(read_points(merged), exclusions))
    for key in only:
        print(f"    only with the left-out tests: {' '.join(str(part) for part in key if part != '')}")
    kinds = {kind: sum(1 for key in only if key[0] == kind) for kind in ("line", "branch", "bin")}
    print(f"Comparison: {kinds['line']} line points, {kinds['branch']} branch points and {kinds['bin']} bins "
          f"reached only by the tests matching {pattern!r}")
    return len(only)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="processes at once, builds and tests")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="of those, processes at once for verilating and compiling (default: all)")
    parser.add_argument("--all", action="store_true",
                        help="run every test of dv/tests.list instead of those of dv/coverage/ci_tests.list "
                             "and dv/coverage/ci_extra.list")
    parser.add_argument("--filter", default="", help="run only the tests whose name matches")
    parser.add_argument("--plusargs", default="", help="plusargs added to every test, such as +cover_debug")
    parser.add_argument("--report-only", action="store_true", help="merge and report the databases of the last run")
    parser.add_argument("--compare", default="",
                        help="also list the points and bins that only the tests matching this reach")
    parser.add_argument("--record-times", action="store_true",
                        help="write the build and test times to build/coverage/run_times.list")
    parser.add_argument("--resume", action="store_true",
                        help="with --reuse, keep the passed tests of an earlier run of the same binaries and sources")
    parser.add_argument("--reuse", action="store_true",
                        help="keep a testbench binary newer than every source under rtl/ and dv/ built the same way")
    options = parser.parse_args()
    wall = time.time()
    if options.resume and not options.reuse:
        parser.error("--resume needs --reuse")

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"coverage: {', '.join(missing)} not installed, so coverage cannot run")
        return 1
    version = verilator_version()
    if version is None or version < VERILATOR_MIN:
        print(f"coverage: Verilator {VERILATOR_MIN[0]}.{VERILATOR_MIN[1]:03d} or later is needed, "
              f"found {version}, so coverage cannot run")
        return 1

    selected, source = select_tests(read_list(os.path.join(ROOT, "dv", "tests.list")), options.all)
    if selected is None:
        print(f"coverage: {source}, so coverage cannot run")
        return 1
    tests = [t for t in selected if re.search(options.filter, t["name"])]
    # A test that fails only in Verilator is listed as coverage:NAME, apart from the
    # simulator's known issues
    try:
        known = read_known(os.path.join(ROOT, "dv", "known_issues.list"))
    except (ListError, OSError) as error:
        print(f"coverage: known-issues list: {error}")
        print("0 passed, 1 failed")
        return 1
    known.update({name.split(":", 1)[1]: entry for name, entry in known.items() if name.startswith("coverage:")})
    exclusions = read_exclusions(EXCLUDE_FILE)
    configs = configurations(tests)
    os.makedirs(OUT, exist_ok=True)
    print(f"coverage: {len(tests)} tests from {source} in {len(configs)} testbench configurations", flush=True)

    failures = 0
    passed_count = known_count = failed_count = 0
    databases = []
    if options.report_only:
        for test in tests:
            path = os.path.join(RUNS, test["name"], "coverage.dat")
            if os.path.exists(path):
                databases.append(path)
            else:
                failures += 1
                print(f"NOT RUN {test['name']}: no database in build/coverage-runs")
    else:
        # Builds and runs share --jobs: verilating takes one job, the C++ compile up to
        # COMPILE_JOBS and each test one. Work starts longest path first, by the times
        # of the last recorded pass: a build ranks by its own time and its longest test,
        # so the large testbenches and their long tests start early and short work
        # fills the gaps.
        times = read_times(TIMES_FILE)
        extra = options.plusargs.split()
        tokens = Tokens(options.jobs)
        build_tokens = Tokens(min(options.build_jobs or options.jobs, options.jobs))
        scheduler = Scheduler(options.jobs)
        reuse_after = newest_source() if options.reuse else None
        build_seconds = {}
        build_cpu = {}
        test_seconds = {}
        test_cpu = {}

        def test_time(test):
            if test["name"] in times:
                return times[test["name"]]
            return next(seconds for pattern, seconds in DEFAULT_TEST_S if re.search(pattern, test["name"]))

        for config in configs:
            config["tests"].sort(key=test_time, reverse=True)
            config["name"] = "build:" + min(t["name"] for t in config["tests"])
            path = times.get(config["name"], DEFAULT_BUILD_S.get(config["top"], 120)) + test_time(config["tests"][0])
            scheduler.submit(path, build, config, tokens, build_tokens, reuse_after)
        resumed = []
        while True:
            result = resumed.pop() if resumed else scheduler.next_result()
            if result is None:
                break
            if isinstance(result[0], dict):
                config, ok, seconds, cpu = result
                if seconds > 0:
                    build_seconds[config["name"]] = seconds
                    build_cpu[config["name"]] = cpu
                print(f"{'BUILT' if ok else 'BUILD FAILED'} {config['label']} ({len(config['tests'])} tests) "
                      f"{seconds:.0f}s, {cpu:.0f} CPU s", flush=True)
                if not ok:
                    failures += 1
                    print(f"    log in build/coverage/build/{config['label']}/build.log")
                    continue
                for test in config["tests"]:
                    earlier = resumable(config, test, reuse_after) if options.resume else None
                    if earlier:
                        resumed.append(earlier)
                    else:
                        scheduler.submit(test_time(test), run, config, dict(test, plusargs=test["plusargs"] + extra),
                                         tokens)
                continue
            name, passed, has_data, seconds, cpu, code, output = result
            if seconds == 0.0:
                print(f"RESUMED {name} from build/coverage-runs/{name}", flush=True)
            test_seconds[name] = seconds
            test_cpu[name] = cpu
            if has_data:
                databases.append(os.path.join(RUNS, name, "coverage.dat"))
            if passed and has_data:
                passed_count += 1
                print(f"PASS {name} {seconds:.0f}s, {cpu:.0f} CPU s", flush=True)
            elif name in known:
                # A listed test is KNOWN only when every error line is its listed failure
                errors, abnormal = listed_failure(code, output, has_data)
                listed, used, unmatched = judge(known[name], errors, abnormal)
                notes = describe(listed, used, unmatched, abnormal, errors)
                if listed:
                    known_count += 1
                    print(f"KNOWN {name} {seconds:.0f}s, {cpu:.0f} CPU s, {notes[0]}: {known[name]['reason']}",
                          flush=True)
                else:
                    failures += 1
                    failed_count += 1
                    print(f"FAIL {name} {seconds:.0f}s, {cpu:.0f} CPU s, listed but not as its listed failure, "
                          f"log in build/coverage-runs/{name}/log", flush=True)
                    for line in notes:
                        print(f"    {line}")
            else:
                failures += 1
                failed_count += 1
                reason = "" if has_data else ", no coverage written"
                print(f"FAIL {name} {seconds:.0f}s, {cpu:.0f} CPU s{reason}, log in build/coverage-runs/{name}/log", flush=True)
                for line in output.splitlines()[-10:]:
                    print(f"    {line}")
        run_wall = time.time() - wall
        if build_seconds:
            print(f"Builds: {len(build_seconds)} of {len(configs)} built, {sum(build_cpu.values()) / 60:.0f} CPU "
                  f"minutes, longest {max(build_seconds.values()) / 60:.1f} minutes wall")
        if test_seconds:
            longest = sorted(test_cpu.items(), key=lambda item: -item[1])[:10]
            print(f"Tests: {len(test_cpu)} run, {sum(test_cpu.values()) / 60:.0f} CPU minutes, longest (CPU minutes) "
                  + ", ".join(f"{name} {seconds / 60:.1f}" for name, seconds in longest))
        print(f"Builds and tests: {run_wall / 60:.1f} minutes wall", flush=True)
        if options.record_times:
            times.update(build_cpu)
            times.update(test_cpu)
            write_times(os.path.join(OUT, "run_times.list"), times)
            print("coverage: times written to build/coverage/run_times.list")

    # Merge both builds and every test
    merged = os.path.join(OUT, "merged.dat")
    if not databases:
        print("coverage: no coverage database was written")
        return 1
    failure = merge(databases, merged)
    if failure:
        print("coverage: verilator_coverage could not merge the databases\n" + failure)
        return 1
    points = read_points(merged)
    figures, missed = code_figures(points, exclusions)
    bins = cover_figures(points)
    if options.compare and compare_left_out(databases, options.compare, exclusions, points) is None:
        failures += 1
    # A run of some tests only reports its figures; only the whole list is held to the targets
    partial = bool(options.filter)
    if figures["line"][1] == 0 or figures["branch"][1] == 0 or (not bins and not partial):
        print("coverage: the merged database holds no RTL line, branch or cover-point data")
        return 1

    # Report
    with open(os.path.join(OUT, "missed.txt"), "w") as handle:
        for kind in ("line", "branch"):
            for name, line, comment in missed[kind]:
                handle.write(f"{kind} rtl/{name}:{line} {comment}\n")
    print("Uncovered points by file (all in build/coverage/missed.txt):")
    per_file = {}
    for kind in ("line", "branch"):
        for name, _, _ in missed[kind]:
            per_file[(name, kind)] = per_file.get((name, kind), 0) + 1
    for (name, kind), count in sorted(per_file.items(), key=lambda item: -item[1])[:15]:
        print(f"    rtl/{name}: {count} {kind} points")
    for rule in exclusions:
        if not rule["used"] and not partial:
            failures += 1
            print(f"coverage: exclusion {rule['where']} matches no point, so it is stale")
    print("Cover points:")
    unhit = 0
    for name, count in sorted(bins.items()):
        print(f"    {'HIT ' if count else 'MISS'} {name} {count}")
        if count == 0:
            unhit += 1
    excluded = sum(rule["used"] for rule in exclusions)
    line_pct = 100.0 * figures["line"][0] / figures["line"][1]
    branch_pct = 100.0 * figures["branch"][0] / figures["branch"][1]
    print(f"Line coverage of rtl/: {line_pct:.1f}% ({figures['line'][0]} of {figures['line'][1]} points), "
          f"target {TARGET_PCT:.0f}%")
    print(f"Branch coverage of rtl/: {branch_pct:.1f}% ({figures['branch'][0]} of {figures['branch'][1]} points), "
          f"target {TARGET_PCT:.0f}%")
    print(f"Excluded points: {excluded} ({len(exclusions)} rules in dv/coverage/exclusions.list)")
    print(f"Cover-point bins hit: {len(bins) - unhit} of {len(bins)}")
    print(f"Tests: {passed_count + known_count + failed_count} run of {len(tests)} from {source}, {known_count} "
          f"failed as listed known issues, both builds merged from {len(databases)} databases")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    load = os.getloadavg()
    print(f"coverage: {time.time() - wall:.0f}s wall, {(usage.ru_utime + usage.ru_stime) / 60:.0f} CPU minutes, "
          f"{options.jobs} jobs, load average {load[0]:.1f} {load[1]:.1f} {load[2]:.1f} at the end")
    print(f"{known_count} known-issue tests failed as listed")
    print(f"{passed_count} passed, {failed_count} failed")
    if partial:
        ok = failures == 0
        print(f"coverage: partial run of the tests matching {options.filter!r}, figures not judged")
    else:
        ok = failures == 0 and unhit == 0 and line_pct >= TARGET_PCT and branch_pct >= TARGET_PCT
    if not ok:
        print(f"coverage: FAILED ({failures} build, test or exclusion failures, {unhit} bins unhit, "
              f"line {line_pct:.1f}%, branch {branch_pct:.1f}%)")
    else:
        print("coverage: PASSED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
