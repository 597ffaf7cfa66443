# =============================================================================
# part_pins.tcl : pin regions of a unit laid out over parts
# =============================================================================
# The caller gives a dict from region to port names, bit indices left out.
# Ports named in the facing list take, bit by bit, the die edge on the side
# of the part pin they reach (part_facing_region), and a bit that reaches no
# part, or only a side that another part hides, takes the spare region. A
# signal port named nowhere stops the flow.
proc place_unit_pins {unit regions {facing {}} {spare ""}} {
  set block [ord::get_db_block]
  set names [dict create]
  foreach term [$block getBTerms] {
    if {[$term getSigType] in {POWER GROUND}} {
      continue
    }
    regsub {\[[0-9]+\]$} [$term getName] {} port
    set region ""
    dict for {bounds ports} $regions {
      if {$port in $ports} {
        set region $bounds
      }
    }
    if {$region eq "" && $port in $facing} {
      set region [part_facing_region $term]
      if {$region eq ""} {
        set region $spare
      }
    }
    if {$region eq ""} {
      error "$unit pins: no region for port $port"
    }
    dict lappend names $region [$term getName]
  }

  dict for {region pins} $names {
    set_io_pin_constraint -pin_names $pins -region $region
  }
}

# -----------------------------------------------------------------------------
# Facing regions
# -----------------------------------------------------------------------------
# A bit driven by a part faces that part pin. A bit read by parts faces the
# pin with the least setup slack in their timing models, and among equal
# slacks the pin nearest the die edge on its own side. A setting that one
# part reads and the other leaves unused is so placed beside the reader. The
# region is that edge over the part's span, widened by the margin, less the
# span (with margin) of any part that lies between the part and the edge.
# The longest piece is kept, and none is returned if it is shorter than the
# margin.
set ::part_pin_margin 100.0
set ::part_edge_regions [dict create]

proc part_facing_region {term} {
  set net [$term getNet]
  if {$net eq "NULL"} {
    return ""
  }
  set block [$term getBlock]
  set die   [$block getDieArea]
  set best  ""
  foreach iterm [$net getITerms] {
    set inst [$iterm getInst]
    if {[[$inst getMaster] getType] ne "BLOCK"} {
      continue
    }
    set pin  [$iterm getBBox]
    set part [$inst getBBox]
    set x [expr {([$pin xMin] + [$pin xMax]) / 2}]
    set y [expr {([$pin yMin] + [$pin yMax]) / 2}]

    # Side of the part that holds the pin
    set sides [list \
      left   [expr {$x - [$part xMin]}] [expr {$x - [$die xMin]}] \
      right  [expr {[$part xMax] - $x}] [expr {[$die xMax] - $x}] \
      bottom [expr {$y - [$part yMin]}] [expr {$y - [$die yMin]}] \
      top    [expr {[$part yMax] - $y}] [expr {[$die yMax] - $y}]]
    set side ""
    foreach {name inset distance} $sides {
      if {$side eq "" || $inset < $side_inset} {
        set side $name
        set side_inset $inset
        set side_distance $distance
      }
    }

    if {[$iterm isOutputSignal]} {
      set best [list $inst $side]
      break
    }
    set slack [get_property [get_pins [$inst getName]/[[$iterm getMTerm] getName]] slack_max]
    if {![string is double -strict $slack]} {
      set slack 1e30
    }
    if {$best eq "" || $slack < $best_slack
        || ($slack == $best_slack && $side_distance < $best_distance)} {
      set best [list $inst $side]
      set best_slack $slack
      set best_distance $side_distance
    }
  }
  if {$best eq ""} {
    return ""
  }
  if {![dict exists $::part_edge_regions $best]} {
    dict set ::part_edge_regions $best [part_edge_region $block {*}$best]
  }
  return [dict get $::part_edge_regions $best]
}

proc part_edge_region {block inst side} {
  set dbu    [$block getDbUnitsPerMicron]
  set margin [expr {round($::part_pin_margin * $dbu)}]
  set die    [$block getDieArea]
  set part   [$inst getBBox]

  # Span along the edge, and the test for a part between this one and it
  if {$side in {left right}} {
    set low  [expr {max([$part yMin] - $margin, [$die yMin])}]
    set high [expr {min([$part yMax] + $margin, [$die yMax])}]
  } else {
    set low  [expr {max([$part xMin] - $margin, [$die xMin])}]
    set high [expr {min([$part xMax] + $margin, [$die xMax])}]
  }
  set pieces [list [list $low $high]]
  foreach other [$block getInsts] {
    if {$other eq $inst || [[$other getMaster] getType] ne "BLOCK"} {
      continue
    }
    set box [$other getBBox]
    switch $side {
      left   { set between [expr {[$box xMax] <= [$part xMin]}] }
      right  { set between [expr {[$box xMin] >= [$part xMax]}] }
      bottom { set between [expr {[$box yMax] <= [$part yMin]}] }
      top    { set between [expr {[$box yMin] >= [$part yMax]}] }
    }
    if {!$between} {
      continue
    }
    if {$side in {left right}} {
      set cut_low  [expr {[$box yMin] - $margin}]
      set cut_high [expr {[$box yMax] + $margin}]
    } else {
      set cut_low  [expr {[$box xMin] - $margin}]
      set cut_high [expr {[$box xMax] + $margin}]
    }
    set remaining {}
    foreach piece $pieces {
      lassign $piece piece_low piece_high
      if {$cut_low > $piece_low} {
        lappend remaining [list $piece_low [expr {min($piece_high, $cut_low)}]]
      }
      if {$cut_high < $piece_high} {
        lappend remaining [list [expr {max($piece_low, $cut_high)}] $piece_high]
      }
    }
    set pieces $remaining
  }

  # Longest piece
  set longest {0 0}
  foreach piece $pieces {
    if {[lindex $piece 1] - [lindex $piece 0] > [lindex $longest 1] - [lindex $longest 0]} {
      set longest $piece
    }
  }
  lassign $longest low high
  if {$high - $low < $margin} {
    return ""
  }
  return "$side:[expr {int(ceil(double($low) / $dbu))}]-[expr {int(floor(double($high) / $dbu))}]"
}
