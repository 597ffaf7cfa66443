# =============================================================================
# adapt.sby : adaptation sequencer ownership, settling and progress proof
# =============================================================================
[tasks]
prove
live

[options]
prove: mode prove
prove: depth 4
live: mode prove
live: depth 4

[engines]
smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS tdv_pkg.sv tdv_adapt_pkg.sv tdv_adapt_seq_pkg.sv tdv_adapt_compare_stub.sv tdv_adapt_coef_stub.sv tdv_adapt_coef_engine_stub.sv tdv_adapt_writer.sv tdv_adapt_round.sv tdv_adapt_control.sv tdv_adapt.sv tdv_adapt_formal.sv --top tdv_adapt_formal
live: read_slang -D FORMAL -D FORMAL_BOUNDED -D SYNTHESIS tdv_pkg.sv tdv_adapt_pkg.sv tdv_adapt_seq_pkg.sv tdv_adapt_compare_stub.sv tdv_adapt_coef_stub.sv tdv_adapt_coef_engine_stub.sv tdv_adapt_writer.sv tdv_adapt_round.sv tdv_adapt_control.sv tdv_adapt.sv tdv_adapt_formal.sv --top tdv_adapt_formal
hierarchy -top tdv_adapt_formal
proc
flatten
# The stubs leave their verdicts undriven, so they become free inputs here
setundef -undriven -anyseq
prep -top tdv_adapt_formal

[files]
../../rtl/common/tdv_pkg.sv
../../rtl/common/tdv_adapt_pkg.sv
../../rtl/adapt/tdv_adapt_seq_pkg.sv
../../rtl/adapt/tdv_adapt_writer.sv
../../rtl/adapt/tdv_adapt_round.sv
../../rtl/adapt/tdv_adapt_control.sv
../../rtl/adapt/tdv_adapt.sv
tdv_adapt_compare_stub.sv
tdv_adapt_coef_stub.sv
tdv_adapt_coef_engine_stub.sv
tdv_adapt_formal.sv
