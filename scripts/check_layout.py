#!/usr/bin/env python3
"""Check the layout reports and print one table of them, a row for each laid-out design."""
import filecmp
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# the specification's 400 MHz clock
CLOCK_PERIOD = 2500.0
CLOCK_SOURCE = "i_clk"
# The Q-Channel request is asynchronous and enters through the two-flop synchronizer, so the
# constraints take it out of timing. No other exception is allowed.
EXCEPTIONS = ("set_false_path -from [get_ports {i_qreq_n}]",)
UNTIMED_KINDS = (
    "unconstrained_endpoints", "no_clock", "multiple_clock", "loops", "generated_clocks"
)
# A corner that times no path at all reports an infinite slack.
NO_PATH_SLACK = 1e9

SLACK = re.compile(r"slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")
NETS = re.compile(r"nets (\d+) unrouted (\d+)$")
SIZE = re.compile(r"cells (\d+) area ([\d.]+)$")
UNROUTED = re.compile(r"unrouted_net (\S+)$")
CLOCK = re.compile(r"clock (\S+) period ([\d.]+) sources (\S+) propagated ([01])$")
DELAY = r"(-?[\d.]+|none)"
PORTS = re.compile(rf"ports (input|output) (\d+) missing_max (\d+) missing_min (\d+) "
                   rf"unseparated (\d+) max {DELAY} {DELAY} min {DELAY} {DELAY}$")
EXCEPTION_COUNT = re.compile(r"exceptions (\d+)$")
EXCEPTION = re.compile(r"exception (.+)$")
UNTIMED = re.compile(r"untimed (\w+) (-?\d+)$")
PARASITICS = re.compile(r"parasitics extracted ([01]) unannotated (\d+) partial (\d+)$")
SYNTH_CELLS = re.compile(r"^\s*(\d+)\s+[\d.]+\s+cells$")
DRC_ENTRY = re.compile(r"^\s*violation type:")
DRC_METRIC = "detailedroute__route__drc_errors"


