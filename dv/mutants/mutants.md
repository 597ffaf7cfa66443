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

Every unit of the current build passes its own tests, so all rows run in the
test step of CI and by `make mutants UNITS="intake guard interp dpd regs common
tr adapt align regress solver top"`. Each row is run against its own unit
testbench only, on six parallel jobs unless `MUTANT_JOBS` says otherwise. The
run checks the table first and fails on a line that does not parse as a row,
on a unit or test that does not exist and on more than two waivers. The
Result column holds the outcome of the last run of each row. Rows M02 to M53
were first run together (574 s of wall time), and rows M54 to M58 on their own
(`MUTANT_IDS="M54 M55 M56 M57 M58" dv/mutants/run_mutants.sh tr common`).
The later runs are given below, and the last of them ran every row of the
interpolator, the registers, TR and the alignment together. A killed row
prints `PASS`, and a survivor prints `FAIL` unless this table records its
waiver. A run that only ends at the wall-clock limit is not a
kill, but a stop by the testbench's own cycle watchdog is.

Rows M01, M06, M13 and M22 left the table because they do not build. Each one
widens an operand with a 1-bit OR or cast, and the intake and guard testbench
builds treat width warnings as errors.

Rows M31 to M34 were added with `dv/mutants/draw_mutants.py --add 4`, which
numbers new rows on from the highest id and appends them below the last row
without changing any other line. A later draw never picks a fault that changes
the width of an expression, so the OR is applied only to one-bit values and no
range bound or cast width is altered. Lines inside assertion-only code are not
drawn. Three of the new rows are control and one is datapath, which brings the
table to 15 of each. `MUTANT_IDS="M31 M32"` limits a run to the rows named.

Row M34 left the table because its line is gone. The intake now registers
every accepted beat, so the handshake is `port_fire` and `fire` marks the beat
held in the input register.

Rows M35 to M40 cover the TR pass engine and step control. They were added
with `dv/mutants/draw_mutants.py --add 6 --units tr`, where `--units` limits
a draw to the units named. Three of them are control and three are datapath,
which keeps the table at 18 of each.

Rows M43 to M51 cover alignment, regression and the solver, three each, drawn
with `--add 3 --units` for each unit once its own tests passed. Rows M45 and
M50 left the table because they do not build (a swap that broke the
parentheses, and a bit select past the top of a sum), and one row each was
drawn again for alignment and the solver. Row M47 left the table because its
line is gone: it inverted the cross-entry test of the pending-entry function
of the input-filter schedule, which the schedule by pairs of unknowns
replaced.

Rows M46, M48 and M59 left the table because their lines are gone. The
regression accumulator was rebuilt around a front end and two accumulation
lanes, which replaced the old unit top, the shared gain stage and the column
builder in which they were drawn.

Rows M54 to M58 bring TR step control, the kernel store and the shared
modules to at least three rows each. They were drawn with these commands, in
this order:

```
dv/mutants/draw_mutants.py --add 2 --units tr --only rtl/tr/tdv_tr_step.sv
dv/mutants/draw_mutants.py --add 2 --units common
dv/mutants/draw_mutants.py --add 1 --units tr --only rtl/tr/tdv_tr_kernel_store.sv
```

The draw takes the units, their source files and their tests from
`dv/mutants/units.txt`, the fault operators from `dv/mutants/operators.txt` and
the words that sort lines into control and datapath from
`dv/mutants/lines.txt`. `--only` and `--exclude` limit a draw to matching
source files, and `--dry-run` prints the rows without writing the table. When
one class runs out of lines in the units named, the rest of its share is drawn
from the other class.

M54 and M57 survived their first run. M54 keeps TR step control from taking a
symbol, and the TR testbench then waited without limit for a sweep before its
mid-sweep reset, so the run ended at the wall-clock limit. That wait now has
the testbench's cycle time-out. M57 loads the read register of the RAM wrapper
on idle and write cycles as well. The behavioural macro holds its output
between reads, so apart from the value before the first read the fault shows
only after a read issued while the wrapper is in reset, whose data must not
reach `o_rdata`. The TR testbench now drives
one `tdv_ram_1p` of its own and checks the read data after a write and after a
read in reset, and M57 runs against that testbench instead of the intake one
that the draw named.

