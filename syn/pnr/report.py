#!/usr/bin/env python3
"""Tabulate the routed blocks of one build from the flow's own reports."""
import json
import re
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
TIMING = {
    "setup_ws": r"^corner WC setup worst slack (-?[0-9.]+)$",
    "setup_tns": r"^corner WC setup tns (-?[0-9.]+)$",
    "hold_ws": r"^corner BC hold worst slack (-?[0-9.]+)$",
    "bc_setup_ws": r"^corner BC setup worst slack (-?[0-9.]+)$",
    "wc_hold_ws": r"^corner WC hold worst slack (-?[0-9.]+)$",
    "untimed": r"^ports and endpoints without delays ([01])$",
}


def fail(message):
    sys.exit(f"report.py: {message}")


def read(path):
    if not path.is_file():
        fail(f"missing {path}")
    return path.read_text()


def metric(metrics, key, path):
    if key not in metrics:
        fail(f"no {key} in {path}")
    return metrics[key]


def wc_power(report_path):
    # The power tables follow the report_power heading, one per corner, each ending in a
    # Total row. Timing sections before it have corner headings of their own.
    text = read(report_path)
    heading = re.search(r"^\S*\s*report_power\s*$", text, re.M)
    if not heading:
        fail(f"no report_power section in {report_path}")
    text = text[heading.end():]
    section = re.search(r"^Corner: WC\n(.*?)(?=^Corner: |\Z)", text, re.M | re.S)
    if not section:
        fail(f"no WC power table in {report_path}")
    total = re.search(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", section.group(1), re.M)
    if not total:
        fail(f"no Total row in the WC power table of {report_path}")
    return float(total.group(4))


def hold_buffers(logs):
    # Hold repair runs after CTS and again after global routing
    total = 0
    for step in ("4_1_cts.log", "5_1_grt.log"):
        text = read(logs / step)
        total += sum(int(n) for n in re.findall(r"Inserted (\d+) hold buffers", text))
    return total


def run_cost(logs):
    # Every step log of the flow ends in its elapsed time ([h:]min:sec) and peak memory
    minutes, peak = 0.0, 0
    steps = sorted(logs.glob("[0-9]_*.log"))
    if not steps:
        fail(f"no step logs in {logs}")
    for step in steps:
        text = step.read_text()
        elapsed = re.findall(r"Elapsed time: ([0-9:.]+)\[h:\]min:sec", text)
        memory = re.findall(r"Peak memory: (\d+)KB", text)
        for value in elapsed:
            fields = [float(f) for f in value.split(":")]
            minutes += sum(f * 60 ** (len(fields) - 2 - i) for i, f in enumerate(fields))
        peak = max([peak] + [int(m) for m in memory])
    return minutes, peak / 1024 / 1024


def block_row(build_dir, block):
    work = build_dir / block
    logs = work / "logs" / "asap7" / block / "base"
    reports = work / "reports" / "asap7" / block / "base"

    finish_path = logs / "6_report.json"
    finish = json.loads(read(finish_path))
    route_path = logs / "5_2_route.json"
    route = json.loads(read(route_path))

    timing_text = read(work / "timing.log")
    timing = {}
    for name, pattern in TIMING.items():
        found = re.findall(pattern, timing_text, re.M)
        if len(found) != 1:
            fail(f"expected one {name} line in {work / 'timing.log'}, found {len(found)}")
        timing[name] = float(found[0])

    minutes, peak = run_cost(logs)
    return {
        "block": block,
        "minutes": minutes,
        "peak": peak,
        "cells": int(metric(finish, "finish__design__instance__count", finish_path)),
        "area": float(metric(finish, "finish__design__instance__area", finish_path)),
        "util": 100 * float(metric(finish, "finish__design__instance__utilization", finish_path)),
        "macros": int(metric(finish, "finish__design__instance__count__macros", finish_path)),
        "drc": int(metric(route, "detailedroute__route__drc_errors", route_path)),
        "power": 1000 * wc_power(reports / "6_finish.rpt"),
        "hold_buffers": hold_buffers(logs),
        **timing,
    }


def main():
    if len(sys.argv) < 3:
        fail("usage: report.py large|small build/pnr/<build> [block ...]")
    build, build_dir = sys.argv[1], Path(sys.argv[2])
    blocks = sys.argv[3:]
    if not blocks:
        for line in read(HERE / "blocks.txt").splitlines():
            if line.split()[:1] == [build]:
                blocks = line.split()[1:]
    if not blocks:
        fail(f"no blocks listed for the {build} build")

    rows = [block_row(build_dir, block) for block in blocks]
    header = (f"{'block':<22}{'cells':>9}{'area um2':>11}{'util %':>8}{'macros':>8}"
              f"{'WC setup':>10}{'WC TNS':>9}{'BC setup':>10}{'BC hold':>9}{'WC hold':>9}"
              f"{'DRC':>6}{'WC mW':>9}{'hold bufs':>11}{'minutes':>9}{'peak GB':>9}")
    lines = [f"Layout of the {build} build, 3,125 ps clock, after detailed routing, slacks in ps",
             header]
    for row in rows:
        lines.append(
            f"{row['block']:<22}{row['cells']:>9,}{row['area']:>11,.0f}{row['util']:>8.1f}"
            f"{row['macros']:>8}{row['setup_ws']:>10.1f}{row['setup_tns']:>9.1f}"
            f"{row['bc_setup_ws']:>10.1f}{row['hold_ws']:>9.1f}{row['wc_hold_ws']:>9.1f}"
            f"{row['drc']:>6}{row['power']:>9.2f}"
            f"{row['hold_buffers']:>11,}{row['minutes']:>9.0f}{row['peak']:>9.1f}")

    # Units that stay out of layout, with their cells from whole-design synthesis
    skipped = [line.split(None, 3) for line in read(HERE / "not_laid_out.txt").splitlines()
               if line.split()[:1] == [build]]
    if skipped:
        lines.append("Not laid out:")
        for _, unit, cells, reason in skipped:
            count = f"{int(cells):>10,} cells" if cells != "-" else f"{'-':>10} cells"
            lines.append(f"  {unit:<18}{count}  {reason}")

    slacks = ("setup_ws", "bc_setup_ws", "hold_ws", "wc_hold_ws")
    misses = [row["block"] for row in rows
              if any(row[slack] < 0 for slack in slacks) or row["drc"] > 0 or row["untimed"]]
    untimed = [row["block"] for row in rows if row["untimed"]]
    if untimed:
        lines.append("Ports or endpoints without delays (listed in timing.log): "
                     + " ".join(untimed))
    lines.append("Targets met" if not misses else "Targets missed: " + " ".join(misses))
    text = "\n".join(lines) + "\n"
    (build_dir / "report.txt").write_text(text)
    print(text, end="")


if __name__ == "__main__":
    main()
