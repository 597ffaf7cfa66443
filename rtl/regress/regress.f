rtl/regress/tdv_regress_pkg.sv
rtl/regress/tdv_regress_fir.sv
rtl/regress/tdv_regress_gain.sv
rtl/regress/tdv_regress_inverse.sv
rtl/regress/tdv_regress_columns.sv
rtl/regress/tdv_regress_scan.sv
rtl/regress/tdv_regress_sched.sv
rtl/regress/tdv_regress_accum.sv
rtl/regress/tdv_regress.sv
