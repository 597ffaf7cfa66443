// =============================================================================
// tdv_obs_align.sv : observation capture, alignment and replay
// =============================================================================
module tdv_obs_align
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_align_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  csample_t                        i_tap_x,
    input  csample_t                        i_tap_u,
    input  logic                            i_tap_valid,
    input  logic                            i_tap_bank,
    input  logic                            i_obs_tvalid,
    output logic                            o_obs_tready,
    input  logic            [CSAMPLE_W-1:0] i_obs_tdata,
    input  capture_cfg_t                    i_cfg,
    input  logic                            i_abort,
    input  logic                            i_capture_start,
    output logic                            o_busy,
    output logic                            o_aligning,
    output logic                            o_capture_done,
    output capture_result_t                 o_result,
    input  logic                            i_replay_start,
    output logic                            o_replay_valid,
    input  logic                            i_replay_ready,
    output replay_t                         o_replay,
    input  logic                            i_rd_en,
    input  logic            [          1:0] i_rd_sel,
    input  logic            [  Y_IDX_W-1:0] i_rd_addr,
    output logic            [CSAMPLE_W-1:0] o_rd_data
);

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  align_state_e                    state;
  logic                            abort;
  logic                            capture_start;
  logic                            capture_done;
  logic         [     CAUSE_W-1:0] capture_cause;
  logic                            capture_bank;
  logic         [CLIP_COUNT_W-1:0] clip_count;
  logic                            corr_start;
  logic         [   CAP_LEN_W-1:0] corr_len;
  logic                            corr_done;
  logic                            fit_start;
  fit_mode_e                       fit_mode;
  logic signed  [             1:0] fit_trial;
  logic                            fit_fine;
  logic         [        EP_W-1:0] err_minus;
  logic         [        EP_W-1:0] err_zero;
  logic         [        EP_W-1:0] err_plus;
  logic                            fit_done;
  logic signed  [      FRAC_W-1:0] frac;
  logic                            stream_start;
  stream_mode_e                    stream_mode;
  logic         [   CAP_LEN_W-1:0] cap_len;
  logic                            stream_done;
  logic         [        EP_W-1:0] err;
  logic         [        EP_W-1:0] den;
  logic                            gain_start;
  logic                            gain_solving;
  logic                            gain_done;
  cgain_t                          gain;
  logic         [       LAG_W-1:0] delay;

  tdv_align_sequence u_sequence (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_abort        (i_abort),
      .i_capture_start(i_capture_start),
      .i_replay_start (i_replay_start),
      .i_cap_len      (i_cfg.cap_len),
      .i_corr_len     (i_cfg.corr_len),
      .o_obs_tready   (o_obs_tready),
      .o_state        (state),
      .o_abort        (abort),
      .o_capture_start(capture_start),
      .i_capture_done (capture_done),
      .i_capture_cause(capture_cause),
      .i_capture_bank (capture_bank),
      .i_clip_count   (clip_count),
      .o_corr_start   (corr_start),
      .o_corr_len     (corr_len),
      .i_corr_done    (corr_done),
      .i_delay        (delay),
      .o_fit_start    (fit_start),
      .o_fit_mode     (fit_mode),
      .o_fit_trial    (fit_trial),
      .o_fit_fine     (fit_fine),
      .o_err_minus    (err_minus),
      .o_err_zero     (err_zero),
      .o_err_plus     (err_plus),
      .i_fit_done     (fit_done),
      .i_frac         (frac),
      .o_stream_start (stream_start),
      .o_stream_mode  (stream_mode),
      .o_cap_len      (cap_len),
      .i_stream_done  (stream_done),
      .i_err          (err),
      .i_den          (den),
      .o_gain_start   (gain_start),
      .o_gain_solving (gain_solving),
      .i_gain_done    (gain_done),
      .i_gain         (gain),
      .o_busy         (o_busy),
      .o_aligning     (o_aligning),
      .o_capture_done (o_capture_done),
      .o_result       (o_result)
  );

  // ---------------------------------------------------------------------------
  // Correlation
  // ---------------------------------------------------------------------------
  logic                     corr_u_rd;
  logic     [XU_ADDR_W-1:0] corr_u_addr;
  logic                     corr_y_rd;
  logic     [ Y_ADDR_W-1:0] corr_y_addr;
  logic     [   MAG2_W-1:0] mag2_before;
  logic     [   MAG2_W-1:0] mag2_peak;
  logic     [   MAG2_W-1:0] mag2_after;
  xu_word_t                 xu_rdata;
  logic     [    MEM_W-1:0] y_rdata;

  tdv_align_corr u_corr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_abort      (abort),
      .i_start      (corr_start),
      .i_corr_len   (corr_len),
      .o_u_rd       (corr_u_rd),
      .o_u_addr     (corr_u_addr),
      .i_u_rdata    (xu_rdata.u),
      .o_y_rd       (corr_y_rd),
      .o_y_addr     (corr_y_addr),
      .i_y_rdata    (y_rdata),
      .o_done       (corr_done),
      .o_delay      (delay),
      .o_mag2_before(mag2_before),
      .o_mag2_peak  (mag2_peak),
      .o_mag2_after (mag2_after)
  );

  // ---------------------------------------------------------------------------
  // Streaming passes
  // ---------------------------------------------------------------------------
  logic signed  [SHIFT_OFFSET_W-1:0] offset;
  farrow_coef_t                      coef;
  logic                              stream_xu_rd;
  logic         [     XU_ADDR_W-1:0] stream_xu_addr;
  logic                              stream_y_rd;
  logic         [      Y_ADDR_W-1:0] stream_y_addr;
  logic signed  [     NUM_ACC_W-1:0] num_i;
  logic signed  [     NUM_ACC_W-1:0] num_q;
  logic signed  [         INV_W-1:0] inv_i;
  logic signed  [         INV_W-1:0] inv_q;
  logic         [      ZSHIFT_W-1:0] z_shift;

  tdv_align_stream u_stream (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (abort),
      .i_start       (stream_start),
      .i_mode        (stream_mode),
      .i_cap_len     (cap_len),
      .i_offset      (offset),
      .i_coef        (coef),
      .i_inv_i       (inv_i),
      .i_inv_q       (inv_q),
      .i_z_shift     (z_shift),
      .o_xu_rd       (stream_xu_rd),
      .o_xu_addr     (stream_xu_addr),
      .i_xu_rdata    (xu_rdata),
      .o_y_rd        (stream_y_rd),
      .o_y_addr      (stream_y_addr),
      .i_y_rdata     (y_rdata),
      .o_done        (stream_done),
      .o_num_i       (num_i),
      .o_num_q       (num_q),
      .o_den         (den),
      .o_err         (err),
      .o_replay_valid(o_replay_valid),
      .i_replay_ready(i_replay_ready),
      .o_replay      (o_replay)
  );

  // ---------------------------------------------------------------------------
  // Delay fit and gain solution
  // ---------------------------------------------------------------------------
  tdv_align_solve u_solve (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_abort       (abort),
      .i_gain_solving(gain_solving),
      .i_fit_start   (fit_start),
      .i_fit_mode    (fit_mode),
      .i_fit_trial   (fit_trial),
      .i_fit_fine    (fit_fine),
      .i_delay       (delay),
      .i_mag2_before (mag2_before),
      .i_mag2_peak   (mag2_peak),
      .i_mag2_after  (mag2_after),
      .i_err_minus   (err_minus),
      .i_err_zero    (err_zero),
      .i_err_plus    (err_plus),
      .o_fit_done    (fit_done),
      .o_frac        (frac),
      .o_offset      (offset),
      .o_coef        (coef),
      .i_gain_start  (gain_start),
      .i_num_i       (num_i),
      .i_num_q       (num_q),
      .i_den         (den),
      .o_gain_done   (gain_done),
      .o_gain        (gain),
      .o_inv_i       (inv_i),
      .o_inv_q       (inv_q),
      .o_z_shift     (z_shift)
  );

  // ---------------------------------------------------------------------------
  // Capture and its memories
  // ---------------------------------------------------------------------------
  tdv_align_store u_store (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (state),
      .i_abort         (abort),
      .i_capture_start (capture_start),
      .i_cfg           (i_cfg),
      .i_tap_x         (i_tap_x),
      .i_tap_u         (i_tap_u),
      .i_tap_valid     (i_tap_valid),
      .i_tap_bank      (i_tap_bank),
      .i_obs_valid     (i_obs_tvalid),
      .i_obs_data      (i_obs_tdata),
      .o_capture_done  (capture_done),
      .o_capture_cause (capture_cause),
      .o_capture_bank  (capture_bank),
      .o_clip_count    (clip_count),
      .i_corr_u_rd     (corr_u_rd),
      .i_corr_u_addr   (corr_u_addr),
      .i_corr_y_rd     (corr_y_rd),
      .i_corr_y_addr   (corr_y_addr),
      .i_stream_xu_rd  (stream_xu_rd),
      .i_stream_xu_addr(stream_xu_addr),
      .i_stream_y_rd   (stream_y_rd),
      .i_stream_y_addr (stream_y_addr),
      .o_xu_rdata      (xu_rdata),
      .o_y_rdata       (y_rdata),
      .i_rd_en         (i_rd_en),
      .i_rd_sel        (i_rd_sel),
      .i_rd_addr       (i_rd_addr),
      .o_rd_data       (o_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_obs_tready);
  a_ready_out_of_reset :
  assert property (@(posedge i_clk) $past(i_rst_n) && i_rst_n |-> o_obs_tready);
  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture_done |=> !o_capture_done);
  a_done_ends_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture_done |-> !o_busy);
  a_result_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_busy && !capture_start && !$past(
      capture_start
  ) |=> $stable(
      o_result
  ));
  a_cfg_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_busy && state != ALIGN_REPLAY |-> $stable(
      i_cfg
  ));
  a_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !o_busy);
  a_replay_valid_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_replay_valid |-> o_busy);
  a_replay_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_replay_valid && !i_replay_ready && !abort |=> o_replay_valid && $stable(
      o_replay
  ));
  a_abort_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort |=> !o_busy);
  a_abort_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      abort |=> !o_capture_done && !o_replay_valid);
`endif

endmodule
