#!/usr/bin/env python3
"""Draws mutant lines with shuf and picks each one's fault from a fixed operator list.

New rows are appended to dv/mutants/mutants.tsv; existing rows are never changed.
These are deliberate test bugs, applied only to copies of the design.
"""
import argparse
import os
import re
import subprocess

TABLE = "dv/mutants/mutants.tsv"
HEADER = "id\tunit\tfile\tline\tkind\told\tnew\ttest\n"
SHARE = {"ports": 5, "vc": 4, "fmt": 5, "prs": 4, "itg": 4, "rty": 4, "lan": 4}

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"<=", "<"),
    (r"(?<=\w) \+ (?=[\w(\d'])", " - "),
    (r"(?<=\w) - (?=[\w(\d'])", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<=[\s(])!(?=[\w(])", ""),
    (r"(?<=[\s(])~(?=[\w(])", ""),
    (r"(?<=\w) & (?=[\w(])", " | "),
    (r"(?<=\w) \| (?=[\w(])", " & "),
    (r"(?<=\w) \^ (?=[\w(])", " & "),
]

CONTROL_WORDS = re.compile(r"\b(if|case|valid|ready|state|take|credit|ptr|count|seq|full|empty|grant|"
                           r"lock|down|active|enable|en|last|ack|nak|due|room)\w*", re.I)
SKIP = re.compile(r"(rst_n|begin\s*:|^\s*(//|import|module|endmodule|input|output|parameter|localparam|typedef|logic\b|"
                  r"assert|assume|cover|\$|`|function|endfunction|task|endtask|package|endpackage))")


def candidates(unit):
    rows = []
    listed = [l.strip() for l in open(os.path.join("rtl", unit, unit + ".f")) if l.strip()]
    for path in listed:
        if not path.endswith(".sv") or path.endswith("_pkg.sv"):
            continue
        for number, text in enumerate(open(path), 1):
            code = text.split("//")[0]
            if SKIP.search(code) or not code.strip():
                continue
            if mutate(text.rstrip("\n")) is not None:
                rows.append((path, number, text.rstrip("\n")))
    return rows


def shuffled(items, seed):
    text = "\n".join(f"{path}:{number}" for path, number, _ in items) + "\n"
    source = f"<(yes uranophane-{seed})"
    out = subprocess.run(["bash", "-c", f"shuf --random-source={source}"], input=text,
                         stdout=subprocess.PIPE, text=True, check=True).stdout.split()
    lookup = {f"{path}:{number}": (path, number, code) for path, number, code in items}
    return [lookup[key] for key in out]


def in_parens(text, index):
    return text[:index].count("(") > text[:index].count(")")


def mutate(code):
    body, sep, comment = code.partition("//")
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, body):
            # A less-or-equal is a comparison only inside parentheses; elsewhere it is an assignment
            if pattern == "<=" and not in_parens(body, match.start()):
                continue
            return body[:match.start()] + replacement + body[match.end():] + sep + comment
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", default=" ".join(SHARE))
    parser.add_argument("--seed", default="1")
    parser.add_argument("--count", default="", help="rows per unit for a later draw, as unit=n,unit=n")
    args = parser.parse_args()
    counts = dict(SHARE)
    for item in filter(None, args.count.split(",")):
        unit, _, number = item.partition("=")
        counts[unit] = int(number)

    existing = open(TABLE).read().splitlines()[1:] if os.path.exists(TABLE) else []
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing}
    # Rows that left the table keep their ids, so numbering goes on from the highest
    next_id = max((int(row.split("\t")[0][1:]) for row in existing), default=0) + 1
    new_rows = []
    for unit in args.units.split():
        want = counts[unit]
        pool = shuffled(candidates(unit), f"{args.seed}-{unit}")
        control = [c for c in pool if CONTROL_WORDS.search(c[2].split("//")[0])]
        data = [c for c in pool if c not in control]
        picks, want_control = [], (want + 1) // 2
        for group, count in ((control, want_control), (data, want - want_control)):
            for path, number, code in group:
                if len([p for p in picks if p[3] == ("control" if group is control else "data")]) >= count:
                    break
                if (path, str(number)) in taken:
                    continue
                new = mutate(code)
                if new is not None and new != code:
                    picks.append((path, number, code, "control" if group is control else "data", new))
        while len(picks) < want and pool:
            path, number, code = pool.pop()
            new = mutate(code)
            if new and (path, str(number)) not in taken and all(p[:2] != (path, number) for p in picks):
                picks.append((path, number, code, "data", new))
        for path, number, code, kind, new in picks:
            new_rows.append(f"M{next_id:02d}\t{unit}\t{path}\t{number}\t{kind}\t{code.strip()}\t{new.strip()}\t-")
            next_id += 1

    with open(TABLE, "w") as table:
        table.write(HEADER)
        for row in existing + new_rows:
            table.write(row + "\n")
    print(f"{len(new_rows)} rows added to {TABLE}")


if __name__ == "__main__":
    main()
