# Slow-corner timing of the synthesized netlist

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(TOP)
read_sdc $::env(SDC_FILE)

# The reset tree is still unbuffered before placement, so only data pins are timed here
set sta_recovery_removal_checks_enabled 0

puts "== critical path"
report_checks -path_delay max -group_path_count 1 -format full_clock_expanded \
  -fields {slew cap fanout} -digits 1

set setup_slack [worst_slack -max]
set cell_count [llength [get_cells *]]

puts "== summary"
puts [format "worst setup slack %.1f ps" $setup_slack]
report_tns -digits 1
puts "cell count $cell_count"

if {$setup_slack < 0} {
  puts "FAIL: negative setup slack"
  exit 1
}
