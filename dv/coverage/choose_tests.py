#!/usr/bin/env python3
"""Choose the tests of make coverage"""
import argparse
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "coverage"))
from coverage_db import hit_sets, read_exclusions, read_points, test_cpu  # noqa: E402
from run_coverage import (DEFAULT_BUILD_S, EXCLUDE_FILE, EXTRA_FILE, LIST_FILE, OUT, RUNS,  # noqa: E402
                          configurations, read_extra, verilate_command)
from run_tests import read_list  # noqa: E402

BUILD_CPU = re.compile(r"^verilated in \d+s, compiled in \d+s, (\d+) CPU seconds$", re.M)
# CPU seconds of a unit testbench build that no build log of this copy gives
DEFAULT_UNIT_BUILD_S = 60


def command_key(command, root):
    """A verilate command with its copy's root taken out and its build folder dropped, so
    builds of the same sources in two copies of the repository compare equal."""
    words = [w.replace(root + "/", "") for w in command.split() if "/build/coverage/build/" not in w]
    return " ".join(words)


def read_build_logs(folders):
    """CPU seconds of every build log under the given build folders, by command key."""
    seconds = {}
    for folder in folders:
        root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(folder))))
        for label in sorted(os.listdir(folder)) if os.path.isdir(folder) else []:
            try:
                with open(os.path.join(folder, label, "build.log")) as handle:
                    log = handle.read()
            except OSError:
                continue
            match = BUILD_CPU.search(log)
            if match and int(match.group(1)) > 0:
                seconds.setdefault(command_key(log.split("\n", 1)[0], root), float(match.group(1)))
    return seconds


def build_cpu(config, measured):
    """CPU seconds of a build from a build log of the same command, else a default by testbench."""
    folder = os.path.join(OUT, "build", config["label"])
    objects = [os.path.join(folder, os.path.basename(c)[:-2] + ".o") for c in config["c_files"]]
    key = command_key(" ".join(verilate_command(config, folder, objects)), ROOT)
    if key in measured:
        return measured[key], True
    return float(DEFAULT_BUILD_S.get(config["top"], DEFAULT_UNIT_BUILD_S)), False


def read_pass(tests, folders, exclusions):
    """Hit set and CPU seconds of every test, from the first folder that holds its run."""
    runs = {}
    for test in tests:
        name = test["name"]
        folder = next((f for f in folders if os.path.exists(os.path.join(f, name, "coverage.dat"))), None)
        if folder is None:
            sys.exit(f"choose: no database of {name} in {', '.join(folders)}, so the pass is not whole")
        cpu = test_cpu(os.path.join(folder, name, "log"))
        if cpu is None:
            sys.exit(f"choose: no CPU time in {os.path.join(folder, name, 'log')}")
        hits = hit_sets(read_points(os.path.join(folder, name, "coverage.dat")), exclusions)
        runs[name] = {"cpu": cpu, "hits": hits, "folder": folder}
        print(f"read {name}: {len(hits)} points and bins, {cpu:.0f} CPU s", flush=True)
    return runs


