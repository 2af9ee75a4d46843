#!/usr/bin/env python3
"""Runs every dv/formal/*/*.sby with sby in the build folder and prints one line per proof.

Exits non-zero unless every proof (every task of a file with tasks) ends in PASS. A missing
tool, an sby error, a time-out or an UNKNOWN status is a failure.
"""
import argparse
import concurrent.futures
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time


def cpu_count():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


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


def stop(proc):
    for pid in [proc.pid] + descendants(proc.pid):
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    proc.wait()


def run_file(sby, build, timeout, jobs):
    """Runs one .sby file and returns (proof, status, mode, depth) for each of its tasks.

    sby runs in the folder of the .sby file, so its file paths are relative to that folder,
    and its work folders go to the build folder.
    """
    name = os.path.splitext(os.path.basename(sby))[0]
    tasks = subprocess.run(["sby", "--dumpdefaults", sby], capture_output=True, text=True).stdout.split()
    proofs = [(f"{name}_{task}", task) for task in tasks] or [(name, None)]
    prefix = os.path.join(build, name)
    command = ["sby", "-f", "-j", str(jobs), "--prefix", prefix, sby] if tasks else ["sby", "-f", "-d", prefix, sby]
    log = open(prefix + ".log", "w")
    proc = subprocess.Popen(command, cwd=os.path.dirname(sby), stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
    try:
        proc.wait(timeout=timeout)
        ended = True
    except subprocess.TimeoutExpired:
        stop(proc)
        ended = False
    results = []
    for proof, task in proofs:
        config = subprocess.run(["sby", "--dumpcfg", sby] + ([task] if task else []),
                                capture_output=True, text=True).stdout
        status_file = os.path.join(build, proof, "status")
        status = open(status_file).read().split()[0] if os.path.exists(status_file) else "ERROR"
        if not ended:
            status = "TIMEOUT"
        results.append((proof, status, config_value(config, "mode"), config_value(config, "depth")))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--timeout", type=int, default=3600, help="wall-clock limit of one .sby file in seconds")
    parser.add_argument("--jobs", type=int, default=min(2, cpu_count()), help="tasks of one .sby file run at once")
    parser.add_argument("--files", type=int, default=0,
                        help=".sby files run at once (default: the cores divided by --jobs)")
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

    def timed(sby):
        start = time.monotonic()
        results = run_file(sby, build, args.timeout, args.jobs)
        return results, time.monotonic() - start

    failed = 0
    workers = args.files or max(1, cpu_count() // args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        for future in concurrent.futures.as_completed([pool.submit(timed, sby) for sby in files]):
            results, wall = future.result()
            for proof, status, mode, depth in results:
                print(f"{proof:24} {status:8} {mode:6} depth {depth:4} ({wall:.0f} s for its file)", flush=True)
                failed += status != "PASS"
    print(f"{failed} of the proofs did not pass" if failed else "every proof passed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
