// =============================================================================
// tdv_regress_columns.sv : basis columns, target and operand mantissas
// =============================================================================
module tdv_regress_columns
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regress_pkg::*;
#(
    localparam int LATENCY    = 14,
    localparam int E_LATENCY  = 6,
    localparam int WEIGHT_LAT = 2
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  inverse_t                 i_sample,
    input  ccoef_t   [ FIR_TAPS-1:0] i_h_out,
    input  problem_e                 i_problem,
    input  logic     [HIN_IDX_W-1:0] i_lane_unknown[NUM_LANES],
    input  slot_t    [  NUM_ACC-1:0] i_slots,
    input  operand_t                 i_carry,
    output logic                     o_valid,
    output logic                     o_sum,
    output cmant_t                   o_left        [  NUM_ACC],
    output cmant_t                   o_right       [  NUM_ACC],
    output logic                     o_weight_valid,
    output logic     [    SEG_W-1:0] o_weight_seg,
    output clane_t                   o_weight_lo,
    output clane_t                   o_weight_hi,
    output logic                     o_e_valid,
    output logic                     o_e_sum,
    output craw_t                    o_e
);

  // ---------------------------------------------------------------------------
  // Widths and stage numbers
  // ---------------------------------------------------------------------------
  localparam int HAT_PROD_W = DPD_INT_W + WEIGHT_W + 1;
  localparam int HAT_SHIFT = SAMPLE_FRAC + WEIGHT_W - 1 - LANE_FRAC;
  localparam int DV_W = Z_W + 1;
  localparam int GZ_W = COEF_W + DV_W;
  localparam int GZ_SUM_W = GZ_W + 1;
  localparam int NZ_W = NU_W + DV_W;
  localparam int NZ_SUM_W = NZ_W + 1;
  localparam int RHO_SHIFT = NU_FRAC + Z_FRAC - RHO_FRAC;
  localparam int RHO_LOW_W = RHO_W / 2;
  localparam int RHO_HIGH_W = RHO_W - RHO_LOW_W;
  localparam int GR_HIGH_W = SLOPE_W + RHO_HIGH_W;
  localparam int GR_LOW_W = SLOPE_W + RHO_LOW_W + 1;
  localparam int D_SUM_W = SLOPE_W + RHO_W + 2;
  localparam int D_SHIFT = COEF_FRAC + Z_FRAC - LANE_FRAC;
  localparam int LANE_PROD_W = COEF_W + LANE_W + 1;
  localparam int LANE_SUM_W = LANE_PROD_W + 3;
  localparam int P_PROD_W = COEF_W + DPD_INT_W + 1;
  localparam int P_SUM_W = P_PROD_W + 3;
  localparam int SEL_QUAD_W = LANE_PROD_W + 2;
  localparam int HALF = FIR_TAPS / 2;

  localparam int STAGE_LANE = 6;
  localparam int LANE_SUM_LAT = (LANE_W > 18) ? 6 : 5;
  localparam int STAGE_OP = STAGE_LANE + LANE_SUM_LAT;
  localparam int STAGE_RAW = STAGE_OP + 1;
  localparam int STAGE_MANT = STAGE_RAW + 1;
  localparam int P_SUM_LAT = 5;

  localparam logic signed [HAT_PROD_W-1:0] HAT_ROUND = HAT_PROD_W'(1) <<< (HAT_SHIFT - 1);
  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = WEIGHT_W'(1) << (WEIGHT_W - 1);
  localparam logic signed [NZ_SUM_W-1:0] RHO_ROUND = NZ_SUM_W'(1) <<< (RHO_SHIFT - 1);
  localparam logic signed [D_SUM_W-1:0] D_ROUND = D_SUM_W'(1) <<< (D_SHIFT - 1);

  function automatic logic signed [RHO_W-1:0] round_rho(input logic signed [NZ_SUM_W-1:0] sum);
    logic signed [NZ_SUM_W-1:0] shifted;
    shifted = (sum + RHO_ROUND) >>> RHO_SHIFT;
    if (shifted > NZ_SUM_W'((1 << (RHO_W - 1)) - 1)) begin
      return RHO_W'((1 << (RHO_W - 1)) - 1);
    end
    if (shifted < -NZ_SUM_W'(1 << (RHO_W - 1))) begin
      return RHO_W'(-(1 << (RHO_W - 1)));
    end
    return RHO_W'(shifted);
  endfunction

  function automatic logic signed [LANE_W-1:0] round_lane(input logic signed [D_SUM_W-1:0] sum);
    logic signed [D_SUM_W-1:0] shifted;
    shifted = (sum + D_ROUND) >>> D_SHIFT;
    if (shifted > D_SUM_W'((1 << (LANE_W - 1)) - 1)) begin
      return LANE_W'((1 << (LANE_W - 1)) - 1);
    end
    if (shifted < -D_SUM_W'(1 << (LANE_W - 1))) begin
      return LANE_W'(-(1 << (LANE_W - 1)));
    end
    return LANE_W'(shifted);
  endfunction

  // Round to nearest by the block exponent shift, then clamp to 16 bits
  function automatic logic signed [MANT_W-1:0] mantissa(input logic signed [RAW_W-1:0] raw,
                                                        input logic [SHIFT_W-1:0] shift);
    logic signed [RAW_W:0] rounded;
    if (shift == '0) begin
      rounded = (RAW_W + 1)'(raw);
    end else begin
      rounded = ((RAW_W + 1)'(raw) + ((RAW_W + 1)'(1) <<< (shift - SHIFT_W'(1)))) >>> shift;
    end
    if (rounded > (RAW_W + 1)'((1 << (MANT_W - 1)) - 1)) begin
      return MANT_W'((1 << (MANT_W - 1)) - 1);
    end
    if (rounded < -(RAW_W + 1)'(1 << (MANT_W - 1))) begin
      return MANT_W'(-(1 << (MANT_W - 1)));
    end
    return MANT_W'(rounded);
  endfunction

  // ---------------------------------------------------------------------------
  // Valid and sum flags
  // ---------------------------------------------------------------------------
  logic valid_r[STAGE_MANT+1];
  logic sum_r  [STAGE_MANT+1];

  assign valid_r[0] = i_valid;
  assign sum_r[0]   = i_sample.sum;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 1; k <= STAGE_MANT; k++) begin
        valid_r[k] <= 1'b0;
        sum_r[k]   <= 1'b0;
      end
    end else begin
      for (int k = 1; k <= STAGE_MANT; k++) begin
        valid_r[k] <= valid_r[k-1];
        sum_r[k]   <= sum_r[k-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Hat weights of the two knots around v
  // ---------------------------------------------------------------------------
  logic signed [HAT_PROD_W-1:0] hat_lo_i_r;
  logic signed [HAT_PROD_W-1:0] hat_lo_q_r;
  logic signed [HAT_PROD_W-1:0] hat_hi_i_r;
  logic signed [HAT_PROD_W-1:0] hat_hi_q_r;
  logic        [     SEG_W-1:0] seg_r      [           1:STAGE_LANE];
  clane_t                       a_lo_r     [WEIGHT_LAT:STAGE_LANE-1];
  clane_t                       a_hi_r     [WEIGHT_LAT:STAGE_LANE-1];
  logic        [  WEIGHT_W-1:0] weight_lo;

  assign weight_lo = WEIGHT_ONE - i_sample.frac;

  always_ff @(posedge i_clk) begin
    hat_lo_i_r <= HAT_PROD_W'(i_sample.v.i) * HAT_PROD_W'($signed({1'b0, weight_lo}));
    hat_lo_q_r <= HAT_PROD_W'(i_sample.v.q) * HAT_PROD_W'($signed({1'b0, weight_lo}));
    hat_hi_i_r <= HAT_PROD_W'(i_sample.v.i) * HAT_PROD_W'($signed({1'b0, i_sample.frac}));
    hat_hi_q_r <= HAT_PROD_W'(i_sample.v.q) * HAT_PROD_W'($signed({1'b0, i_sample.frac}));
    a_lo_r[WEIGHT_LAT].i <= LANE_W'((hat_lo_i_r + HAT_ROUND) >>> HAT_SHIFT);
    a_lo_r[WEIGHT_LAT].q <= LANE_W'((hat_lo_q_r + HAT_ROUND) >>> HAT_SHIFT);
    a_hi_r[WEIGHT_LAT].i <= LANE_W'((hat_hi_i_r + HAT_ROUND) >>> HAT_SHIFT);
    a_hi_r[WEIGHT_LAT].q <= LANE_W'((hat_hi_q_r + HAT_ROUND) >>> HAT_SHIFT);
    for (int k = WEIGHT_LAT + 1; k < STAGE_LANE; k++) begin
      a_lo_r[k] <= a_lo_r[k-1];
      a_hi_r[k] <= a_hi_r[k-1];
    end
    seg_r[1] <= i_sample.seg;
    for (int k = 2; k <= STAGE_LANE; k++) begin
      seg_r[k] <= seg_r[k-1];
    end
  end

  assign o_weight_valid = valid_r[WEIGHT_LAT];
  assign o_weight_seg   = seg_r[WEIGHT_LAT];
  assign o_weight_lo    = a_lo_r[WEIGHT_LAT];
  assign o_weight_hi    = a_hi_r[WEIGHT_LAT];

  // ---------------------------------------------------------------------------
  // Input-filter Jacobian lanes
  // ---------------------------------------------------------------------------
  // Lane l is the derivative by unknown u_l, Re h_in(t) for u = 2t and
  // Im h_in(t) for u = 2t + 1: D = G dv + g Re(conj(nu) dv) with dv = z(m - t)
  // or j z(m - t).
  zsample_t z_hist_r[FIR_TAPS];
  ccoef_t   gain_r  [     1:2];
  cslope_t  slope_r [     1:4];
  cnu_t     nu_r    [     1:2];

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      z_hist_r[0] <= i_sample.z;
      for (int t = 1; t < FIR_TAPS; t++) begin
        z_hist_r[t] <= z_hist_r[t-1];
      end
    end
    gain_r[1]  <= i_sample.gain;
    gain_r[2]  <= gain_r[1];
    slope_r[1] <= i_sample.slope;
    for (int k = 2; k <= 4; k++) begin
      slope_r[k] <= slope_r[k-1];
    end
    nu_r[1] <= i_sample.nu;
    nu_r[2] <= nu_r[1];
  end

  clane_t lane_d[NUM_LANES];

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_jacobian
    logic        [TAP_IDX_W-1:0] tap;
    logic                        imag;
    zsample_t                    dz;
    logic signed [     DV_W-1:0] dv_i_r;
    logic signed [     DV_W-1:0] dv_q_r;
    logic signed [     GZ_W-1:0] gz_ii_r;
    logic signed [     GZ_W-1:0] gz_qq_r;
    logic signed [     GZ_W-1:0] gz_iq_r;
    logic signed [     GZ_W-1:0] gz_qi_r;
    logic signed [     NZ_W-1:0] nz_i_r;
    logic signed [     NZ_W-1:0] nz_q_r;
    logic signed [ GZ_SUM_W-1:0] gz_re_r     [4:5];
    logic signed [ GZ_SUM_W-1:0] gz_im_r     [4:5];
    logic signed [    RHO_W-1:0] rho_r;
    logic signed [GR_HIGH_W-1:0] gr_i_high_r;
    logic signed [GR_HIGH_W-1:0] gr_q_high_r;
    logic signed [ GR_LOW_W-1:0] gr_i_low_r;
    logic signed [ GR_LOW_W-1:0] gr_q_low_r;

    assign tap  = i_lane_unknown[l][HIN_IDX_W-1:1];
    assign imag = i_lane_unknown[l][0];
    assign dz   = z_hist_r[tap];

    // The tap select and the turn by j get a stage of their own ahead of the
    // multipliers. dv is one bit wider, so j z never overflows.
    always_ff @(posedge i_clk) begin
      dv_i_r <= imag ? -DV_W'(dz.q) : DV_W'(dz.i);
      dv_q_r <= imag ? DV_W'(dz.i) : DV_W'(dz.q);
    end

    always_ff @(posedge i_clk) begin
      gz_ii_r <= GZ_W'(gain_r[2].i) * GZ_W'(dv_i_r);
      gz_qq_r <= GZ_W'(gain_r[2].q) * GZ_W'(dv_q_r);
      gz_iq_r <= GZ_W'(gain_r[2].i) * GZ_W'(dv_q_r);
      gz_qi_r <= GZ_W'(gain_r[2].q) * GZ_W'(dv_i_r);
      nz_i_r <= NZ_W'(nu_r[2].i) * NZ_W'(dv_i_r);
      nz_q_r <= NZ_W'(nu_r[2].q) * NZ_W'(dv_q_r);
      gz_re_r[4] <= GZ_SUM_W'(gz_ii_r) - GZ_SUM_W'(gz_qq_r);
      gz_im_r[4] <= GZ_SUM_W'(gz_iq_r) + GZ_SUM_W'(gz_qi_r);
      rho_r <= round_rho(NZ_SUM_W'(nz_i_r) + NZ_SUM_W'(nz_q_r));
      gz_re_r[5] <= gz_re_r[4];
      gz_im_r[5] <= gz_im_r[4];
      gr_i_high_r <= GR_HIGH_W'(slope_r[4].i) * GR_HIGH_W'($signed(rho_r[RHO_W-1:RHO_LOW_W]));
      gr_q_high_r <= GR_HIGH_W'(slope_r[4].q) * GR_HIGH_W'($signed(rho_r[RHO_W-1:RHO_LOW_W]));
      gr_i_low_r <= GR_LOW_W'(slope_r[4].i) * GR_LOW_W'($signed({1'b0, rho_r[RHO_LOW_W-1:0]}));
      gr_q_low_r <= GR_LOW_W'(slope_r[4].q) * GR_LOW_W'($signed({1'b0, rho_r[RHO_LOW_W-1:0]}));
    end

    // g rho is split on rho, and its two parts meet G dv in the lane rounding
    assign lane_d[l].i = round_lane(
        D_SUM_W'(gz_re_r[5]) + (D_SUM_W'(gr_i_high_r) <<< RHO_LOW_W) + D_SUM_W'(gr_i_low_r)
    );
    assign lane_d[l].q = round_lane(
        D_SUM_W'(gz_im_r[5]) + (D_SUM_W'(gr_q_high_r) <<< RHO_LOW_W) + D_SUM_W'(gr_q_low_r)
    );
  end

  // ---------------------------------------------------------------------------
  // Lane filters through h_out
  // ---------------------------------------------------------------------------
  // The knot problem runs its two hat-weighted v streams through lanes 0 and 1
  // and picks single products by knot tag, so the lanes serve both problems.
  clane_t                        lane_in_r      [NUM_LANES];
  logic        [      SEG_W-1:0] lane_tag_r     [NUM_LANES];
  logic                          lane_valid_r;
  logic                          lane_prod_valid[NUM_LANES];
  logic signed [LANE_PROD_W-1:0] lane_prod_i    [NUM_LANES] [FIR_TAPS];
  logic signed [LANE_PROD_W-1:0] lane_prod_q    [NUM_LANES] [FIR_TAPS];
  logic        [      SEG_W-1:0] lane_ptag      [NUM_LANES] [FIR_TAPS];
  logic                          lane_sum_valid [NUM_LANES];
  logic signed [ LANE_SUM_W-1:0] lane_sum_i     [NUM_LANES];
  logic signed [ LANE_SUM_W-1:0] lane_sum_q     [NUM_LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lane_valid_r <= 1'b0;
    end else begin
      lane_valid_r <= valid_r[STAGE_LANE-1];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int l = 0; l < NUM_LANES; l++) begin
      lane_tag_r[l] <= '0;
      lane_in_r[l]  <= '0;
    end
    if (i_problem == PROB_KNOTS) begin
      lane_in_r[0]  <= a_lo_r[STAGE_LANE-1];
      lane_in_r[1]  <= a_hi_r[STAGE_LANE-1];
      lane_tag_r[0] <= seg_r[STAGE_LANE-1];
      lane_tag_r[1] <= seg_r[STAGE_LANE-1] + SEG_W'(1);
    end else begin
      for (int l = 0; l < NUM_LANES; l++) begin
        lane_in_r[l] <= lane_d[l];
      end
    end
  end

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    tdv_regress_fir #(
        .IN_W (LANE_W),
        .TAG_W(SEG_W)
    ) u_fir (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_valid     (lane_valid_r),
        .i_sample_i  (lane_in_r[l].i),
        .i_sample_q  (lane_in_r[l].q),
        .i_tag       (lane_tag_r[l]),
        .i_taps      (i_h_out),
        .o_prod_valid(lane_prod_valid[l]),
        .o_prod_i    (lane_prod_i[l]),
        .o_prod_q    (lane_prod_q[l]),
        .o_prod_tag  (lane_ptag[l]),
        .o_sum_valid (lane_sum_valid[l]),
        .o_sum_i     (lane_sum_i[l]),
        .o_sum_q     (lane_sum_q[l])
    );
  end

  // ---------------------------------------------------------------------------
  // Knot columns by tag selection
  // ---------------------------------------------------------------------------
  // Unit s forms the right operand of slot s, and the last unit the column of
  // a row carried over from the previous pass. Left operands are picked from
  // the units by the slots.
  operand_t                     operand     [NUM_UNITS];
  logic signed [SEL_QUAD_W-1:0] sel_quad_i_r[NUM_UNITS] [2];
  logic signed [SEL_QUAD_W-1:0] sel_quad_q_r[NUM_UNITS] [2];
  logic signed [     RAW_W-1:0] knot_i_r    [NUM_UNITS];
  logic signed [     RAW_W-1:0] knot_q_r    [NUM_UNITS];

  always_comb begin
    for (int s = 0; s < NUM_ACC; s++) begin
      operand[s] = i_slots[s].right;
    end
    operand[UNIT_CARRY] = i_carry;
  end

  // A knot sits on segment s or s + 1 of a sample, never both, so at most one
  // of the two products of each tap is taken. The tags leave the lane filters
  // a stage ahead of their products, so the compares are registered there.
  for (genvar o = 0; o < NUM_UNITS; o++) begin : g_select
    logic                          match_r[NUM_LANES] [FIR_TAPS];
    logic signed [LANE_PROD_W-1:0] pick_i [ FIR_TAPS];
    logic signed [LANE_PROD_W-1:0] pick_q [ FIR_TAPS];

    always_ff @(posedge i_clk) begin
      for (int l = 0; l < NUM_LANES; l++) begin
        for (int t = 0; t < FIR_TAPS; t++) begin
          match_r[l][t] <= lane_ptag[l][t] == operand[o].index;
        end
      end
    end

    always_comb begin
      for (int t = 0; t < FIR_TAPS; t++) begin
        if (match_r[0][t]) begin
          pick_i[t] = lane_prod_i[0][t];
          pick_q[t] = lane_prod_q[0][t];
        end else if (match_r[1][t]) begin
          pick_i[t] = lane_prod_i[1][t];
          pick_q[t] = lane_prod_q[1][t];
        end else begin
          pick_i[t] = '0;
          pick_q[t] = '0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int h = 0; h < 2; h++) begin
        sel_quad_i_r[o][h] <= SEL_QUAD_W'(pick_i[HALF*h]) + SEL_QUAD_W'(pick_i[HALF*h+1])
            + SEL_QUAD_W'(pick_i[HALF*h+2]) + SEL_QUAD_W'(pick_i[HALF*h+3]);
        sel_quad_q_r[o][h] <= SEL_QUAD_W'(pick_q[HALF*h]) + SEL_QUAD_W'(pick_q[HALF*h+1])
            + SEL_QUAD_W'(pick_q[HALF*h+2]) + SEL_QUAD_W'(pick_q[HALF*h+3]);
      end
      knot_i_r[o] <= RAW_W'(sel_quad_i_r[o][0]) + RAW_W'(sel_quad_i_r[o][1]);
      knot_q_r[o] <= RAW_W'(sel_quad_q_r[o][0]) + RAW_W'(sel_quad_q_r[o][1]);
    end
  end

  // ---------------------------------------------------------------------------
  // Output-filter columns: w history
  // ---------------------------------------------------------------------------
  cint_t w_d_r   [1:STAGE_OP-1];
  cint_t w_hist_r[FIR_TAPS];

  always_ff @(posedge i_clk) begin
    w_d_r[1] <= i_sample.w;
    for (int k = 2; k < STAGE_OP; k++) begin
      w_d_r[k] <= w_d_r[k-1];
    end
    if (valid_r[STAGE_OP-1]) begin
      w_hist_r[0] <= w_d_r[STAGE_OP-1];
      for (int t = 1; t < FIR_TAPS; t++) begin
        w_hist_r[t] <= w_hist_r[t-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Target e = u - p
  // ---------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       p_prod_valid;
  logic signed [P_PROD_W-1:0] p_prod_i     [          FIR_TAPS];
  logic signed [P_PROD_W-1:0] p_prod_q     [          FIR_TAPS];
  logic        [         0:0] p_prod_tag   [          FIR_TAPS];
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       p_sum_valid;
  logic signed [ P_SUM_W-1:0] p_sum_i;
  logic signed [ P_SUM_W-1:0] p_sum_q;
  csample_t                   u_d_r        [       1:P_SUM_LAT];
  logic signed [   RAW_W-1:0] e_i_r        [E_LATENCY:STAGE_OP];
  logic signed [   RAW_W-1:0] e_q_r        [E_LATENCY:STAGE_OP];

  tdv_regress_fir #(
      .IN_W (DPD_INT_W),
      .TAG_W(1)
  ) u_fir_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (i_valid),
      .i_sample_i  (i_sample.w.i),
      .i_sample_q  (i_sample.w.q),
      .i_tag       (1'b0),
      .i_taps      (i_h_out),
      .o_prod_valid(p_prod_valid),
      .o_prod_i    (p_prod_i),
      .o_prod_q    (p_prod_q),
      .o_prod_tag  (p_prod_tag),
      .o_sum_valid (p_sum_valid),
      .o_sum_i     (p_sum_i),
      .o_sum_q     (p_sum_q)
  );

  always_ff @(posedge i_clk) begin
    u_d_r[1] <= i_sample.u;
    for (int k = 2; k <= P_SUM_LAT; k++) begin
      u_d_r[k] <= u_d_r[k-1];
    end
    e_i_r[E_LATENCY] <= (RAW_W'(u_d_r[P_SUM_LAT].i) <<< (RAW_FRAC - SAMPLE_FRAC))
        - (RAW_W'(p_sum_i) <<< (RAW_FRAC - COEF_FRAC - SAMPLE_FRAC));
    e_q_r[E_LATENCY] <= (RAW_W'(u_d_r[P_SUM_LAT].q) <<< (RAW_FRAC - SAMPLE_FRAC))
        - (RAW_W'(p_sum_q) <<< (RAW_FRAC - COEF_FRAC - SAMPLE_FRAC));
    for (int k = E_LATENCY + 1; k <= STAGE_OP; k++) begin
      e_i_r[k] <= e_i_r[k-1];
      e_q_r[k] <= e_q_r[k-1];
    end
  end

  assign o_e_valid = valid_r[E_LATENCY];
  assign o_e_sum   = sum_r[E_LATENCY];
  assign o_e       = {e_q_r[E_LATENCY], e_i_r[E_LATENCY]};

  // ---------------------------------------------------------------------------
  // Operand values and mantissas
  // ---------------------------------------------------------------------------
  // Wide values are kept as separate I and Q arrays, because Verilator 5.052
  // corrupts writes to a member wider than 32 bits of a packed struct.
  logic signed [     RAW_W-1:0] raw_i_r    [NUM_UNITS];
  logic signed [     RAW_W-1:0] raw_q_r    [NUM_UNITS];
  operand_t                     operand_r  [NUM_UNITS];
  logic        [UNIT_IDX_W-1:0] left_unit_r[  NUM_ACC];
  cmant_t                       unit_mant  [NUM_UNITS];
  cmant_t                       right_r    [  NUM_ACC];
  cmant_t                       left_r     [  NUM_ACC];

  always_ff @(posedge i_clk) begin
    for (int o = 0; o < NUM_UNITS; o++) begin
      operand_r[o] <= operand[o];
      case (operand[o].source)
        SRC_KNOT: begin
          raw_i_r[o] <= knot_i_r[o];
          raw_q_r[o] <= knot_q_r[o];
        end
        SRC_TAP: begin
          raw_i_r[o] <= RAW_W'(w_hist_r[operand[o].index[TAP_IDX_W-1:0]].i)
              <<< (RAW_FRAC - SAMPLE_FRAC);
          raw_q_r[o] <= RAW_W'(w_hist_r[operand[o].index[TAP_IDX_W-1:0]].q)
              <<< (RAW_FRAC - SAMPLE_FRAC);
        end
        SRC_LANE: begin
          raw_i_r[o] <= RAW_W'(lane_sum_i[operand[o].index[LANE_IDX_W-1:0]]);
          raw_q_r[o] <= RAW_W'(lane_sum_q[operand[o].index[LANE_IDX_W-1:0]]);
        end
        default: begin
          raw_i_r[o] <= e_i_r[STAGE_OP];
          raw_q_r[o] <= e_q_r[STAGE_OP];
        end
      endcase
    end
  end

  always_comb begin
    for (int o = 0; o < NUM_UNITS; o++) begin
      unit_mant[o].i = mantissa(raw_i_r[o], operand_r[o].shift);
      unit_mant[o].q = mantissa(raw_q_r[o], operand_r[o].shift);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < NUM_ACC; s++) begin
      left_unit_r[s] <= i_slots[s].left_unit;
      right_r[s]     <= unit_mant[s];
      left_r[s]      <= unit_mant[left_unit_r[s]];
    end
  end

  assign o_left  = left_r;
  assign o_right = right_r;

  assign o_valid = valid_r[STAGE_MANT];
  assign o_sum   = sum_r[STAGE_MANT];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == STAGE_MANT)
    else $error("tdv_regress_columns: LATENCY must be %0d", STAGE_MANT);
    assert (E_LATENCY == P_SUM_LAT + 1)
    else $error("tdv_regress_columns: E_LATENCY must be %0d", P_SUM_LAT + 1);
  end

  a_lane_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      lane_sum_valid[0] == valid_r[STAGE_OP] && lane_prod_valid[0] == valid_r[STAGE_OP-2]);

  a_target_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) p_sum_valid == valid_r[P_SUM_LAT]);

  // The block exponents bound every column, so no mantissa is clamped
  logic [NUM_UNITS-1:0] unit_used;

  always_comb begin
    unit_used = '0;
    for (int s = 0; s < NUM_ACC; s++) begin
      if (i_slots[s].valid) begin
        unit_used[s] = 1'b1;
        unit_used[i_slots[s].left_unit] = 1'b1;
      end
    end
  end

  for (genvar o = 0; o < NUM_UNITS; o++) begin : g_fit
    logic signed [RAW_W:0] limit;
    logic                  fits_i;
    logic                  fits_q;

    assign limit  = (RAW_W + 1)'(1) <<< (32'(operand_r[o].shift) + MANT_W - 1);
    assign fits_i = (RAW_W + 1)'(raw_i_r[o]) < limit && (RAW_W + 1)'(raw_i_r[o]) >= -limit;
    assign fits_q = (RAW_W + 1)'(raw_q_r[o]) < limit && (RAW_W + 1)'(raw_q_r[o]) >= -limit;

    a_mantissa_fits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        valid_r[STAGE_RAW] && sum_r[STAGE_RAW] && unit_used[o] |-> fits_i && fits_q)
    else
      $error("operand %0d: %0d %0d past shift %0d", o, raw_i_r[o], raw_q_r[o], operand_r[o].shift);
  end
`endif

endmodule