Rows M21 and M29 are the two waivers, both proved equivalent to the unchanged
RTL. `dv/mutants/equiv/run.sh` applies each row to a copy of the current
sources under `build/mutants/equiv` and prints `PASS` for each proof. M21 is
proved by eqy on `tdv_div` at the limiter widths. M29 is proved by Yosys
`equiv_induct` on `tdv_guard` with `prefix_r` left unmatched and `sym_on_r &&
prefix_r` kept as the matched point.

The mutants are listed in the following table.

| Id | Unit | Line | Class | Operator | Old text | New text | Test | Result |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| M02 | guard | rtl/guard/tdv_guard_fetch.sv:86 | control | invert condition | `if (i_start) begin` | `if (!(i_start)) begin` | dv/unit/guard/run.sh | killed by assertion `a_read_in_drain` |
| M03 | interp | rtl/interp/tdv_hb_stage.sv:147 | control | invert condition | `end else if (i_enable) begin` | `end else if (!(i_enable)) begin` | dv/unit/interp/run.sh | killed by `interp_reset_mid_traffic_seed11` (14,768 of 19,808 outputs differ) |
| M04 | dpd | rtl/dpd/tdv_dpd_side.sv:70 | control | invert condition | `end else if (i_enable) begin` | `end else if (!(i_enable)) begin` | dv/unit/dpd/run.sh | killed by assertion `a_bypass_output` |
| M05 | regs | rtl/regs/tdv_regs.sv:332 | control | stuck bit | `error_r     <= error_nxt;` | `error_r     <= (error_nxt) \| 1'b1;` | dv/unit/regs/run.sh | killed by `reset_values` (unexpected PSLVERR on the bank 0 read at 0x400) |
| M07 | intake | rtl/intake/tdv_intake_buffers.sv:217 | control | stuck bit | `evt_symbol_in_r <= i_leave;` | `evt_symbol_in_r <= (i_leave) \| 1'b1;` | dv/unit/intake/run.sh | killed by the symbol event count |
| M08 | guard | rtl/guard/tdv_guard.sv:310 | control | stuck bit | `assign o_evt_size_change = slot_cycle && size_change_evt_r;` | `assign o_evt_size_change = (slot_cycle && size_change_evt_r) \| 1'b1;` | dv/unit/guard/run.sh | killed by assertion `a_size_change_marker` |
| M09 | interp | rtl/interp/tdv_hb_stage.sv:178 | control | invert condition | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | dv/unit/interp/run.sh | killed by `interp_reset_mid_traffic_seed11` (14,668 of 19,808 outputs differ) |
| M10 | dpd | rtl/dpd/tdv_dpd_switch.sv:103 | control | stuck bit | `assign o_switch_timeout    = expired;` | `assign o_switch_timeout    = (expired) \| 1'b1;` | dv/unit/dpd/run.sh | killed by assertion `a_timeout_pulse` |
| M11 | regs | rtl/regs/tdv_regs.sv:563 | control | stuck bit | `assign o_coef_rd_en = coef_rd_issue;` | `assign o_coef_rd_en = (coef_rd_issue) \| 1'b1;` | dv/unit/regs/run.sh | killed by assertion `a_coef_read_one_wait` |
| M12 | common | rtl/common/tdv_ram_1p.sv:81 | control | swap & and \| | `mem[i_addr] <= (mem[i_addr] & ~i_wmask) \| (i_wdata & i_wmask);` | `mem[i_addr] <= (mem[i_addr] & ~i_wmask) & (i_wdata & i_wmask);` | dv/unit/intake/run.sh | killed by the stored word check |
| M14 | guard | rtl/guard/tdv_guard.sv:116 | control | invert condition | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | dv/unit/guard/run.sh | killed by assertion `a_wait_out_timed` |
| M15 | interp | rtl/interp/tdv_hb_stage.sv:204 | control | stuck bit | `marker_r   <= 1'b0;` | `marker_r   <= 1'b1;` | dv/unit/interp/run.sh | killed by assertion `a_marker_on_direct_image` |
| M16 | intake | rtl/intake/tdv_intake.sv:201 | datapath | constant off by one | `wr_banks_nxt = ROW_BANKS'(1'b1) << sample_index[ROW_LSB-1:LANE_W];` | `wr_banks_nxt = ROW_BANKS'(1'b1) << sample_index[ROW_LSB-2:LANE_W];` | dv/unit/intake/run.sh | killed by the stored word check |
| M17 | guard | rtl/guard/tdv_guard.sv:222 | datapath | stuck bit | `sym_on_nxt    = 1'b0;` | `sym_on_nxt    = 1'b1;` | dv/unit/guard/run.sh | killed by assertion `a_word_ready` |
| M18 | interp | rtl/interp/tdv_interp.sv:38 | datapath | constant off by one | `rounds = (half + mults - 1) / mults;` | `rounds = (half + mults - 0) / mults;` | dv/unit/interp/run.sh | killed by assertion `a_marker_latency` in `interp_sim_short_seed11`, the build on the test-only table of shorter stages |
| M19 | dpd | rtl/dpd/tdv_dpd_side.sv:80 | datapath | stuck bit | `assign o_sample     = sample_r;` | `assign o_sample     = (sample_r) \| 1'b1;` | dv/unit/dpd/run.sh | killed by assertion `a_bypass_output` |
| M20 | regs | rtl/regs/tdv_regs.sv:482 | datapath | stuck bit | `read_value[FRAME_GUARD_LSB+:GUARD_CODE_W] = frame_r.guard;` | `read_value[FRAME_GUARD_LSB+:GUARD_CODE_W] = (frame_r.guard) \| 1'b1;` | dv/unit/regs/run.sh | killed by `reset_values` (FRAME reads 0x53 for 0x43) |
| M21 | common | rtl/common/tdv_div.sv:39 | datapath | swap + and - | `assign rem_r[0] = REM_W'(i_dividend[DIVIDEND_W-1:QUOTIENT_W]);` | `assign rem_r[0] = REM_W'(i_dividend[DIVIDEND_W+1:QUOTIENT_W]);` | dv/unit/interp/run.sh | waived: equivalent, eqy proves `tdv_div` at the limiter widths (31, 16, 15) equal to the original because the cast to `REM_W` drops the two added bits |
| M23 | guard | rtl/guard/tdv_guard_fetch.sv:89 | datapath | stuck bit | `prefix_nxt   = 1'b1;` | `prefix_nxt   = 1'b0;` | dv/unit/guard/run.sh | killed by assertion `a_word_ready` |
| M24 | interp | rtl/interp/tdv_limiter.sv:291 | datapath | swap + and - | `bound_bypass_r <= tag_r[OUT_AT-1].bypass;` | `bound_bypass_r <= tag_r[OUT_AT+1].bypass;` | dv/unit/interp/run.sh | killed by assertion `a_output_bound` |
| M25 | dpd | rtl/dpd/tdv_dpd_bank.sv:104 | datapath | swap + and - | `assign o_banks[b].knot[k].q = $signed(word_r[b][BANK_KNOT_BASE+2*k+1]);` | `assign o_banks[b].knot[k].q = $signed(word_r[b][BANK_KNOT_BASE+2*k-1]);` | dv/unit/dpd/run.sh | killed by `bitexact_data` |
| M26 | regs | rtl/regs/tdv_regs.sv:292 | datapath | swap == and != | `assign coef_rd_issue = start && !i_apb_pwrite && sel == SEL_BANK;` | `assign coef_rd_issue = start && !i_apb_pwrite && sel != SEL_BANK;` | dv/unit/regs/run.sh | killed by `reset_values` (ID reads 0x00010000) |
| M27 | common | rtl/common/tdv_div.sv:63 | datapath | swap > and >= | `take         = shifted >= {1'b0, divisor_r[stage]};` | `take         = shifted > {1'b0, divisor_r[stage]};` | dv/unit/interp/run.sh | killed by assertion `a_remainder_below_divisor` |
| M28 | intake | rtl/intake/tdv_intake.sv:188 | datapath | stuck bit | `bad_code       = 1'b0;` | `bad_code       = 1'b1;` | dv/unit/intake/run.sh | killed by the invalid code event count |
| M29 | guard | rtl/guard/tdv_guard.sv:231 | datapath | stuck bit | `prefix_r      <= 1'b0;` | `prefix_r      <= 1'b1;` | dv/unit/guard/run.sh | waived: equivalent from reset, because `prefix_r` is read only while `sym_on_r` is set and every take loads it with 1. eqy fails only on the `prefix_r` partition, and Yosys `equiv_induct` proves the module with `sym_on_r && prefix_r` as a matched point |
| M30 | interp | rtl/interp/tdv_limiter.sv:244 | datapath | swap + and - | `gain_r      <= gain_t'(GAIN_ONE) - window_r;` | `gain_r      <= gain_t'(GAIN_ONE) + window_r;` | dv/unit/interp/run.sh | killed by assertion `a_gain_in_range` |
| M31 | intake | rtl/intake/tdv_intake.sv:274 | control | stuck bit | `tready_r     <= 1'b0;` | `tready_r     <= 1'b1;` | dv/unit/intake/run.sh | killed by the ready check after reset |
| M32 | guard | rtl/guard/tdv_guard.sv:329 | control | swap & and \| | `assign earliest_start = (timestamp_r + SLOT_ROUND + SLOT_TIME) & SLOT_MASK;` | `assign earliest_start = (timestamp_r + SLOT_ROUND + SLOT_TIME) \| SLOT_MASK;` | dv/unit/guard/run.sh | killed by the TR deadline check |
| M33 | interp | rtl/interp/tdv_limiter.sv:171 | control | invert condition | `end else if (i_enable) begin` | `end else if (!(i_enable)) begin` | dv/unit/interp/run.sh | killed by assertion `a_window_covers_centre` |
| M35 | tr | rtl/tr/tdv_tr_step.sv:360 | control | swap && and \|\| | `if ((state_r == ST_SWEEP) && i_peak_valid) begin` | `if ((state_r == ST_SWEEP) \|\| i_peak_valid) begin` | dv/unit/tr/run.sh | killed by the pass count check (`case 0 PASSES`, 12 for 7) |
| M36 | tr | rtl/tr/tdv_tr_sweep.sv:79 | control | swap == and != | `assign sweep_last = pair_r == last_pair_r;` | `assign sweep_last = pair_r != last_pair_r;` | dv/unit/tr/run.sh | killed by assertion `a_pass_spacing` |
| M37 | tr | rtl/tr/tdv_tr_sweep.sv:191 | control | stuck bit | `assign o_fetch_valid  = fetch_valid_r;` | `assign o_fetch_valid  = (fetch_valid_r) \| 1'b1;` | dv/unit/tr/run.sh | killed by the peak-after statistic check |
| M38 | tr | rtl/tr/tdv_tr_peak.sv:165 | datapath | swap > and >= | `assign upper_beats_peak = level3[1].power > peak_r.power;` | `assign upper_beats_peak = level3[1].power >= peak_r.power;` | dv/unit/tr/run.sh | killed by the bit-exact symbol check |
| M39 | tr | rtl/tr/tdv_tr_peak.sv:95 | datapath | constant off by one | `pair_r[s] <= pair_r[s-1];` | `pair_r[s] <= pair_r[s-0];` | dv/unit/tr/run.sh | killed by the peak-after statistic check |
| M40 | tr | rtl/tr/tdv_tr_step.sv:411 | datapath | swap operands | `stat_before_r <= first_r ? root : before_r;` | `stat_before_r <= first_r ? before_r : root;` | dv/unit/tr/run.sh | killed by the peak-before statistic check |
| M41 | adapt | rtl/adapt/tdv_adapt_round.sv:527 | control | stuck bit | `damp_start_r    <= 1'b0;` | `damp_start_r    <= 1'b1;` | dv/unit/adapt/run.sh | killed by assertion `a_one_writer` |
| M42 | adapt | rtl/adapt/tdv_adapt_round.sv:343 | datapath | stuck bit | `unchecked_nxt        = 1'b0;` | `unchecked_nxt        = 1'b1;` | dv/unit/adapt/run.sh | killed by the unchecked flag check (flag left set) |
| M43 | align | rtl/align/tdv_align_stream_ctrl.sv:97 | control | invert condition | `if (issue_last) begin` | `if (!(issue_last)) begin` | dv/unit/align/run.sh | killed by `d0_0_full` (no capture done) |
| M44 | align | rtl/align/tdv_align_stream_ctrl.sv:215 | datapath | stuck bit | `popped_r     <= 1'b0;` | `popped_r     <= 1'b1;` | dv/unit/align/run.sh | killed by assertion `a_replay_valid_busy` |
| M49 | solver | rtl/solver/tdv_solver_ctrl.sv:242 | control | invert condition | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | dv/unit/solver/run.sh | killed by assertion `a_idle_in_reset` |
| M51 | solver | rtl/solver/tdv_solver_ctrl.sv:165 | datapath | swap == and != | `single_zero = (row_r == '0);` | `single_zero = (row_r != '0);` | dv/unit/solver/run.sh | killed by `sweep_000` |
| M52 | align | rtl/align/tdv_align_error.sv:128 | datapath | swap + and - | `num_q_r <= num_q_r + NUM_ACC_W'(sum_q_r);` | `num_q_r <= num_q_r - NUM_ACC_W'(sum_q_r);` | dv/unit/align/run.sh | killed by `d0_0_full` (delta -0.197 for 0.100, through the trial gains) |
| M53 | solver | rtl/solver/tdv_solver_ctrl.sv:466 | datapath | swap + and - | `amount = (EXP_W + 1)'(high) - (EXP_W + 1)'(low);` | `amount = (EXP_W + 1)'(high) + (EXP_W + 1)'(low);` | dv/unit/solver/run.sh | killed by `sweep_000` |
| M54 | tr | rtl/tr/tdv_tr_step.sv:99 | control | swap == and != | `assign reduce_waiting = reduce_state == BUF_WAIT_TR;` | `assign reduce_waiting = reduce_state != BUF_WAIT_TR;` | dv/unit/tr/run.sh | killed by the exit reason check (`case 0 EXIT`) |
| M55 | tr | rtl/tr/tdv_tr_step.sv:100 | datapath | stuck bit | `assign tr_wanted      = reduce_desc.tr_en && reduce_desc.kernel_valid;` | `assign tr_wanted      = (reduce_desc.tr_en && reduce_desc.kernel_valid) \| 1'b1;` | dv/unit/tr/run.sh | killed by the take check (`tr_take without a wanted WAIT_TR buffer`) |
| M56 | common | rtl/common/tdv_pkg.sv:110 | control | constant off by one | `GUARD_19_256: num = GUARD_NUM_W'(19);` | `GUARD_19_256: num = GUARD_NUM_W'(18);` | dv/unit/guard/run.sh | killed by the TR deadline check |
| M57 | common | rtl/common/tdv_ram_1p.sv:96 | datapath | swap & and \| | `rd_r <= i_en & ~i_wr;` | `rd_r <= i_en \| ~i_wr;` | dv/unit/tr/run.sh | killed by the RAM wrapper check after a read in reset |
| M58 | tr | rtl/tr/tdv_tr_kernel_store.sv:98 | control | invert condition | `if (queue_push) begin` | `if (!(queue_push)) begin` | dv/unit/tr/run.sh | killed by assertion `a_write_progress` of the kernel store |
| M60 | adapt | rtl/adapt/tdv_adapt_round.sv:162 | control | invert condition | `if (!i_rst_n) begin` | `if (!(!i_rst_n)) begin` | dv/unit/adapt/run.sh | killed by the settling check (capture 4 cycles after switch-done) |
| M61 | top | rtl/top/tdv_top.sv:394 | control | stuck bit | `assign capture_valid = dac_transfer;` | `assign capture_valid = (dac_transfer) \| 1'b1;` | dv/tests/run_top_mutant.sh | killed by `capture_dac_stall` (stall cause missed) |
| M62 | top | rtl/top/tdv_top.sv:383 | datapath | stuck bit | `assign dac_transfer = o_dac_tvalid && i_dac_tready;` | `assign dac_transfer = (o_dac_tvalid && i_dac_tready) \| 1'b1;` | dv/tests/run_top_mutant.sh | killed by assertion `a_tap_pair_on_transfer` in `basic_1k_sideband` |
| M63 | top | rtl/top/tdv_top.sv:395 | datapath | stuck bit | `assign capture_bank  = dac_head.bank;` | `assign capture_bank  = (dac_head.bank) \| 1'b1;` | dv/tests/run_top_mutant.sh | killed by `capture_clip_limit` (bank 1 recorded for a bank 0 capture) |
| M64 | regs | rtl/regs/tdv_regs.sv:615 | control | stuck bit | `read_value[SWITCH_ACTIVE_BIT]     = i_active_bank;` | `read_value[SWITCH_ACTIVE_BIT]     = (i_active_bank) \| 1'b1;` | dv/unit/regs/run.sh | killed by the DPD_SWITCH read-back (ACTIVE set with bank 0 in use) |
| M65 | regs | rtl/regs/tdv_regs.sv:691 | datapath | stuck bit | `assign o_sw_coef_wr_bank = bank_select;` | `assign o_sw_coef_wr_bank = (bank_select) \| 1'b1;` | dv/unit/regs/run.sh | killed by the software write strobe check (bank 1 named, bank 0 written) |
| M66 | intake | rtl/intake/tdv_intake_peak.sv:149 | control | stuck bit | `assign o_done  = done_r;` | `assign o_done  = (done_r) \| 1'b1;` | dv/unit/intake/run.sh | killed by assertion `a_peak_in_order` |
| M67 | interp | rtl/interp/tdv_limiter.sv:245 | control | swap + and - | `out_marker_r <= tag_r[OUT_AT-1].marker;` | `out_marker_r <= tag_r[OUT_AT+1].marker;` | dv/unit/interp/run.sh | killed by assertion `a_marker_latency` |
| M68 | interp | rtl/interp/tdv_hb_stage.sv:116 | control | swap + and - | `if (token_r[PRE_AT+tap/MULTS]) begin` | `if (token_r[PRE_AT-tap/MULTS]) begin` | dv/unit/interp/run.sh | killed by `interp_reset_mid_traffic_seed11` (14,557 of 19,808 outputs differ) |
| M69 | interp | rtl/interp/tdv_limiter.sv:138 | datapath | swap > and >= | `assign limited  = root > clip_r[ROOT_AT];` | `assign limited  = root >= clip_r[ROOT_AT];` | dv/unit/interp/run.sh | killed by assertion `a_operands_in_range` in the limiter's divider |
| M70 | interp | rtl/interp/tdv_limiter.sv:240 | datapath | swap + and - | `out_sample_r <= tag_r[OUT_AT-1].sample;` | `out_sample_r <= tag_r[OUT_AT+1].sample;` | dv/unit/interp/run.sh | killed by `interp_reset_mid_traffic_seed11` (4,673 of 19,808 outputs differ) |
| M72 | regress | rtl/regress/tdv_regress_round.sv:64 | datapath | swap + and - | `sum_q_r <= SUM_W'(i_value_q) + half;` | `sum_q_r <= SUM_W'(i_value_q) - half;` | dv/unit/regress/run.sh | killed by `knots_16k` (loads differ from the model, 0.189 of the bound) |
| M73 | regress | rtl/regress/tdv_regress_filter.sv:111 | datapath | stuck bit | `primary[i] = 1'b1;` | `primary[i] = 1'b0;` | dv/unit/regress/run.sh | killed by `knots_16k` (error 4,096 times the bound) |
| M74 | common | rtl/common/tdv_ram_2p.sv:116 | datapath | stuck bit | `rd_r <= i_rd_en;` | `rd_r <= (i_rd_en) \| 1'b1;` | dv/unit/regress/run.sh | killed by the two-port RAM wrapper check after a read in reset |
| M75 | regress | rtl/regress/tdv_regress_filter.sv:365 | control | constant off by one | `end else if (read_seg_r + SEG_W'(1) == knot) begin` | `end else if (read_seg_r + SEG_W'(2) == knot) begin` | dv/unit/regress/run.sh | killed by `knots_16k` (error 4,096 times the bound) |

