// =============================================================================
// tdv_regress_cfir.sv : eight-tap complex FIR on one complex multiplier
// =============================================================================
module tdv_regress_cfir
  import tdv_pkg::*;
#(
    parameter  int IN_W    = DPD_INT_W,
    localparam int PROD_W  = COEF_W + IN_W + 1,
    localparam int SUM_W   = PROD_W + 3,
    localparam int POWER_W = 2 * IN_W
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_abort,
    input  logic                       i_clear,
    input  logic                       i_valid,
    input  logic signed [    IN_W-1:0] i_sample_i,
    input  logic signed [    IN_W-1:0] i_sample_q,
    input  ccoef_t      [FIR_TAPS-1:0] i_taps,
    input  logic                       i_square,
    input  logic signed [    IN_W-1:0] i_square_i,
    input  logic signed [    IN_W-1:0] i_square_q,
    output logic        [ POWER_W-1:0] o_power,
    output logic signed [    IN_W-1:0] o_hist_i  [FIR_TAPS],
    output logic signed [    IN_W-1:0] o_hist_q  [FIR_TAPS],
    output logic                       o_valid,
    output logic signed [   SUM_W-1:0] o_sum_i,
    output logic signed [   SUM_W-1:0] o_sum_q
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // One complex product takes three real products, with x = a + jb and
  // h = c + jd: k1 = c (a + b), k2 = a (d - c), k3 = b (c + d), so that
  // Re = k1 - k3 and Im = k1 + k2 exactly.
  localparam int PAIR_W = IN_W + 1;
  localparam int COEF_PAIR_W = COEF_W + 1;
  localparam int REAL_W = COEF_W + IN_W + 2;
  localparam int TAP_W = $clog2(FIR_TAPS);

  // ---------------------------------------------------------------------------
  // Sample history
  // ---------------------------------------------------------------------------
  logic signed [IN_W-1:0] hist_i_r[FIR_TAPS];
  logic signed [IN_W-1:0] hist_q_r[FIR_TAPS];

  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        hist_i_r[t] <= '0;
        hist_q_r[t] <= '0;
      end
    end else if (i_valid) begin
      hist_i_r[0] <= i_sample_i;
      hist_q_r[0] <= i_sample_q;
      for (int t = 1; t < FIR_TAPS; t++) begin
        hist_i_r[t] <= hist_i_r[t-1];
        hist_q_r[t] <= hist_q_r[t-1];
      end
    end
  end

  assign o_hist_i = hist_i_r;
  assign o_hist_q = hist_q_r;

  // ---------------------------------------------------------------------------
  // Tap sequence
  // ---------------------------------------------------------------------------
  logic             run_r;
  logic [TAP_W-1:0] tap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      run_r <= 1'b0;
      tap_r <= '0;
    end else if (i_valid) begin
      run_r <= 1'b1;
      tap_r <= '0;
    end else if (run_r) begin
      tap_r <= tap_r + TAP_W'(1);
      if (tap_r == TAP_W'(FIR_TAPS - 1)) begin
        run_r <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand select
  // ---------------------------------------------------------------------------
  logic                          sel_valid_r;
  logic                          sel_first_r;
  logic                          sel_last_r;
  logic signed [       IN_W-1:0] sel_a_r;
  logic signed [       IN_W-1:0] sel_b_r;
  logic signed [     PAIR_W-1:0] sel_ab_r;
  logic signed [     COEF_W-1:0] sel_c_r;
  logic signed [COEF_PAIR_W-1:0] sel_dc_r;
  logic signed [COEF_PAIR_W-1:0] sel_cd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_first_r <= tap_r == '0;
    sel_last_r  <= tap_r == TAP_W'(FIR_TAPS - 1);
    sel_a_r     <= hist_i_r[tap_r];
    sel_b_r     <= hist_q_r[tap_r];
    sel_ab_r    <= PAIR_W'(hist_i_r[tap_r]) + PAIR_W'(hist_q_r[tap_r]);
    sel_c_r     <= i_taps[tap_r].i;
    sel_dc_r    <= COEF_PAIR_W'(i_taps[tap_r].q) - COEF_PAIR_W'(i_taps[tap_r].i);
    sel_cd_r    <= COEF_PAIR_W'(i_taps[tap_r].i) + COEF_PAIR_W'(i_taps[tap_r].q);
    if (i_square) begin
      sel_a_r  <= i_square_i;
      sel_b_r  <= i_square_q;
      sel_dc_r <= COEF_PAIR_W'(i_square_i);
      sel_cd_r <= COEF_PAIR_W'(i_square_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Real products
  // ---------------------------------------------------------------------------
  logic                     prod_valid_r;
  logic                     prod_first_r;
  logic                     prod_last_r;
  logic signed [REAL_W-1:0] k1_r;
  logic signed [REAL_W-1:0] k2_r;
  logic signed [REAL_W-1:0] k3_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_first_r <= sel_first_r;
    prod_last_r  <= sel_last_r;
    k1_r         <= REAL_W'(sel_c_r) * REAL_W'(sel_ab_r);
    k2_r         <= REAL_W'(sel_a_r) * REAL_W'(sel_dc_r);
    k3_r         <= REAL_W'(sel_b_r) * REAL_W'(sel_cd_r);
  end

  // ---------------------------------------------------------------------------
  // Power of a sample between two filter runs
  // ---------------------------------------------------------------------------
  // The second and third multipliers are idle between the taps of two
  // samples, so they square the sample's own I and Q there.
  logic               square_sel_r;
  logic               square_prod_r;
  logic [POWER_W-1:0] power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      square_sel_r  <= 1'b0;
      square_prod_r <= 1'b0;
    end else begin
      square_sel_r  <= i_square;
      square_prod_r <= square_sel_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (square_prod_r) begin
      power_r <= POWER_W'($unsigned(k2_r + k3_r));
    end
  end

  assign o_power = power_r;

  // ---------------------------------------------------------------------------
  // Accumulation over the taps
  // ---------------------------------------------------------------------------
  logic                    sum_valid_r;
  logic signed [SUM_W-1:0] sum_i_r;
  logic signed [SUM_W-1:0] sum_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= prod_valid_r && prod_last_r;
    end
  end

  // Both parts of a tap product fit PROD_W, so the sums are exact
  logic signed [SUM_W-1:0] base_i;
  logic signed [SUM_W-1:0] base_q;

  always_comb begin
    base_i = sum_i_r;
    base_q = sum_q_r;
    if (prod_first_r) begin
      base_i = '0;
      base_q = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r) begin
      sum_i_r <= base_i + SUM_W'(k1_r) - SUM_W'(k3_r);
      sum_q_r <= base_q + SUM_W'(k1_r) + SUM_W'(k2_r);
    end
  end

  assign o_valid = sum_valid_r;
  assign o_sum_i = sum_i_r;
  assign o_sum_q = sum_q_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_one_sample_at_a_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_valid |-> !run_r);

  a_square_between_runs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_square |-> !run_r);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_valid));
`endif

endmodule
