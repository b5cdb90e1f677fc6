#!/usr/bin/env python3
"""Build every testbench configuration of dv/tests.list in Verilator with coverage,
run its tests, merge the databases and report line, branch and cover-point figures."""
import argparse
import concurrent.futures
import hashlib
import os
import re
import resource
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import read_known, read_list  # noqa: E402

OUT = os.path.join(ROOT, "build", "coverage")
# Tests run three folders below the root, as in dv/run_tests.py, because some
# testbenches open their data files at ../../../dv/tests/cases
RUNS = os.path.join(ROOT, "build", "coverage-runs")
COVER_FILE = os.path.join(ROOT, "dv", "coverage", "pvl_cover.sv")
EXCLUDE_FILE = os.path.join(ROOT, "dv", "coverage", "exclusions.list")
TARGET_PCT = 90.0
TIMEOUT_S = 1500
TOOLS = ["verilator", "verilator_coverage", "gcc"]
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


class Tokens:
    """Shares the allowed number of concurrent jobs between builds and test runs."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.condition = threading.Condition()

    def take(self, wanted):
        """Take up to the wanted number of jobs, at least one, without waiting for more than one."""
        with self.condition:
            while self.free < 1:
                self.condition.wait()
            taken = min(wanted, self.free)
            self.free -= taken
        return taken

    def give(self, count):
        with self.condition:
            self.free += count
            self.condition.notify_all()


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


def configurations(tests):
    """Group the tests by testbench configuration, so each is built once."""
    configs = {}
    for test in tests:
        build, c_files, run, random_init = split_sources(test["sources"])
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


def up_to_date(config, folder, binary, reuse_after):
    """Tell whether the binary is newer than every source and was built with today's commands."""
    if reuse_after is None or not os.path.exists(binary) or os.path.getmtime(binary) <= reuse_after:
        return False
    objects = [os.path.join(folder, os.path.basename(c)[:-2] + ".o") for c in config["c_files"]]
    try:
        with open(os.path.join(folder, "build.log")) as handle:
            log = handle.read()
    except OSError:
        return False
    make_flags = " ".join(MAKE_FLAGS)
    return (log.startswith(" ".join(verilate_command(config, folder, objects)) + "\n")
            and re.search(r"^make .* " + re.escape(make_flags) + "$", log, re.M) is not None)


