#!/usr/bin/env python3
"""List the adders, magnitude comparators and products wider than 24 bits in the RTL.

Yosys elaborates each build, maps every expression to its word-level cells
and trims their widths. Every add, subtract, negate or magnitude compare whose
carry chain is still longer than the limit is listed by source line, and so is
every product whose result is wider than the limit, because the last sum of a
product written with * in one stage is a carry chain of its result width.

Each build is elaborated twice. The flat elaboration folds constants across
modules, as whole-design synthesis does. The elaboration that keeps the
hierarchy sees every module as a unit's own synthesis sees it, including
outputs that the design leaves unread, and is searched for products only.
Every wide cell in any RTL file fails the audit.
"""
import argparse
import collections
import json
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
ARITHMETIC = {"$add", "$sub", "$alu", "$neg", "$lt", "$le", "$gt", "$ge", "$mul"}


def elaborate(build, workdir, keep_hierarchy):
    """Write the word-level netlist of one build as JSON and return it."""
    netlist = os.path.join(workdir, f"aco{build}_{int(keep_hierarchy)}.json")
    hierarchy_option = "--keep-hierarchy " if keep_hierarchy else ""
    script = (
        f"read_slang {hierarchy_option}--ignore-initial -I{ROOT}/rtl -F {ROOT}/rtl/pvl.f -F {ROOT}/dv/ram_models.f "
        f"--top pvl_top -G ACO_BUILD={build}; hierarchy -top pvl_top; proc; opt -fast; "
        f"wreduce; opt_clean; write_json {netlist}"
    )
    environment = dict(os.environ, TMPDIR="/tmp")
    subprocess.run(["yosys", "-q", "-p", script], check=True, env=environment)
    with open(netlist) as handle:
        return json.load(handle)


def live_span(bits):
    """Lowest and one past the highest bit of an operand that is not a constant zero."""
    live = [index for index, bit in enumerate(bits) if bit != "0"]
    if not live:
        return 0, 0
    return live[0], live[-1] + 1


def chain_width(cell):
    """Length of the carry chain of an arithmetic cell.

    A carry-out bit adds nothing to the chain, and low bits where one operand
    is a constant zero pass straight through.
    """
    connections = cell["connections"]
    low_a, high_a = live_span(connections.get("A", []))
    low_b, high_b = live_span(connections.get("B", []))
    if cell["type"] == "$neg":
        return high_a - low_a
    if cell["type"] in {"$lt", "$le", "$gt", "$ge"}:
        return max(high_a, high_b)
    if cell["type"] == "$mul":
        # Count the result bits that the live operand bits can reach
        width = min(int(cell["parameters"]["Y_WIDTH"], 2), (high_a - low_a) + (high_b - low_b))
        return width
    width = min(int(cell["parameters"]["Y_WIDTH"], 2), max(high_a, high_b))
    return width - max(low_a, low_b)


def wide_cells(netlist, limit, kinds):
    """Count the cells of the given kinds over the limit by source line, type and width."""
    found = collections.Counter()
    for module in netlist["modules"].values():
        for cell in module.get("cells", {}).values():
            if cell["type"] not in kinds:
                continue
            width = chain_width(cell)
            if width <= limit:
                continue
            source = cell["attributes"].get("src", "unknown").split("|")[0]
            source = re.sub(r"\.\d+-\d+\.\d+$", "", os.path.relpath(source, ROOT))
            found[(source, cell["type"], width)] += 1
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--limit", type=int, default=24, help="widest allowed carry chain in bits")
    options = parser.parse_args()

    failures = 0
    with tempfile.TemporaryDirectory() as workdir:
        for build in (0, 1):
            for keep_hierarchy, kinds in ((False, ARITHMETIC), (True, {"$mul"})):
                view = "hierarchical products" if keep_hierarchy else "flat"
                print(f"add-chain audit: ACO_BUILD={build}, {view}, limit {options.limit} bits", flush=True)
                netlist = elaborate(build, workdir, keep_hierarchy)
                found = wide_cells(netlist, options.limit, kinds)
                for (source, kind, width), count in sorted(found.items()):
                    failures += 1
                    print(f"  FAIL {source:40s} {kind:4s} {width:3d} bits x{count}")
    print(f"add-chain audit: {failures} wide operators")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
