// =============================================================================
// tdv_skid_fifo.sv : output buffer behind a registered enable
// =============================================================================
module tdv_skid_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 2,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write side
    output logic             o_accept,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,

    // Stream side
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  // ---------------------------------------------------------------------------
  // Entries, head first
  // ---------------------------------------------------------------------------
  logic [  WIDTH-1:0] entry_r   [DEPTH];
  logic [  WIDTH-1:0] entry_nxt [DEPTH];
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic [COUNT_W-1:0] slot;
  logic               valid_r;
  logic               accept_r;
  logic               pop;

  assign pop  = valid_r && i_ready;
  assign slot = count_r - COUNT_W'(pop);

  always_comb begin
    for (int k = 0; k < DEPTH; k++) begin
      entry_nxt[k] = entry_r[k];
      if (pop && (k + 1 < DEPTH)) begin
        entry_nxt[k] = entry_r[k+1];
      end
      if (i_push && (slot == COUNT_W'(k))) begin
        entry_nxt[k] = i_data;
      end
    end
    count_nxt = count_r + COUNT_W'(i_push) - COUNT_W'(pop);
  end

  // The write side is granted one cycle ahead, from the count after this
  // edge, so a push never finds the buffer full whatever the reader does.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r  <= '0;
      valid_r  <= 1'b0;
      accept_r <= 1'b0;
    end else begin
      count_r  <= count_nxt;
      valid_r  <= count_nxt != '0;
      accept_r <= count_nxt < FULL;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < DEPTH; k++) begin
      entry_r[k] <= entry_nxt[k];
    end
  end

  assign o_accept = accept_r;
  assign o_valid  = valid_r;
  assign o_data   = entry_r[0];

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  if (DEPTH < 2) begin : g_depth_check
    $error("tdv_skid_fifo needs DEPTH of at least 2 for full rate");
  end

  a_push_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> accept_r);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL);
  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r == (count_r != '0));
  a_accept_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept_r |-> count_r < FULL);
  a_accept_out_of_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (count_r < FULL) |-> accept_r);
  a_hold_stalled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r && !i_ready) |=> valid_r && $stable(
      o_data
  ));
  a_full_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r && i_ready && accept_r) |=> valid_r && accept_r);
  a_reset_empty :
  assert property (@(posedge i_clk) !i_rst_n |=> !valid_r && !accept_r);
`endif

endmodule
