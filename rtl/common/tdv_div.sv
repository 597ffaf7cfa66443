// =============================================================================
// tdv_div.sv : pipelined restoring divider, one bit per stage
// =============================================================================
module tdv_div #(
    parameter int DIVIDEND_W = 31,
    parameter int DIVISOR_W  = 16,
    parameter int QUOTIENT_W = 15,
    parameter int LATENCY    = QUOTIENT_W
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_enable,
    // A valid pair needs a non-zero divisor and a quotient below 2^QUOTIENT_W
    input  logic                  i_valid,
    input  logic [DIVIDEND_W-1:0] i_dividend,
    input  logic [ DIVISOR_W-1:0] i_divisor,
    output logic                  o_valid,
    output logic [QUOTIENT_W-1:0] o_quotient
);

  localparam int REM_W = DIVISOR_W;
  localparam int HIGH_W = DIVIDEND_W - QUOTIENT_W;
  localparam int COMPARE_W = (DIVIDEND_W > DIVISOR_W) ? DIVIDEND_W : DIVISOR_W;

  logic                  valid_r   [QUOTIENT_W+1];
  logic [     REM_W-1:0] rem_r     [QUOTIENT_W+1];
  logic [QUOTIENT_W-1:0] low_r     [QUOTIENT_W+1];
  logic [ DIVISOR_W-1:0] divisor_r [QUOTIENT_W+1];
  logic [QUOTIENT_W-1:0] quotient_r[QUOTIENT_W+1];

  // ---------------------------------------------------------------------------
  // Stage 0 operands
  // ---------------------------------------------------------------------------
  // The part of the dividend above the quotient bits is below the divisor for
  // a valid pair, so it is the first partial remainder.
  if (HIGH_W > 0) begin : g_high
    assign rem_r[0] = REM_W'(i_dividend[DIVIDEND_W-1:QUOTIENT_W]);
  end else begin : g_no_high
    assign rem_r[0] = '0;
  end

  assign valid_r[0]    = i_valid;
  assign low_r[0]      = i_dividend[QUOTIENT_W-1:0];
  assign divisor_r[0]  = i_divisor;
  assign quotient_r[0] = '0;

  // ---------------------------------------------------------------------------
  // Digit recurrence, MSB first
  // ---------------------------------------------------------------------------
  for (genvar stage = 0; stage < QUOTIENT_W; stage++) begin : g_stage
    logic [       REM_W:0] shifted;
    logic [     REM_W-1:0] trial;
    logic                  take;
    logic [     REM_W-1:0] rem_nxt;
    logic [QUOTIENT_W-1:0] low_nxt;
    logic [QUOTIENT_W-1:0] quotient_nxt;

    always_comb begin
      shifted      = {rem_r[stage], low_r[stage][QUOTIENT_W-1]};
      trial        = shifted[REM_W-1:0] - divisor_r[stage];
      take         = shifted >= {1'b0, divisor_r[stage]};
      rem_nxt      = take ? trial : shifted[REM_W-1:0];
      low_nxt      = low_r[stage] << 1;
      quotient_nxt = {quotient_r[stage][QUOTIENT_W-2:0], take};
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[stage+1]    <= 1'b0;
        rem_r[stage+1]      <= '0;
        low_r[stage+1]      <= '0;
        divisor_r[stage+1]  <= '0;
        quotient_r[stage+1] <= '0;
      end else if (i_enable) begin
        valid_r[stage+1]    <= valid_r[stage];
        rem_r[stage+1]      <= rem_nxt;
        low_r[stage+1]      <= low_nxt;
        divisor_r[stage+1]  <= divisor_r[stage];
        quotient_r[stage+1] <= quotient_nxt;
      end
    end
  end

  assign o_valid    = valid_r[QUOTIENT_W];
  assign o_quotient = quotient_r[QUOTIENT_W];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (QUOTIENT_W >= 2 && DIVIDEND_W >= QUOTIENT_W)
    else $error("tdv_div: QUOTIENT_W must be at least 2 and at most DIVIDEND_W");
    assert (LATENCY == QUOTIENT_W)
    else $error("tdv_div: LATENCY is fixed at QUOTIENT_W");
  end

  logic [COMPARE_W-1:0] high_part;
  logic [COMPARE_W-1:0] divisor_wide;

  always_comb begin
    high_part                   = '0;
    high_part[DIVIDEND_W-1:0]   = i_dividend >> QUOTIENT_W;
    divisor_wide                = '0;
    divisor_wide[DIVISOR_W-1:0] = i_divisor;
  end

  a_operands_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enable && i_valid |-> i_divisor != '0 && high_part < divisor_wide);

  a_remainder_below_divisor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> rem_r[QUOTIENT_W] < divisor_r[QUOTIENT_W]);
`endif

endmodule
