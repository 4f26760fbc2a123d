#!/usr/bin/env python3
"""Builds the loop processor case for a seed and runs the loop testbench on the simulator."""

import argparse
import os
import shlex
import subprocess
import sys
from pathlib import Path

REPOSITORY = Path(__file__).resolve().parents[3]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build", type=Path, default=REPOSITORY / "build" / "loop_tb")
    parser.add_argument("--files", default="dv/unit/loop/loop.f",
                        help="file list of the testbench and the design")
    parser.add_argument("--quick", action="store_true", help="fewer jobs per channel")
    arguments = parser.parse_args()

    simulator = os.environ.get("DGN_SIM")
    if not simulator:
        print("FAIL loop: DGN_SIM is not set")
        return 1

    folder = (arguments.build / ("seed%d" % arguments.seed)).resolve()
    stimulus = [sys.executable, str(REPOSITORY / "dv/unit/loop/loop_stim.py"), str(folder),
                "--seed", str(arguments.seed)]
    if arguments.quick:
        stimulus.append("--quick")
    subprocess.run(stimulus, check=True,
                   env=dict(os.environ, PYTHONPYCACHEPREFIX=str(arguments.build / "pycache")))

    command = shlex.split(simulator) + [
        "-f", arguments.files, "--top", "dgn_loop_tb", "--seed", str(arguments.seed),
        "+case=%s" % folder, "+seed=%d" % arguments.seed]
    result = subprocess.run(command, cwd=REPOSITORY, capture_output=True, text=True)
    (folder / "sim.log").write_text(result.stdout + result.stderr)
    passed = (result.returncode == 0 and "loop: PASS" in result.stdout
              and " 0 errors" in result.stdout)
    summary = [line for line in result.stdout.splitlines() if line.startswith("loop: ")]
    for line in summary[:24]:
        print(line)
    print("%s loop seed %d" % ("PASS" if passed else "FAIL", arguments.seed))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
