"""Fails when a cocotb results file is missing, empty or records a failure."""

import sys
import xml.etree.ElementTree as ET


def read_cases(path):
    """Names of every test case in a results file, and of those that failed."""
    cases = ET.parse(path).getroot().findall(".//testcase")
    failed = [case.get("name") for case in cases
              if case.find("failure") is not None or case.find("error") is not None]
    return [case.get("name") for case in cases], failed


def main(path):
    try:
        cases, failed = read_cases(path)
    except (OSError, ET.ParseError) as error:
        print(f"{path}: cannot read results ({error})")
        return 1
    if not cases:
        print(f"{path}: no test ran")
        return 1
    print(f"{path}: {len(cases) - len(failed)} passed, {len(failed)} failed")
    for name in failed:
        print(f"  FAIL {name}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
