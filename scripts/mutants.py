#!/usr/bin/env python3
"""Draws one-line RTL faults into the mutant table and runs them against their tests."""

import argparse
import re
import shutil
import subprocess
import sys
import tempfile
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv/mutants/mutants.tsv"
RANDOM_SOURCE = ROOT / "dv/mutants/random_source"
UNITS = ROOT / "dv/mutants/units.txt"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "state"]
HEADER = [
    "# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py applies to a copy of",
    "# rtl/, never to the product, and runs against the test named in the row. Lines were drawn with",
    "# shuf --random-source=dv/mutants/random_source, half in control logic. Later draws only add rows.",
    "# The random source is random.Random(1).randbytes(65536) of Python. A row whose fault no test can",
    "# see is either proved equivalent (scripts/mutants.py prove ID, with dv/mutants/ID.eqy or ID.sby)",
    "# or waived with its reason, at most two.",
    "# A row whose line was later rewritten keeps its operator at the same place in the rewritten line.",
]
WRAPPERS = ("gsi_pkg.sv", "gsi_ifu.sv", "gsi_sync.sv", "gsi_ram_sp.sv", "gsi_ram_1r1w.sv")
SKIP = re.compile(r"\b(assert|assume|cover|property|import|parameter|localparam|input|output|"
                  r"typedef|module|function|logic|for)\b|\$|`")
CONTROL = re.compile(r"\b(if|case|assign)\b")
CONTROL_SIGNAL = re.compile(r"valid|ready|state", re.I)


# operators, each a function from a line to the faulty line or None
def swap_first(pattern, table):
    def apply(code):
        match = re.search(pattern, code)
        if not match:
            return None
        return code[:match.start()] + table[match.group(0)] + code[match.end():]
    return apply


def less_than(code):
    depth = 0
    for index, char in enumerate(code):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if code.startswith(" < ", index):
            return code[:index] + " <= " + code[index + 3:]
        if depth > 0 and code.startswith(" <= ", index):
            return code[:index] + " < " + code[index + 4:]
    return None


def drop_negation(code):
    match = re.search(r"!(?!=)|~(?![\^&|])", code)
    return code[:match.start()] + code[match.end():] if match else None


def swap_ternary(code):
    question = code.find(" ? ")
    if question < 0 or code.count("?") != 1:
        return None
    depth, colon, end = 0, -1, len(code)
    for index in range(question + 3, len(code)):
        char = code[index]
        if char in "([{":
            depth += 1
        elif char in ")]}":
            if depth == 0:
                end = index
                break
            depth -= 1
        elif depth == 0 and code.startswith(" : ", index) and colon < 0:
            colon = index
        elif depth == 0 and char in ",;":
            end = index
            break
    if colon < 0:
        return None
    first, second = code[question + 3:colon], code[colon + 3:end]
    return code[:question + 3] + second + " : " + first + code[end:]


