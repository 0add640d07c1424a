# =============================================================================
# sta.tcl : slow-corner timing of the synthesized pdm_top
# =============================================================================

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------
set netlist   $::env(PDM_STA_NETLIST)
set sdc_file  $::env(PDM_STA_SDC)
set lib_files $::env(PDM_STA_LIBS)
set top       $::env(PDM_STA_TOP)
set max_paths 20

# Macro gets the ns library, so standard cells go first to keep ps as the
# reporting unit.
set std_libs   [lsearch -all -inline -not $lib_files *fakeregfile*]
set macro_libs [lsearch -all -inline $lib_files *fakeregfile*]
if {[llength $std_libs] == 0 || [llength $macro_libs] == 0} {
  puts "PDM_STA_ERROR library list lacks standard cells or macros"
  exit 1
}

foreach lib [concat $std_libs $macro_libs] {
  read_liberty $lib
}
read_verilog $netlist
link_design $top
read_sdc $sdc_file
set_cmd_units -time ps -capacitance fF

# -----------------------------------------------------------------------------
# Reset tree
# -----------------------------------------------------------------------------
# The synchronizer output reaches every flop as one unbuffered net until the
# layout builds its tree. Its release is still timed, with the net load set to
# that of a tree root (reset_root_ff) in place of the summed pin load.
set reset_root_ff 5.0
set reset_net [get_nets -of_objects [get_pins u_regs/rst_n]]
if {[llength $reset_net] != 1} {
  puts "PDM_STA_ERROR reset tree net not found"
  exit 1
}
set_load -subtract_pin_load $reset_root_ff $reset_net

# -----------------------------------------------------------------------------
# Unit of an instance path
# -----------------------------------------------------------------------------
proc unit_of {name} {
  set name [string map {\\ {}} $name]
  if {[regexp {^g_port\[(\d+)\][./]u_port} $name -> port]} {
    return "port$port"
  }
  if {[regexp {^u_arb(\d)} $name -> chan]} {
    return "arb$chan"
  }
  if {[regexp {^u_chan(\d)[./]u_([a-z]+)} $name -> chan sub]} {
    if {$sub eq "sched"} {
      if {[regexp {^u_chan\d[./]u_sched[./]u_(pick|adm|age)[./]} $name -> leaf]} {
        return "chan$chan/sched/$leaf"
      }
      return "chan$chan/sched"
    }
    return "chan$chan/$sub"
  }
  if {[regexp {^u_chan(\d)} $name -> chan]} {
    return "chan$chan"
  }
  if {[regexp {^u_(regs|fsw|rst_sync)} $name -> unit]} {
    return $unit
  }
  return "top"
}

proc pin_owner {pin} {
  set name [get_full_name $pin]
  if {[get_property $pin is_port]} {
    return "port:$name"
  }
  return [get_full_name [get_cells -of_objects $pin]]
}

# Combinational stages between launch and capture, counted as cell outputs
proc logic_depth {path_end} {
  set depth 0
  set first 1
  foreach point [get_property $path_end points] {
    set pin [get_property $point pin]
    if {[get_property $pin is_port]} {
      set first 0
      continue
    }
    if {[get_property $pin direction] ne "output"} {
      continue
    }
    if {$first} {
      set first 0
      continue
    }
    incr depth
  }
  return $depth
}

# -----------------------------------------------------------------------------
# Setup checks
# -----------------------------------------------------------------------------
puts "PDM_SECTION check_setup"
check_setup -verbose -unconstrained_endpoints -multiple_clock -no_clock \
  -loops -generated_clocks

# -----------------------------------------------------------------------------
# Slack summary
# -----------------------------------------------------------------------------
puts "PDM_SECTION summary"
set reset_driver [get_pins -of_objects $reset_net -filter "direction == output"]
puts "PDM_RESET_NET [get_full_name $reset_net] [get_full_name $reset_driver]"
set wns [sta::worst_slack_cmd max]
set tns [sta::total_negative_slack_cmd max]
puts [format "PDM_WNS_PS %.1f" [expr {$wns * 1e12}]]
puts [format "PDM_TNS_PS %.1f" [expr {$tns * 1e12}]]
# Path ends are freed by the next search, so each is read out at once.
set path_groups {clk asynchronous}
set endpoint_count 0
set failing 0
array set unit_ends {}
array set unit_fail {}
array set unit_worst {}
foreach group $path_groups {
  foreach path_end [find_timing_paths -path_delay max -path_group $group \
    -group_path_count 1000000 -endpoint_path_count 1] {
    set unit [unit_of [pin_owner [get_property $path_end endpoint]]]
    set slack [get_property $path_end slack]
    set key "$unit $group"
    if {![info exists unit_ends($key)]} {
      set unit_ends($key) 0
      set unit_fail($key) 0
      set unit_worst($key) $slack
    }
    incr endpoint_count
    incr unit_ends($key)
    if {$slack < 0} {
      incr failing
      incr unit_fail($key)
    }
    if {$slack < $unit_worst($key)} {
      set unit_worst($key) $slack
    }
  }
}
puts "PDM_ENDPOINTS $endpoint_count"
puts "PDM_FAILING_ENDPOINTS $failing"

