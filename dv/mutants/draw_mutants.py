#!/usr/bin/env python3
"""Draw RTL lines for the mutant table with shuf and append one row per line.

The operator is applied to the expression of the line, past any assignment
target, so a non-blocking assignment is never itself the fault.

The table (mutants.tsv) lists deliberate test bugs. Each row is applied to a
copy of the RTL by run_mutants.py, never to the product. Rows are only ever
appended: a new draw numbers its rows after the last one.
"""
import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
TABLE = os.path.join(HERE, "mutants.tsv")
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\tstatus\n"

# Fault operators, tried in this order on a drawn line; the first that applies is used
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("<=", "<"), (">=", ">"), (" < ", " <= "), (" > ", " >= "),
    ("&&", "||"), ("||", "&&"), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    (">>>", ">>"), (" + ", " - "), (" - ", " + "), (" & ", " | "), (" | ", " & "),
    ("~", ""), ("!", ""),
]

# The top and its blocks only instantiate and wire units, so no unit test owns them
WIRING_FILES = {"pvl_top.v", "pvl_acquisition.v", "pvl_symbol_path.v", "pvl_outputs.v"}

CONTROL = re.compile(r"\b(if|case)\b|==|!=|&&|\|\||_state|valid|ready|first|last|count|pending|busy|abort")
SKIP = re.compile(r"^\s*(//|`|module\b|endmodule|input\b|output\b|parameter\b|localparam\b|wire\b|reg\b|integer\b|genvar\b|\.|\)|;|begin\b|end\b|else\b\s*$)")


def unit_of(path, prefixes):
    name = os.path.basename(path)[:-2]
    name = name[len("pvl_"):] if name.startswith("pvl_") else name
    matches = [p for p in prefixes if name == p or name.startswith(p + "_")]
    if not matches:
        sys.exit(f"no unit prefix in unit_tests.tsv covers {path}")
    return max(matches, key=len)


def changed_lines(since):
    """Map each RTL file to the line numbers that differ from revision since."""
    result = subprocess.run(["git", "-C", ROOT, "diff", "-U0", since, "--", "rtl"], capture_output=True,
                            text=True, check=True)
    changed, path = {}, None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            path = line[6:] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and path:
            new = line.split()[2][1:].split(",")
            start, count = int(new[0]), int(new[1]) if len(new) > 1 else 1
            changed.setdefault(path, set()).update(range(start, start + count))
    return changed


def candidates(files, only=None, taken=frozenset()):
    control, data = [], []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, 1):
                if only is not None and number not in only.get(path, ()):
                    continue
                body = text.split("//", 1)[0].rstrip()
                if not body.strip() or SKIP.match(body) or "=" not in body and "?" not in body:
                    continue
                if mutate(body) is None or (path, text.strip()) in taken:
                    continue
                entry = f"{path}:{number}"
                (control if CONTROL.search(body) else data).append(entry)
    return control, data


