#!/usr/bin/env python3
"""Run the SymbiYosys proofs in formal/proofs.txt and each harness's assertions in Verilator."""
import argparse
import concurrent.futures
import os
import re
import signal
import sqlite3
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PROOF_TIMEOUT = 900
SIM_TIMEOUT = 600


def read_manifest(path):
    rows = []
    with open(path) as manifest:
        for line in manifest:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 4:
                sys.exit(f"bad line in {path}: {line}")
            rows.append(dict(name=fields[0], sby=fields[1], task=fields[2], params=fields[3]))
    return rows


def sby_sections(path):
    sections = {}
    current = None
    with open(path) as sby:
        for line in sby:
            line = line.rstrip("\n")
            match = re.match(r"^\[(\w+)\]\s*$", line)
            if match:
                current = match.group(1)
                sections[current] = []
            elif current and line.strip():
                sections[current].append(line.strip())
    return sections


def task_lines(lines, task):
    # Lines prefixed with "name:" only apply to that task
    picked = []
    for line in lines:
        match = re.match(r"^([\w ]+):\s*(.*)$", line)
        if match and not line.startswith("--"):
            if task in match.group(1).split():
                picked.append(match.group(2))
        else:
            picked.append(line)
    return picked


def proof_kind(sections, task):
    options = dict(line.split(None, 1) for line in task_lines(sections.get("options", []), task))
    engine = " ".join(task_lines(sections.get("engines", []), task))
    mode = options.get("mode", "prove")
    depth = options.get("depth", "20")
    if mode == "bmc":
        return f"bounded, depth {depth}, {engine}"
    if engine.startswith("abc pdr"):
        return "unbounded, abc pdr"
    return f"unbounded, k-induction depth {depth}, {engine}"


def read_known(path):
    # Entries formal/NAME name a proof or its simulation (formal/sim_NAME)
    known = set()
    if os.path.exists(path):
        with open(path) as listing:
            for line in listing:
                entry = line.split("#")[0].strip()
                if entry.startswith("formal/"):
                    known.add(entry.split("/", 1)[1])
    return known


def read_status(workdir):
    status_path = os.path.join(workdir, "status")
    if not os.path.exists(status_path):
        return "ERROR"
    fields = open(status_path).read().split()
    if not fields:
        return "ERROR"
    status = fields[0]
    if status != "PASS":
        return status
    # A proof of no assertion at all is no pass
    try:
        database = sqlite3.connect(os.path.join(workdir, "status.sqlite"))
        asserts = database.execute(
            "select count(*) from task_property where kind = 'ASSERT'").fetchone()[0]
        database.close()
    except sqlite3.Error:
        return "ERROR"
    return "PASS" if asserts > 0 else "NO_ASSERTIONS"


def run_proof(row, out):
    sby_file = os.path.join("formal", row["sby"] + ".sby")
    workdir = os.path.join(out, row["name"])
    kind = proof_kind(sby_sections(sby_file), row["task"])
    start = time.time()
    # sby leaves its solvers running when it is killed alone, so it gets its own process group
    proof = subprocess.Popen(["sby", "-f", sby_file, "-d", workdir, row["task"]], cwd=ROOT,
                             stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                             start_new_session=True)
    try:
        proof.wait(timeout=PROOF_TIMEOUT)
        status = read_status(os.path.join(ROOT, workdir))
    except subprocess.TimeoutExpired:
        os.killpg(proof.pid, signal.SIGKILL)
        proof.wait()
        status = "TIMEOUT"
    elapsed = time.time() - start
    if status == "PASS":
        return "PASS", f"PASS {row['name']} ({kind}, {elapsed:.1f} s)"
    # Only a counterexample is a decided failure; ERROR, UNKNOWN and TIMEOUT are not
    verdict = "FAIL" if status == "FAIL" else "UNDECIDED"
    return verdict, f"FAIL {row['name']}: sby status {status} ({kind}, {elapsed:.1f} s, log in {workdir})"


