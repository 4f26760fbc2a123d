#!/usr/bin/env python3
# A missing report, an unparsed line or a count that does not add up ends
# the run with exit code 1, after the sections that could be read are printed.

import argparse
import collections
import os
import re
import sys


class ReportError(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise ReportError(f"missing report {path}")
    with open(path, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


# log of one run

FLOW_040 = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); (.*)$"
)
MET = re.compile(r"the clock of (\d+) ps is met with (-?\d+) ps to spare")
MISSED = re.compile(r"the clock of (\d+) ps is missed by (\d+) ps")
PERIOD = re.compile(r"the period comes to (\d+) ps under a clock of (\d+) ps")


def read_log(path):
    text = read(path)
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    if errors:
        raise ReportError(f"{path}: {errors[0]}")
    dropped = [line for line in text.splitlines() if "[SDC-002]" in line]
    if dropped:
        raise ReportError(f"{path}: a constraint was not applied: {dropped[0]}")
    lines = [line for line in text.splitlines() if "[FLOW-040]" in line]
    if len(lines) != 1:
        raise ReportError(f"{path}: expected one FLOW-040 line, found {len(lines)}")
    match = FLOW_040.search(lines[0])
    if not match:
        raise ReportError(f"{path}: cannot parse: {lines[0]}")
    result = {
        "cells": int(match.group(1)),
        "registers": int(match.group(2)),
        "area": float(match.group(3)),
    }
    timing = match.group(4)
    if MET.search(timing):
        period, spare = MET.search(timing).groups()
        result.update(period=int(period), slack=int(spare))
    elif MISSED.search(timing):
        period, missed = MISSED.search(timing).groups()
        result.update(period=int(period), slack=-int(missed))
    elif PERIOD.search(timing):
        reached, period = PERIOD.search(timing).groups()
        result.update(period=int(period), reached=int(reached))
    else:
        raise ReportError(f"{path}: cannot parse the timing of: {lines[0]}")
    latest = [line for line in text.splitlines() if "[FLOW-046]" in line]
    if len(latest) != 1:
        raise ReportError(f"{path}: expected one FLOW-046 line, found {len(latest)}")
    match = re.search(r"the latest path runs from (\S+) to (\S+?);", latest[0])
    if not match:
        raise ReportError(f"{path}: cannot parse: {latest[0]}")
    result["latest"] = match.groups()
    return result


def read_results(path):
    fields = {}
    for line in read(path).splitlines():
        match = re.match(r"(cells|registers|area|worst slack|total negative slack) (\S+)$", line)
        if match:
            fields[match.group(1)] = match.group(2)
    for key in ("cells", "registers", "area", "worst slack"):
        if key not in fields:
            raise ReportError(f"{path}: no '{key}' line")
    return fields


# macro areas from their Liberty models

CELL_AREA = re.compile(r"cell\s*\(\s*\"?(\w+)\"?\s*\)\s*\{\s*area\s*:\s*([\d.]+)")


def read_macro_areas(libs):
    areas = {}
    for lib in libs:
        match = CELL_AREA.search(read(lib))
        if not match:
            raise ReportError(f"{lib}: no cell area")
        areas[match.group(1)] = float(match.group(2))
    return areas


# netlist

INSTANCE = re.compile(r"^\s+([A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$.\[\]]*)\s*\($")


def unit_of(name):
    name = name.lstrip("\\")
    if name.startswith("_"):
        return "(top level)"
    parts = re.split(r"[./]", name)
    if parts[0].startswith("g_") and len(parts) > 2:
        return parts[0] + "." + parts[1]
    return parts[0]


def read_netlist(path, top, macros):
    text = read(path)
    module = re.search(r"^module\s+(\S+)\s*\(", text, re.M)
    if not module or module.group(1) != top:
        raise ReportError(f"{path}: no module {top}")
    if len(re.findall(r"^module\s", text, re.M)) != 1:
        raise ReportError(f"{path}: expected one flat module")
    cells = collections.Counter()
    units = collections.Counter()
    unit_macros = collections.defaultdict(collections.Counter)
    for line in text.splitlines():
        match = INSTANCE.match(line)
        if not match:
            continue
        kind, name = match.groups()
        if kind in ("module", "input", "output", "wire", "assign"):
            continue
        if kind in macros:
            unit_macros[unit_of(name)][kind] += 1
        elif kind.endswith("_ASAP7_75t_R"):
            units[unit_of(name)] += 1
        else:
            raise ReportError(f"{path}: cell {kind} is neither an RVT cell nor a macro")
        cells[kind] += 1
    if not cells:
        raise ReportError(f"{path}: no cell instances found")
    return cells, units, unit_macros


