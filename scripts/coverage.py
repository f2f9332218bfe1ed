#!/usr/bin/env python3
"""Runs the unit and top-level suite on Verilator with coverage and reports the RTL's figures."""

import argparse
import fnmatch
import json
import os
import re
import shlex
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

COVER_LIST = run_tests.COVER_LIST
LAYOUT_BUILD = "full8k"
TOP_BUILDS = ("full", "nokeystream", "nodecomp", "tcmonly")
TOP_SEEDS = 1
EXCLUSIONS = ROOT / "dv/coverage/exclusions.txt"
KNOWN_ISSUES = ROOT / "dv/tests/known_issues.txt"
LINE_TARGET = 90.0
BRANCH_TARGET = 90.0
BUILD_TIMEOUT = 2400
POINT = re.compile(r"^C '(.*)' (\d+)$")
BRANCH_CASE = "case"


def coverage_tests(builds=TOP_BUILDS, top_seeds=TOP_SEEDS):
    """Every unit and top-level test on Verilator with the cover points. The model self-test holds no
    RTL and is left out. A test that fails on Verilator alone is listed in the known issues as
    'verilator NAME: reason'."""
    known = known_names("verilator")
    tests = []
    seeds = defaultdict(int)
    for test in run_tests.unit_tests(ROOT) + run_tests.top_tests(ROOT):
        if test.name.startswith("verilator"):
            continue
        # The layout configuration differs from the full build only in the TCM's size, and a
        # Verilator build of it takes a quarter of the coverage run on two cores, so its tests run
        # in make test alone. So do the later seeds of a top-level test and build, which left
        # the figures and the cover points hit unchanged when they were last compared.
        if test.name.startswith("top/"):
            if build_of(test) == LAYOUT_BUILD or build_of(test) not in builds:
                continue
            key = test.name.rsplit(".", 1)[0]
            seeds[key] += 1
            if seeds[key] > top_seeds:
                continue
        test.verilator = True
        test.known = test.known or test.name in known
        if not test.problem:
            test.compile_args = test.compile_args + run_tests.list_args(ROOT / COVER_LIST)
        tests.append(test)
    return tests


def build_of(test):
    """Top-level tests report under their build list, unit tests together as one."""
    if test.name.startswith("top/"):
        return test.name.split(".")[-2]
    return "unit"


# coverage data
def read_points(path, problems):
    points = []
    for number, line in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            problems.append(f"{path}:{number}: unparsed line")
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def source_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


class Figures:
    """Lines, branches and cover points of one build or of several together."""

    def __init__(self):
        self.lines = defaultdict(int)
        self.branches = defaultdict(int)
        self.covers = defaultdict(int)

    def add(self, points, exclusions):
        for fields, count in points:
            kind = fields.get("t")
            if kind in ("user", "covergroup"):
                self.covers[cover_name(fields)] += count
                continue
            path = rtl_path(fields.get("f", ""))
            if path is None or kind not in ("line", "branch"):
                continue
            line = int(fields.get("l", 0))
            excluded = exclusions.get(path, set())
            for number in source_lines(fields.get("S", "")) - excluded:
                self.lines[(path, number)] += count
            if (kind == "branch" or fields.get("o") == BRANCH_CASE) and line not in excluded:
                self.branches[(path, line, fields.get("n"), fields.get("o"))] += count

    def merge(self, other):
        for mine, theirs in ((self.lines, other.lines), (self.branches, other.branches),
                             (self.covers, other.covers)):
            for key, count in theirs.items():
                mine[key] += count

    @staticmethod
    def share(table):
        hit = sum(1 for count in table.values() if count)
        return hit, len(table), 100.0 * hit / len(table) if table else 0.0


def rtl_path(name):
    if not name:
        return None
    path = Path(name) if os.path.isabs(name) else ROOT / name
    try:
        relative = path.resolve().relative_to(ROOT)
    except ValueError:
        return None
    return str(relative) if relative.parts[0] == "rtl" and relative.suffix == ".sv" else None


def cover_name(fields):
    if fields.get("t") == "covergroup":
        return fields.get("h", "")
    module = fields.get("page", "").split("/", 1)[-1]
    return f"{module}.{fields.get('o', '')}"


