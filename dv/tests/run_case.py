#!/usr/bin/env python3
"""Run one top-level case: case script, simulator, verdict."""

import argparse
import fcntl
import glob
import hashlib
import os
import pathlib
import re
import shlex
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
CASES = ROOT / "dv" / "tests" / "cases"
FILE_LIST = "dv/tb/tb.f"
TOP = "dgn_tb"
SUMMARY = re.compile(r"^dgn_tb summary: (PASS|FAIL)\b(.*)$")
SETTINGS = ("cycles", "allow_drops", "reader", "seed")
CASE_FILES = ("stream.hex", "host.txt", "expect.txt", "case.cfg")
# folder of generated cases shared by the suite, the coverage run and the
# mutant copies, by default build/case_cache of this tree
CACHE_VARIABLE = "DGN_CASE_CACHE"


class CaseFailure(Exception):
    pass


def list_entries(path, seen=None):
    """Files named by a file list, following nested -f lists."""
    seen = seen if seen is not None else set()
    entries = []
    words = []
    for line in (ROOT / path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("#"):
            words.extend(line.split())
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if nested not in seen:
                seen.add(nested)
                if (ROOT / nested).is_file():
                    entries.extend(list_entries(nested, seen))
            index += 2
            continue
        if not word.startswith(("-", "+")):
            entries.append(os.path.normpath(word))
        index += 1
    return entries


def check_checkers_listed():
    listed = set(list_entries(FILE_LIST))
    present = {os.path.relpath(path, ROOT) for path in glob.glob(str(ROOT / "dv/checkers/*.sv"))}
    missing = sorted(present - listed)
    if missing:
        raise CaseFailure("%s does not list %s" % (FILE_LIST, " ".join(missing)))


def case_script(name):
    path = pathlib.Path(name)
    if path.suffix == ".py" and path.is_file():
        return path.resolve()
    path = CASES / (name + ".py")
    if not path.is_file():
        raise CaseFailure("no case script %s" % path)
    return path


def script_stamp(script, seed):
    """Digest of everything a case script's output depends on."""
    digest = hashlib.sha256()
    sources = sorted(CASES.glob("*.py")) + sorted((ROOT / "dv" / "model" / "dgnmodel").glob("*.py"))
    if script not in sources:
        sources.append(script)
    for path in sources:
        digest.update(path.name.encode() + b"\0" + path.read_bytes() + b"\0")
    digest.update(str(seed).encode())
    return digest.hexdigest()[:20]


def cache_root():
    return pathlib.Path(os.environ.get(CACHE_VARIABLE) or ROOT / "build" / "case_cache")


def generate_into(script, folder, seed, timeout):
    command = [sys.executable, str(script), str(folder)]
    if seed is not None:
        command += ["--seed", str(seed)]
    built = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=timeout)
    if built.returncode != 0:
        lines = (built.stderr or built.stdout).strip().splitlines() or ["no output"]
        raise CaseFailure("case script exit status %d: %s" % (built.returncode, lines[-1]))


