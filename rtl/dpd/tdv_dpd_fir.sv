// =============================================================================
// tdv_dpd_fir.sv : eight-tap complex FIR with per-sample bank
// =============================================================================
module tdv_dpd_fir
  import tdv_pkg::*;
#(
    parameter int NUM_BANKS = DPD_NUM_BANKS,
    parameter int IN_W      = SAMPLE_W,
    parameter int OUT_W     = DPD_INT_W,
    parameter int LATENCY   = 3
) (
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_enable,
    input  logic signed [             IN_W-1:0]               i_sample_i,
    input  logic signed [             IN_W-1:0]               i_sample_q,
    input  logic        [$clog2(NUM_BANKS)-1:0]               i_bank,
    input  ccoef_t      [        NUM_BANKS-1:0][FIR_TAPS-1:0] i_taps,
    output logic signed [            OUT_W-1:0]               o_sample_i,
    output logic signed [            OUT_W-1:0]               o_sample_q
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int BANK_W = $clog2(NUM_BANKS);
  localparam int PAIRS = FIR_TAPS / 2;
  localparam int PROD_W = IN_W + COEF_W;
  localparam int PAIR_W = PROD_W + 2;
  localparam int SUM_W = PROD_W + 4;
  localparam int SHIFT_W = SUM_W - COEF_FRAC;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [OUT_W-1:0] SAT_MAX = OUT_W'((1 << (OUT_W - 1)) - 1);
  localparam logic signed [OUT_W-1:0] SAT_MIN = OUT_W'(-(1 << (OUT_W - 1)));

  // Drop the coefficient fraction, then saturate to OUT_W
  function automatic logic signed [OUT_W-1:0] saturate(input logic signed [SUM_W-1:0] sum);
    logic signed [    SHIFT_W-1:0] shifted;
    logic        [SHIFT_W-OUT_W:0] top;
    shifted = SHIFT_W'(sum >>> COEF_FRAC);
    top     = shifted[SHIFT_W-1:OUT_W-1];
    if ((&top) || !(|top)) begin
      return $signed(shifted[OUT_W-1:0]);
    end
    return shifted[SHIFT_W-1] ? SAT_MIN : SAT_MAX;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample history, stage 0
  // ---------------------------------------------------------------------------
  logic signed [  IN_W-1:0] hist_i_r    [FIR_TAPS];
  logic signed [  IN_W-1:0] hist_q_r    [FIR_TAPS];
  logic        [BANK_W-1:0] hist_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        hist_i_r[t] <= '0;
        hist_q_r[t] <= '0;
      end
      hist_bank_r <= '0;
    end else if (i_enable) begin
      hist_i_r[0] <= i_sample_i;
      hist_q_r[0] <= i_sample_q;
      for (int t = 1; t < FIR_TAPS; t++) begin
        hist_i_r[t] <= hist_i_r[t-1];
        hist_q_r[t] <= hist_q_r[t-1];
      end
      hist_bank_r <= i_bank;
    end
  end

  // ---------------------------------------------------------------------------
  // Real products, stage 1
  // ---------------------------------------------------------------------------
  logic signed [PROD_W-1:0] prod_ii_r[FIR_TAPS];
  logic signed [PROD_W-1:0] prod_qq_r[FIR_TAPS];
  logic signed [PROD_W-1:0] prod_iq_r[FIR_TAPS];
  logic signed [PROD_W-1:0] prod_qi_r[FIR_TAPS];
  ccoef_t                   coef     [FIR_TAPS];

  always_comb begin
    for (int t = 0; t < FIR_TAPS; t++) begin
      coef[t] = i_taps[hist_bank_r][t];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        prod_ii_r[t] <= '0;
        prod_qq_r[t] <= '0;
        prod_iq_r[t] <= '0;
        prod_qi_r[t] <= '0;
      end
    end else if (i_enable) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        prod_ii_r[t] <= PROD_W'(hist_i_r[t]) * PROD_W'(coef[t].i);
        prod_qq_r[t] <= PROD_W'(hist_q_r[t]) * PROD_W'(coef[t].q);
        prod_iq_r[t] <= PROD_W'(hist_i_r[t]) * PROD_W'(coef[t].q);
        prod_qi_r[t] <= PROD_W'(hist_q_r[t]) * PROD_W'(coef[t].i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Tap pair sums, stage 2
  // ---------------------------------------------------------------------------
  logic signed [PAIR_W-1:0] pair_re_r[PAIRS];
  logic signed [PAIR_W-1:0] pair_im_r[PAIRS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int p = 0; p < PAIRS; p++) begin
        pair_re_r[p] <= '0;
        pair_im_r[p] <= '0;
      end
    end else if (i_enable) begin
      for (int p = 0; p < PAIRS; p++) begin
        pair_re_r[p] <= PAIR_W'(prod_ii_r[2*p]) - PAIR_W'(prod_qq_r[2*p])
            + PAIR_W'(prod_ii_r[2*p+1]) - PAIR_W'(prod_qq_r[2*p+1]);
        pair_im_r[p] <= PAIR_W'(prod_iq_r[2*p]) + PAIR_W'(prod_qi_r[2*p])
            + PAIR_W'(prod_iq_r[2*p+1]) + PAIR_W'(prod_qi_r[2*p+1]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Final sum, rounding and saturation
  // ---------------------------------------------------------------------------
  // The rounding constant joins the last carry-save tree, so the sum, the
  // rounding and the saturation check share one carry-propagate adder.
  logic signed [SUM_W-1:0] sum_re;
  logic signed [SUM_W-1:0] sum_im;

  always_comb begin
    sum_re = ROUND;
    sum_im = ROUND;
    for (int p = 0; p < PAIRS; p++) begin
      sum_re = sum_re + SUM_W'(pair_re_r[p]);
      sum_im = sum_im + SUM_W'(pair_im_r[p]);
    end
  end

  assign o_sample_i = saturate(sum_re);
  assign o_sample_q = saturate(sum_im);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == 3)
    else $error("tdv_dpd_fir: LATENCY is fixed at 3");
    assert (FIR_TAPS % 2 == 0)
    else $error("tdv_dpd_fir: FIR_TAPS must be even");
  end

  logic signed [IN_W-1:0] hist_i_first;
  logic signed [IN_W-1:0] hist_i_second;
  logic signed [IN_W-1:0] hist_q_first;
  logic signed [IN_W-1:0] hist_q_second;

  assign hist_i_first  = hist_i_r[0];
  assign hist_i_second = hist_i_r[1];
  assign hist_q_first  = hist_q_r[0];
  assign hist_q_second = hist_q_r[1];

  a_history_shift :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_enable |=> hist_i_second == $past(
      hist_i_first
  ) && hist_q_second == $past(
      hist_q_first
  ));

  a_history_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> $stable(
      hist_i_first
  ) && $stable(
      hist_q_first
  ) && $stable(
      hist_bank_r
  ));

  a_bank_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(hist_bank_r));
`endif

endmodule
