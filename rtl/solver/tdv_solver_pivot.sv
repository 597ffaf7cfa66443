// =============================================================================
// tdv_solver_pivot.sv : pivot ratio check against the threshold
// =============================================================================
module tdv_solver_pivot
  import tdv_adapt_pkg::*;
  import tdv_solver_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_take,
    input  logic                      i_first,
    input  logic        [ NORM_W-1:0] i_norm,
    input  exp_t                      i_norm_exp,
    input  logic signed [SCALE_W-1:0] i_scale,
    input  logic                      i_check,
    input  logic        [PIVOT_W-1:0] i_pivot_min,
    output logic                      o_reject
);

  // ---------------------------------------------------------------------------
  // Smallest and largest pivot
  // ---------------------------------------------------------------------------
  // L_jj^2 of the unscaled system is the pivot times 2^(2 e_j). Reject when
  // min * 2^32 < PIVOT_MIN * max, so a ratio exactly at the threshold passes.
  logic [NORM_W-1:0] min_norm_r;
  exp_t              min_exp_r;
  logic [NORM_W-1:0] max_norm_r;
  exp_t              max_exp_r;

  always_ff @(posedge i_clk) begin
    exp_t true_exp;
    true_exp = i_norm_exp + (exp_t'(i_scale) <<< 1);
    if (i_take) begin
      if (i_first || true_exp < min_exp_r || (true_exp == min_exp_r && i_norm < min_norm_r)) begin
        min_exp_r  <= true_exp;
        min_norm_r <= i_norm;
      end
      if (i_first || true_exp > max_exp_r || (true_exp == max_exp_r && i_norm > max_norm_r)) begin
        max_exp_r  <= true_exp;
        max_norm_r <= i_norm;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // PIVOT_MIN times the largest pivot, by shift and add over the check wait
  // ---------------------------------------------------------------------------
  logic        [MULT_OUT_W-1:0] ratio_mcand_r;
  logic        [   PIVOT_W-1:0] ratio_mplier_r;
  logic        [MULT_OUT_W-1:0] ratio_product_r;
  logic signed [MULT_OUT_W-1:0] ratio_lhs_r;
  logic signed [MULT_OUT_W-1:0] ratio_rhs;
  logic signed [MULT_OUT_W-1:0] ratio_lhs;
  exp_t                         ratio_shift;

  always_ff @(posedge i_clk) begin
    if (i_check) begin
      ratio_mcand_r   <= MULT_OUT_W'(max_norm_r);
      ratio_mplier_r  <= i_pivot_min;
      ratio_product_r <= '0;
    end else begin
      ratio_mcand_r  <= ratio_mcand_r << 1;
      ratio_mplier_r <= ratio_mplier_r >> 1;
      if (ratio_mplier_r[0]) ratio_product_r <= ratio_product_r + ratio_mcand_r;
    end
  end

  assign ratio_rhs = $signed(ratio_product_r);

  // ---------------------------------------------------------------------------
  // Smallest pivot aligned to the product
  // ---------------------------------------------------------------------------
  always_comb begin
    ratio_shift = min_exp_r - max_exp_r + exp_t'(PIVOT_W);
    if (ratio_shift >= 0) begin
      ratio_lhs = $signed(MULT_OUT_W'(min_norm_r) << ratio_shift);
    end else if (ratio_shift < -exp_t'(NORM_W)) begin
      ratio_lhs = '0;
    end else begin
      ratio_lhs = $signed(MULT_OUT_W'(min_norm_r) >> (-ratio_shift));
    end
  end

  always_ff @(posedge i_clk) begin
    ratio_lhs_r <= ratio_lhs;
  end

  assign o_reject = (ratio_lhs_r < ratio_rhs);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // Pivots are taken during the factor and judged only after it.
  a_take_before_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> !i_check);
`endif

endmodule
