#!/usr/bin/env python3
import re
import sys
from pathlib import Path

# Reads a Yosys stat report (synth_stat.txt of make synth, or unit_stat.txt of
# make unit-stat) and prints cells, flops, macros and area for each module as
# reStructuredText list-table rows. Yosys counts a kept submodule apart from
# the cells.
MODULE = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")
CELL_TYPE = re.compile(r"^\s*(\d+)\s+[\d.E+-]+\s+(\S+)$")
AREA = re.compile(r"^\s*Chip area for (?:top )?module '\\?(.+)': ([\d.]+)$")
FLOP = re.compile(r"^(DFF|SDF|ASYNC_DFF)")
GENERIC_FLOP = re.compile(r"^\$_(DFF|DFFE|SDFF|SDFFE|SDFFCE|ALDFF|ALDFFE|DFFSR|DFFSRE|DLATCH|SR)_")


def parse(path):
    modules = {}
    name = None
    in_types = False
    for line in path.read_text().splitlines():
        match = MODULE.match(line)
        if match:
            name = match.group(1).lstrip("\\")
            if name != "design hierarchy":
                modules[name] = {"cells": None, "flops": 0, "macros": 0, "area": None,
                                 "listed": 0, "generic_flops": 0}
            in_types = False
            continue
        if name is None or name == "design hierarchy":
            continue
        entry = modules[name]
        if (match := CELLS.match(line)):
            entry["cells"] = int(match.group(1))
            in_types = True
        elif (match := AREA.match(line)):
            entry["area"] = float(match.group(2))
        elif (match := CELL_TYPE.match(line)):
            count, cell = int(match.group(1)), match.group(2)
            in_types = in_types and cell != "submodules"
            if not in_types:
                continue
            entry["listed"] += count
            if GENERIC_FLOP.match(cell):
                entry["generic_flops"] += count
            elif FLOP.match(cell):
                entry["flops"] += count
            elif cell.lstrip("\\").startswith("fake"):
                entry["macros"] += count
    return modules


def main():
    modules = parse(Path(sys.argv[1]))
    if not modules:
        sys.exit(f"unit_table.py: no module statistics in {sys.argv[1]}")
    total = {"cells": 0, "flops": 0, "macros": 0, "area": 0.0}
    for name in sorted(modules):
        entry = modules[name]
        if entry["cells"] is None or entry["area"] is None:
            sys.exit(f"unit_table.py: no cell count or area for {name}")

        # A cell type line that does not parse, or a flop left unmapped, would
        # drop out of the flop and macro counts unseen
        if entry["listed"] != entry["cells"]:
            sys.exit(f"unit_table.py: cell types of {name} add up to {entry['listed']}, "
                     f"not {entry['cells']}")
        if entry["generic_flops"]:
            sys.exit(f"unit_table.py: {entry['generic_flops']} flops of {name} are not mapped")
        cells = entry["cells"]
        unit = name.split("$")[0]
        print(f"   * - ``{unit}``\n     - {cells:,}\n     - {entry['flops']:,}\n"
              f"     - {entry['macros']}\n     - {entry['area']:,.0f}")
        total["cells"] += cells
        total["flops"] += entry["flops"]
        total["macros"] += entry["macros"]
        total["area"] += entry["area"]
    print(f"   * - Total\n     - {total['cells']:,}\n     - {total['flops']:,}\n"
          f"     - {total['macros']}\n     - {total['area']:,.0f}")


if __name__ == "__main__":
    main()
