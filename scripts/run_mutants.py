#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its test.

Usage: run_mutants.py TABLE OUTDIR [UNIT ...]
A surviving mutant fails the run. A build error or a wall-clock time-out is no kill.
A waived survivor counts as waived only when its eqy script in formal/equiv passes.
A known survivor stays known, and the run says whether its miter in formal/equiv proved it.
A test of dv/mutants/suites.txt, which make test does not run, is run on the product first, and
only a failure that the product does not show kills a row that names it.
"""
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import run_miter  # noqa: E402

TIME_LIMIT = 1800
PROOF_LIMIT = 1800
PROOFS = Path("formal/equiv")
FAILURE = re.compile(r"^FAIL |Assertion failed", re.M)
# Lists that only mutant rows name, so nothing keeps them passing on the product
UNCHECKED_SUITES = [Path("dv/mutants/suites.txt")]
SUITES = [Path("dv/suites/unit.txt"), Path("dv/suites/top.txt")] + UNCHECKED_SUITES
SUMMARY = re.compile(r"^\d+ passed, \d+ failed", re.M)


def suite_command(test):
    for suite in SUITES:
        for line in suite.read_text().splitlines():
            if "|" in line and line.split("|", 1)[0].strip() == test:
                return line.split("|", 1)[1].strip()
    return None


def suite_position(test):
    # Suites list their longest entries first, so rows start in that order and the
    # slowest builds do not end up alone at the end of the run
    position = 0
    for suite in SUITES:
        for line in suite.read_text().splitlines():
            if "|" in line and not line.startswith("#"):
                if line.split("|", 1)[0].strip() == test:
                    return position
                position += 1
    return position


def unchecked(test):
    return any("|" in line and line.split("|", 1)[0].strip() == test
               for suite in UNCHECKED_SUITES for line in suite.read_text().splitlines())


def copy_tree(copy):
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)
    files = subprocess.run(["git", "ls-files", "-z"], capture_output=True, check=True).stdout
    for name in files.decode().split("\0"):
        if name:
            target = copy / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(name, target)


def product_failures(test, out):
    # The failure lines of the product's own run, or None when that run did not finish
    copy = out / f"product.{test}"
    copy_tree(copy)
    log = copy / "test.log"
    _, timed_out = run_test(suite_command(test), copy, log, None)
    text = log.read_text(errors="replace")
    prune(copy)
    if timed_out or not SUMMARY.search(text):
        return None
    return {line for line in text.splitlines() if FAILURE.search(line)}


def run_test(command, copy, log, known=frozenset()):
    # Stop the suite at its first failure outside known, which already decides the kill, or
    # run it whole when known is None. The benches write to a pipe here, so stdbuf makes them
    # flush every line, or a failure would only show when the bench ends, after every later
    # test has hit its watchdog.
    process = subprocess.Popen(["stdbuf", "-oL", "bash", "-c", command], cwd=copy,
                               stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, errors="replace",
                               start_new_session=True)
    expired = threading.Event()

    def stop():
        try:
            os.killpg(process.pid, signal.SIGTERM)
        except ProcessLookupError:
            pass

    def expire():
        expired.set()
        stop()

    timer = threading.Timer(TIME_LIMIT, expire)
    timer.start()
    with log.open("w") as handle:
        for line in process.stdout:
            handle.write(line)
            if known is not None and FAILURE.search(line) and line.rstrip("\n") not in known:
                handle.flush()
                stop()
                break
        handle.write(process.stdout.read())
    status = process.wait()
    timer.cancel()
    return status, expired.is_set()


def prove_equivalent(ident, copy):
    # The script reads the product under gold/ and the mutant copy under gate/
    script = PROOFS / f"{ident}.eqy"
    if not script.exists():
        return False, f"no equivalence proof {script}"
    work = copy / "equiv"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir()
    (work / "gold").symlink_to(Path.cwd())
    (work / "gate").symlink_to(copy.resolve())
    shutil.copy(script, work / script.name)
    environment = dict(os.environ, TMPDIR="/tmp")
    try:
        with (work / "eqy.log").open("w") as handle:
            status = subprocess.run(["eqy", "-f", script.name, "-d", "run"], cwd=work,
                                    stdout=handle, stderr=subprocess.STDOUT,
                                    env=environment, timeout=PROOF_LIMIT).returncode
    except subprocess.TimeoutExpired:
        return False, f"eqy time-out after {PROOF_LIMIT} s"
    except FileNotFoundError:
        return False, "eqy not found"
    text = (work / "eqy.log").read_text(errors="replace")
    if status == 0 and re.search(r"Successfully proved designs equivalent", text) and \
            re.search(r"DONE \(PASS, rc=0\)", text):
        return True, "equivalence proved by eqy"
    return False, f"eqy did not prove equivalence (exit {status})"


def prune(copy):
    # A row keeps its logs, and its builds and proof work (0.3 to 0.9 GB a row) go once
    # judged, so that a run of the whole table fits on a runner's disk. The proof folders hold
    # symbolic links to the product, which are unlinked, never followed.
    shutil.rmtree(copy / "build", ignore_errors=True)
    for folder in (copy / "equiv", copy / "miter"):
        if not folder.is_dir():
            continue
        for child in folder.iterdir():
            if child.suffix == ".log":
                continue
            if child.is_dir() and not child.is_symlink():
                shutil.rmtree(child, ignore_errors=True)
            else:
                child.unlink()


def run_one(row, out, waivers=(), products=None):
    began = time.monotonic()
    try:
        ident, verdict, text = judge(row, out, waivers, products)
    finally:
        prune(out / row[0])
    return ident, verdict, text, time.monotonic() - began


def judge(row, out, waivers=(), products=None):
    ident, unit, kind, path, line, test, old, new = row
    judged = products is not None and test in products
    known = products[test] if judged else frozenset()
    if judged and known is None:
        return ident, "survived", f"no verdict, the product's run of {test} did not finish"
    copy = out / ident
    copy_tree(copy)
    lines = (copy / path).read_text().split("\n")
    # The drawn line is found by its text, nearest to where it was drawn, because
    # later edits above it shift its number
    matches = [i for i, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return ident, "gone", f"line gone ({path}:{line})"
    index = min(matches, key=lambda i: abs(i - (int(line) - 1)))
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + new
    (copy / path).write_text("\n".join(lines))

    # A mutant that the project's own front end rejects is not a design, so it counts as not built
    for build in ("large", "small"):
        front = subprocess.run(["slang", "--top", "mct_top", "-f", f"rtl/mct_{build}.f", "-q"],
                               cwd=copy, capture_output=True, text=True)
        if front.returncode != 0:
            return ident, "broken", f"does not build (slang, {build} build)"

    command = suite_command(test)
    if command is None:
        return ident, "survived", f"no test named {test}"
    log = copy / "test.log"
    status, timed_out = run_test(command, copy, log, known)
    if timed_out:
        return ident, "survived", f"wall-clock time-out in {test}, which is no kill"
    text = log.read_text(errors="replace")
    failures = [entry for entry in text.splitlines() if FAILURE.search(entry) and entry not in known]
    if failures:
        return ident, "killed", f"killed by {test}" + (f" ({failures[0][:100]})" if judged else "")
    if status != 0 and not re.search(r"^PASS ", text, re.M) and re.search(
            r"%Error(-[A-Z]+)?: \S+\.sv:\d+:\d+:|error: ", text):
        return ident, "broken", "does not build"
    if status != 0 and not (judged and SUMMARY.search(text)):
        return ident, "killed", f"killed by {test} (simulation stopped)"
    if ident in waivers:
        proved, text = prove_equivalent(ident, copy)
        if proved:
            return ident, "proved", f"SURVIVED {test}, {text}"
        return ident, "survived", f"SURVIVED {test}, {text}"
    if (PROOFS / f"{ident}.eqy").exists() or (PROOFS / f"{ident}.sby").exists():
        # A survivor with an eqy script or a miter is "unproved" until the proof passes,
        # and the text says whether it ran
        if os.environ.get("MUTANT_MITERS", "1") == "0":
            return ident, "unproved", f"SURVIVED {test}, proof not run (MUTANT_MITERS=0)"
        if (PROOFS / f"{ident}.eqy").exists():
            proved, text = prove_equivalent(ident, copy)
            return ident, "proved" if proved else "unproved", f"SURVIVED {test}, {text}"
        proved, text = run_miter.prove(ident, copy, (copy / "miter").resolve())
        return ident, "proved" if proved else "unproved", f"SURVIVED {test}, {text}"
    return ident, "survived", f"SURVIVED {test}"


def main():
    table, out = Path(sys.argv[1]), Path(sys.argv[2])
    units = set(sys.argv[3:])
    rows = [r.split("\t") for r in table.read_text().splitlines() if r and not r.startswith("#")]
    # MUTANT_LAST=Mnn keeps the rows up to that one, and MUTANT_ALSO adds the rows it names
    # after it, which together are the part of the table that CI runs
    last = os.environ.get("MUTANT_LAST")
    also = os.environ.get("MUTANT_ALSO", "").split()
    ids = [r[0] for r in rows]
    for ident in ([last] if last else []) + also:
        if ident not in ids:
            print(f"mutants: {ident} names no row of the table")
            return 1
    if last:
        rows = rows[: ids.index(last) + 1] + [r for r in rows[ids.index(last) + 1:] if r[0] in also]
    rows = [r for r in rows if not units or r[1] in units or r[0] in units]
    out.mkdir(parents=True, exist_ok=True)
    jobs = int(os.environ.get("MUTANT_JOBS", "2"))
    waiver_file = table.parent / "waivers.tsv"
    waivers = {}
    if waiver_file.exists():
        for entry in waiver_file.read_text().splitlines():
            if entry and not entry.startswith("#"):
                key, reason = entry.split("\t", 1)
                waivers[key] = reason
    if len(waivers) > 2:
        print(f"mutants: {len(waivers)} waivers, at most two are allowed")
        return 1
    known = set()
    known_file = Path("dv/known_failures.txt")
    if known_file.exists():
        for entry in known_file.read_text().splitlines():
            entry = entry.split("#")[0].strip()
            if entry.startswith("mutants/"):
                known.add(entry.split("/", 1)[1])
    # Product runs of the unchecked lists that the rows name, one at a time before the rows
    products = {}
    for test in sorted({r[5] for r in rows if unchecked(r[5])}):
        products[test] = product_failures(test, out)
        found = "did not finish" if products[test] is None else f"{len(products[test])} failure lines"
        print(f"product run of {test}: {found}", flush=True)
    counts = {"killed": 0, "survived": 0, "broken": 0, "gone": 0, "waived": 0, "known": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        started = {}
        for row in sorted(rows, key=lambda r: suite_position(r[5])):
            started[row[0]] = pool.submit(run_one, row, out, waivers, products)
        row_time = 0.0
        for row in rows:
            ident, verdict, text, seconds = started[row[0]].result()
            row_time += seconds
            if verdict == "proved" and ident in waivers:
                verdict = "waived"
                text = f"{text}, waived: {waivers[ident]}"
            elif verdict == "proved" and ident in known:
                verdict = "known"
                text = f"{text}, a known survivor that the waiver cap leaves unwaived"
            elif verdict == "proved":
                verdict = "survived"
                text = f"{text}, but neither waived nor listed as known"
            elif verdict == "unproved" and ident in known:
                verdict = "known"
            elif verdict == "unproved":
                verdict = "survived"
            elif verdict == "survived" and ident in known:
                verdict = "known"
                text = f"{text}, a known issue that still needs a test"
            counts[verdict] += 1
            print(f"{ident}: {text} ({seconds:.0f} s)", flush=True)
    print(f"mutants: {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['waived']} waived as equivalent, {counts['known']} known survivors, "
          f"{counts['broken']} not built, "
          f"{counts['gone']} with their line gone")
    print(f"mutants: {row_time:.0f} s of row time")
    return 0 if counts["survived"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
