// =============================================================================
// tdv_regs_counters.sv : wrapping event counters
// =============================================================================
module tdv_regs_counters #(
    parameter int NUM     = 7,
    parameter int COUNT_W = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM-1:0] i_event,

    output logic [COUNT_W-1:0] o_count[NUM]
);

  logic [COUNT_W-1:0] count_r  [NUM];
  logic [COUNT_W-1:0] count_nxt[NUM];

  always_comb begin
    for (int c = 0; c < NUM; c++) begin
      count_nxt[c] = count_r[c] + COUNT_W'(i_event[c]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM; c++) begin
        count_r[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM; c++) begin
        count_r[c] <= count_nxt[c];
      end
    end
  end

  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [COUNT_W-1:0] count_past_r [NUM];
  logic [    NUM-1:0] event_past_r;
  logic               past_valid_r;

  always_ff @(posedge i_clk) begin
    past_valid_r <= i_rst_n;
    event_past_r <= i_event;
    count_past_r <= count_r;
  end

  for (genvar c = 0; c < NUM; c++) begin : g_assert
    a_count_step :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        past_valid_r |-> count_r[c] == count_past_r[c] + COUNT_W'(event_past_r[c]));
  end
`endif

endmodule
