import argparse
import os
import re
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# DATA OF A COVERAGE RUN
# make test RTL_COVERAGE=1 leaves one data file per top-level test beside its
# result, in every results folder of the model, and one per unit testbench
# model in that model's build folder. The gated builds are those that ship,
# at 96 lanes. The 24-lane figures are printed for information.
TOP_MODELS = {
    "D": ["r0_l96"],
    "R": ["r1_l96"],
    "L24": ["r0_l24", "r1_l24"],
}

# Unit testbench models by build, as the unit Makefiles name their folders.
# The weight fetch and the activation unit have no build R logic, so their
# one model counts for both builds. The correction unit exists only in build R.
UNIT_MODELS = {
    "D": {
        "act": ["act/sim_build"],
        "dec": ["dec/sim_r0"],
        "dq": ["dq/sim_build_r0_l96"],
        "lut": ["lut/unit/sim_build"],
        "tbl": ["tbl/unit_l96_r0/sim_build"],
        "wf": ["wf/sim_build"],
        "cor": [],
    },
    "R": {
        "act": ["act/sim_build"],
        "cor": ["cor/unit_l96/sim_build"],
        "dec": ["dec/sim_r1"],
        "dq": ["dq/sim_build_r1_l96"],
        "lut": ["lut/unit_r1/sim_build"],
        "tbl": ["tbl/unit_l96_r1/sim_build"],
        "wf": ["wf/sim_build"],
    },
    "L24": {
        "act": ["act/sim_build_l24"],
        "cor": ["cor/unit_l24/sim_build"],
        "dec": ["dec/sim_r0_l24", "dec/sim_r1_l24"],
        "dq": ["dq/sim_build_r0_l24", "dq/sim_build_r1_l24"],
        "lut": ["lut/unit_l24/sim_build", "lut/unit_l24_r1/sim_build"],
        "tbl": ["tbl/unit_l24_r0/sim_build"],
        "wf": [],
    },
}
# Results file of each unit model's run, as the unit Makefiles name them
UNIT_RESULTS = {
    "act/sim_build": "act/results.xml",
    "act/sim_build_l24": "act/results_l24.xml",
    "cor/unit_l96/sim_build": "cor/unit_l96/results.xml",
    "cor/unit_l24/sim_build": "cor/unit_l24/results.xml",
    "dec/sim_r0": "dec/results_d.xml",
    "dec/sim_r1": "dec/results_r.xml",
    "dec/sim_r0_l24": "dec/results_d_l24.xml",
    "dec/sim_r1_l24": "dec/results_r_l24.xml",
    "dq/sim_build_r0_l96": "dq/results_r0_l96.xml",
    "dq/sim_build_r1_l96": "dq/results_r1_l96.xml",
    "dq/sim_build_r0_l24": "dq/results_r0_l24.xml",
    "dq/sim_build_r1_l24": "dq/results_r1_l24.xml",
    "lut/unit/sim_build": "lut/unit/results.xml",
    "lut/unit_r1/sim_build": "lut/unit_r1/results.xml",
    "lut/unit_l24/sim_build": "lut/unit_l24/results.xml",
    "lut/unit_l24_r1/sim_build": "lut/unit_l24_r1/results.xml",
    "tbl/unit_l96_r0/sim_build": "tbl/unit_l96_r0/results.xml",
    "tbl/unit_l96_r1/sim_build": "tbl/unit_l96_r1/results.xml",
    "tbl/unit_l24_r0/sim_build": "tbl/unit_l24_r0/results.xml",
    "wf/sim_build": "wf/results.xml",
}
GATED = ("D", "R")
TITLES = {"D": "build D, LANES = 96", "R": "build R, LANES = 96", "L24": "LANES = 24, not gated"}

POINT = re.compile(r"^C '(.*)' (\d+)$")
LINE_WAIVER = re.compile(r"^(rtl/\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$")
COVER_WAIVER = re.compile(r"^cover\s+(\w+)\s+(\S.*)$")
COVER_DECL = re.compile(r"\b(\w+)\s*:\s*cover\s+property\b")


class ReportError(Exception):
    pass


# DATA FILES
# Verilator writes the data file as the simulator exits, after cocotb wrote
# the results file of the same run. A data file older than that results file
# or than the model was left by an earlier run, for example one built without
# counters or from older RTL.
def usable(dat, results, model, failures):
    if not dat.is_file():
        failures.append(f"{dat}: coverage data missing")
        return False
    for path in (results, model):
        if not path.is_file():
            failures.append(f"{dat}: {path} missing, so the run that wrote the data is unknown")
            return False
    for path in (results, model):
        if dat.stat().st_mtime_ns < path.stat().st_mtime_ns:
            failures.append(f"{dat}: coverage data older than {path}, so an earlier run wrote it")
            return False
    return True


