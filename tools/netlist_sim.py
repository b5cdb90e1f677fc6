#!/usr/bin/env python3
"""Netlist simulation of one unit test"""
import argparse
import itertools
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CELL_DIR = os.path.join(os.environ.get("FLOW_HOME", "/opt/orfs/flow"), "platforms", "asap7", "verilog", "stdcell")
CELL_MODELS = ["asap7sc7p5t_AO_RVT_TT_201020.v", "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
               "asap7sc7p5t_OA_RVT_TT_201020.v", "asap7sc7p5t_SEQ_RVT_TT_220101.v",
               "asap7sc7p5t_SIMPLE_RVT_TT_201020.v", "empty.v"]
TIMEOUT_S = 3600


def fail(message):
    print(f"netlist-sim: FAILED: {message}", flush=True)
    sys.exit(1)


def read_test(name):
    with open(os.path.join(ROOT, "dv", "tests.list")) as handle:
        for line in handle:
            words = line.split("#", 1)[0].split()
            if len(words) >= 4 and words[0] == name:
                return words[1], words[2], words[3:]
    fail(f"no test {name} in dv/tests.list")


def read_netlist(path):
    with open(path) as handle:
        text = handle.read()
    return text


def module_ports(text, unit):
    match = re.search(r"^module\s+" + re.escape(unit) + r"\s*\(([^;]*)\);", text, re.M)
    if not match:
        fail(f"no module {unit} in the netlist")
    return set(word.strip() for word in match.group(1).replace("\n", " ").split(","))


def scalar_outputs(text):
    return re.findall(r"^\s*output\s+(\w+)\s*;", text, re.M)


def unknown_census(text, registers):
    """Lines that count the registers left unknown by the reset and refuse an unknown valid output."""
    nets = [f"{'~' if pin == 'QN' else ''}{net} " for bits in registers.values() for pin, net in bits.values()]
    valids = [name for name in scalar_outputs(text) if name.endswith("valid")]
    lines = ["", "// Unknown values after the reset",
             "reg netlist_reset_seen = 1'b0;",
             "reg netlist_census_done = 1'b0;",
             f"wire [{len(nets) - 1}:0] netlist_registers = {{{', '.join(nets)}}};",
             "always @(posedge clk) if (!rst_n) netlist_reset_seen <= 1'b1;",
             "always @(negedge clk) begin",
             "  if (netlist_reset_seen && !netlist_census_done && rst_n) begin",
             "    netlist_census_done <= 1'b1;",
             f"    $display(\"netlist census: %0d of {len(nets)} register bits unknown after the reset\", "
             "$countbits(netlist_registers, 1'bx, 1'bz));"]
    for name, bits in sorted(registers.items()):
        word = ", ".join(f"{'~' if pin == 'QN' else ''}{net} " for pin, net in bits.values())
        lines.append(f"    if ($isunknown({{{word}}})) $display(\"netlist census: {name} unknown after the reset\");")
    lines.append("  end")
    for name in valids:
        lines.append(f"  if (netlist_reset_seen && $isunknown({name})) $error(\"{name} is unknown after the reset\");")
    lines.append("end")
    return lines


def register_bits(text):
    """Map each register of the netlist to its bits: name -> {indices: (pin, net)}."""
    registers = {}
    pattern = re.compile(r"^\s*(\w+)\s+\\?(\S+)\s*\(\s*\n((?:\s*\.\w+\s*\([^)]*\)\s*,?\s*\n)+)\s*\);", re.M)
    for match in pattern.finditer(text):
        cell, instance, pins = match.groups()
        if "DFF" not in cell:
            continue
        name_match = re.match(r"^([A-Za-z_][\w.]*?)((?:\[\d+\])*)\$", instance)
        if not name_match:
            continue
        connections = dict(re.findall(r"\.(\w+)\s*\(\s*(\S+)\s*\)", pins))
        if "QN" in connections:
            bit = ("QN", connections["QN"])
        elif "Q" in connections:
            bit = ("Q", connections["Q"])
        else:
            continue
        indices = tuple(int(index) for index in re.findall(r"\d+", name_match.group(2)))
        registers.setdefault(name_match.group(1), {})[indices] = bit
    return registers


