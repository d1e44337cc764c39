# gatesyn tools/synth.tcl TOP OUT_DIR SDC FILELIST [NAME=VALUE ..]

set top [lindex $argv 0]
set out_dir [lindex $argv 1]
set sdc [lindex $argv 2]
set filelist [lindex $argv 3]
set parameters [lrange $argv 4 end]

set platform $::env(FLOW_HOME)/platforms/asap7
set lib_dir $platform/lib/NLDM
set corner SS
set macros {fakeram7_2048x39 fakeram7_256x32 fakeram7_256x256 fakeram7_128x64}

# file lists: sources, nested -f lists and +define+ lines
proc read_filelist {path} {
  global sources defines
  set handle [open $path]
  foreach line [split [read $handle] "\n"] {
    set line [string trim [regsub {//.*$} $line ""]]
    if {$line eq ""} {
      continue
    } elseif {[regexp {^-f\s+(\S+)$} $line -> nested]} {
      read_filelist $nested
    } elseif {[regexp {^\+define\+(\S+)$} $line -> name]} {
      lappend defines $name
    } elseif {[regexp {^[^-+]\S*$} $line]} {
      lappend sources $line
    } else {
      error "$path: cannot read '$line'"
    }
  }
  close $handle
}

set sources {}
set defines {STG_ASAP7_MACROS}
read_filelist $filelist
read_filelist rtl/stg_macros.f

# slow corner, regular threshold; the first library sets the time unit, so macros go last
foreach group {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
               OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
               SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$group
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

set options [list -top $top]
foreach name $defines {
  lappend options -define $name
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}
set_design_rules -same_polarity
set_thread_count [expr {[info exists ::env(SYNTH_THREADS)] ? $::env(SYNTH_THREADS) : 1}]
read_rtl {*}$options $sources
link_design $top

# constraints run as script commands, so that a line that fails stops the run instead of being
# passed over with a warning
source $sdc

synthesize -effort 2

file mkdir $out_dir
report_results > $out_dir/results.rpt
report_wns -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_count 20 -format end > $out_dir/endpoints.rpt
report_checks -path_count 5 > $out_dir/paths.rpt
report_checks -path_count 5000 -slack_max 300 -format end > $out_dir/near.rpt
report_checks -path_count 10 -format end -from [get_clocks clk_host] -to [get_clocks clk_core] \
  > $out_dir/host_to_core.rpt
report_checks -path_count 10 -format end -from [get_clocks clk_core] -to [get_clocks clk_host] \
  > $out_dir/core_to_host.rpt
report_cell_usage > $out_dir/cells.rpt
report_memories > $out_dir/memories.rpt
write_verilog $out_dir/$top.v