def top_data(top_dir, model, failures):
    folder = top_dir / model
    runs = sorted(path for path in folder.glob("results*") if path.is_dir())
    if not runs:
        failures.append(f"{folder}: no results folder, run make test RTL_COVERAGE=1 first")
        return []
    data = []
    for run in runs:
        tests = sorted(path.stem for path in run.glob("*.rc"))
        if not tests:
            failures.append(f"{run}: no test ran")
        for test in tests:
            dat = run / f"{test}.dat"
            if usable(dat, run / f"{test}.xml", folder / "Vtop", failures):
                data.append(dat)
    return data


def unit_data(unit_dir, models, failures):
    benches = sorted(path.parent.name for path in (ROOT / "dv" / "unit").glob("*/Makefile"))
    data = []
    for bench in benches:
        if bench not in models:
            failures.append(f"dv/unit/{bench}: no coverage data is defined for this testbench")
            continue
        for folder in models[bench]:
            dat = unit_dir / folder / "coverage.dat"
            if folder not in UNIT_RESULTS:
                failures.append(f"{folder}: no results file is defined for this unit model")
            elif usable(dat, unit_dir / UNIT_RESULTS[folder], unit_dir / folder / "Vtop", failures):
                data.append((bench, dat))
    return data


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


def repo_path(name, bench, source_root):
    """Path of a point's source relative to the tree it was built from."""
    path = Path(os.path.normpath(name if os.path.isabs(name) else bench / name))
    for base in (source_root, ROOT):
        try:
            return path.relative_to(base).as_posix()
        except ValueError:
            continue
    return None


def read_waivers():
    lines, covers = [], {}
    with open(WAIVERS) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            where = f"{WAIVERS.name}:{number}"
            match = COVER_WAIVER.match(line)
            if match:
                covers[match.group(1)] = {"reason": match.group(2), "where": where}
                continue
            match = LINE_WAIVER.match(line)
            if not match:
                raise ReportError(f"{where}: expected 'rtl/<file> first[-last] reason' or 'cover <label> reason'")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            lines.append({"file": match.group(1), "lines": range(first, last + 1), "reason": match.group(4),
                          "where": where, "used": set()})
    return lines, covers


def waived(waivers, name, line, build):
    for waiver in waivers:
        if waiver["file"] == name and line in waiver["lines"]:
            waiver["used"].add(build)
            return True
    return False


