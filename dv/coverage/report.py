#!/usr/bin/env python3
"""Merges the coverage data of the test runs and checks it against the targets."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

UNITS = ("ports", "vc", "fmt", "prs", "itg", "rty", "lan", "common", "top")
POINT_RE = re.compile(r"^C '(.*)' (\d+)$")
EXCLUDE_RE = re.compile(r"^(rtl/\S+):(\d+)(?:-(\d+))? (line|branch|all) +(\S.*)$")


def fail(message):
    print(f"COVERAGE FAILED: {message}")
    sys.exit(1)


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def read_points(path):
    """Returns the points of a data file, each a dict of its keys and a count."""
    points = []
    with open(path, errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("# SystemC::Coverage"):
                continue
            match = POINT_RE.match(line)
            if not match:
                fail(f"{path}:{number}: cannot parse: {line[:120]!r}")
            keys = {}
            for field in match.group(1).split("\x01"):
                if field:
                    name, _, value = field.partition("\x02")
                    keys[name] = value
            if "t" not in keys or "f" not in keys:
                fail(f"{path}:{number}: point without type or file: {line[:120]!r}")
            points.append((keys, int(match.group(2))))
    return points


def read_exclusions(path):
    rules = []
    for number, line in enumerate(open(path), 1):
        text = line.strip()
        if not text or text.startswith("#"):
            continue
        match = EXCLUDE_RE.match(text)
        if not match:
            fail(f"{path}:{number}: cannot parse exclusion (file:line[-line] line|branch|all reason)")
        first = int(match.group(2))
        rules.append({"file": match.group(1), "first": first, "last": int(match.group(3) or first),
                      "type": match.group(4), "reason": match.group(5), "used": 0, "hit": [],
                      "where": f"{path}:{number}"})
    return rules


def read_cover_list(path):
    names = []
    for number, line in enumerate(open(path), 1):
        fields = line.split("#")[0].split()
        if fields:
            names.append(fields[0])
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder of .dat files, one per run")
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--cover-list", required=True)
    parser.add_argument("--target", type=float, required=True)
    args = parser.parse_args()

    runs = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    if not runs:
        fail(f"no coverage data in {args.data}")
    os.makedirs(args.out, exist_ok=True)
    merged = os.path.join(args.out, "merged.dat")
    annotate = os.path.join(args.out, "annotate")
    try:
        subprocess.run(["verilator_coverage", "--write", merged] + runs, check=True)
        subprocess.run(["verilator_coverage", "--annotate", annotate, "--annotate-min", "1", merged],
                       check=True, stdout=subprocess.DEVNULL)
    except (OSError, subprocess.CalledProcessError) as error:
        fail(f"verilator_coverage: {error}")

    rules = read_exclusions(args.exclusions)
    expected = read_cover_list(args.cover_list)

    # Code points of rtl/, joined over instances and testbenches
    code = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for keys, count in read_points(merged):
        kind = keys["t"]
        if kind in ("line", "branch") and keys["f"].startswith("rtl/"):
            code[(keys["f"], int(keys.get("l", 0)), keys.get("n", ""), kind, keys.get("o", ""))] += count
        elif kind == "user":
            # Verilator names each parameter set of a module apart (name__Lxx),
            # and its covers count as one
            module = keys.get("page", "").split("/")[-1].split("__")[0]
            covers[f"{module}.{keys.get('o', '')}"] += count
        elif kind == "covergroup":
            covers[keys.get("h", "")] += count

    figures = {unit: {"line": [0, 0], "branch": [0, 0]} for unit in UNITS}
    missed = []
    excluded = 0
    for (path, line, column, kind, comment), count in sorted(code.items()):
        rule = next((r for r in rules if r["file"] == path and r["first"] <= line <= r["last"]
                     and r["type"] in (kind, "all")), None)
        if rule:
            rule["used"] += 1
            excluded += 1
            # An exclusion claims the point cannot be reached, so a hit disproves it
            if count:
                rule["hit"].append(f"{path}:{line}:{column} {kind}")
            continue
        unit = unit_of(path)
        if unit not in figures:
            fail(f"{path} is in no unit folder")
        figures[unit][kind][1] += 1
        if count:
            figures[unit][kind][0] += 1
        else:
            missed.append(f"{path}:{line}:{column} {kind} {comment}")

    problems = []
    lines = [f"Coverage of {len(runs)} runs in {args.data}", "",
             "Line and branch coverage of rtl/ (points hit / points)", "",
             f"{'unit':8} {'lines':>22} {'branches':>22}"]
    total = {"line": [0, 0], "branch": [0, 0]}
    for unit in UNITS:
        row = f"{unit:8}"
        for kind in ("line", "branch"):
            hit, points = figures[unit][kind]
            total[kind][0] += hit
            total[kind][1] += points
            if points == 0:
                # ura_top.sv holds only connections and continuous assignments
                if kind == "line" and unit != "top":
                    problems.append(f"no {kind} points for unit {unit}")
                row += f" {'no points':>22}"
                continue
            percent = 100.0 * hit / points
            row += f" {percent:7.2f}% ({hit:5}/{points:5})"
            if percent < args.target:
                problems.append(f"{unit} {kind}s {percent:.2f}% below {args.target:.0f}%")
        lines.append(row)
    row = f"{'total':8}"
    for kind in ("line", "branch"):
        hit, points = total[kind]
        percent = 100.0 * hit / points if points else 0.0
        row += f" {percent:7.2f}% ({hit:5}/{points:5})"
        if percent < args.target:
            problems.append(f"total {kind}s {percent:.2f}% below {args.target:.0f}%")
    lines.append(row)

    lines += ["", f"Exclusions: {excluded} points by {len(rules)} entries of {args.exclusions}"]
    for rule in rules:
        lines.append(f"  {rule['file']}:{rule['first']}-{rule['last']} {rule['type']}: "
                     f"{rule['used']} points, {rule['reason']}")
        if rule["used"] == 0:
            problems.append(f"exclusion {rule['where']} matches no point")
        for point in rule["hit"]:
            problems.append(f"exclusion {rule['where']} takes out {point}, which was hit")

    lines += ["", "Cover points (bins hit / bins)"]
    for name in expected:
        bins = {key: count for key, count in covers.items() if key == name or key.startswith(name + ".")}
        hit = sum(1 for count in bins.values() if count)
        lines.append(f"  {name:48} {hit:4}/{len(bins):<4}")
        if not bins:
            problems.append(f"cover point {name} has no data")
        for key, count in sorted(bins.items()):
            if not count:
                lines.append(f"    never hit: {key}")
                problems.append(f"cover point {key} never hit")
    listed = [key for key in covers if not any(key == n or key.startswith(n + ".") for n in expected)]
    for key in sorted(listed):
        problems.append(f"cover point {key} is not in {args.cover_list}")

    with open(os.path.join(args.out, "missed.txt"), "w") as out:
        out.write("\n".join(missed) + "\n")
    lines += ["", f"Points never hit: {len(missed)}, listed in {os.path.join(args.out, 'missed.txt')}"]
    report = "\n".join(lines)
    with open(os.path.join(args.out, "report.txt"), "w") as out:
        out.write(report + "\n")
    print(report)
    if problems:
        for problem in problems:
            print(f"  {problem}")
        fail(f"{len(problems)} problems")
    print("COVERAGE PASSED")


if __name__ == "__main__":
    main()
