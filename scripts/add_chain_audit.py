#!/usr/bin/env python3
"""List the adders, magnitude comparators and products wider than 24 bits in the RTL.

Yosys elaborates each build, maps every expression to its word-level cells
and trims their widths. Every add, subtract, negate or magnitude compare whose
carry chain is still longer than the limit is listed by source line, and so is
every product whose result is wider than the limit, because the last sum of a
product written with * in one stage is a carry chain of its result width. The
script fails when an adder or compare lies in a file given with --files, or a
product in a file given with --product-files, so a unit can be held to the
limit while the others are only reported.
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


def elaborate(build, workdir):
    """Write the word-level netlist of one build as JSON and return it."""
    netlist = os.path.join(workdir, f"aco{build}.json")
    script = (
        f"read_slang --ignore-initial -I{ROOT}/rtl -F {ROOT}/rtl/pvl.f -F {ROOT}/dv/ram_models.f "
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


def wide_cells(netlist, limit):
    """Count the arithmetic cells over the limit by source line, type and width."""
    found = collections.Counter()
    for module in netlist["modules"].values():
        for cell in module.get("cells", {}).values():
            if cell["type"] not in ARITHMETIC:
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
    parser.add_argument("--files", nargs="*", default=[], help="RTL files whose adders are held to the limit")
    parser.add_argument("--product-files", nargs="*", default=[], help="RTL files whose products are held to the limit")
    options = parser.parse_args()

    held = {os.path.normpath(name) for name in options.files}
    held_products = {os.path.normpath(name) for name in options.product_files}
    failures = 0
    with tempfile.TemporaryDirectory() as workdir:
        for build in (0, 1):
            print(f"add-chain audit: ACO_BUILD={build}, limit {options.limit} bits", flush=True)
            found = wide_cells(elaborate(build, workdir), options.limit)
            for (source, kind, width), count in sorted(found.items()):
                file_name = source.split(":")[0]
                mark = "FAIL" if file_name in (held_products if kind == "$mul" else held) else "note"
                failures += mark == "FAIL"
                print(f"  {mark} {source:40s} {kind:4s} {width:3d} bits x{count}")
    print(f"add-chain audit: {failures} wide operators in the held files")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
