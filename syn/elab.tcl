# =============================================================================
# elab.tcl : structural checks of the whole design in Yosys
# =============================================================================

yosys -import

set top   [lindex $argv 0]
set flist [lindex $argv 1]
set libs  [lrange $argv 2 end]

# Macro views
foreach lib $libs {
  read_liberty -lib $lib
}

# Design
read_slang --top $top -f $flist
hierarchy -check -top $top
yosys proc

# No latch may survive process lowering
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Undriven, multiply driven and combinational loops, across the hierarchy
flatten
check -assert
