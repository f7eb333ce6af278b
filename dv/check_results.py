"""Fails when a cocotb results file is missing, empty or records a failure.

A test listed in dv/tb/known_issues.txt keeps its failure element in the
merged results and carries a known_issue property with the listed reason.
It is counted apart and does not fail the check.
"""

import sys
import xml.etree.ElementTree as ET

KNOWN_ISSUE = "known_issue"


def known_reason(case):
    for prop in case.iter("property"):
        if prop.get("name") == KNOWN_ISSUE:
            return prop.get("value", "")
    return None


def status(case):
    """One of passed, failed, known or skipped."""
    if known_reason(case) is not None:
        return "known"
    if case.find("failure") is not None or case.find("error") is not None:
        return "failed"
    if case.find("skipped") is not None:
        return "skipped"
    return "passed"


def read_cases(path):
    """Every test case of a results file as (name, status) pairs."""
    cases = ET.parse(path).getroot().findall(".//testcase")
    return [(case.get("name"), status(case)) for case in cases]


def main(path):
    try:
        cases = read_cases(path)
    except (OSError, ET.ParseError) as error:
        print(f"{path}: cannot read results ({error})")
        return 1
    if not cases:
        print(f"{path}: no test ran")
        return 1

    counts = {kind: [name for name, state in cases if state == kind]
              for kind in ("passed", "known", "skipped", "failed")}
    line = f"{len(counts['passed'])} passed, {len(counts['known'])} known issues"
    if counts["skipped"]:
        line += f", {len(counts['skipped'])} skipped"
    print(f"{path}: {line}, {len(counts['failed'])} failed")
    for name in counts["known"]:
        print(f"  KNOWN ISSUE {name}")
    for name in counts["skipped"]:
        print(f"  SKIPPED {name}")
    for name in counts["failed"]:
        print(f"  FAIL {name}")

    # A skipped test checked nothing, so it fails the run like a failure
    return 1 if counts["failed"] or counts["skipped"] else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
