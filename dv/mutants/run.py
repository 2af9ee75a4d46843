#!/usr/bin/env python3
"""Applies each mutant of dv/mutants/mutants.tsv to a copy of the tree and runs the test named in its row.

A mutant is killed when its test fails (a cycle watchdog counts); a build error or a wall-clock
time-out is no kill. Only units listed in dv/mutants/ci_units.txt run unless --all is given.
"""
import argparse
import os
import shutil
import subprocess
import sys
import threading

from apply import mutate

sys.path.insert(0, os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
from jobslots import Slots  # noqa: E402

TABLE = "dv/mutants/mutants.tsv"
CI_UNITS = "dv/mutants/ci_units.txt"
WAIVED = "dv/mutants/waived.txt"
EQUIVALENT = "dv/mutants/equivalent.txt"
TIMEOUT_S = 900


def cpu_count():
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


# Each build joins C++ into files for two compile jobs; the jobs come from the shared jobserver
BUILD_JOBS = 2


def test_command(test, build):
    """Returns the make command for a row's test and the binary that command builds."""
    kind, _, rest = test.partition(":")
    if kind == "unit":
        unit, _, seed = rest.partition(":")
        return (["make", "unit", f"UNIT={unit}", f"SEED={seed or 1}", f"BUILD={build}",
                 f"JOBS={BUILD_JOBS}"],
                os.path.join(build, "unit", unit, "Vtb_" + unit))
    if kind == "top":
        name, _, seed = rest.partition(":")
        return (["make", "test-one", f"TEST={name}", f"SEED={seed or 1}", f"BUILD={build}",
                 f"JOBS={BUILD_JOBS}"],
                os.path.join(build, "tb", "Vtb_top"))
    raise ValueError(f"unknown test {test}")


def run_one(row, root, slots):
    ident, unit, path, line, _, old, new, test = row
    copy = os.path.join(root, ident)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "syn", "Makefile"):
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(copy, item))
        else:
            shutil.copy(item, copy)
    target = os.path.join(copy, path)
    lines = open(target).read().split("\n")
    if not mutate(lines, line, old, new):
        return ident, "line gone", test
    open(target, "w").write("\n".join(lines))
    if test == "-":
        return ident, "no test", test
    command, binary = test_command(test, "build/mut")
    try:
        proc = subprocess.run(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              text=True, errors="replace", timeout=TIMEOUT_S, pass_fds=slots.pass_fds)
    except subprocess.TimeoutExpired:
        return ident, "time-out (no kill)", test
    open(os.path.join(copy, "run.log"), "w").write(proc.stdout)
    # A mutant whose testbench did not build is no kill; the copy starts without a build folder
    if not os.path.exists(os.path.join(copy, binary)):
        return ident, "build error (no kill)", test
    if proc.returncode != 0:
        return ident, "killed", test
    return ident, "survived", test


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--all", action="store_true")
    parser.add_argument("--ids", default="", help="run only these mutant ids")
    parser.add_argument("--jobs", type=int, default=cpu_count(), help="slots shared by the builds and runs")
    args = parser.parse_args()

    rows = [l.rstrip("\n").split("\t") for l in open(TABLE).readlines()[1:] if l.strip()]
    units = set(open(CI_UNITS).read().split()) if os.path.exists(CI_UNITS) else set()
    waived = set(l.split()[0] for l in open(WAIVED) if l.strip() and not l.startswith("#")) \
        if os.path.exists(WAIVED) else set()
    equivalent = {}
    if os.path.exists(EQUIVALENT):
        for text in open(EQUIVALENT):
            if text.strip() and not text.startswith("#"):
                ident = text.split()[0]
                proof = next((w.rstrip(":,;") for w in text.split() if w.startswith("dv/formal/")), None)
                equivalent[ident] = f"{'equivalent (formal)':22} make formal, {proof}" if proof \
                    else f"{'equivalent (eqy)':22} dv/mutants/eqy.py {ident}"
    for ident in sorted(equivalent):
        print(f"{ident:5} {equivalent[ident]}")
    chosen = [r for r in rows if (args.all or r[1] in units) and r[0] not in equivalent]
    if args.ids:
        chosen = [r for r in chosen if r[0] in args.ids.split(",")]
    root = os.path.abspath(args.build)
    os.makedirs(root, exist_ok=True)

    # Every mutant's make joins one jobserver of --jobs slots, so the builds and runs of several
    # mutants keep every core busy without holding more slots than there are
    slots = Slots(args.jobs)
    results = []
    output = threading.Lock()

    def work(row, slot):
        try:
            ident, status, test = run_one(row, root, slots)
        except Exception as error:
            ident, status, test = row[0], f"error ({error})", row[7]
        finally:
            slots.give(slot)
        with output:
            results.append((ident, status))
            print(f"{ident:5} {status:22} {test}", flush=True)

    threads = []
    for row in chosen:
        slot = slots.take()
        threads.append(threading.Thread(target=work, args=(row, slot)))
        threads[-1].start()
    for thread in threads:
        thread.join()
    bad = [i for i, s in results if s != "killed" and i not in waived]
    killed = sum(1 for _, s in results if s == "killed") + len(equivalent)
    print(f"{killed} passed, {len(bad)} failed")
    sys.exit(1 if bad or not (results or equivalent) else 0)


if __name__ == "__main__":
    main()