## Rows per unit

The count below sorts rows by the file of their line, with TR split into the
pass engine (engine, peak search and kernel store) and step control. A unit
needs three killed rows on the current RTL. The Current column counts the rows
whose line is unchanged since the draw and that are killed or not yet run, as
`draw_mutants.py --fill` counts them.

| Unit | Rows | Killed | Waived | Current |
| --- | --- | --- | --- | --- |
| intake | 5 | 5 | 0 | 3 |
| TR pass engine and kernel store | 5 | 5 | 0 | 5 |
| TR step control | 4 | 4 | 0 | 4 |
| guard | 7 | 6 | 1 | 6 |
| interp | 11 | 11 | 0 | 6 |
| dpd | 4 | 4 | 0 | 4 |
| regs | 6 | 6 | 0 | 4 |
| common | 6 | 5 | 1 | 5 |
| align | 3 | 3 | 0 | 3 |
| regress | 3 | 3 | 0 | 3 |
| solver | 3 | 3 | 0 | 3 |
| adapt | 3 | 3 | 0 | 3 |
| top | 3 | 3 | 0 | 3 |

The intake and interpolator rows of the first draw hold old text that is still
in the RTL, but the line numbers they were drawn at never held that text in a
committed version, so their draw cannot be traced and they count as changed.
Intake and interp, like the other units whose RTL is changing now, get their
missing rows from the fill command below.

