# =============================================================================
# report_corners.tcl : routed timing, area and power by corner
# =============================================================================
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

proc figure {report name value} {
  puts $report [format "%-16s %s" $name $value]
}

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
# Setup is signed off at the slow corner and hold at the fast one, and the
# other two checks are kept for reference.
foreach {check min_max corner} {
  setup -max slow
  hold  -min fast
  setup -max fast
  hold  -min slow
} {
  set wns [sta::worst_slack $min_max -corner $corner]
  set tns [sta::total_negative_slack $min_max -corner $corner]
  figure $report "${check}_wns_$corner" [format %.3f $wns]
  figure $report "${check}_tns_$corner" [format %.3f $tns]
}

# -----------------------------------------------------------------------------
# Paths between parts
# -----------------------------------------------------------------------------
# A unit laid out over routed parts (PART_CELLS) also gives its worst setup
# and hold slack from an output pin of one part to an input pin of another,
# and those two paths in full in 6_parts.rpt.
if {[info exists ::env(PART_CELLS)]} {
  set part_outputs {}
  set part_inputs {}
  foreach inst [[ord::get_db_block] getInsts] {
    if {[[$inst getMaster] getType] ne "BLOCK"} {
      continue
    }
    foreach iterm [$inst getITerms] {
      set net [$iterm getNet]
      if {$net eq "NULL" || [$net getSigType] ne "SIGNAL"} {
        continue
      }
      set pin [get_pins [$inst getName]/[[$iterm getMTerm] getName]]
      if {[$iterm isOutputSignal]} {
        lappend part_outputs $pin
      } elseif {[$iterm isInputSignal]} {
        lappend part_inputs $pin
      }
    }
  }

  set paths $::env(REPORTS_DIR)/6_parts.rpt
  file delete $paths
  foreach {check min_max corner} {
    setup max slow
    hold  min fast
  } {
    set ends [find_timing_paths -path_delay $min_max -corner $corner \
      -through $part_outputs -through $part_inputs]
    if {[llength $ends] == 0} {
      error "report corners: no path between parts"
    }
    figure $report "${check}_parts_$corner" [format %.3f [get_property [lindex $ends 0] slack]]
    report_checks -path_delay $min_max -corner $corner -through $part_outputs \
      -through $part_inputs -fields {fanout cap slew} -digits 3 >> $paths
  }
}

# -----------------------------------------------------------------------------
# Area
# -----------------------------------------------------------------------------
set block [ord::get_db_block]
set die  [$block getDieArea]
set core [$block getCoreArea]
set dbu  [$block getDbUnitsPerMicron]
set die_um2  [expr {double([$die dx]) * [$die dy] / $dbu / $dbu}]
set core_um2 [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

# Fill, tap and decap cells are physical only, so they are counted apart.
set cells 0
set macros 0
set cell_um2 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set type [$master getType]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {$type eq "BLOCK"} {
    incr macros
    set cell_um2 [expr {$cell_um2 + $area}]
  } elseif {$type eq "CORE" && ![string match {sg13g2_decap*} [$master getName]]} {
    incr cells
    set cell_um2 [expr {$cell_um2 + $area}]
  }
}

figure $report die_um2     [format %.1f $die_um2]
figure $report core_um2    [format %.1f $core_um2]
figure $report cell_um2    [format %.1f $cell_um2]
figure $report utilization [format %.1f [expr {100.0 * $cell_um2 / $core_um2}]]
figure $report cells       $cells
figure $report macros      $macros

# -----------------------------------------------------------------------------
# Power
# -----------------------------------------------------------------------------
# Vectorless, with the default input activity of the timer.
foreach corner $::env(CORNERS) {
  set total [lindex [sta::design_power [sta::find_scene $corner]] 3]
  figure $report power_w_$corner [format %.4e $total]
}

close $report
