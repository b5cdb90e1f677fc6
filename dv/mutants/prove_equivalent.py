#!/usr/bin/env python3
"""Prove mutant rows equivalent to the RTL with eqy, at the module of the changed line.

The mutant is applied to a copy under build/eqy/<id>; the product is never
changed. A row counts as proved only when eqy ends with PASS.
"""
import os
import re
import subprocess
import sys

from mutant_table import apply, read_rows

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TIMEOUT_S = 600


def hierarchy(module):
    """Return the RTL files of a module and of every module below it."""
    found, pending = [], [module]
    while pending:
        name = pending.pop()
        path = os.path.join(ROOT, "rtl", name + ".v")
        if path in found or not os.path.exists(path):
            continue
        found.append(path)
        with open(path) as handle:
            pending += re.findall(r"^\s*(pvl_\w+)\s*(?:#|\w+\s*\()", handle.read(), re.M)
    return found


def reader(sources, boxed=()):
    macros = os.path.join(ROOT, "syn", "macro_ports.v")
    return (f"read_verilog -sv -lib {macros}\n"
            + "".join(f"read_verilog -sv -I {ROOT}/rtl {'-lib ' if path in boxed else ''}{path}\n"
                      for path in sources))


def prove(row):
    work = os.path.join(ROOT, "build", "eqy", row["id"])
    subprocess.run(["rm", "-rf", work], check=True)
    os.makedirs(os.path.join(work, "gate"))
    mutated = os.path.join(work, "gate", os.path.basename(row["file"]))
    if not apply(row, os.path.join(ROOT, row["file"]), mutated):
        return False, "line gone"
    module = os.path.basename(row["file"])[:-2]
    gold = hierarchy(module)
    gate = [mutated if os.path.basename(p) == os.path.basename(row["file"]) else p for p in gold]
    # The modules below the changed one are the same on both sides, so they
    # are read as black boxes, whose inputs the proof still compares
    boxed = set(gold[1:])
    with open(os.path.join(work, "proof.eqy"), "w") as handle:
        handle.write(f"[gold]\n{reader(gold, boxed)}prep -top {module}\n\n"
                     f"[gate]\n{reader(gate, boxed)}prep -top {module}\n\n"
                     "[strategy sat]\nuse sat\ndepth 5\n")
    try:
        result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=work, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, timeout=TIMEOUT_S)
    except subprocess.TimeoutExpired:
        return False, "time-out, undecided"
    proved = result.returncode == 0 and "DONE (PASS" in result.stdout
    return proved, "proved equivalent" if proved else "not proved, log in " + work


def main():
    rows = {row["id"]: row for row in read_rows()}
    ids = sys.argv[1:] or [i for i, r in rows.items() if r["status"].startswith("equivalent")]
    failed = 0
    for row_id in ids:
        proved, note = prove(rows[row_id])
        print(f"{'EQUIVALENT' if proved else 'UNPROVED'} {row_id} {rows[row_id]['file']}:{rows[row_id]['line']}: {note}", flush=True)
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
