// =============================================================================
// tdv_align_mul.sv : two registered multipliers shared by fit and gain
// =============================================================================
module tdv_align_mul
  import tdv_align_pkg::*;
(
    input  logic          i_clk,
    input  mul_ops_t      i_ops,
    output mul_products_t o_products
);

  // ---------------------------------------------------------------------------
  // Operand and product registers
  // ---------------------------------------------------------------------------
  mul_ops_t      ops_r;
  mul_products_t products_r;

  always_ff @(posedge i_clk) begin
    ops_r         <= i_ops;
    products_r.p0 <= SHARED_PROD_W'(ops_r.a0) * SHARED_PROD_W'(ops_r.b0);
    products_r.p1 <= SHARED_PROD_W'(ops_r.a1) * SHARED_PROD_W'(ops_r.b1);
  end

  assign o_products = products_r;

endmodule
