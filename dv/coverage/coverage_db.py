"""Coverage database reading"""
import os
import re
import subprocess
import sys

# A point's file under rtl/, whichever copy of the repository wrote the database
RTL_PATH = re.compile(r"(?:^|/)rtl/([^/]+)$")
CPU_LINE = re.compile(r"^- Verilator: cpu ([0-9.]+) s", re.M)


def read_exclusions(path):
    """Read FILE:FIRST[-LAST] KIND REASON lines; every line needs a reason."""
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(line|branch|all)\s+(\S.*)$", text)
            if not match:
                sys.exit(f"{path}:{number}: needs FILE:LINE[-LINE], line, branch or all, and a reason")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            exclusions.append({"file": match.group(1), "first": first, "last": last, "kind": match.group(4),
                               "reason": match.group(5), "used": 0, "where": f"{path}:{number}"})
    return exclusions


def read_points(path):
    """Read a database into (keys, count) pairs."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, errors="replace") as handle:
        for line in handle:
            match = pattern.match(line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def merge(databases, merged):
    """Merge databases into one with verilator_coverage; return its output on failure, else None."""
    result = subprocess.run(["verilator_coverage", "--write", merged] + databases,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    if result.returncode != 0 or not os.path.exists(merged):
        return result.stdout or f"verilator_coverage exited with {result.returncode}"
    return None


def code_points(points):
    """Hits of every line and branch point of rtl/, merged over its instances and keyed
    by kind, file under rtl/, line, name and comment."""
    merged = {}
    for fields, count in points:
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            continue
        match = RTL_PATH.search(fields.get("f", ""))
        if not match:
            continue
        key = (kind, match.group(1), int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count
    return merged


def exclusion_of(exclusions, kind, name, line):
    """The exclusion rule that covers a point, or None."""
    return next((e for e in exclusions if e["file"] == name and e["first"] <= line <= e["last"]
                 and e["kind"] in (kind, "all")), None)


def code_figures(points, exclusions):
    """Line and branch coverage of rtl/, each point merged over its instances."""
    figures = {"line": [0, 0], "branch": [0, 0]}
    missed = {"line": [], "branch": []}
    for (kind, name, line, _, comment), count in sorted(code_points(points).items()):
        rule = exclusion_of(exclusions, kind, name, line)
        if rule:
            rule["used"] += 1
            continue
        figures[kind][1] += 1
        if count > 0:
            figures[kind][0] += 1
        else:
            missed[kind].append((name, line, comment))
    return figures, missed


def cover_figures(points):
    """Hits of every covergroup bin, summed over builds and tests."""
    bins = {}
    for fields, count in points:
        if fields.get("t") == "covergroup":
            name = fields["page"].split("/", 1)[1] + "." + fields["h"].split(".", 1)[1]
            bins[name] = bins.get(name, 0) + count
    return bins


def hit_sets(points, exclusions):
    """The RTL line and branch points and the bins that a database reaches, outside the exclusions."""
    hits = {("bin", name) for name, count in cover_figures(points).items() if count > 0}
    for (kind, name, line, point, comment), count in code_points(points).items():
        if count > 0 and exclusion_of(exclusions, kind, name, line) is None:
            hits.add((kind, f"rtl/{name}:{line}", point, comment))
    return hits


def test_cpu(log_path):
    """CPU seconds of a test from Verilator's closing line of its log, or None."""
    try:
        with open(log_path, errors="replace") as handle:
            match = CPU_LINE.search(handle.read())
    except OSError:
        return None
    return float(match.group(1)) if match else None
