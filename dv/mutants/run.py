"""Applies the planted faults of mutants.tsv to copies and runs their tests.

These faults are deliberate test bugs and never reach the product RTL. A
mutant is killed only when a test fails one of its own checks (a scoreboard
or monitor assertion, the cycle watchdog or a simulated-time limit) or a
bound assertion stops the simulator. A build error, a crash of the
testbench, a wall-clock time-out or a missing line is no kill, and an
outcome that differs from the row's expected outcome fails the run.
"""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from check_results import failure, status  # noqa: E402

TABLE = Path(__file__).with_name("mutants.tsv")
COPY = ["rtl", "dv", "Makefile"]
IGNORE = shutil.ignore_patterns("sim_build*", "__pycache__", "results*.xml", "*.pyc")
FAILED = re.compile(r"cocotb\.regression\s+\S+ failed")
EXPECTED = {"killed": "killed", "survives": "survived", "equivalent": "survived"}

# KILL RULES
# A test kills a row when it fails a check of its own (AssertionError, which
# the cycle watchdogs of the testbenches raise too, or SimTimeoutError from a
# simulated-time limit) or when a bound assertion stops Verilator. cocotb
# then records SimFailure for the running test and every later one. Any other
# exception is an error of the testbench, not a kill. The exception is known
# by name only, so the testbenches' own AssertionError classes (the protocol
# monitors' MonitorError) are collected from their sources.
ASSERTION_CLASS = re.compile(r"^class (\w+)\(AssertionError\):", re.MULTILINE)
KILL_TYPES = {"AssertionError", "SimTimeoutError"}
for source in (ROOT / "dv").rglob("*.py"):
    KILL_TYPES.update(ASSERTION_CLASS.findall(source.read_text(errors="replace")))
BOUND_ASSERTION = re.compile(r"%Error: \S+: Assertion failed in ")
LOG_RECORD = re.compile(r"^\s*\d[\d.]*[a-z]*s\s+(DEBUG|INFO|WARNING|ERROR|CRITICAL)\s")
EXCEPTION_LINE = re.compile(r"([A-Za-z_][\w.]*)(:|$)")

# Verilator writes its headers just before compiling them and uses a
# precompiled header, which ccache caches only with these relaxed checks.
CCACHE_SLOPPINESS = "pch_defines,time_macros,include_file_mtime,include_file_ctime"


def read_table():
    with TABLE.open() as handle:
        rows = list(csv.DictReader((line for line in handle if not line.startswith("#")), delimiter="\t"))
    for row in rows:
        for setting in row["test"].split()[1:]:
            if not re.fullmatch(r"[A-Z_][A-Z0-9_]*=\S+", setting):
                raise SystemExit(f"{row['id']}: '{setting}' in the test column is not a make variable setting")
        if row["expect"] not in EXPECTED:
            raise SystemExit(f"{row['id']}: expected outcome '{row['expect']}' is not one of {sorted(EXPECTED)}")
        if row["expect"] != "killed" and not row["reason"].strip():
            raise SystemExit(f"{row['id']}: a row not expected to be killed needs a reason")
    return rows


def locate(lines, row):
    """Index of the row's line, or None when it is gone or ambiguous.

    The recorded line is used when it still holds the old text. After edits
    elsewhere in the file, the old text is accepted only where it occurs
    exactly once in the file.
    """
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def copy_tree(work):
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for name in COPY:
        source = ROOT / name
        if source.is_dir():
            shutil.copytree(source, work / name, ignore=IGNORE)
        else:
            shutil.copy(source, work / name)


def exception_type(block):
    """Name of the last exception in a cocotb failure record, or an empty string.

    The record holds either a traceback, whose frames are indented under its
    header, or only the exception line, as for SimFailure.
    """
    lines = [line.rstrip("\n") for line in block if line.strip()]
    if not lines:
        return ""
    indent = min(len(line) - len(line.lstrip()) for line in lines)
    kind, in_frames = "", False
    for line in (line[indent:] for line in lines):
        if line.startswith("Traceback (most recent call last):"):
            in_frames = True
            continue
        if line.startswith(" ") or not (in_frames or not kind):
            continue
        match = EXCEPTION_LINE.match(line)
        if match:
            kind = match.group(1).rsplit(".", 1)[-1]
            in_frames = False
    return kind


def judge_case(kind, message):
    """Outcome of one failed test case under the kill rules."""
    if kind in KILL_TYPES:
        return "killed"
    if message.startswith("no result"):
        return "wall-clock time-out" if "wall-clock limit" in message else "no result"
    if message.startswith("passed, but"):
        return message.removeprefix("passed, but ")
    if kind == "SimFailure":
        return "simulation ended without a bound assertion"
    return f"test error ({kind or 'no exception type'})"


