#!/usr/bin/env python3
"""Check the timing logs of the whole-design run and write the unit report."""

import re
import sys
from pathlib import Path

TOP_UNITS = [
    "u_reset_sync",
    "u_regs_queues",
    "u_desc_ctx",
    "u_axi_dma",
    "u_rate_recovery",
    "u_cb_buffer",
    "u_decoder/u_iter_ctrl",
    "u_decoder/u_array",
    "u_decoder/u_bnd_store",
    "u_decoder/u_ext_mem",
    "u_decoder/u_write",
    "u_encoder",
]

# Segments of the packed decoder, as pack_segments of the package gives them
SEGMENTS = {"large": 4, "small": 2}
HALVES = 2


def units_required(build):
    """Every unit the build must hold, and the units nested inside another unit
    (the write address units sit in the decoder's write side)."""
    units = list(TOP_UNITS)
    nested = []
    for segment in range(SEGMENTS[build]):
        units += [
            f"u_decoder/g_agu[{segment}].u_agu_read",
            f"u_decoder/g_agu[{segment}].u_agu_parity",
            f"u_decoder/g_tail[{segment}].u_tail_beta1",
            f"u_decoder/g_tail[{segment}].u_tail_beta2",
        ]
        nested.append(f"u_decoder/u_write/g_agu[{segment}].u_agu_write")
    for half in range(HALVES):
        units += [
            f"u_decoder/g_read_net[{half}].u_sys_ext_net",
            f"u_decoder/g_read_net[{half}].u_par_net",
        ]
    return units, nested


