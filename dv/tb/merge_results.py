import argparse
import os
import sys
import xml.etree.ElementTree as ET

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from check_results import KNOWN_ISSUE, status  # noqa: E402

CONDITIONS = ("BUILD_R", "LANES")

# timeout(1) exits with 124 after its TERM, and with 137 when it had to KILL
WALL_CLOCK = ("124", "137")


def load_known_issues(path, config):
    """Expected failure text and reason of the listed tests for this model.

    A line is a test name, optional BUILD_R=<n> and LANES=<n> conditions, the
    text its failure message must contain in double quotes, and the reason. A
    line without conditions holds for every model.
    """
    issues = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split()
            name, rest = words[0], words[1:]
            conditions = {}
            while rest and rest[0].split("=")[0] in CONDITIONS and "=" in rest[0]:
                key, _, value = rest.pop(0).partition("=")
                conditions[key] = value
            text = " ".join(rest)
            if not text.startswith('"') or text.count('"') < 2:
                raise SystemExit(f"{path}:{number}: {name} gives no expected failure text in double quotes")
            expected, _, reason = text[1:].partition('"')
            if not expected or not reason.strip():
                raise SystemExit(f"{path}:{number}: {name} is listed without a failure text or a reason")
            if all(config.get(key) == value for key, value in conditions.items()):
                issues[name] = (expected, reason.strip())
    return issues


def read_exit_status(path):
    """The simulator's exit status as text, or None when none was recorded."""
    try:
        with open(path) as handle:
            text = handle.read().strip()
    except OSError:
        return None
    return text if text.isdigit() else None


def describe(exit_status):
    if exit_status is None:
        return "no simulator exit status recorded"
    if exit_status in WALL_CLOCK:
        return f"simulator exit status {exit_status}, wall-clock limit"
    return f"simulator exit status {exit_status}"


def main():
    parser = argparse.ArgumentParser(description="Merge per-test results and apply the known-issues list.")
    parser.add_argument("--known", required=True)
    parser.add_argument("--config", nargs="*", default=[], help="BUILD_R=<n> LANES=<n> of the model")
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", required=True, help="every test that was meant to run, space separated")
    parser.add_argument("--dir", required=True, help="folder of the per-test <test>.xml and <test>.rc files")
    args = parser.parse_args()

    config = dict(item.partition("=")[::2] for item in args.config)
    issues = load_known_issues(args.known, config)
    tests = args.tests.split()
    cases = {}
    for name in tests:
        try:
            root = ET.parse(os.path.join(args.dir, f"{name}.xml")).getroot()
        except (OSError, ET.ParseError):
            continue
        for case in root.iter("testcase"):
            if case.get("name") == name:
                cases[name] = case

    suite = ET.Element("testsuite", name="prs_top")
    counts = {"passed": 0, "known": 0, "failed": 0}
    known = []
    for name in tests:
        case = cases.get(name)
        out = ET.SubElement(suite, "testcase", name=name, classname="prs_top")
        exit_status = read_exit_status(os.path.join(args.dir, f"{name}.rc"))
        state = "failed"
        if case is None:
            message = f"no result, the simulation stopped before recording this test, {describe(exit_status)}"
            detail = ET.Element("failure", message=message)
        else:
            state = status(case)
            detail = case.find("failure") if case.find("failure") is not None else case.find("error")
            if state == "skipped":
                detail = ET.Element("failure", message="skipped by the testbench")
                state = "failed"

        # A run that records its result still fails when the simulator then
        # exits badly (teardown, coverage write). A bound assertion also ends
        # with status 1 after cocotb recorded the test as failed.
        if case is not None and exit_status != "0":
            if detail is None:
                detail = ET.Element("failure", message=f"passed, but {describe(exit_status)}")
            else:
                detail.set("message", f"{detail.get('message', '')} ({describe(exit_status)})")
            state = "failed"
        if detail is not None:
            out.append(detail)

        # A listed test counts as known only when it fails the listed way
        expected = issues[name][0] if name in issues else None
        message = detail.get("message", "") if detail is not None else ""
        if expected is not None and state == "failed" and exit_status == "0" and expected in message:
            ET.SubElement(out, "properties").append(
                ET.Element("property", name=KNOWN_ISSUE, value=issues[name][1]))
            state, label = "known", "KNOWN ISSUE"
            known.append(name)
        elif expected is not None and state == "failed" and exit_status != "0":
            label = f"FAIL (listed as a known issue, but {describe(exit_status)})"
        elif expected is not None and state == "failed":
            label = f'FAIL (listed as a known issue, but the failure lacks "{expected}")'
        elif expected is not None:
            label = "PASS (listed as a known issue, take it off the list)"
        elif state == "passed":
            label = "PASS"
        elif case is None or status(case) != "failed":
            label = f"FAIL ({message})"
        else:
            label = "FAIL" if exit_status == "0" else f"FAIL ({describe(exit_status)})"
        counts[state] += 1
        print(f"{name:44s} {label}")

    ET.ElementTree(suite).write(args.out)
    print(f"{counts['passed']} passed, {counts['known']} known issues, {counts['failed']} failed")
    for name in known:
        print(f"  known issue {name}: {issues[name][1]}")
    for name, reason in issues.items():
        if name not in tests:
            print(f"  listed as a known issue but not run: {name}")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
