"""Simulator log reader"""
import re

# Run-time reports: SEVERITY: FILE:LINE: MESSAGE, then a line with the time and scope
REPORT = re.compile(r"^([A-Z]+): (\S+?):(\d+): (.*)$")
SCOPE = re.compile(r"^\s+Time: \d+\s+Scope: (\S+)")
# Compile and run diagnostics of the tool itself
DIAGNOSTIC = re.compile(r"^(?:poppy|\S+:\d+(?::\d+)?): ([a-z ]+): ")
HARMLESS = ("note", "warning", "info")
# The tool's text for an assertion that fails without an action block
BARE_ASSERTION = "[ProcAssertFail]"


def read_log(text):
    """Split a simulation log into its reports and the tool's own failures.

    Every $error, $fatal and failed assertion is returned as (severity, message, scope),
    severity "error" or "fatal"; a report of any other severity but a warning or note is
    returned as "fatal", so an unknown form of failure never passes. An assertion that
    fails with no message of its own gets its scope, which names it, in the message.
    Every compile or run diagnostic of the tool above a warning (a build failure, a fault
    in the C model) is returned as a failure line."""
    reports = []
    failures = []
    lines = text.splitlines()
    for index, line in enumerate(lines):
        report = REPORT.match(line)
        if report:
            severity, _, _, message = report.groups()
            scope = ""
            if index + 1 < len(lines):
                follow = SCOPE.match(lines[index + 1])
                if follow:
                    scope = follow.group(1)
            if severity in ("WARNING", "INFO", "NOTE"):
                continue
            if message.startswith(BARE_ASSERTION) and scope:
                message = f"{message} ({scope})"
            reports.append(("error" if severity == "ERROR" else "fatal", message, scope))
            continue
        diagnostic = DIAGNOSTIC.match(line)
        if diagnostic and diagnostic.group(1) not in HARMLESS:
            failures.append(line)
    return reports, failures