# exclusions: file | lines | reason, where lines is N, N-M, /regex/ or /regex/ .. /regex/
def read_exclusions(problems):
    ranges = defaultdict(set)
    rows = []
    if not EXCLUSIONS.exists():
        problems.append(f"{EXCLUSIONS.relative_to(ROOT)} is missing")
        return ranges, rows
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [part.strip() for part in line.split(" | ")]
        where = f"{EXCLUSIONS.relative_to(ROOT)}:{number}"
        if len(parts) != 3 or not all(parts):
            problems.append(f"{where}: expected 'file | lines | reason'")
            continue
        name, spec, reason = parts
        source = ROOT / name
        if not source.exists():
            problems.append(f"{where}: {name} does not exist")
            continue
        found = resolve(source.read_text().splitlines(), spec)
        if not found:
            problems.append(f"{where}: '{spec}' matches nothing in {name}")
            continue
        for first, last in found:
            ranges[name].update(range(first, last + 1))
        rows.append((name, found, reason))
    return ranges, rows


def resolve(text, spec):
    if re.fullmatch(r"\d+(-\d+)?", spec):
        first, _, last = spec.partition("-")
        return [(int(first), int(last or first))]
    match = re.fullmatch(r"/(.+?)/(?:\s*\.\.\s*/(.+)/)?", spec)
    if not match:
        return []
    start, stop = re.compile(match.group(1)), match.group(2) and re.compile(match.group(2))
    found = []
    index = 0
    while index < len(text):
        if start.search(text[index]):
            end = index
            if stop:
                end = next((later for later in range(index + 1, len(text))
                            if stop.search(text[later])), None)
                if end is None:
                    return []
            found.append((index + 1, end + 1))
            index = end
        index += 1
    return found


def known_names(kind):
    names = set()
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            match = re.match(kind + r" (\S+):\s*\S", line)
            if match:
                names.add(match.group(1))
    return names


def merge_dat(files, target):
    command = ["verilator_coverage", "--write", str(target)] + [str(file) for file in files]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0 or not target.exists():
        return f"verilator_coverage --write {target.name} failed: {result.stderr.strip()[:300]}"
    return ""


def uncovered(table):
    by_file = defaultdict(list)
    for key, count in sorted(table.items()):
        if not count:
            by_file[key[0]].append(key[1])
    return by_file


def spans(numbers):
    numbers = sorted(set(numbers))
    out = []
    for number in numbers:
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in out)


