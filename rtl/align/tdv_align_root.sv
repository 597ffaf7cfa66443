// =============================================================================
// tdv_align_root.sv : integer square root, one bit per cycle
// =============================================================================
module tdv_align_root #(
    parameter int VALUE_W = 62,
    parameter int ROOT_W  = VALUE_W / 2,
    parameter int COUNT_W = $clog2(ROOT_W + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_clear,
    input  logic               i_start,
    input  logic [VALUE_W-1:0] i_value,
    output logic               o_done,
    output logic [ ROOT_W-1:0] o_root
);

  localparam int REM_W = ROOT_W + 2;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] count_r;
  logic               busy_r;
  logic               done_r;
  logic               last_digit;

  assign last_digit = busy_r && (count_r == COUNT_W'(ROOT_W - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      busy_r  <= 1'b0;
      count_r <= '0;
      done_r  <= 1'b0;
    end else begin
      done_r <= last_digit;
      if (i_start) begin
        busy_r  <= 1'b1;
        count_r <= '0;
      end else if (busy_r) begin
        count_r <= count_r + COUNT_W'(1);
        if (last_digit) begin
          busy_r <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Digit recurrence, MSB first
  // ---------------------------------------------------------------------------
  // With j root digits taken the remainder is below 2^(j + 1), so ROOT_W bits
  // hold it for every digit but the last, whose remainder is not used.
  logic [VALUE_W-1:0] value_r;
  logic [ ROOT_W-1:0] rem_r;
  logic [ ROOT_W-1:0] root_r;
  logic [  REM_W-1:0] rem_shift;
  logic [  REM_W-1:0] trial;
  logic               take;

  always_comb begin
    rem_shift = {rem_r, value_r[VALUE_W-1-:2]};
    trial     = {root_r, 2'b01};
    take      = rem_shift >= trial;
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      value_r <= i_value;
      rem_r   <= '0;
      root_r  <= '0;
    end else if (busy_r) begin
      value_r <= value_r << 2;
      rem_r   <= ROOT_W'(take ? rem_shift - trial : rem_shift);
      root_r  <= {root_r[ROOT_W-2:0], take};
    end
  end

  assign o_done = done_r;
  assign o_root = root_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_root_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !busy_r && !i_start |=> $stable(o_root));
  initial begin
    assert (VALUE_W == 2 * ROOT_W)
    else $error("tdv_align_root: VALUE_W must be twice ROOT_W");
  end
`endif

endmodule
