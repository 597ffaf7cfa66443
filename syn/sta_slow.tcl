# =============================================================================
# sta_slow.tcl : pre-layout setup timing at the slow corner
# =============================================================================
set lib_ref $::env(PDK_ROOT)/ihp-sg13g2/libs.ref

# -----------------------------------------------------------------------------
# Libraries and netlist
# -----------------------------------------------------------------------------
read_liberty $lib_ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
foreach macro {RM_IHPSG13_1P_1024x64_c2_bm_bist RM_IHPSG13_1P_2048x64_c2_bm_bist
    RM_IHPSG13_2P_1024x32_c2_bm_bist} {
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
# On the whole block, the worst path through each port of each unit, its ports
# grouped by name with the bit index dropped. A path through a unit port
# starts or ends outside that unit, so these are the paths between units and
# to the block's own ports.
proc owner_name {name} {
  if {[regexp {^(u_[^/.]+)/} $name -> instance]} {
    return $instance
  }
  return top
}

proc worst_through {args} {
  set path_ends [find_timing_paths -path_delay max {*}$args]
  if {[llength $path_ends] == 0} {
    return {}
  }
  set path_end [lindex $path_ends 0]
  return [list [get_property $path_end slack] \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

proc print_path {label worst} {
  if {$worst eq {}} {
    puts [format "  %-40s %8s" $label "no path"]
  } else {
    lassign $worst slack from to
    puts [format "  %-40s %8.3f  %s -> %s" $label $slack $from $to]
  }
}

if {[info exists ::env(UNIT_INSTANCES)] && $::env(UNIT_INSTANCES) ne ""} {
  set between {}
  puts "worst path through each unit port"
  foreach instance $::env(UNIT_INSTANCES) {
    set groups {}
    foreach pin [get_pins $instance/*] {
      set port [string range [get_full_name $pin] [string length $instance/] end]
      regsub {\[[0-9]+\]$} $port {} port
      dict lappend groups $port $pin
    }
    foreach port [lsort [dict keys $groups]] {
      if {$port in {i_clk i_rst_n}} {
        continue
      }
      set worst [worst_through -through [dict get $groups $port]]
      print_path $instance/$port $worst
      if {$worst ne {}} {
        lassign $worst slack from to
        set pair "[owner_name $from] [owner_name $to]"
        if {![dict exists $between $pair] || $slack < [dict get $between $pair]} {
          dict set between $pair $slack
        }
      }
    }
  }

  puts "worst slack between units"
  dict for {pair slack} $between {
    puts [format "  %-16s %-16s %8.3f" {*}$pair $slack]
  }
}

# Unit boundaries that pass logic without a register on either side
if {$::env(DESIGN_NAME) eq "tdv_top"} {
  puts "combinational unit boundaries"
  foreach {label patterns} {
    "tr_step o_tr_take"                {u_tr_step/o_tr_take}
    "guard o_drain_start"              {u_guard/o_drain_start}
    "intake o_drain_rd_data"           {u_intake/o_drain_rd_data*}
    "intake o_tr_rd_data"              {u_intake/o_tr_rd_data*}
    "intake o_slot_busy"               {u_intake/o_slot_busy*}
    "guard o_valid"                    {u_guard/o_valid}
    "guard o_marker"                   {u_guard/o_marker}
    "adapt i_cmd_stop to o_coef_wr_en" {u_adapt/i_cmd_stop u_adapt/o_coef_wr_en}
    "intake i_tr_rd_en"                {u_intake/i_tr_rd_en}
    "intake i_tr_rd_pair"              {u_intake/i_tr_rd_pair*}
    "intake i_tr_wr_en"                {u_intake/i_tr_wr_en}
    "intake i_tr_wr_pair"              {u_intake/i_tr_wr_pair*}
    "intake i_drain_rd_en"             {u_intake/i_drain_rd_en}
    "intake i_drain_rd_addr"           {u_intake/i_drain_rd_addr*}
  } {
    set through {}
    foreach pattern $patterns {
      lappend through -through [get_pins $pattern]
    }
    print_path $label [worst_through {*}$through]
  }
  foreach pin {u_tr_step/o_tr_take u_guard/o_drain_start u_guard/o_valid u_guard/o_marker
      u_adapt/o_coef_wr_en} {
    report_checks -path_delay max -through [get_pins $pin] -digits 3
  }
}
