import argparse
import sys
import xml.etree.ElementTree as ET


def load_known_issues(path):
    issues = {}
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                issues[name] = reason.strip()
    return issues


def failed(case):
    return case.find("failure") is not None or case.find("error") is not None


def main():
    parser = argparse.ArgumentParser(description="Merge per-test results and apply the known-issues list.")
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--tests", required=True, help="every test that was meant to run, space separated")
    parser.add_argument("results", nargs="*")
    args = parser.parse_args()

    issues = load_known_issues(args.known)
    cases = {}
    for path in args.results:
        try:
            root = ET.parse(path).getroot()
        except (OSError, ET.ParseError):
            continue
        for case in root.iter("testcase"):
            cases.setdefault(case.get("name"), case)

    suite = ET.Element("testsuite", name="prs_top")
    counts = {"pass": 0, "known": 0, "fail": 0}
    tests = args.tests.split()
    for name in tests:
        case = cases.get(name)
        out = ET.SubElement(suite, "testcase", name=name, classname="test_top")
        if case is None:
            ET.SubElement(out, "failure", message="no result: the simulation did not record this test")
            counts["fail"] += 1
            status = "FAIL (no result)"
        elif name in issues:
            if failed(case):
                ET.SubElement(out, "properties").append(
                    ET.Element("property", name="known_issue", value=issues[name]))
                counts["known"] += 1
                status = "KNOWN ISSUE"
            else:
                ET.SubElement(out, "failure", message="listed as a known issue but passes")
                counts["fail"] += 1
                status = "FAIL (known issue now passes, take it off the list)"
        elif failed(case):
            detail = case.find("failure") if case.find("failure") is not None else case.find("error")
            out.append(detail)
            counts["fail"] += 1
            status = "FAIL"
        else:
            counts["pass"] += 1
            status = "PASS"
        print(f"{name:40s} {status}")

    ET.ElementTree(suite).write(args.out)
    print(f"{counts['pass']} passed, {counts['known']} known issues, {counts['fail']} failed")
    for name, reason in issues.items():
        if name not in tests:
            print(f"{name:40s} listed as a known issue but not run ({reason})")
    return 1 if counts["fail"] else 0


if __name__ == "__main__":
    sys.exit(main())
