#!/usr/bin/env python3
"""Runs the sequencer testbench on the simulator for a seed."""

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
    parser.add_argument("--build", type=Path, default=REPOSITORY / "build" / "seq")
    arguments = parser.parse_args()

    simulator = os.environ.get("DGN_SIM")
    if not simulator:
        print("FAIL seq: DGN_SIM is not set")
        return 1

    folder = (arguments.build / ("seed%d" % arguments.seed)).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    command = shlex.split(simulator) + [
        "-f", "dv/unit/seq/seq.f", "--top", "dgn_chan_seq_tb", "--seed", str(arguments.seed),
        "+seed=%d" % arguments.seed]
    result = subprocess.run(command, cwd=REPOSITORY, capture_output=True, text=True)
    log = result.stdout + result.stderr
    (folder / "sim.log").write_text(log)
    failed_assertions = [line for line in log.splitlines() if "ERROR" in line]
    passed = (result.returncode == 0 and "seq: 1 passed, 0 failed" in result.stdout
              and not failed_assertions)
    for line in result.stdout.splitlines():
        if line.startswith("seq: ") or line.startswith("dgn_chan_seq: "):
            print(line)
    for line in failed_assertions[:10]:
        print(line)
    print("%s seq seed %d" % ("PASS" if passed else "FAIL", arguments.seed))
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
