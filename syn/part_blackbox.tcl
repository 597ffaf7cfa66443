# =============================================================================
# part_blackbox.tcl : routed parts as cells of their unit
# =============================================================================
source [file join [file dirname [info script]] synth_keep.tcl]

# Cell of every part instance (PART_CELLS, instance=cell)
set cells [dict create]
foreach pair $::env(PART_CELLS) {
  lassign [split $pair =] instance cell
  dict set cells $instance $cell
}

# -----------------------------------------------------------------------------
# Parts laid out once per parameter value
# -----------------------------------------------------------------------------
# Such parts (PART_MODULES) are elaborated rather than black boxes of the
# front end, which gives a black box the ports of one parameter set, so that
# the hierarchy check cuts the connections of every other set to those
# widths. The wiring-only modules around them are flattened, and each
# instance becomes a cell of the unit under its path
# (u_fir_in.g_group[0].u_group), since the local names repeat.
set modules $::env(SYNTH_BLACKBOXES)
if {[info exists ::env(PART_MODULES)]} {
  foreach module $::env(PART_MODULES) {
    setattr -mod -set keep_hierarchy 1 "$module\$*"
    lappend modules $module
  }
  flatten
  hierarchy -top $::env(DESIGN_NAME)
}

# -----------------------------------------------------------------------------
# Part instances
# -----------------------------------------------------------------------------
# The front end gives a black box the parameters and local parameters of its
# module body. The cell of a routed part has none, so all are removed as the
# instance takes its cell. Parts may sit below wiring-only modules of the
# unit (the alignment's correlator and stream), so every module is searched.
foreach module $modules {
  foreach path [tee -q -s result.string select -list t:$module "t:$module\$*"] {
    set instance [lindex [split $path /] end]
    if {![dict exists $cells $instance]} {
      error "part blackbox: no cell for $module instance $instance"
    }
    set parameters {}
    foreach line [split [tee -q -s result.string dump $path] \n] {
      if {[regexp {^\s*parameter \\(\S+) } $line -> name]} {
        lappend parameters -unset $name
      }
    }
    setparam -type [dict get $cells $instance] {*}$parameters $path
    dict unset cells $instance
  }
}

if {[dict size $cells] > 0} {
  error "part blackbox: no instance [dict keys $cells]"
}
