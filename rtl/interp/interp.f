rtl/interp/tdv_hb_coef_pkg.sv
rtl/interp/tdv_interp_pkg.sv
rtl/interp/tdv_hb_stage.sv
rtl/interp/tdv_limiter.sv
rtl/interp/tdv_interp.sv
