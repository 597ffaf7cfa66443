// =============================================================================
// tdv_map_mult42.sv : solver multiplier between input registers
// =============================================================================
module tdv_map_mult42 #(
    parameter int IN_W  = 42,
    parameter int OUT_W = 2 * IN_W
) (
    input  logic                    i_clk,
    input  logic signed [ IN_W-1:0] i_a,
    input  logic signed [ IN_W-1:0] i_b,
    output logic signed [OUT_W-1:0] o_product
);

  logic signed [IN_W-1:0] a_r;
  logic signed [IN_W-1:0] b_r;

  always_ff @(posedge i_clk) begin
    a_r <= i_a;
    b_r <= i_b;
  end

  tdv_solver_mult #(
      .IN_W   (IN_W),
      .PIECE_W(IN_W / 2),
      .OUT_W  (OUT_W),
      .LATENCY(2)
  ) u_mult (
      .i_clk    (i_clk),
      .i_a      (a_r),
      .i_b      (b_r),
      .o_product(o_product)
  );

endmodule
