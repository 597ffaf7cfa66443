// =============================================================================
// tdv_regress_jacobian.sv : input-filter derivatives D of one sample
// =============================================================================
module tdv_regress_jacobian
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regress_pkg::*;
#(
    localparam int LATENCY = JACOBIAN_LATENCY
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_abort,
    input  logic                        i_valid,
    input  zsample_t                    i_z,
    input  ccoef_t                      i_gain,
    input  cnu_t                        i_nu,
    input  cslope_t                     i_slope,
    output logic                        o_busy,
    output logic                        o_d_valid,
    output logic        [HIN_IDX_W-1:0] o_d_unknown,
    output logic                        o_d_quad,
    output logic signed [   LANE_W-1:0] o_d_value,
    output logic                        o_done
);

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  // Unknowns 2t and 2t + 1 take dv = z(m - t) and j z(m - t). G dv and
  // conj(nu) dv are formed once per tap with three real products each, so
  // both unknowns share them exactly.
  localparam int PAIR_W = Z_W + 1;
  localparam int COEF_PAIR_W = COEF_W + 1;
  localparam int NU_PAIR_W = NU_W + 1;
  localparam int MUL_W = COEF_PAIR_W + PAIR_W;
  localparam int GZ_W = MUL_W + 1;
  localparam int RHO_SHIFT = NU_FRAC + Z_FRAC - RHO_FRAC;
  localparam int GR_W = SLOPE_W + RHO_W;
  localparam int D_SUM_W = GR_W + 2;
  localparam int D_SHIFT = COEF_FRAC + Z_FRAC - LANE_FRAC;
  localparam int PHASES = 6;
  localparam int PHASE_W = $clog2(PHASES);

  // Phases 0 to 2 take k1, k2 and k3 of G z, phases 3 to 5 those of
  // conj(nu) z
  localparam logic [PHASE_W-1:0] G_K1 = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] G_K2 = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] G_K3 = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] N_K1 = PHASE_W'(3);
  localparam logic [PHASE_W-1:0] N_K2 = PHASE_W'(4);
  localparam logic [PHASE_W-1:0] N_K3 = PHASE_W'(5);
  localparam int TAP_W = $clog2(FIR_TAPS);

  localparam logic signed [GZ_W-1:0] RHO_ROUND = GZ_W'(1) <<< (RHO_SHIFT - 1);
  localparam logic signed [D_SUM_W-1:0] D_ROUND = D_SUM_W'(1) <<< (D_SHIFT - 1);

  function automatic logic signed [RHO_W-1:0] round_rho(input logic signed [GZ_W-1:0] value);
    logic signed [GZ_W-1:0] shifted;
    shifted = (value + RHO_ROUND) >>> RHO_SHIFT;
    if (shifted > GZ_W'((1 << (RHO_W - 1)) - 1)) begin
      return RHO_W'((1 << (RHO_W - 1)) - 1);
    end
    if (shifted < -GZ_W'(1 << (RHO_W - 1))) begin
      return RHO_W'(-(1 << (RHO_W - 1)));
    end
    return RHO_W'(shifted);
  endfunction

  function automatic logic signed [LANE_W-1:0] round_lane(input logic signed [D_SUM_W-1:0] value);
    logic signed [D_SUM_W-1:0] shifted;
    shifted = (value + D_ROUND) >>> D_SHIFT;
    if (shifted > D_SUM_W'((1 << (LANE_W - 1)) - 1)) begin
      return LANE_W'((1 << (LANE_W - 1)) - 1);
    end
    if (shifted < -D_SUM_W'(1 << (LANE_W - 1))) begin
      return LANE_W'(-(1 << (LANE_W - 1)));
    end
    return LANE_W'(shifted);
  endfunction

  // ---------------------------------------------------------------------------
  // Sample values and z history
  // ---------------------------------------------------------------------------
  zsample_t                      z_hist_r[FIR_TAPS];
  logic signed [     COEF_W-1:0] g_c_r;
  logic signed [COEF_PAIR_W-1:0] g_dc_r;
  logic signed [COEF_PAIR_W-1:0] g_cd_r;
  logic signed [       NU_W-1:0] n_c_r;
  logic signed [  NU_PAIR_W-1:0] n_dc_r;
  logic signed [  NU_PAIR_W-1:0] n_cd_r;
  cslope_t                       slope_r;

  // No clear at a pass start: D(m) reaches a record only for m >= 7, where
  // every z(m - t) is a sample of the pass.
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      z_hist_r[0] <= i_z;
      for (int t = 1; t < FIR_TAPS; t++) begin
        z_hist_r[t] <= z_hist_r[t-1];
      end
    end
  end

  // conj(nu) = nu_I - j nu_Q takes the place of h = c + jd
  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      g_c_r   <= i_gain.i;
      g_dc_r  <= COEF_PAIR_W'(i_gain.q) - COEF_PAIR_W'(i_gain.i);
      g_cd_r  <= COEF_PAIR_W'(i_gain.i) + COEF_PAIR_W'(i_gain.q);
      n_c_r   <= i_nu.i;
      n_dc_r  <= -NU_PAIR_W'(i_nu.q) - NU_PAIR_W'(i_nu.i);
      n_cd_r  <= NU_PAIR_W'(i_nu.i) - NU_PAIR_W'(i_nu.q);
      slope_r <= i_slope;
    end
  end

  // ---------------------------------------------------------------------------
  // Step sequence, six cycles a tap
  // ---------------------------------------------------------------------------
  logic               run_r;
  logic [PHASE_W-1:0] phase_r;
  logic [  TAP_W-1:0] tap_r;
  logic               stage_r [1:LATENCY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      run_r   <= 1'b0;
      phase_r <= '0;
      tap_r   <= '0;
    end else if (i_valid) begin
      run_r   <= 1'b1;
      phase_r <= '0;
      tap_r   <= '0;
    end else if (run_r) begin
      if (phase_r == N_K3) begin
        phase_r <= '0;
        tap_r   <= tap_r + TAP_W'(1);
        if (tap_r == TAP_W'(FIR_TAPS - 1)) begin
          run_r <= 1'b0;
        end
      end else begin
        phase_r <= phase_r + PHASE_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      for (int k = 1; k <= LATENCY; k++) begin
        stage_r[k] <= 1'b0;
      end
    end else begin
      stage_r[1] <= i_valid;
      for (int k = 2; k <= LATENCY; k++) begin
        stage_r[k] <= stage_r[k-1];
      end
    end
  end

  always_comb begin
    o_busy = run_r;
    for (int k = 1; k <= LATENCY; k++) begin
      o_busy = o_busy | stage_r[k];
    end
  end

  // ---------------------------------------------------------------------------
  // G z and conj(nu) z, three products each on one multiplier
  // ---------------------------------------------------------------------------
  localparam int COEF_SEL_W = (COEF_PAIR_W > NU_PAIR_W) ? COEF_PAIR_W : NU_PAIR_W;

  zsample_t                     dz;
  logic                         sel_valid_r;
  logic        [   PHASE_W-1:0] sel_phase_r;
  logic        [     TAP_W-1:0] sel_tap_r;
  logic signed [    PAIR_W-1:0] sel_x_r;
  logic signed [COEF_SEL_W-1:0] sel_coef_r;

  assign dz = z_hist_r[tap_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= run_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sel_phase_r <= phase_r;
    sel_tap_r   <= tap_r;
    case (phase_r)
      G_K1: begin
        sel_x_r    <= PAIR_W'(dz.i) + PAIR_W'(dz.q);
        sel_coef_r <= COEF_SEL_W'(g_c_r);
      end
      G_K2: begin
        sel_x_r    <= PAIR_W'(dz.i);
        sel_coef_r <= g_dc_r;
      end
      G_K3: begin
        sel_x_r    <= PAIR_W'(dz.q);
        sel_coef_r <= g_cd_r;
      end
      N_K1: begin
        sel_x_r    <= PAIR_W'(dz.i) + PAIR_W'(dz.q);
        sel_coef_r <= COEF_SEL_W'(n_c_r);
      end
      N_K2: begin
        sel_x_r    <= PAIR_W'(dz.i);
        sel_coef_r <= n_dc_r;
      end
      default: begin
        sel_x_r    <= PAIR_W'(dz.q);
        sel_coef_r <= n_cd_r;
      end
    endcase
  end

  logic signed [  MUL_W-1:0] prod_r;
  logic        [PHASE_W-1:0] prod_phase_r;
  logic        [  TAP_W-1:0] prod_tap_r;
  logic                      prod_valid_r;
  logic signed [  MUL_W-1:0] g_k1_r;
  logic signed [  MUL_W-1:0] g_k2_r;
  logic signed [  MUL_W-1:0] n_k1_r;
  logic signed [  MUL_W-1:0] n_k2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      prod_valid_r <= 1'b0;
    end else begin
      prod_valid_r <= sel_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    prod_phase_r <= sel_phase_r;
    prod_tap_r   <= sel_tap_r;
    prod_r       <= MUL_W'(sel_coef_r) * MUL_W'(sel_x_r);
    if (prod_valid_r && prod_phase_r == G_K1) begin
      g_k1_r <= prod_r;
    end
    if (prod_valid_r && prod_phase_r == G_K2) begin
      g_k2_r <= prod_r;
    end
    if (prod_valid_r && prod_phase_r == N_K1) begin
      n_k1_r <= prod_r;
    end
    if (prod_valid_r && prod_phase_r == N_K2) begin
      n_k2_r <= prod_r;
    end
  end

  // The product of phase 2 completes G z and that of phase 5 the tap
  logic signed [ GZ_W-1:0] gz_re_r;
  logic signed [ GZ_W-1:0] gz_im_r;
  logic        [TAP_W-1:0] gz_tap_r;
  logic        [TAP_W-1:0] hold_tap_r;
  logic signed [ GZ_W-1:0] gz_re_hold_r;
  logic signed [ GZ_W-1:0] gz_im_hold_r;
  logic signed [RHO_W-1:0] rho_re_r;
  logic signed [RHO_W-1:0] rho_im_r;
  logic signed [ GZ_W-1:0] nz_re_r;
  logic signed [ GZ_W-1:0] nz_im_r;
  logic                    tap_done_r;
  logic                    rho_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tap_done_r  <= 1'b0;
      rho_valid_r <= 1'b0;
    end else begin
      tap_done_r  <= prod_valid_r && prod_phase_r == N_K3;
      rho_valid_r <= tap_done_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prod_valid_r && prod_phase_r == G_K3) begin
      gz_tap_r <= prod_tap_r;
      gz_re_r  <= GZ_W'(g_k1_r) - GZ_W'(prod_r);
      gz_im_r  <= GZ_W'(g_k1_r) + GZ_W'(g_k2_r);
    end
    if (prod_valid_r && prod_phase_r == N_K3) begin
      nz_re_r <= GZ_W'(n_k1_r) - GZ_W'(prod_r);
      nz_im_r <= GZ_W'(n_k1_r) + GZ_W'(n_k2_r);
    end
    // Re(conj(nu) j z) is -Im(conj(nu) z)
    if (tap_done_r) begin
      rho_re_r <= round_rho(nz_re_r);
      rho_im_r <= round_rho(-nz_im_r);
    end
  end

  // ---------------------------------------------------------------------------
  // g rho, four products a tap
  // ---------------------------------------------------------------------------
  logic        [        1:0] gr_step_r;
  logic                      gr_run_r;
  logic signed [SLOPE_W-1:0] gr_g_r;
  logic signed [  RHO_W-1:0] gr_rho_r;
  logic                      gr_sel_valid_r;
  logic        [        1:0] gr_sel_step_r;
  logic signed [   GR_W-1:0] gr_part_r;
  logic                      gr_part_valid_r;
  logic        [        1:0] gr_part_step_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      gr_run_r        <= 1'b0;
      gr_step_r       <= '0;
      gr_sel_valid_r  <= 1'b0;
      gr_part_valid_r <= 1'b0;
    end else begin
      if (rho_valid_r) begin
        gr_run_r  <= 1'b1;
        gr_step_r <= '0;
      end else if (gr_run_r) begin
        gr_step_r <= gr_step_r + 2'd1;
        if (gr_step_r == 2'd3) begin
          gr_run_r <= 1'b0;
        end
      end
      gr_sel_valid_r  <= rho_valid_r || (gr_run_r && gr_step_r != 2'd3);
      gr_part_valid_r <= gr_sel_valid_r;
    end
  end

  // Order: g_I rho_re, g_Q rho_re, g_I rho_im, g_Q rho_im
  logic [1:0] gr_step;

  assign gr_step = rho_valid_r ? 2'd0 : gr_step_r + 2'd1;

  always_ff @(posedge i_clk) begin
    gr_sel_step_r  <= gr_step;
    gr_g_r         <= gr_step[0] ? slope_r.q : slope_r.i;
    gr_rho_r       <= gr_step[1] ? rho_im_r : rho_re_r;
    gr_part_step_r <= gr_sel_step_r;
    gr_part_r      <= GR_W'(gr_g_r) * GR_W'(gr_rho_r);
  end

  // G z is held for the four sums of its tap, because the next tap's G z
  // lands while they are still being formed
  always_ff @(posedge i_clk) begin
    if (gr_sel_valid_r && gr_sel_step_r == 2'd0) begin
      hold_tap_r   <= gz_tap_r;
      gz_re_hold_r <= gz_re_r;
      gz_im_hold_r <= gz_im_r;
    end
  end

  // ---------------------------------------------------------------------------
  // D = sat(rnd(G dv + g rho, 13), 21)
  // ---------------------------------------------------------------------------
  logic signed [  D_SUM_W-1:0] d_base;
  logic                        sum_valid_r;
  logic        [HIN_IDX_W-1:0] sum_unknown_r;
  logic                        sum_quad_r;
  logic signed [  D_SUM_W-1:0] sum_r;
  logic                        d_valid_r;
  logic        [HIN_IDX_W-1:0] d_unknown_r;
  logic                        d_quad_r;
  logic signed [   LANE_W-1:0] d_value_r;

  always_comb begin
    case (gr_part_step_r)
      2'd0:    d_base = D_SUM_W'(gz_re_hold_r);
      2'd1:    d_base = D_SUM_W'(gz_im_hold_r);
      2'd2:    d_base = -D_SUM_W'(gz_im_hold_r);
      default: d_base = D_SUM_W'(gz_re_hold_r);
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      sum_valid_r <= 1'b0;
      d_valid_r   <= 1'b0;
    end else begin
      sum_valid_r <= gr_part_valid_r;
      d_valid_r   <= sum_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    sum_unknown_r <= {hold_tap_r, gr_part_step_r[1]};
    sum_quad_r    <= gr_part_step_r[0];
    sum_r         <= d_base + D_SUM_W'(gr_part_r);
    d_unknown_r   <= sum_unknown_r;
    d_quad_r      <= sum_quad_r;
    d_value_r     <= round_lane(sum_r);
  end

  assign o_d_valid   = d_valid_r;
  assign o_d_unknown = d_unknown_r;
  assign o_d_quad    = d_quad_r;
  assign o_d_value   = d_value_r;
  assign o_done      = stage_r[LATENCY];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) i_valid |-> !run_r);

  a_done_after_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
      o_done |-> !d_valid_r && !sum_valid_r && !gr_part_valid_r);
`endif

endmodule
