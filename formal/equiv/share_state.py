#!/usr/bin/env python3
"""Give the mutant side of a flattened miter the product's registers.

Usage: share_state.py IN.il OUT.il [KEEP ...]

Every flop of the mutant side (u_gate_*) is removed, its output is driven by
the product's flop of the same name (u_gold_*), and an assertion checks that
both sides compute the same next value. Once the sides share their state, the
logic that is the same on both sides merges, so the solver only sees where the
mutant differs. Proving every such assertion, with the miter's own invariants,
is the induction step of the miter whose invariant is that both sides hold
equal registers. A mutant flop whose name contains one of the KEEP words keeps
its own state, for registers that may really differ and that the miter's own
invariants cover.
"""
import re
import sys

CELL = re.compile(r"^  cell (\$dff|\$ff) (\S+)$")


def main():
    source, target, keep = sys.argv[1], sys.argv[2], sys.argv[3:]
    lines = open(source).read().split("\n")

    # Flops by name, with their D and Q and the lines they take
    flops = {}
    index = 0
    while index < len(lines):
        match = CELL.match(lines[index])
        if match:
            start = index
            while start > 0 and lines[start - 1].startswith("  attribute "):
                start -= 1
            end = index
            while lines[end] != "  end":
                end += 1
            body = lines[index:end]
            ports = {}
            width = None
            for entry in body:
                port = re.match(r"^    connect \\(\w+) (.+)$", entry)
                if port:
                    ports[port.group(1)] = port.group(2)
                size = re.match(r"^    parameter \\WIDTH (\d+)$", entry)
                if size:
                    width = int(size.group(1))
            if match.group(1) == "$dff" and "CLK" not in ports:
                sys.exit(f"share_state: flop {match.group(2)} has no clock")
            flops[match.group(2)] = dict(start=start, end=end, d=ports["D"], q=ports["Q"],
                                         width=width)
            index = end
        index += 1

    gate = [name for name in flops if "u_gate_" in name and not any(word in name for word in keep)]
    if not gate:
        sys.exit("share_state: no flop of the mutant side")
    # Flops that memory_map makes from a memory end in a number of their own on each
    # side, so those are paired by the name without it
    def plain(name):
        return re.sub(r"\$\d+$", "", name)

    gold_plain = {}
    for name in flops:
        if "u_gold_" in name:
            gold_plain.setdefault(plain(name), []).append(name)

    drop = set()
    added = []
    for number, name in enumerate(sorted(gate)):
        partner = name.replace("u_gate_", "u_gold_")
        if partner not in flops and len(gold_plain.get(plain(partner), [])) == 1:
            partner = gold_plain[plain(partner)][0]
        if partner not in flops:
            sys.exit(f"share_state: {name} has no product flop {partner}")
        mine, theirs = flops[name], flops[partner]
        if mine["width"] != theirs["width"]:
            sys.exit(f"share_state: {name} and {partner} differ in width")
        drop.update(range(mine["start"], mine["end"] + 1))
        same = f"$share$same${number}"
        added += [
            f"  wire {same}",
            f"  connect {mine['q']} {theirs['q']}",
            f"  cell $eq $share$eq${number}",
            "    parameter \\A_SIGNED 0",
            f"    parameter \\A_WIDTH {mine['width']}",
            "    parameter \\B_SIGNED 0",
            f"    parameter \\B_WIDTH {mine['width']}",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {mine['d']}",
            f"    connect \\B {theirs['d']}",
            f"    connect \\Y {same}",
            "  end",
            f"  cell $assert $share$assert${number}",
            f"    connect \\A {same}",
            "    connect \\EN 1'1",
            "  end",
        ]

    # The miter is flat, so its one module ends at the last "end"
    last = max(i for i, text in enumerate(lines) if text == "end")
    kept = [text for i, text in enumerate(lines[:last]) if i not in drop]
    open(target, "w").write("\n".join(kept + added + lines[last:]))
    print(f"share_state: {len(gate)} flops shared")


if __name__ == "__main__":
    main()
