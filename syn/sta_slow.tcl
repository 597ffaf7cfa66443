# =============================================================================
# sta_slow.tcl : pre-layout setup timing at the slow corner
# =============================================================================
set lib_ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# -----------------------------------------------------------------------------
# Libraries and netlist
# -----------------------------------------------------------------------------
read_liberty $lib_ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro {RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist
    RM_IHPSG13_2P_1024x32_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist} {
  read_liberty $lib_ref/sg13g2_sram/lib/${macro}_slow_1p08V_125C.lib
}
foreach netlist $::env(NETLIST) {
  read_verilog $netlist
}
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)

# The reset net is buffered only at placement, so its paths are left out of
# this pre-layout check.
if {[llength [get_ports -quiet i_rst_n]]} {
  set_false_path -from [get_ports i_rst_n]
}

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
report_worst_slack -max -digits 3
report_tns -digits 3
report_checks -path_delay max -group_path_count 40 -format end -digits 3

# Worst path of each of the five worst endpoint groups, a group being one
# register or port with its bit index dropped. The pins are collected first
# because a new search frees the path ends of the last one.
set groups {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 50000] {
  set pin [get_property $path_end endpoint]
  set name [get_full_name $pin]
  regsub {\$_.*$} $name {} group
  regsub -all {\[[0-9]+\]} $group {} group
  if {![dict exists $groups $group]} {
    dict set groups $group $pin
  }
  if {[dict size $groups] == 5} {
    break
  }
}

foreach pin [dict values $groups] {
  report_checks -path_delay max -to $pin -fields {fanout} -digits 3
}

# -----------------------------------------------------------------------------
# Paths between units
# -----------------------------------------------------------------------------
# On the whole block, a path between units starts and ends under different
# top-level instances, a port or a top-level register counting as the top.
proc owner {pin} {
  set name [get_full_name $pin]
  if {[regexp {^(u_[^/.]+)/} $name -> instance]} {
    return $instance
  }
  return top
}

if {$::env(DESIGN_NAME) eq "tdv_top"} {
  set between {}
  foreach path_end [find_timing_paths -path_delay max -group_path_count 200000 -endpoint_path_count 1] {
    set from [owner [get_property $path_end startpoint]]
    set to [owner [get_property $path_end endpoint]]
    if {$from ne $to && ![dict exists $between "$from $to"]} {
      dict set between "$from $to" [get_property $path_end slack]
    }
  }
  puts "worst slack between units"
  dict for {pair slack} $between {
    puts [format "  %-16s %-16s %8.3f" {*}$pair $slack]
  }
}