def run_sim(row, out, cycles):
    sections = sby_sections(os.path.join(ROOT, "formal", row["sby"] + ".sby"))
    sources = [line for line in sections.get("files", [])]
    harness = "mct_fv_" + row["sby"]
    name = "sim_" + row["name"]
    mdir = os.path.join(out, name)
    build = ["verilator", "--binary", "--timing", "-j", "1", "--assert", "--x-initial", "unique",
             "--x-assign", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
             "--top-module", "mct_fv_tb", f"-GCycles={cycles}", f"-DFV_HARNESS={harness}",
             f"-DFV_PARAMS={row['params']}", f'-DFV_NAME="{name}"', "--Mdir", mdir,
             "-o", "sim"] + sources + ["formal/mct_fv_tb.sv"]
    start = time.time()
    os.makedirs(os.path.join(ROOT, mdir), exist_ok=True)
    log = os.path.join(ROOT, mdir, "run.log")
    with open(log, "w") as log_file:
        built = subprocess.run(build, cwd=ROOT, stdout=log_file, stderr=subprocess.STDOUT)
        if built.returncode != 0:
            return "UNDECIDED", f"FAIL {name}: Verilator build failed (log in {mdir}/run.log)"
        try:
            ran = subprocess.run([os.path.join(mdir, "sim"), "+verilator+rand+reset+2",
                                  "+verilator+seed+1"], cwd=ROOT, stdout=subprocess.PIPE,
                                 stderr=subprocess.STDOUT, text=True, timeout=SIM_TIMEOUT)
        except subprocess.TimeoutExpired:
            return "UNDECIDED", f"FAIL {name}: simulation timed out"
        log_file.write(ran.stdout)
    elapsed = time.time() - start
    if ran.returncode != 0 or not re.search(rf"^PASS {name}$", ran.stdout, re.M):
        first = next((line for line in ran.stdout.splitlines() if "rror" in line), "no PASS line")
        verdict = "FAIL" if "Assertion failed" in first else "UNDECIDED"
        return verdict, f"FAIL {name}: {first.strip()}"
    return "PASS", f"PASS {name} ({cycles} cycles with assertions, {elapsed:.1f} s)"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cycles", type=int, default=200000)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()
    for tool in ("sby", "yosys", "verilator"):
        if subprocess.run(["which", tool], stdout=subprocess.DEVNULL).returncode != 0:
            print(f"FAIL formal: missing tool {tool}")
            print("0 passed, 1 failed")
            return 1
    rows = read_manifest(os.path.join(ROOT, "formal", "proofs.txt"))
    known = read_known(os.path.join(ROOT, "dv", "known_failures.txt"))
    if args.names:
        missing = sorted(set(args.names) - {row["name"] for row in rows})
        if missing:
            print(f"FAIL formal: no proof named {', '.join(missing)}")
            print("0 passed, 1 failed")
            return 1
        rows = [row for row in rows if row["name"] in args.names]
    if not rows:
        print("FAIL formal: no proof selected")
        print("0 passed, 1 failed")
        return 1
    os.makedirs(os.path.join(ROOT, args.out), exist_ok=True)

    # Every proof, then one simulation per harness configuration
    sims = {}
    for row in rows:
        sims.setdefault((row["sby"], row["params"]), row)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [(row["name"], pool.submit(run_proof, row, args.out)) for row in rows]
        jobs += [("sim_" + row["name"], pool.submit(run_sim, row, args.out, args.cycles))
                 for row in sims.values()]
        counts = {"passed": 0, "failed": 0, "known": 0}
        for name, job in jobs:
            verdict, line = job.result()
            # A listed failure is counted but does not fail the target, unless undecided
            if verdict == "FAIL" and name in known:
                line = "known failing: " + line
                counts["known"] += 1
            elif verdict == "PASS":
                counts["passed"] += 1
            else:
                counts["failed"] += 1
            print(line, flush=True)
    print(f"known failing proofs and simulations (listed in dv/known_failures.txt): {counts['known']}")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 0 if counts["failed"] == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
