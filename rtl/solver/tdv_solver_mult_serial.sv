// =============================================================================
// tdv_solver_mult_serial.sv : signed multiplier taking one operand by pieces
// =============================================================================
module tdv_solver_mult_serial #(
    parameter int IN_W    = 42,
    parameter int PIECE_W = 21,
    parameter int OUT_W   = 2 * IN_W,
    parameter int LATENCY = 5
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  logic signed [ IN_W-1:0] i_a,
    input  logic signed [ IN_W-1:0] i_b,
    output logic                    o_valid,
    output logic signed [OUT_W-1:0] o_product
);

  localparam int PIECES = IN_W / PIECE_W;
  localparam int PASS_W = $clog2(PIECES + 1);
  localparam int PART_W = 2 * (PIECE_W + 1);
  localparam int ROW_W = IN_W + PIECE_W + 1;

  typedef logic [PASS_W-1:0] pass_t;

  // ---------------------------------------------------------------------------
  // Operands, one piece of b per pass
  // ---------------------------------------------------------------------------
  // Lower pieces are unsigned and the top piece carries the sign, in both
  // operands.
  logic signed [IN_W-1:0] a_r;
  logic signed [IN_W-1:0] b_r;
  logic                   pass_valid_r;
  pass_t                  pass_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_valid_r <= 1'b0;
      pass_r       <= '0;
    end else if (i_start) begin
      pass_valid_r <= 1'b1;
      pass_r       <= '0;
    end else if (pass_valid_r) begin
      pass_valid_r <= (pass_r != pass_t'(PIECES - 1));
      pass_r       <= pass_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      a_r <= i_a;
      b_r <= i_b;
    end
  end

  logic signed [PIECE_W:0] piece_a [PIECES];
  logic signed [PIECE_W:0] piece_b;

  for (genvar index = 0; index < PIECES; index++) begin : g_piece
    if (index == PIECES - 1) begin : g_top
      assign piece_a[index] = $signed({a_r[IN_W-1], a_r[index*PIECE_W+:PIECE_W]});
    end else begin : g_low
      assign piece_a[index] = $signed({1'b0, a_r[index*PIECE_W+:PIECE_W]});
    end
  end

  always_comb begin
    piece_b = $signed({1'b0, b_r[PIECE_W-1:0]});
    for (int index = 0; index < PIECES; index++) begin
      if (pass_r == pass_t'(index)) begin
        if (index == PIECES - 1) piece_b = $signed({b_r[IN_W-1], b_r[index*PIECE_W+:PIECE_W]});
        else piece_b = $signed({1'b0, b_r[index*PIECE_W+:PIECE_W]});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partial products of one pass
  // ---------------------------------------------------------------------------
  logic signed [PART_W-1:0] part_r       [PIECES];
  logic                     part_valid_r;
  pass_t                    part_pass_r;

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < PIECES; index++) begin
      part_r[index] <= piece_a[index] * piece_b;
    end
    part_pass_r <= pass_r;
  end

  // ---------------------------------------------------------------------------
  // Row sum, a times one piece of b
  // ---------------------------------------------------------------------------
  logic signed [ROW_W-1:0] row_nxt;
  logic signed [ROW_W-1:0] row_r;
  logic                    row_valid_r;
  pass_t                   row_pass_r;

  always_comb begin
    row_nxt = '0;
    for (int index = 0; index < PIECES; index++) begin
      row_nxt = row_nxt + (ROW_W'(part_r[index]) <<< (PIECE_W * index));
    end
  end

  always_ff @(posedge i_clk) begin
    row_r      <= row_nxt;
    row_pass_r <= part_pass_r;
  end

  // ---------------------------------------------------------------------------
  // Rows into the product
  // ---------------------------------------------------------------------------
  logic signed [OUT_W-1:0] product_r;
  logic signed [OUT_W-1:0] row_shifted;
  logic                    product_valid_r;

  always_comb begin
    row_shifted = OUT_W'(row_r);
    for (int index = 1; index < PIECES; index++) begin
      if (row_pass_r == pass_t'(index)) row_shifted = OUT_W'(row_r) <<< (PIECE_W * index);
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_valid_r) begin
      product_r <= (row_pass_r == '0) ? row_shifted : product_r + row_shifted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      part_valid_r    <= 1'b0;
      row_valid_r     <= 1'b0;
      product_valid_r <= 1'b0;
    end else begin
      part_valid_r    <= pass_valid_r;
      row_valid_r     <= part_valid_r;
      product_valid_r <= row_valid_r && (row_pass_r == pass_t'(PIECES - 1));
    end
  end

  assign o_valid   = product_valid_r;
  assign o_product = product_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (IN_W == PIECES * PIECE_W)
    else $error("tdv_solver_mult_serial: IN_W must be a whole number of pieces");
    assert (LATENCY == PIECES + 3)
    else $error("tdv_solver_mult_serial: LATENCY must be the pass count plus three");
  end

  // A start while passes remain would drop the product in progress.
  a_start_after_passes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> !pass_valid_r || (pass_r == pass_t'(PIECES - 1)));
  a_no_x_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_start));
`endif

endmodule
