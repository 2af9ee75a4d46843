#!/usr/bin/env python3
"""Proves a surviving mutant equivalent to the original with eqy (SAT strategy, depth 1)."""
import argparse
import os
import re
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident")
    parser.add_argument("--build", default="build/eqy")
    args = parser.parse_args()

    row = next(r.rstrip("\n").split("\t") for r in open(TABLE) if r.startswith(args.ident + "\t"))
    _, unit, path, line, _, old, new, _ = row
    work = os.path.abspath(os.path.join(args.build, args.ident))
    os.makedirs(work, exist_ok=True)

    lines = open(path).read().split("\n")
    index = int(line) - 1
    if lines[index].strip() != old:
        sys.exit(f"{args.ident}: line {line} of {path} no longer holds the mutated text")
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    gold = os.path.join(work, "gold.sv")
    gate = os.path.join(work, "gate.sv")
    open(gold, "w").write("\n".join(lines))
    lines[index] = indent + new
    open(gate, "w").write("\n".join(lines))

    top = re.search(r"^module\s+(\w+)", open(path).read(), re.M).group(1)
    common = [l.strip() for l in open("rtl/common/common.f") if l.strip()]
    unit_files = [l.strip() for l in open(f"rtl/{unit}/{unit}.f") if l.strip() and l.strip() != path]
    sources = " ".join(os.path.abspath(f) for f in common + unit_files)
    script = ""
    for name, design in (("gold", gold), ("gate", gate)):
        script += f"[{name}]\nread_slang {sources} {design} --top {top}\nprep -top {top}\nmemory_map\n\n"
    script += "[strategy sat]\nuse sat\ndepth 1\n"
    config = os.path.join(work, args.ident + ".eqy")
    open(config, "w").write(script)
    result = subprocess.run(["eqy", "-f", config, "-d", os.path.join(work, "run")], cwd=work)
    print(f"{args.ident}: {'equivalent' if result.returncode == 0 else 'not proved equivalent'}")
    sys.exit(result.returncode)


if __name__ == "__main__":
    main()
