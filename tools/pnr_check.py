#!/usr/bin/env python3
"""Check the router and timing reports of unit layouts and keep their table"""
import argparse
import datetime
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
CHECKS = [("WC", "max", "setup, slow"), ("WC", "min", "hold, slow"), ("BC", "max", "setup, fast"),
          ("BC", "min", "hold, fast"), ("WC", "min inputs", "input hold, slow"),
          ("BC", "min inputs", "input hold, fast")]
ENDPOINT = re.compile(r"^\S.*\s(-?\d+\.\d+)\s+\((MET|VIOLATED)\)\s*$")


def rtl_commit():
    """Commit of the RTL, marked when rtl/ differs from it, or that of the exported tree the flow runs in."""
    exported = os.path.join(ROOT, "rtl_commit")
    if os.path.exists(exported):
        with open(exported) as handle:
            return handle.read().strip()
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT, capture_output=True,
                            text=True).stdout.strip() or "unknown"
    dirty = subprocess.run(["git", "status", "--porcelain", "rtl"], cwd=ROOT, capture_output=True,
                           text=True).stdout.strip()
    return commit + ("+changes" if dirty else "")


def read(path, problems):
    if not os.path.exists(path):
        problems.append(f"missing {os.path.relpath(path, ROOT)}")
        return ""
    with open(path) as handle:
        return handle.read()


def check(pnr_dir, name):
    """Parse one layout and return its figures and problems."""
    unit = re.sub(r"_ACO_BUILD\d$", "", name)
    base = os.path.join(pnr_dir, name)
    logs = os.path.join(base, "logs", "asap7", unit, "base")
    reports = os.path.join(base, "reports", "asap7", unit, "base")
    results = os.path.join(base, "results", "asap7", unit, "base")
    problems = []
    figures = {"name": name}

    # Routed netlist written
    if not os.path.exists(os.path.join(results, "6_final.v")):
        problems.append("no routed netlist 6_final.v")

    # Router violations, the last count of the detailed router
    counts = re.findall(r"Number of violations = (\d+)\.", read(os.path.join(logs, "5_2_route.log"), problems))
    if counts:
        figures["drc"] = int(counts[-1])
        if figures["drc"]:
            problems.append(f"{figures['drc']} router DRC violations")
    else:
        problems.append("no violation count in the router log")

    # Area
    area = re.findall(r"Design area (\d+) um\^2 (\d+)% utilization", read(os.path.join(logs, "6_report.log"),
                                                                          problems))
    if area:
        figures["area"] = int(area[-1][0])
        figures["utilization"] = int(area[-1][1])
    else:
        problems.append("no design area in the final report log")

    # Sign-off sections, each with exactly one endpoint line
    text = read(os.path.join(reports, "signoff.rpt"), problems)
    sections = {}
    current = None
    for line in text.splitlines():
        match = re.match(r"signoff: section corner (\w+) delay (.+)$", line)
        if match:
            current = (match.group(1), match.group(2).strip())
            sections[current] = []
            continue
        if line.startswith("signoff: "):
            current = None
            continue
        if current is not None:
            found = ENDPOINT.match(line)
            if found:
                sections[current].append(float(found.group(1)))
    for corner, delay, label in CHECKS:
        slacks = sections.get((corner, delay))
        if slacks is None:
            problems.append(f"no section for {label}")
        elif len(slacks) != 1:
            problems.append(f"section for {label} has {len(slacks)} endpoint lines, expected 1")
        else:
            figures[label] = slacks[0]
            if slacks[0] < 0:
                problems.append(f"negative {label} slack {slacks[0]:+.1f} ps")
    wiring = re.findall(r"^signoff: wiring faults (\d+)\s*$", text, re.M)
    if not wiring:
        problems.append("no wiring fault count")
    else:
        figures["wiring"] = int(wiring[-1])
        if figures["wiring"]:
            problems.append(f"{figures['wiring']} wiring faults (unrouted or open nets)")
    if text and not text.rstrip().endswith("signoff: end"):
        problems.append("the sign-off report is cut short")
    return figures, problems


def row(figures, problems, commit):
    def slack(label):
        return f"{figures[label]:+.1f}" if label in figures else "-"
    cells = [figures["name"], commit, str(figures.get("area", "-")), str(figures.get("utilization", "-")),
             str(figures.get("drc", "-")), str(figures.get("wiring", "-"))]
    cells += [slack(label) for _, _, label in CHECKS]
    cells.append("PASS" if not problems else "FAIL: " + "; ".join(problems))
    return " | ".join(cells)


HEADER = ("layout | RTL commit | area um2 | util % | router DRC | wiring faults | setup WC | hold WC | "
          "setup BC | hold BC | input hold WC | input hold BC | result")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--pnr-dir", required=True)
    parser.add_argument("--record", help="check one fresh layout and add its row to the table")
    parser.add_argument("--stamp", help="write the RTL commit into this folder before synthesis reads the RTL")
    parser.add_argument("layouts", nargs="*")
    args = parser.parse_args()
    table = os.path.join(args.pnr_dir, "table.txt")

    # Note the RTL that a synthesis reads
    if args.stamp:
        with open(os.path.join(args.stamp, "rtl_commit"), "w") as handle:
            handle.write(rtl_commit() + "\n")
        return 0

    # Record one layout as it finishes
    if args.record:
        figures, problems = check(args.pnr_dir, args.record)
        stamp_file = os.path.join(os.path.dirname(os.path.abspath(args.pnr_dir)), "synth", args.record,
                                  "rtl_commit")
        commit = "unknown"
        if os.path.exists(stamp_file):
            with open(stamp_file) as handle:
                commit = handle.read().strip()
        line = row(figures, problems, commit)
        stamp = datetime.datetime.now().strftime("%H:%M")
        if not os.path.exists(table):
            with open(table, "w") as handle:
                handle.write("time | " + HEADER + "\n")
        with open(table, "a") as handle:
            handle.write(f"{stamp} | {line}\n")
        print(f"pnr-check: {HEADER}\npnr-check: {line}", flush=True)
        return 1 if problems else 0

    # Check every layout named, the missing ones included
    if not args.layouts:
        print("pnr-check: FAILED: no layouts named", flush=True)
        return 1
    failed = 0
    print(f"pnr-check: {HEADER}", flush=True)
    for name in args.layouts:
        figures, problems = check(args.pnr_dir, name)
        failed += bool(problems)
        print(f"pnr-check: {row(figures, problems, '-')}", flush=True)
    print(f"pnr-check: {len(args.layouts) - failed} of {len(args.layouts)} layouts pass", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
