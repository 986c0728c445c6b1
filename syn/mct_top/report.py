#!/usr/bin/env python3
"""Check the timing log of the whole-design run and write the unit report."""

import re
import sys
from pathlib import Path

SECTIONS = ["units", "paths", "design"]
UNITS_REQUIRED = [
    "u_regs_queues",
    "u_desc_ctx",
    "u_axi_dma",
    "u_rate_recovery",
    "u_cb_buffer",
    "u_decoder/(own)",
    "u_decoder/u_iter_ctrl",
    "u_decoder/u_agu_read",
    "u_decoder/u_agu_parity",
    "u_decoder/u_agu_write",
    "u_decoder/u_array",
    "u_decoder/u_bnd_store",
    "u_decoder/u_ext_mem",
    "u_decoder/u_tail_beta1",
    "u_decoder/u_tail_beta2",
]
DESIGN_KEYS = ["reg_wns", "reg_tns", "reg_failing", "wns", "tns"]


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def parse(log_path):
    units = {}
    paths = {}
    unconstrained = set()
    design = {}
    warnings = []
    seen = []
    section = None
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
        fields = line.split("\t")
        if section == "units" and fields[0] == "unit" and len(fields) == 5:
            units[fields[1]] = (int(fields[2]), float(fields[3]), int(fields[4]))
        elif section == "paths" and fields[0] == "path" and len(fields) == 5:
            paths.setdefault(fields[1], []).append((float(fields[2]), fields[3], fields[4]))
        elif section == "paths" and fields[0] == "unconstrained" and len(fields) == 2:
            unconstrained.add(fields[1])
        elif section == "design" and fields[0] in DESIGN_KEYS and len(fields) == 2:
            design[fields[0]] = float(fields[1])
        elif section == "design" and re.fullmatch(r"worst slack max -?[0-9.]+", line):
            design["wns"] = float(line.split()[-1])
        elif section == "design" and re.fullmatch(r"tns max -?[0-9.]+", line):
            design["tns"] = float(line.split()[-1])
        else:
            fail(f"{log_path}:{number}: line not understood: {line}")
    if seen != SECTIONS + ["end"]:
        fail(f"sections {seen}, expected {SECTIONS + ['end']}")
    required = list(UNITS_REQUIRED)
    top = Path(__file__).resolve().parents[2] / "rtl" / "mct_top.sv"
    if re.search(r"^\s*mct_encoder\b", top.read_text(), re.MULTILINE):
        required.append("u_encoder")
    missing = [unit for unit in required if unit not in units]
    if missing:
        fail(f"units missing from the netlist: {missing}")
    missing = [key for key in DESIGN_KEYS if key not in design]
    if missing:
        fail(f"design figures missing: {missing}")
    for unit in units:
        if unit not in paths and unit not in unconstrained and unit != "(top)":
            fail(f"no register-to-register paths reported for {unit}")
    return units, paths, design, warnings


def write_report(build, units, paths, design, warnings, out):
    def worst(unit_names):
        slacks = [paths[name][0][0] for name in unit_names if name in paths]
        return f"{min(slacks):.1f}" if slacks else "-"

    rows = []
    decoder = sorted(name for name in units if name.startswith("u_decoder/"))
    others = sorted(name for name in units if not name.startswith("u_decoder/"))
    for name in others:
        rows.append((name, *units[name], worst([name])))
    rows.append(
        (
            "u_decoder",
            sum(units[name][0] for name in decoder),
            sum(units[name][1] for name in decoder),
            sum(units[name][2] for name in decoder),
            worst(decoder),
        )
    )
    for name in decoder:
        rows.append(("  " + name.split("/", 1)[1], *units[name], worst([name])))
    rows.append(
        (
            "total",
            sum(unit[0] for unit in units.values()),
            sum(unit[1] for unit in units.values()),
            sum(unit[2] for unit in units.values()),
            f"{design['reg_wns']:.1f}",
        )
    )

    lines = [f"mct_top, {build} build, ASAP7 slow corner, 3125 ps, synthesized netlist", ""]
    lines.append(f"{'unit':<28}{'cells':>10}{'area um2':>14}{'macros':>8}{'worst slack ps':>16}")
    for name, cells, area, macros, slack in rows:
        lines.append(f"{name:<28}{cells:>10}{area:>14.1f}{macros:>8}{slack:>16}")
    lines += [
        "",
        f"register to register: WNS {design['reg_wns']:.1f} ps, TNS {design['reg_tns']:.1f} ps, "
        f"{int(design['reg_failing'])} failing endpoints",
        f"every data endpoint, ports included: WNS {design['wns']:.1f} ps, TNS {design['tns']:.1f} ps",
        "",
        "worst register-to-register paths per unit (slack ps, startpoint, endpoint)",
    ]
    for name in sorted(paths):
        lines.append(name)
        for slack, start, end in paths[name]:
            lines.append(f"  {slack:>8.1f}  {start}  ->  {end}")
    # Warnings while reading the standard cell libraries are counted, the rest listed
    library = [line for line in warnings if re.search(r"\.lib(\.gz)? line \d+", line)]
    other = [line for line in warnings if line not in library]
    lines += ["", f"timing tool: {len(library)} Liberty warnings, {len(other)} other warnings"]
    lines += ["  " + line for line in other]
    out.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


def main():
    if len(sys.argv) != 4:
        fail("usage: report.py BUILD STA_LOG REPORT")
    build, log_path, out = sys.argv[1], Path(sys.argv[2]), Path(sys.argv[3])
    units, paths, design, warnings = parse(log_path)
    write_report(build, units, paths, design, warnings, out)


if __name__ == "__main__":
    main()
