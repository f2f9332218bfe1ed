#!/usr/bin/env python3
"""Runs the model self-test, the unit testbenches and the top-level tests."""

import argparse
import fnmatch
import os
import re
import shlex
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TOP_TB = "tb_top"
TOP_TB_LIST = "dv/tb/tb.f"
TOP_TESTS = "dv/tests/tests.list"
REGRESS_TESTS = "dv/tests/regress.list"
COVER_LIST = "dv/coverage/coverage.f"
BUILDS = ("full", "nokeystream", "nodecomp", "tcmonly", "full8k")
TIMEOUT = 300
VERILATOR_TIMEOUT = 1800  # the first Verilator test of a build compiles it, about 10 minutes on two cores
PASS_LINE = re.compile(r"^(TEST \S+ )?PASSED$")


@dataclass
class Test:
    name: str
    top: str
    compile_args: list
    seed: int = 1
    plusargs: list = field(default_factory=list)
    known: bool = False
    random_init: bool = True
    verilator: bool = False
    coverage: bool = False
    problem: str = ""

    @property
    def group(self):
        return (self.verilator, self.top, tuple(self.compile_args))


def read_rows(path):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if words:
            rows.append((number, words))
    return rows


def rtl_modules(root):
    """Design modules, which start from a random two-state value."""
    names = []
    for source in sorted(Path(root).glob("rtl/*.sv")):
        names += re.findall(r"^module\s+(\w+)", source.read_text(), re.M)
    return names


def list_args(path):
    """Lists take paths from their own folder (-F) or from the top of the tree (-f)."""
    for words in (line.split("//", 1)[0].split() for line in path.read_text().splitlines()):
        if words and not words[0].startswith(("-", "+")):
            return ["-F" if (path.parent / words[0]).exists() else "-f", str(path)]
    return ["-F", str(path)]


def model_tests(root):
    listing = root / "dv/model/model.f"
    bench = root / "dv/model/tb_model.sv"
    if not listing.exists() or not bench.exists():
        return [Test("model", "tb_model", [], problem="missing dv/model/model.f or tb_model.sv")]
    args = list_args(listing)
    if "tb_model.sv" not in listing.read_text():
        args.append(str(bench))
    # The documents' single-bit Walsh criterion fails on the paper's own S-box, so the strict check
    # runs as a known failure.
    return [Test("model", "tb_model", args, random_init=False),
            Test("model/strict_walsh", "tb_model", args, plusargs=["+strict_walsh"], known=True,
                 random_init=False)]


def unit_tests(root):
    tests = []
    for listing in sorted(root.glob("dv/unit/*/tb.f")):
        unit = listing.parent.name
        top = f"tb_{unit}"
        args = list_args(listing)
        seeds = listing.parent / "tests.list"
        if not seeds.exists():
            tests.append(Test(f"unit/{unit}", top, args))
            continue
        for number, words in read_rows(seeds):
            if len(words) < 2 or not words[1].isdigit():
                tests.append(Test(f"unit/{unit}/line{number}", top, args,
                                  problem=f"{seeds}:{number}: expected <name> <seed> [known]"))
                continue
            name, seed = words[0], int(words[1])
            tests.append(Test(f"unit/{unit}/{name}.{seed}", top, args, seed, [f"+test={name}"],
                              known="known" in words[2:]))
    if not tests:
        tests.append(Test("unit", "", [], problem="no unit testbench (dv/unit/*/tb.f)"))
    return tests


def top_tests(root, listing=None):
    listing = Path(listing) if listing else root / TOP_TESTS
    bench = root / TOP_TB_LIST
    if not listing.exists() or not bench.exists():
        return [Test("top", TOP_TB, [], problem=f"missing {listing} or {TOP_TB_LIST}")]
    tests = []
    for number, words in read_rows(listing):
        if len(words) < 3 or words[1] not in BUILDS or not words[2].isdigit():
            tests.append(Test(f"top/line{number}", TOP_TB, [],
                              problem=f"{listing}:{number}: expected <name> <build> <seed> [known]"))
            continue
        name, build, seed = words[0], words[1], int(words[2])
        args = list_args(bench) + ["-f", str(root / "rtl/build" / f"{build}.f")]
        tests.append(Test(f"top/{name}.{build}.{seed}", TOP_TB, args, seed,
                          [f"+TEST={name}", f"+SEED={seed}"],
                          known="known" in words[3:]))
    if not tests:
        tests.append(Test("top", TOP_TB, [], problem=f"{listing} lists no test"))

    # One test again on Verilator, built as make coverage builds it, so that the two share the
    # build of the full configuration.
    first = next((test for test in tests if test.name.endswith(".full." + str(test.seed))
                  and not test.known and not test.problem), None)
    if first is None:
        tests.append(Test("verilator", TOP_TB, [], problem="no top-level test of the full build"))
    else:
        tests.append(Test("verilator/" + first.name.removeprefix("top/"), first.top,
                          first.compile_args + list_args(root / COVER_LIST), first.seed,
                          first.plusargs, verilator=True, coverage=True))
    return tests


