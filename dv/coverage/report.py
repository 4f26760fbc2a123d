#!/usr/bin/env python3
"""Merge the coverage data of the cases and report line and branch coverage of the block."""

import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))

import run_case  # noqa: E402
import run_suite  # noqa: E402

POINT = re.compile(r"^C '(.*)' (\d+)$")
WAIVER = re.compile(r'^(\S+)\s+(file|uncalled|function:\w+|text:"[^"]+"|text:\S+)\s+(\S.*)$')
SUMMARY = re.compile(r"^\s*(line|branch)\s*:\s*[\d.]+%\s*\(\s*(\d+)\s*/\s*(\d+)\s*\)")
KINDS = ("line", "branch")
SHOWN_PER_FILE = 16
GOAL_NAME = "coverage_goal"


class ReportError(Exception):
    pass


Point = collections.namedtuple("Point", "file line column kind label span instance count")


def read_points(path):
    points = []
    for text in path.read_text(encoding="latin-1").splitlines():
        match = POINT.match(text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        points.append(Point(fields.get("f", ""), int(fields.get("l", "0")),
                            int(fields.get("n", "0")), fields.get("t", ""),
                            fields.get("o", ""), fields.get("S", ""), fields.get("h", ""),
                            int(match.group(2))))
    return points


def read_waivers(path):
    waivers = []
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        # the reason is plain text, so an apostrophe in it is no quote
        match = WAIVER.match(text.strip())
        if not match:
            words = text.split()
            if len(words) > 1 and words[1] not in ("file", "uncalled") and not words[1].startswith(
                    ("text:", "function:")):
                raise ReportError("%s:%d: unknown scope %s" % (path.name, number, words[1]))
            raise ReportError("%s:%d: needs a path, a scope and a reason" % (path.name, number))
        pattern, scope, reason = match.group(1), match.group(2), match.group(3)
        if scope.startswith('text:"'):
            scope = "text:" + scope[6:-1]
        waivers.append({"pattern": pattern, "scope": scope, "reason": reason,
                        "where": "%s:%d" % (path.name, number), "used": 0})
    return waivers


def function_lines(lines, name):
    """Line numbers of the body of every function of that name."""
    header = re.compile(r"^\s*function\b.*\b%s\s*[;(]" % re.escape(name))
    numbers, inside = set(), False
    for number, text in enumerate(lines, 1):
        if header.match(text):
            inside = True
        if inside:
            numbers.add(number)
            if re.match(r"^\s*endfunction\b", text):
                inside = False
    return numbers


FUNCTION_LINES = {}
ROUTINE = re.compile(r"^\s*(?:task|function)\b(?:\s+(?:automatic|integer|signed|\[[^\]]*\]))*"
                     r"\s+(\w+)\s*[;(]")


def uncommented(text):
    return re.sub(r"/\*.*?\*/", " ", re.sub(r"//[^\n]*", "", text), flags=re.S)


def routines(lines):
    """Body lines of every task and function of a file, and the others each one calls."""
    bodies, name = {}, None
    for number, text in enumerate(lines, 1):
        match = ROUTINE.match(text)
        if match:
            name = match.group(1)
            bodies[name] = set()
        if name:
            bodies[name].add(number)
            if re.match(r"^\s*end(task|function)\b", text):
                name = None
    calls = {}
    for name, numbers in bodies.items():
        text = uncommented("\n".join(lines[number - 1] for number in sorted(numbers)[1:]))
        calls[name] = {other for other in bodies
                       if other != name and re.search(r"\b%s\b" % other, text)}
    return bodies, calls


def uncalled_lines(lines, module_text):
    """Body lines of the routines of an included file that the module never reaches."""
    bodies, calls = routines(lines)
    text = uncommented(module_text)
    # any mention counts as a call, so a doubtful routine stays counted
    reached = {name for name in bodies if re.search(r"\b%s\b" % name, text)}
    while True:
        more = set().union(*(calls[name] for name in reached)) - reached
        if not more:
            break
        reached |= more
    return set().union(*(bodies[name] for name in bodies if name not in reached))


def point_waived(scope, lines, point, module):
    line = point.line
    if scope.startswith("text:"):
        return 0 < line <= len(lines) and scope[5:] in lines[line - 1]
    if scope.startswith("function:"):
        key = (id(lines), scope)
        if key not in FUNCTION_LINES:
            FUNCTION_LINES[key] = function_lines(lines, scope[9:])
        return line in FUNCTION_LINES[key]
    if scope == "uncalled":
        # the module is known from the instance only where exactly one block file has points there
        files = module.get(point.instance, set())
        if len(files) != 1:
            return False
        (path,) = files
        key = (id(lines), scope, path)
        if key not in FUNCTION_LINES:
            FUNCTION_LINES[key] = uncalled_lines(lines, (ROOT / path).read_text(errors="replace"))
        return line in FUNCTION_LINES[key]
    return False


def verilator_coverage(*arguments):
    result = subprocess.run(["verilator_coverage"] + [str(word) for word in arguments],
                            cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise ReportError("verilator_coverage %s failed: %s"
                          % (arguments[0], (result.stderr or result.stdout).strip()))
    return result.stdout


def merge(out):
    manifest = out / "cases.txt"
    if not manifest.is_file():
        raise ReportError("no %s: run the cases first" % manifest)
    cases = [line.split() for line in manifest.read_text().splitlines() if line.strip()]
    data = [out / "cases" / name / "coverage.dat" for name, *_ in cases]
    data = [path for path in data if path.is_file()]
    if not data:
        raise ReportError("no case wrote coverage data")

    merged = out / "merged.dat"
    verilator_coverage("--write", merged, *data)
    verilator_coverage("--write-info", out / "coverage.info", merged)
    verilator_coverage("--annotate", out / "annotate", merged)
    return cases, len(data), merged


def cross_check(points, merged):
    """The totals over every file must equal those of verilator_coverage itself."""
    ours = {kind: [0, 0] for kind in KINDS}
    for point in points:
        if point.kind in ours:
            ours[point.kind][0] += point.count > 0
            ours[point.kind][1] += 1
    theirs = {}
    for line in verilator_coverage("--report", "summary", merged).splitlines():
        match = SUMMARY.match(line)
        if match:
            theirs[match.group(1)] = [int(match.group(2)), int(match.group(3))]
    for kind in KINDS:
        if theirs.get(kind) != ours[kind]:
            raise ReportError("%s points: read %s, verilator_coverage says %s"
                              % (kind, ours[kind], theirs.get(kind)))


def percent(hit, total):
    return "%5.1f" % (100.0 * hit / total) if total else "  n/a"


def short_instance(path):
    return ".".join(path.split(".")[-2:])


def uncovered_items(points):
    """Missed points of one file, by line; a point missed in some variants only names them."""
    variants = collections.defaultdict(list)
    for point in points:
        variants[(point.line, point.column, point.span, point.label)].append(point)
    shared = collections.Counter((line, label) for line, _, _, label in variants)
    items = []
    for (line, column, span, label), group in sorted(variants.items()):
        missed = [point for point in group if point.count == 0]
        if not missed:
            continue
        where = span or str(line)
        if shared[(line, label)] > 1:
            where = "%d:%d" % (line, column)
        text = "%s %s" % (where, label)
        if len(missed) < len(group):
            text += " [%s]" % ", ".join(short_instance(point.instance) for point in missed)
        items.append(text)
    return items


def wrap(items, indent):
    lines, current = [], indent
    for item in items:
        piece = item + ", "
        if len(current) + len(piece) > 100 and current.strip():
            lines.append(current.rstrip())
            current = indent
        current += piece
    if current.strip():
        lines.append(current.rstrip().rstrip(","))
    return lines


def report(arguments):
    out = pathlib.Path(arguments.out).resolve()
    failures = []
    cases, runs, merged = merge(out)
    points = read_points(merged)
    cross_check(points, merged)
    waivers = read_waivers(pathlib.Path(arguments.waivers))

    block = [path for path in run_case.list_entries(arguments.block) if path.endswith(".v")]
    rtl = sorted(str(path.relative_to(ROOT)) for path in (ROOT / "rtl").glob("*.v"))

    def file_waiver(path):
        for waiver in waivers:
            if waiver["scope"] == "file" and fnmatch.fnmatch(path, waiver["pattern"]):
                waiver["used"] += 1
                return waiver
        return None

    lines = []
    failed_cases = [name for name, verdict, *_ in cases if verdict != "pass"]
    lines.append("coverage of %s from %d of %d cases%s" % (
        arguments.block, runs, len(cases),
        (", failed: " + " ".join(failed_cases)) if failed_cases else ""))
    lines.append("")

    by_file = collections.defaultdict(list)
    for point in points:
        if point.kind in KINDS:
            by_file[point.file].append(point)

    # a header of rtl/ is counted where its points fall, once for each module that includes it
    headers = sorted(path for path in by_file
                     if path.startswith("rtl/") and path.endswith(".vh") and path not in block)
    design = block + headers
    module = collections.defaultdict(set)
    for path in block:
        for point in by_file.get(path, []):
            module[point.instance].add(path)
    others = sorted(set(rtl) | {path for path in by_file if path.startswith("rtl/")})
    for path in others:
        if path not in design and not file_waiver(path):
            if path in by_file:
                failures.append("%s has %d points but is neither in %s nor waived"
                                % (path, len(by_file[path]), arguments.block))
            else:
                failures.append("%s is neither in %s nor waived" % (path, arguments.block))

    source = {}
    rows = []
    uncovered = {}
    totals = {kind: [0, 0] for kind in KINDS}
    for path in design:
        file_points = by_file.get(path, [])
        if file_waiver(path):
            # a whole-file exclusion may only stand for a file of the block without points
            if file_points:
                failures.append("%s is excluded whole but has %d points in the block"
                                % (path, len(file_points)))
            continue
        if not file_points:
            failures.append("%s has no coverage points and no waiver" % path)
            rows.append((path, None, None, 0))
            continue

        source[path] = (ROOT / path).read_text(errors="replace").splitlines()
        kept, waived = [], 0
        for point in file_points:
            match = None
            for candidate in waivers:
                if (fnmatch.fnmatch(path, candidate["pattern"])
                        and point_waived(candidate["scope"], source[path], point, module)):
                    match = candidate
                    break
            if match:
                match["used"] += 1
                waived += 1
                # a routine without a call site cannot run, so a count means the scope is wrong
                if point.count and match["scope"] == "uncalled":
                    failures.append("%s:%d is excluded by %s as never run but was hit %d times"
                                    % (path, point.line, match["where"], point.count))
            else:
                kept.append(point)

        counts = {}
        for kind in KINDS:
            of_kind = [point for point in kept if point.kind == kind]
            counts[kind] = (sum(1 for point in of_kind if point.count), len(of_kind))
            totals[kind][0] += counts[kind][0]
            totals[kind][1] += counts[kind][1]
        rows.append((path, counts["line"], counts["branch"], waived))
        uncovered[path] = uncovered_items(kept)

    lines.append("%-28s %11s %6s %11s %6s %9s" % ("file", "line", "%", "branch", "%", "excluded"))
    for path, line, branch, waived in rows:
        if line is None:
            lines.append("%-28s %s" % (path, "MISSING"))
            continue
        lines.append("%-28s %11s %6s %11s %6s %9s" % (
            path, "%d/%d" % line, percent(*line), "%d/%d" % branch, percent(*branch),
            waived or ""))
    lines.append("%-28s %11s %6s %11s %6s" % (
        "total", "%d/%d" % tuple(totals["line"]), percent(*totals["line"]),
        "%d/%d" % tuple(totals["branch"]), percent(*totals["branch"])))

    verdicts = []
    missed = []
    for kind in KINDS:
        hit, total = totals[kind]
        met = total and 100.0 * hit >= arguments.goal * total
        verdicts.append("%s %s%% %s" % (kind, percent(hit, total).strip(),
                                        "meets it" if met else "below"))
        if not met:
            missed.append(kind)
    lines.append("goal %g%%: %s" % (arguments.goal, ", ".join(verdicts)))
    # a miss fails the target unless the known failures list it, as the suite does
    known = run_suite.known_failures().get(GOAL_NAME)
    if missed and known:
        lines.append("goal missed, listed as known failure %s: %s" % (GOAL_NAME, known))
    elif missed:
        failures.append("%s below the goal of %g%%" % (" and ".join(missed), arguments.goal))
    elif known:
        lines.append("goal met although listed as known failure %s" % GOAL_NAME)

    lines.append("")
    lines.append("excluded:")
    for waiver in waivers:
        if waiver["used"]:
            unit = "file" if waiver["scope"] == "file" else "point"
            lines.append("  %s %s (%d %s%s): %s" % (
                waiver["pattern"], waiver["scope"], waiver["used"], unit,
                "" if waiver["used"] == 1 else "s", waiver["reason"]))
    for waiver in waivers:
        if not waiver["used"]:
            failures.append("%s: waiver %s %s matches nothing"
                            % (waiver["where"], waiver["pattern"], waiver["scope"]))

    user = [point for point in points if point.kind == "user"]
    if user:
        lines.append("")
        lines.append("cover points of the testbench:")
        for point in sorted(user, key=lambda point: (point.file, point.line)):
            lines.append("  %-24s %10d  %s:%d" % (point.label, point.count, point.file,
                                                  point.line))

    full = list(lines)
    lines.append("")
    lines.append("uncovered (line or range, kind; the full list is in uncovered.txt):")
    full.append("")
    full.append("uncovered (line or range, kind):")
    for path in design:
        items = uncovered.get(path)
        if not items:
            continue
        shown = items[:SHOWN_PER_FILE]
        more = len(items) - len(shown)
        lines.append("  %s (%d)" % (path, len(items)))
        lines.extend(wrap(shown + (["%d more" % more] if more else []), "    "))
        full.append("  %s (%d)" % (path, len(items)))
        full.extend(wrap(items, "    "))

    if failures:
        lines.append("")
        lines.extend("FAIL " + text for text in failures)

    (out / "report.txt").write_text("\n".join(lines) + "\n")
    (out / "uncovered.txt").write_text("\n".join(full) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="coverage folder of the case runs")
    parser.add_argument("--block", default="rtl/dgn.f", help="file list of the block")
    parser.add_argument("--waivers", default=str(ROOT / "dv" / "coverage" / "waivers.txt"))
    parser.add_argument("--goal", type=float, default=90.0, help="percent of lines and of branches")
    arguments = parser.parse_args()
    try:
        return report(arguments)
    except ReportError as error:
        print("FAIL coverage report: %s" % error)
        return 1


if __name__ == "__main__":
    sys.exit(main())