OPERATORS = [
    ("eq", swap_first(r"[!=]=(?!=)", {"==": "!=", "!=": "=="})),
    ("logic", swap_first(r"&&|\|\|", {"&&": "||", "||": "&&"})),
    ("add", swap_first(r"(?<= )[+-](?= )", {"+": "-", "-": "+"})),
    ("less", less_than),
    ("const", swap_first(r"1'b[01]|'[01]\b", {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"})),
    ("negate", drop_negation),
    ("ternary", swap_ternary),
]


def read_table(path):
    rows = []
    if path.exists():
        for line in path.read_text().splitlines():
            if line and not line.startswith("#") and not line.startswith("id\t"):
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return rows


def write_table(path, rows):
    lines = HEADER + ["\t".join(COLUMNS)] + ["\t".join(row[c] for c in COLUMNS) for row in rows]
    path.write_text("\n".join(lines) + "\n")


def changed_lines(root, revision):
    """Numbers of the RTL lines added or changed since revision, for each file. A line that only
    changed its spacing (realigned by the formatter) does not count."""
    result = subprocess.run(["git", "diff", "-U0", "-w", revision, "--", "rtl"], cwd=root, check=True,
                            capture_output=True, text=True)
    changed, current = {}, None
    for line in result.stdout.splitlines():
        if line.startswith("+++ "):
            current = line[len("+++ b/"):] if line.startswith("+++ b/") else None
        elif line.startswith("@@") and current:
            match = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", line)
            start, count = int(match.group(1)), int(match.group(2) or "1")
            changed.setdefault(current, set()).update(range(start, start + count))
    return changed


def candidates(root, taken, units=None, changed=None):
    """Lines of the units where some operator applies, split into control and other. With changed,
    only the lines it lists."""
    control, other = [], []
    for source in sorted(root.glob("rtl/gsi_*.sv")):
        if source.name in WRAPPERS:
            continue
        if units and source.stem.removeprefix("gsi_") not in units:
            continue
        in_checks = False
        for number, text in enumerate(source.read_text().splitlines(), 1):
            code = text.split("//", 1)[0].rstrip()
            if re.match(r"\s*`ifndef\s+SYNTHESIS", code):
                in_checks = True
            elif re.match(r"\s*`endif", code):
                in_checks = False
            relative = f"rtl/{source.name}"
            if in_checks or not code.strip() or SKIP.search(code) or "\t" in text:
                continue
            if (relative, str(number)) in taken:
                continue
            if changed is not None and number not in changed.get(relative, ()):
                continue
            if not any(apply(code) for _, apply in OPERATORS):
                continue
            key = f"{relative}:{number}"
            is_control = CONTROL.search(code) and CONTROL_SIGNAL.search(code)
            (control if is_control else other).append(key)
    return control, other


def shuffle(keys, count):
    if not keys or count <= 0:
        return []
    with tempfile.NamedTemporaryFile("w", suffix=".txt") as listing:
        listing.write("\n".join(keys) + "\n")
        listing.flush()
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={RANDOM_SOURCE}", listing.name],
                                check=True, capture_output=True, text=True)
    return result.stdout.split()


def catching_test(root, file_name, tests):
    """A unit test that compiles the file, random ones first, else the first top-level test of the full build."""
    units = [test for test in tests if test.name.startswith("unit/") and not test.problem
             and not test.known and Path(file_name).name in Path(test.compile_args[1]).read_text()]
    units.sort(key=lambda test: "random" not in test.name)
    if units:
        return units[0].name
    for test in tests:
        if test.name.startswith("top/") and ".full." in test.name and not test.known and not test.problem:
            return test.name
    return "-"


def draw(args):
    table = Path(args.table)
    rows = read_table(table)
    taken = {(row["file"], row["line"]) for row in rows}
    changed = changed_lines(ROOT, args.since) if args.since else None
    control, other = candidates(ROOT, taken, args.units, changed)
    half = args.count if args.control_only else args.count // 2
    picked = [(key, "control") for key in shuffle(control, half)]
    picked += [(key, "other") for key in shuffle(other, args.count - len(picked))]
    tests = run_tests.all_tests(ROOT)
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for key, kind in picked:
        file_name, number = key.rsplit(":", 1)
        text = (ROOT / file_name).read_text().splitlines()[int(number) - 1]
        code = text.split("//", 1)[0].rstrip()
        usable = [(name, apply(code)) for name, apply in OPERATORS if apply(code)]
        name, faulty = usable[(next_id - 1) % len(usable)]
        rows.append({
            "id": f"M{next_id:02d}",
            "unit": Path(file_name).stem.removeprefix("gsi_"),
            "file": file_name,
            "line": number,
            "old": code.strip(),
            "new": faulty.strip(),
            "test": catching_test(ROOT, file_name, tests),
            "state": "drawn",
        })
        print(f"M{next_id:02d}  {kind:7}  {name:7}  {key}")
        next_id += 1
    write_table(table, rows)
    print(f"{len(picked)} rows added to {table.relative_to(ROOT) if table.is_relative_to(ROOT) else table} "
          f"({len(control)} control and {len(other)} other lines were candidates)")
    return 0


def make_copy(work):
    if work.exists():
        shutil.rmtree(work)
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, work / folder)
    return work


def find_line(row, root):
    """Index of the row's line in root: its recorded number, else the nearest line with the same text."""
    source = root / row["file"]
    if not source.exists():
        return None
    codes = [line.split("//", 1)[0].strip() for line in source.read_text().splitlines()]
    recorded = int(row["line"]) - 1
    matches = [index for index, code in enumerate(codes) if code == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index - recorded))


