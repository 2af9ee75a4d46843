#!/usr/bin/env python3
"""Writes a copy of a source file with one mutant of dv/mutants/mutants.tsv applied."""
import argparse
import re
import sys


def mutate(lines, line, old, new):
    """Replaces the line holding the old text nearest to the given line number.

    Edits above a mutant's line move it, so the nearest match is taken. Returns False
    when no line holds the old text.
    """
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return False
    index = min(matches, key=lambda i: abs(i - (int(line) - 1)))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    return True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ident")
    parser.add_argument("table")
    parser.add_argument("source")
    parser.add_argument("output")
    parser.add_argument("--rename", help="new name of the first module in the file")
    args = parser.parse_args()

    row = next((r.rstrip("\n").split("\t") for r in open(args.table) if r.startswith(args.ident + "\t")), None)
    if row is None:
        sys.exit(f"{args.ident}: no such mutant")
    _, _, _, line, _, old, new, _ = row
    lines = open(args.source).read().split("\n")
    if not mutate(lines, line, old, new):
        sys.exit(f"{args.ident}: {args.source} no longer holds the mutated text")
    text = "\n".join(lines)
    if args.rename:
        text = re.sub(r"^module\s+\w+", f"module {args.rename}", text, count=1, flags=re.M)
    open(args.output, "w").write(text)


if __name__ == "__main__":
    main()
