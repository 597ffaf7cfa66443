// =============================================================================
// tdv_power.sv : registered power of a complex sample
// =============================================================================
module tdv_power #(
    parameter  int IN_W    = 16,
    localparam int POWER_W = 2 * IN_W
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_enable,
    input  logic signed [   IN_W-1:0] i_i,
    input  logic signed [   IN_W-1:0] i_q,
    output logic        [POWER_W-1:0] o_power
);

  // ---------------------------------------------------------------------------
  // Squares, then their sum
  // ---------------------------------------------------------------------------
  logic signed [POWER_W-1:0] square_i_r;
  logic signed [POWER_W-1:0] square_q_r;
  logic        [POWER_W-1:0] power_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      square_i_r <= '0;
      square_q_r <= '0;
      power_r    <= '0;
    end else if (i_enable) begin
      square_i_r <= POWER_W'(i_i) * POWER_W'(i_i);
      square_q_r <= POWER_W'(i_q) * POWER_W'(i_q);
      power_r    <= $unsigned(square_i_r) + $unsigned(square_q_r);
    end
  end

  assign o_power = power_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> $stable(power_r));
`endif

endmodule
