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
