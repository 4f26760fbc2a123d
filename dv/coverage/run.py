#!/usr/bin/env python3
"""Run every top-level case on the coverage build of the testbench."""

import argparse
import concurrent.futures
import os
import pathlib
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
sys.path.insert(0, str(ROOT / "dv"))

import run_case  # noqa: E402
import run_suite  # noqa: E402
from jobserver import JOBS  # noqa: E402

RANDOM_INIT = "+verilator+rand+reset+2 +verilator+seed+SEED"
DATA_NAME = "coverage.dat"
MANIFEST_NAME = "cases.txt"
LEFT_OUT = ROOT / "dv" / "coverage" / "left_out.txt"
CASE_FILES = ("stream.hex", "host.txt", "expect.txt", "case.cfg", "sim.log", DATA_NAME)


class Case:
    def __init__(self, name, folder):
        self.name = name
        self.folder = folder
        self.settings = None
        self.passed = False
        self.seconds = 0.0
        self.verdict = ""


def left_out():
    """Cases the coverage run leaves out, each with its reason."""
    if not LEFT_OUT.is_file():
        raise SystemExit("coverage run: no %s" % LEFT_OUT.name)
    try:
        return run_suite.read_reasons(LEFT_OUT, reason_needed=True)
    except ValueError as problem:
        raise SystemExit("coverage run: %s" % problem)


def case_names():
    names = []
    for name, command in run_suite.test_list().items():
        if any(pathlib.Path(word).name == "run_case.py" for word in command):
            names.append(name)
    return names


def generate(case, timeout):
    """The case's files come from the cache that the suite shares."""
    case.folder.mkdir(parents=True, exist_ok=True)
    for stale in CASE_FILES:
        (case.folder / stale).unlink(missing_ok=True)
    run_case.prepare(run_case.case_script(case.name), case.folder, None, timeout)
    case.settings = run_case.read_settings(case.folder)


def simulator_command(case):
    """run_case.py's command with the coverage build in place of the simulator."""
    words = run_case.simulator_command(run_case.FILE_LIST, case.settings, case.folder)
    for option in ("-f", "--top"):
        index = words.index(option)
        del words[index:index + 2]
    return words + ["+verilator+coverage+file+%s" % (case.folder / DATA_NAME)]


def simulate(case, timeout):
    command = simulator_command(case)
    start = time.monotonic()
    try:
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        raise run_case.CaseFailure("the simulation ran longer than %d s" % timeout)
    finally:
        case.seconds = time.monotonic() - start
    (case.folder / "sim.log").write_text("%s\n%s\nwall seconds %.1f\n"
                                         % (" ".join(command), result.stdout, case.seconds))
    run_case.verdict(result.returncode, result.stdout)
    # a run that passed without writing its data would drop out of the merge unseen
    if not (case.folder / DATA_NAME).is_file():
        raise run_case.CaseFailure("no %s after a passing run" % DATA_NAME)


def attempt(step, case, *arguments):
    try:
        with JOBS.slot():
            step(case, *arguments)
        return True
    except (run_case.CaseFailure, subprocess.TimeoutExpired, OSError) as failure:
        case.verdict = str(failure) or failure.__class__.__name__
        return False


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--binary", required=True, help="coverage build of the testbench")
    parser.add_argument("--out", required=True, help="coverage folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per step of a case")
    arguments = parser.parse_args()

    binary = pathlib.Path(arguments.binary).resolve()
    if not binary.is_file():
        print("coverage run: no build at %s" % binary)
        return 1
    out = pathlib.Path(arguments.out).resolve()
    manifest = out / MANIFEST_NAME
    manifest.unlink(missing_ok=True)
    os.environ["DGN_SIM"] = shlex.quote(str(binary))
    os.environ["DGN_SIM_RANDOM_INIT"] = RANDOM_INIT

    try:
        run_case.check_checkers_listed()
    except run_case.CaseFailure as failure:
        print("coverage run: %s" % failure)
        return 1
    skipped = left_out()
    unknown = sorted(set(skipped) - set(case_names()))
    if unknown:
        print("coverage run: %s names no case: %s" % (LEFT_OUT.name, " ".join(unknown)))
        return 1
    for name in sorted(skipped):
        print("LEFT OUT %-22s %s" % (name, skipped[name]), flush=True)
    cases = [Case(name, out / "cases" / name) for name in case_names() if name not in skipped]
    if not cases:
        print("coverage run: found no cases in dv/tests/cases")
        return 1
    known = run_suite.known_failures()

    with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        generated = list(pool.map(lambda case: attempt(generate, case, arguments.timeout),
                                  cases))

        # longest first, so the long cases do not start last
        ready = [case for case, ok in zip(cases, generated) if ok]
        ready.sort(key=lambda case: -int(case.settings["cycles"]))
        jobs = {pool.submit(attempt, simulate, case, arguments.timeout): case
                for case in ready}
        for job in concurrent.futures.as_completed(jobs):
            case = jobs[job]
            case.passed = job.result()
            note = ""
            if not case.passed and case.name in known:
                note = " (listed as a known failure: %s)" % known[case.name]
            print("%-4s %-26s %6.1f s  %s%s" % ("PASS" if case.passed else "FAIL", case.name,
                                               case.seconds, case.verdict, note), flush=True)

    for case, ok in zip(cases, generated):
        if not ok:
            print("FAIL %-26s %6s    %s" % (case.name, "", case.verdict), flush=True)

    manifest.write_text("".join("%s %s %.1f\n" % (case.name, "pass" if case.passed else "fail",
                                                  case.seconds) for case in cases))
    # a listed known failure is reported but does not fail the run, as in the suite
    listed = sum(1 for case in cases if not case.passed and case.name in known)
    failed = sum(1 for case in cases if not case.passed and case.name not in known)
    passed = len(cases) - failed - listed
    print("cases: %d passed, %d failed, %d known failures" % (passed, failed, listed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
