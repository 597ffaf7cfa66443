// =============================================================================
// tdv_align_sequence.sv : alignment sequence, trials and capture result
// =============================================================================
module tdv_align_sequence
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_align_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_abort,
    input  logic                               i_capture_start,
    input  logic                               i_replay_start,
    input  logic            [   CAP_LEN_W-1:0] i_cap_len,
    input  logic            [   CAP_LEN_W-1:0] i_corr_len,
    output logic                               o_obs_tready,
    output align_state_e                       o_state,
    output logic                               o_abort,
    output logic                               o_capture_start,
    input  logic                               i_capture_done,
    input  logic            [     CAUSE_W-1:0] i_capture_cause,
    input  logic                               i_capture_bank,
    input  logic            [CLIP_COUNT_W-1:0] i_clip_count,
    output logic                               o_corr_start,
    output logic            [   CAP_LEN_W-1:0] o_corr_len,
    input  logic                               i_corr_done,
    input  logic            [       LAG_W-1:0] i_delay,
    output logic                               o_fit_start,
    output fit_mode_e                          o_fit_mode,
    output logic signed     [             1:0] o_fit_trial,
    output logic                               o_fit_fine,
    output logic            [        EP_W-1:0] o_err_minus,
    output logic            [        EP_W-1:0] o_err_zero,
    output logic            [        EP_W-1:0] o_err_plus,
    input  logic                               i_fit_done,
    input  logic signed     [      FRAC_W-1:0] i_frac,
    output logic                               o_stream_start,
    output stream_mode_e                       o_stream_mode,
    output logic            [   CAP_LEN_W-1:0] o_cap_len,
    input  logic                               i_stream_done,
    input  logic            [        EP_W-1:0] i_err,
    input  logic            [        EP_W-1:0] i_den,
    output logic                               o_gain_start,
    output logic                               o_gain_solving,
    input  logic                               i_gain_done,
    input  cgain_t                             i_gain,
    output logic                               o_busy,
    output logic                               o_aligning,
    output logic                               o_capture_done,
    output capture_result_t                    o_result
);

  // ---------------------------------------------------------------------------
  // Observation ready
  // ---------------------------------------------------------------------------
  logic obs_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      obs_ready_r <= 1'b0;
    end else begin
      obs_ready_r <= 1'b1;
    end
  end

  assign o_obs_tready = obs_ready_r;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Three trials at delta_f minus, at and plus half a sample each take a gain
  // pass, a gain solution and an error pass. The vertex of their errors gives
  // delta_1, and three trials at delta_1 minus, at and plus 1/16 sample take
  // the same steps. Their vertex gives the final delay, which takes them once
  // more.
  align_state_e                   state_r;
  logic         [  CAP_LEN_W-1:0] cap_len_r;
  logic         [  CAP_LEN_W-1:0] corr_len_r;
  logic                           accepted_r;
  logic                           refine_r;
  logic         [TRIAL_IDX_W-1:0] trial_r;
  logic         [       EP_W-1:0] trial_err_r   [TRIALS];
  logic                           abort;
  logic                           capture_start;
  logic                           replay_start;
  logic                           capture_end;
  logic                           error_end;
  logic                           final_trial;
  logic                           last_trial;

  // An abort in the cycle of a start wins, and an abort while idle does nothing.
  assign abort = i_abort && (state_r != ALIGN_IDLE);
  assign capture_start = (state_r == ALIGN_IDLE) && i_capture_start && !i_abort;
  assign replay_start = (state_r == ALIGN_IDLE) && !i_capture_start && i_replay_start &&
      accepted_r && !i_abort;
  assign capture_end = (state_r == ALIGN_CAPTURE) && i_capture_done;
  assign error_end = (state_r == ALIGN_ERROR_PASS) && i_stream_done;
  assign final_trial = refine_r && trial_r == TRIAL_IDX_W'(TRIALS);
  assign last_trial = trial_r == TRIAL_IDX_W'(TRIALS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ALIGN_IDLE;
      accepted_r <= 1'b0;
    end else if (abort) begin
      state_r <= ALIGN_IDLE;
    end else begin
      case (state_r)
        ALIGN_IDLE: begin
          if (capture_start) begin
            state_r    <= ALIGN_CAPTURE;
            accepted_r <= 1'b0;
          end else if (replay_start) begin
            state_r <= ALIGN_REPLAY;
          end
        end
        ALIGN_CAPTURE: begin
          if (i_capture_done) begin
            state_r <= (i_capture_cause == '0) ? ALIGN_CORRELATE : ALIGN_IDLE;
          end
        end
        ALIGN_CORRELATE:  if (i_corr_done) state_r <= ALIGN_FIT;
        ALIGN_FIT:        if (i_fit_done) state_r <= ALIGN_GAIN_PASS;
        ALIGN_GAIN_PASS:  if (i_stream_done) state_r <= ALIGN_GAIN_SOLVE;
        ALIGN_GAIN_SOLVE: if (i_gain_done) state_r <= ALIGN_ERROR_PASS;
        ALIGN_ERROR_PASS: begin
          if (i_stream_done) begin
            if (final_trial) begin
              state_r    <= ALIGN_IDLE;
              accepted_r <= 1'b1;
            end else begin
              state_r <= ALIGN_FIT;
            end
          end
        end
        ALIGN_REPLAY:     if (i_stream_done) state_r <= ALIGN_IDLE;
        default:          state_r <= ALIGN_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refine_r <= 1'b0;
      trial_r  <= '0;
    end else if (capture_start) begin
      refine_r <= 1'b0;
      trial_r  <= '0;
    end else if (error_end && !final_trial) begin
      if (!refine_r && last_trial) begin
        refine_r <= 1'b1;
        trial_r  <= '0;
      end else begin
        trial_r <= trial_r + TRIAL_IDX_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (error_end && !final_trial) begin
      trial_err_r[trial_r] <= i_err;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_len_r  <= '0;
      corr_len_r <= '0;
    end else if (capture_start) begin
      cap_len_r  <= i_cap_len;
      corr_len_r <= i_corr_len;
    end
  end

  // ---------------------------------------------------------------------------
  // Step starts
  // ---------------------------------------------------------------------------
  // The correlation fit places the first trial, the next two only move it,
  // and each vertex places the trial or delay that follows it.
  always_comb begin
    o_fit_start = 1'b0;
    o_fit_mode  = FIT_MODE_CORR;
    o_fit_trial = -2'sd1;
    o_fit_fine  = 1'b0;
    if (state_r == ALIGN_CORRELATE && i_corr_done) begin
      o_fit_start = 1'b1;
    end
    if (error_end && !final_trial) begin
      o_fit_start = 1'b1;
      o_fit_fine  = 1'b1;
      if (last_trial && !refine_r) begin
        o_fit_mode  = FIT_MODE_VERTEX;
        o_fit_trial = -2'sd1;
      end else if (last_trial) begin
        o_fit_mode  = FIT_MODE_REFINE;
        o_fit_trial = 2'sd0;
      end else begin
        o_fit_mode  = FIT_MODE_COEF;
        o_fit_trial = (trial_r == '0) ? 2'sd0 : 2'sd1;
        o_fit_fine  = refine_r;
      end
    end
  end

  always_comb begin
    o_stream_start = 1'b0;
    o_stream_mode  = MODE_GAIN;
    if (state_r == ALIGN_FIT && i_fit_done) begin
      o_stream_start = 1'b1;
    end
    if (state_r == ALIGN_GAIN_SOLVE && i_gain_done) begin
      o_stream_start = 1'b1;
      o_stream_mode  = MODE_ALIGN;
    end
    if (replay_start) begin
      o_stream_start = 1'b1;
      o_stream_mode  = MODE_REPLAY;
    end
  end

  assign o_state = state_r;
  assign o_abort = abort;
  assign o_capture_start = capture_start;
  assign o_corr_start = capture_end && i_capture_cause == '0;
  assign o_corr_len = corr_len_r;
  assign o_cap_len = cap_len_r;
  assign o_err_minus = trial_err_r[0];
  assign o_err_zero = trial_err_r[1];
  assign o_err_plus = trial_err_r[2];
  assign o_gain_start = state_r == ALIGN_GAIN_PASS && i_stream_done;
  assign o_gain_solving = state_r == ALIGN_GAIN_SOLVE;
  assign o_busy = state_r != ALIGN_IDLE;

  // Capture memories full, delay and gain being fitted
  assign o_aligning = state_r inside {ALIGN_CORRELATE, ALIGN_FIT, ALIGN_GAIN_PASS, ALIGN_GAIN_SOLVE,
                                      ALIGN_ERROR_PASS};

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  capture_result_t result_r;
  logic            done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      result_r <= '0;
      done_r   <= 1'b0;
    end else if (abort) begin
      done_r <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (capture_start) begin
        result_r <= '0;
      end
      if (capture_end) begin
        result_r.cause      <= i_capture_cause;
        result_r.bank       <= i_capture_bank;
        result_r.clip_count <= i_clip_count;
        done_r              <= i_capture_cause != '0;
      end
      if (error_end && final_trial) begin
        result_r.delay <= i_delay;
        result_r.frac  <= i_frac;
        result_r.gain  <= i_gain;
        result_r.err   <= i_err;
        result_r.pwr   <= i_den;
        done_r         <= 1'b1;
      end
    end
  end

  assign o_capture_done = done_r;
  assign o_result       = result_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_trial_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      int'(trial_r) < TRIALS || (refine_r && int'(trial_r) == TRIALS));
  a_one_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(capture_start && replay_start));
  a_abort_to_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) abort |=> state_r == ALIGN_IDLE);
  a_replay_accepted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) replay_start |-> accepted_r);
`endif

endmodule