def prepare(script, folder, seed=None, timeout=3600):
    """Writes the case's input files into folder. A case script's output
    depends only on its sources and seed, so it is generated once into the
    shared cache, under a lock, and linked from there."""
    for stale in CASE_FILES:
        (folder / stale).unlink(missing_ok=True)
    root = cache_root()
    root.mkdir(parents=True, exist_ok=True)
    name = script.stem
    entry = root / ("%s-%s" % (name, script_stamp(script, seed)))
    with open(root / (name + ".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not (entry / "case.cfg").is_file():
            scratch = root / (entry.name + ".new")
            if scratch.exists():
                for path in scratch.iterdir():
                    path.unlink()
            scratch.mkdir(exist_ok=True)
            generate_into(script, scratch, seed, timeout)
            scratch.rename(entry)
    for file_name in CASE_FILES:
        source = entry / file_name
        if source.is_file():
            try:
                os.link(source, folder / file_name)
            except OSError:
                shutil.copyfile(source, folder / file_name)


def read_settings(folder):
    settings = {}
    config = folder / "case.cfg"
    if not config.is_file():
        raise CaseFailure("the case wrote no case.cfg")
    for line in config.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        key, _, value = line.partition("=")
        settings[key.strip()] = value.strip()
    for key in SETTINGS:
        if key not in settings:
            raise CaseFailure("case.cfg has no %s" % key)
    for name in ("stream.hex", "host.txt", "expect.txt"):
        if not (folder / name).is_file():
            raise CaseFailure("the case wrote no %s" % name)
    return settings


def simulator_command(file_list, settings, folder):
    simulator = os.environ.get("DGN_SIM")
    if not simulator:
        raise CaseFailure("DGN_SIM is not set (the Makefile takes it from tools/)")
    random_init = os.environ.get("DGN_SIM_RANDOM_INIT")
    if random_init is None:
        raise CaseFailure("DGN_SIM_RANDOM_INIT is not set (the Makefile takes it from tools/)")
    seed = settings["seed"]
    command = shlex.split(simulator) + ["-f", file_list, "--top", TOP]
    command += shlex.split(random_init.replace("SEED", seed))
    command += [
        "+case=%s" % folder,
        "+cycles=%s" % settings["cycles"],
        "+allow_drops=%s" % settings["allow_drops"],
        "+reader=%s" % settings["reader"],
        "+seed=%s" % seed,
    ]
    return command


def verdict(returncode, log_text):
    summary = None
    for line in log_text.splitlines():
        match = SUMMARY.match(line.strip())
        if match:
            summary = match
    if summary is None:
        tail = [line for line in log_text.splitlines() if line.strip()][-1:] or ["empty log"]
        raise CaseFailure("no summary line, exit status %d, last line: %s" % (returncode, tail[0]))
    if summary.group(1) == "FAIL":
        raise CaseFailure(summary.group(2).strip())
    if returncode != 0:
        raise CaseFailure("exit status %d after a passing summary (an assertion or error "
                          "was reported, see the log)" % returncode)


def run(arguments):
    script = case_script(arguments.case)
    name = script.stem
    if arguments.file_list == FILE_LIST:
        check_checkers_listed()
    folder = pathlib.Path(arguments.out) if arguments.out else ROOT / "build" / "cases" / name
    folder = folder.resolve()
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "sim.log").unlink(missing_ok=True)
    prepare(script, folder, arguments.seed, arguments.timeout)
    settings = read_settings(folder)

    command = simulator_command(arguments.file_list, settings, folder)
    log = folder / "sim.log"
    start = time.monotonic()
    try:
        simulated = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, text=True,
                                   timeout=arguments.timeout)
    except subprocess.TimeoutExpired:
        raise CaseFailure("the simulator ran longer than %d s" % arguments.timeout)
    elapsed = time.monotonic() - start
    log.write_text("%s\n%s\nwall seconds %.1f\n"
                   % (shlex.join(command), simulated.stdout, elapsed))
    verdict(simulated.returncode, simulated.stdout)
    return name


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case", help="case name in dv/tests/cases, or a case script")
    parser.add_argument("--seed", type=int, help="seed handed to the case script")
    parser.add_argument("--out", help="case folder (default build/cases/<case>)")
    parser.add_argument("--file-list", default=FILE_LIST, help="simulator file list")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per step")
    arguments = parser.parse_args()
    name = pathlib.Path(arguments.case).stem
    try:
        run(arguments)
    except CaseFailure as failure:
        print("FAIL %s: %s" % (name, failure))
        return 1
    except subprocess.TimeoutExpired:
        print("FAIL %s: the case script ran longer than %d s" % (name, arguments.timeout))
        return 1
    print("PASS %s" % name)
    return 0


if __name__ == "__main__":
    sys.exit(main())
