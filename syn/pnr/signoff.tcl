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

# port paths, the latest at WC and the earliest at BC, from the clock pin of the
# launching register to an output, and from an input to the register it reaches
proc port_paths {min_max corner args} {
  set ends [find_timing_paths {*}$args -path_delay $min_max -corner $corner \
    -group_path_count 100000 -endpoint_path_count 1]
  set rows {}
  foreach end $ends {
    set points [get_property $end points]
    set start [get_property [lindex $points 0] pin]
    set start_arrival [get_property [lindex $points 0] arrival]
    set arrival [get_property [lindex $points end] arrival]
    lappend rows [list $start [get_property $end endpoint] $start_arrival $arrival \
      [get_property $end slack]]
  }
  return $rows
}

set ports [open [file join $::env(REPORTS_DIR) ports.txt] w]
set port_figures {}
foreach {min_max corner clock_arrival} {max WC arrival_max_rise min BC arrival_min_rise} {
  set name [expr {$min_max eq "max" ? "output latest" : "output earliest"}]
  foreach row [port_paths $min_max $corner -from [all_registers -clock_pins] -to [all_outputs]] {
    lassign $row start end start_arrival arrival slack
    set clock_pin [get_pins -of_objects [get_cells -of_objects $start] \
      -filter "direction == input && is_clock"]
    set delay [expr {$arrival - [get_property $clock_pin $clock_arrival]}]
    puts $ports [format "output %s %s %s %.1f %.1f" $corner [get_full_name $end] \
      [get_full_name $clock_pin] $delay $slack]
    if {![dict exists $port_figures $name] || ($min_max eq "max") == ($delay > [dict get $port_figures $name])} {
      dict set port_figures $name $delay
    }
  }
}
foreach row [port_paths max WC -from [all_inputs -no_clocks]] {
  lassign $row start end start_arrival arrival slack
  if {[get_property $end is_port]} {
    continue
  }
  set delay [expr {$arrival - $start_arrival}]
  puts $ports [format "input WC %s %s %.1f %.1f" [get_full_name $start] [get_full_name $end] \
    $delay $slack]
  if {![dict exists $port_figures "input latest"] || $delay > [dict get $port_figures "input latest"]} {
    dict set port_figures "input latest" $delay
  }
}
close $ports
dict for {name delay} $port_figures {
  puts $signoff [format "%s %.1f" $name $delay]
}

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
