#!/usr/bin/env python3
"""Run one top-level test on the synthesized netlist of pvl_top, every register starting unknown"""
import argparse
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "tools"))
from netlist_sim import CELL_DIR, CELL_MODELS, read_test  # noqa: E402

# Checkers that read only ports of pvl_top or of a unit that the netlist keeps
PORT_CHECKERS = ["dv/sva/pvl_axis_checker.sv", "dv/sva/pvl_top_checker.sv", "dv/sva/pvl_top_known_checker.sv",
                 "dv/sva/pvl_apb_checker.sv"]


def fail(message):
    print(f"top-netlist-sim: FAILED: {message}", flush=True)
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", default="top_clean_mod2")
    parser.add_argument("--build", default="0", help="ACO_BUILD of the netlist, build/synth/acoN/pvl_top.v")
    parser.add_argument("--timeout", type=int, default=5400, help="wall-clock limit of the simulation in seconds")
    args = parser.parse_args()

    top, seed, words = read_test(args.test)
    print(f"top-netlist-sim: {args.test} (top {top}, seed {seed}) on the ACO_BUILD={args.build} netlist", flush=True)
    defined = "1" if "+define+ACO_BUILD=1" in words else "0"
    if defined != args.build:
        fail(f"the test builds ACO_BUILD={defined}, the netlist is ACO_BUILD={args.build}")
    if "-F" not in words or "rtl/pvl.f" not in words:
        fail("the test does not read rtl/pvl.f, so it is no top-level test")

    run_dir = os.path.join(ROOT, "build", "top_netlist", f"{args.test}_aco{args.build}")
    os.makedirs(run_dir, exist_ok=True)
    for name in ("result", "log"):
        if os.path.exists(os.path.join(run_dir, name)):
            os.remove(os.path.join(run_dir, name))

    # Copy the netlist with the parameter that the testbench sets, checked
    source = os.path.join(ROOT, "build", "synth", f"aco{args.build}", "pvl_top.v")
    if not os.path.exists(source):
        fail(f"{os.path.relpath(source, ROOT)} is missing, run make synth first")
    with open(source) as handle:
        text = handle.read()
    lines = [f"  parameter ACO_BUILD = {args.build};",
             f"  initial if (ACO_BUILD != {args.build}) $fatal(1, \"netlist built with ACO_BUILD={args.build}\");"]
    text, count = re.subn(r"^(module\s+pvl_top\s*\(.*?\);)", lambda match: match.group(1) + "\n" + "\n".join(lines),
                          text, count=1, flags=re.M | re.S)
    if count != 1:
        fail("no module pvl_top in the netlist")
    netlist = os.path.join(run_dir, "pvl_top_netlist.v")
    with open(netlist, "w") as handle:
        handle.write(text)
    modules = set(re.findall(r"^module\s+(\w+)", text, re.M))
    checkers = [name for name in PORT_CHECKERS if "pvl_regs" in modules or "apb" not in name]
    dropped = sorted(set(PORT_CHECKERS) - set(checkers))
    if dropped:
        fail(f"the netlist has no module for the checkers {', '.join(dropped)}")

    # Take the netlist for the RTL, the port checkers for the bound ones, and start from unknown
    kept = []
    skip = False
    for index, word in enumerate(words):
        if skip:
            skip = False
            continue
        if word in ("-F", "-f") and index + 1 < len(words) and words[index + 1] in ("rtl/pvl.f", "dv/sva.f"):
            skip = True
            continue
        if word.startswith("@random-init="):
            continue
        if not (word.startswith(("+", "-", "@")) or "=" in word):
            word = os.path.join(ROOT, word)
        kept.append(word)
    command = [os.path.join(ROOT, "tools", "sim.sh"), top, seed, "-nospecify", f"+incdir+{ROOT}/rtl"] + kept
    command += [os.path.join(ROOT, name) for name in checkers] + [netlist]
    for model in CELL_MODELS:
        command += ["-v", os.path.join(CELL_DIR, model)]
    with open(os.path.join(run_dir, "command"), "w") as handle:
        handle.write(" ".join(command) + "\n")
    print(f"top-netlist-sim: checkers {', '.join(os.path.basename(name) for name in checkers)}", flush=True)
    print(f"top-netlist-sim: simulating, log in {run_dir}/log", flush=True)

    # Simulate without timing
    start = time.time()
    try:
        result = subprocess.run(command, cwd=run_dir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                timeout=args.timeout)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        partial = error.stdout or ""
        if isinstance(partial, bytes):
            partial = partial.decode(errors="replace")
        output, code = partial + "\nwall-clock time-out\n", 124
    seconds = time.time() - start
    with open(os.path.join(run_dir, "log"), "w") as handle:
        handle.write(output)
    passed = code == 0 and re.search(r"^TEST PASSED", output, re.M) is not None
    unknown = len(re.findall(r"control output unknown after the reset", output))
    summary = f"{args.test} ACO_BUILD={args.build} netlist {'PASSED' if passed else 'FAILED'} in {seconds:.0f}s"
    summary += f", {unknown} clocks with an unknown control output after the reset"
    with open(os.path.join(run_dir, "result"), "w") as handle:
        handle.write(summary + "\n")
    if not passed:
        print("\n".join(output.splitlines()[-20:]))
    print(f"top-netlist-sim: {summary}", flush=True)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
