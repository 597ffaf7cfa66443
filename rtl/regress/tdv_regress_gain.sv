// =============================================================================
// tdv_regress_gain.sv : post-inverse gain, hat weights and gain slope
// =============================================================================
module tdv_regress_gain
  import tdv_pkg::*;
  import tdv_regress_pkg::*;
#(
    localparam int LATENCY = 42
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_valid,
    input  cint_t                      i_v,
    input  ccoef_t  [   NUM_KNOTS-1:0] i_knots,
    input  logic    [KNOT_SCALE_W-1:0] i_scale,
    output logic                       o_valid,
    output cint_t                      o_v,
    output logic    [       SEG_W-1:0] o_seg,
    output logic    [    WEIGHT_W-1:0] o_frac,
    output ccoef_t                     o_gain,
    output cslope_t                    o_slope,
    output cnu_t                       o_nu,
    output cint_t                      o_w
);

  // ---------------------------------------------------------------------------
  // Widths and stage numbers
  // ---------------------------------------------------------------------------
  localparam int POWER_W = 2 * MAG_W;
  localparam int PROD_POS_W = MAG_W + KNOT_SCALE_W;
  localparam int PROD_POS_FRAC = SAMPLE_FRAC + KNOT_SCALE_FRAC;
  localparam int FRAC_W = WEIGHT_W - 1;
  localparam int SEG_FULL_W = PROD_POS_W - PROD_POS_FRAC;
  localparam int POS_KEEP_W = SEG_FULL_W + FRAC_W;
  localparam int SEG_LAST = NUM_KNOTS - 2;
  localparam int STEP_W = DELTA_W + WEIGHT_W;
  localparam int GAIN_SUM_W = STEP_W + 1;
  localparam int VG_W = DPD_INT_W + COEF_W;
  localparam int VG_SUM_W = VG_W + 1;
  localparam int DIVIDEND_W = DPD_INT_W + NU_FRAC;
  localparam int QUOTIENT_W = NU_FRAC + 1;
  localparam int PNU_W = POS_W + NU_W;
  localparam int PNU_SHIFT = POS_FRAC + NU_FRAC - PNU_FRAC;
  localparam int DG_W = DELTA_W + SLOPE_W;
  localparam int DG_SUM_W = DG_W + 1;
  localparam int DG_SHIFT = COEF_FRAC + PNU_FRAC - SLOPE_FRAC;
  localparam int POS_DROP = FRAC_W - POS_FRAC;
  localparam int POS_FULL_W = POS_KEEP_W - POS_DROP;
  localparam logic [POS_FULL_W-1:0] POS_MAX = POS_FULL_W'((1 << POS_W) - 1);

  localparam int STAGE_POWER = 2;
  localparam int STAGE_ROOT = STAGE_POWER + MAG_W;
  localparam int STAGE_POS = STAGE_ROOT + 1;
  localparam int STAGE_SEG = STAGE_POS + 1;
  localparam int STAGE_KNOT = STAGE_SEG + 1;
  localparam int STAGE_DELTA = STAGE_KNOT + 1;
  localparam int STAGE_STEP = STAGE_DELTA + 1;
  localparam int STAGE_GAIN = STAGE_STEP + 1;
  localparam int STAGE_VG = STAGE_GAIN + 1;
  localparam int STAGE_W = STAGE_VG + 1;
  localparam int STAGE_QUOT = STAGE_ROOT + QUOTIENT_W;
  localparam int STAGE_NU = STAGE_QUOT + 1;
  localparam int STAGE_PNU_PROD = STAGE_NU + 1;
  localparam int STAGE_PNU = STAGE_PNU_PROD + 1;
  localparam int STAGE_DG_PROD = STAGE_PNU + 1;
  localparam int STAGE_SLOPE = STAGE_DG_PROD + 1;

  localparam logic [FRAC_W:0] FRAC_ONE = (FRAC_W + 1)'(1) << FRAC_W;
  localparam logic [SEG_W-1:0] SEG_CLAMP = SEG_W'(SEG_LAST);
  localparam logic [SEG_FULL_W-1:0] SEG_CLAMP_FULL = SEG_FULL_W'(SEG_LAST);
  localparam logic signed [GAIN_SUM_W-1:0] GAIN_ROUND = GAIN_SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [VG_SUM_W-1:0] VG_ROUND = VG_SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [PNU_W-1:0] PNU_ROUND = PNU_W'(1) <<< (PNU_SHIFT - 1);
  localparam logic signed [DG_SUM_W-1:0] DG_ROUND = DG_SUM_W'(1) <<< (DG_SHIFT - 1);

  // Round away the low bits, then saturate to the output width
  function automatic logic signed [DPD_INT_W-1:0] saturate_w(input logic signed [VG_SUM_W-1:0] sum);
    logic signed [VG_SUM_W-1:0] shifted;
    shifted = (sum + VG_ROUND) >>> COEF_FRAC;
    if (shifted > VG_SUM_W'((1 << (DPD_INT_W - 1)) - 1)) begin
      return DPD_INT_W'((1 << (DPD_INT_W - 1)) - 1);
    end
    if (shifted < -VG_SUM_W'(1 << (DPD_INT_W - 1))) begin
      return DPD_INT_W'(-(1 << (DPD_INT_W - 1)));
    end
    return DPD_INT_W'(shifted);
  endfunction

  function automatic logic signed [SLOPE_W-1:0] saturate_slope(
      input logic signed [DG_SUM_W-1:0] sum);
    logic signed [DG_SUM_W-1:0] shifted;
    shifted = (sum + DG_ROUND) >>> DG_SHIFT;
    if (shifted > DG_SUM_W'((1 << (SLOPE_W - 1)) - 1)) begin
      return SLOPE_W'((1 << (SLOPE_W - 1)) - 1);
    end
    if (shifted < -DG_SUM_W'(1 << (SLOPE_W - 1))) begin
      return SLOPE_W'(-(1 << (SLOPE_W - 1)));
    end
    return SLOPE_W'(shifted);
  endfunction

  function automatic logic [DPD_INT_W-1:0] magnitude(input logic signed [DPD_INT_W-1:0] value);
    return value[DPD_INT_W-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  // ---------------------------------------------------------------------------
  // Valid and sample delay lines
  // ---------------------------------------------------------------------------
  logic  valid_r[LATENCY+1];
  cint_t v_r    [LATENCY+1];

  assign valid_r[0] = i_valid;
  assign v_r[0]     = i_v;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= LATENCY; k++) begin
        valid_r[k] <= 1'b0;
      end
    end else begin
      for (int k = 1; k <= LATENCY; k++) begin
        valid_r[k] <= valid_r[k-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 1; k <= LATENCY; k++) begin
      v_r[k] <= v_r[k-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitude
  // ---------------------------------------------------------------------------
  logic [POWER_W-1:0] power;
  logic [  MAG_W-1:0] root;

  tdv_power #(
      .IN_W(DPD_INT_W)
  ) u_power (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(1'b1),
      .i_i     (i_v.i),
      .i_q     (i_v.q),
      .o_power (power)
  );

  tdv_isqrt #(
      .VALUE_W(POWER_W),
      .ROOT_W (MAG_W),
      .LATENCY(MAG_W)
  ) u_isqrt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(1'b1),
      .i_value (power),
      .o_root  (root)
  );

  // ---------------------------------------------------------------------------
  // Knot position
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PROD_POS_W-1:0] position;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POS_KEEP_W-1:0] position_r;
  logic [SEG_FULL_W-1:0] seg_full;
  logic [     SEG_W-1:0] seg_r;
  logic [  WEIGHT_W-1:0] frac_r;
  logic [     POS_W-1:0] pos_r;

  assign position = PROD_POS_W'(root) * PROD_POS_W'(i_scale);
  assign seg_full = position_r[POS_KEEP_W-1:FRAC_W];

  // The slope term keeps the position unclamped, so it carries the slope of
  // segment 30 above the last knot. The position saturates at 128 knots.
  logic [POS_FULL_W-1:0] pos_full;

  assign pos_full = position_r[POS_KEEP_W-1:POS_DROP];

  always_ff @(posedge i_clk) begin
    position_r <= position[PROD_POS_W-1:PROD_POS_FRAC-FRAC_W];
    pos_r      <= (pos_full > POS_MAX) ? POS_W'(POS_MAX) : POS_W'(pos_full);
    if (seg_full > SEG_CLAMP_FULL) begin
      seg_r  <= SEG_CLAMP;
      frac_r <= FRAC_ONE;
    end else begin
      seg_r  <= SEG_W'(seg_full);
      frac_r <= {1'b0, position_r[FRAC_W-1:0]};
    end
  end

  // ---------------------------------------------------------------------------
  // Knot fetch, slope and interpolated gain
  // ---------------------------------------------------------------------------
  ccoef_t                       knot_lo_r;
  ccoef_t                       knot_hi_r;
  ccoef_t                       base_r     [2];
  cdelta_t                      delta_r;
  logic        [  WEIGHT_W-1:0] frac_k_r;
  logic        [  WEIGHT_W-1:0] frac_d_r;
  logic signed [    STEP_W-1:0] step_i_r;
  logic signed [    STEP_W-1:0] step_q_r;
  logic signed [GAIN_SUM_W-1:0] gain_sum_i;
  logic signed [GAIN_SUM_W-1:0] gain_sum_q;
  ccoef_t                       gain_r;

  always_ff @(posedge i_clk) begin
    knot_lo_r <= i_knots[seg_r];
    knot_hi_r <= i_knots[seg_r+SEG_W'(1)];
    frac_k_r  <= frac_r;
    base_r[0] <= knot_lo_r;
    base_r[1] <= base_r[0];
    delta_r.i <= DELTA_W'(knot_hi_r.i) - DELTA_W'(knot_lo_r.i);
    delta_r.q <= DELTA_W'(knot_hi_r.q) - DELTA_W'(knot_lo_r.q);
    frac_d_r  <= frac_k_r;
    step_i_r  <= STEP_W'(delta_r.i) * STEP_W'($signed({1'b0, frac_d_r}));
    step_q_r  <= STEP_W'(delta_r.q) * STEP_W'($signed({1'b0, frac_d_r}));
    gain_r.i  <= COEF_W'(gain_sum_i >>> COEF_FRAC);
    gain_r.q  <= COEF_W'(gain_sum_q >>> COEF_FRAC);
  end

  assign gain_sum_i = GAIN_SUM_W'(step_i_r) + (GAIN_SUM_W'(base_r[1].i) <<< COEF_FRAC) + GAIN_ROUND;
  assign gain_sum_q = GAIN_SUM_W'(step_q_r) + (GAIN_SUM_W'(base_r[1].q) <<< COEF_FRAC) + GAIN_ROUND;

  // ---------------------------------------------------------------------------
  // w = v G
  // ---------------------------------------------------------------------------
  logic signed [VG_W-1:0] vg_ii_r;
  logic signed [VG_W-1:0] vg_qq_r;
  logic signed [VG_W-1:0] vg_iq_r;
  logic signed [VG_W-1:0] vg_qi_r;
  cint_t                  w_r;

  always_ff @(posedge i_clk) begin
    vg_ii_r <= VG_W'(v_r[STAGE_GAIN].i) * VG_W'(gain_r.i);
    vg_qq_r <= VG_W'(v_r[STAGE_GAIN].q) * VG_W'(gain_r.q);
    vg_iq_r <= VG_W'(v_r[STAGE_GAIN].i) * VG_W'(gain_r.q);
    vg_qi_r <= VG_W'(v_r[STAGE_GAIN].q) * VG_W'(gain_r.i);
    w_r.i   <= saturate_w(VG_SUM_W'(vg_ii_r) - VG_SUM_W'(vg_qq_r));
    w_r.q   <= saturate_w(VG_SUM_W'(vg_iq_r) + VG_SUM_W'(vg_qi_r));
  end

  // ---------------------------------------------------------------------------
  // Unit phasor nu = v / r
  // ---------------------------------------------------------------------------
  logic                  root_nonzero;
  logic [DIVIDEND_W-1:0] dividend_i;
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [QUOTIENT_W-1:0] quotient_i;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic                  quot_valid_i;
  logic                  quot_valid_q;
  logic                  neg_i_r      [STAGE_ROOT+1:STAGE_QUOT];
  logic                  neg_q_r      [STAGE_ROOT+1:STAGE_QUOT];
  cnu_t                  nu_r;

  // r = 0 only for v = 0, which has no direction, so nu is taken as zero there
  assign root_nonzero = root != '0;
  assign dividend_i   = DIVIDEND_W'(magnitude(v_r[STAGE_ROOT].i)) << NU_FRAC;
  assign dividend_q   = DIVIDEND_W'(magnitude(v_r[STAGE_ROOT].q)) << NU_FRAC;

  tdv_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (MAG_W),
      .QUOTIENT_W(QUOTIENT_W),
      .LATENCY   (QUOTIENT_W)
  ) u_div_i (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (1'b1),
      .i_valid   (root_nonzero),
      .i_dividend(dividend_i),
      .i_divisor (root),
      .o_valid   (quot_valid_i),
      .o_quotient(quotient_i)
  );

  tdv_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (MAG_W),
      .QUOTIENT_W(QUOTIENT_W),
      .LATENCY   (QUOTIENT_W)
  ) u_div_q (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (1'b1),
      .i_valid   (root_nonzero),
      .i_dividend(dividend_q),
      .i_divisor (root),
      .o_valid   (quot_valid_q),
      .o_quotient(quotient_q)
  );

  always_ff @(posedge i_clk) begin
    neg_i_r[STAGE_ROOT+1] <= v_r[STAGE_ROOT].i[DPD_INT_W-1];
    neg_q_r[STAGE_ROOT+1] <= v_r[STAGE_ROOT].q[DPD_INT_W-1];
    for (int k = STAGE_ROOT + 2; k <= STAGE_QUOT; k++) begin
      neg_i_r[k] <= neg_i_r[k-1];
      neg_q_r[k] <= neg_q_r[k-1];
    end
    if (!quot_valid_i) begin
      nu_r.i <= '0;
    end else begin
      nu_r.i <= neg_i_r[STAGE_QUOT] ? -$signed({1'b0, quotient_i}) : $signed({1'b0, quotient_i});
    end
    if (!quot_valid_q) begin
      nu_r.q <= '0;
    end else begin
      nu_r.q <= neg_q_r[STAGE_QUOT] ? -$signed({1'b0, quotient_q}) : $signed({1'b0, quotient_q});
    end
  end

  // ---------------------------------------------------------------------------
  // Gain slope term g = d pos nu
  // ---------------------------------------------------------------------------
  logic        [POS_W-1:0] pos_d_r  [      STAGE_SEG+1:STAGE_NU];
  cdelta_t                 delta_d_r[STAGE_STEP:STAGE_DG_PROD-1];
  logic signed [PNU_W-1:0] pnu_i_r;
  logic signed [PNU_W-1:0] pnu_q_r;
  cslope_t                 pnu_r;
  logic signed [ DG_W-1:0] dg_ii_r;
  logic signed [ DG_W-1:0] dg_qq_r;
  logic signed [ DG_W-1:0] dg_iq_r;
  logic signed [ DG_W-1:0] dg_qi_r;
  cslope_t                 slope_r;

  always_ff @(posedge i_clk) begin
    pos_d_r[STAGE_SEG+1] <= pos_r;
    for (int k = STAGE_SEG + 2; k <= STAGE_NU; k++) begin
      pos_d_r[k] <= pos_d_r[k-1];
    end
    delta_d_r[STAGE_STEP] <= delta_r;
    for (int k = STAGE_STEP + 1; k < STAGE_DG_PROD; k++) begin
      delta_d_r[k] <= delta_d_r[k-1];
    end
    pnu_i_r   <= PNU_W'($signed({1'b0, pos_d_r[STAGE_NU]})) * PNU_W'(nu_r.i);
    pnu_q_r   <= PNU_W'($signed({1'b0, pos_d_r[STAGE_NU]})) * PNU_W'(nu_r.q);
    pnu_r.i   <= SLOPE_W'((pnu_i_r + PNU_ROUND) >>> PNU_SHIFT);
    pnu_r.q   <= SLOPE_W'((pnu_q_r + PNU_ROUND) >>> PNU_SHIFT);
    dg_ii_r   <= DG_W'(delta_d_r[STAGE_DG_PROD-1].i) * DG_W'(pnu_r.i);
    dg_qq_r   <= DG_W'(delta_d_r[STAGE_DG_PROD-1].q) * DG_W'(pnu_r.q);
    dg_iq_r   <= DG_W'(delta_d_r[STAGE_DG_PROD-1].i) * DG_W'(pnu_r.q);
    dg_qi_r   <= DG_W'(delta_d_r[STAGE_DG_PROD-1].q) * DG_W'(pnu_r.i);
    slope_r.i <= saturate_slope(DG_SUM_W'(dg_ii_r) - DG_SUM_W'(dg_qq_r));
    slope_r.q <= saturate_slope(DG_SUM_W'(dg_iq_r) + DG_SUM_W'(dg_qi_r));
  end

  // ---------------------------------------------------------------------------
  // Alignment to the last stage
  // ---------------------------------------------------------------------------
  logic   [   SEG_W-1:0] seg_d_r  [ STAGE_SEG+1:LATENCY];
  logic   [WEIGHT_W-1:0] frac_d2_r[ STAGE_SEG+1:LATENCY];
  ccoef_t                gain_d_r [STAGE_GAIN+1:LATENCY];
  cint_t                 w_d_r    [   STAGE_W+1:LATENCY];
  cnu_t                  nu_d_r   [  STAGE_NU+1:LATENCY];

  always_ff @(posedge i_clk) begin
    seg_d_r[STAGE_SEG+1]   <= seg_r;
    frac_d2_r[STAGE_SEG+1] <= frac_r;
    gain_d_r[STAGE_GAIN+1] <= gain_r;
    w_d_r[STAGE_W+1]       <= w_r;
    nu_d_r[STAGE_NU+1]     <= nu_r;
    for (int k = STAGE_SEG + 2; k <= LATENCY; k++) begin
      seg_d_r[k]   <= seg_d_r[k-1];
      frac_d2_r[k] <= frac_d2_r[k-1];
    end
    for (int k = STAGE_GAIN + 2; k <= LATENCY; k++) begin
      gain_d_r[k] <= gain_d_r[k-1];
    end
    for (int k = STAGE_W + 2; k <= LATENCY; k++) begin
      w_d_r[k] <= w_d_r[k-1];
    end
    for (int k = STAGE_NU + 2; k <= LATENCY; k++) begin
      nu_d_r[k] <= nu_d_r[k-1];
    end
  end

  assign o_valid = valid_r[LATENCY];
  assign o_v     = v_r[LATENCY];
  assign o_seg   = seg_d_r[LATENCY];
  assign o_frac  = frac_d2_r[LATENCY];
  assign o_gain  = gain_d_r[LATENCY];
  assign o_slope = slope_r;
  assign o_nu    = nu_d_r[LATENCY];
  assign o_w     = w_d_r[LATENCY];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (STAGE_SLOPE == LATENCY)
    else $error("tdv_regress_gain: LATENCY must be %0d", STAGE_SLOPE);
    assert (STAGE_W < LATENCY && STAGE_NU < LATENCY)
    else $error("tdv_regress_gain: stage order");
  end

  // G lies between two knots, so the bits above it are sign copies
  logic signed [GAIN_SUM_W-1:0] gain_top_i;

  assign gain_top_i = gain_sum_i >>> COEF_FRAC;

  a_gain_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGE_STEP] |-> gain_top_i == GAIN_SUM_W'(COEF_W'(gain_top_i)));

  // |nu| is at most one, so a quotient never reaches two
  a_nu_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGE_NU] |-> nu_r.i <= NU_W'(1 << NU_FRAC) && nu_r.i >= -NU_W'(1 << NU_FRAC));
`endif

endmodule
