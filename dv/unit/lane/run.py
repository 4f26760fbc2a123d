#!/usr/bin/env python3
"""Builds the lane stimulus for a seed and runs the lane testbench on the simulator."""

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
    parser.add_argument("--build", type=Path, default=REPOSITORY / "build" / "lane")
    arguments = parser.parse_args()

    simulator = os.environ.get("DGN_SIM")
    if not simulator:
        print("FAIL lane: DGN_SIM is not set")
        return 1

    folder = (arguments.build / ("seed%d" % arguments.seed)).resolve()
    subprocess.run([sys.executable, str(REPOSITORY / "dv/unit/lane/lane_stim.py"), str(folder),
                    "--seed", str(arguments.seed)], check=True)

    command = shlex.split(simulator) + [
        "-f", "dv/unit/lane/lane.f", "--top", "dgn_lane_tb",
        "+case=%s" % folder, "+seed=%d" % arguments.seed]
    result = subprocess.run(command, cwd=REPOSITORY, capture_output=True, text=True)
    (folder / "sim.log").write_text(result.stdout + result.stderr)
    passed = result.returncode == 0 and "lane: 1 passed, 0 failed" in result.stdout

    # operations swept over the clocks of an epoch frame, with the lane checker bound
    command = shlex.split(simulator) + [
        "-f", "dv/unit/lane/slot.f", "--top", "dgn_lane_slot_tb"]
    result = subprocess.run(command, cwd=REPOSITORY, capture_output=True, text=True)
    (folder / "slot.log").write_text(result.stdout + result.stderr)
    passed = passed and result.returncode == 0 and \
        "lane slots: 1 passed, 0 failed" in result.stdout
    print("%s lane seed %d" % ("PASS" if passed else "FAIL", arguments.seed))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
