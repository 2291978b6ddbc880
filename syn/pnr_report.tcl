# Figures of the routed block at each corner, read by syn/pnr_report.py

set results $::env(RESULTS_DIR)

define_corners WC BC
foreach corner {WC BC} {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# Cells and area without fill and tap cells
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts [format "cells %d" $cells]
puts [format "area %.3f" $area]
set core [$block getCoreArea]
puts [format "core_area %.3f" [expr {double([$core dx]) * [$core dy] / ($dbu * $dbu)}]]

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts "unrouted $unrouted"

# Worst slack of every path group per corner, then the worst path in full
foreach corner {WC BC} {
  foreach {check delay} {setup max hold min} {
    puts "== $check $corner"
    report_checks -scenes $corner -path_delay $delay -group_path_count 1 -format end -digits 1
    puts "== $check $corner path"
    report_checks -scenes $corner -path_delay $delay -format full -fields {fanout} -digits 1
    puts "== end"
  }
}
