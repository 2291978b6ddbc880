#!/usr/bin/env bash
# Two-state Verilog models of the flow's Liberty cells, for the netlist in Verilator
# Usage: cell_models.sh OUTPUT NETLIST TOP LIBERTY_FILE...
set -euo pipefail

output=$1
netlist=$2
top=$3
shift 3
test $# -gt 0 || { echo "cell_models.sh: no Liberty files given" >&2; exit 1; }

# Each cell's function and ff or latch group becomes a module. Cells whose
# outputs have no function are left out (the clock gates, whose state is a
# statetable). The check below fails if the netlist uses one of them.
script=""
for lib in "$@"; do
  test -f "$lib" || { echo "cell_models.sh: $lib not found" >&2; exit 1; }
  script+="read_liberty -ignore_miss_func $lib; "
done
yosys -q -l "$output.log" -p "$script write_verilog -noattr $output"

# Every cell type of the netlist must have a model
yosys -q -l "$output.check.log" -p "read_verilog $output; read_verilog $netlist; hierarchy -check -top $top"
