#!/usr/bin/env python3
"""Merge identical modules of an elaborated RTLIL design and plan its synthesis."""

import hashlib
import re
import sys
from pathlib import Path

CELL = re.compile(r"^(\s*cell )(\S+)( .*)$")
AUTO = re.compile(r"(\$\w+\$)(\d+)")
BLOCK = re.compile(r"mct_ram_(1p|1r1w)(_\d+)?|mct_siso(_\d+)?")
WIDTH = re.compile(r"^\s*parameter \\(?:WIDTH|Y_WIDTH) (\d+)$")


def split_modules(text):
    """Return the lines before the first module and the modules in order."""
    lines = text.splitlines()
    preamble, modules, pending = [], [], []
    current = None
    for line in lines:
        if current is None:
            if line.startswith("module "):
                current = {"name": line.split()[1], "head": pending + [line], "body": []}
                pending = []
            elif line.startswith("attribute "):
                pending.append(line)
            else:
                preamble.extend(pending + [line])
                pending = []
        elif line == "end":
            modules.append(current)
            current = None
        else:
            current["body"].append(line)
    if current is not None or pending:
        sys.exit("dedupe: RTLIL ends inside a module")
    return preamble, modules


def retype(line, names):
    match = CELL.match(line)
    if match and match.group(2) in names:
        return match.group(1) + names[match.group(2)] + match.group(3)
    return line


def canonical(text):
    """Number the generated names by first use, so that copies compare equal."""
    order = {}

    def renumber(match):
        return match.group(1) + str(order.setdefault(match.group(2), len(order)))

    return AUTO.sub(renumber, text)


def merge(modules):
    """Map every module to the first module with the same body, bottom-up."""
    same = {module["name"]: module["name"] for module in modules}
    while True:
        first = {}
        changed = False
        for module in modules:
            # Source locations differ between copies of one module, so they are left out
            body = "\n".join(
                retype(line, same)
                for line in module["body"]
                if not line.lstrip().startswith("attribute \\src ")
            )
            key = hashlib.sha256(canonical(body).encode()).hexdigest()
            target = first.setdefault(key, module["name"])
            if same[module["name"]] != target:
                same[module["name"]] = target
                changed = True
        if not changed:
            return same


def clean_names(modules, same):
    """Name each kept module after its source module, numbered if there are several."""
    kept = [m["name"] for m in modules if same[m["name"]] == m["name"]]
    base = {name: name.lstrip("\\").split("$", 1)[0] for name in kept}
    count = {}
    for name in kept:
        count[base[name]] = count.get(base[name], 0) + 1
    seen = {}
    clean = {}
    for name in kept:
        stem = base[name]
        if count[stem] > 1:
            seen[stem] = seen.get(stem, 0) + 1
            stem = f"{stem}_{seen[stem]}"
        clean[name] = "\\" + stem
    return {name: clean[same[name]] for name in same}


def cost(module):
    """Rough mapping effort: lines plus the bit widths of every cell."""
    widths = (WIDTH.match(line) for line in module["body"])
    return len(module["body"]) + sum(int(match.group(1)) for match in widths if match)


def plan(kept, shares_dir, count):
    """Pack the modules into shares of similar effort, largest first."""
    shares = [[0, []] for _ in range(min(count, len(kept)))]
    for name, weight in sorted(kept, key=lambda item: -item[1]):
        lightest = min(shares, key=lambda share: share[0])
        lightest[0] += weight
        lightest[1].append(name)
    shares_dir.mkdir(parents=True, exist_ok=True)
    for index, (_, names) in enumerate(sorted(shares, key=lambda share: -share[0])):
        (shares_dir / f"share_{index:03d}.txt").write_text("\n".join(names) + "\n")
    return len(shares)


def block_levels(names, uses, boxes):
    """Blocks timed on their own: the units below the top and the decoder, the
    SISO engines and the RAM wrappers. Level 0 holds no other block."""
    units = {child for parent in ("mct_top", "mct_decoder") for child in uses.get(parent, ())}
    blocks = {name for name in names if BLOCK.fullmatch(name)} | units
    blocks -= {"mct_top", "mct_decoder"} | boxes
    level = {}

    def depth(name):
        below = [depth(child) + (child in blocks) for child in uses.get(name, ())
                 if child not in boxes]
        return max(below, default=0)

    for name in blocks:
        level[name] = depth(name)
    return level


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: dedupe.py IN.il OUT_DIR SHARE_COUNT")
    source, out_dir = Path(sys.argv[1]), Path(sys.argv[2])
    preamble, modules = split_modules(source.read_text())
    same = merge(modules)
    names = clean_names(modules, same)
    kept = [m for m in modules if same[m["name"]] == m["name"]]

    # Design with one module for every set of identical ones
    out = list(preamble)
    uses = {}
    for module in kept:
        name = names[module["name"]]
        out += [line if not line.startswith("module ") else "module " + name
                for line in module["head"]]
        for line in module["body"]:
            line = retype(line, names)
            match = CELL.match(line)
            if match and match.group(2).startswith("\\"):
                uses.setdefault(name.lstrip("\\"), set()).add(match.group(2).lstrip("\\"))
            out.append(line)
        out.append("end")
    (out_dir / "dedup.il").write_text("\n".join(out) + "\n")

    # Kept modules with the module types they instantiate
    plain = [names[m["name"]].lstrip("\\") for m in kept]
    with (out_dir / "modules.tsv").open("w") as handle:
        for name in plain:
            handle.write("\t".join([name] + sorted(uses.get(name, []))) + "\n")

    boxes = {names[m["name"]].lstrip("\\") for m in kept
             if any("blackbox" in line for line in m["head"])}
    levels = block_levels(plain, uses, boxes)
    with (out_dir / "blocks.tsv").open("w") as handle:
        for name in sorted(levels, key=lambda block: (levels[block], block)):
            handle.write(f"{levels[name]}\t{name}\n")

    mapped = [(names[m["name"]].lstrip("\\"), cost(m)) for m in kept
              if names[m["name"]].lstrip("\\") not in boxes]
    shares = plan(mapped, out_dir / "shares", int(sys.argv[3]))
    print(f"dedupe: {len(modules)} modules, {len(modules) - len(kept)} merged into identical "
          f"ones, {len(mapped)} to map in {shares} shares")


if __name__ == "__main__":
    main()
