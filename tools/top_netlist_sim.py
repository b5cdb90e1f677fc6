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
from netlist_sim import (CELL_DIR, CELL_MODELS, bound_modules, checker_taps, hierarchy, kept_path,  # noqa: E402
                         modules_of, read_test, register_bits, rtl_ports, scope_lines, tap_tree, verilog_name)

# Checkers that read only ports of pvl_top or of a unit that the netlist keeps
PORT_CHECKERS = ["dv/sva/pvl_axis_checker.sv", "dv/sva/pvl_top_checker.sv", "dv/sva/pvl_top_known_checker.sv",
                 "dv/sva/pvl_apb_checker.sv"]


def fail(message):
    print(f"top-netlist-sim: FAILED: {message}", flush=True)
    sys.exit(1)


RAM_CHECKERS = "dv/sva/pvl_ram_checker.sv"


def wrapper_netlist(build, jobs, libs, run_dir):
    """Synthesize pvl_top again with the RAM wrappers kept as modules and the nets their checkers read kept,
    tap each form of a wrapper, and return the netlist text and the extra binds."""
    with open(os.path.join(ROOT, "rtl", "pvl.f")) as handle:
        rtl_files = [os.path.join(ROOT, "rtl", line.strip()) for line in handle
                     if line.strip() and not line.startswith(("+", "#", "//"))]
    checkers = [os.path.join(ROOT, RAM_CHECKERS)]
    statements = bound_modules(checkers)
    found = hierarchy("pvl_top", rtl_files, [f"ACO_BUILD={build}"], run_dir)
    places = {path: entry for path, entry in found.items() if entry[0] in {target for target, _ in statements}}
    hier = sorted({entry[0] for entry in places.values()})
    kept_places = {path: entry for path, entry in found.items() if "." not in path}
    kept_places.update(places)
    print(f"top-netlist-sim: RAM wrappers {', '.join(hier)} kept at {len(places)} places", flush=True)

    # Keep every net that a wrapper checker reads, registers included
    plan = {}
    keep = []
    for module in hier:
        names = checker_taps(module, checkers, testbench=False)
        inner = set(names) - rtl_ports(module, rtl_files)
        for statement in [statement for target, statement in statements if target == module]:
            overrides = re.match(r"bind\s+\w+\s+\w+\s*#\s*\(((?:[^()]|\([^()]*\))*)\)", statement)
            if overrides:
                inner.update(re.findall(r"\(\s*([A-Z][A-Z0-9_]*)\s*\)", overrides.group(1)))
        constants = sorted(name for name in inner if name.isupper())
        nets = sorted(inner - set(constants))
        for place in sorted(path for path, entry in places.items() if entry[0] == module):
            keep += [f"{kept_path(place, kept_places)}/{name}" for name in nets if name not in places[place][2]]
        plan[module] = (names, constants, nets)

    # Synthesize with the units and the wrappers kept
    out = os.path.join(run_dir, "synth")
    os.makedirs(out, exist_ok=True)
    command = ["gatesyn", os.path.join(ROOT, "tools", "synth.tcl"), "top=pvl_top", "files=rtl/pvl.f",
               "sdc=syn/pvl_top.sdc", f"out={out}", f"param=ACO_BUILD={build}", f"threads={jobs}", f"libs={libs}",
               f"keep={' '.join(keep)}", f"hier={' '.join(hier)}"]
    print(f"top-netlist-sim: synthesizing pvl_top with the RAM wrappers kept, log in {out}/synth.log", flush=True)
    with open(os.path.join(out, "synth.log"), "w") as log:
        if subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT).returncode != 0:
            fail(f"synthesis with the RAM wrappers kept failed, see {out}/synth.log")
    with open(os.path.join(out, "pvl_top.v")) as handle:
        text = handle.read()
    modules = modules_of(text)
    preamble = text[:re.search(r"^module\s", text, re.M).start()]

    # Find the place of every module, from the top down
    module_places = {"pvl_top": [""]}
    pending = ["pvl_top"]
    while pending:
        parent = pending.pop()
        for name in modules:
            pattern = r"^\s*" + re.escape(verilog_name(name).strip()) + r"\s+(\\\S+|\w+)\s*\("
            for instance in re.findall(pattern, modules[parent], re.M):
                for place in module_places[parent]:
                    module_places.setdefault(name, []).append(f"{place}.{instance.strip().lstrip(chr(92))}".lstrip("."))
                if name not in pending:
                    pending.append(name)

    # Tap each form of a wrapper and bind the checkers to the forms of other names
    binds = []
    for module, (names, constants, nets) in plan.items():
        placed = set()
        for variant in sorted(name for name in modules if name == module or name.startswith((module + "__", module + "$"))):
            where = sorted(set(module_places.get(variant, [])))
            values = {(tuple(sorted(places[place][1].items())), tuple(sorted(places[place][2].items())))
                      for place in where if place in places}
            if not where or len(values) != 1 or any(place not in places for place in where):
                fail(f"the places of {variant} in the netlist ({where[:4]}) do not match the RTL")
            placed.update(where)
            parameter_values, tied_nets = values.pop()
            variant_text = modules[variant]
            tree = tap_tree(variant_text, register_bits(variant_text), names, nets, constants, rtl_files,
                            dict(parameter_values), {}, module, dict(tied_nets))
            lines = ["", "  // Checker taps of the netlist simulation"] + scope_lines(tree)
            modules[variant] = variant_text[:-len("endmodule")] + "\n".join(lines) + "\nendmodule"
            if variant != module:
                binds += [re.sub(r"\bbind\s+\w+", f"bind {verilog_name(variant)}", statement, count=1)
                          for target, statement in statements if target == module]
        missing = sorted(path for path, entry in places.items() if entry[0] == module and path not in placed)
        if missing:
            fail(f"{module} is not kept at {', '.join(missing[:4])}, so its checkers would not run there")
    print(f"top-netlist-sim: RAM wrapper checkers bound at {len(places)} places", flush=True)
    return preamble + "\n\n".join(modules.values()) + "\n", binds, len(places)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", default="top_clean_mod2")
    parser.add_argument("--build", default="0", help="ACO_BUILD of the netlist, build/synth/acoN/pvl_top.v")
    parser.add_argument("--timeout", type=int, default=5400, help="wall-clock limit of the simulation in seconds")
    parser.add_argument("--wrappers", action="store_true",
                        help="synthesize again with the RAM wrappers kept and run their checkers")
    parser.add_argument("--libs", default="", help="Liberty files of synthesis, for --wrappers")
    parser.add_argument("--jobs", default="3")
    args = parser.parse_args()

    top, seed, words = read_test(args.test)
    print(f"top-netlist-sim: {args.test} (top {top}, seed {seed}) on the ACO_BUILD={args.build} netlist", flush=True)
    defined = "1" if "+define+ACO_BUILD=1" in words else "0"
    if defined != args.build:
        fail(f"the test builds ACO_BUILD={defined}, the netlist is ACO_BUILD={args.build}")
    if "-F" not in words or "rtl/pvl.f" not in words:
        fail("the test does not read rtl/pvl.f, so it is no top-level test")

    run_dir = os.path.join(ROOT, "build", "top_netlist", f"{args.test}_aco{args.build}{'_wrappers' if args.wrappers else ''}")
    os.makedirs(run_dir, exist_ok=True)
    for name in ("result", "log"):
        if os.path.exists(os.path.join(run_dir, name)):
            os.remove(os.path.join(run_dir, name))

    # Copy the netlist with the parameter that the testbench sets, checked
    source = os.path.join(ROOT, "build", "synth", f"aco{args.build}", "pvl_top.v")
    binds, wrapper_places = [], 0
    if args.wrappers:
        text, binds, wrapper_places = wrapper_netlist(args.build, args.jobs, args.libs, run_dir)
    else:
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
    if args.wrappers:
        command.append(os.path.join(ROOT, RAM_CHECKERS))
        if binds:
            command.append(os.path.join(run_dir, "netlist_binds.sv"))
            with open(command[-1], "w") as handle:
                handle.write("// Binds of the RAM wrapper checkers to the forms of the netlist\n\n" + "\n\n".join(binds) + "\n")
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
    if args.wrappers:
        summary += f", RAM wrapper checkers bound at {wrapper_places} places"
    with open(os.path.join(run_dir, "result"), "w") as handle:
        handle.write(summary + "\n")
    if not passed:
        print("\n".join(output.splitlines()[-20:]))
    print(f"top-netlist-sim: {summary}", flush=True)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
