#!/usr/bin/env python3
"""Cells and flip-flop bits per unit from the generic synthesis statistics."""

import json
import re
import sys
from pathlib import Path

FLOP = re.compile(r"^\$_(S?DFFS?R?E?|DFFE|SDFFC?E|ALDFFE?|DLATCH)")
MACRO = re.compile(r"^fake(ram|regfile)7?_")


def load_modules(path):
    return {name.lstrip("\\"): info for name, info in json.load(open(path))["modules"].items()}


def totals(modules, name, memo):
    """Cells, flop bits and macros of a module and everything below it."""
    if name in memo:
        return memo[name]
    cells = flops = macros = 0
    for kind, count in modules[name]["num_cells_by_type"].items():
        kind = kind.lstrip("\\")
        if kind in modules:
            sub = totals(modules, kind, memo)
            cells += count * sub[0]
            flops += count * sub[1]
            macros += count * sub[2]
        elif MACRO.match(kind):
            cells += count
            macros += count
        else:
            cells += count
            if FLOP.match(kind):
                flops += count
    memo[name] = (cells, flops, macros)
    return memo[name]


def memory_bits(path):
    """Bits of every inferred memory, keyed by module."""
    bits = {}
    for name, info in json.load(open(path))["modules"].items():
        for cell in info.get("cells", {}).values():
            if cell["type"] != "$mem_v2":
                continue
            width = int(cell["parameters"]["WIDTH"], 2)
            size = int(cell["parameters"]["SIZE"], 2)
            bits.setdefault(name.lstrip("\\"), []).append((size, width))
    return bits


def unit_of(module, top):
    match = re.search(r"\$" + re.escape(top) + r"\.(u_[A-Za-z0-9_]+)", module)
    return match.group(1) if match else "top"


def main():
    stat_dir = Path(sys.argv[1])
    modules = load_modules(stat_dir / "fine.json")
    mems = memory_bits(stat_dir / "memories.json")
    top = sys.argv[2] if len(sys.argv) > 2 else "bsp_ep"
    memo = {}

    # Sum each unit below the top
    units = {}
    for kind, count in modules[top]["num_cells_by_type"].items():
        kind = kind.lstrip("\\")
        if kind in modules:
            units[unit_of(kind, top)] = totals(modules, kind, memo)
    all_cells, all_flops, all_macros = totals(modules, top, memo)
    top_local = (all_cells - sum(u[0] for u in units.values()),
                 all_flops - sum(u[1] for u in units.values()),
                 all_macros - sum(u[2] for u in units.values()))

    unit_mem = {}
    for module, sizes in mems.items():
        unit = unit_of(module, top)
        unit_mem[unit] = unit_mem.get(unit, 0) + sum(s * w for s, w in sizes)

    print("Cells and flop bits per unit (bit-level cells after techmap, before ABC)")
    print(f"  {'unit':<12} {'cells':>9} {'flop bits':>10} {'mem bits':>9} {'macros':>7}")
    rows = sorted(units.items(), key=lambda item: -item[1][0])
    for unit, (cells, flops, macros) in rows + [("top", top_local)]:
        print(f"  {unit:<12} {cells:>9} {flops:>10} {unit_mem.get(unit, 0):>9} {macros:>7}")
    print(f"  {'total':<12} {all_cells:>9} {all_flops:>10} {sum(unit_mem.values()):>9} {all_macros:>7}")

    # List the largest modules on their own
    print()
    print("Largest modules, own cells without submodules")
    print(f"  {'cells':>9} {'flop bits':>10}  module")
    local = []
    for name, info in modules.items():
        cells = flops = 0
        for kind, count in info["num_cells_by_type"].items():
            kind = kind.lstrip("\\")
            if kind in modules:
                continue
            cells += count
            if FLOP.match(kind):
                flops += count
        local.append((cells, flops, name))
    for cells, flops, name in sorted(local, reverse=True)[:25]:
        print(f"  {cells:>9} {flops:>10}  {name}")

    # List inferred memories left in flip-flops, alike instances together
    print()
    print("Inferred memories (words x bits), mapped to flip-flops")
    groups = {}
    for module, sizes in mems.items():
        pattern = re.sub(r"\[\d+\]", "[*]", module)
        for size, width in sizes:
            groups[(pattern, size, width)] = groups.get((pattern, size, width), 0) + 1
    for (pattern, size, width), count in sorted(groups.items(), key=lambda g: -g[0][1] * g[0][2] * g[1]):
        print(f"  {count:>3} x {size:>5} x {width:<5} {count * size * width:>8} bits  {pattern}")

if __name__ == "__main__":
    main()