Rows M59 to M62 were drawn with `--add 1 --units regress`, `--add 1 --units
adapt` and `--add 3 --units top`, the last of which found two lines. The
top-level rows run against `dv/tests/run_top_mutant.sh`, six short top-level
cases, because the whole top-level suite on each mutant would not fit the CI
time budget.

Row M63 is the third top-level row, drawn with `--add 1 --units top` and
committed before its run. The other lines of the top are port connections and
wide assignments that no operator fits, and the two one-bit ones read fields of
a packed struct. The draw now takes the width of such a field from the struct
declared in the same file, so the stuck-bit fault could be placed on
`dac_head.bank`. The top-level rows and the DAC buffer (`tdv_skid_fifo`) run
against the short case set, and the gain block that the predistorter and the
regression share (`tdv_pwl_gain`) runs against the predistorter testbench.

Rows M64 and M65 were drawn on the registers with `--fill 3 --units guard regs
common top`. A fill traces each row in the history of the RTL (`git blame
--reverse` from the commit that held its line when the row was drawn). The
lines of M05 and M11 were realigned once and later restored to their drawn
text, so both count as changed and were drawn again, while the two rows stay in
the table as they are. A fill draws one row for each changed row that no later
row of the same unit or share has replaced, and at least enough rows for three
current ones that are killed or not yet run. TR step control counts apart from
the rest of TR, as the share line of `dv/mutants/units.txt` says. A row whose
drawn line cannot be found in the history counts as changed when it was drawn.

