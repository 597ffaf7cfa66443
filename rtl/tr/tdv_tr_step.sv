// =============================================================================
// tdv_tr_step.sv : TR step control, pass count, deadline and statistics
// =============================================================================
module tdv_tr_step
  import tdv_pkg::*;
#(
    parameter  int STEP_W     = TR_STEP_W,
    parameter  int PEAK_DELAY = 12,            // engine, last pair read to peak valid
    localparam int POWER_W    = PEAK_POWER_W,
    localparam int ROOT_W     = SAMPLE_W,
    localparam int EXIT_W     = TR_EXIT_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Intake buffers
    input  buf_state_e                 i_buf_state [NUM_BUFFERS],
    input  sym_desc_t                  i_buf_desc  [NUM_BUFFERS],
    input  logic       [BUF_IDX_W-1:0] i_reduce_ptr,
    output logic                       o_tr_take,
    output logic                       o_tr_done,

    // Drain schedule
    input logic [TIME_W-1:0] i_timestamp,
    input logic [TIME_W-1:0] i_tr_deadline,
    input logic              i_tr_deadline_valid,

    // Pass engine
    output logic                            o_fetch,
    output logic                            o_pass_start,
    output logic        [  SIZE_CODE_W-1:0] o_size,
    output logic        [KERNEL_BASE_W-1:0] o_kernel_base,
    output logic        [ SAMPLE_IDX_W-1:0] o_peak_index,
    output logic signed [       STEP_W-1:0] o_step_i,
    output logic signed [       STEP_W-1:0] o_step_q,
    input  logic                            i_fetch_valid,
    input  csample_t                        i_fetch_sample,
    input  logic                            i_peak_valid,
    input  logic        [      POWER_W-1:0] i_peak_power,
    input  logic        [ SAMPLE_IDX_W-1:0] i_peak_index,
    input  csample_t                        i_peak_sample,

    // Statistics and events
    output logic              o_stat_valid,
    output logic [PASS_W-1:0] o_stat_passes,
    output logic [EXIT_W-1:0] o_stat_exit,
    output logic [ROOT_W-1:0] o_stat_peak_before,
    output logic [ROOT_W-1:0] o_stat_peak_after,
    output logic              o_evt_deadline
);

  localparam int ISQRT_LATENCY = ROOT_W;
  localparam int QUOTIENT_W = SAMPLE_FRAC;
  localparam int DIV_LATENCY = QUOTIENT_W;
  localparam int DIVIDEND_W = ROOT_W + SAMPLE_FRAC;
  localparam int GAIN_W = 16;
  localparam int GAIN_PRODUCT_W = GAIN_W + QUOTIENT_W;
  localparam int GAIN_SUM_W = GAIN_PRODUCT_W + 1;
  localparam int STEP_PRODUCT_W = GAIN_W + 1 + SAMPLE_W;
  localparam int LANE_SEL_W = $clog2(2 * SAMPLES_PER_WORD);
  localparam int NEED_W = 16;
  localparam logic [GAIN_SUM_W-1:0] GAIN_HALF = {
    (GAIN_SUM_W - SAMPLE_FRAC)'(0), 1'b1, (SAMPLE_FRAC - 1)'(0)
  };
  localparam logic signed [STEP_PRODUCT_W-1:0] STEP_HALF = STEP_PRODUCT_W'(1) <<< (SAMPLE_FRAC - 1);

  // Decision to next decision is START_DELAY + N/16 + PEAK_DELAY + ISQRT_LATENCY,
  // and the buffer reaches WAIT_OUT HANDOVER cycles after a final decision.
  localparam int START_DELAY = DIV_LATENCY + 1;
  localparam int PASS_OVERHEAD = START_DELAY + PEAK_DELAY + ISQRT_LATENCY;
  localparam int HANDOVER = 2;
  localparam int READY_LEAD = 8;
  localparam int DEADLINE_MARGIN = PASS_OVERHEAD + HANDOVER + READY_LEAD;


  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_FETCH  = 3'd1,
    ST_ROOT   = 3'd2,
    ST_DECIDE = 3'd3,
    ST_STEP   = 3'd4,
    ST_SWEEP  = 3'd5
  } step_state_e;

  // ---------------------------------------------------------------------------
  // Buffer at the reduce pointer
  // ---------------------------------------------------------------------------
  buf_state_e reduce_state;
  // Only the TR fields of the descriptor are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  sym_desc_t  reduce_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       reduce_waiting;
  logic       tr_wanted;
  logic       skip_now;

  assign reduce_state   = i_buf_state[i_reduce_ptr];
  assign reduce_desc    = i_buf_desc[i_reduce_ptr];
  assign reduce_waiting = reduce_state == BUF_WAIT_TR;
  assign tr_wanted      = reduce_desc.tr_en && reduce_desc.kernel_valid;

  // ---------------------------------------------------------------------------
  // Symbol state
  // ---------------------------------------------------------------------------
  step_state_e                     state_r;
  step_state_e                     state_nxt;
  logic                            first_r;
  logic        [  SIZE_CODE_W-1:0] size_r;
  logic        [KERNEL_BASE_W-1:0] base_r;
  logic        [       PASS_W-1:0] passes_cfg_r;
  logic        [       PASS_W-1:0] passes_run_r;
  logic        [       ROOT_W-1:0] clip_r;
  logic        [       GAIN_W-1:0] gain_r;
  logic        [      POWER_W-1:0] desc_power_r;
  logic        [ SAMPLE_IDX_W-1:0] peak_index_r;
  csample_t                        peak_sample_r;
  logic        [       ROOT_W-1:0] before_r;
  logic        [       NEED_W-1:0] need_r;

  assign o_tr_take = (state_r == ST_IDLE) && reduce_waiting && tr_wanted;
  assign skip_now  = (state_r == ST_IDLE) && reduce_waiting && !tr_wanted;

  // ---------------------------------------------------------------------------
  // Square root of the peak power
  // ---------------------------------------------------------------------------
  logic [      POWER_W-1:0] root_input;
  logic [       ROOT_W-1:0] root;
  logic [ISQRT_LATENCY-1:0] tr_token_r;
  logic [ISQRT_LATENCY-1:0] skip_token_r;
  logic                     tr_token_in;

  // The input holds still while a decision waits for the deadline, so the root
  // stays valid without a copy.
  always_comb begin
    if (skip_now) begin
      root_input = reduce_desc.peak_power;
    end else if (first_r) begin
      root_input = desc_power_r;
    end else begin
      root_input = i_peak_power;
    end
  end

  assign tr_token_in = (state_r == ST_FETCH) || ((state_r == ST_SWEEP) && i_peak_valid);

  tdv_isqrt #(
      .VALUE_W(POWER_W),
      .ROOT_W (ROOT_W)
  ) u_isqrt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(1'b1),
      .i_value (root_input),
      .o_root  (root)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tr_token_r   <= '0;
      skip_token_r <= '0;
    end else begin
      tr_token_r   <= {tr_token_r[ISQRT_LATENCY-2:0], tr_token_in};
      skip_token_r <= {skip_token_r[ISQRT_LATENCY-2:0], skip_now};
    end
  end

  // ---------------------------------------------------------------------------
  // Decision
  // ---------------------------------------------------------------------------
  logic              deciding;
  logic              count_reached;
  logic              clear;
  logic [TIME_W-1:0] slack;
  logic              deadline_ok;
  logic              deadline_wait;
  logic              go;
  logic              finish;
  logic [EXIT_W-1:0] finish_exit;

  assign deciding = ((state_r == ST_ROOT) && tr_token_r[ISQRT_LATENCY-1]) || (state_r == ST_DECIDE);
  assign count_reached = passes_run_r >= passes_cfg_r;
  assign clear = root <= clip_r;
  assign slack = i_tr_deadline - i_timestamp;
  assign deadline_ok = !slack[TIME_W-1] && (slack >= TIME_W'(need_r));
  // A pass that would need the deadline waits until it is valid.
  assign deadline_wait = deciding && !count_reached && !clear && !i_tr_deadline_valid;
  assign go = deciding && !count_reached && !clear && i_tr_deadline_valid && deadline_ok;
  assign finish = deciding && !deadline_wait && !go;

  always_comb begin
    if (count_reached) begin
      finish_exit = TR_EXIT_COUNT;
    end else if (clear) begin
      finish_exit = TR_EXIT_CLEAR;
    end else begin
      finish_exit = TR_EXIT_DEADLINE;
    end
  end

  // ---------------------------------------------------------------------------
  // Step, c = rnd(rnd(mu (2^15 - q), 15) x_m, 15)
  // ---------------------------------------------------------------------------
  logic                             quotient_valid;
  logic        [    QUOTIENT_W-1:0] quotient;
  logic                             gain_valid_r;
  logic        [GAIN_PRODUCT_W-1:0] gain_product_r;
  logic        [    GAIN_SUM_W-1:0] gain_sum;
  logic                             scale_valid_r;
  logic        [        GAIN_W-1:0] scale_r;
  logic signed [STEP_PRODUCT_W-1:0] step_product_i_r;
  logic signed [STEP_PRODUCT_W-1:0] step_product_q_r;
  logic signed [STEP_PRODUCT_W-1:0] step_sum_i;
  logic signed [STEP_PRODUCT_W-1:0] step_sum_q;
  logic signed [        STEP_W-1:0] step_i_r;
  logic signed [        STEP_W-1:0] step_q_r;

  tdv_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (ROOT_W),
      .QUOTIENT_W(QUOTIENT_W)
  ) u_div (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (1'b1),
      .i_valid   (go),
      .i_dividend({clip_r, SAMPLE_FRAC'(0)}),
      .i_divisor (root),
      .o_valid   (quotient_valid),
      .o_quotient(quotient)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gain_valid_r  <= 1'b0;
      scale_valid_r <= 1'b0;
    end else begin
      gain_valid_r  <= quotient_valid;
      scale_valid_r <= gain_valid_r;
    end
  end

  // mu e is formed as mu 2^15 - mu q, so the multiply takes the quotient as is.
  assign gain_sum = {1'b0, gain_r, SAMPLE_FRAC'(0)} - GAIN_SUM_W'(gain_product_r) + GAIN_HALF;

  always_ff @(posedge i_clk) begin
    if (quotient_valid) begin
      gain_product_r <= GAIN_PRODUCT_W'(gain_r) * GAIN_PRODUCT_W'(quotient);
    end
    if (gain_valid_r) begin
      scale_r <= GAIN_W'(gain_sum >> SAMPLE_FRAC);
    end
    if (scale_valid_r) begin
      step_product_i_r <= $signed({1'b0, scale_r}) * STEP_PRODUCT_W'(peak_sample_r.i);
      step_product_q_r <= $signed({1'b0, scale_r}) * STEP_PRODUCT_W'(peak_sample_r.q);
    end
  end

  assign step_sum_i = step_product_i_r + STEP_HALF;
  assign step_sum_q = step_product_q_r + STEP_HALF;

  // The step registers hold through the sweep that uses them.
  logic step_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_valid_r <= 1'b0;
      step_i_r     <= '0;
      step_q_r     <= '0;
    end else begin
      step_valid_r <= scale_valid_r;
      if (step_valid_r) begin
        step_i_r <= STEP_W'(step_sum_i >>> SAMPLE_FRAC);
        step_q_r <= STEP_W'(step_sum_q >>> SAMPLE_FRAC);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sequencing
  // ---------------------------------------------------------------------------
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE: begin
        if (o_tr_take) begin
          state_nxt = ST_FETCH;
        end
      end
      ST_FETCH: state_nxt = ST_ROOT;
      ST_ROOT, ST_DECIDE: begin
        if (go) begin
          state_nxt = ST_STEP;
        end else if (finish) begin
          state_nxt = ST_IDLE;
        end else if (deadline_wait) begin
          state_nxt = ST_DECIDE;
        end
      end
      ST_STEP: begin
        if (gain_valid_r) begin
          state_nxt = ST_SWEEP;
        end
      end
      ST_SWEEP: begin
        if (i_peak_valid) begin
          state_nxt = ST_ROOT;
        end
      end
      default:  state_nxt = ST_IDLE;
    endcase
  end

  assign o_fetch      = state_r == ST_FETCH;
  assign o_pass_start = (state_r == ST_STEP) && gain_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      first_r      <= 1'b0;
      size_r       <= '0;
      base_r       <= '0;
      passes_cfg_r <= '0;
      passes_run_r <= '0;
      clip_r       <= '0;
      gain_r       <= '0;
      desc_power_r <= '0;
      peak_index_r <= '0;
      before_r     <= '0;
      need_r       <= '0;
    end else begin
      state_r <= state_nxt;

      if (o_tr_take) begin
        first_r <= 1'b1;
        size_r <= reduce_desc.size;
        base_r <= reduce_desc.kernel_base;
        passes_cfg_r <= reduce_desc.passes;
        passes_run_r <= '0;
        clip_r <= reduce_desc.clip;
        gain_r <= reduce_desc.step_gain;
        desc_power_r <= reduce_desc.peak_power;
        peak_index_r <= reduce_desc.peak_index;
        need_r <= (fft_points(
            reduce_desc.size
        ) >> LANE_SEL_W) + NEED_W'(unsigned'(DEADLINE_MARGIN));
      end

      if (deciding && first_r) begin
        before_r <= root;
      end

      if (o_pass_start) begin
        first_r <= 1'b0;
      end

      if ((state_r == ST_SWEEP) && i_peak_valid) begin
        passes_run_r <= passes_run_r + 1'b1;
        peak_index_r <= i_peak_index;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_fetch_valid) begin
      peak_sample_r <= i_fetch_sample;
    end else if ((state_r == ST_SWEEP) && i_peak_valid) begin
      peak_sample_r <= i_peak_sample;
    end
  end

  assign o_size        = size_r;
  assign o_kernel_base = base_r;
  assign o_peak_index  = peak_index_r;
  assign o_step_i      = step_i_r;
  assign o_step_q      = step_q_r;

  // ---------------------------------------------------------------------------
  // Statistics and events
  // ---------------------------------------------------------------------------
  logic              done_r;
  logic              stat_valid_r;
  logic [PASS_W-1:0] stat_passes_r;
  logic [EXIT_W-1:0] stat_exit_r;
  logic [ROOT_W-1:0] stat_before_r;
  logic [ROOT_W-1:0] stat_after_r;
  logic              evt_deadline_r;
  logic              skip_ready;

  assign skip_ready = skip_token_r[ISQRT_LATENCY-1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r         <= 1'b0;
      stat_valid_r   <= 1'b0;
      stat_passes_r  <= '0;
      stat_exit_r    <= '0;
      stat_before_r  <= '0;
      stat_after_r   <= '0;
      evt_deadline_r <= 1'b0;
    end else begin
      done_r         <= finish;
      stat_valid_r   <= finish || skip_ready;
      evt_deadline_r <= finish && (finish_exit == TR_EXIT_DEADLINE);
      if (finish) begin
        stat_passes_r <= passes_run_r;
        stat_exit_r   <= finish_exit;
        stat_before_r <= first_r ? root : before_r;
        stat_after_r  <= root;
      end else if (skip_ready) begin
        stat_passes_r <= '0;
        stat_exit_r   <= TR_EXIT_SKIPPED;
        stat_before_r <= root;
        stat_after_r  <= root;
      end
    end
  end

  assign o_tr_done          = done_r;
  assign o_stat_valid       = stat_valid_r;
  assign o_stat_passes      = stat_passes_r;
  assign o_stat_exit        = stat_exit_r;
  assign o_stat_peak_before = stat_before_r;
  assign o_stat_peak_after  = stat_after_r;
  assign o_evt_deadline     = evt_deadline_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  int unsigned since_go;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || go) begin
      since_go <= 0;
    end else begin
      since_go <= since_go + 1;
    end
  end

  a_take_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_tr_take |-> reduce_waiting && tr_wanted);
  a_done_in_tr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tr_done |-> reduce_state == BUF_TR);
  a_tr_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r != ST_IDLE) && (state_r != ST_FETCH) |-> reduce_state == BUF_TR);
  a_skip_not_with_finish :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(finish && skip_ready));
  a_skip_not_with_decision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(deciding && skip_ready));
  a_root_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_DECIDE) |-> $stable(
      root
  ));
  a_divide_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) go |-> root > clip_r);
  a_pass_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_ROOT) && tr_token_r[ISQRT_LATENCY-1] && !first_r |->
      int'(since_go) + 1 == (int'(fft_points(
      size_r
  )) >> LANE_SEL_W) + PASS_OVERHEAD);
  a_one_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tr_token_r));
  a_no_x_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {state_r, o_tr_take, o_tr_done, o_pass_start, o_fetch}
  ));
`endif

endmodule
