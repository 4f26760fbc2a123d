#!/usr/bin/env python3
"""Sign-off figures of one laid-out unit, or the table of all units.

A missing report, a line that cannot be parsed or a unit that misses any
limit ends the run with exit code 1.
"""

import argparse
import os
import re
import sys

CORNERS = ("WC", "BC")
KINDS = ("setup", "hold")
SLACK = re.compile(r"slack (\S+) (setup|hold) worst (-?[\d.]+) total (-?[\d.]+)$")
NETS = re.compile(r"nets signal (\d+) unrouted (\d+)$")
CELLS = re.compile(r"cells standard (\d+) macros (\d+) area ([\d.]+)$")
ROUTE_VIOLATIONS = re.compile(r"Number of violations = (\d+)")
SUMMARY = re.compile(r"(\w+) (.+)$")


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def read_signoff(path):
    figures = {}
    for line in read(path).splitlines():
        line = line.strip()
        if not line:
            continue
        for pattern in (SLACK, NETS, CELLS):
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"{path}: cannot parse: {line}")
        if pattern is SLACK:
            corner, kind, worst, total = match.groups()
            figures[f"{kind}_worst_{corner}"] = float(worst)
            figures[f"{kind}_total_{corner}"] = float(total)
        elif pattern is NETS:
            figures["signal_nets"] = int(match.group(1))
            figures["unrouted"] = int(match.group(2))
        else:
            figures["cells"] = int(match.group(1))
            figures["macros"] = int(match.group(2))
            figures["area"] = float(match.group(3))
    needed = [f"{kind}_{which}_{corner}" for kind in KINDS for which in ("worst", "total")
              for corner in CORNERS]
    needed += ["signal_nets", "unrouted", "cells", "macros", "area"]
    missing = [name for name in needed if name not in figures]
    if missing:
        raise ReportError(f"{path}: no figure for {', '.join(missing)}")
    return figures


def read_route(logs, reports):
    counts = ROUTE_VIOLATIONS.findall(read(os.path.join(logs, "5_2_route.log")))
    if not counts:
        raise ReportError("the detailed route log gives no violation count")
    violations = int(counts[-1])
    listed = read(os.path.join(reports, "5_route_drc.rpt"))
    if violations == 0 and listed.strip():
        raise ReportError("the route log gives no violation but the DRC report lists some")
    if violations > 0 and not listed.strip():
        raise ReportError("the route log gives violations but the DRC report is empty")
    return violations


def read_equivalence(path):
    text = read(path).strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: cannot parse the exit code: {text!r}")
    return int(text)


def unit_summary(args):
    figures = {}
    misses = []
    readers = (
        (lambda: read_signoff(os.path.join(args.reports, "signoff.txt")), None),
        (lambda: read_route(args.logs, args.reports), "drc"),
        (lambda: read_equivalence(args.equivalence), "equivalence"),
    )
    for reader, name in readers:
        try:
            value = reader()
        except ReportError as error:
            misses.append(str(error))
            continue
        if name is None:
            figures.update(value)
        else:
            figures[name] = value
    for kind in KINDS:
        for corner in CORNERS:
            if figures.get(f"{kind}_worst_{corner}", 0) < 0:
                misses.append(f"{kind} at {corner}")
    if figures.get("unrouted"):
        misses.append(f"{figures['unrouted']} nets unrouted")
    if figures.get("drc"):
        misses.append(f"{figures['drc']} route DRC violations")
    if figures.get("equivalence", 0) != 0:
        misses.append(f"equivalence check exit {figures['equivalence']}")
    figures["result"] = "pass" if not misses else "fail"
    return figures, misses


def write_summary(path, unit, figures, misses):
    with open(path, "w", encoding="utf-8") as handle:
        handle.write(f"unit {unit}\n")
        for name, value in figures.items():
            handle.write(f"{name} {value}\n")
        for miss in misses:
            handle.write(f"miss {miss}\n")


def read_summary(path):
    figures = {"miss": []}
    for line in read(path).splitlines():
        match = SUMMARY.match(line.strip())
        if not match:
            raise ReportError(f"{path}: cannot parse: {line}")
        name, value = match.groups()
        if name == "miss":
            figures["miss"].append(value)
        else:
            figures[name] = value
    for name in ("unit", "result"):
        if name not in figures:
            raise ReportError(f"{path}: no figure for {name}")
    return figures


def print_table(paths):
    failed = False
    header = ("unit", "cells", "area um2", "setup WC", "setup BC", "hold WC", "hold BC",
              "DRC", "unrouted", "equivalence", "result")
    rows = [header]
    for path in paths:
        try:
            figures = read_summary(path)
        except ReportError as error:
            print(f"pnr: {error}")
            failed = True
            continue
        slacks = []
        for kind in KINDS:
            for corner in CORNERS:
                worst = figures.get(f"{kind}_worst_{corner}")
                total = figures.get(f"{kind}_total_{corner}")
                slacks.append("-" if worst is None else f"{float(worst):.1f}/{float(total):.1f}")
        equivalence = figures.get("equivalence", "-")
        if equivalence == "0":
            equivalence = "equal"
        elif equivalence != "-":
            equivalence = f"exit {equivalence}"
        rows.append((figures["unit"], figures.get("cells", "-"), figures.get("area", "-"),
                     *slacks, figures.get("drc", "-"), figures.get("unrouted", "-"),
                     equivalence, figures["result"]))
        if figures["result"] != "pass":
            failed = True
    widths = [max(len(str(row[column])) for row in rows) for column in range(len(header))]
    print("slacks are worst/total in ps, - where not measured")
    for row in rows:
        print("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)))
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit")
    parser.add_argument("--reports")
    parser.add_argument("--logs")
    parser.add_argument("--equivalence")
    parser.add_argument("--summary")
    parser.add_argument("--table", nargs="+")
    args = parser.parse_args()

    if args.table:
        return 1 if print_table(args.table) else 0

    for name in ("unit", "reports", "logs", "equivalence", "summary"):
        if getattr(args, name) is None:
            parser.error(f"--{name} is needed for one unit")
    if os.path.exists(args.summary):
        os.remove(args.summary)
    figures, misses = unit_summary(args)
    write_summary(args.summary, args.unit, figures, misses)
    for miss in misses:
        print(f"pnr {args.unit}: {miss}")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
