rtl/guard/tdv_guard_fetch.sv
rtl/guard/tdv_guard.sv