def apply_row(row, work):
    """Writes the row's fault into the copy at work; False when its line is gone."""
    source = work / row["file"]
    index = find_line(row, work)
    if index is None:
        return False
    lines = source.read_text().splitlines(keepends=True)
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    source.write_text("".join(lines))
    return True


def run_row(row, sim, out):
    """Applies one row to a copy of the tree and runs its test."""
    work = make_copy(out / row["id"] / "tree")
    if not apply_row(row, work):
        return "line-gone"

    tests = {test.name: test for test in run_tests.all_tests(work)}
    test = tests.get(row["test"])
    if test is None or test.problem:
        return "no-test"
    built, _ = run_tests.run(test, sim, out / row["id"], work, compile_only=True)
    if not built:
        return "build-error"
    passed, reason = run_tests.run(test, sim, out / row["id"], work)
    if passed:
        return "survived"
    if reason.startswith("time-out"):
        return "time-out"
    log = (out / row["id"] / test.name / "sim.log").read_text(errors="replace")
    return "build-error" if re.search(r"^\S+:\d+: error:", log, re.M) else "killed"


def run(args):
    table = Path(args.table)
    if not table.exists():
        print(f"no mutant table {table}")
        return 1
    if not Path(args.units).exists():
        print(f"no unit list {args.units}")
        return 1
    units = set(Path(args.units).read_text().split())
    rows = [row for row in read_table(table) if row["unit"] in units]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    out = Path(args.out).resolve()
    sim = str(ROOT / "tools/sim.sh") if args.sim == "tools/sim.sh" else args.sim

    # every catching test must pass on the unchanged tree first
    baseline = {}
    tests = {test.name: test for test in run_tests.all_tests(ROOT)}
    settled = ("waived", "equivalent")

    def check(name):
        test = tests.get(name)
        if test is None:
            return name, "no-test"
        if not run_tests.run(test, sim, out / "baseline", ROOT)[0]:
            print(f"test {name} fails on the unchanged tree, so its rows are not run", flush=True)
            return name, "baseline-fails"
        return name, None

    # the first test of each compile group fills the shared cache before the rest start
    names = sorted({row["test"] for row in rows if not row["state"].startswith(settled)})
    groups = set()
    first, rest = [], []
    for name in names:
        group = tests[name].group if name in tests else None
        (rest if group in groups else first).append(name)
        groups.add(group)
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        for batch in (first, rest):
            for name, state in pool.map(check, batch):
                if state:
                    baseline[name] = state

    def one(row):
        if row["state"].startswith(settled):
            state = row["state"]
        elif row["test"] in baseline:
            state = baseline[row["test"]]
        else:
            state = run_row(row, sim, out)
        print(f"{row['id']}  {state:14}  {row['file']}:{row['line']}  {row['test']}", flush=True)
        return row["id"], state

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        states = dict(pool.map(one, rows))

    if args.record:
        all_rows = read_table(table)
        for row in all_rows:
            row["state"] = states.get(row["id"], row["state"])
        write_table(table, all_rows)

    counts = {}
    for state in states.values():
        key = state.split(":", 1)[0] if state.startswith(settled) else state
        counts[key] = counts.get(key, 0) + 1
    if not rows:
        print(f"no row of {table.name} belongs to a unit in {Path(args.units).name}, so no mutant ran")
    print(f"units: {' '.join(sorted(units)) or 'none listed'}")
    print(", ".join(f"{count} {state}" for state, count in sorted(counts.items())) or "0 rows run")
    bad = sum(count for state, count in counts.items() if state not in ("killed",) + settled)
    if counts.get("waived", 0) > 2:
        print("more than two rows are waived")
        bad += 1
    return 1 if bad else 0


