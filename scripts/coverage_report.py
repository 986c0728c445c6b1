#!/usr/bin/env python3
"""Merge the top-level coverage files, apply the exclusions and report line, branch and cover points."""
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

KINDS = ("line", "branch")


def fields(key):
    return dict(part.split("\x02", 1) for part in key.split("\x01") if "\x02" in part)


def read_points(path):
    header, points = [], []
    with open(path, encoding="utf-8", errors="replace") as data:
        for text in data:
            if not text.startswith("C '"):
                header.append(text)
                continue
            key, count = text[3:].rsplit("' ", 1)
            points.append((text, fields(key), int(count)))
    return header, points


def read_exclusions(path):
    rules, errors = [], []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            where, _, reason = text.partition("|")
            match = re.fullmatch(r"\s*(\S+):(\d+)(?:-(\d+))?\s*", where)
            named = re.fullmatch(r"\s*(\S+):function\s+(\w+)\s*", where)
            if named and reason.strip():
                span = function_lines(named.group(1), named.group(2))
                if not span:
                    errors.append(f"{path}:{number}: no function {named.group(2)} in {named.group(1)}")
                    continue
                rules.append(dict(file=named.group(1), first=span[0], last=span[1], line=number,
                                  used=0))
                continue
            if not match or not reason.strip():
                errors.append(f"{path}:{number}: expected 'file:line[-line] | reason' or "
                              "'file:function name | reason'")
                continue
            first = int(match.group(2))
            last = int(match.group(3) or first)
            rules.append(dict(file=match.group(1), first=first, last=last, line=number, used=0))
    return rules, errors


def function_lines(path, name):
    # Lines from the function's header to its endfunction, so entries survive edits elsewhere
    if not os.path.exists(path):
        return None
    first = None
    for number, text in enumerate(open(path), 1):
        if first is None and re.search(rf"\bfunction\b.*\b{name}\s*\(", text):
            first = number
        elif first is not None and re.search(r"\bendfunction\b", text):
            return first, number
    return None


def excluded(rules, point):
    line = int(point.get("l", 0))
    for rule in rules:
        if point.get("f") == rule["file"] and rule["first"] <= line <= rule["last"]:
            rule["used"] += 1
            return True
    return False


def ci_tests(makefile):
    text = open(makefile).read().replace("\\\n", " ")
    match = re.search(r"^CI_TESTS\s*:=\s*(.*)$", text, re.M)
    return match.group(1).split() if match else []


def plan_cover_points(plan, build):
    # Rows of the simple table under a "Cover points" heading: point, where it is measured, and
    # one column per build naming the tests that hit it. A build cell that starts with "none"
    # says why the point may stay at zero in that build.
    lines = open(plan).read().splitlines()
    start = None
    for index, text in enumerate(lines):
        if (text.strip().lower() == "cover points" and index + 1 < len(lines)
                and re.fullmatch(r"([-=~^])\1{2,}", lines[index + 1].strip())):
            start = index + 2
            break
    if start is None:
        return None
    borders = [index for index in range(start, len(lines))
               if re.fullmatch(r"=+( +=+)+", lines[index].rstrip())]
    if len(borders) < 3:
        return None
    spans = [match.span() for match in re.finditer(r"=+", lines[borders[0]])]
    header = [lines[borders[0] + 1][first:last if number + 1 < len(spans) else None].strip().lower()
              for number, (first, last) in enumerate(spans)]
    if f"{build} build" not in header:
        return None
    column = header.index(f"{build} build")
    rows = []
    for text in lines[borders[1] + 1:borders[2]]:
        cells = [text[first:last if number + 1 < len(spans) else None].strip()
                 for number, (first, last) in enumerate(spans)]
        if cells[0]:
            rows.append(cells)
        elif rows:
            rows[-1] = [" ".join(filter(None, (old, new))) for old, new in zip(rows[-1], cells)]
    points = {}
    for cells in rows:
        name = cells[0].strip("`")
        cell = cells[column]
        waived = re.match(r"none\b[ ,]*(.*)", cell, re.I)
        points[name] = waived.group(1).strip() if waived else None
    return points


