// =============================================================================
// tdv_map_mult16.sv : registered 16x16 signed multiplier
// =============================================================================
module tdv_map_mult16 #(
    parameter int IN_W  = 16,
    parameter int OUT_W = 2 * IN_W
) (
    input  logic                    i_clk,
    input  logic signed [ IN_W-1:0] i_a,
    input  logic signed [ IN_W-1:0] i_b,
    output logic signed [OUT_W-1:0] o_product
);

  logic signed [ IN_W-1:0] a_r;
  logic signed [ IN_W-1:0] b_r;
  logic signed [OUT_W-1:0] product_r;

  always_ff @(posedge i_clk) begin
    a_r       <= i_a;
    b_r       <= i_b;
    product_r <= a_r * b_r;
  end

  assign o_product = product_r;

endmodule
