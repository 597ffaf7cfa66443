rtl/common/tdv_pkg.sv
rtl/common/tdv_adapt_pkg.sv
rtl/common/tdv_ram_1p.sv
rtl/common/tdv_ram_2p.sv
rtl/common/tdv_isqrt.sv
rtl/common/tdv_power.sv
rtl/common/tdv_div.sv
rtl/common/tdv_pwl_gain.sv
rtl/common/tdv_skid_fifo.sv
-f rtl/intake/intake.f
-f rtl/tr/tr.f
-f rtl/guard/guard.f
-f rtl/interp/interp.f
-f rtl/dpd/dpd.f
-f rtl/regs/regs.f
-f rtl/solver/solver.f
-f rtl/align/align.f
-f rtl/regress/regress.f
-f rtl/adapt/adapt.f
rtl/top/tdv_top.sv