# -----------------------------------------------------------------------------
# Endpoints by unit
# -----------------------------------------------------------------------------
puts "PDM_SECTION endpoints_by_unit"
puts [format "%-22s %-12s %10s %10s %12s" unit group endpoints failing worst_ps]
foreach key [lsort [array names unit_ends]] {
  lassign $key unit group
  puts [format "%-22s %-12s %10d %10d %12.1f" $unit $group $unit_ends($key) \
    $unit_fail($key) $unit_worst($key)]
}

# -----------------------------------------------------------------------------
# Worst paths
# -----------------------------------------------------------------------------
proc path_row {rank path_end} {
  set start_pin [get_property $path_end startpoint]
  set end_pin   [get_property $path_end endpoint]
  return [format "%-4d %9.1f %6d %-22s %-22s %s -> %s" $rank \
    [get_property $path_end slack] [logic_depth $path_end] \
    [unit_of [pin_owner $start_pin]] [unit_of [pin_owner $end_pin]] \
    [get_full_name $start_pin] [get_full_name $end_pin]]
}

set row_format "%-4s %9s %6s %-22s %-22s %s"
puts "PDM_SECTION worst_paths"
set worst [lrange [find_timing_paths -path_delay max -group_path_count $max_paths \
  -endpoint_path_count 1 -sort_by_slack] 0 [expr {$max_paths - 1}]]
puts [format $row_format rank slack_ps depth start_unit end_unit \
  "startpoint -> endpoint"]
set rank 0
foreach path_end $worst {
  incr rank
  puts [path_row $rank $path_end]
}

# Worst register path of every start and end unit pair
puts "PDM_SECTION worst_by_unit_pair"
array set pair_path {}
set pair_order {}
foreach path_end [find_timing_paths -path_delay max -path_group clk \
  -group_path_count 1000000 -endpoint_path_count 1 -sort_by_slack] {
  set pair "[unit_of [pin_owner [get_property $path_end startpoint]]] \
    [unit_of [pin_owner [get_property $path_end endpoint]]]"
  if {![info exists pair_path($pair)]} {
    set pair_path($pair) [path_row [expr {[llength $pair_order] + 1}] $path_end]
    lappend pair_order $pair
  }
}
puts [format $row_format rank slack_ps depth start_unit end_unit \
  "startpoint -> endpoint"]
foreach pair $pair_order {
  puts $pair_path($pair)
}

puts "PDM_SECTION path_detail"
report_checks -path_delay max -group_path_count 1 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1

# -----------------------------------------------------------------------------
# Cells and macros by unit
# -----------------------------------------------------------------------------
puts "PDM_SECTION cells_by_unit"
array set unit_cells {}
array set macro_cells {}
set leaf_total 0
foreach inst [get_cells -hierarchical *] {
  set cell [get_property $inst liberty_cell]
  if {$cell eq ""} {
    continue
  }
  incr leaf_total
  set unit [unit_of [get_full_name $inst]]
  if {![info exists unit_cells($unit)]} {
    set unit_cells($unit) 0
  }
  incr unit_cells($unit)
  set ref [get_property $inst ref_name]
  if {[string match fakeregfile_* $ref]} {
    if {![info exists macro_cells($ref)]} {
      set macro_cells($ref) 0
    }
    incr macro_cells($ref)
  }
}
puts [format "%-22s %10s" unit cells]
foreach unit [lsort [array names unit_cells]] {
  puts [format "%-22s %10d" $unit $unit_cells($unit)]
}
puts "PDM_CELLS_TOTAL $leaf_total"

puts "PDM_SECTION macros"
foreach ref [lsort [array names macro_cells]] {
  puts [format "PDM_MACRO %-22s %4d" $ref $macro_cells($ref)]
}

puts "PDM_SECTION end"
exit 0