def net_bits(text, name):
    """Bits of a kept net written as scalar wires: {indices: ("", net)}."""
    bits = {}
    for match in re.finditer(r"^\s*wire\s+\\" + re.escape(name) + r"((?:\[\d+\])+)\s*;", text, re.M):
        indices = tuple(int(index) for index in re.findall(r"\d+", match.group(1)))
        bits[indices] = ("", "\\" + name + match.group(1))
    return bits


def checker_taps(unit, sources):
    """Names that the bound checkers and the testbench read inside the unit, each with the
    constant bit selects it is read through (None where it is read whole)."""
    names = {}
    for path in sources:
        if not path.endswith(".sv") or not os.path.exists(path):
            continue
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        binds = r"\bbind\s+" + re.escape(unit) + r"\s+\w+\s*(?:#\s*\((?:[^()]*|\([^()]*\))*\))?\s*\w+\s*\((.*?)\);"
        for match in re.finditer(binds, text, re.S):
            for expression in re.findall(r"\.\w+\s*\(([^()]*(?:\([^()]*\)[^()]*)*)\)", match.group(1)):
                expression = re.sub(r"[`$]\w+", "", expression)
                expression = re.sub(r"\d*'s?[bdhoBDHO][0-9a-fA-F_xXzZ]+", "", expression)
                for name, select in re.findall(r"\b([A-Za-z_]\w*(?:\.[A-Za-z_]\w*)*)(\s*\[\s*\d+\s*\](?!\s*\[))?",
                                               expression):
                    names.setdefault(name, set()).add(int(select.strip(" []")) if select else None)
        for name in re.findall(r"\bdut\.(\w+(?:\.[A-Za-z_]\w*)*)", text):
            names.setdefault(name, set()).add(None)
    return names


def unbound_checkers(unit, sources, rtl_files):
    """Checkers of modules that the unit instantiates and synthesis flattens, so the netlist has no target for them."""
    defined = {unit}
    targets = {}
    for path in sources:
        if not path.endswith((".sv", ".v")) or not os.path.exists(path):
            continue
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        defined.update(re.findall(r"^\s*module\s+(\w+)", text, re.M))
        for target, checker in re.findall(r"\bbind\s+(\w+)\s+(\w+)", text):
            targets[target] = checker
    used = set()
    for path in rtl_files:
        with open(path) as handle:
            text = re.sub(r"//[^\n]*", "", handle.read())
        used.update(re.findall(r"^\s*(\w+)\s*(?:#\s*\(|\w+\s*\()", text, re.M))
    return sorted(f"{checker} of {target}" for target, checker in targets.items()
                  if target not in defined and target in used)


def localparam_value(name, rtl_files):
    for path in rtl_files:
        with open(path) as handle:
            text = handle.read()
        match = re.search(r"\blocalparam\b[^;]*?\b" + name + r"\s*=\s*([^,;]+)", text)
        if match:
            value = match.group(1).strip()
            if not re.fullmatch(r"\d*'?[sbdhoBDHO]?[0-9a-fA-F_]+", value):
                fail(f"the value of {name} ({value}) is not a plain number")
            return value
    fail(f"{name} is read by a checker, but the unit defines no such localparam")


def tap_lines(name, bits, selects):
    """Declare a tap and drive it from its bits, as lines of the scope that its dotted name gives."""
    leaf = name.split(".")[-1]
    ranks = {len(indices) for indices in bits}
    if len(ranks) != 1 or max(ranks) > 2:
        fail(f"the bits of {name} do not form a vector or an array of vectors")
    rank = ranks.pop()
    shape = [max(indices[position] for indices in bits) + 1 for position in range(rank)]
    missing = [indices for indices in itertools.product(*[range(size) for size in shape]) if indices not in bits]
    # A bit that synthesis removed is unknown in the tap, which only a checker that never reads it may allow
    if missing and (rank != 1 or None in selects or any((index,) in missing for index in selects)):
        fail(f"bits {missing[:8]} of {name} are not in the netlist")
    if rank == 0:
        lines = [f"wire {leaf};"]
    elif rank == 1:
        lines = [f"wire [{shape[0] - 1}:0] {leaf};"]
    else:
        lines = [f"wire [{shape[1] - 1}:0] {leaf} [0:{shape[0] - 1}];"]
    for indices in sorted(bits):
        pin, net = bits[indices]
        select = "".join(f"[{index}]" for index in indices)
        lines.append(f"assign {leaf}{select} = {'~' if pin == 'QN' else ''}{net} ;")
    for indices in missing:
        lines.append(f"assign {leaf}[{indices[0]}] = 1'bx;")
    return lines