OWN = ["(top)", "u_decoder/(own)"]


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read_sections(log_path, expected):
    """Yield (section, fields) of a log, failing on any line not understood."""
    seen = []
    section = None
    records = []
    warnings = []
    for number, line in enumerate(log_path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        header = re.fullmatch(r"== (\w+)", line)
        if header:
            section = header.group(1)
            seen.append(section)
            continue
        if re.match(r"Warning( \d+)?: ", line):
            warnings.append(line)
            continue
        if section is None or section == "end":
            fail(f"{log_path}:{number}: line outside a section: {line}")
        records.append((section, number, line))
    if seen != expected + ["end"]:
        fail(f"{log_path}: sections {seen}, expected {expected + ['end']}")
    return records, warnings


def parse_unit(log_path):
    unit = {"paths": [], "failing": None, "unconstrained": False, "contains": {}, "models": {}}
    records, warnings = read_sections(log_path, ["cells", "paths"])
    for section, number, line in records:
        fields = line.split("\t")
        if section == "cells" and fields[0] == "cells" and len(fields) == 5:
            unit["cells"] = (int(fields[2]), float(fields[3]), int(fields[4]))
        elif section == "cells" and fields[0] == "contains" and len(fields) == 4:
            unit["contains"][fields[2]] = int(fields[3])
        elif section == "cells" and fields[0] == "model" and len(fields) == 4:
            unit["models"][fields[2]] = fields[3]
        elif section == "paths" and fields[0] == "path" and len(fields) == 5:
            unit["paths"].append((float(fields[2]), fields[3], fields[4]))
        elif section == "paths" and fields[0] == "unconstrained" and len(fields) == 2:
            unit["unconstrained"] = True
        elif section == "paths" and fields[0] == "failing" and len(fields) == 4:
            unit["failing"] = (int(fields[2]), float(fields[3]))
        else:
            fail(f"{log_path}:{number}: line not understood: {line}")
    if "cells" not in unit or unit["failing"] is None:
        fail(f"{log_path}: no cell count or failing count")
    counts = {}
    for model in unit["models"].values():
        counts[model] = counts.get(model, 0) + 1
    if counts != unit["contains"]:
        fail(f"{log_path}: model instances {counts} do not match the counts {unit['contains']}")
    if not unit["paths"] and not unit["unconstrained"]:
        fail(f"{log_path}: no register-to-register paths reported")
    return unit, warnings


def parse_top(log_path):
    top = {"instances": {}, "own": {}, "paths": {}, "cross": []}
    records, warnings = read_sections(log_path, ["instances", "paths", "design"])
    for section, number, line in records:
        fields = line.split("\t")
        if section == "instances" and fields[0] == "instance" and len(fields) == 3:
            top["instances"][fields[1]] = fields[2]
        elif section == "instances" and fields[0] == "own" and len(fields) == 4:
            top["own"][fields[1]] = (int(fields[2]), float(fields[3]), 0)
        elif section == "paths" and fields[0] == "path" and len(fields) == 5:
            top["paths"].setdefault(fields[1], []).append(
                (float(fields[2]), fields[3], fields[4]))
        elif section == "paths" and fields[0] == "cross" and len(fields) == 6:
            top["cross"].append((float(fields[3]), fields[4], fields[5]))
        elif section == "paths" and fields[0] == "cross_failing" and len(fields) == 3:
            top["cross_failing"] = (int(fields[1]), float(fields[2]))
        elif section == "design" and re.fullmatch(r"worst slack max -?[0-9.]+", line):
            top["wns"] = float(line.split()[-1])
        elif section == "design" and re.fullmatch(r"tns max -?[0-9.]+", line):
            top["tns"] = float(line.split()[-1])
        else:
            fail(f"{log_path}:{number}: line not understood: {line}")
    for key in ["cross_failing", "wns", "tns"]:
        if key not in top:
            fail(f"{log_path}: no {key}")
    if not top["cross"]:
        fail(f"{log_path}: no paths between units")
    return top, warnings


def main():
    if len(sys.argv) != 4:
        fail("usage: report.py BUILD RUN_DIR REPORT")
    build, run, out = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    top, warnings = parse_top(run / "top.log")
    modules = {}
    pending = sorted(set(top["instances"].values()))
    while pending:
        module = pending.pop()
        if module not in modules:
            modules[module], unit_warnings = parse_unit(run / "units" / f"{module}.log")
            warnings += unit_warnings
            pending += list(modules[module]["contains"])

    # Figures of a block include the blocks below it
    def total(module):
        figures = modules[module]
        cells, area, macros = figures["cells"]
        failing, tns = figures["failing"]
        worst = [figures["paths"][0][0]] if figures["paths"] else []
        for child, count in figures["contains"].items():
            below = total(child)
            cells, area, macros = cells + count * below[0], area + count * below[1], \
                macros + count * below[2]
            failing, tns = failing + count * below[4], tns + count * below[5]
            worst += [below[3]] if below[3] is not None else []
        return cells, area, macros, min(worst, default=None), failing, tns

    if build not in SEGMENTS:
        fail(f"unknown build {build}")
    required, nested_required = units_required(build)
    missing = [unit for unit in required if unit not in top["instances"]]
    if missing:
        fail(f"units missing from the netlist: {missing}")
    unknown = sorted(unit for unit in top["instances"] if unit not in required)
    if unknown:
        fail(f"units in the netlist that the report does not list: {unknown}")

    # Units inside another unit are found among the timing models of its module
    nested = {}
    for name in nested_required:
        parent = next(unit for unit in required if name.startswith(unit + "/"))
        models = modules[top["instances"][parent]]["models"]
        inner = name[len(parent) + 1:]
        if inner not in models:
            fail(f"unit {name} missing from the netlist of {parent}")
        nested[name] = (parent, models[inner])

    # One row a unit instance, with the figures of its module
    rows = {}
    for unit, module in top["instances"].items():
        rows[unit] = (module, *total(module)[:4])
    for unit in OWN:
        paths = top["paths"].get(unit, [])
        rows[unit] = ("-", *top["own"].get(unit, (0, 0.0, 0)), paths[0][0] if paths else None)

    def slack_text(value):
        return "-" if value is None else f"{value:.1f}"

    def line(name, module, cells, area, macros, worst):
        return f"{name:<40}{module:<22}{cells:>10}{area:>14.1f}{macros:>8}{slack_text(worst):>16}"

    decoder = sorted(name for name in rows if name.startswith("u_decoder/"))
    others = sorted(name for name in rows if not name.startswith("u_decoder/"))
    lines = [f"mct_top, {build} build, ASAP7 slow corner, 3125 ps, synthesized netlist", ""]
    lines.append(f"{'unit':<40}{'module':<22}{'cells':>10}{'area um2':>14}{'macros':>8}"
                 f"{'worst slack ps':>16}")
    for name in others:
        lines.append(line(name, *rows[name]))
    slacks = [rows[name][4] for name in decoder if rows[name][4] is not None]
    lines.append(line("u_decoder", "mct_decoder", sum(rows[name][1] for name in decoder),
                      sum(rows[name][2] for name in decoder),
                      sum(rows[name][3] for name in decoder), min(slacks, default=None)))
    for name in decoder:
        lines.append(line("  " + name.split("/", 1)[1], *rows[name]))
        for inner_name, (parent, module) in nested.items():
            if parent == name:
                lines.append(line("    " + inner_name[len("u_decoder/"):], module,
                                  *total(module)[:4]))
    inner = [row[4] for row in rows.values() if row[4] is not None]
    cross = top["cross"][0][0]
    lines.append(line("total", "", sum(row[1] for row in rows.values()),
                      sum(row[2] for row in rows.values()),
                      sum(row[3] for row in rows.values()), min(inner + [cross])))

    # Worst own path of any module or of the top's and decoder's own logic
    owners = [(module, figures["paths"]) for module, figures in modules.items()]
    owners += list(top["paths"].items())
    worst_inner = min((paths[0][0], owner, paths[0][1], paths[0][2])
                      for owner, paths in owners if paths)

    failing = sum(total(m)[4] for m in top["instances"].values())
    tns = sum(total(m)[5] for m in top["instances"].values())
    lines += [
        "",
        f"inside units: WNS {min(inner):.1f} ps, {failing} failing endpoints, TNS {tns:.1f} ps",
        f"between units: WNS {cross:.1f} ps, {top['cross_failing'][0]} failing endpoints, "
        f"TNS {top['cross_failing'][1]:.1f} ps",
        f"between units and ports included: WNS {top['wns']:.1f} ps, TNS {top['tns']:.1f} ps",
        "",
        "rows indented under a unit are included in its figures",
        "",
        f"worst path inside a unit: {worst_inner[0]:.1f} ps in {worst_inner[1]}, "
        f"{worst_inner[2]} -> {worst_inner[3]}",
        f"worst path between units: {cross:.1f} ps, {top['cross'][0][1]} -> {top['cross'][0][2]}",
        "",
        "worst register-to-register paths per module, models below it left out "
        "(slack ps, startpoint, endpoint)",
    ]
    for module in sorted(modules):
        lines.append(module)
        for slack, start, end in modules[module]["paths"]:
            lines.append(f"  {slack:>8.1f}  {start}  ->  {end}")
    for unit in OWN:
        if unit in top["paths"]:
            lines.append(unit)
            for slack, start, end in top["paths"][unit]:
                lines.append(f"  {slack:>8.1f}  {start}  ->  {end}")
    lines += ["", "worst paths between units (slack ps, startpoint, endpoint)"]
    for slack, start, end in top["cross"]:
        lines.append(f"  {slack:>8.1f}  {start}  ->  {end}")

    # Warnings while reading the standard cell libraries are counted, the rest listed
    library = [text for text in warnings if re.search(r"\.lib(\.gz)? line \d+", text)]
    other = sorted(set(text for text in warnings if text not in library))
    lines += ["", f"timing tool: {len(library)} Liberty warnings, {len(other)} other warnings"]
    lines += ["  " + text for text in other]
    out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
