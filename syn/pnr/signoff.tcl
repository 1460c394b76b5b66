# sign-off figures of the routed block, written to signoff.txt in the reports folder
set signoff_file [file join $::env(REPORTS_DIR) signoff.txt]
set signoff [open $signoff_file w]

# slack at each corner, with the extracted parasitics
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set slack [worst_slack $min_max -corner $corner]
    puts $signoff [format "slack %s %s %.1f" $check $corner $slack]
  }
}

# clock insertion at the registers, the latest over corners and the earliest
set insertion_late 0
set insertion_early 1e9
foreach pin [all_registers -clock_pins] {
  set insertion_late [expr {max($insertion_late, [get_property $pin arrival_max_rise])}]
  set insertion_early [expr {min($insertion_early, [get_property $pin arrival_min_rise])}]
}
puts $signoff [format "insertion latest %.1f" $insertion_late]
puts $signoff [format "insertion earliest %.1f" $insertion_early]

# buffers left by hold repair, which names them hold and a number
set hold_buffers 0
foreach inst [[ord::get_db_block] getInsts] {
  if { [regexp {^hold[0-9]+$} [$inst getName]] } {
    incr hold_buffers
  }
}
puts $signoff "hold_buffers $hold_buffers"

# signal nets with two or more pins and no wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  } else {
    incr routed
  }
}
puts $signoff "nets_routed $routed"
puts $signoff "nets_unrouted $unrouted"

# violations left by the detailed router in its last iteration
set drc_count 0
set drc_lines 0
set drc_report [open [file join $::env(REPORTS_DIR) 5_route_drc.rpt] r]
while { [gets $drc_report line] >= 0 } {
  if { [string trim $line] ne "" } {
    incr drc_lines
  }
  if { [string match "violation type:*" [string trim $line]] } {
    incr drc_count
  }
}
close $drc_report

# a report with text but no violation in the expected form is left unread, not passed
if { $drc_lines > 0 && $drc_count == 0 } {
  set drc_count unread
}
puts $signoff "router_drc $drc_count"

close $signoff
