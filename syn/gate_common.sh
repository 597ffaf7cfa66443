# =============================================================================
# gate_common.sh : cell models and netlist conversion for gate-level runs
# =============================================================================
# Sourced by the gate-level scripts from the repository root.

cells_dir=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
cells=("$cells_dir/sg13g2_udp.v" "$cells_dir/sg13g2_stdcell.v")
liberty=$PDK_ROOT/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_typ_1p20V_25C.lib

sram_models=(syn/gate/tdv_gate_sram_1p.sv
  syn/gate/tdv_gate_sram_2p.sv
  syn/gate/RM_IHPSG13_1P_1024x64_c2_bm_bist.sv
  syn/gate/RM_IHPSG13_1P_2048x64_c2_bm_bist.sv
  syn/gate/RM_IHPSG13_2P_1024x32_c2_bm_bist.sv
  syn/gate/RM_IHPSG13_2P_256x32_c2_bm_bist.sv)

# -----------------------------------------------------------------------------
# Netlist under its own name
# -----------------------------------------------------------------------------
# Writes <work>/netlist.v with the module renamed to <design>_netlist.
gate_rename() {
  local design=$1 netlist=$2 work=$3
  sed -E "s/^module $design *\(/module ${design}_netlist(/" "$netlist" >"$work/netlist.v"
  grep -q "^module ${design}_netlist(" "$work/netlist.v" || {
    echo "FAIL: module $design not found in $netlist"
    return 1
  }
}

# -----------------------------------------------------------------------------
# Netlist on the cells' Liberty functions
# -----------------------------------------------------------------------------
# Verilator runs the cells as their Liberty functions, because the flops of
# the Verilog cell models do not count under it. Writes the flat module to
# <work>/netlist_function.v and its ports to <work>/netlist_ports.txt.
gate_function() {
  local design=$1 work=$2
  yosys -q -p "read_liberty -ignore_miss_func $liberty; read_verilog -sv -lib ${sram_models[*]};
    read_verilog $work/netlist.v;
    hierarchy -top ${design}_netlist; flatten; hierarchy -top ${design}_netlist; opt_clean -purge;
    tee -q -o $work/netlist_ports.txt portlist ${design}_netlist;
    write_verilog -noattr $work/netlist_function.v" >"$work/function.log" 2>&1 || {
    tail -n 20 "$work/function.log"
    echo "FAIL: $design netlist to cell functions, see $work/function.log"
    return 1
  }
}

# -----------------------------------------------------------------------------
# Ports of the netlist against the present RTL
# -----------------------------------------------------------------------------
# The RTL unit is elaborated with the same front end as synthesis, so an
# unpacked array port has the same flat width in both lists. Further
# arguments are parameters of the elaboration (NAME=value).
gate_port_check() {
  local design=$1 work=$2 parameters="" parameter
  shift 2
  for parameter in "$@"; do
    parameters="$parameters -G $parameter"
  done
  yosys -q -p "read_slang --top $design$parameters $(syn/unit_files.sh "$design" | tr '\n' ' ');
    tee -q -o $work/rtl_ports.txt portlist $design" >"$work/rtl_ports.log" 2>&1 || {
    tail -n 20 "$work/rtl_ports.log"
    echo "FAIL: $design RTL ports, see $work/rtl_ports.log"
    return 1
  }
  grep -v '^module ' "$work/rtl_ports.txt" | sort >"$work/rtl_ports.sorted"
  grep -v '^module ' "$work/netlist_ports.txt" | sort >"$work/netlist_ports.sorted"
  if [ ! -s "$work/rtl_ports.sorted" ] ||
    ! diff "$work/rtl_ports.sorted" "$work/netlist_ports.sorted" >"$work/ports.diff"; then
    head -n 20 "$work/ports.diff"
    echo "FAIL: $design netlist ports differ from the RTL, see $work/ports.diff"
    return 1
  fi
}
