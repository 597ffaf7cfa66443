// =============================================================================
// tdv_regress_inverse.sv : post-inverse input filter and gain
// =============================================================================
module tdv_regress_inverse
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regress_pkg::*;
#(
    localparam int LATENCY = 49
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_sum,
    input  zsample_t                    i_z,
    input  csample_t                    i_u,
    input  ccoef_t   [    FIR_TAPS-1:0] i_h_in,
    input  ccoef_t   [   NUM_KNOTS-1:0] i_knots,
    input  logic     [KNOT_SCALE_W-1:0] i_scale,
    output logic                        o_valid,
    output inverse_t                    o_sample
);

  localparam int FIR_SUM_W = COEF_W + Z_W + 4;
  localparam int FIR_LAT = 5;
  localparam int GAIN_LAT = 43;
  localparam int STAGE_V = FIR_LAT + 1;
  localparam logic signed [FIR_SUM_W-1:0] V_ROUND = FIR_SUM_W'(1) <<< (COEF_FRAC - 1);

  // Round away the coefficient fraction, then saturate to 18 bits
  function automatic logic signed [DPD_INT_W-1:0] round_v(input logic signed [FIR_SUM_W-1:0] sum);
    logic signed [FIR_SUM_W-1:0] shifted;
    shifted = (sum + V_ROUND) >>> COEF_FRAC;
    if (shifted > FIR_SUM_W'((1 << (DPD_INT_W - 1)) - 1)) begin
      return DPD_INT_W'((1 << (DPD_INT_W - 1)) - 1);
    end
    if (shifted < -FIR_SUM_W'(1 << (DPD_INT_W - 1))) begin
      return DPD_INT_W'(-(1 << (DPD_INT_W - 1)));
    end
    return DPD_INT_W'(shifted);
  endfunction

  // ---------------------------------------------------------------------------
  // Input filter
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          prod_valid;
  logic signed [FIR_SUM_W-3-1:0] prod_i     [FIR_TAPS];
  logic signed [FIR_SUM_W-3-1:0] prod_q     [FIR_TAPS];
  logic        [            0:0] prod_tag   [FIR_TAPS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          sum_valid;
  logic signed [  FIR_SUM_W-1:0] sum_i;
  logic signed [  FIR_SUM_W-1:0] sum_q;
  logic                          v_valid_r;
  cint_t                         v_r;

  tdv_regress_fir #(
      .IN_W (Z_W),
      .TAG_W(1)
  ) u_fir_in (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_sample_i  (i_z.i),
      .i_sample_q  (i_z.q),
      .i_tag       (1'b0),
      .i_taps      (i_h_in),
      .o_prod_valid(prod_valid),
      .o_prod_i    (prod_i),
      .o_prod_q    (prod_q),
      .o_prod_tag  (prod_tag),
      .o_sum_valid (sum_valid),
      .o_sum_i     (sum_i),
      .o_sum_q     (sum_q)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      v_valid_r <= 1'b0;
    end else begin
      v_valid_r <= sum_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    v_r.i <= round_v(sum_i);
    v_r.q <= round_v(sum_q);
  end

  // ---------------------------------------------------------------------------
  // Gain
  // ---------------------------------------------------------------------------
  logic gain_valid;

  tdv_regress_gain u_gain (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(v_valid_r),
      .i_v    (v_r),
      .i_knots(i_knots),
      .i_scale(i_scale),
      .o_valid(gain_valid),
      .o_v    (o_sample.v),
      .o_seg  (o_sample.seg),
      .o_frac (o_sample.frac),
      .o_gain (o_sample.gain),
      .o_slope(o_sample.slope),
      .o_nu   (o_sample.nu),
      .o_w    (o_sample.w)
  );

  // ---------------------------------------------------------------------------
  // z, u and the sum flag alongside
  // ---------------------------------------------------------------------------
  zsample_t z_r  [1:LATENCY];
  csample_t u_r  [1:LATENCY];
  logic     sum_r[1:LATENCY];

  always_ff @(posedge i_clk) begin
    z_r[1]   <= i_z;
    u_r[1]   <= i_u;
    sum_r[1] <= i_sum;
    for (int k = 2; k <= LATENCY; k++) begin
      z_r[k]   <= z_r[k-1];
      u_r[k]   <= u_r[k-1];
      sum_r[k] <= sum_r[k-1];
    end
  end

  assign o_valid      = gain_valid;
  assign o_sample.z   = z_r[LATENCY];
  assign o_sample.u   = u_r[LATENCY];
  assign o_sample.sum = sum_r[LATENCY];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == STAGE_V + GAIN_LAT)
    else $error("tdv_regress_inverse: LATENCY must be %0d", STAGE_V + GAIN_LAT);
  end

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_valid));
`endif

endmodule
