// =============================================================================
// tdv_align_fifo.sv : replay output FIFO in flops
// =============================================================================
module tdv_align_fifo #(
    parameter int WIDTH = 104,
    parameter int DEPTH = 16,
    parameter int PTR_W = $clog2(DEPTH)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_clear,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic [  PTR_W:0] o_count
);

  logic [WIDTH-1:0] entry_r     [DEPTH];
  logic [PTR_W-1:0] write_r;
  logic [PTR_W-1:0] read_r;
  logic [PTR_W-1:0] read_next_r;
  logic [  PTR_W:0] count_r;
  logic             pop;

  assign pop = o_valid && i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      write_r     <= '0;
      read_r      <= '0;
      read_next_r <= PTR_W'(1);
      count_r     <= '0;
    end else begin
      if (i_push) begin
        write_r <= write_r + 1'b1;
      end
      if (pop) begin
        read_r      <= read_next_r;
        read_next_r <= read_next_r + 1'b1;
      end
      count_r <= count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      entry_r[write_r] <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Head register
  // ---------------------------------------------------------------------------
  // The head entry is kept in a register of its own, so the output ports see
  // no read mux. Both candidates for the next head are formed without the
  // ready input, which only selects between them.
  logic [WIDTH-1:0] head_r;
  logic [WIDTH-1:0] head_keep;
  logic [WIDTH-1:0] head_advance;

  assign head_keep    = (count_r == '0) ? i_data : head_r;
  assign head_advance = (count_r > (PTR_W + 1)'(1)) ? entry_r[read_next_r] : i_data;

  always_ff @(posedge i_clk) begin
    head_r <= pop ? head_advance : head_keep;
  end

  assign o_valid = count_r != '0;
  assign o_data  = head_r;
  assign o_count = count_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      i_push |-> count_r < (PTR_W + 1)'(DEPTH) || pop);
  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= (PTR_W + 1)'(DEPTH));
  a_head_is_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear) o_valid |-> head_r == entry_r[
      read_r
  ]);
  a_read_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_next_r == read_r + 1'b1);
`endif

endmodule