def judge(work, log, finished):
    # Unit makefiles leave results in different places (dv/unit/dec writes one
    # file per build, dv/unit/lut writes under build/), so every results file of
    # the copy is read. Per-test files of the top-level suite are skipped,
    # because its merged file carries the known-issues list, and their logs
    # are read for bound assertions.
    outcomes, count = [], 0
    logs = [log]
    for results in sorted(work.rglob("results*.xml")):
        if "results" in results.parent.name:
            continue
        try:
            root = ET.parse(results).getroot()
        except ET.ParseError:
            outcomes.append(f"unreadable results file {results.relative_to(work)}")
            continue
        for case in root.iter("testcase"):
            count += 1
            # A listed known issue fails the same way without the planted line
            if status(case) == "failed":
                outcomes.append(judge_case(*failure(case)))
            elif status(case) == "skipped":
                outcomes.append("test skipped")
    for test_log in sorted(work.rglob("*.log")):
        if test_log.parent.name.startswith("results"):
            logs.append(test_log.read_text(errors="replace"))
    if "killed" in outcomes or any(BOUND_ASSERTION.search(text) for text in logs):
        return "killed"
    if outcomes:
        return outcomes[0]
    if not count:
        return "build error" if not list(work.rglob("Vtop")) else "no result"
    # Every recorded test passed, but the make failed: a later build of the
    # testbench did not build or run, or the results check found a test left out
    if not finished:
        return "incomplete run"
    return "survived"


def plant(row, work):
    """Copies the tree and applies the row. Returns a note, or None when the line is gone."""
    copy_tree(work)
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return "" if index + 1 == int(row["line"]) else f"found at line {index + 1}"


def prove(row, work_root, timeout):
    """Runs the row's eqy setup in dv/mutants/eqy against the product RTL."""
    setup = Path(__file__).with_name("eqy") / f"{row['id']}.eqy"
    if not setup.is_file():
        return "no eqy setup", ""
    work = work_root / row["id"]
    moved = plant(row, work)
    if moved is None:
        return "line gone", ""
    config = work / f"{row['id']}.eqy"
    config.write_text(setup.read_text().replace("{gold}", str(ROOT)).replace("{gate}", str(work)))
    log, _, _ = watch(["eqy", "-f", "-j2", config.name], work, dict(os.environ), timeout, stop_early=False)
    (work / "eqy.log").write_text(log)
    return ("proved equivalent" if "DONE (PASS, rc=0)" in log else "not proved"), moved


def run(row, work_root, timeout, top_gate, top_build_jobs):
    work = work_root / row["id"]
    moved = plant(row, work)
    if moved is None:
        return "line gone", ""

    target, *settings = row["test"].split()
    test_dir, _, test_filter = target.partition(":")
    command = ["make", "-C", test_dir] + settings
    env = dict(os.environ, TMPDIR=os.environ.get("TMPDIR", "/tmp"))

    # A parent make run with -O would hold the test's output until it ends,
    # so the first failure could not stop it early.
    flags = [flag for flag in env.get("MAKEFLAGS", "").split()
             if not flag.startswith(("-O", "--output-sync", "--sync-mutex"))]
    env["MAKEFLAGS"] = " ".join(flags)
    # Sources are named relative to the testbench, so the generated C++ of
    # every copy is the same outside the planted line and ccache reuses the
    # objects of the other copies. The cache is named here so that a run
    # outside make uses it too.
    if shutil.which("ccache"):
        env.update(OBJCACHE="ccache", CCACHE_SLOPPINESS=CCACHE_SLOPPINESS)
    if test_dir == "dv/tb":
        command.append(f"JOBS={top_build_jobs}")
        if test_filter:
            command.append(f"TESTS={test_filter}")
        command.append("SOURCE_ROOT=../..")
    elif test_filter:
        command.append(f"COCOTB_TEST_FILTER={test_filter}")
    gate = top_gate if test_dir == "dv/tb" else None
    if gate:
        gate.acquire()
    try:
        log, stopped, exit_status = watch(command, work, env, timeout)
    finally:
        if gate:
            gate.release()
    (work / "log.txt").write_text(log)
    # A unit testbench's results check fails a run that leaves tests out, as
    # a test filter does, so the make status says nothing there.
    finished = exit_status == 0 or (test_dir != "dv/tb" and bool(test_filter))
    return stopped or judge(work, log, finished), moved