def run_suite(tests, sim, out, jobs):
    builders = {}
    for test in tests:
        builders.setdefault(test.group, test)

    def build(test):
        try:
            return run_tests.run(test, sim, out, ROOT, timeout=BUILD_TIMEOUT, compile_only=True)
        except OSError as error:
            return False, f"could not run: {error}"

    def one(test):
        start = time.monotonic()
        (out / test.name / "coverage.dat").unlink(missing_ok=True)
        passed, reason = built[test.group]
        if passed:
            try:
                passed, reason = run_tests.run(test, sim, out, ROOT)
            except OSError as error:
                passed, reason = False, f"could not run: {error}"
        else:
            reason = f"build failed ({reason}), see {out / builders[test.group].name / 'compile.log'}"
        results[test.name] = (passed, reason)
        label = "PASS  " if passed else ("KNOWN " if test.known else "FAIL  ")
        print(f"{label} {test.name}  {time.monotonic() - start:.1f} s  {reason}", flush=True)

    # A group's tests are queued as soon as its build is done, behind the builds still waiting.
    results = {}
    built = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        pending = {pool.submit(build, test): group for group, test in builders.items()}
        runs = []
        for future in as_completed(pending):
            group = pending[future]
            built[group] = future.result()
            passed, reason = built[group]
            print(f"{'BUILT ' if passed else 'FAIL  '} {builders[group].name}  {reason}", flush=True)
            runs += [pool.submit(one, test) for test in tests if test.group == group]
        for future in runs:
            future.result()
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="run only tests whose name matches")
    parser.add_argument("--sim", default="tools/sim.sh")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--report-only", action="store_true", help="report on the data of the last run")
    parser.add_argument("--builds", nargs="+", default=list(TOP_BUILDS), choices=TOP_BUILDS,
                        help="build lists whose top-level tests run on Verilator")
    parser.add_argument("--seeds", type=int, default=TOP_SEEDS,
                        help="first seeds of each top-level test and build that run on Verilator")
    args = parser.parse_args()

    started = time.monotonic()
    out = (ROOT / args.out).resolve()
    problems = []
    tests = coverage_tests(args.builds, max(1, args.seeds))
    if args.patterns:
        tests = [test for test in tests if any(fnmatch.fnmatch(test.name, p) for p in args.patterns)]
    if not tests:
        print("coverage: no test matched")
        return 1

    # one build per group of tests, the top-level builds first because they take longest
    sim = " ".join(str(ROOT / word) if (ROOT / word).is_file() else word
                   for word in shlex.split(args.sim)) + " --coverage"
    os.environ.setdefault("SIM_BUILD_JOBS", str(max(2, args.jobs // 3)))
    tests.sort(key=lambda test: not test.name.startswith("top/"))
    saved = out / "results.json"
    if args.report_only:
        results = json.loads(saved.read_text()) if saved.exists() else {}
    else:
        results = run_suite(tests, sim, out / "sim", max(1, args.jobs))
        saved.write_text(json.dumps(results, indent=1))

    # test results and data files
    data = defaultdict(list)
    for test in tests:
        passed, reason = results.get(test.name, (False, "not run"))
        dat = out / "sim" / test.name / "coverage.dat"
        if not passed and not test.known:
            problems.append(f"{test.name}: failed ({reason})")
        if dat.exists():
            data[build_of(test)].append(dat)
        elif passed:
            problems.append(f"{test.name}: passed but left no coverage.dat")

    # merge each build, then read it
    exclusions, exclusion_rows = read_exclusions(problems)
    figures = {}
    for build in sorted(data):
        merged = out / f"{build}.dat"
        error = merge_dat(data[build], merged)
        if error:
            problems.append(error)
            continue
        figures[build] = Figures()
        figures[build].add(read_points(merged, problems), exclusions)
    total = Figures()
    for build_figures in figures.values():
        total.merge(build_figures)
    # all builds in one file, for verilator_coverage --annotate
    if figures:
        merge_dat([out / f"{build}.dat" for build in figures], out / "all.dat")

    # report
    report = ["Coverage of rtl/*.sv, Verilator line and branch points, "
              f"{len(exclusion_rows)} exclusions",
              f"Top-level tests of the builds {' '.join(args.builds)}, at most {max(1, args.seeds)} "
              "seeds of each test and build", "",
              f"{'build':<12} {'tests':>5} {'lines':>16} {'branches':>16}"]
    for build in list(figures) + ["all"]:
        table = total if build == "all" else figures[build]
        count = sum(len(files) for files in data.values()) if build == "all" else len(data[build])
        cells = []
        for hit, size, share in (Figures.share(table.lines), Figures.share(table.branches)):
            cells.append(f"{share:6.2f}% {hit:>4}/{size:<4}")
        report.append(f"{build:<12} {count:>5} {cells[0]:>16} {cells[1]:>16}")
    line_share = Figures.share(total.lines)[2]
    branch_share = Figures.share(total.branches)[2]
    if not total.lines or not total.branches:
        problems.append("the report holds no RTL line or branch point")
    if total.lines and line_share < LINE_TARGET:
        problems.append(f"line coverage {line_share:.2f}% is below {LINE_TARGET:.0f}%")
    if total.branches and branch_share < BRANCH_TARGET:
        problems.append(f"branch coverage {branch_share:.2f}% is below {BRANCH_TARGET:.0f}%")

    report += ["", "By file, all builds together", f"{'file':<24} {'lines':>16} {'branches':>16}"]
    for path in sorted({key[0] for key in total.lines} | {key[0] for key in total.branches}):
        cells = []
        for table in (total.lines, total.branches):
            part = {key: count for key, count in table.items() if key[0] == path}
            hit, size, share = Figures.share(part)
            cells.append(f"{share:6.2f}% {hit:>4}/{size:<4}")
        report.append(f"{Path(path).name:<24} {cells[0]:>16} {cells[1]:>16}")

    report += ["", "Uncovered lines, all builds together"]
    for path, numbers in uncovered(total.lines).items():
        report.append(f"  {path}: {spans(numbers)}")
    report += ["", "Uncovered branches (line, column, kind), all builds together"]
    for key, count in sorted(total.branches.items()):
        if not count:
            report.append(f"  {key[0]}:{key[1]}:{key[2]} {key[3]}")

    known = known_names("cover")
    report += ["", "Cover points"]
    for name, count in sorted(total.covers.items()):
        state = "hit" if count else ("KNOWN" if name in known else "MISSED")
        report.append(f"  {state:<6} {count:>9}  {name}")
        if not count and name not in known:
            problems.append(f"cover point {name} was not hit")
    if not total.covers:
        problems.append("the report holds no cover point")

    report += ["", "Exclusions"]
    for name, found, reason in exclusion_rows:
        where = ", ".join(f"{a}-{b}" for a, b in found)
        report.append(f"  {name} {where}: {reason}")

    report += ["", f"Run time {time.monotonic() - started:.0f} s"]
    if problems:
        report += ["", "Problems"] + [f"  {problem}" for problem in problems]
    out.mkdir(parents=True, exist_ok=True)
    (out / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"coverage report: {out / 'report.txt'}")
    print("coverage: " + ("FAILED" if problems else "passed"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
