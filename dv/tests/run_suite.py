#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from jobserver import JOBS  # noqa: E402

CASES = ROOT / "dv" / "tests" / "cases"
KNOWN = ROOT / "dv" / "tests" / "known_failures.txt"
LOGS = ROOT / "build" / "suite"
LANE_SEEDS = (1, 2, 3)
ENGINE_SEEDS = (1, 2, 3)
LOOP_SEEDS = (1, 2)
SEQ_SEEDS = (1, 2)
TIMEOUT_S = 1500


def test_list():
    tests = {"model_selftest": [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                                "dv/model/tests"]}
    for seed in LANE_SEEDS:
        tests[f"lane_seed{seed}"] = [sys.executable, "dv/unit/lane/run.py", "--seed", str(seed)]
    for seed in LOOP_SEEDS:
        tests[f"loop_seed{seed}"] = [sys.executable, "dv/unit/loop/run.py", "--seed", str(seed)]
    for seed in SEQ_SEEDS:
        tests[f"seq_seed{seed}"] = [sys.executable, "dv/unit/seq/run.py", "--seed", str(seed)]
    for seed in ENGINE_SEEDS:
        tests[f"engine_seed{seed}"] = [sys.executable, "dv/unit/engine/run.py", "--seed", str(seed)]
    for path in sorted(CASES.glob("*.py")):
        if path.stem != "common":
            tests[path.stem] = [sys.executable, "dv/tests/run_case.py", path.stem]
    return tests


def read_reasons(path, reason_needed=False):
    """Lines of "name reason" as a dictionary, skipping blanks and comments."""
    reasons = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                if reason_needed and not reason.strip():
                    raise ValueError("%s has no reason in %s" % (name, path.name))
                reasons[name] = reason.strip()
    return reasons


def known_failures():
    return read_reasons(KNOWN)


def run(name, command):
    start = time.monotonic()
    timed_out = False
    try:
        with JOBS.slot():
            start = time.monotonic()
            result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True,
                                    timeout=TIMEOUT_S)
        output = result.stdout + result.stderr
        passed = result.returncode == 0
    except subprocess.TimeoutExpired:
        output = f"wall-clock time-out after {TIMEOUT_S} s\n"
        passed = False
        timed_out = True
    (LOGS / f"{name}.log").write_text(output)
    tail = output.strip().splitlines()[-1:] or [""]
    return name, passed, timed_out, time.monotonic() - start, tail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", action="append")
    args = parser.parse_args()

    tests = test_list()
    if args.only:
        missing = [n for n in args.only if n not in tests]
        if missing:
            print(f"no such test: {' '.join(missing)}")
            return 2
        tests = {n: tests[n] for n in args.only}
    known = known_failures()
    LOGS.mkdir(parents=True, exist_ok=True)

    passed = failed = expected = timeouts = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, ok, timed_out, seconds, tail in pool.map(lambda item: run(*item),
                                                            tests.items()):
            if ok:
                passed += 1
                verdict = "PASS" if name not in known else "PASS (listed as known failure)"
            elif name in known and not args.only:
                expected += 1
                verdict = f"KNOWN FAILURE ({known[name]})"
            else:
                failed += 1
                timeouts += timed_out
                verdict = "FAIL"
            print(f"{verdict:<10} {name:<28} {seconds:7.1f} s  {tail[0]}", flush=True)

    if expected:
        print(f"{expected} known failures, listed in dv/tests/known_failures.txt")
    print(f"tests: {passed} passed, {failed} failed")
    # a time-out is no verdict on the design, which the mutant runner needs to know
    if timeouts:
        return 3
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