def unit_of(point):
    parts = point.get("h", "").split(".")
    return parts[2] if len(parts) > 2 and parts[1] == "mct_top" else parts[-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--tb-makefile", required=True)
    parser.add_argument("--tests-log")
    parser.add_argument("--build", required=True)
    parser.add_argument("--threshold", type=float, default=90.0)
    args = parser.parse_args()
    failures = []
    checks = 0
    os.makedirs(args.out, exist_ok=True)

    # Every CI test must have left its coverage file
    tests = ci_tests(args.tb_makefile)
    files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
    found = {os.path.basename(path)[:-4] for path in files}
    missing = [test for test in tests if test not in found]
    checks += 1
    if not tests or missing:
        failures.append(f"coverage.tests: no coverage file from {' '.join(missing) or 'the CI list'}")
    if args.tests_log and os.path.exists(args.tests_log):
        summary = [text.strip() for text in open(args.tests_log) if re.match(r"^\d+ passed", text)]
        failed = [text.strip() for text in open(args.tests_log) if text.startswith("FAIL ")]
        print(f"tests run with coverage: {summary[-1] if summary else 'no summary line'}")
        for text in failed:
            print(f"  {text}")
        checks += 1
        if not summary:
            failures.append(f"coverage.tests: no summary line in {args.tests_log}")
    if not files:
        print("FAIL coverage.tests: no coverage files")
        print("0 passed, 1 failed")
        return 1

    merged = os.path.join(args.out, "merged.dat")
    subprocess.run(["verilator_coverage", "--write", merged] + files, check=True)
    header, points = read_points(merged)
    rules, errors = read_exclusions(args.exclusions)
    checks += 1
    for error in errors:
        failures.append(f"coverage.exclusions: {error}")

    # RTL points only, and cover points of the bound checkers too
    kept, dropped = [], []
    for text, point, count in points:
        source = point.get("f", "")
        user_only = source.startswith("rtl/sva/") or source.startswith("dv/tb/")
        if not (source.startswith("rtl/") or user_only) or (user_only and point.get("t") != "user"):
            continue
        if point.get("t") not in KINDS and point.get("t") != "user":
            continue
        (dropped if point.get("t") in KINDS and excluded(rules, point) else kept).append(
            (text, point, count))
    for rule in rules:
        if not rule["used"]:
            failures.append(f"coverage.exclusions: line {rule['line']} matches no coverage point")

    filtered = os.path.join(args.out, "filtered.dat")
    with open(filtered, "w") as out:
        out.writelines(header)
        out.writelines(text for text, _, _ in kept)
    summary = subprocess.run(["verilator_coverage", filtered], stdout=subprocess.PIPE, text=True,
                             check=True).stdout
    subprocess.run(["verilator_coverage", "--annotate", os.path.join(args.out, "annotate"),
                    filtered], stdout=subprocess.DEVNULL, check=True)

    # Per unit, counted per coverage point as verilator_coverage counts them
    table = collections.defaultdict(lambda: {kind: [0, 0] for kind in KINDS})
    uncovered = []
    for _, point, count in kept:
        kind = point.get("t")
        if kind not in KINDS:
            continue
        cell = table[unit_of(point)][kind]
        cell[1] += 1
        if count:
            cell[0] += 1
        else:
            uncovered.append(f"{point['f']}:{point.get('l')} {kind} {point.get('o', '')} "
                             f"{point.get('h', '')}")
    with open(os.path.join(args.out, "uncovered.txt"), "w") as out:
        out.write("\n".join(sorted(uncovered)) + "\n")

    def percent(cell):
        return 100.0 * cell[0] / cell[1] if cell[1] else 100.0

    print(f"{'unit':<24}{'line':>20}{'branch':>20}")
    totals = {kind: [0, 0] for kind in KINDS}
    for unit in sorted(table):
        row = table[unit]
        for kind in KINDS:
            totals[kind][0] += row[kind][0]
            totals[kind][1] += row[kind][1]
        print(f"{unit:<24}" + "".join(
            f"{percent(row[kind]):>9.1f}% {row[kind][0]:>4}/{row[kind][1]:<4}" for kind in KINDS))
    print(f"{'total':<24}" + "".join(
        f"{percent(totals[kind]):>9.1f}% {totals[kind][0]:>4}/{totals[kind][1]:<4}" for kind in KINDS))
    print(f"{len(dropped)} points excluded by {len(rules)} entries of {args.exclusions}")
    print("verilator_coverage on the kept points:")
    print("\n".join(text for text in summary.splitlines() if re.search(r"line|branch", text)))

    for kind in KINDS:
        checks += 1
        match = re.search(rf"{kind}\s*:\s*([\d.]+)%", summary)
        figure = float(match.group(1)) if match else 0.0
        if figure < args.threshold:
            failures.append(f"coverage.{kind}: {figure:.1f}% is below {args.threshold:.0f}%")
        else:
            print(f"PASS coverage.{kind} ({figure:.1f}%)")

    # Cover points named by the test plan, with the tests that hit them
    plan = plan_cover_points(args.plan, args.build)
    checks += 1
    if not plan:
        failures.append(f"coverage.plan: no cover point table for the {args.build} build in "
                        f"{args.plan}")
        plan = {}
    user = collections.defaultdict(int)
    for _, point, count in kept:
        if point.get("t") == "user":
            user[point.get("o", "").split(".")[-1]] += count
    hit_by = collections.defaultdict(list)
    for path in files:
        test = os.path.basename(path)[:-4]
        per_test = collections.defaultdict(int)
        for _, point, count in read_points(path)[1]:
            source = point.get("f", "")
            if point.get("t") == "user" and (source.startswith("rtl/") or
                                             source.startswith("dv/tb/")):
                per_test[point.get("o", "").split(".")[-1]] += count
        for name, count in per_test.items():
            if count:
                hit_by[name].append(test)
    rows = []
    for name in sorted(set(user) - set(plan)):
        checks += 1
        failures.append(f"coverage.cover.{name}: cover point missing from the plan")
    for name, reason in plan.items():
        checks += 1
        count = user.get(name)
        tests = hit_by.get(name, [])
        rows.append((name, count or 0, tests))
        if count is None and not reason:
            failures.append(f"coverage.cover.{name}: cover point not found in the design")
        elif count and reason is not None:
            print(f"PASS coverage.cover.{name} ({count} hits: {' '.join(tests)}, although the plan "
                  f"gives a reason for zero)")
        elif count:
            print(f"PASS coverage.cover.{name} ({count} hits: {' '.join(tests)})")
        elif reason:
            print(f"PASS coverage.cover.{name} (never hit, as the plan says: {reason})")
        else:
            failures.append(f"coverage.cover.{name}: never hit")
    with open(os.path.join(args.out, "cover_points.txt"), "w") as out:
        for name, count, tests in rows:
            out.write(f"{name} {count} {' '.join(tests)}\n")

    for failure in failures:
        print(f"FAIL {failure}")
    failed = min(len(failures), checks)
    print(f"{checks - failed} passed, {failed} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
