import argparse
import os
import re
import signal
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
WORK = ROOT / "build" / "coverage"
TOP_DIR = ROOT / "dv" / "tb"
TOP_BUILD = "sim_build_cov"
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
CHECKERS = ROOT / "dv" / "checkers"

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
RUN_TIMEOUT = 3600
COMPILE_FLAGS = "--coverage-line --coverage-user"

# UNIT TESTBENCH RUNS
UNIT_RUNS = {
    "act": [("act", [])],
    "dec": [("dec_d", ["BUILD_R=0"]), ("dec_r", ["BUILD_R=1"])],
    "dq": [("dq", [])],
    "lut": [("lut", [])],
    "wf": [("wf", [])],
}

POINT = re.compile(r"^C '(.*)' (\d+)$")
WAIVER = re.compile(r"^(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$")
COVER_DECL = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")


class ReportError(Exception):
    pass


def run(command, cwd, env, log):
    print("coverage: " + " ".join(str(item) for item in command), flush=True)
    log.parent.mkdir(parents=True, exist_ok=True)
    with open(log, "w") as handle:
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=handle,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        try:
            return process.wait(timeout=RUN_TIMEOUT)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def coverage_env(dat=None):
    env = dict(os.environ)
    env["COMPILE_ARGS"] = COMPILE_FLAGS
    env["BUILD_ARGS"] = "-j2"
    # Every Makefile appends to COMPILE_ARGS, but dq and wf still set the old
    # PLUSARGS, which makes cocotb drop COCOTB_PLUSARGS. SIM_ARGS reaches every
    # simulator command line, so the data file is named there.
    if dat:
        env["SIM_ARGS"] = f"+verilator+coverage+file+{dat}"
    return env


def top_tests():
    output = subprocess.run(
        ["make", "-s", "--no-print-directory", "-C", str(TOP_DIR),
         "--eval=coverage-tests: ; @echo $(TESTS)", "coverage-tests"],
        capture_output=True, text=True, check=True).stdout
    tests = output.split()
    if not tests:
        raise ReportError("dv/tb lists no tests")
    return tests


# TOP-LEVEL SUITE
def run_top(failures):
    build = TOP_DIR / TOP_BUILD
    results = build / "results"
    data = build / "coverage"
    for folder in (results, data):
        folder.mkdir(parents=True, exist_ok=True)
        for path in folder.iterdir():
            path.unlink()

    status = run(["make", "-C", str(TOP_DIR), f"SIM_BUILD={TOP_BUILD}", f"{TOP_BUILD}/Vtop"],
                 ROOT, coverage_env(), build / "build.log")
    if status != 0:
        failures.append(f"dv/tb: coverage build failed, see {build / 'build.log'}")
        return []

    built = (build / "Vtop").stat().st_mtime
    tests = top_tests()
    dats = []
    for test in tests:
        result = f"{TOP_BUILD}/results/{test}.xml"
        status = run(["make", "--no-print-directory", "-C", str(TOP_DIR), f"SIM_BUILD={TOP_BUILD}",
                      f"COCOTB_TEST_FILTER=\\.{test}$", f"COCOTB_RESULTS_FILE={result}", result],
                     ROOT, coverage_env(data / f"{test}.dat"), results / f"{test}.log")
        if status is None:
            failures.append(f"dv/tb {test}: timed out after {RUN_TIMEOUT} s")
        dats.append(data / f"{test}.dat")

    # An RTL edit during the run makes the next test rebuild the model
    if (build / "Vtop").stat().st_mtime != built:
        failures.append("dv/tb: the model was rebuilt during the run, so its data mixes two RTL versions")

    merged = subprocess.run(
        [sys.executable, "merge_results.py", "--known", "known_issues.txt", "--config", "BUILD_R=0", "LANES=96",
         "--out", str(build / "results.xml"), "--tests", " ".join(tests), "--dir", str(results)],
        cwd=TOP_DIR, capture_output=True, text=True)
    print(merged.stdout, end="")
    if merged.returncode != 0:
        failures.append("dv/tb: tests failed outside the known-issues list")
    return dats