def watch(command, work, env, timeout, stop_early=True):
    """Runs the test and stops it at the first failure that kills the row.

    A killed row needs one failing test only, so the rest of its testbench is
    not run. A failure that is no kill lets the run go on, and the results
    files decide the outcome.
    """
    process = subprocess.Popen(command, cwd=work, env=env, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    expired = threading.Event()

    def expire():
        expired.set()
        stop(process)

    timer = threading.Timer(timeout, expire)
    timer.start()
    lines, stopped, record = [], None, None
    for line in process.stdout:
        lines.append(line)
        if not stop_early or stopped:
            continue
        # A failure record ends at the next log record or at a line of
        # another program, and only then is its exception known.
        if record is not None and (LOG_RECORD.match(line) or not line.startswith(" ")):
            if exception_type(record) in KILL_TYPES:
                stopped = "killed"
                stop(process)
                continue
            record = None
        if record is not None:
            record.append(line)
        elif FAILED.search(line):
            record = []
        if BOUND_ASSERTION.search(line):
            stopped = "killed"
            stop(process)
    process.wait()
    timer.cancel()
    if not stopped and record is not None and exception_type(record) in KILL_TYPES:
        stopped = "killed"
    if expired.is_set() and not stopped:
        stopped = "wall-clock time-out"
    return "".join(lines), stopped, process.returncode


def stop(process):
    try:
        os.killpg(process.pid, signal.SIGKILL)
    except ProcessLookupError:
        pass


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="*", help="only these units' rows")
    parser.add_argument("--rows", nargs="*", help="only these rows")
    parser.add_argument("--unit-benches", action="store_true",
                        help="only rows whose test is a unit testbench")
    parser.add_argument("--top-level", action="store_true",
                        help="only rows whose test is a top-level test")
    parser.add_argument("--list", action="store_true", help="print id:unit of the selected rows and stop")
    parser.add_argument("--report", action="store_true",
                        help="compare the outcomes already recorded under --work with the table")
    parser.add_argument("--prove", action="store_true",
                        help="run the eqy proof of every selected row that expects equivalent")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--top-jobs", type=int, default=2, help="whole-block builds at a time")
    parser.add_argument("--top-build-jobs", type=int, default=4, help="compile jobs of one whole-block build")
    args = parser.parse_args()

    rows = read_table()
    if args.units:
        rows = [row for row in rows if row["unit"] in args.units]
    if args.rows:
        rows = [row for row in rows if row["id"] in args.rows]
    if args.unit_benches:
        rows = [row for row in rows if row["test"].startswith("dv/unit/")]
    if args.top_level:
        rows = [row for row in rows if row["test"].startswith("dv/tb")]
    if args.list:
        print(" ".join(f"{row['id']}:{row['unit']}" for row in rows))
        return 0
    if not rows:
        print("no mutant rows selected")
        return 1

    work_root = Path(args.work).resolve()
    if args.prove:
        rows = [row for row in rows if row["expect"] == "equivalent"]
        if not rows:
            print("no selected row expects equivalent, so there is nothing to prove")
            return 1
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            proofs = list(pool.map(lambda row: prove(row, work_root, args.timeout), rows))
        for row, (result, note) in zip(rows, proofs):
            print(f"{row['id']} {row['unit']:4} {result}" + (f" ({note})" if note else ""))
        return 0 if all(result == "proved equivalent" for result, _ in proofs) else 1
    if args.report:
        outcomes = []
        for row in rows:
            record = work_root / row["id"] / "outcome"
            outcomes.append(tuple(record.read_text().split("\t", 1)) if record.is_file() else ("not run", ""))
    else:
        top_gate = threading.Semaphore(args.top_jobs)

        def outcome(row):
            (work_root / row["id"] / "outcome").unlink(missing_ok=True)
            if not row["test"]:
                return "no catching test named", ""
            result = run(row, work_root, args.timeout, top_gate, args.top_build_jobs)
            (work_root / row["id"] / "outcome").write_text("\t".join(result))
            return result

        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            outcomes = list(pool.map(outcome, rows))

    mismatches = 0
    for row, (result, note) in zip(rows, outcomes):
        expected = EXPECTED[row["expect"]]
        verdict = "as expected" if result == expected else f"UNEXPECTED, table says {row['expect']}"
        mismatches += result != expected
        extra = f" ({note})" if note else ""
        print(f"{row['id']} {row['unit']:4} {row['kind']:8} {result:20s} {verdict}{extra}")
    killed = sum(result == "killed" for result, _ in outcomes)
    print(f"mutants: {killed} of {len(rows)} killed, {mismatches} differ from the table")
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
