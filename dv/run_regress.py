#!/usr/bin/env python3
"""Builds the testbenches, then runs the unit testbenches, the field checks and the top-level test lists."""
import argparse
import heapq
import os
import re
import shlex
import signal
import subprocess
import sys
import threading
import time

from jobslots import Slots

PASS_RE = re.compile(r"^(PASS|TEST \S+ SEED \d+ PASSED)")
FAIL_RE = re.compile(r"^(FAIL|TEST \S+ SEED \d+ FAILED)")
METRIC_RE = re.compile(r"^METRIC (\S+) (\S+)(?: (.*))?$")
KNOWN_RE = re.compile(r'^(\S+)\s+(\d+|\*)(?:\s+(default|dense|seq))?\s+"((?:[^"\\]|\\.)+)"\s*(.*)$')
BUILDS = ("default", "dense", "seq")


def cpu_count():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


WALL_FACTOR = 4


def time_out_reason(wall_clock, timeout):
    if wall_clock:
        return f"wall-clock time-out after {WALL_FACTOR * timeout} s"
    return f"CPU time-out after {timeout} s"


def run(name, cmd, log_dir, timeout, pass_fds=(), build=False):
    """Runs one job with its output in its own log and returns its verdict, times and metrics.

    A run passes with a zero exit code, a PASS line and no FAIL line, a build with a zero exit code.
    A run's limit is CPU time, so that a loaded machine does not fail it; a wall-clock limit of four
    times as long still ends a run that sleeps.
    """
    log_path = os.path.join(log_dir, re.sub(r"[^\w.-]", "_", name) + ".log")
    start = time.monotonic()
    timed_out = False
    if timeout:
        cmd = ["prlimit", f"--cpu={timeout}:{timeout + 5}", "--"] + list(cmd)
    with open(log_path, "w") as log:
        try:
            proc = subprocess.Popen(cmd, stdout=log, stderr=subprocess.STDOUT, pass_fds=pass_fds)
        except OSError as error:
            log.write(f"cannot start: {error}\n")
            return name, False, f"cannot start: {error}", [], log_path, 0.0, 0.0
        # wait4 gives the CPU time of this child alone, which the thread pool cannot
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if timeout and time.monotonic() - start > WALL_FACTOR * timeout:
                proc.kill()
                pid, status, usage = os.wait4(proc.pid, 0)
                timed_out = True
                break
            time.sleep(0.05)
        proc.returncode = os.waitstatus_to_exitcode(status)
    wall = time.monotonic() - start
    cpu = usage.ru_utime + usage.ru_stime
    with open(log_path, errors="replace") as log:
        lines = [l.rstrip("\n") for l in log]
    code = proc.returncode
    cpu_out = bool(timeout) and code in (-signal.SIGXCPU, -signal.SIGKILL) and not timed_out
    if timed_out or cpu_out:
        with open(log_path, "a") as log:
            log.write(f"\n{time_out_reason(timed_out, timeout)}\n")
    passed = (not timed_out and not cpu_out and code == 0
              and (build or (any(PASS_RE.match(l) for l in lines) and not any(FAIL_RE.match(l) for l in lines))))
    # The failure line that a known issue's signature is matched against
    if timed_out or cpu_out:
        reason = time_out_reason(timed_out, timeout)
    else:
        reason = next((l for l in lines if FAIL_RE.match(l)), None)
        if reason is None:
            last = next((l for l in reversed(lines) if l.strip()), "no output")
            reason = f"{last} (exit {code})" if code != 0 or build else f"no PASS line: {last}"
    metrics = [m.groups() for m in (METRIC_RE.match(l) for l in lines) if m]
    return name, passed, reason.strip(), metrics, log_path, wall, cpu