# UNIT TESTBENCHES
def run_units(failures):
    benches = sorted(path.parent.name for path in (ROOT / "dv" / "unit").glob("*/Makefile"))
    dats = []
    for bench in benches:
        if bench not in UNIT_RUNS:
            failures.append(f"dv/unit/{bench}: no coverage run is defined for this testbench")
            continue
        for name, arguments in UNIT_RUNS[bench]:
            work = WORK / name
            dat = work / "coverage.dat"
            result = work / "results.xml"
            for path in (dat, result):
                if path.exists():
                    path.unlink()
            status = run(["make", "-C", str(ROOT / "dv" / "unit" / bench), "sim",
                          f"SIM_BUILD={work / 'sim_build'}", f"COCOTB_RESULTS_FILE={result}"] + arguments,
                         ROOT, coverage_env(dat), work / "run.log")
            if status is None:
                failures.append(f"dv/unit/{bench} ({name}): timed out after {RUN_TIMEOUT} s")
            checked = subprocess.run([sys.executable, str(ROOT / "dv" / "check_results.py"), str(result)],
                                     capture_output=True, text=True)
            print(checked.stdout, end="")
            if checked.returncode != 0:
                failures.append(f"dv/unit/{bench} ({name}): tests failed, see {work / 'run.log'}")
            dats.append(dat)
    return dats


# COVERAGE DATABASE
def parse_lines(text, where):
    lines = set()
    for part in text.split(","):
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            raise ReportError(f"{where}: cannot parse line list '{text}'")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(path):
    points = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            where = f"{path}:{number}"
            if number == 1 and line.startswith("# SystemC::Coverage"):
                continue
            match = POINT.match(line)
            if not match:
                raise ReportError(f"{where}: cannot parse '{line[:80]}'")
            items = match.group(1).split("\x01")
            if items[0]:
                raise ReportError(f"{where}: cannot parse point '{match.group(1)[:80]}'")
            fields = {}
            for item in items[1:]:
                key, separator, value = item.partition("\x02")
                if not separator:
                    raise ReportError(f"{where}: cannot parse field '{item[:40]}'")
                fields[key] = value
            if not {"f", "l", "t"} <= fields.keys() or not fields["l"].isdigit():
                raise ReportError(f"{where}: point lacks a file, line or type")
            points.append((fields, int(match.group(2))))
    if not points:
        raise ReportError(f"{path}: no coverage points")
    return points


def repo_path(name):
    if not os.path.isabs(name):
        raise ReportError(f"coverage point file '{name}' is not an absolute path")
    path = os.path.realpath(name)
    try:
        return Path(path).relative_to(ROOT).as_posix()
    except ValueError:
        return None


def read_waivers():
    waivers = []
    with open(WAIVERS) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = WAIVER.match(line)
            if not match:
                raise ReportError(f"{WAIVERS.name}:{number}: expected 'file first[-last] reason'")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            waivers.append({"file": match.group(1), "lines": range(first, last + 1),
                            "reason": match.group(4), "where": f"{WAIVERS.name}:{number}", "used": 0})
    return waivers


def waived(waivers, name, line):
    for waiver in waivers:
        if waiver["file"] == name and line in waiver["lines"]:
            waiver["used"] += 1
            return True
    return False


def collect(points, waivers):
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    for fields, count in points:
        name = repo_path(fields["f"])
        kind = fields["t"]
        line = int(fields["l"])
        if kind == "user":
            label = fields.get("o", "") or fields.get("h", "").rsplit(".", 1)[-1]
            covers[(name or fields["f"], line, label)] += count
            continue
        if name is None or not name.startswith("rtl/") or kind not in ("line", "branch"):
            continue
        listed = {line}
        if fields.get("S"):
            listed |= parse_lines(fields["S"], f"{name}:{line}")
        for number in listed:
            if not waived(waivers, name, number):
                lines[(name, number)] += count
        if kind == "branch" and not waived(waivers, name, line):
            branches[(name, line, fields.get("n", ""), fields.get("o", ""))] += count
    return lines, branches, covers


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def tally(counts, key):
    table = defaultdict(lambda: [0, 0])
    for point, count in counts.items():
        entry = table[key(point[0])]
        entry[0] += count > 0
        entry[1] += 1
    return table


def print_table(title, line_table, branch_table):
    print(f"\n{title:44s} {'lines':>17s} {'branches':>17s}")
    for name in sorted(set(line_table) | set(branch_table)):
        line_hit, line_total = line_table.get(name, (0, 0))
        branch_hit, branch_total = branch_table.get(name, (0, 0))
        print(f"{name:44s} {line_hit:5d}/{line_total:<5d} {percent(line_hit, line_total):5.1f}%"
              f" {branch_hit:5d}/{branch_total:<5d} {percent(branch_hit, branch_total):5.1f}%")


