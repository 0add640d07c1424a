# =============================================================================
# pnr_sta.tcl : routed unit timing per corner and unrouted nets
# =============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file $::env(REPORTS_DIR)/7_corners.rpt
set out [open $report_file w]

# -----------------------------------------------------------------------------
# Parasitics
# -----------------------------------------------------------------------------
# The extracted SPEF of the finish step is read for every corner. Without it
# the global route estimate stands in, and the report says which was used.
set_propagated_clock [all_clocks]
set spef $::env(RESULTS_DIR)/6_final.spef
if {[file exists $spef]} {
  foreach name [get_scenes] {
    read_spef -corner $name $spef
  }
  puts $out "PDM_PARASITICS spef"
} else {
  estimate_parasitics -global_routing
  puts $out "PDM_PARASITICS global_route"
}

# -----------------------------------------------------------------------------
# Unrouted nets
# -----------------------------------------------------------------------------
# A signal net with two or more pins and no wire is unrouted.
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "PDM_SECTION routing"
puts $out "PDM_SIGNAL_NETS $signal_nets"
puts $out "PDM_UNROUTED_NETS $unrouted"

# -----------------------------------------------------------------------------
# Slack per corner
# -----------------------------------------------------------------------------
# Register paths are in the clock's group and the release of the asynchronous
# clears in the asynchronous group. Every endpoint of a group is read, so a
# group with no endpoint shows as zero checks.
puts $out "PDM_SECTION timing"
puts $out [format "%-6s %-9s %10s %12s %12s %10s" corner check endpoints worst_ps tns_ps failing]
set check_groups {
  setup    max clk
  hold     min clk
  recovery max asynchronous
  removal  min asynchronous
}
foreach name [get_scenes] {
  foreach {check delay group} $check_groups {
    set endpoints 0
    set failing 0
    set worst 1e30
    set tns 0.0
    foreach path_end [find_timing_paths -scenes $name -path_delay $delay \
      -path_group $group -group_path_count 1000000 -endpoint_path_count 1] {
      # Path slack reads in the platform time unit, picoseconds
      set slack [get_property $path_end slack]
      incr endpoints
      if {$slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        incr failing
        set tns [expr {$tns + $slack}]
      }
    }
    puts $out [format "%-6s %-9s %10d %12.1f %12.1f %10d" $name $check $endpoints \
      $worst $tns $failing]
  }
}

puts $out "PDM_SECTION end"
close $out
puts "pnr_sta: wrote $report_file"
