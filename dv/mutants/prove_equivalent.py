#!/usr/bin/env python3
"""Prove mutant rows equivalent to the RTL with eqy, at the module of the changed line.

The mutant is applied to a copy under build/eqy/<id>; the product is never
changed. A row counts as proved only when eqy ends with PASS, or, for a row
of SEQUENTIAL, when both Yosys steps of its induction end without error.
"""
import os
import re
import subprocess
import sys

from mutant_table import apply, read_rows

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TIMEOUT_S = 600

# Rows whose changed logic differs only in states that are never reached from
# reset. Their signals named here are left unmatched, and the proof is by
# induction over every other signal, so eqy's partitions do not apply.
SEQUENTIAL = {
    # The pick at count MIRROR_COUNT is registered when the mirror has
    # already stopped, so the line never takes it
    "M94": ["mirror_pick_re", "mirror_pick_im", "mirror_re_reg", "mirror_im_reg", "position"],
    # The flush and enable of the last clock are read only beside an epoch
    # change, which cannot come in the first clock after reset, when the
    # reset value is still held
    "M98": ["flush_seen_reg"],
    "M99": ["enable_seen_reg"],
    # A window access completes only in the clock after its strobe, which has
    # already replaced the reset value of the kept verdict. The verdict's mux
    # differs before that, where only a completion reads it.
    "M104": ["window_error_reg", "complete_error"],
}
# Clocks that equiv_induct takes as agreeing, and that the check from reset covers
INDUCT_CLOCKS = 3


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


def mutant_copy(row):
    """Apply a row to a copy under build/eqy/<id>, and return the work folder,
    the changed module and the source lists of both sides, or None if the line is gone."""
    work = os.path.join(ROOT, "build", "eqy", row["id"])
    subprocess.run(["rm", "-rf", work], check=True)
    os.makedirs(os.path.join(work, "gate"))
    mutated = os.path.join(work, "gate", os.path.basename(row["file"]))
    if not apply(row, os.path.join(ROOT, row["file"]), mutated):
        return None
    module = os.path.basename(row["file"])[:-2]
    gold = hierarchy(module)
    gate = [mutated if os.path.basename(p) == os.path.basename(row["file"]) else p for p in gold]
    return work, module, gold, gate


def prove(row):
    copy = mutant_copy(row)
    if copy is None:
        return False, "line gone"
    work, module, gold, gate = copy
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


def design(module, sources, name, expose=None):
    """Return the Yosys lines that read one side flat, with its memories as registers."""
    lines = "".join(f"read_verilog -sv -I {ROOT}/rtl {path}\n" for path in sources)
    lines += f"prep -top {module}\nflatten\nmemory_map\nopt_clean\n"
    if expose is not None:
        lines += f"expose -dff {expose}\n"
    return lines + f"rename {module} {name}\ndesign -stash {name}\n"


def prove_sequential(row, unmatched):
    """Prove a row by induction over the matched signals, then check the clocks after reset.

    equiv_induct proves that the two sides never part once every matched
    signal has agreed for INDUCT_CLOCKS clocks. A SAT check from an all-zero
    state with rst_n low in the first clock shows that they agree over those
    clocks, every register but the unmatched ones compared.
    """
    copy = mutant_copy(row)
    if copy is None:
        return False, "line gone"
    work, module, gold, gate = copy
    with open(os.path.join(work, "unmatched"), "w") as handle:
        handle.write("".join(name + "\n" for name in unmatched))
    joined = "design -copy-from gold -as gold gold\ndesign -copy-from gate -as gate gate\n"
    steps = {
        "induct": design(module, gold, "gold") + design(module, gate, "gate") + joined
        + "equiv_make -blacklist unmatched gold gate equiv\nhierarchy -top equiv\n"
        + f"equiv_simple -seq 2\nequiv_induct -seq {INDUCT_CLOCKS}\nequiv_status -assert\n",
        "reset": design(module, gold, "gold", "w:* " + " ".join(f"w:{n} %d" for n in unmatched))
        + design(module, gate, "gate", "w:* " + " ".join(f"w:{n} %d" for n in unmatched)) + joined
        + "miter -equiv -flatten -make_assert gold gate miter\nhierarchy -top miter\n"
        + f"sat -verify -seq {INDUCT_CLOCKS + 1} -set-at 1 in_rst_n 0 -set-init-zero -prove-asserts miter\n",
    }
    for step, script in steps.items():
        with open(os.path.join(work, step + ".ys"), "w") as handle:
            handle.write(script)
        print(f"{row['id']}: yosys {step}.ys", flush=True)
        try:
            result = subprocess.run(["yosys", "-q", "-l", step + ".log", step + ".ys"], cwd=work,
                                    stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                    timeout=TIMEOUT_S)
        except subprocess.TimeoutExpired:
            return False, f"{step} time-out, undecided"
        if result.returncode != 0:
            return False, f"{step} not proved, log in {work}"
    return True, "proved equivalent by induction and from reset"


def main():
    rows = {row["id"]: row for row in read_rows()}
    ids = sys.argv[1:] or [i for i, r in rows.items() if r["status"].startswith("equivalent")]
    failed = 0
    for row_id in ids:
        if row_id in SEQUENTIAL:
            proved, note = prove_sequential(rows[row_id], SEQUENTIAL[row_id])
        else:
            proved, note = prove(rows[row_id])
        print(f"{'EQUIVALENT' if proved else 'UNPROVED'} {row_id} {rows[row_id]['file']}:{rows[row_id]['line']}: {note}", flush=True)
        failed += not proved
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
