#!/usr/bin/env python3
"""Fail on any net bit that Yosys left driven by a constant x."""

import json
import sys

# read_slang ties a variable that nothing assigns to 'x instead of leaving it
# without a driver, so Yosys check never reports it. We look for those bits.
with open(sys.argv[1]) as netlist:
    design = json.load(netlist)

undriven = []
for module_name, module in design["modules"].items():
    for net_name, net in module["netnames"].items():
        bits = [i for i, bit in enumerate(net["bits"]) if bit == "x"]
        if bits and not net_name.startswith("$"):
            undriven.append(f"{module_name}.{net_name} bits {bits}")

for line in undriven:
    print(f"undriven: {line}")
if undriven:
    print(f"{len(undriven)} undriven nets")
    sys.exit(1)