def shuf(entries, count, seed):
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    with open(os.path.join(ROOT, "build", "shuf_source"), "wb") as handle:
        handle.write(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={os.path.join(ROOT, 'build', 'shuf_source')}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.split()


ASSIGN = re.compile(r"^\s*(assign\s+)?[\w\[\]\.:+\-\s`'{},]*?(<=|(?<![=!<>])=(?!=))")


CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")


def operand_start(text):
    """Return where the expression of a line starts, past any assignment target."""
    match = ASSIGN.match(text)
    return match.end() if match else 0


def condition_end(text, start):
    """Return the index of the parenthesis that closes the one before start, or None."""
    depth = 1
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return None


def regions(text):
    """Return the spans of a line that a fault may change.

    A line that opens with an if keeps its condition and, when a statement
    follows on the same line, that statement's expression past its target, so
    the non-blocking assignment after the condition is never the fault.
    """
    match = CONDITION.match(text)
    if not match:
        return [(operand_start(text), len(text))]
    close = condition_end(text, match.end())
    if close is None:
        return []
    spans = [(match.end(), close)]
    rest = text[close + 1:]
    if rest.strip() and not re.match(r"^\s*begin\b", rest):
        if not ASSIGN.match(rest):
            return []
        spans.append((close + 1 + operand_start(rest), len(text)))
    return spans


def mutate(text):
    spans = regions(text)
    for old, new in OPERATORS:
        for start, end in spans:
            position = text.find(old, start, end)
            if position >= 0:
                return old, new, position
    return None


def check():
    """Check the operator placement on lines whose form has built badly before."""
    cases = [
        ("if (take) count_reg <= count_reg + 1'b1;", "if (take) count_reg <= count_reg + 1'b0;"),
        ("if (take) count_reg <= count_reg + step;", "if (take) count_reg <= count_reg - step;"),
        ("if (a && b) x_reg <= y;", "if (a || b) x_reg <= y;"),
        ("end else if (fine_valid) fine_reg <= fine;", None),
        ("if (flag) begin", None),
        ("else if (count_reg == LAST) done_reg <= 1'b1;", "else if (count_reg != LAST) done_reg <= 1'b1;"),
        ("if (f(a, b)) x_reg <= ~y;", "if (f(a, b)) x_reg <= y;"),
        ("x_reg <= (a == b) ? c : d;", "x_reg <= (a != b) ? c : d;"),
        ("assign y = a & b;", "assign y = a | b;"),
    ]
    failures = 0
    for text, expected in cases:
        result = mutate(text)
        mutated = None if result is None else text[:result[2]] + result[1] + text[result[2] + len(result[0]):]
        status = "ok" if mutated == expected else "FAIL"
        failures += status == "FAIL"
        print(f"{status}: {text!r} -> {mutated!r}")
    if failures:
        sys.exit(f"{failures} of {len(cases)} operator placements wrong")
    print(f"all {len(cases)} operator placements as expected")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="pamplona")
    parser.add_argument("--tests", default=os.path.join(HERE, "unit_tests.tsv"))
    parser.add_argument("--since", help="draw only from RTL lines changed since this revision")
    parser.add_argument("--first", type=int, help="number of the first new row, past any row that left the table")
    parser.add_argument("--check", action="store_true", help="check the operator placement and exit")
    options = parser.parse_args()
    if options.check:
        check()
        return

    unit_tests = {}
    with open(options.tests) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                unit, test = line.split()[:2]
                unit_tests[unit] = test
    files = sorted(f"rtl/{name}" for name in os.listdir(os.path.join(ROOT, "rtl"))
                   if name.endswith(".v") and name not in WIRING_FILES)
    os.makedirs(os.path.join(ROOT, "build"), exist_ok=True)
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = [l for l in handle.read().splitlines()[1:] if l.strip()]
    # A line that a row already holds is not drawn again
    taken = {(row.split("\t")[3], row.split("\t")[5]) for row in rows}
    control, data = candidates(files, changed_lines(options.since) if options.since else None, taken)
    print(f"candidates: {len(control)} control and {len(data)} data lines")
    drawn = [(e, "control") for e in shuf(control, options.count // 2, options.seed)]
    drawn += [(e, "data") for e in shuf(data, options.count - options.count // 2, options.seed)]

    next_id = max([int(row.split("\t")[0][1:]) for row in rows], default=0) + 1
    if options.first is not None:
        if options.first < next_id:
            sys.exit(f"--first {options.first} is below the next free row M{next_id:02d}")
        next_id = options.first
    with open(TABLE, "a" if rows else "w") as handle:
        if not rows:
            handle.write(HEADER)
        for entry, kind in drawn:
            path, number = entry.rsplit(":", 1)
            with open(os.path.join(ROOT, path)) as source:
                text = source.read().splitlines()[int(number) - 1]
            old, new, position = mutate(text.split("//", 1)[0])
            mutated = text[:position] + new + text[position + len(old):]
            unit = unit_of(path, unit_tests)
            test = unit_tests.get(unit, "")
            if not test:
                sys.exit(f"no unit test named for {unit} in {options.tests}")
            handle.write(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{text.strip()}\t{mutated.strip()}\t{test}\tdrawn\n")
            print(f"M{next_id:02d} {path}:{number} {kind}: {old!r} -> {new!r}")
            next_id += 1


if __name__ == "__main__":
    main()
