#!/usr/bin/env python3
"""Builds the engine cases for a seed and runs the engine testbench on the simulator."""

import argparse
import os
import shlex
import subprocess
import sys
from pathlib import Path

REPOSITORY = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
CORE_CASES = ["dual", "pilot", "extreme", "budget", "overrun", "wrap", "coherent", "unknown"]
# cases that start the unit from unknown values instead of a random state
UNKNOWN_CASES = ["unknown"]
JOB_CASES = ["job-pilot", "job-restart", "job-stop", "job-short", "job-window", "job-refused",
             "job-full", "job-cancel", "job-drain", "job-drain-pilot", "job-wrap", "job-drift", "job-coherent", "job-few",
             "job-ties", "job-handoff", "job-advance", "job-advance-wait", "job-advance-run",
             "job-advance-other", "job-reacq", "job-reacq-short", "job-reacq-drop",
             "job-reacq-busy"]
CASES = CORE_CASES + JOB_CASES


def run_case(simulator, random_unit, folder, case, seed):
    folder.mkdir(parents=True, exist_ok=True)
    if case in JOB_CASES:
        stimulus, files, top, unit = "job_stim.py", "job.f", "dgn_acq_engine_tb", "dgn_acq_taps"
        case_name = case[len("job-"):]
    else:
        stimulus, files, top, unit = "engine_stim.py", "engine.f", "dgn_acq_core_tb", "dgn_acq_core"
        case_name = case
    subprocess.run([sys.executable, str(HERE / stimulus), str(folder), "--case", case_name,
                    "--seed", str(seed)], check=True)
    command = shlex.split(simulator) + [
        "-f", "dv/unit/engine/" + files, "--top", top, "+case=%s" % folder]
    # the unit starts from a random state, as it does in the block; the job
    # cases randomize the tap sums alone, whose counters have no reset
    if case not in UNKNOWN_CASES:
        command += shlex.split(random_unit.replace("SEED", str(seed)).replace("MODULE", unit))
    result = subprocess.run(command, cwd=REPOSITORY, capture_output=True, text=True)
    (folder / "sim.log").write_text(result.stdout + result.stderr)
    passed = result.returncode == 0 and "engine: 1 passed, 0 failed" in result.stdout
    summary = [line for line in result.stdout.splitlines() if line.startswith("engine:")]
    print("%s engine %s seed %d %s" % ("PASS" if passed else "FAIL", case, seed,
                                       summary[0] if summary else "(no summary)"))
    return passed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--case", choices=CASES, action="append")
    parser.add_argument("--build", type=Path, default=REPOSITORY / "build" / "engine")
    arguments = parser.parse_args()

    simulator = os.environ.get("DGN_SIM")
    random_unit = os.environ.get("DGN_SIM_RANDOM_UNIT")
    if not simulator or not random_unit:
        print("FAIL engine: DGN_SIM or DGN_SIM_RANDOM_UNIT is not set")
        return 1

    failures = 0
    for case in arguments.case or CASES:
        folder = (arguments.build / ("%s_seed%d" % (case, arguments.seed))).resolve()
        if not run_case(simulator, random_unit, folder, case, arguments.seed):
            failures += 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
