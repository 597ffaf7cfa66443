// =============================================================================
// tdv_solver_mult.sv : signed multiplier from registered partial products
// =============================================================================
module tdv_solver_mult #(
    parameter int IN_W    = 42,
    parameter int PIECE_W = 21,
    parameter int OUT_W   = 2 * IN_W,
    parameter int LATENCY = 2
) (
    input  logic                    i_clk,
    input  logic signed [ IN_W-1:0] i_a,
    input  logic signed [ IN_W-1:0] i_b,
    output logic signed [OUT_W-1:0] o_product
);

  localparam int PIECES = IN_W / PIECE_W;
  localparam int PART_W = 2 * (PIECE_W + 1);

  logic signed [PIECE_W:0] piece_a[PIECES];
  logic signed [PIECE_W:0] piece_b[PIECES];
  logic signed [PART_W-1:0] part_r[PIECES][PIECES];
  logic signed [OUT_W-1:0] product_nxt;
  logic signed [OUT_W-1:0] product_r;

  // ---------------------------------------------------------------------------
  // Pieces
  // ---------------------------------------------------------------------------
  // Lower pieces are unsigned and the top piece carries the sign.
  for (genvar index = 0; index < PIECES; index++) begin : g_piece
    if (index == PIECES - 1) begin : g_top
      assign piece_a[index] = $signed({i_a[IN_W-1], i_a[index*PIECE_W+:PIECE_W]});
      assign piece_b[index] = $signed({i_b[IN_W-1], i_b[index*PIECE_W+:PIECE_W]});
    end else begin : g_low
      assign piece_a[index] = $signed({1'b0, i_a[index*PIECE_W+:PIECE_W]});
      assign piece_b[index] = $signed({1'b0, i_b[index*PIECE_W+:PIECE_W]});
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    for (int row = 0; row < PIECES; row++) begin
      for (int col = 0; col < PIECES; col++) begin
        part_r[row][col] <= piece_a[row] * piece_b[col];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Sum of partials
  // ---------------------------------------------------------------------------
  always_comb begin
    product_nxt = '0;
    for (int row = 0; row < PIECES; row++) begin
      for (int col = 0; col < PIECES; col++) begin
        product_nxt = product_nxt + (OUT_W'(part_r[row][col]) <<< (PIECE_W * (row + col)));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    product_r <= product_nxt;
  end

  assign o_product = product_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (IN_W == PIECES * PIECE_W)
    else $error("tdv_solver_mult: IN_W must be a whole number of pieces");
    assert (LATENCY == 2)
    else $error("tdv_solver_mult: LATENCY is fixed at 2");
  end
`endif

endmodule
