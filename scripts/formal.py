#!/usr/bin/env python3
"""Runs every SymbiYosys job in dv/formal and fails unless each one passes."""

import argparse
import configparser
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
FORMAL = ROOT / "dv/formal"


def sections(path):
    """Returns the lines of each [section] of an sby file, comments and blank lines left out."""
    result = {}
    name = None
    for line in path.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        match = re.fullmatch(r"\[([^\]]+)\]", text)
        if match:
            name = match.group(1).strip()
            result.setdefault(name, [])
        elif name is not None and text:
            result[name].append(text)
    return result


def describe(path):
    """Mode, depth and engine of one job as its file states them, or an error text."""
    parts = sections(path)
    if "tasks" in parts:
        return None, "tasks are not supported here, write one job a file"
    options = dict(line.split(None, 1) for line in parts.get("options", []) if len(line.split()) > 1)
    mode = options.get("mode")
    engines = parts.get("engines", [])
    if mode not in ("bmc", "prove", "cover"):
        return None, f"mode {mode} is not bmc, prove or cover"
    if len(engines) != 1:
        return None, "give exactly one engine"
    depth = int(options.get("depth", "20"))
    engine = engines[0]
    if mode == "prove":
        if engine.split()[0] == "abc" and "pdr" in engine.split():
            reach = "unbounded"
        elif engine.split()[0] == "smtbmc":
            reach = f"unbounded, k-induction k={depth}"
        else:
            reach = f"unbounded ({engine})"
    else:
        reach = f"depth {depth}"
    return {"mode": mode, "reach": reach, "engine": engine}, None


def run_job(path, out, timeout):
    name = path.stem
    info, error = describe(path)
    if error:
        return name, "ERROR", error, 0.0
    work = out / name
    if work.exists():
        shutil.rmtree(work)
    log = out / f"{name}.log"
    start = time.monotonic()
    # sby leads a process group of its own, so that a time-out also stops its solvers.
    with log.open("w") as handle:
        process = subprocess.Popen(["sby", "-f", "-d", str(work), path.name], cwd=path.parent,
                                   stdout=handle, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return name, "TIMEOUT", f"{info['mode']}, {info['reach']}, stopped after {timeout} s", \
                time.monotonic() - start
    seconds = time.monotonic() - start
    status_file = work / "status"
    status = status_file.read_text().split()[0] if status_file.exists() else "ERROR"
    if code != 0 and status == "PASS":
        status = "ERROR"
    return name, status, f"{info['mode']}, {info['reach']}, {info['engine']}", seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="job names (file names without .sby), all if none")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=300, help="seconds a job may take")
    parser.add_argument("--out", default=str(ROOT / "build/formal"))
    args = parser.parse_args()

    jobs = sorted(FORMAL.glob("*.sby"))
    if args.names:
        jobs = [path for path in jobs if path.stem in args.names]
    if not jobs:
        print("formal: no job (dv/formal/*.sby) found, so nothing was proved")
        return 1
    if shutil.which("sby") is None:
        print("formal: sby is not installed")
        return 1
    out = Path(args.out).resolve()
    out.mkdir(parents=True, exist_ok=True)

    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda path: run_job(path, out, args.timeout), jobs))

    failed = 0
    for name, status, detail, seconds in results:
        print(f"formal {name:<24} {status:<8} {detail}, {seconds:.0f} s")
        if status != "PASS":
            failed += 1
            print(f"    log: {out / (name + '.log')}")
    total = time.monotonic() - start
    print(f"formal: {len(results) - failed} of {len(results)} jobs passed in {total:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
