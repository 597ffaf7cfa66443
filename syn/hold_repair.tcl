# =============================================================================
# hold_repair.tcl : buffer cap and macro margin of the hold repairs
# =============================================================================

# -----------------------------------------------------------------------------
# Macro pins
# -----------------------------------------------------------------------------
proc macro_hold_cells {} {
  set cells {}
  foreach cell [get_cells -hierarchical *] {
    set lib_cell [get_lib_cells -quiet -of_objects $cell]
    if {$lib_cell ne "" && [get_property $lib_cell is_memory]} {
      lappend cells $cell
    }
  }
  return $cells
}

# Only the pins that a clock reaches, which leaves out the tied BIST clocks
proc macro_hold_clock_pins {cells} {
  set pins {}
  foreach pin [get_pins -of_objects $cells -filter "direction == input"] {
    if {[get_property $pin is_clock] && [llength [get_property $pin clocks]] > 0} {
      lappend pins $pin
    }
  }
  return $pins
}

proc macro_hold_data_pins {cells} {
  set pins {}
  foreach pin [get_pins -of_objects $cells -filter "direction == input"] {
    if {![get_property $pin is_clock] && [get_property $pin slack_min] < 1e29} {
      lappend pins $pin
    }
  }
  return $pins
}

proc macro_hold_worst {pins} {
  set worst 1e30
  foreach pin $pins {
    set worst [expr {min($worst, [get_property $pin slack_min])}]
  }
  return $worst
}

# -----------------------------------------------------------------------------
# Repair wrapper
# -----------------------------------------------------------------------------
# The flow's helper is wrapped for the repairs after the clock tree and after
# global route. The flow caps the buffers of a repair at 20 % of the
# instances, which the hold uncertainty of the constraints exceeds on
# register files and shift chains, so the cap is HOLD_BUFFER_PERCENT unless
# the caller gives its own.
# With MACRO_HOLD_MARGIN set, the macro inputs get that margin while a repair
# runs, and four more buffers for every timed macro input, because those
# buffers follow the macro pin count and not the instance count. The SDC that
# each stage writes never holds the margin.
if {[info commands flow_repair_timing_helper] eq ""} {
  rename repair_timing_helper flow_repair_timing_helper
}

proc repair_timing_helper {args} {
  set cap $::env(HOLD_BUFFER_PERCENT)
  set given [lsearch -exact $args -max_buffer_percent]
  if {$given >= 0} {
    set cap  [lindex $args [expr {$given + 1}]]
    set args [lreplace $args $given [expr {$given + 1}]]
  }
  if {![info exists ::env(MACRO_HOLD_MARGIN)] || $::env(MACRO_HOLD_MARGIN) eq ""} {
    puts [format "Hold repair buffer cap %d %%" $cap]
    flow_repair_timing_helper -max_buffer_percent $cap {*}$args
    return
  }

  set margin $::env(MACRO_HOLD_MARGIN)
  if {$margin < 0.3} {
    error "MACRO_HOLD_MARGIN $margin is below the clock's hold uncertainty of 0.3 ns"
  }
  set cells  [macro_hold_cells]
  set clocks [macro_hold_clock_pins $cells]
  if {[llength $clocks] == 0} {
    error "MACRO_HOLD_MARGIN is set but no SRAM macro clock pin was found"
  }
  set data  [macro_hold_data_pins $cells]
  set insts [llength [[ord::get_db_block] getInsts]]
  set cap   [expr {min(100, $cap + int(ceil(400.0 * [llength $data] / $insts)))}]

  puts [format "Macro hold margin %.3f ns on %d clock pins of %d macros, %d timed inputs, buffer cap %d %%" \
    $margin [llength $clocks] [llength $cells] [llength $data] $cap]

  # A pin uncertainty replaces the clock's own, so the margin set for a part
  # must be at least the hold uncertainty of the constraints.
  set_clock_uncertainty -hold $margin $clocks
  try {
    flow_repair_timing_helper -max_buffer_percent $cap {*}$args
    puts [format "Macro hold slack with the margin %.3f ns" [macro_hold_worst $data]]
  } finally {
    unset_clock_uncertainty -hold $clocks
  }
}
