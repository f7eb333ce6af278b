"""Fails when a cocotb results file is missing, empty or records a failure.

A test listed in dv/tb/known_issues.txt keeps its failure element in the
merged results and carries a known_issue property with the listed reason.
It is counted apart and does not fail the check. With --modules the check
also fails when a test that those modules define has no result, because
cocotb's own check passes a run that recorded no test at all.
"""

import argparse
import importlib
import os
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


def failure(case):
    """Exception type and message of a failed case, each empty when not recorded."""
    detail = case.find("failure")
    if detail is None:
        detail = case.find("error")
    if detail is None:
        return "", ""
    return detail.get("type", ""), detail.get("message", "")


def read_cases(path):
    """Every test case of a results file as (name, status) pairs."""
    cases = ET.parse(path).getroot().findall(".//testcase")
    return [(case.get("name"), status(case)) for case in cases]


def defined_tests(modules, folder):
    """Names of the cocotb tests the modules define, as cocotb names them.

    The modules are imported with the environment of the run, so a test that a
    module defines only for some LANES or BUILD_R is expected only there.
    """
    from cocotb.regression import Test, TestGenerator

    sys.path.insert(0, os.path.abspath(folder))
    names = []
    for module in modules:
        for value in vars(importlib.import_module(module)).values():
            if isinstance(value, Test):
                names.append(value.name)
            elif isinstance(value, TestGenerator):
                names += [test.name for test in value.generate_tests()]
    return names


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a cocotb results file.")
    parser.add_argument("results")
    parser.add_argument("--modules", nargs="+", default=[],
                        help="test modules whose every test must have a result")
    parser.add_argument("--dir", default=".", help="folder of the test modules")
    args = parser.parse_args(argv)
    path = args.results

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
    missing, extra = [], []
    if args.modules:
        try:
            expected = defined_tests(args.modules, args.dir)
        except Exception as error:  # noqa: BLE001, any import failure means the check cannot run
            print(f"{path}: cannot read the tests of {' '.join(args.modules)} ({type(error).__name__}: {error})")
            return 1
        if not expected:
            print(f"{path}: {' '.join(args.modules)} define no test")
            return 1
        recorded = [name for name, _ in cases]
        missing = [name for name in expected if name not in recorded]
        extra = [name for name in recorded if name not in expected]

    line = f"{len(counts['passed'])} passed, {len(counts['known'])} known issues"
    if counts["skipped"]:
        line += f", {len(counts['skipped'])} skipped"
    if missing:
        line += f", {len(missing)} not run"
    if extra:
        line += f", {len(extra)} not defined"
    print(f"{path}: {line}, {len(counts['failed'])} failed")
    for name in counts["known"]:
        print(f"  KNOWN ISSUE {name}")
    for name in counts["skipped"]:
        print(f"  SKIPPED {name}")
    for name in counts["failed"]:
        print(f"  FAIL {name}")
    for name in missing:
        print(f"  NOT RUN {name}")
    for name in extra:
        print(f"  NOT DEFINED {name} has a result but no module defines it")
    if missing and os.environ.get("COCOTB_TEST_FILTER"):
        print(f"  COCOTB_TEST_FILTER={os.environ['COCOTB_TEST_FILTER']} left tests out")

    # A skipped or missing test checked nothing, so it fails the run like a failure
    return 1 if counts["failed"] or counts["skipped"] or missing or extra else 0


if __name__ == "__main__":
    sys.exit(main())
