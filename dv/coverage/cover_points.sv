// =============================================================================
// cover_points.sv : test plan cover points bound into tdv_top
// =============================================================================
module tdv_cover_points
  import tdv_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_in_tvalid,
    input logic                        i_in_tready,
    input logic                        i_dac_tvalid,
    input logic                        i_dac_tready,
    input logic                        i_dac_marker,
    input buf_state_e                  i_buf_state      [NUM_BUFFERS],
    input sym_desc_t                   i_buf_desc       [NUM_BUFFERS],
    input logic       [ BUF_IDX_W-1:0] i_drain_ptr,
    input logic                        i_drain_start,
    input logic                        i_evt_early_last,
    input logic                        i_evt_late_last,
    input logic                        i_evt_bad_code,
    input logic                        i_evt_underflow,
    input logic                        i_evt_size_change,
    input logic                        i_mode_marker,
    input dpd_mode_e                   i_mode,
    input logic                        i_switch_done,
    input logic                        i_switch_timeout,
    input logic       [LIM_GAIN_W-1:0] i_limiter_gain,
    input logic                        i_limiter_bypass,
    input logic                        i_tr_stat_valid,
    input logic       [    PASS_W-1:0] i_tr_stat_passes,
    input logic       [ TR_EXIT_W-1:0] i_tr_stat_exit,
    input logic                        i_kernel_refused
);

  localparam logic [LIM_GAIN_W-1:0] GAIN_ONE = LIM_GAIN_W'(1 << SAMPLE_FRAC);

  // ---------------------------------------------------------------------------
  // Derived terms
  // ---------------------------------------------------------------------------
  logic                    all_busy;
  logic                    draining;
  logic                    traffic;
  logic                    transmit;
  logic [ SIZE_CODE_W-1:0] drain_size;
  logic [GUARD_CODE_W-1:0] drain_guard;

  always_comb begin
    all_busy = 1'b1;
    draining = 1'b0;
    for (int idx = 0; idx < NUM_BUFFERS; idx++) begin
      all_busy = all_busy && (i_buf_state[idx] != BUF_FREE);
      draining = draining || (i_buf_state[idx] == BUF_DRAIN);
    end
  end

  assign transmit    = i_dac_tvalid && i_dac_tready;
  assign traffic     = (i_in_tvalid && i_in_tready) || draining;
  assign drain_size  = i_buf_desc[i_drain_ptr].size;
  assign drain_guard = i_buf_desc[i_drain_ptr].guard;

  // ---------------------------------------------------------------------------
  // FFT size drained
  // ---------------------------------------------------------------------------
  c_drain_1k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_start && drain_size == FFT_1K);
  c_drain_2k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_start && drain_size == FFT_2K);
  c_drain_4k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_start && drain_size == FFT_4K);
  c_drain_8k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_start && drain_size == FFT_8K);
  c_drain_16k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_start && drain_size == FFT_16K);
  c_drain_32k :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_drain_start && drain_size == FFT_32K);

  // ---------------------------------------------------------------------------
  // Guard drained
  // ---------------------------------------------------------------------------
  c_guard_1_128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_start && drain_guard == GUARD_1_128);
  c_guard_1_32 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_start && drain_guard == GUARD_1_32);
  c_guard_1_16 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_start && drain_guard == GUARD_1_16);
  c_guard_19_256 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_start && drain_guard == GUARD_19_256);
  c_guard_1_8 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_start && drain_guard == GUARD_1_8);
  c_guard_19_128 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_start && drain_guard == GUARD_19_128);
  c_guard_1_4 :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_drain_start && drain_guard == GUARD_1_4);

  // ---------------------------------------------------------------------------
  // Input errors and schedule
  // ---------------------------------------------------------------------------
  c_early_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_early_last);
  c_late_last :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_late_last);
  c_bad_code :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_bad_code);
  c_underflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_underflow);
  c_size_change_all_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_size_change && all_busy);

  // ---------------------------------------------------------------------------
  // Predistorter banks and modes
  // ---------------------------------------------------------------------------
  c_bank_switch :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_switch_done);
  c_switch_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_switch_timeout);
  c_mode_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      transmit && i_mode_marker && i_mode == DPD_BYPASS);
  c_mode_frozen :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      transmit && i_mode_marker && i_mode == DPD_FROZEN);
  c_mode_adaptive :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      transmit && i_mode_marker && i_mode == DPD_ADAPTIVE);

  // ---------------------------------------------------------------------------
  // Limiter and DAC stream
  // ---------------------------------------------------------------------------
  c_limiter_active :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      transmit && !i_limiter_bypass && i_limiter_gain < GAIN_ONE);
  c_dac_stall_marker :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dac_tvalid && !i_dac_tready && i_dac_marker);

  // ---------------------------------------------------------------------------
  // Tone reservation
  // ---------------------------------------------------------------------------
  c_tr_reduced :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tr_stat_valid && i_tr_stat_exit != TR_EXIT_SKIPPED && i_tr_stat_passes != '0);
  c_tr_early_exit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tr_stat_valid && i_tr_stat_exit == TR_EXIT_CLEAR);
  c_tr_deadline_exit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tr_stat_valid && i_tr_stat_exit == TR_EXIT_DEADLINE);
  c_tr_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_tr_stat_valid && i_tr_stat_exit == TR_EXIT_SKIPPED);
  c_tr_kernel_refused :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_kernel_refused);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  c_reset_in_traffic :
  cover property (@(posedge i_clk) !i_rst_n && $past(i_rst_n && traffic));

endmodule

// Scale stage of tdv_limiter (SCALE_AT = 44), where gain_r meets its sample
bind tdv_top tdv_cover_points u_cover_points (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_in_tvalid      (i_in_tvalid),
    .i_in_tready      (o_in_tready),
    .i_dac_tvalid     (o_dac_tvalid),
    .i_dac_tready     (i_dac_tready),
    .i_dac_marker     (o_dac_tuser[0]),
    .i_buf_state      (buf_state),
    .i_buf_desc       (buf_desc),
    .i_drain_ptr      (drain_ptr),
    .i_drain_start    (drain_start),
    .i_evt_early_last (evt_early_last),
    .i_evt_late_last  (evt_late_last),
    .i_evt_bad_code   (evt_bad_code),
    .i_evt_underflow  (evt_underflow),
    .i_evt_size_change(evt_size_change),
    .i_mode_marker    (interp_marker),
    .i_mode           (dpd_mode),
    .i_switch_done    (switch_done),
    .i_switch_timeout (switch_timeout_evt),
    .i_limiter_gain   (u_interp.u_limiter.gain_r),
    .i_limiter_bypass (u_interp.u_limiter.tag_r[44].bypass),
    .i_tr_stat_valid  (tr_stat_valid),
    .i_tr_stat_passes (tr_stat_passes),
    .i_tr_stat_exit   (tr_stat_exit),
    .i_kernel_refused (u_regs.kernel_refused)
);
