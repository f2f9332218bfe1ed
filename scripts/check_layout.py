#!/usr/bin/env python3
"""Check the layout reports and print one table of them, a row for each laid-out design."""
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK = re.compile(r"slack (\w+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")
NETS = re.compile(r"nets (\d+) unrouted (\d+)$")
SIZE = re.compile(r"cells (\d+) area ([\d.]+)$")
UNROUTED = re.compile(r"unrouted_net (\S+)$")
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
    for line in layout_report.read_text().splitlines():
        line = line.strip()
        if match := SLACK.match(line):
            corner, check, worst, total = match.groups()
            slack[(corner, check)] = (float(worst), float(total))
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
    if not status_file.is_file():
        faults.append(f"{design}: no equivalence result")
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
    columns += [(f"{corner} {check}", "") for corner in CORNERS for check in CHECKS]
    columns += [("drc", "{}"), ("lec", "{}")]
    heads = ["design", "synthesized", "laid out", "area um2"]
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
