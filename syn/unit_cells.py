#!/usr/bin/env python3
"""Cells per unit of bvr_top from the statistics of a hierarchical synthesis."""

import re
import sys
from collections import defaultdict

HEADER = re.compile(r"^=== ([^$ ]+)(?:\$(\S+))? ===$")
CELLS = re.compile(r"^\s*(\d+)\s+\S+\s+cells$")


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: unit_cells.py synth_stat.txt")
    units = defaultdict(int)
    module = None
    path = None
    found = 0
    with open(sys.argv[1]) as stat:
        for line in stat:
            header = HEADER.match(line.strip())
            if header:
                module, path = header.groups()
                path = path or module
                continue
            cells = CELLS.match(line)
            if cells and path is not None:
                # The unit is the first instance below bvr_top, generate scopes left out
                names = [name for name in path.split(".")[1:] if not name.startswith("g_")]
                units[names[0] if names else module] += int(cells.group(1))
                found += 1
                path = None
    if found == 0:
        sys.exit(f"no module statistics in {sys.argv[1]}")
    width = max(len(name) for name in units)
    for name, cells in sorted(units.items(), key=lambda item: -item[1]):
        print(f"{name:<{width}}  {cells:>7}")
    print(f"{'total':<{width}}  {sum(units.values()):>7}")


if __name__ == "__main__":
    main()