def relocate(args):
    """Moves each row to the current number of its line after edits, and lists rows whose line is gone."""
    table = Path(args.table)
    rows, gone = read_table(table), 0
    for row in rows:
        index = find_line(row, ROOT)
        if index is None:
            print(f"{row['id']}  line gone from {row['file']}: give the row its rewritten line by hand")
            gone += 1
        elif str(index + 1) != row["line"]:
            print(f"{row['id']}  {row['file']}:{row['line']} -> {index + 1}")
            row["line"] = str(index + 1)
    write_table(table, rows)
    return 1 if gone else 0


def prove(args):
    """Runs the equivalence proof of one row between rtl/ and a faulty copy: dv/mutants/<id>.eqy by
    partitions, or dv/mutants/<id>.sby as one miter."""
    rows = {row["id"]: row for row in read_table(Path(args.table))}
    row = rows.get(args.id)
    configs = [ROOT / "dv/mutants" / f"{args.id}.{kind}" for kind in ("eqy", "sby")]
    config = next((path for path in configs if path.exists()), None)
    if row is None or config is None:
        print(f"no row {args.id} or no proof dv/mutants/{args.id}.eqy or .sby")
        return 1
    out = Path(args.out).resolve() / args.id
    work = make_copy(out / "tree")
    if not apply_row(row, work):
        print(f"{args.id}: line gone")
        return 1
    text = config.read_text().replace("@GOLD@", str(ROOT / "rtl")).replace("@GATE@", str(work / "rtl"))
    (out / f"proof{config.suffix}").write_text(text)
    if config.suffix == ".eqy":
        command = ["eqy", "-f", "-d", str(out / "eqy"), "-j", str(args.jobs), str(out / "proof.eqy")]
    else:
        command = ["sby", "-f", "-d", str(out / "sby"), str(out / "proof.sby")]
    result = subprocess.run(command, cwd=out)
    print(f"{args.id}: {'proved equivalent' if result.returncode == 0 else 'not proved'}")
    return result.returncode


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    draw_parser = commands.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--table", default=str(TABLE))
    draw_parser.add_argument("--units", nargs="*", help="draw only from these units (file names without gsi_)")
    draw_parser.add_argument("--since", metavar="REV",
                             help="draw only lines added or changed since this git revision")
    draw_parser.add_argument("--control-only", action="store_true",
                             help="draw only control lines, to bring a table back to half control")
    run_parser = commands.add_parser("run")
    run_parser.add_argument("ids", nargs="*")
    run_parser.add_argument("--table", default=str(TABLE))
    run_parser.add_argument("--units", default=str(UNITS))
    run_parser.add_argument("--sim", default="tools/sim.sh")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--out", default=str(ROOT / "build/mutants"))
    run_parser.add_argument("--record", action="store_true", help="write the states into the table")
    prove_parser = commands.add_parser("prove")
    prove_parser.add_argument("id")
    prove_parser.add_argument("--table", default=str(TABLE))
    prove_parser.add_argument("--jobs", type=int, default=2)
    prove_parser.add_argument("--out", default=str(ROOT / "build/mutants/proofs"))
    relocate_parser = commands.add_parser("relocate")
    relocate_parser.add_argument("--table", default=str(TABLE))
    args = parser.parse_args()
    return {"draw": draw, "run": run, "prove": prove, "relocate": relocate}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