# timing reports

ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
STEP = re.compile(r"^\s+[\d.]+\s+[\d.]+ [v^]\s+\d+\s+[\d.]+\s+[\d.]+\s+(\S+) -> \S+ \((\S+)\)")


def read_paths(path):
    paths = []
    current = None
    for line in read(path).splitlines():
        match = ENDPOINT.match(line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)),
                       "start": None, "cells": []}
            paths.append(current)
            continue
        if current is None:
            continue
        match = STARTPOINT.match(line)
        if match:
            current["start"] = match.group(1)
            current["launch"] = match.group(3)
            continue
        match = STEP.match(line)
        if match:
            current["cells"].append(match.group(2))
    if not paths:
        raise ReportError(f"{path}: no path")
    for item in paths:
        if item["start"] is None:
            raise ReportError(f"{path}: no startpoint for {item['end']}")
    return paths


ESTIMATE = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[\d.]+), arrives at (-?[\d.]+), "
    r"is needed at (-?[\d.]+), slack (-?[\d.]+)$"
)


def read_estimate(path):
    paths = []
    for line in read(path).splitlines():
        match = ESTIMATE.match(line)
        if match:
            start, end, _, arrival, needed, slack = match.groups()
            paths.append({"start": start, "end": end, "arrival": float(arrival),
                          "needed": float(needed), "slack": float(slack)})
        elif line.startswith("Path from"):
            raise ReportError(f"{path}: cannot parse: {line}")
    if not paths:
        raise ReportError(f"{path}: no path")
    return paths


def bus(pin):
    register = pin.rsplit("/", 1)[0] if "/" in pin else pin
    register = re.sub(r"\$_\w+$", "", register)
    return re.sub(r"\[\d+\]", "[*]", register)


def grouped(paths, count):
    groups = collections.OrderedDict()
    for item in paths:
        key = (bus(item["start"]), bus(item["end"]), item.get("launch", ""))
        if key not in groups:
            groups[key] = {"slack": item["slack"], "ends": 0, "depth": len(item["cells"])}
        groups[key]["ends"] += 1
    return list(groups.items())[:count]