def build(config, tokens, build_tokens, reuse_after=None):
    """Compile the C models with gcc, verilate the testbench and compile it."""
    folder = os.path.join(OUT, "build", config["label"])
    os.makedirs(folder, exist_ok=True)
    log_path = os.path.join(folder, "build.log")
    binary = os.path.join(folder, "obj", config["top"])
    start = time.time()
    # Keep a binary that is newer than every source, when asked to
    if up_to_date(config, folder, binary, reuse_after):
        return config, True, 0.0
    if os.path.exists(binary):
        os.remove(binary)
    with open(log_path, "w") as log:
        objects = []
        held = take_build_jobs(tokens, build_tokens, 1)
        try:
            for source in config["c_files"]:
                obj = os.path.join(folder, os.path.basename(source)[:-2] + ".o")
                command = ["gcc", "-O2", "-fPIC", "-c", source, "-o", obj, "-I" + os.path.dirname(source)]
                if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
                    return config, False, time.time() - start
                objects.append(obj)
            command = verilate_command(config, folder, objects)
            log.write(" ".join(command) + "\n")
            log.flush()
            if subprocess.run(command, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
                return config, False, time.time() - start
        finally:
            tokens.give(held)
            build_tokens.give(held)
        verilated = time.time() - start
        held = take_build_jobs(tokens, build_tokens, COMPILE_JOBS)
        try:
            command = (["make", "-C", os.path.join(folder, "obj"), "-f", "V" + config["top"] + ".mk",
                        "-j", str(held)] + MAKE_FLAGS)
            log.write(" ".join(command) + "\n")
            log.flush()
            result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT)
        finally:
            tokens.give(held)
            build_tokens.give(held)
        log.write(f"verilated in {verilated:.0f}s, compiled in {time.time() - start - verilated:.0f}s\n")
    return config, result.returncode == 0 and os.path.exists(binary), time.time() - start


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
    try:
        result = subprocess.run(command, cwd=folder, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                timeout=TIMEOUT_S, text=True, errors="replace")
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        output = (error.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = 124
    finally:
        tokens.give(held)
    with open(os.path.join(folder, "log"), "w") as handle:
        handle.write(output)
    # The error limit keeps a failing test running to its end, so errors are read from the log.
    passed = (code == 0 and re.search(r"^TEST PASSED", output, re.M) is not None
              and re.search(r"^%Error|^\[\d+\] %Error", output, re.M) is None)
    has_data = os.path.exists(os.path.join(folder, "coverage.dat"))
    return test["name"], passed, has_data, time.time() - start, output


def read_exclusions(path):
    """Read FILE:FIRST[-LAST] KIND REASON lines; every line needs a reason."""
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(line|branch|all)\s+(\S.*)$", text)
            if not match:
                sys.exit(f"{path}:{number}: needs FILE:LINE[-LINE], line, branch or all, and a reason")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            exclusions.append({"file": match.group(1), "first": first, "last": last, "kind": match.group(4),
                               "reason": match.group(5), "used": 0, "where": f"{path}:{number}"})
    return exclusions


def read_points(path):
    """Read the merged database into (keys, count) pairs."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for line in handle:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def code_figures(points, exclusions):
    """Line and branch coverage of rtl/, each point merged over its instances."""
    rtl = os.path.join(ROOT, "rtl") + os.sep
    merged = {}
    for fields, count in points:
        kind = fields.get("t")
        path = os.path.abspath(fields.get("f", ""))
        if kind not in ("line", "branch") or not path.startswith(rtl):
            continue
        key = (kind, path[len(rtl):], int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count
    figures = {"line": [0, 0], "branch": [0, 0]}
    missed = {"line": [], "branch": []}
    for (kind, name, line, _, comment), count in sorted(merged.items()):
        rule = next((e for e in exclusions if e["file"] == name and e["first"] <= line <= e["last"]
                     and e["kind"] in (kind, "all")), None)
        if rule:
            rule["used"] += 1
            continue
        figures[kind][1] += 1
        if count > 0:
            figures[kind][0] += 1
        else:
            missed[kind].append((name, line, comment))
    return figures, missed


def cover_figures(points):
    """Hits of every covergroup bin, summed over builds and tests."""
    bins = {}
    for fields, count in points:
        if fields.get("t") == "covergroup":
            name = fields["page"].split("/", 1)[1] + "." + fields["h"].split(".", 1)[1]
            bins[name] = bins.get(name, 0) + count
    return bins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2, help="processes at once, builds and tests")
    parser.add_argument("--build-jobs", type=int, default=0,
                        help="of those, processes at once for verilating and compiling (default: all)")
    parser.add_argument("--filter", default="", help="run only the tests whose name matches")
    parser.add_argument("--plusargs", default="", help="plusargs added to every test, such as +cover_debug")
    parser.add_argument("--report-only", action="store_true", help="merge and report the databases of the last run")
    parser.add_argument("--reuse", action="store_true",
                        help="keep a testbench binary newer than every source under rtl/ and dv/ built the same way")
    options = parser.parse_args()
    wall = time.time()

    missing = [tool for tool in TOOLS if shutil.which(tool) is None]
    if missing:
        print(f"coverage: {', '.join(missing)} not installed, so coverage cannot run")
        return 1

    tests = [t for t in read_list(os.path.join(ROOT, "dv", "tests.list")) if re.search(options.filter, t["name"])]
    known = read_known(os.path.join(ROOT, "dv", "known_issues.list"))
    exclusions = read_exclusions(EXCLUDE_FILE)
    configs = configurations(tests)
    os.makedirs(OUT, exist_ok=True)
    print(f"coverage: {len(tests)} tests in {len(configs)} testbench configurations", flush=True)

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
        # Build the large configurations first and run each configuration's tests as
        # soon as its binary is ready. Builds and runs share --jobs: verilating takes
        # one job, the C++ compile up to COMPILE_JOBS and each test one.
        configs.sort(key=lambda c: (c["top"] not in ("tb_top", "tb_reset", "tb_chest"), -len(c["tests"])))
        extra = options.plusargs.split()
        tokens = Tokens(options.jobs)
        build_tokens = Tokens(min(options.build_jobs or options.jobs, options.jobs))
        builders = concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs)
        runners = concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs)
        reuse_after = newest_source() if options.reuse else None
        pending = {builders.submit(build, c, tokens, build_tokens, reuse_after) for c in configs}
        while pending:
            finished, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in finished:
                result = future.result()
                if isinstance(result[0], dict):
                    config, ok, seconds = result
                    print(f"{'BUILT' if ok else 'BUILD FAILED'} {config['label']} ({len(config['tests'])} tests) "
                          f"{seconds:.0f}s", flush=True)
                    if not ok:
                        failures += 1
                        print(f"    log in build/coverage/build/{config['label']}/build.log")
                        continue
                    for test in config["tests"]:
                        pending.add(runners.submit(run, config, dict(test, plusargs=test["plusargs"] + extra), tokens))
                    continue
                name, passed, has_data, seconds, output = result
                if has_data:
                    databases.append(os.path.join(RUNS, name, "coverage.dat"))
                if passed and has_data:
                    passed_count += 1
                    print(f"PASS {name} {seconds:.0f}s", flush=True)
                elif name in known and has_data:
                    known_count += 1
                    print(f"KNOWN {name} {seconds:.0f}s: {known[name]}", flush=True)
                else:
                    failures += 1
                    failed_count += 1
                    reason = "" if has_data else ", no coverage written"
                    print(f"FAIL {name} {seconds:.0f}s{reason}, log in build/coverage-runs/{name}/log", flush=True)
                    for line in output.splitlines()[-10:]:
                        print(f"    {line}")
        builders.shutdown()
        runners.shutdown()

    # Merge both builds and every test
    merged = os.path.join(OUT, "merged.dat")
    if not databases:
        print("coverage: no coverage database was written")
        return 1
    result = subprocess.run(["verilator_coverage", "--write", merged] + databases,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        print("coverage: verilator_coverage could not merge the databases\n" + result.stdout)
        return 1
    points = read_points(merged)
    figures, missed = code_figures(points, exclusions)
    bins = cover_figures(points)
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
    print(f"Tests: {passed_count + known_count + failed_count} run of {len(tests)}, {known_count} failed as "
          f"listed known issues, both builds merged from {len(databases)} databases")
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