def read_known(path):
    """Returns the known issues as a dict of (test, seed, build) to a list of compiled signatures."""
    known = {}
    if not os.path.exists(path):
        return known
    for number, line in enumerate(open(path), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = KNOWN_RE.match(text)
        if not match:
            sys.exit(f"{path}:{number}: cannot parse (name seed [default|dense|seq] \"signature\" reason): {text[:100]}")
        test, seed, build, signature, _ = match.groups()
        try:
            pattern = re.compile(signature)
        except re.error as error:
            sys.exit(f"{path}:{number}: bad signature {signature!r}: {error}")
        for one in (build,) if build else BUILDS:
            known.setdefault((test, seed, one), []).append(pattern)
    return known


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bin", default="", help="the testbench built with the default format set")
    parser.add_argument("--list", default="", help="tests run on the default build")
    parser.add_argument("--dense-bin", default="", help="the testbench built with the dense format set")
    parser.add_argument("--dense-list", default="", help="tests run on the dense build (default: --list)")
    parser.add_argument("--seq-bin", default="", help="the testbench built with the sequenced format set")
    parser.add_argument("--seq-list", default="", help="tests run on the sequenced build")
    parser.add_argument("--one-seed", action="store_true",
                        help="run each test of a list once, on the first seed listed for it")
    parser.add_argument("--units", default="")
    parser.add_argument("--unit-bin-dir", default="", help="folder of the unit testbenches (default: BUILD/unit)")
    parser.add_argument("--unit-seeds", default="1 2")
    parser.add_argument("--no-field-checks", action="store_true", help="leave out dv/py/check_*.py")
    parser.add_argument("--build", default="build")
    parser.add_argument("--logs", default="", help="log folder (default: BUILD/logs)")
    parser.add_argument("--known", default="dv/tests/known_issues.list")
    parser.add_argument("--coverage", default="",
                        help="folder for the coverage data, one file per run of an instrumented testbench")
    parser.add_argument("--jobs", type=int, default=cpu_count())
    parser.add_argument("--timeout", type=int, default=600, help="CPU-time limit of one run in seconds")
    parser.add_argument("--make", default="",
                        help="make command that builds each testbench, given the binary as its target")
    parser.add_argument("--unit-target", default="unit-build-{}",
                        help="make target of a unit testbench, {} standing for the unit")
    args = parser.parse_args()

    known = read_known(args.known)

    # Every run writes its own coverage file, and a whole run starts afresh
    if args.coverage:
        os.makedirs(args.coverage, exist_ok=True)
        for name in os.listdir(args.coverage):
            if name.endswith(".dat"):
                os.remove(os.path.join(args.coverage, name))

    def coverage_file(name):
        if not args.coverage:
            return []
        return ["+verilator+coverage+file+" + os.path.join(args.coverage, name.replace(" ", "_") + ".dat")]

    log_dir = args.logs or os.path.join(args.build, "logs")
    os.makedirs(log_dir, exist_ok=True)

    # Each testbench is built from here when --make is given, and its runs start as soon as it is
    # built
    builds = {}

    def needs(binary, target):
        if args.make and binary not in builds:
            builds[binary] = (f"build {os.path.relpath(binary, args.build)}",
                              shlex.split(args.make) + [target])
        return binary

    jobs = []
    lists = []
    if args.bin:
        lists.append((args.list, "", args.bin))
    if args.dense_bin:
        lists.append((args.dense_list or args.list, " dense", args.dense_bin))
    if args.seq_bin or args.seq_list:
        if not (args.seq_bin and args.seq_list):
            sys.exit("--seq-bin and --seq-list go together")
        lists.append((args.seq_list, " seq", args.seq_bin))
    for list_path, label, binary in lists:
        if not list_path:
            sys.exit(f"no test list for the{label or ' default'} build")
        needs(binary, binary)
        seen = set()
        for line in open(list_path):
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if len(fields) != 2 or not fields[1].isdigit():
                sys.exit(f"{list_path}: cannot parse line: {line.strip()}")
            test, seed = fields
            if args.one_seed and test in seen:
                continue
            seen.add(test)
            jobs.append((f"{test} {seed}{label}", [binary, f"+TEST={test}", f"+SEED={seed}",
                                                   f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
                         + coverage_file(f"{test} {seed}{label}"), binary))
    unit_dir = args.unit_bin_dir or os.path.join(args.build, "unit")
    for unit in args.units.split():
        binary = needs(os.path.join(unit_dir, unit, "Vtb_" + unit), args.unit_target.format(unit))
        for seed in args.unit_seeds.split():
            jobs.append((f"unit_{unit} {seed}", [binary, f"+SEED={seed}", f"+verilator+seed+{seed}",
                                                  "+verilator+rand+reset+2"]
                         + coverage_file(f"unit_{unit} {seed}"), binary))
    if not args.no_field_checks and os.path.isdir("dv/py"):
        for script in sorted(os.listdir("dv/py")):
            if script.startswith("check_") and script.endswith(".py"):
                jobs.append((f"py_{script[:-3]} 0", [sys.executable, os.path.join("dv/py", script)], None))
    if not jobs:
        sys.exit("nothing to run")

    def signatures(name):
        test, seed, *rest = name.split()
        build = rest[0] if rest else "default"
        return known.get((test, seed, build), []) + known.get((test, "*", build), [])

    slots = Slots(args.jobs)
    print(f"{len(builds)} builds and {len(jobs)} runs in {slots.source}, "
          f"CPU-time limit {args.timeout} s a run", flush=True)

    # Builds first, in the order of the lists, then the runs in list order
    ready = []
    waiting = {}
    for rank, (binary, (name, command)) in enumerate(builds.items()):
        heapq.heappush(ready, ((0, rank), (name, command, binary, True)))
    for rank, (name, command, binary) in enumerate(jobs):
        entry = ((1, rank), (name, command, None, False))
        if binary in builds:
            waiting.setdefault(binary, []).append(entry)
        else:
            heapq.heappush(ready, entry)
    left = len(builds) + len(jobs)
    results = []
    build_results = []
    state = threading.Condition()
    output = threading.Lock()

    def report(name, tag, reason, wall, metrics=()):
        note = f"  ({reason[:160]})" if tag in ("FAIL", "KNOWN") else ""
        if tag == "FAIL" and signatures(name) and not name.startswith("build "):
            note += "  listed in the known issues with another failure"
        with output:
            print(f"{tag:6} {name}  {wall:.1f} s{note}", flush=True)
            for metric in metrics:
                print(f"       METRIC {' '.join(x for x in metric if x)}", flush=True)

    def work(job, slot):
        nonlocal left
        name, command, binary, is_build = job
        log_path = ""
        try:
            name, passed, reason, metrics, log_path, wall, cpu = run(
                name, command, log_dir, 0 if is_build else args.timeout,
                slots.pass_fds if is_build else (), is_build)
        except Exception as error:
            passed, reason, metrics, wall, cpu = False, f"cannot run: {error}", [], 0.0, 0.0
        finally:
            slots.give(slot)
        if is_build:
            report(name, "BUILT" if passed else "FAIL", f"{reason}, log {log_path}", wall)
            with state:
                build_results.append((name, passed, wall, cpu))
                for entry in waiting.pop(binary, []):
                    if passed:
                        heapq.heappush(ready, entry)
                    else:
                        failed = entry[1][0]
                        results.append((failed, "FAIL", f"not run, {name} failed", 0.0, 0.0))
                        report(failed, "FAIL", f"not run, {name} failed", 0.0)
                        left -= 1
                left -= 1
                state.notify_all()
            return
        listed = signatures(name)
        if passed:
            tag = "FIXED" if listed else "PASS"
        elif any(p.search(reason) for p in listed):
            tag = "KNOWN"
        else:
            tag = "FAIL"
        report(name, tag, reason, wall, metrics)
        with state:
            results.append((name, tag, reason, wall, cpu))
            left -= 1
            state.notify_all()

    # Only this loop takes jobs off the ready heap, so one is there once a slot is won
    while True:
        with state:
            while not ready and left:
                state.wait()
            if not left:
                break
        slot = slots.take()
        with state:
            job = heapq.heappop(ready)[1]
        threading.Thread(target=work, args=(job, slot), daemon=True).start()

    if build_results:
        print("builds (wall and CPU seconds):")
        for name, _, wall, cpu in build_results:
            print(f"  {name:40} {wall:8.1f} {cpu:8.1f}")
    print("slowest runs (wall and CPU seconds, share of the CPU-time limit):")
    for name, _, _, wall, cpu in sorted(results, key=lambda r: -r[4])[:10]:
        print(f"  {name:40} {wall:8.1f} {cpu:8.1f}  {100 * cpu / args.timeout:5.1f}%")
    print(f"CPU time of all runs {sum(r[4] for r in results):.0f} s"
          + (f", of all builds {sum(b[3] for b in build_results):.0f} s" if build_results else ""))

    counts = {tag: sum(1 for r in results if r[1] == tag) for tag in ("PASS", "KNOWN", "FIXED", "FAIL")}
    if counts["KNOWN"]:
        print(f"{counts['KNOWN']} known issues failed as listed in {args.known}")
    if counts["FIXED"]:
        print(f"{counts['FIXED']} listed in {args.known} now pass and can leave the list: "
              + ", ".join(r[0] for r in results if r[1] == "FIXED"))
    broken = sum(1 for b in build_results if not b[1])
    print(f"{counts['PASS'] + counts['FIXED']} passed, {counts['FAIL']} failed"
          + (f", {broken} builds failed" if broken else ""))
    sys.exit(1 if counts["FAIL"] or broken else 0)


if __name__ == "__main__":
    main()
