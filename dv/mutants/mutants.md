# Mutation Table

Every row below is a deliberate test bug: a one-line fault that is applied to a
copy of the RTL under the build folder, never to the product sources. Each copy
is run against the test named in its row, which must fail for the mutant to
count as killed. A mutant that does not build is not a kill.

The lines were drawn once with `shuf` and a fixed random source by
`dv/mutants/draw_mutants.py`, half in control logic (state, handshakes,
counters and enables) and half in the datapath, spread across the units. A
line counts as control when it is a condition or a case item, or when the
signal it assigns is named for state, a handshake, a count or an enable. Each
fault comes from a fixed list of operators. The table is committed before any
mutant is run. A row leaves the table only if it does not build or its line is
gone, and later draws only add rows. `dv/mutants/run_mutants.sh` runs the rows
of the units whose own tests pass (for example `make mutants UNITS="dpd
interp"`).

The mutants are listed in the following table.

| Id | Unit | Line | Class | Operator | Old text | New text | Test |
| --- | --- | --- | --- | --- | --- | --- | --- |
| M01 | intake | rtl/intake/tdv_intake.sv:397 | control | stuck bit | `assign o_drain_ptr  = drain_ptr;` | `assign o_drain_ptr  = (drain_ptr) \| 1'b1;` | dv/unit/intake/run.sh |
| M02 | guard | rtl/guard/tdv_guard_fetch.sv:86 | control | invert condition | `if (i_start) begin` | `if (!(i_start)) begin` | dv/unit/guard/run.sh |
| M03 | interp | rtl/interp/tdv_hb_stage.sv:147 | control | invert condition | `end else if (i_enable) begin` | `end else if (!(i_enable)) begin` | dv/unit/interp/run.sh |
| M04 | dpd | rtl/dpd/tdv_dpd.sv:218 | control | invert condition | `end else if (i_enable) begin` | `end else if (!(i_enable)) begin` | dv/unit/dpd/run.sh |
| M05 | regs | rtl/regs/tdv_regs.sv:332 | control | stuck bit | `error_r     <= error_nxt;` | `error_r     <= (error_nxt) \| 1'b1;` | dv/unit/regs/run.sh |
| M06 | common | rtl/common/tdv_pkg.sv:93 | control | stuck bit | `GUARD_1_16:   num = 7'd16;` | `GUARD_1_16:   num = (7'd16) \| 1'b1;` | dv/unit/guard/run.sh |
| M07 | intake | rtl/intake/tdv_intake_buffers.sv:217 | control | stuck bit | `evt_symbol_in_r <= i_leave;` | `evt_symbol_in_r <= (i_leave) \| 1'b1;` | dv/unit/intake/run.sh |
| M08 | guard | rtl/guard/tdv_guard.sv:310 | control | stuck bit | `assign o_evt_size_change = slot_cycle && size_change_evt_r;` | `assign o_evt_size_change = (slot_cycle && size_change_evt_r) \| 1'b1;` | dv/unit/guard/run.sh |
| M09 | interp | rtl/interp/tdv_hb_stage.sv:178 | control | invert condition | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | dv/unit/interp/run.sh |
| M10 | dpd | rtl/dpd/tdv_dpd_switch.sv:103 | control | stuck bit | `assign o_switch_timeout    = expired;` | `assign o_switch_timeout    = (expired) \| 1'b1;` | dv/unit/dpd/run.sh |
| M11 | regs | rtl/regs/tdv_regs.sv:563 | control | stuck bit | `assign o_coef_rd_en = coef_rd_issue;` | `assign o_coef_rd_en = (coef_rd_issue) \| 1'b1;` | dv/unit/regs/run.sh |
| M12 | common | rtl/common/tdv_ram_1p.sv:81 | control | swap & and \| | `mem[i_addr] <= (mem[i_addr] & ~i_wmask) \| (i_wdata & i_wmask);` | `mem[i_addr] <= (mem[i_addr] & ~i_wmask) & (i_wdata & i_wmask);` | dv/unit/intake/run.sh |
| M13 | intake | rtl/intake/tdv_intake_buffers.sv:262 | control | constant off by one | `reduce_count += (BUF_IDX_W + 1)'(state_r[b] == BUF_TR);` | `reduce_count += (BUF_IDX_W + 2)'(state_r[b] == BUF_TR);` | dv/unit/intake/run.sh |
| M14 | guard | rtl/guard/tdv_guard.sv:116 | control | invert condition | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | dv/unit/guard/run.sh |
| M15 | interp | rtl/interp/tdv_hb_stage.sv:204 | control | stuck bit | `marker_r   <= 1'b0;` | `marker_r   <= 1'b1;` | dv/unit/interp/run.sh |
| M16 | intake | rtl/intake/tdv_intake.sv:201 | datapath | constant off by one | `wr_banks_nxt = ROW_BANKS'(1'b1) << sample_index[ROW_LSB-1:LANE_W];` | `wr_banks_nxt = ROW_BANKS'(1'b1) << sample_index[ROW_LSB-2:LANE_W];` | dv/unit/intake/run.sh |
| M17 | guard | rtl/guard/tdv_guard.sv:222 | datapath | stuck bit | `sym_on_nxt    = 1'b0;` | `sym_on_nxt    = 1'b1;` | dv/unit/guard/run.sh |
| M18 | interp | rtl/interp/tdv_interp.sv:38 | datapath | constant off by one | `rounds = (half + mults - 1) / mults;` | `rounds = (half + mults - 0) / mults;` | dv/unit/interp/run.sh |
| M19 | dpd | rtl/dpd/tdv_dpd.sv:228 | datapath | stuck bit | `assign o_sample     = sample_r;` | `assign o_sample     = (sample_r) \| 1'b1;` | dv/unit/dpd/run.sh |
| M20 | regs | rtl/regs/tdv_regs.sv:482 | datapath | stuck bit | `read_value[FRAME_GUARD_LSB+:GUARD_CODE_W] = frame_r.guard;` | `read_value[FRAME_GUARD_LSB+:GUARD_CODE_W] = (frame_r.guard) \| 1'b1;` | dv/unit/regs/run.sh |
| M21 | common | rtl/common/tdv_div.sv:39 | datapath | swap + and - | `assign rem_r[0] = REM_W'(i_dividend[DIVIDEND_W-1:QUOTIENT_W]);` | `assign rem_r[0] = REM_W'(i_dividend[DIVIDEND_W+1:QUOTIENT_W]);` | dv/unit/interp/run.sh |
| M22 | intake | rtl/intake/tdv_intake.sv:301 | datapath | stuck bit | `wr_banks_r   <= wr_banks_nxt;` | `wr_banks_r   <= (wr_banks_nxt) \| 1'b1;` | dv/unit/intake/run.sh |
| M23 | guard | rtl/guard/tdv_guard_fetch.sv:89 | datapath | stuck bit | `prefix_nxt   = 1'b1;` | `prefix_nxt   = 1'b0;` | dv/unit/guard/run.sh |
| M24 | interp | rtl/interp/tdv_limiter.sv:291 | datapath | swap + and - | `bound_bypass_r <= tag_r[OUT_AT-1].bypass;` | `bound_bypass_r <= tag_r[OUT_AT+1].bypass;` | dv/unit/interp/run.sh |
| M25 | dpd | rtl/dpd/tdv_dpd_bank.sv:104 | datapath | swap + and - | `assign o_banks[b].knot[k].q = $signed(word_r[b][BANK_KNOT_BASE+2*k+1]);` | `assign o_banks[b].knot[k].q = $signed(word_r[b][BANK_KNOT_BASE+2*k-1]);` | dv/unit/dpd/run.sh |
| M26 | regs | rtl/regs/tdv_regs.sv:292 | datapath | swap == and != | `assign coef_rd_issue = start && !i_apb_pwrite && sel == SEL_BANK;` | `assign coef_rd_issue = start && !i_apb_pwrite && sel != SEL_BANK;` | dv/unit/regs/run.sh |
| M27 | common | rtl/common/tdv_div.sv:63 | datapath | swap > and >= | `take         = shifted >= {1'b0, divisor_r[stage]};` | `take         = shifted > {1'b0, divisor_r[stage]};` | dv/unit/interp/run.sh |
| M28 | intake | rtl/intake/tdv_intake.sv:188 | datapath | stuck bit | `bad_code       = 1'b0;` | `bad_code       = 1'b1;` | dv/unit/intake/run.sh |
| M29 | guard | rtl/guard/tdv_guard.sv:231 | datapath | stuck bit | `prefix_r      <= 1'b0;` | `prefix_r      <= 1'b1;` | dv/unit/guard/run.sh |
| M30 | interp | rtl/interp/tdv_limiter.sv:244 | datapath | swap + and - | `gain_r      <= gain_t'(GAIN_ONE) - window_r;` | `gain_r      <= gain_t'(GAIN_ONE) + window_r;` | dv/unit/interp/run.sh |
