#!/usr/bin/env python3
"""Runs the unit testbenches, the field checks and the top-level regression list."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

PASS_RE = re.compile(r"^(PASS|TEST \S+ SEED \d+ PASSED)")
FAIL_RE = re.compile(r"^(FAIL|TEST \S+ SEED \d+ FAILED)")
METRIC_RE = re.compile(r"^METRIC (\S+) (\S+)(?: (.*))?$")
TIMEOUT_S = 600


def run(name, cmd, log_dir):
    log_path = os.path.join(log_dir, re.sub(r"[^\w.-]", "_", name) + ".log")
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=TIMEOUT_S, text=True, errors="replace")
        out, code = proc.stdout, proc.returncode
    except subprocess.TimeoutExpired as exc:
        out, code = (exc.stdout or b"").decode(errors="replace") + "\nwall-clock time-out", -1
    with open(log_path, "w") as log:
        log.write(out)
    lines = out.splitlines()
    passed = code == 0 and any(PASS_RE.match(l) for l in lines) and not any(FAIL_RE.match(l) for l in lines)
    reason = next((l for l in lines if FAIL_RE.match(l)), None) or (lines[-1] if lines else "no output")
    metrics = [m.groups() for m in (METRIC_RE.match(l) for l in lines) if m]
    return name, passed, reason, metrics, log_path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bin", required=True)
    parser.add_argument("--dense-bin", default="", help="the testbench built with the dense format set")
    parser.add_argument("--list", required=True)
    parser.add_argument("--seq-bin", default="", help="the testbench built with the sequenced format set")
    parser.add_argument("--seq-list", default="", help="tests run only on the sequenced build")
    parser.add_argument("--units", default="")
    parser.add_argument("--build", default="build")
    parser.add_argument("--known", default="dv/tests/known_issues.list")
    parser.add_argument("--coverage", default="",
                        help="folder for the coverage data of the unit and default top-level runs")
    args = parser.parse_args()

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

    log_dir = os.path.join(args.build, "logs")
    os.makedirs(log_dir, exist_ok=True)

    known = set()
    if os.path.exists(args.known):
        for line in open(args.known):
            # name, seed, optionally "dense" or "seq" for that build only, then the reason
            fields = line.split("#")[0].split()
            if fields:
                seed = fields[1] if len(fields) > 1 and fields[1].isdigit() else "*"
                if len(fields) > 2 and fields[2] in ("dense", "seq"):
                    builds = (fields[2],)
                else:
                    builds = ("", "dense", "seq")
                for build in builds:
                    known.add((fields[0], seed, build))

    def is_known(name):
        fields = name.split() + [""]
        return any((fields[0], seed, fields[2]) in known for seed in (fields[1], "*"))

    jobs = []
    for unit in args.units.split():
        binary = os.path.join(args.build, "unit", unit, "Vtb_" + unit)
        for seed in (1, 2):
            jobs.append((f"unit_{unit} {seed}", [binary, f"+SEED={seed}", f"+verilator+seed+{seed}",
                                                  "+verilator+rand+reset+2"]
                         + coverage_file(f"unit_{unit} {seed}")))
    for script in sorted(os.listdir("dv/py")) if os.path.isdir("dv/py") else []:
        if script.startswith("check_") and script.endswith(".py"):
            jobs.append((f"py_{script[:-3]} 0", [sys.executable, os.path.join("dv/py", script)]))
    # Every line of the main list runs on the default and the dense build, and
    # the lines of the sequenced list on the sequenced build only
    lists = [(args.list, (("", args.bin), (" dense", args.dense_bin)))]
    if args.seq_bin or args.seq_list:
        if not (args.seq_bin and args.seq_list):
            sys.exit("--seq-bin and --seq-list go together")
        lists.append((args.seq_list, ((" seq", args.seq_bin),)))
    for list_path, builds in lists:
        for line in open(list_path):
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if len(fields) != 2 or not fields[1].isdigit():
                sys.exit(f"{list_path}: cannot parse line: {line.strip()}")
            test, seed = fields
            for label, binary in builds:
                if binary:
                    jobs.append((f"{test} {seed}{label}", [binary, f"+TEST={test}", f"+SEED={seed}",
                                                           f"+verilator+seed+{seed}",
                                                           "+verilator+rand+reset+2"]
                                 + ([] if label else coverage_file(f"{test} {seed}"))))

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        for result in pool.map(lambda job: run(job[0], job[1], log_dir), jobs):
            results.append(result)
            name, passed, reason, metrics, _ = result
            tag = "PASS" if passed else ("KNOWN" if is_known(name) else "FAIL")
            print(f"{tag:6} {name}" + ("" if passed else f"  ({reason.strip()[:160]})"), flush=True)
            for metric in metrics:
                print(f"       METRIC {' '.join(x for x in metric if x)}")

    failed = [r for r in results if not r[1] and not is_known(r[0])]
    known_failed = [r for r in results if not r[1] and is_known(r[0])]
    passed = [r for r in results if r[1]]
    if known_failed:
        print(f"{len(known_failed)} known issues failed as listed in {args.known}")
    print(f"{len(passed)} passed, {len(failed)} failed")
    sys.exit(1 if failed or not results else 0)


if __name__ == "__main__":
    main()