def choose(tests, runs, config_of, build_seconds, target, kept):
    """Start from the kept tests, pick the others greedily by newly reached points per CPU
    second, counting a build's CPU time with the first test that needs it, then drop every
    picked test that the rest cover."""
    chosen = list(kept)
    reached = set().union(*(runs[n]["hits"] for n in kept)) & target
    built = {config_of[n] for n in kept}
    while reached != target:
        def gain(name):
            cost = runs[name]["cpu"] + (0.0 if config_of[name] in built else build_seconds[config_of[name]])
            return len((runs[name]["hits"] & target) - reached) / max(cost, 1.0)
        best = max((t["name"] for t in tests if t["name"] not in chosen), key=gain)
        chosen.append(best)
        built.add(config_of[best])
        reached |= runs[best]["hits"] & target
    for name in sorted((n for n in chosen if n not in kept), key=lambda n: -runs[n]["cpu"]):
        others = [n for n in chosen if n != name]
        if set().union(*(runs[n]["hits"] for n in others)) >= target:
            chosen = others
    return chosen


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--runs", action="append", default=[],
                        help="folder of a pass's test runs, searched in the order given (default build/coverage-runs)")
    parser.add_argument("--builds", action="append", default=[],
                        help="folder of a pass's build logs, after build/coverage/build, for the build times")
    parser.add_argument("--commit", required=True, help="commit of the RTL and testbenches that the pass ran")
    parser.add_argument("--without", default="",
                        help="leave the tests matching out of the choice, for a pass that lacks them, and name them "
                             "in the list's header")
    parser.add_argument("--max-test-cpu", type=float, default=0.0,
                        help="choose no test longer than this many CPU seconds, and name in the list's header "
                             "every point that only the longer tests reach (default: no limit)")
    parser.add_argument("--output", default=LIST_FILE)
    options = parser.parse_args()
    folders = [os.path.abspath(f) for f in options.runs] or [RUNS]

    every = read_list(os.path.join(ROOT, "dv", "tests.list"))
    tests = [t for t in every if not (options.without and re.search(options.without, t["name"]))]
    left_out = [t["name"] for t in every if t not in tests]
    # Keep the hand-kept tests, which the pass must hold
    kept, failure = read_extra(EXTRA_FILE)
    if failure:
        sys.exit(f"choose: {failure}")
    missing = sorted(set(kept) - {t["name"] for t in tests})
    if missing:
        sys.exit(f"choose: {os.path.relpath(EXTRA_FILE, ROOT)} names {', '.join(missing)}, which the pass does not hold")
    exclusions = read_exclusions(EXCLUDE_FILE)
    configs = configurations(tests)
    config_of = {t["name"]: c["label"] for c in configs for t in c["tests"]}
    build_seconds = {}
    logs = read_build_logs([os.path.join(OUT, "build")] + options.builds)
    for config in configs:
        seconds, measured = build_cpu(config, logs)
        build_seconds[config["label"]] = seconds
        print(f"build {config['label']}: {seconds:.0f} CPU s{'' if measured else ' (default)'}")
    runs = read_pass(tests, folders, exclusions)

    # Choose and check the choice once more against the whole pass
    whole = set().union(*(run["hits"] for run in runs.values()))
    eligible = [t for t in tests if not options.max_test_cpu or runs[t["name"]]["cpu"] <= options.max_test_cpu
                or t["name"] in kept]
    target = set().union(*(runs[t["name"]]["hits"] for t in eligible))
    long_only = sorted(whole - target)
    for key in long_only:
        print(f"choose: only tests over {options.max_test_cpu:.0f} CPU s reach {' '.join(str(p) for p in key if p)}")
    chosen = choose(eligible, runs, config_of, build_seconds, target, kept)
    reached = set().union(*(runs[n]["hits"] for n in chosen))
    if reached != target:
        sys.exit("choose: the chosen tests miss points of the pass")
    kinds = {kind: sum(1 for key in target if key[0] == kind) for kind in ("line", "branch", "bin")}
    test_seconds = sum(runs[n]["cpu"] for n in chosen)
    labels = {config_of[n] for n in chosen}
    total_seconds = sum(run["cpu"] for run in runs.values())
    order = [t["name"] for t in tests if t["name"] in chosen]

    # Write the list in the order of dv/tests.list
    header = ["Tests that make coverage runs, one a line. Generated by dv/coverage/choose_tests.py from the",
              f"coverage pass of commit {options.commit} ({len(tests)} tests); do not edit by hand."]
    if left_out:
        header.append(f"The pass lacked {', '.join(left_out)}, which were left out of the choice.")
    if kept:
        header.append(f"The choice starts from the tests of {os.path.relpath(EXTRA_FILE, ROOT)} ({len(set(kept))}), "
                      "which is kept by hand.")
    if long_only:
        header.append(f"Only tests over {options.max_test_cpu:.0f} CPU seconds, which were not chosen, reach:")
        for key in long_only:
            reaching = sorted(n for n in runs if key in runs[n]["hits"])
            header.append(f"    {' '.join(str(p) for p in key if p)} ({', '.join(reaching)})")
    header += ["Together they reach every other point and bin outside the exclusions that the pass reaches:"
               if long_only else
               "Together they reach every point and bin outside the exclusions that the pass reaches:",
               f"{kinds['line']} line points, {kinds['branch']} branch points and {kinds['bin']} bins, with "
               f"{test_seconds:.0f} of the pass's {total_seconds:.0f} test CPU seconds in {len(labels)} of "
               f"{len(configs)} testbench builds."]
    with open(options.output, "w") as handle:
        handle.write("".join(f"# {line}\n" for line in header))
        for name in order:
            note = ", kept from ci_extra.list" if name in kept else ""
            handle.write(f"{name:40s} # {runs[name]['cpu']:.0f} CPU s{note}\n")
    print(f"choose: {len(chosen)} of {len(tests)} tests, {test_seconds:.0f} of {total_seconds:.0f} test CPU "
          f"seconds, {len(labels)} of {len(configs)} builds, written to "
          f"{os.path.relpath(options.output, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
