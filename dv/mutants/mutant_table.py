"""Read the mutant table and apply one row of it to a copy of an RTL file."""
import os

HERE = os.path.dirname(os.path.abspath(__file__))
TABLE = os.path.join(HERE, "mutants.tsv")


def read_rows(path=TABLE):
    with open(path) as handle:
        lines = handle.read().splitlines()
    names = lines[0].split("\t")
    return [dict(zip(names, line.split("\t"))) for line in lines[1:] if line.strip()]


def locate(lines, row):
    """Find the row's line: at its number, or else the one line that still holds its old text."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def apply(row, source, target):
    """Write source with the row's line replaced to target; False when the line is gone."""
    with open(source) as handle:
        lines = handle.read().split("\n")
    index = locate(lines, row)
    if index is None:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    with open(target, "w") as handle:
        handle.write("\n".join(lines))
    return True
