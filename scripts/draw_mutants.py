#!/usr/bin/env python3
"""Draw mutant lines with shuf and pick each fault from a fixed operator list.

Usage: draw_mutants.py [--match REGEX] UNIT TEST COUNT SEED FILE...
Rows are appended to dv/mutants/mutants.tsv; earlier rows are never changed.
With --match, only lines whose code matches REGEX (case-insensitive) are drawn.
"""
import re
import subprocess
import sys
from pathlib import Path

# Fixed operator list, tried in order on the drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" >= ", " > "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" + ", " - "),
    (" - ", " + "),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    ("!", ""),
    ("~", ""),
]
CONTROL = re.compile(
    r"valid|ready|state|busy|start|done|last|first|enable|_en\b|grant|accept|commit|stop|pending|idle"
)
SKIP = re.compile(
    r"^\s*(import|module|endmodule|parameter|localparam|input|output|typedef|assert|assume|cover|`|$)"
)
TABLE = Path("dv/mutants/mutants.tsv")


def candidates(files, match=None):
    rows = []
    for path in files:
        for number, text in enumerate(Path(path).read_text().splitlines(), 1):
            code = text.split("//")[0]
            if SKIP.match(code) or "\t" in text:
                continue
            if match and not match.search(code):
                continue
            for old, new in OPERATORS:
                if old in code:
                    kind = "control" if CONTROL.search(code) else "data"
                    mutated = code.replace(old, new, 1) + text[len(code):]
                    rows.append((path, number, kind, text, mutated))
                    break
    return rows


def main():
    args = sys.argv[1:]
    match = None
    if args and args[0] == "--match":
        match = re.compile(args[1], re.I)
        args = args[2:]
    unit, test, count, seed = args[0], args[1], int(args[2]), args[3]
    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    drawn = {(r.split("\t")[3], int(r.split("\t")[4])) for r in existing if r and not r.startswith("#")}
    pool = [row for row in candidates(args[4:], match) if (row[0], row[1]) not in drawn]
    listing = "\n".join(str(i) for i in range(len(pool))) + "\n"
    order = subprocess.run(
        ["bash", "-c", f"shuf --random-source=<(yes {seed})"],
        input=listing, capture_output=True, text=True, check=True,
    ).stdout.split()

    control_quota = count // 2
    picked = []
    for kind, quota in (("control", control_quota), ("data", count - control_quota)):
        picked += [pool[int(i)] for i in order if pool[int(i)][2] == kind][:quota]
    for i in order:
        if len(picked) >= count:
            break
        if pool[int(i)] not in picked:
            picked.append(pool[int(i)])

    next_id = 1 + sum(1 for r in existing if r and not r.startswith("#"))
    with TABLE.open("a") as out:
        if not existing:
            out.write("# Deliberate test bugs. Each row is applied to a copy of the tree, never to the product.\n")
            out.write("# id\tunit\tkind\tfile\tline\ttest\told text\tnew text\n")
        for path, number, kind, text, mutated in picked:
            out.write(f"M{next_id:02d}\t{unit}\t{kind}\t{path}\t{number}\t{test}\t{text.strip()}\t{mutated.strip()}\n")
            next_id += 1


if __name__ == "__main__":
    main()