def all_tests(root, top_list=None):
    # a list of its own (a seed sweep, say) leaves out the Verilator run
    if top_list:
        return [test for test in top_tests(root, top_list) if not test.name.startswith("verilator")]
    return model_tests(root) + unit_tests(root) + top_tests(root)


def regress_tests(root):
    """Every seed of the top-level tests on the simulator: the CI list and the further seeds."""
    tests = []
    for listing in (TOP_TESTS, REGRESS_TESTS):
        tests += [test for test in top_tests(root, root / listing) if not test.name.startswith("verilator")]
    # a row listed twice fails under a name of its own, so that its pass can't hide the failure
    seen = set()
    for test in tests:
        if test.name in seen and not test.problem:
            test.problem = f"{test.name} is listed twice in {TOP_TESTS} and {REGRESS_TESTS}"
            test.name += ".twice"
        seen.add(test.name)
    return tests


def verilator_cache():
    """Verilator builds are shared by make test and make coverage."""
    return Path(os.environ.get("SIM_VERILATOR_CACHE", ROOT / "build/verilator"))


def run(test, sim, out, cwd, timeout=None, compile_only=False):
    """Runs one test and returns (passed, reason)."""
    if test.problem:
        return False, test.problem
    work = out / test.name
    work.mkdir(parents=True, exist_ok=True)
    command = shlex.split(sim) + ["--work", str(work), "--top", test.top, "--seed", str(test.seed)]
    if compile_only:
        command.append("--compile-only")
    if test.verilator:
        command.append("--verilator")
    elif test.random_init:
        for module in rtl_modules(cwd):
            command += ["--random-init", module]
    if test.coverage:
        command.append("--coverage")
    command += test.compile_args + test.plusargs
    limit = timeout or (VERILATOR_TIMEOUT if test.verilator else TIMEOUT)
    log_path = work / ("compile.log" if compile_only else "sim.log")
    with open(log_path, "w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        cache = verilator_cache() if test.verilator else out / "cache"
        environment = dict(os.environ, SIM_CACHE=str(cache))
        process = subprocess.Popen(command, cwd=cwd, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return False, f"time-out after {limit} s"
    lines = [line.strip() for line in log_path.read_text(errors="replace").splitlines()]
    if code != 0:
        return False, f"exit {code}"
    if compile_only:
        return True, ""
    if any(line.startswith(("ERROR", "%Error", "FATAL", "%Fatal")) for line in lines):
        return False, "error message in the log"
    if not any(PASS_LINE.match(line) for line in lines):
        return False, "no PASSED line"
    return True, ""


def run_all(tests, sim, out, cwd, jobs, report=print):
    """Runs the first test of each compile group first, so the rest reuse its compile. The Verilator
    test shares no compile and takes longest to build, so it starts the second round instead of
    holding up the first."""
    results = {}
    seen = set()
    first, rest = [], []
    for test in tests:
        if test.verilator:
            rest.insert(0, test)
            continue
        (rest if test.group in seen else first).append(test)
        seen.add(test.group)

    def one(test):
        start = time.monotonic()
        try:
            passed, reason = run(test, sim, out, cwd)
        except OSError as error:
            passed, reason = False, f"could not run: {error}"
        results[test.name] = (passed, reason)
        seconds = time.monotonic() - start
        if passed:
            note = "  (marked known, now passes)" if test.known else ""
            report(f"PASS   {test.name}  {seconds:.1f} s{note}")
        else:
            label = "KNOWN " if test.known else "FAIL  "
            report(f"{label} {test.name}  {reason}  {out / test.name / 'sim.log'}")

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        list(pool.map(one, first))
        list(pool.map(one, rest))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("patterns", nargs="*", help="run only tests whose name matches")
    parser.add_argument("--sim", default="tools/sim.sh")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--out", default="build/sim")
    parser.add_argument("--list", action="store_true")
    parser.add_argument("--top-list", help="run only the top-level tests of this list, in the format of "
                        + TOP_TESTS + ", for example a seed sweep")
    parser.add_argument("--regress", action="store_true",
                        help=f"run the top-level tests of {TOP_TESTS} and {REGRESS_TESTS}, every seed")
    args = parser.parse_args()

    if args.regress:
        tests = regress_tests(ROOT)
    else:
        tests = all_tests(ROOT, args.top_list and Path(args.top_list).resolve())
    if args.patterns:
        tests = [test for test in tests if any(fnmatch.fnmatch(test.name, p) for p in args.patterns)]
    if args.list:
        for test in tests:
            print(test.name + ("  known" if test.known else "") + (f"  ({test.problem})" if test.problem else ""))
        return 0

    out = (ROOT / args.out).resolve()
    sim = " ".join(str(ROOT / word) if (ROOT / word).is_file() else word for word in shlex.split(args.sim))
    results = run_all(tests, sim, out, ROOT, max(1, args.jobs), report=lambda line: print(line, flush=True))

    known = {test.name for test in tests if test.known}
    passed = sum(1 for ok, _ in results.values() if ok)
    known_failed = sum(1 for name, (ok, _) in results.items() if not ok and name in known)
    failed = len(results) - passed - known_failed
    if not results:
        failed = 1
        print("no test matched")
    print(f"{known_failed} known failures")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
