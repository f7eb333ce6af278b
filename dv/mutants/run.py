"""Applies each planted fault of mutants.tsv to a copy and runs its test.

These faults are deliberate test bugs. A mutant is killed only when its test
reports a failure. A build error removes nothing by itself and is reported,
and a wall-clock time-out counts as a survivor.
"""

import argparse
import concurrent.futures
import csv
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from check_results import read_cases  # noqa: E402

TABLE = Path(__file__).with_name("mutants.tsv")
WORK = ROOT / "build" / "mutants"
COPY = ["rtl", "dv", "Makefile"]


def failures(work):
    # Unit makefiles leave results in different places (dv/unit/dec writes one
    # file per build, dv/unit/lut writes under build/), so every results file of
    # the copy is read. Per-test files under a sim_build folder are skipped,
    # because the top-level suite merges them with its known-issues list.
    cases, failed = 0, 0
    for results in sorted(work.rglob("results*.xml")):
        if any(part.startswith("sim_") for part in results.relative_to(work).parts):
            continue
        names, failures_here = read_cases(results)
        cases += len(names)
        failed += len(failures_here)
    if not cases:
        return None
    return failed


def run(row, timeout):
    work = WORK / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for name in COPY:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, work / name,
                            ignore=shutil.ignore_patterns("sim_build*", "__pycache__", "results.xml"))
        else:
            shutil.copy(source, work / name)

    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "line gone"
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    test_dir, _, test_filter = row["test"].partition(":")
    command = ["make", "-C", test_dir]
    if test_filter and test_dir == "dv/tb":
        command.append(f"TESTS={test_filter}")
    elif test_filter:
        command.append(f"COCOTB_TEST_FILTER={test_filter}")
    try:
        done = subprocess.run(command, cwd=work, capture_output=True, text=True,
                              timeout=timeout)
    except subprocess.TimeoutExpired:
        return "survived (wall-clock time-out)"
    (work / "log.txt").write_text(done.stdout + done.stderr)
    failed = failures(work)
    if failed is None:
        return "build error"
    if failed:
        return "killed"
    return "build error" if done.returncode else "survived"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="run only these units' rows")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()
    rows = list(csv.DictReader((line for line in TABLE.open() if not line.startswith("#")), delimiter="\t"))
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if not rows:
        print("no mutant rows selected")
        return 1
    def outcome(row):
        return run(row, args.timeout) if row["test"] else "no catching test named"

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(outcome, rows))
    bad = 0
    for row, result in zip(rows, outcomes):
        print(f"{row['id']} {row['unit']:4} {row['kind']:8} {result}")
        if result != "killed":
            bad += 1
    print(f"{len(rows) - bad} of {len(rows)} killed")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