Rows M05, M11, M20, M26 and M63 to M65 were last run together with
`MUTANT_IDS="M05 M11 M20 M26 M63 M64 M65" MUTANT_JOBS=2
dv/mutants/run_mutants.sh regs top`, and every row but M65 was killed. M65
survived its first run, because no check read the bank of the software write
strobe, and was killed on its second run. The register testbench now checks
that the strobe names the bank that the write reaches, which the sequencer
needs to clear its unchecked flag only on a write to the previous bank.

After the intake, TR, DPD, interpolator and adaptation changes were merged,
the fill was run over those units with the RTL and the table committed:

```
dv/mutants/draw_mutants.py --fill 3 --units intake tr dpd interp align regress solver adapt
```

It drew M66 for the intake and M67 to M70 for the interpolator, whose earlier
rows cannot be traced to their drawn text in the history, and none for the
other units; TR was merged last, and the same fill over it drew nothing. The five rows were
committed before their run (`MUTANT_IDS="M66 M67 M68 M69 M70"
dv/mutants/run_mutants.sh intake interp`), and all five were killed.

Rows M71 to M73 were drawn on the rebuilt regression accumulator with
`dv/mutants/draw_mutants.py --fill 3 --units regress`, one control and two
datapath rows as the table's balance asks, and row M74 on its two-port RAM
wrapper with `--add 1 --units common --only rtl/common/tdv_ram_2p.sv`. The
four rows were committed before their run
(`MUTANT_IDS="M71 M72 M73 M74" MUTANT_JOBS=2 dv/mutants/run_mutants.sh
regress common`, 110 s). M72 changes no result beyond the accuracy bound and
is caught only by the bit-exact comparison with the model. M74 survived its
first run, as M57 did on the one-port wrapper. The regression testbench then
gained a check of the two-port wrapper's read data after a read in reset, and
M74 was run again and killed (`MUTANT_IDS="M74" dv/mutants/run_mutants.sh
regress common`).

