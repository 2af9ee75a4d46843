#!/usr/bin/env python3
"""Runs every task of every dv/formal/*/*.sby with sby in the build folder and prints one line per proof.

Each line gives the status, mode, depth, engine, wall time and CPU time of one task. Exits
non-zero unless every proof ends in PASS. A missing tool, an sby error or crash, a missing
status file, a time-out and an UNKNOWN status are failures.
"""
import argparse
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor


def config_value(text, key):
    match = re.search(rf"^\s*{key}\s+(\S+)", text, re.M)
    return match.group(1) if match else "-"


def descendants(pid):
    """Process ids below pid. sby starts its engines in sessions of their own."""
    children = {}
    for entry in filter(str.isdigit, os.listdir("/proc")):
        try:
            parent = int(open(f"/proc/{entry}/stat").read().rsplit(")", 1)[1].split()[1])
        except (ValueError, OSError, IndexError):
            continue
        children.setdefault(parent, []).append(int(entry))
    found, todo = [], [pid]
    while todo:
        for child in children.get(todo.pop(), []):
            found.append(child)
            todo.append(child)
    return found


def stop(proc, expired):
    expired.set()
    for pid in [proc.pid] + descendants(proc.pid):
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass


def run_task(sby, task, work, timeout):
    """Runs one task of one .sby file and returns (status, seconds, cpu seconds).

    Each task is its own sby process, so its CPU time is the usage of that process and
    of the solvers below it. The work folder is removed first, so a status file left by
    an earlier run is never read.
    """
    shutil.rmtree(work, ignore_errors=True)
    command = ["sby", "-f", "-d", work, sby] + ([task] if task else [])
    start = time.monotonic()
    with open(work + ".log", "w") as log:
        proc = subprocess.Popen(command, cwd=os.path.dirname(sby), stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        expired = threading.Event()
        timer = threading.Timer(timeout, stop, [proc, expired])
        timer.start()
        _, wait_status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
    proc.returncode = os.waitstatus_to_exitcode(wait_status)
    seconds = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    status_file = os.path.join(work, "status")
    words = open(status_file).read().split() if os.path.exists(status_file) else []
    status = words[0] if words else "ERROR"
    if expired.is_set():
        status = "TIMEOUT"
    elif status == "PASS" and proc.returncode != 0:
        status = "ERROR"
    return status, seconds, cpu


def proofs_of(sby):
    """(proof, task, mode, depth, engine) for each task of one .sby file."""
    name = os.path.splitext(os.path.basename(sby))[0]
    tasks = subprocess.run(["sby", "--dumpdefaults", sby], capture_output=True, text=True).stdout.split()
    found = []
    for task in tasks or [None]:
        config = subprocess.run(["sby", "--dumpcfg", sby] + ([task] if task else []),
                                capture_output=True, text=True).stdout
        engine = re.search(r"^\[engines\]\s*\n\s*(.+?)\s*$", config, re.M)
        found.append((f"{name}_{task}" if task else name, task, config_value(config, "mode"),
                      config_value(config, "depth"), engine.group(1) if engine else "-"))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one task in seconds")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)), help="tasks run at once")
    parser.add_argument("proofs", nargs="*", help="run only these proof folders")
    args = parser.parse_args()

    root = os.path.dirname(os.path.abspath(__file__))
    files = sorted(glob.glob(os.path.join(root, "*", "*.sby")))
    if args.proofs:
        files = [f for f in files if os.path.basename(os.path.dirname(f)) in args.proofs]
    missing = [tool for tool in ("sby", "yosys") if shutil.which(tool) is None]
    if missing:
        print("missing tool: " + " ".join(missing))
        sys.exit(1)
    if not files:
        print("no proofs found")
        sys.exit(1)

    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)
    proofs = [(sby,) + proof for sby in files for proof in proofs_of(sby)]
    start = time.monotonic()

    def run(entry):
        sby, proof, task, mode, depth, engine = entry
        status, seconds, cpu = run_task(sby, task, os.path.join(build, proof), args.timeout)
        print(f"{proof:24} {status:8} {mode:6} depth {depth:3} {engine:18} {seconds:7.0f} s {cpu:7.0f} s CPU",
              flush=True)
        return status, cpu

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(run, proofs))
    failed = sum(status != "PASS" for status, _ in results)
    cpu = sum(cpu for _, cpu in results)
    print(f"{len(results)} proofs in {time.monotonic() - start:.0f} s, {cpu:.0f} s CPU")
    print(f"{failed} of the proofs did not pass" if failed else "every proof passed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
