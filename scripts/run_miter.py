#!/usr/bin/env python3
"""Prove a mutant equivalent to the product with its miter in formal/equiv.

Usage: run_miter.py ID GATE_TREE [WORK]
"""
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
PROOFS = ROOT / "formal" / "equiv"
PROOF_LIMIT = 1800
DECLARATION = re.compile(r"^\s*(?:module|package)\s+(\w+)", re.M)


def rename_gate(tree, target):
    # Every module and package of the mutant gets the suffix _gate, so both
    # sides of the miter can be read into one design
    sources = sorted((tree / "rtl").glob("*.sv"))
    names = set()
    for source in sources:
        names.update(DECLARATION.findall(source.read_text()))
    pattern = re.compile(r"\b(" + "|".join(sorted(names, key=len, reverse=True)) + r")\b")
    for folder in ("rtl", "formal/equiv"):
        (target / folder).mkdir(parents=True, exist_ok=True)
        for source in sorted((tree / folder).glob("*.sv")):
            text = pattern.sub(lambda match: match.group(1) + "_gate", source.read_text())
            (target / folder / source.name).write_text(text)


def prove(ident, tree, work):
    script = PROOFS / f"{ident}.sby"
    if not script.exists():
        return False, f"no miter {script.relative_to(ROOT)}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    (work / "gold").symlink_to(ROOT)
    rename_gate(Path(tree).resolve(), work / "gate")
    shutil.copy(script, work / script.name)
    environment = dict(os.environ, TMPDIR="/tmp")
    try:
        with (work / "sby.log").open("w") as handle:
            status = subprocess.run(["sby", "-f", script.name], cwd=work, stdout=handle,
                                    stderr=subprocess.STDOUT, env=environment,
                                    timeout=PROOF_LIMIT).returncode
    except subprocess.TimeoutExpired:
        return False, f"sby time-out after {PROOF_LIMIT} s"
    text = (work / "sby.log").read_text(errors="replace")
    # Every task of the script must pass on its own
    tasks = re.findall(r"^\[tasks\]\n((?:\w+\n)+)", script.read_text(), re.M)
    expected = len(tasks[0].split()) if tasks else 1
    passed = len(re.findall(r"\] DONE \(PASS, rc=0\)", text))
    if status == 0 and passed >= expected:
        return True, f"equivalence proved by {script.relative_to(ROOT)}"
    return False, f"{script.relative_to(ROOT)} did not prove equivalence (exit {status})"


def main():
    if len(sys.argv) not in (3, 4):
        print(__doc__.strip())
        return 2
    ident, tree = sys.argv[1], Path(sys.argv[2])
    work = Path(sys.argv[3]) if len(sys.argv) == 4 else ROOT / "build" / "equiv" / ident
    proved, text = prove(ident, tree, work.resolve())
    print(f"{'PASS' if proved else 'FAIL'} {ident}: {text}")
    return 0 if proved else 1


if __name__ == "__main__":
    sys.exit(main())