def write_uncovered(lines, branches, path):
    missed = defaultdict(list)
    for (name, number), count in sorted(lines.items()):
        if count == 0:
            missed[name].append(number)
    with open(path, "w") as handle:
        for name, numbers in missed.items():
            spans = []
            for number in numbers:
                if spans and number == spans[-1][1] + 1:
                    spans[-1][1] = number
                else:
                    spans.append([number, number])
            text = ", ".join(f"{first}" if first == last else f"{first}-{last}" for first, last in spans)
            handle.write(f"{name} lines {text}\n")
        for (name, number, column, label), count in sorted(branches.items()):
            if count == 0:
                handle.write(f"{name}:{number}:{column} branch {label}\n")


def declared_covers():
    declared = {}
    for path in sorted(CHECKERS.glob("*.sv")):
        for match in COVER_DECL.finditer(path.read_text()):
            declared[match.group(1)] = path.relative_to(ROOT).as_posix()
    return declared


def report(dats, failures):
    missing = [dat for dat in dats if not dat.is_file()]
    for dat in missing:
        failures.append(f"{dat.relative_to(ROOT)}: coverage data missing")
    present = [str(dat) for dat in dats if dat.is_file()]
    if not present:
        failures.append("no coverage data to merge")
        return

    merged = WORK / "merged.dat"
    status = subprocess.run(["verilator_coverage", "--write", str(merged)] + present)
    if status.returncode != 0:
        failures.append("verilator_coverage could not merge the data files")
        return
    subprocess.run(["verilator_coverage", "--annotate", str(WORK / "annotate"), "--annotate-min", "1",
                    str(merged)], stdout=subprocess.DEVNULL)

    waivers = read_waivers()
    lines, branches, covers = collect(read_points(merged), waivers)
    for waiver in waivers:
        if not waiver["used"]:
            failures.append(f"{waiver['where']}: waiver matches no coverage point")

    line_files = tally(lines, lambda name: name)
    branch_files = tally(branches, lambda name: name)
    unit = lambda name: "/".join(name.split("/")[:2])
    print_table("file", line_files, branch_files)
    print_table("unit", tally(lines, unit), tally(branches, unit))

    line_hit = sum(count > 0 for count in lines.values())
    branch_hit = sum(count > 0 for count in branches.values())
    line_total, branch_total = len(lines), len(branches)
    print(f"\n{'total':44s} {line_hit:5d}/{line_total:<5d} {percent(line_hit, line_total):5.1f}%"
          f" {branch_hit:5d}/{branch_total:<5d} {percent(branch_hit, branch_total):5.1f}%")
    for waiver in waivers:
        print(f"waived {waiver['file']} {waiver['lines'].start}-{waiver['lines'].stop - 1}: {waiver['reason']}")

    listed = set()
    for part in (ROOT / "rtl").rglob("*.v"):
        listed.add(part.relative_to(ROOT).as_posix())
    for name in sorted(listed - set(line_files)):
        print(f"no coverage points: {name}")

    write_uncovered(lines, branches, WORK / "uncovered.txt")
    print(f"uncovered lines and branches: {(WORK / 'uncovered.txt').relative_to(ROOT)}")

    if not line_total or not branch_total:
        failures.append("no RTL line or branch points were found")
    if percent(line_hit, line_total) < LINE_TARGET:
        failures.append(f"line coverage {percent(line_hit, line_total):.1f}% is below {LINE_TARGET:.0f}%")
    if percent(branch_hit, branch_total) < BRANCH_TARGET:
        failures.append(f"branch coverage {percent(branch_hit, branch_total):.1f}% is below {BRANCH_TARGET:.0f}%")

    # Cover properties
    print("\ncover property")
    hit_by_label = defaultdict(int)
    for (name, number, label), count in sorted(covers.items()):
        hit_by_label[label] += count
        print(f"  {label:28s} {name}:{number} {count}")
    for label, checker in declared_covers().items():
        if label not in hit_by_label:
            failures.append(f"{checker}: cover property {label} has no coverage point")
        elif hit_by_label[label] == 0:
            failures.append(f"{checker}: cover property {label} was never hit")


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-property coverage of the RTL.")
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of the last run without simulating")
    args = parser.parse_args()

    WORK.mkdir(parents=True, exist_ok=True)
    failures = []
    try:
        if args.report_only:
            tests = top_tests()
            dats = [TOP_DIR / TOP_BUILD / "coverage" / f"{test}.dat" for test in tests]
            dats += [WORK / name / "coverage.dat"
                     for runs in UNIT_RUNS.values() for name, _ in runs]
        else:
            dats = run_top(failures) + run_units(failures)
        report(dats, failures)
    except (ReportError, OSError, subprocess.CalledProcessError) as error:
        failures.append(str(error))

    if failures:
        print("\ncoverage: FAIL")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("\ncoverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
