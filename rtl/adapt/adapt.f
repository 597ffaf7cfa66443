rtl/adapt/tdv_adapt_seq_pkg.sv
rtl/adapt/tdv_adapt_compare.sv
rtl/adapt/tdv_adapt_coef_engine.sv
rtl/adapt/tdv_adapt_coef.sv
rtl/adapt/tdv_adapt_writer.sv
rtl/adapt/tdv_adapt_round.sv
rtl/adapt/tdv_adapt_control.sv
rtl/adapt/tdv_adapt.sv
