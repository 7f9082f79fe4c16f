# Setup and hold per corner, cells and routed nets, read by check_layout.py
foreach corner $::env(CORNERS) {
  foreach {check side} {setup -max hold -min} {
    puts [format "layout-figure %s %s ws %.2f tns %.2f" $corner $check \
            [worst_slack $side -corner $corner] [total_negative_slack $side -corner $corner]]
  }
}

set cells 0
set macros 0
foreach inst [[ord::get_db_block] getInsts] {
  switch [[$inst getMaster] getType] {
    CORE { incr cells }
    BLOCK { incr macros }
  }
}
puts "layout-figure cells $cells macros $macros"

# A net that joins two or more pins must carry wires
set routed 0
set open 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  if {[$net getWire] ne "NULL"} { incr routed } else { incr open }
}
puts "layout-figure nets routed $routed open $open"
