// =============================================================================
// tdv_pwl_gain.sv : magnitude, knot position and PWL complex gain
// =============================================================================
module tdv_pwl_gain
  import tdv_pkg::*;
#(
    parameter  int NUM_BANKS   = 2,
    localparam int BANK_W      = $clog2(NUM_BANKS),
    localparam int SEG_W       = $clog2(NUM_KNOTS),
    localparam int FRAC_W      = 16,
    localparam int POS_W       = MAG_W + KNOT_SCALE_W,
    localparam int POS_FRAC    = SAMPLE_FRAC + KNOT_SCALE_FRAC,
    localparam int POS_KEEP_W  = POS_W - POS_FRAC + FRAC_W,
    localparam int DELTA_W     = COEF_W + 1,
    localparam int STAGE_POWER = 2,
    localparam int STAGE_ROOT  = STAGE_POWER + MAG_W,
    localparam int STAGE_POS   = STAGE_ROOT + 1,
    localparam int STAGE_SEG   = STAGE_POS + 1,
    localparam int STAGE_KNOT  = STAGE_SEG + 1,
    localparam int STAGE_DELTA = STAGE_KNOT + 1,
    localparam int STAGE_STEP  = STAGE_DELTA + 1,
    localparam int STAGE_GAIN  = STAGE_STEP + 1
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_enable,
    input  cint_t                                          i_v,
    input  logic        [    BANK_W-1:0]                   i_bank,
    input  ccoef_t      [ NUM_BANKS-1:0][   NUM_KNOTS-1:0] i_knots,
    input  logic        [ NUM_BANKS-1:0][KNOT_SCALE_W-1:0] i_scale,
    output logic        [     MAG_W-1:0]                   o_root,
    output logic        [POS_KEEP_W-1:0]                   o_position,
    output logic        [     SEG_W-1:0]                   o_segment,
    output logic        [      FRAC_W:0]                   o_fraction,
    output logic signed [   DELTA_W-1:0]                   o_delta_i,
    output logic signed [   DELTA_W-1:0]                   o_delta_q,
    output ccoef_t                                         o_gain,
    output cint_t                                          o_w
);

  // ---------------------------------------------------------------------------
  // Widths and constants
  // ---------------------------------------------------------------------------
  localparam int POWER_W = 2 * MAG_W;
  localparam int SEG_FULL_W = POS_W - POS_FRAC;
  localparam int SEG_LAST = NUM_KNOTS - 2;
  localparam int STEP_W = DELTA_W + FRAC_W + 1;
  localparam int GAIN_SUM_W = STEP_W + 1;
  localparam int VG_W = DPD_INT_W + COEF_W;
  localparam int VG_SUM_W = VG_W + 1;
  localparam int VG_SHIFT_W = VG_SUM_W - COEF_FRAC;

  localparam logic [FRAC_W:0] FRAC_ONE = (FRAC_W + 1)'(1) << FRAC_W;
  localparam logic signed [GAIN_SUM_W-1:0] GAIN_ROUND = GAIN_SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [VG_SUM_W-1:0] VG_ROUND = VG_SUM_W'(1) <<< (COEF_FRAC - 1);
  localparam logic signed [DPD_INT_W-1:0] SAT_MAX = DPD_INT_W'((1 << (DPD_INT_W - 1)) - 1);
  localparam logic signed [DPD_INT_W-1:0] SAT_MIN = DPD_INT_W'(-(1 << (DPD_INT_W - 1)));
  localparam logic [SEG_W-1:0] SEG_CLAMP = SEG_W'(SEG_LAST);
  localparam logic [SEG_FULL_W-1:0] SEG_CLAMP_FULL = SEG_FULL_W'(SEG_LAST);

  typedef struct packed {
    logic signed [DELTA_W-1:0] q;
    logic signed [DELTA_W-1:0] i;
  } delta_t;

  // Drop the coefficient fraction, then saturate to DPD_INT_W
  function automatic logic signed [DPD_INT_W-1:0] saturate(input logic signed [VG_SUM_W-1:0] sum);
    logic signed [        VG_SHIFT_W-1:0] shifted;
    logic        [VG_SHIFT_W-DPD_INT_W:0] top;
    shifted = VG_SHIFT_W'(sum >>> COEF_FRAC);
    top     = shifted[VG_SHIFT_W-1:DPD_INT_W-1];
    if ((&top) || !(|top)) begin
      return $signed(shifted[DPD_INT_W-1:0]);
    end
    return shifted[VG_SHIFT_W-1] ? SAT_MIN : SAT_MAX;
  endfunction

  // ---------------------------------------------------------------------------
  // Sample and bank delay lines
  // ---------------------------------------------------------------------------
  // v waits beside the magnitude and gain stages and meets its own gain in the
  // stage after STAGE_GAIN. The bank is kept only as far as the last stage
  // that reads it.
  cint_t              v_r   [STAGE_GAIN+1];
  logic  [BANK_W-1:0] bank_r[ STAGE_SEG+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k <= STAGE_GAIN; k++) begin
        v_r[k] <= '0;
      end
      for (int k = 0; k <= STAGE_SEG; k++) begin
        bank_r[k] <= '0;
      end
    end else if (i_enable) begin
      v_r[0]    <= i_v;
      bank_r[0] <= i_bank;
      for (int k = 1; k <= STAGE_GAIN; k++) begin
        v_r[k] <= v_r[k-1];
      end
      for (int k = 1; k <= STAGE_SEG; k++) begin
        bank_r[k] <= bank_r[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Magnitude
  // ---------------------------------------------------------------------------
  logic [POWER_W-1:0] power_r;
  logic [  MAG_W-1:0] root;

  tdv_power #(
      .IN_W(DPD_INT_W)
  ) u_power (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_i     (v_r[0].i),
      .i_q     (v_r[0].q),
      .o_power (power_r)
  );

  tdv_isqrt #(
      .VALUE_W(POWER_W),
      .ROOT_W (MAG_W),
      .LATENCY(MAG_W)
  ) u_isqrt (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_enable(i_enable),
      .i_value (power_r),
      .o_root  (root)
  );

  // ---------------------------------------------------------------------------
  // Knot position
  // ---------------------------------------------------------------------------
  // Bits of r S below the knot fraction are dropped by the floor shift, so
  // only the segment and fraction bits of the product are registered.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     POS_W-1:0] position;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [POS_KEEP_W-1:0] position_r;
  logic [SEG_FULL_W-1:0] seg_full;
  logic [     SEG_W-1:0] segment_r;
  logic [     SEG_W-1:0] segment_up_r;
  logic [      FRAC_W:0] fraction_r;

  assign position = POS_W'(root) * POS_W'(i_scale[bank_r[STAGE_ROOT]]);
  assign seg_full = position_r[POS_KEEP_W-1:FRAC_W];

  // The upper knot index is formed beside the lower one, so the knot fetch
  // starts from a register and carries no adder.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      position_r   <= '0;
      segment_r    <= '0;
      segment_up_r <= SEG_W'(1);
      fraction_r   <= '0;
    end else if (i_enable) begin
      position_r <= position[POS_W-1:POS_FRAC-FRAC_W];
      if (seg_full > SEG_CLAMP_FULL) begin
        segment_r    <= SEG_CLAMP;
        segment_up_r <= SEG_CLAMP + SEG_W'(1);
        fraction_r   <= FRAC_ONE;
      end else begin
        segment_r    <= SEG_W'(seg_full);
        segment_up_r <= SEG_W'(seg_full) + SEG_W'(1);
        fraction_r   <= {1'b0, position_r[FRAC_W-1:0]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Knot fetch and slope
  // ---------------------------------------------------------------------------
  ccoef_t            knot_lo;
  ccoef_t            knot_hi;
  ccoef_t            knot_lo_r;
  ccoef_t            knot_hi_r;
  ccoef_t            knot_base_r  [STAGE_STEP-STAGE_DELTA+1];
  delta_t            delta_r;
  logic   [FRAC_W:0] fraction_k_r;
  logic   [FRAC_W:0] fraction_d_r;

  // The knot select fans out over both banks, so the fetch gets a stage of
  // its own and the slope is formed in the next one.
  assign knot_lo = i_knots[bank_r[STAGE_SEG]][segment_r];
  assign knot_hi = i_knots[bank_r[STAGE_SEG]][segment_up_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      knot_lo_r      <= '0;
      knot_hi_r      <= '0;
      fraction_k_r   <= '0;
      knot_base_r[0] <= '0;
      knot_base_r[1] <= '0;
      delta_r        <= '0;
      fraction_d_r   <= '0;
    end else if (i_enable) begin
      knot_lo_r      <= knot_lo;
      knot_hi_r      <= knot_hi;
      fraction_k_r   <= fraction_r;
      knot_base_r[0] <= knot_lo_r;
      knot_base_r[1] <= knot_base_r[0];
      delta_r.i      <= DELTA_W'(knot_hi_r.i) - DELTA_W'(knot_lo_r.i);
      delta_r.q      <= DELTA_W'(knot_hi_r.q) - DELTA_W'(knot_lo_r.q);
      fraction_d_r   <= fraction_k_r;
    end
  end

  // ---------------------------------------------------------------------------
  // Interpolated gain
  // ---------------------------------------------------------------------------
  logic signed [    STEP_W-1:0] step_i_r;
  logic signed [    STEP_W-1:0] step_q_r;
  logic signed [GAIN_SUM_W-1:0] gain_sum_i;
  logic signed [GAIN_SUM_W-1:0] gain_sum_q;
  ccoef_t                       gain_nxt;
  ccoef_t                       gain_r;

  // K(s) enters below the binary point with the rounding constant, so one
  // adder gives K(s) + rnd(d f, 16) exactly.
  assign gain_sum_i = GAIN_SUM_W'(step_i_r) + (GAIN_SUM_W'(knot_base_r[1].i) <<< COEF_FRAC)
      + GAIN_ROUND;
  assign gain_sum_q = GAIN_SUM_W'(step_q_r) + (GAIN_SUM_W'(knot_base_r[1].q) <<< COEF_FRAC)
      + GAIN_ROUND;

  assign gain_nxt.i = $signed(gain_sum_i[COEF_FRAC+:COEF_W]);
  assign gain_nxt.q = $signed(gain_sum_q[COEF_FRAC+:COEF_W]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_i_r <= '0;
      step_q_r <= '0;
      gain_r   <= '0;
    end else if (i_enable) begin
      step_i_r <= STEP_W'(delta_r.i) * STEP_W'($signed({1'b0, fraction_d_r}));
      step_q_r <= STEP_W'(delta_r.q) * STEP_W'($signed({1'b0, fraction_d_r}));
      gain_r   <= gain_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Gain applied to v
  // ---------------------------------------------------------------------------
  logic signed [    VG_W-1:0] vg_ii_r;
  logic signed [    VG_W-1:0] vg_qq_r;
  logic signed [    VG_W-1:0] vg_iq_r;
  logic signed [    VG_W-1:0] vg_qi_r;
  logic signed [VG_SUM_W-1:0] vg_re;
  logic signed [VG_SUM_W-1:0] vg_im;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      vg_ii_r <= '0;
      vg_qq_r <= '0;
      vg_iq_r <= '0;
      vg_qi_r <= '0;
    end else if (i_enable) begin
      vg_ii_r <= VG_W'(v_r[STAGE_GAIN].i) * VG_W'(gain_r.i);
      vg_qq_r <= VG_W'(v_r[STAGE_GAIN].q) * VG_W'(gain_r.q);
      vg_iq_r <= VG_W'(v_r[STAGE_GAIN].i) * VG_W'(gain_r.q);
      vg_qi_r <= VG_W'(v_r[STAGE_GAIN].q) * VG_W'(gain_r.i);
    end
  end

  assign vg_re      = VG_SUM_W'(vg_ii_r) - VG_SUM_W'(vg_qq_r) + VG_ROUND;
  assign vg_im      = VG_SUM_W'(vg_iq_r) + VG_SUM_W'(vg_qi_r) + VG_ROUND;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign o_root     = root;
  assign o_position = position_r;
  assign o_segment  = segment_r;
  assign o_fraction = fraction_r;
  assign o_delta_i  = delta_r.i;
  assign o_delta_q  = delta_r.q;
  assign o_gain     = gain_r;
  assign o_w.i      = saturate(vg_re);
  assign o_w.q      = saturate(vg_im);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_segment_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      segment_r <= SEG_CLAMP && fraction_r <= FRAC_ONE && segment_up_r == segment_r + SEG_W'(1));

  a_clamp_fraction :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fraction_r[FRAC_W] |-> segment_r == SEG_CLAMP && fraction_r == FRAC_ONE);

  // G lies between K(s) and K(s + 1), so the bits above it are sign copies
  logic  gain_fits;
  cint_t v_last;

  assign gain_fits = ($signed(
      gain_sum_i >>> COEF_FRAC
  ) == GAIN_SUM_W'(gain_nxt.i)) && ($signed(
      gain_sum_q >>> COEF_FRAC
  ) == GAIN_SUM_W'(gain_nxt.q));
  assign v_last = v_r[STAGE_GAIN];

  a_gain_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gain_fits);

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> $stable(
      v_last
  ) && $stable(
      gain_r
  ) && $stable(
      vg_ii_r
  ));
`endif

endmodule