Row M71 left the table because its line is gone. The input-filter
derivatives now form G z and conj(nu) z on one multiplier in six phases a
tap, so the phase test it inverted no longer exists. Row M75 took its place,
drawn with `dv/mutants/draw_mutants.py --fill 3 --units regress` on the
regression with its lag store, two column units and three-product lanes,
and the table was committed before its run. M72, M73, M74 and M75 were then
run together (`MUTANT_IDS="M72 M73 M74 M75" MUTANT_JOBS=2
dv/mutants/run_mutants.sh regress common`, 689 s), and all four were killed.

After any change to a unit's RTL, its rows are run again (for example `make
mutants UNITS="intake align regress solver adapt"`). A row whose line is gone
leaves the table, and the unit gets its new rows with `--fill 3 --units UNIT`.
New rows in a file that is still changing are left out with `--add N --units
UNIT --exclude` (for example `--units dpd --exclude rtl/dpd/tdv_dpd_gain.sv`).

The round control of the sequencer later moved from `tdv_adapt.sv` into
`tdv_adapt_round.sv`, and rows M41, M42 and M60 follow their lines there with
the same text. The operand gather, pivot check and solution commit of the
solver moved out of `tdv_solver_ctrl.sv` into modules of their own, and the
lines of M49, M51 and M53 stayed in that file. The six rows were then run
with `MUTANT_IDS="M41 M42 M49 M51 M53 M60" MUTANT_JOBS=3
dv/mutants/run_mutants.sh adapt solver`, and all six were killed (552 s of
wall time).

The sequencer phase in `ADAPT_STATUS` added lines to the round control, the
register file, the top level and the alignment unit. Every row in those
files kept its old text and moved by at most four lines, and
`draw_mutants.py --fill 3 --units adapt regs align top --dry-run` found every
row of these units current, so no row left the table and none was drawn. The rows of the four units were then run again with
`MUTANT_JOBS=2 dv/mutants/run_mutants.sh adapt regs align` (12 killed, 2,055 s
of wall time) and `MUTANT_JOBS=2 dv/mutants/run_mutants.sh top` (3 killed,
843 s).

The predistorter's sideband pipeline and output register moved from
`tdv_dpd.sv` into `tdv_dpd_side.sv`, and rows M04 and M19 follow their lines
there with the same text.

After the half-band table of longer stages, the second fractional-delay
refinement of the alignment, the kernel store that reads each row once and
the whole-word `KADDR` range check were merged, every row of those four units
was still current (`draw_mutants.py --fill 3 --units interp regs tr align
--dry-run` drew none). Their 29 rows were then run together with
`MUTANT_JOBS=2 dv/mutants/run_mutants.sh interp regs tr align`, and all 29
were killed (1,141 s of wall time on two jobs).

M18 changes only the rounds from which `tdv_interp` sizes the marker pipeline
of its latency assertion. With the generated table the changed expression
gives the same rounds for every stage (23 / 3, 7 / 2 and 5 / 2 in integer
division, or 7, 3 and 2), so there the mutant is the unchanged design. The
interpolator test therefore builds its testbench a second time on a test-only
table of shorter stages (`dv/tests/cases/tdv_hb_coef_short_pkg.sv`, T = 10, 6
and 6), compiled in place of the generated package. The model takes the same
table and gives the latency that the stage formula of the datapath
specification yields for it (119 cycles). On that table the changed expression
adds a round to stages 1 and 2, and `a_marker_latency` fails.
