rtl/regs/tdv_regs_pkg.sv
rtl/regs/tdv_regs_slots.sv
rtl/regs/tdv_regs_status.sv
rtl/regs/tdv_regs_counters.sv
rtl/regs/tdv_regs_adapt.sv
rtl/regs/tdv_regs.sv
