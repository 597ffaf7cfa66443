// =============================================================================
// tdv_regress_gain.sv : post-inverse gain, unit phasor and gain slope
// =============================================================================
module tdv_regress_gain
  import tdv_pkg::*;
  import tdv_regress_pkg::*;
#(
    localparam int LATENCY = 43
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
  // Stages count cycles from i_v. The shared gain stage registers its input,
  // so its own stage numbers are one lower.
  localparam int POS_KEEP_W = MAG_W + KNOT_SCALE_W - SAMPLE_FRAC - KNOT_SCALE_FRAC + WEIGHT_W - 1;
  localparam int POS_DROP = WEIGHT_W - 1 - POS_FRAC;
  localparam int POS_FULL_W = POS_KEEP_W - POS_DROP;
  localparam int DIVIDEND_W = DPD_INT_W + NU_FRAC;
  localparam int QUOTIENT_W = NU_FRAC + 1;
  localparam int PNU_W = POS_W + NU_W;
  localparam int PNU_SHIFT = POS_FRAC + NU_FRAC - PNU_FRAC;
  localparam int PNU_LOW_W = SLOPE_W / 2;
  localparam int PNU_HIGH_W = SLOPE_W - PNU_LOW_W;
  localparam int DG_HIGH_W = DELTA_W + PNU_HIGH_W;
  localparam int DG_LOW_W = DELTA_W + PNU_LOW_W + 1;
  localparam int DG_SUM_W = DELTA_W + SLOPE_W + 2;
  localparam int DG_SHIFT = COEF_FRAC + PNU_FRAC - SLOPE_FRAC;

  localparam int STAGE_ROOT = 21;
  localparam int STAGE_POS = 22;
  localparam int STAGE_SEG = 23;
  localparam int STAGE_DELTA = 25;
  localparam int STAGE_GAIN = 27;
  localparam int STAGE_W = 29;
  localparam int STAGE_QUOT = STAGE_ROOT + QUOTIENT_W;
  localparam int STAGE_NU = STAGE_QUOT + 1;
  localparam int STAGE_PNU_PROD = STAGE_NU + 1;
  localparam int STAGE_PNU = STAGE_PNU_PROD + 1;
  localparam int STAGE_DG_PART = STAGE_PNU + 1;
  localparam int STAGE_SLOPE = STAGE_DG_PART + 1;

  localparam logic [POS_FULL_W-1:0] POS_MAX = POS_FULL_W'((1 << POS_W) - 1);
  localparam logic signed [PNU_W-1:0] PNU_ROUND = PNU_W'(1) <<< (PNU_SHIFT - 1);
  localparam logic signed [DG_SUM_W-1:0] DG_ROUND = DG_SUM_W'(1) <<< (DG_SHIFT - 1);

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
  // Shared gain stage
  // ---------------------------------------------------------------------------
  // Both banks of the shared stage carry the working bank, so the bank
  // select is constant and folds away.
  logic    [     MAG_W-1:0] root;
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [POS_KEEP_W-1:0] position;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [     SEG_W-1:0] seg;
  logic    [  WEIGHT_W-1:0] frac;
  cdelta_t                  delta;
  ccoef_t                   gain;
  cint_t                    w;

  tdv_pwl_gain #(
      .NUM_BANKS(2)
  ) u_pwl (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (1'b1),
      .i_v       (i_v),
      .i_bank    (1'b0),
      .i_knots   ({i_knots, i_knots}),
      .i_scale   ({i_scale, i_scale}),
      .o_root    (root),
      .o_position(position),
      .o_segment (seg),
      .o_fraction(frac),
      .o_delta_i (delta.i),
      .o_delta_q (delta.q),
      .o_gain    (gain),
      .o_w       (w)
  );

  // ---------------------------------------------------------------------------
  // Unclamped position
  // ---------------------------------------------------------------------------
  // The slope term keeps the position unclamped, so it carries the slope of
  // segment 30 above the last knot. The position saturates at 128 knots.
  logic [POS_FULL_W-1:0] pos_full;
  logic [     POS_W-1:0] pos_r;

  assign pos_full = position[POS_KEEP_W-1:POS_DROP];

  always_ff @(posedge i_clk) begin
    pos_r <= (pos_full > POS_MAX) ? POS_W'(POS_MAX) : POS_W'(pos_full);
  end

  // ---------------------------------------------------------------------------
  // w register
  // ---------------------------------------------------------------------------
  cint_t w_r;

  always_ff @(posedge i_clk) begin
    w_r <= w;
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
  // d pnu is split on pnu into a signed high and an unsigned low part, and the
  // four partial products of each part meet in the rounding stage.
  logic        [    POS_W-1:0] pos_d_r      [   STAGE_POS+2:STAGE_NU];
  cdelta_t                     delta_d_r    [STAGE_DELTA+1:STAGE_PNU];
  logic signed [    PNU_W-1:0] pnu_i_r;
  logic signed [    PNU_W-1:0] pnu_q_r;
  cslope_t                     pnu_r;
  logic signed [DG_HIGH_W-1:0] dg_ii_high_r;
  logic signed [DG_HIGH_W-1:0] dg_qq_high_r;
  logic signed [DG_HIGH_W-1:0] dg_iq_high_r;
  logic signed [DG_HIGH_W-1:0] dg_qi_high_r;
  logic signed [ DG_LOW_W-1:0] dg_ii_low_r;
  logic signed [ DG_LOW_W-1:0] dg_qq_low_r;
  logic signed [ DG_LOW_W-1:0] dg_iq_low_r;
  logic signed [ DG_LOW_W-1:0] dg_qi_low_r;
  logic signed [ DG_SUM_W-1:0] dg_re;
  logic signed [ DG_SUM_W-1:0] dg_im;
  cslope_t                     slope_r;

  always_ff @(posedge i_clk) begin
    pos_d_r[STAGE_POS+2] <= pos_r;
    for (int k = STAGE_POS + 3; k <= STAGE_NU; k++) begin
      pos_d_r[k] <= pos_d_r[k-1];
    end
    delta_d_r[STAGE_DELTA+1] <= delta;
    for (int k = STAGE_DELTA + 2; k <= STAGE_PNU; k++) begin
      delta_d_r[k] <= delta_d_r[k-1];
    end
    pnu_i_r <= PNU_W'($signed({1'b0, pos_d_r[STAGE_NU]})) * PNU_W'(nu_r.i);
    pnu_q_r <= PNU_W'($signed({1'b0, pos_d_r[STAGE_NU]})) * PNU_W'(nu_r.q);
    pnu_r.i <= SLOPE_W'((pnu_i_r + PNU_ROUND) >>> PNU_SHIFT);
    pnu_r.q <= SLOPE_W'((pnu_q_r + PNU_ROUND) >>> PNU_SHIFT);
    dg_ii_high_r <= DG_HIGH_W'(delta_d_r[STAGE_PNU].i) * DG_HIGH_W'($signed(
        pnu_r.i[SLOPE_W-1:PNU_LOW_W]
    ));
    dg_qq_high_r <= DG_HIGH_W'(delta_d_r[STAGE_PNU].q) * DG_HIGH_W'($signed(
        pnu_r.q[SLOPE_W-1:PNU_LOW_W]
    ));
    dg_iq_high_r <= DG_HIGH_W'(delta_d_r[STAGE_PNU].i) * DG_HIGH_W'($signed(
        pnu_r.q[SLOPE_W-1:PNU_LOW_W]
    ));
    dg_qi_high_r <= DG_HIGH_W'(delta_d_r[STAGE_PNU].q) * DG_HIGH_W'($signed(
        pnu_r.i[SLOPE_W-1:PNU_LOW_W]
    ));
    dg_ii_low_r <= DG_LOW_W'(delta_d_r[STAGE_PNU].i) * DG_LOW_W'($signed(
        {1'b0, pnu_r.i[PNU_LOW_W-1:0]}
    ));
    dg_qq_low_r <= DG_LOW_W'(delta_d_r[STAGE_PNU].q) * DG_LOW_W'($signed(
        {1'b0, pnu_r.q[PNU_LOW_W-1:0]}
    ));
    dg_iq_low_r <= DG_LOW_W'(delta_d_r[STAGE_PNU].i) * DG_LOW_W'($signed(
        {1'b0, pnu_r.q[PNU_LOW_W-1:0]}
    ));
    dg_qi_low_r <= DG_LOW_W'(delta_d_r[STAGE_PNU].q) * DG_LOW_W'($signed(
        {1'b0, pnu_r.i[PNU_LOW_W-1:0]}
    ));
    slope_r.i <= saturate_slope(dg_re);
    slope_r.q <= saturate_slope(dg_im);
  end

  assign dg_re = (DG_SUM_W'(dg_ii_high_r) <<< PNU_LOW_W) + DG_SUM_W'(dg_ii_low_r)
      - (DG_SUM_W'(dg_qq_high_r) <<< PNU_LOW_W) - DG_SUM_W'(dg_qq_low_r);
  assign dg_im = (DG_SUM_W'(dg_iq_high_r) <<< PNU_LOW_W) + DG_SUM_W'(dg_iq_low_r)
      + (DG_SUM_W'(dg_qi_high_r) <<< PNU_LOW_W) + DG_SUM_W'(dg_qi_low_r);

  // ---------------------------------------------------------------------------
  // Alignment to the last stage
  // ---------------------------------------------------------------------------
  logic   [   SEG_W-1:0] seg_d_r [ STAGE_SEG+1:LATENCY];
  logic   [WEIGHT_W-1:0] frac_d_r[ STAGE_SEG+1:LATENCY];
  ccoef_t                gain_d_r[STAGE_GAIN+1:LATENCY];
  cint_t                 w_d_r   [   STAGE_W+1:LATENCY];
  cnu_t                  nu_d_r  [  STAGE_NU+1:LATENCY];

  always_ff @(posedge i_clk) begin
    seg_d_r[STAGE_SEG+1]   <= seg;
    frac_d_r[STAGE_SEG+1]  <= frac;
    gain_d_r[STAGE_GAIN+1] <= gain;
    w_d_r[STAGE_W+1]       <= w_r;
    nu_d_r[STAGE_NU+1]     <= nu_r;
    for (int k = STAGE_SEG + 2; k <= LATENCY; k++) begin
      seg_d_r[k]  <= seg_d_r[k-1];
      frac_d_r[k] <= frac_d_r[k-1];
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
  assign o_frac  = frac_d_r[LATENCY];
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

  // |nu| is at most one, so a quotient never reaches two
  a_nu_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGE_NU] |-> nu_r.i <= NU_W'(1 << NU_FRAC) && nu_r.i >= -NU_W'(1 << NU_FRAC));

  // The pieces of the slope product add up to the full product
  logic signed [DG_SUM_W-1:0] dg_ii_full;

  always_ff @(posedge i_clk) begin
    dg_ii_full <= DG_SUM_W'(delta_d_r[STAGE_PNU].i) * DG_SUM_W'(pnu_r.i);
  end

  a_split_product :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[STAGE_DG_PART] |-> dg_ii_full
      == (DG_SUM_W'(dg_ii_high_r) <<< PNU_LOW_W) + DG_SUM_W'(dg_ii_low_r));
`endif

endmodule