def collect(sources, waivers, build):
    """Merge the points of every data file, all instances of a module together."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    for dat, bench, source_root in sources:
        for fields, count in read_points(dat):
            name = repo_path(fields["f"], bench, source_root)
            kind = fields["t"]
            line = int(fields["l"])
            if kind == "user":
                label = fields.get("o", "") or fields.get("h", "").rsplit(".", 1)[-1]
                covers[(name or fields["f"], label)] += count
                continue
            if name is None or not name.startswith("rtl/"):
                continue
            if kind not in ("line", "branch"):
                raise ReportError(f"{dat}: unexpected point type '{kind}' at {name}:{line}")
            listed = {line}
            if fields.get("S"):
                listed |= parse_lines(fields["S"], f"{name}:{line}")
            for number in listed:
                if not waived(waivers, name, number, build):
                    lines[(name, number)] += count
            if kind == "branch" and not waived(waivers, name, line, build):
                branches[(name, line, fields.get("n", ""), fields.get("o", ""))] += count
    return lines, branches, covers


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def tally(counts, key):
    table = defaultdict(lambda: [0, 0])
    for point, count in counts.items():
        entry = table[key(point[0])]
        entry[0] += count > 0
        entry[1] += 1
    return table


def figure(hit, total):
    return f"{hit:5d}/{total:<5d} {percent(hit, total):5.1f}%"


def print_table(title, line_table, branch_table):
    print(f"\n{title:44s} {'lines':>17s} {'branches':>17s}")
    for name in sorted(set(line_table) | set(branch_table)):
        print(f"{name:44s} {figure(*line_table.get(name, (0, 0)))} {figure(*branch_table.get(name, (0, 0)))}")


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


def declared_covers(source_root):
    declared = {}
    for path in sorted((source_root / "dv" / "checkers").glob("*.sv")):
        for match in COVER_DECL.finditer(path.read_text()):
            declared[match.group(1)] = path.relative_to(source_root).as_posix()
    return declared


def report_build(build, sources, waivers, work, source_root, failures, summary):
    gated = build in GATED
    lines, branches, covers = collect(sources, waivers, build)
    print(f"\n=== {TITLES[build]}: {len(sources)} data files")
    line_files = tally(lines, lambda name: name)
    branch_files = tally(branches, lambda name: name)
    print_table("file", line_files, branch_files)
    unit = lambda name: "/".join(name.split("/")[:2])
    print_table("unit", tally(lines, unit), tally(branches, unit))

    line_hit = sum(count > 0 for count in lines.values())
    branch_hit = sum(count > 0 for count in branches.values())
    line_total, branch_total = len(lines), len(branches)
    print(f"\n{'total':44s} {figure(line_hit, line_total)} {figure(branch_hit, branch_total)}")

    for name in sorted({part.relative_to(source_root).as_posix() for part in (source_root / "rtl").rglob("*.v")}
                       - set(line_files)):
        print(f"no line points: {name}")

    uncovered = work / f"uncovered_{build}.txt"
    write_uncovered(lines, branches, uncovered)
    print(f"uncovered lines and branches: {uncovered}")
    summary.append((build, line_hit, line_total, branch_hit, branch_total))

    # Cover points, all instances of a checker merged
    print(f"\ncover points, {TITLES[build]}")
    hits = defaultdict(int)
    for (name, label), count in sorted(covers.items()):
        hits[label] += count
        print(f"  {label:28s} {count:10d}  {name}")
    if not gated:
        return hits
    if not line_total or not branch_total:
        failures.append(f"{build}: no RTL line or branch points were found")
    if percent(line_hit, line_total) < LINE_TARGET:
        failures.append(f"{build}: line coverage {percent(line_hit, line_total):.1f}% is below {LINE_TARGET:.0f}%")
    if percent(branch_hit, branch_total) < BRANCH_TARGET:
        failures.append(f"{build}: branch coverage {percent(branch_hit, branch_total):.1f}% "
                        f"is below {BRANCH_TARGET:.0f}%")
    return hits


def judge_covers(hits, known, declared, failures):
    """A cover point counts as hit when either gated build hit it."""
    print("\ncover points of both builds")
    for label, count in sorted(hits.items()):
        listing = known.get(label)
        if count == 0 and listing:
            print(f"  {label:28s} not hit, known: {listing['reason']}")
        elif count == 0:
            print(f"  {label:28s} not hit")
            failures.append(f"cover point {label} was never hit")
        elif listing:
            failures.append(f"{listing['where']}: {label} is listed as not hit but was hit {count} times")
    # A cover property elaborated only at 24 lanes has no point in either
    # gated build, so it must be listed too.
    for label, listing in sorted(known.items()):
        if label not in declared:
            failures.append(f"{listing['where']}: {label} is listed but no checker declares it")
    for label, checker in sorted(declared.items()):
        if label in hits:
            continue
        if label in known:
            print(f"  {label:28s} no point, known: {known[label]['reason']}")
        else:
            failures.append(f"{checker}: cover property {label} has no point in either build")


def main():
    parser = argparse.ArgumentParser(description="Line, branch and cover-point coverage of a make test RTL_COVERAGE=1 run.")
    parser.add_argument("--top-dir", type=Path, default=ROOT / "build" / "coverage" / "tb",
                        help="folder of the top-level models built with RTL_COVERAGE=1")
    parser.add_argument("--unit-dir", type=Path, default=ROOT / "build",
                        help="folder holding the unit testbench builds")
    parser.add_argument("--source-root", type=Path, default=ROOT,
                        help="tree the models were built from, when it is a copy")
    parser.add_argument("--work", type=Path, default=ROOT / "build" / "coverage")
    args = parser.parse_args()

    args.work.mkdir(parents=True, exist_ok=True)
    source_root = args.source_root.resolve()
    failures = []
    summary = []
    try:
        waivers, known = read_waivers()
        hits = defaultdict(int)
        for build in list(GATED) + ["L24"]:
            build_failures = failures if build in GATED else []
            sources = []
            for model in TOP_MODELS[build]:
                for dat in top_data(args.top_dir, model, build_failures):
                    sources.append((dat, source_root / "dv" / "tb", source_root))
            for bench, dat in unit_data(args.unit_dir, UNIT_MODELS[build], build_failures):
                sources.append((dat, source_root / "dv" / "unit" / bench, source_root))
            for missing in build_failures if build not in GATED else []:
                print(f"{TITLES[build]}: left out: {missing}")
            if sources:
                build_hits = report_build(build, sources, waivers, args.work, source_root, failures, summary)
                if build in GATED:
                    for label, count in build_hits.items():
                        hits[label] += count

        print()
        for waiver in waivers:
            used = ", ".join(sorted(waiver["used"] & set(GATED))) or "no gated build"
            print(f"waived {waiver['file']} {waiver['lines'].start}-{waiver['lines'].stop - 1} ({used}): "
                  f"{waiver['reason']}")
            if not waiver["used"] & set(GATED):
                failures.append(f"{waiver['where']}: waiver matches no line point of a gated build")
        judge_covers(hits, known, declared_covers(source_root), failures)
    except (ReportError, OSError) as error:
        failures.append(str(error))

    print()
    for build, line_hit, line_total, branch_hit, branch_total in summary:
        print(f"{TITLES[build]:28s} lines {percent(line_hit, line_total):5.1f}% ({line_hit}/{line_total}), "
              f"branches {percent(branch_hit, branch_total):5.1f}% ({branch_hit}/{branch_total})")
    if failures:
        print("\ncoverage: FAIL")
        for failure in failures:
            print(f"  {failure}")
        return 1
    print("\ncoverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
