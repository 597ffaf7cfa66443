# =============================================================================
# dpd_switch.sby : DPD bank switch, lock and timeout proof
# =============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS tdv_pkg.sv tdv_dpd_switch.sv tdv_dpd_bank.sv tdv_dpd_switch_formal.sv --top tdv_dpd_switch_formal
prep -top tdv_dpd_switch_formal

[files]
../../rtl/common/tdv_pkg.sv
../../rtl/dpd/tdv_dpd_switch.sv
../../rtl/dpd/tdv_dpd_bank.sv
tdv_dpd_switch_formal.sv
