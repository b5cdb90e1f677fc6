"""Known-issues list reader"""
import re

# Tags of lines that name no failing test or proof
TAGS = ("target:", "weakness:", "not-run:")
FIELD = re.compile(r'match="((?:[^"\\]|\\.)*)"(?=\s|$)')


class ListError(Exception):
    """A line of the known-issues list that cannot be used."""


def read_known(path):
    """Map each failing test or proof of the list (NAME, formal:NAME or coverage:NAME) to
    its patterns and reason. A failing line without a match= field is an error of the list."""
    known = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            name, _, rest = line.partition(" ")
            if name.startswith(TAGS):
                continue
            rest = rest.strip()
            patterns = []
            while True:
                field = FIELD.match(rest)
                if not field:
                    break
                try:
                    patterns.append(re.compile(field.group(1)))
                except re.error as error:
                    raise ListError(f"{path}:{number}: {name}: match=\"{field.group(1)}\" is no regular expression "
                                    f"({error})")
                rest = rest[field.end():].strip()
            if not patterns:
                raise ListError(f"{path}:{number}: {name} gives no match=\"REGEX\" field for its failure")
            if name in known:
                raise ListError(f"{path}:{number}: {name} is listed twice")
            known[name] = {"patterns": patterns, "reason": rest}
    return known


def testbench_errors(reports):
    """Split a run's reports, each (severity, message), into its error lines and the reasons
    why it did not end on its own. The testbench's closing TEST FAILED line is no error line
    but must be there exactly once, and a fatal report (the watchdog among them) ends a run
    before its verdict."""
    errors = []
    closing = []
    abnormal = []
    for severity, message in reports:
        if severity == "fatal":
            abnormal.append(f"fatal: {message}")
        elif message.startswith("TEST FAILED"):
            closing.append(message)
        else:
            errors.append(message)
    if len(closing) != 1:
        abnormal.append(f"{len(closing)} closing TEST FAILED lines, one expected")
    else:
        count = re.search(r"(\d+) (?:errors|mismatches)", closing[0])
        if count and int(count.group(1)) > len(errors):
            abnormal.append(f"the closing line counts {count.group(1)} errors, the log shows {len(errors)}")
    return errors, abnormal


def judge(entry, errors, abnormal):
    """Decide whether a failing run is its listed failure. errors holds the text of every
    error line of the run, and abnormal every reason why it did not end on its own. Return
    the verdict, the patterns that matched and the lines that matched none."""
    used = []
    unmatched = []
    for text in errors:
        pattern = next((p for p in entry["patterns"] if p.search(text)), None)
        if pattern is None:
            unmatched.append(text)
        elif pattern.pattern not in used:
            used.append(pattern.pattern)
    known = not abnormal and bool(errors) and not unmatched
    return known, used, unmatched


def describe(known, used, unmatched, abnormal, errors):
    """Give the lines that explain a verdict on a listed run."""
    if known:
        return ["matched " + " ".join(f'match="{pattern}"' for pattern in used)]
    lines = [f"not the listed failure: {reason}" for reason in abnormal]
    if not errors and not abnormal:
        lines.append("not the listed failure: the run shows no error line")
    lines += [f"not the listed failure: {text}" for text in unmatched]
    return lines
