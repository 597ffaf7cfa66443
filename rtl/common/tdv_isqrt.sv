// =============================================================================
// tdv_isqrt.sv : pipelined integer square root, one bit per stage
// =============================================================================
module tdv_isqrt #(
    parameter int VALUE_W = 36,
    parameter int ROOT_W  = VALUE_W / 2,
    parameter int LATENCY = ROOT_W
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_enable,
    input  logic [VALUE_W-1:0] i_value,
    output logic [ ROOT_W-1:0] o_root
);

  localparam int REM_W = ROOT_W + 2;

  logic [VALUE_W-1:0] value_r[ROOT_W+1];
  logic [  REM_W-1:0] rem_r  [ROOT_W+1];
  logic [ ROOT_W-1:0] root_r [ROOT_W+1];

  assign value_r[0] = i_value;
  assign rem_r[0]   = '0;
  assign root_r[0]  = '0;

  // ---------------------------------------------------------------------------
  // Digit recurrence, MSB first
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < ROOT_W; stage++) begin : g_stage
    logic [  REM_W-1:0] rem_shift;
    logic [  REM_W-1:0] trial;
    logic               take;
    logic [  REM_W-1:0] rem_nxt;
    logic [ ROOT_W-1:0] root_nxt;
    logic [VALUE_W-1:0] value_nxt;

    always_comb begin
      rem_shift = {rem_r[stage][REM_W-3:0], value_r[stage][VALUE_W-1-:2]};
      trial     = {root_r[stage], 2'b01};
      take      = rem_shift >= trial;
      rem_nxt   = take ? rem_shift - trial : rem_shift;
      root_nxt  = {root_r[stage][ROOT_W-2:0], take};
      value_nxt = value_r[stage] << 2;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rem_r[stage+1]   <= '0;
        root_r[stage+1]  <= '0;
        value_r[stage+1] <= '0;
      end else if (i_enable) begin
        rem_r[stage+1]   <= rem_nxt;
        root_r[stage+1]  <= root_nxt;
        value_r[stage+1] <= value_nxt;
      end
    end
  end

  assign o_root = root_r[ROOT_W];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (VALUE_W == 2 * ROOT_W)
    else $error("tdv_isqrt: VALUE_W must be twice ROOT_W");
    assert (LATENCY == ROOT_W)
    else $error("tdv_isqrt: LATENCY is fixed at ROOT_W");
  end
`endif

endmodule
