#!/usr/bin/env python3
import re
import sys
from collections import defaultdict

# Buffers that the technology mapping inserts are counted apart, because the
# layout flow removes or resizes them.
BUFFER = re.compile(r"sg13g2_buf_\d+$")
MACRO = re.compile(r"RM_IHPSG13_")


def unit_of(module):
    """u_fe for fgr_fe_align$fgr_top.u_fe.u_align, top for fgr_top."""
    if "$" not in module:
        return "top"
    path = module.split("$", 1)[1].split(".")
    return path[1] if len(path) > 1 else "top"


def parse(path):
    modules = {}
    name = None
    for line in open(path):
        head = re.match(r"^=== (.+) ===$", line.strip())
        if head:
            name = head.group(1)
            if name == "design hierarchy":
                break
            modules[name] = {"cells": 0, "buffers": 0, "macros": 0, "area": 0.0}
            continue
        if name is None:
            continue
        cell = re.match(r"^\s+(\d+)\s+\S+\s+((sg13g2|RM_IHPSG13)_\S+)$", line)
        if cell:
            count = int(cell.group(1))
            if BUFFER.match(cell.group(2)):
                modules[name]["buffers"] += count
            else:
                modules[name]["cells"] += count
            if MACRO.match(cell.group(2)):
                modules[name]["macros"] += count
            continue
        area = re.match(r"^\s*Chip area for module .*: ([0-9.]+)$", line)
        if area:
            modules[name]["area"] = float(area.group(1))
    return modules


def main():
    modules = parse(sys.argv[1])
    if not modules:
        sys.exit(f"no module statistics in {sys.argv[1]}")
    units = defaultdict(lambda: {"cells": 0, "buffers": 0, "macros": 0, "area": 0.0})
    for name, stat in modules.items():
        for key, value in stat.items():
            units[unit_of(name)][key] += value
    total = {key: sum(u[key] for u in units.values()) for key in ("cells", "buffers", "macros", "area")}
    print(f"{'unit':10s} {'cells':>9s} {'buffers':>9s} {'macros':>6s} {'area (um2)':>12s}")
    for unit in sorted(units, key=lambda u: -units[u]["area"]):
        u = units[unit]
        if u["cells"] + u["buffers"] == 0:
            continue
        print(f"{unit:10s} {u['cells']:9d} {u['buffers']:9d} {u['macros']:6d} {u['area']:12.0f}")
    print(f"{'total':10s} {total['cells']:9d} {total['buffers']:9d} {total['macros']:6d} {total['area']:12.0f}")


if __name__ == "__main__":
    main()
