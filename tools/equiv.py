#!/usr/bin/env python3
"""Equivalence check of one unit netlist against its RTL"""
import argparse
import os
import shutil
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DONT_CARE_FINDINGS = ("x", "full_case", "parallel_case")
REFUSED_FINDINGS = ("undriven", "z", "latch", "async", "stop")


def fail(message):
    print(f"equiv: FAILED: {message}", flush=True)
    sys.exit(1)


def run(command, log, cwd=ROOT):
    with open(log, "w") as handle:
        return subprocess.run(command, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT).returncode


def prove(work, unit, libs, golden_x, args, netlist):
    """Write the job and run the proof, where only exit 0 passes."""
    quoted = ", ".join(f"'{lib}'" for lib in libs)
    job = f"""input_paths:
  - ['out/ref.v', 'out/ref.v.boxes']
  - ['out/{netlist}', 'out/ref.v.boxes']
verilog_design1_top: '{unit}'
verilog_design2_top: '{unit}'
liberty_files: [{quoted}]
mode: replace
golden_x: {golden_x}
coarse_cells: true
clock: ['clk']
hints: ['out/stages']
budget_wall_s: {args.budget}
threads: {args.jobs}
report_json: report_{golden_x}.json
log_file: eqcheck_{golden_x}.log
"""
    with open(os.path.join(work, f"job_{golden_x}.yaml"), "w") as handle:
        handle.write(job)
    print(f"equiv: proving with golden_x {golden_x}, budget {args.budget}s, log in {work}/eqcheck_{golden_x}.log",
          flush=True)
    log = os.path.join(work, f"run_{golden_x}.log")
    code = run(["eqcheck", "--config", f"job_{golden_x}.yaml"], log, cwd=work)
    with open(log) as handle:
        verdicts = [line.split("Verdict: ", 1)[1].strip() for line in handle if "Verdict: " in line]
    verdict = verdicts[-1] if verdicts else f"no verdict (exit {code})"
    print(f"equiv: {verdict}", flush=True)
    return verdict, code