# summary

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--target", type=int, required=True)
    parser.add_argument("--clocks", nargs="+", required=True)
    parser.add_argument("--main", required=True)
    parser.add_argument("--speed", required=True)
    parser.add_argument("--seconds", required=True)
    parser.add_argument("--macro-libs", nargs="+", required=True)
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    macros = {os.path.basename(lib)[:-len(".lib")] for lib in args.macro_libs}
    try:
        macro_areas = read_macro_areas(args.macro_libs)
    except ReportError as error:
        macro_areas = {}
        print(f"FAILED: {error}")
    lines = []
    failures = []

    def say(text=""):
        print(text)
        lines.append(text)

    def section(title, work):
        say(title)
        say("-" * len(title))
        try:
            work()
        except ReportError as error:
            failures.append(str(error))
            say(f"FAILED: {error}")
        say()

    state = {}

    def area():
        log = read_log(os.path.join(args.main, "log.txt"))
        results = read_results(os.path.join(args.main, "results.txt"))
        cells, units, unit_macros = read_netlist(
            os.path.join(args.main, f"{args.top}.v"), args.top, macros)
        total = sum(cells.values())
        if total != log["cells"] or str(total) != results["cells"]:
            raise ReportError(
                f"netlist holds {total} cells, the log says {log['cells']} "
                f"and report_results {results['cells']}")
        macro_count = sum(count for kind, count in cells.items() if kind in macros)
        missing = sorted(kind for kind in cells if kind in macros and kind not in macro_areas)
        if missing:
            raise ReportError(f"no Liberty area for {', '.join(missing)}")
        macro_area = sum(count * macro_areas[kind] for kind, count in cells.items()
                         if kind in macros)
        standard = total - macro_count
        state.update(log=log, results=results, cells=cells, units=units,
                     unit_macros=unit_macros, standard=standard)
        say(f"standard cells outside macros  {standard:7d}  target {args.target}")
        say(f"registers                      {log['registers']:7d}")
        say(f"macros                         {macro_count:7d}")
        say(f"area (um2, macros included)    {log['area']:9.1f}")
        say(f"  macros                       {macro_area:9.1f}")
        say(f"  standard cells               {log['area'] - macro_area:9.1f}")
        if standard > args.target:
            failures.append(f"{standard} standard cells exceed the target of {args.target}")

    def per_unit():
        units = state["units"]
        unit_macros = state["unit_macros"]
        names = sorted(set(units) | set(unit_macros))
        say(f"{'unit instance':24s} {'cells':>7s} {'macro um2':>9s}  macros")
        for name in names:
            held = ", ".join(f"{count} {kind}" for kind, count
                             in sorted(unit_macros.get(name, {}).items()))
            area = sum(count * macro_areas[kind] for kind, count
                       in unit_macros.get(name, {}).items())
            say(f"{name:24s} {units.get(name, 0):7d} {area:9.1f}  {held}")
        if sum(units.values()) != state["standard"]:
            raise ReportError("unit counts do not add up to the total")

    def macro_list():
        cells = state["cells"]
        found = False
        for kind in sorted(cells):
            if kind in macros:
                say(f"{cells[kind]:5d}  {kind:22s} {macro_areas[kind]:8.1f} um2 each "
                    f"{cells[kind] * macro_areas[kind]:9.1f} um2")
                found = True
        if not found:
            say("none")

    def timing():
        log = state["log"]
        say(f"main build: slack {log['slack']} ps at {log['period']} ps "
            "(layout estimate, worst clock)")
        say(f"  latest path {log['latest'][0]} -> {log['latest'][1]}")
        speed = read_log(os.path.join(args.speed, "log.txt"))
        if "reached" not in speed:
            raise ReportError("the speed build gave no period")
        say(f"speed build: logic reaches {speed['reached']} ps "
            f"(layout estimate, {speed['cells']} cells)")
        say(f"  latest path {speed['latest'][0]} -> {speed['latest'][1]}")
        if log["slack"] < 0:
            failures.append(f"the layout estimate misses the clock by {-log['slack']} ps")

    def estimate_paths():
        for item in read_estimate(os.path.join(args.main, "estimate.txt")):
            say(f"{item['slack']:9.1f}  {item['start']} -> {item['end']}")

    def clock_paths(clock):
        def work():
            paths = read_paths(os.path.join(args.main, f"paths_{clock}.txt"))
            say(f"worst slack {paths[0]['slack']:.1f} ps over {len(paths)} endpoints "
                "(ideal clocks, wires by fan-out, before buffering)")
            say(f"{'slack':>9s} {'ends':>4s} {'depth':>5s}  from -> to")
            for (start, end, launch), group in grouped(paths, 16):
                say(f"{group['slack']:9.1f} {group['ends']:4d} {group['depth']:5d}  "
                    f"{start} ({launch}) -> {end}")
        return work

    def runtime():
        text = read(args.seconds).strip()
        if not text.isdigit():
            raise ReportError(f"{args.seconds}: cannot parse '{text}'")
        say(f"both builds took {text} s")

    if not macro_areas:
        failures.append("macro areas could not be read")
    section("Area", area)
    if "standard" in state:
        section("Cells per unit", per_unit)
        section("Macros", macro_list)
        section("Timing, slow corner", timing)
    section("Latest paths by the layout estimate, main build", estimate_paths)
    for clock in args.clocks:
        section(f"Worst setup paths to {clock}, main build", clock_paths(clock))
    section("Run time", runtime)

    if failures:
        say("FAIL")
        for failure in failures:
            say(f"  {failure}")
    else:
        say("PASS")
    with open(args.summary, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