def scope_lines(tree, depth=1):
    """Write a tree of scopes, {"lines": [...], "scopes": {name: tree}}, as named generate blocks."""
    indent = "  " * depth
    lines = [indent + line for line in tree["lines"]]
    for name, subtree in sorted(tree["scopes"].items()):
        lines.append(f"{indent}if (1) begin : {name}")
        lines += scope_lines(subtree, depth + 1)
        lines.append(f"{indent}end")
    return lines


def add_tap(tree, name, lines):
    for scope in name.split(".")[:-1]:
        tree = tree["scopes"].setdefault(scope, {"lines": [], "scopes": {}})
    tree["lines"] += lines


def run_synthesis(unit, out, params, libs, jobs, keep):
    command = ["gatesyn", os.path.join(ROOT, "tools", "synth.tcl"), f"top={unit}", "files=rtl/pvl.f",
               "sdc=syn/pvl_top.sdc", "units=0", f"out={out}", f"threads={jobs}", f"libs={libs}",
               f"keep={' '.join(sorted(keep))}"]
    command += [f"param={param}" for param in params]
    with open(os.path.join(out, "synth.log"), "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        fail(f"synthesis with kept nets failed, see {out}/synth.log")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the synthesized unit")
    parser.add_argument("--libs", required=True, help="Liberty files of synthesis, cells first")
    parser.add_argument("--jobs", default="3")
    args = parser.parse_args()
    unit = args.unit

    top, seed, words = read_test(args.test)
    print(f"netlist-sim: {unit} in test {args.test} (top {top}, seed {seed})", flush=True)

    # Run three folders below the root, as the test runner does, because some tests open files relative to it
    run_dir = os.path.join(ROOT, "build", "netlist", args.test)
    os.makedirs(run_dir, exist_ok=True)
    for name in ("result", "log"):
        if os.path.exists(os.path.join(run_dir, name)):
            os.remove(os.path.join(run_dir, name))
    if "rtl/pvl.f" in words:
        fail("the test reads the whole RTL list, so the unit cannot be swapped for its netlist")

    # Split the test sources into RTL and the rest
    rtl_files = [os.path.join(ROOT, word) for word in words if word.startswith("rtl/") and word.endswith(".v")]
    kept = []
    previous = ""
    for word in words:
        if word.startswith("rtl/") and word.endswith(".v"):
            continue
        if previous in ("-f", "-F") or not (word.startswith(("+", "-", "@")) or "=" in word):
            word = os.path.join(ROOT, word)
        kept.append(word)
        previous = word
    print(f"netlist-sim: {len(rtl_files)} RTL files replaced by the netlist", flush=True)

    # Find the checkers of modules that the netlist flattens, which cannot run
    unbound = unbound_checkers(unit, kept, rtl_files)
    if unbound:
        print(f"netlist-sim: checkers that cannot be bound to the netlist: {', '.join(unbound)}", flush=True)

    # Read the production netlist
    production = os.path.join(ROOT, "build", "synth", "_".join([unit] + [param.replace("=", "") for param in args.param]), f"{unit}.v")
    if not os.path.exists(production):
        fail(f"{production} is missing, run synthesis of the unit first")
    text = read_netlist(production)
    ports = module_ports(text, unit)
    registers = register_bits(text)

    # Sort the checker taps into ports, registers, localparams and nets
    selects = checker_taps(unit, kept)
    taps = set(selects) - ports
    constants = sorted(name for name in taps if name.isupper())
    register_taps = sorted(name for name in taps if name in registers)
    net_taps = sorted(taps - set(constants) - set(register_taps))
    print(f"netlist-sim: checker taps: registers {register_taps or '-'}, nets {net_taps or '-'}, "
          f"constants {constants or '-'}", flush=True)

    # Synthesize again with the tapped nets kept, or use the production netlist
    out = os.path.join(ROOT, "build", "netlist", unit)
    os.makedirs(out, exist_ok=True)
    if net_taps:
        print(f"netlist-sim: synthesizing {unit} with nets {' '.join(net_taps)} kept", flush=True)
        run_synthesis(unit, out, args.param, args.libs, args.jobs, net_taps)
        print(f"netlist-sim: prove this netlist with make equiv UNIT={unit} KEEP=\"{' '.join(net_taps)}\"", flush=True)
        text = read_netlist(os.path.join(out, f"{unit}.v"))
        registers = register_bits(text)
    else:
        print("netlist-sim: simulating the production netlist", flush=True)

    # Add the taps that the checkers read
    tree = {"lines": [], "scopes": {}}
    for param in args.param:
        name, value = param.split("=", 1)
        tree["lines"].append(f"parameter {name} = {value};")
        tree["lines"].append(f"initial if ({name} != {value}) $fatal(1, \"netlist built with {name}={value}\");")
    for name in constants:
        tree["lines"].append(f"localparam {name} = {localparam_value(name, rtl_files)};")
    for name in register_taps:
        if not registers.get(name):
            fail(f"register {name} is not in the netlist")
        add_tap(tree, name, tap_lines(name, registers[name], selects[name]))
    for name in net_taps:
        if "." not in name and re.search(r"^\s*wire\s+(\[[^\]]*\]\s*)?" + re.escape(name) + r"\s*;", text, re.M):
            continue
        bits = net_bits(text, name)
        if not bits:
            fail(f"net {name} is not in the netlist with kept nets")
        add_tap(tree, name, tap_lines(name, bits, selects[name]))
    tree["lines"] += unknown_census(text, registers)
    lines = ["", "  // Checker taps of the netlist simulation"] + scope_lines(tree)
    tapped = re.sub(r"^module\s+" + re.escape(unit) + r"\s*\(.*?^endmodule",
                    lambda match: match.group(0)[:-len("endmodule")] + "\n".join(lines) + "\nendmodule",
                    text, count=1, flags=re.M | re.S)

    netlist = os.path.join(run_dir, f"{unit}_tapped.v")
    with open(netlist, "w") as handle:
        handle.write(tapped)

    # Simulate without timing, every register of the cells starting unknown
    command = [os.path.join(ROOT, "tools", "sim.sh"), top, seed, "-nospecify"] + kept + [netlist]
    for model in CELL_MODELS:
        command += ["-v", os.path.join(CELL_DIR, model)]
    with open(os.path.join(run_dir, "command"), "w") as handle:
        handle.write(" ".join(command) + "\n")
    print(f"netlist-sim: simulating, log in {run_dir}/log", flush=True)
    start = time.time()
    try:
        result = subprocess.run(command, cwd=run_dir, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, timeout=TIMEOUT_S)
        output, code = result.stdout, result.returncode
    except subprocess.TimeoutExpired as error:
        partial = error.stdout or ""
        if isinstance(partial, bytes):
            partial = partial.decode(errors="replace")
        output, code = partial + "\nwall-clock time-out\n", 124
    seconds = time.time() - start
    with open(os.path.join(run_dir, "log"), "w") as handle:
        handle.write(output)
    reached = code == 0 and re.search(r"^TEST PASSED", output, re.M) is not None
    passed = reached and not unbound
    verdict = "PASSED" if passed else "FAILED"
    summary = f"{unit} {args.test} {verdict} in {seconds:.0f}s"
    if reached and unbound:
        summary += f", TEST PASSED reached without the checkers {', '.join(unbound)}"
    with open(os.path.join(run_dir, "result"), "w") as handle:
        handle.write(summary + "\n")
    if not reached:
        print("\n".join(output.splitlines()[-20:]))
    print(f"netlist-sim: {summary}", flush=True)
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