def read_design(work, design):
    reports = work / "reports" / "asap7" / design / "base"
    logs = work / "logs" / "asap7" / design / "base"
    faults = []
    row = {"design": design}

    synth_report = reports / "synth_stat.txt"
    if not synth_report.is_file():
        faults.append(f"{design}: missing {synth_report}")
    else:
        for line in synth_report.read_text().splitlines():
            if match := SYNTH_CELLS.match(line):
                row["synth cells"] = int(match[1])
                break
        else:
            faults.append(f"{design}: no cell count in {synth_report}")

    layout_report = reports / "6_layout.rpt"
    if not layout_report.is_file():
        return row, faults + [f"{design}: missing {layout_report}"]
    slack = {}
    clocks = []
    ports = {}
    exception_count = None
    exceptions = []
    untimed = {}
    parasitics = None
    for line in layout_report.read_text().splitlines():
        line = line.strip()
        if match := SLACK.match(line):
            corner, check, worst, total = match.groups()
            slack[(corner, check)] = (float(worst), float(total))
        elif match := CLOCK.match(line):
            clocks.append(match.groups())
        elif match := PORTS.match(line):
            ports[match[1]] = match.groups()[1:]
        elif match := EXCEPTION_COUNT.match(line):
            exception_count = int(match[1])
        elif match := EXCEPTION.match(line):
            exceptions.append(match[1])
        elif match := UNTIMED.match(line):
            untimed[match[1]] = int(match[2])
        elif match := PARASITICS.match(line):
            parasitics = tuple(int(value) for value in match.groups())
        elif match := NETS.match(line):
            row["nets"], row["unrouted"] = int(match[1]), int(match[2])
        elif match := SIZE.match(line):
            row["cells"], row["area"] = int(match[1]), float(match[2])
        elif UNROUTED.match(line):
            pass
        else:
            faults.append(f"{design}: unparsed line in 6_layout.rpt: {line!r}")
    for key in ("nets", "cells"):
        if key not in row:
            faults.append(f"{design}: no {key} line in 6_layout.rpt")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                faults.append(f"{design}: no {check} slack at corner {corner}")
                continue
            worst, total = slack[(corner, check)]
            row[f"{corner} {check}"] = (worst, total)
            if worst < 0 or total < 0:
                faults.append(f"{design}: negative {check} slack at {corner} ({worst:.1f} ps)")
            elif worst >= NO_PATH_SLACK:
                faults.append(f"{design}: no {check} path timed at {corner}")

    # clock and port constraints as timed
    if len(clocks) != 1:
        faults.append(f"{design}: {len(clocks)} clocks timed, not one")
    for name, period, sources, propagated in clocks:
        row["clock"] = float(period)
        if abs(float(period) - CLOCK_PERIOD) > 0.005 or sources != CLOCK_SOURCE:
            faults.append(f"{design}: clock {name} of {period} ps on {sources}, "
                          f"not {CLOCK_PERIOD:.0f} ps on {CLOCK_SOURCE}")
        if propagated != "1":
            faults.append(f"{design}: clock {name} is ideal, not propagated")
    for direction in ("input", "output"):
        if direction not in ports:
            faults.append(f"{design}: no {direction} port delays in 6_layout.rpt")
            continue
        count, missing_max, missing_min, unseparated = ports[direction][:4]
        if int(missing_max) or int(missing_min):
            faults.append(f"{design}: of {count} {direction} ports, {missing_max} lack a max delay "
                          f"and {missing_min} a min delay")
        if int(unseparated):
            faults.append(f"{design}: {unseparated} {direction} ports have a min delay not below "
                          f"their max delay")
    if exception_count is None or exception_count != len(exceptions):
        faults.append(f"{design}: timing exceptions not listed in full in 6_layout.rpt")
    for exception in exceptions:
        if exception not in EXCEPTIONS:
            faults.append(f"{design}: timing exception without a reason: {exception}")
    for kind in UNTIMED_KINDS:
        if kind not in untimed:
            faults.append(f"{design}: no {kind} count in 6_layout.rpt")
        elif untimed[kind] < 0:
            faults.append(f"{design}: the {kind} check gave no count")
        elif untimed[kind] > 0:
            faults.append(f"{design}: {untimed[kind]} untimed ({kind})")
    if parasitics is None:
        faults.append(f"{design}: no parasitics line in 6_layout.rpt")
    else:
        extracted, unannotated, partial = parasitics
        if not extracted:
            faults.append(f"{design}: parasitics not extracted from the final layout")
        if unannotated or partial:
            faults.append(f"{design}: {unannotated} loaded drivers without parasitics and "
                          f"{partial} with part of them")
    if row.get("unrouted", 0) > 0:
        faults.append(f"{design}: {row['unrouted']} unrouted nets")
    if row.get("nets") == 0:
        faults.append(f"{design}: no signal nets")

    # Router DRC: the report lists each violation, and the route step's metrics count them.
    drc_report = reports / "5_route_drc.rpt"
    route_metrics = logs / "5_2_route.json"
    if not drc_report.is_file():
        faults.append(f"{design}: missing {drc_report}")
    elif not route_metrics.is_file():
        faults.append(f"{design}: missing {route_metrics}")
    else:
        listed = sum(1 for line in drc_report.read_text().splitlines() if DRC_ENTRY.match(line))
        try:
            counted = int(json.loads(route_metrics.read_text())[DRC_METRIC])
        except (KeyError, ValueError) as error:
            faults.append(f"{design}: no router DRC count in {route_metrics} ({error})")
            counted = listed
        row["drc"] = max(listed, counted)
        if row["drc"] > 0:
            faults.append(f"{design}: {row['drc']} router DRC violations")

    # equivalence of the routed netlist
    status_file = work / "lec" / design / "lec.status"
    proved_netlist = work / "lec" / design / "in" / "routed.v"
    routed_netlist = work / "results" / "asap7" / design / "base" / "6_final.v"
    if not status_file.is_file():
        faults.append(f"{design}: no equivalence result")
    elif not (proved_netlist.is_file() and routed_netlist.is_file()
              and filecmp.cmp(proved_netlist, routed_netlist, shallow=False)):
        faults.append(f"{design}: the equivalence result is not for {routed_netlist}")
    else:
        status = status_file.read_text().strip()
        row["lec"] = "equal" if status == "0" else f"exit {status}"
        if status != "0":
            faults.append(f"{design}: equivalence not proved (exit {status})")
    return row, faults


def cell(row, key, form):
    value = row.get(key)
    if value is None:
        return "-"
    if isinstance(value, tuple):
        return f"{value[0]:.1f} / {value[1]:.1f}"
    return form.format(value)


def main():
    if len(sys.argv) < 3:
        print("usage: check_layout.py WORK_DIR DESIGN..", file=sys.stderr)
        return 2
    work = Path(sys.argv[1])
    rows = []
    faults = []
    for design in sys.argv[2:]:
        row, design_faults = read_design(work, design)
        rows.append(row)
        faults += design_faults

    columns = [("design", "{}"), ("synth cells", "{:,}"), ("cells", "{:,}"), ("area", "{:,.1f}")]
    columns += [("clock", "{:.0f}")]
    columns += [(f"{corner} {check}", "") for corner in CORNERS for check in CHECKS]
    columns += [("drc", "{}"), ("lec", "{}")]
    heads = ["design", "synthesized", "laid out", "area um2", "clock ps"]
    heads += [f"{corner} {check} WNS / TNS ps" for corner in CORNERS for check in CHECKS]
    heads += ["DRC", "equivalence"]
    table = [heads] + [[cell(row, key, form) for key, form in columns] for row in rows]
    widths = [max(len(line[i]) for line in table) for i in range(len(heads))]
    for line in table:
        print("  ".join(text.rjust(width) for text, width in zip(line, widths)))

    for fault in faults:
        print(f"FAIL {fault}")
    print("layout check:", "failed" if faults else "passed")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
