source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set summary [open $::env(REPORTS_DIR)/signoff.txt w]

# nets with two or more pins and no wire
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
    puts "unrouted [$net getName]"
  }
}
puts $summary "signal_nets $signal_nets"
puts $summary "unrouted_nets $unrouted_nets"

# router drc from the last detailed route iteration
set drc_count 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {[file exists $drc_file]} {
  set handle [open $drc_file]
  foreach line [split [read $handle] "\n"] {
    if {[string match "violation type:*" [string trim $line]]} {
      incr drc_count
    }
  }
  close $handle
} else {
  set drc_count missing
}
puts $summary "route_drc $drc_count"

# slack per corner
foreach corner $::env(CORNERS) {
  foreach {kind delay} {setup max hold min} {
    set slack [format %.2f [worst_slack -$delay -corner $corner]]
    set tns [format %.2f [total_negative_slack -$delay -corner $corner]]
    puts $summary "${kind}_slack_$corner $slack"
    puts $summary "${kind}_tns_$corner $tns"
  }
  report_checks -scenes $corner -path_delay max -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -scenes $corner -path_delay min -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}

# ports without both a minimum and a maximum delay
set handle [open $::env(RESULTS_DIR)/6_final.sdc]
set delayed(min) {}
set delayed(max) {}
foreach line [split [read $handle] "\n"] {
  if {![regexp {^set_(input|output)_delay} $line]} {
    continue
  }
  foreach {match names} [regexp -all -inline {\[get_ports \{([^\}]+)\}\]} $line] {
    foreach limit {min max} {
      if {[string match "* -$limit *" $line]} {
        lappend delayed($limit) {*}$names
      }
    }
  }
}
close $handle
set undelayed 0
foreach port [concat [all_inputs -no_clocks] [all_outputs]] {
  set name [get_full_name $port]
  if {$name ni $delayed(min) || $name ni $delayed(max)} {
    incr undelayed
    puts "no min and max delay on $name"
  }
}
puts $summary "ports_without_min_max $undelayed"
close $summary