def prove_paired(work, unit, libs, args):
    """Prove the routed netlist equal to the synthesis netlist it was laid out from, register by register."""
    quoted = ", ".join(f"'{lib}'" for lib in libs)
    job = f"""input_paths: ['out/synthesis.v', 'out/{unit}_routed.v']
verilog_design1_top: '{unit}'
verilog_design2_top: '{unit}'
liberty_files: [{quoted}]
registers: paired
clock: ['clk']
budget_wall_s: {args.budget}
threads: {args.jobs}
report_json: report_paired.json
log_file: eqcheck_paired.log
"""
    with open(os.path.join(work, "job_paired.yaml"), "w") as handle:
        handle.write(job)
    print(f"equiv: proving the routed netlist against synthesis's register by register, log in "
          f"{work}/eqcheck_paired.log", flush=True)
    log = os.path.join(work, "run_paired.log")
    code = run(["eqcheck", "--config", "job_paired.yaml"], log, cwd=work)
    with open(log) as handle:
        verdicts = [line.split("Verdict: ", 1)[1].strip() for line in handle if "Verdict: " in line]
    verdict = verdicts[-1] if verdicts else f"no verdict (exit {code})"
    print(f"equiv: {verdict}", flush=True)
    return verdict, code


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True)
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the unit")
    parser.add_argument("--libs", required=True, help="Liberty files of synthesis, cells first and macros last")
    parser.add_argument("--keep", default="", help="nets kept as in the netlist simulation")
    parser.add_argument("--hier", default="", help="modules kept as in the netlist simulation")
    parser.add_argument("--keep-registers", action="store_true", help="constant and equal registers kept as there")
    parser.add_argument("--jobs", default="3")
    parser.add_argument("--budget", type=int, default=1800, help="wall-clock budget of the proof in seconds")
    parser.add_argument("--netlist", help="prove this netlist (the routed one of the layout) instead of synthesis's")
    parser.add_argument("--via-synthesis", action="store_true",
                        help="with --netlist, prove the synthesis netlist that the layout was made from against the RTL "
                             "and the routed netlist against it register by register")
    args = parser.parse_args()
    unit = args.unit
    libs = args.libs.split()
    cell_libs = [lib for lib in libs if "fakeram" not in os.path.basename(lib)]
    macro_libs = [lib for lib in libs if "fakeram" in os.path.basename(lib)]

    # Work in a real folder, with the inputs one folder below it
    if args.via_synthesis and (not args.netlist or args.keep or args.hier or args.keep_registers):
        fail("--via-synthesis proves a routed netlist of the plain synthesis, so it takes --netlist and no kept nets")
    name = "_".join([unit] + [param.replace("=", "") for param in args.param] + (["kept"] if args.keep or args.hier or args.keep_registers else [])
                    + (["routed"] if args.netlist else []) + (["via"] if args.via_synthesis else []))
    work = os.path.realpath(os.path.join(ROOT, "build", "equiv", name))
    shutil.rmtree(work, ignore_errors=True)
    out = os.path.join(work, "out")
    os.makedirs(out)
    print(f"equiv: {' '.join([unit] + args.param)} in {work}", flush=True)
    start = time.time()

    # Synthesize as the unit layout does, with the stages that guide the proof
    print("equiv: synthesizing the unit", flush=True)
    command = ["gatesyn", os.path.join(ROOT, "tools", "synth.tcl"), f"top={unit}", "files=rtl/pvl.f",
               "sdc=syn/pvl_top.sdc", "units=0", f"out={out}", f"stages={out}/stages",
               f"threads={args.jobs}", f"libs={args.libs}", f"keep={args.keep}", f"hier={args.hier}",
               f"keep_registers={int(args.keep_registers)}"]
    command += [f"param={param}" for param in args.param]
    if run(command, os.path.join(work, "synth.log")) != 0:
        fail(f"synthesis failed, see {work}/synth.log")
    production = os.path.join(ROOT, "build", "synth", "_".join([unit] + [param.replace("=", "") for param in args.param]), f"{unit}.v")
    if not args.keep and not args.hier and not args.keep_registers and not args.netlist and os.path.exists(production):
        with open(production, "rb") as first, open(os.path.join(out, f"{unit}.v"), "rb") as second:
            same = first.read() == second.read()
        note = "equals" if same else "differs from (another UNIT_PARAM or older RTL?)"
        print(f"equiv: netlist {note} the last make synth-unit netlist, {os.path.relpath(production, ROOT)}",
              flush=True)

    # Prove the synthesis netlist of the layout against the RTL, with its own stages, where the routed
    # netlist is then paired with it register by register. The fresh netlist must be the one laid out.
    netlist = f"{unit}.v"
    if args.via_synthesis:
        if not os.path.exists(args.netlist):
            fail(f"no netlist {args.netlist}")
        if not os.path.exists(production):
            fail(f"no synthesis netlist {os.path.relpath(production, ROOT)} that the layout was made from")
        with open(production, "rb") as first, open(os.path.join(out, netlist), "rb") as second:
            if first.read() != second.read():
                fail(f"the synthesis with stages differs from {os.path.relpath(production, ROOT)}, "
                     f"which the layout was made from")
        shutil.copyfile(production, os.path.join(out, "synthesis.v"))
        shutil.copyfile(args.netlist, os.path.join(out, f"{unit}_routed.v"))
        print(f"equiv: proving {os.path.relpath(production, ROOT)} against the RTL, and the netlist "
              f"{os.path.relpath(os.path.abspath(args.netlist), ROOT)} against it register by register", flush=True)

    # Take the routed netlist in place of synthesis's, the stages still guiding the proof
    elif args.netlist:
        if not os.path.exists(args.netlist):
            fail(f"no netlist {args.netlist}")
        netlist = f"{unit}_routed.v"
        shutil.copyfile(args.netlist, os.path.join(out, netlist))
        if not os.path.exists(production):
            fail(f"no synthesis netlist {os.path.relpath(production, ROOT)} that the layout was made from")
        shutil.copyfile(production, os.path.join(out, "synthesis.v"))
        print(f"equiv: proving the netlist {os.path.relpath(os.path.abspath(args.netlist), ROOT)}", flush=True)

    # Write the RTL reference, the macros as boxes
    print("equiv: writing the reference", flush=True)
    command = ["gatesyn", "ref", "--top", unit, "-o", os.path.join(out, "ref.v"),
               "--findings", os.path.join(work, "findings.txt"), "-I", "rtl", "-F", "rtl/pvl.f"]
    for lib in macro_libs:
        command += ["--lib", lib]
    for param in args.param:
        command += ["-G", param]
    if run(command, os.path.join(work, "ref.log")) != 0:
        fail(f"the reference was not written, see {work}/ref.log")

    # Refuse undriven nets, latches and the like in the reference
    with open(os.path.join(work, "findings.txt")) as handle:
        findings = [line.strip() for line in handle if line.strip()]
    refused = [line for line in findings if line.split()[0] in REFUSED_FINDINGS]
    if refused:
        fail("the reference holds " + "; ".join(refused[:10]))
    dont_care = [line for line in findings if line.split()[0] in DONT_CARE_FINDINGS]

    # Prove with every x of the RTL free first. An x that the RTL assigns on
    # purpose may hold any value in the netlist, so a difference there is
    # proved again with golden_x: dont_care, and the result names those x.
    verdict, code = prove(work, unit, cell_libs + macro_libs, "free", args, netlist)
    golden_x = "free"
    if code == 1 and dont_care:
        print("equiv: proving again with the x of the RTL as don't-cares: " + "; ".join(dont_care), flush=True)
        verdict, code = prove(work, unit, cell_libs + macro_libs, "dont_care", args, netlist)
        golden_x = "dont_care"
    passed = code == 0 and verdict.startswith("EQUIVALENT")

    # Pair the registers of the routed netlist with those of synthesis
    if passed and args.netlist:
        verdict_paired, code = prove_paired(work, unit, cell_libs + macro_libs, args)
        passed = code == 0 and verdict_paired.startswith("EQUIVALENT")
        verdict = ("synthesis against the RTL: " if args.via_synthesis else "") + verdict
        verdict += "\nrouted against synthesis: " + verdict_paired
    seconds = time.time() - start
    summary = (f"{' '.join([unit] + args.param)}{' routed' if args.netlist else ''}"
               f"{' via synthesis' if args.via_synthesis else ''} "
               f"{'PROVED' if passed else 'FAILED'} in {seconds:.0f}s")
    if passed:
        summary += f" (golden_x {golden_x})"
    with open(os.path.join(work, "result"), "w") as handle:
        handle.write(summary + "\n" + verdict + "\n")
        for line in dont_care:
            handle.write(f"x findings of the reference: {line}\n")
    print(f"equiv: {summary}", flush=True)
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
