// =============================================================================
// tdv_gate_sram_2p.sv : two-port SRAM macro model for netlists
// =============================================================================
module tdv_gate_sram_2p #(
    parameter int DEPTH  = 1024,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_a_clk,
    input  logic              i_a_mem_en,
    input  logic              i_a_wr_en,
    input  logic              i_a_rd_en,
    input  logic [ADDR_W-1:0] i_a_addr,
    input  logic [ WIDTH-1:0] i_a_data,
    input  logic [ WIDTH-1:0] i_a_mask,
    input  logic              i_a_bist_en,
    output logic [ WIDTH-1:0] o_a_data,
    input  logic              i_b_mem_en,
    input  logic              i_b_wr_en,
    input  logic              i_b_rd_en,
    input  logic [ADDR_W-1:0] i_b_addr,
    input  logic [ WIDTH-1:0] i_b_data,
    input  logic [ WIDTH-1:0] i_b_mask,
    input  logic              i_b_bist_en,
    output logic [ WIDTH-1:0] o_b_data
);

  logic [WIDTH-1:0] mem          [DEPTH];
  logic [WIDTH-1:0] a_data_r;
  logic [WIDTH-1:0] b_data_r;
  logic             a_write_known;
  logic             a_write_maybe;
  logic             a_read_known;
  logic             a_read_maybe;
  logic             b_write_known;
  logic             b_write_maybe;
  logic             b_read_known;
  logic             b_read_maybe;
  logic             a_addr_unknown;
  logic             b_addr_unknown;
  logic             same_addr;

  assign a_write_known  = i_a_mem_en === 1'b1 && i_a_wr_en === 1'b1;
  assign a_write_maybe  = i_a_mem_en !== 1'b0 && i_a_wr_en !== 1'b0;
  assign a_read_known   = i_a_mem_en === 1'b1 && i_a_rd_en === 1'b1;
  assign a_read_maybe   = i_a_mem_en !== 1'b0 && i_a_rd_en !== 1'b0;
  assign b_write_known  = i_b_mem_en === 1'b1 && i_b_wr_en === 1'b1;
  assign b_write_maybe  = i_b_mem_en !== 1'b0 && i_b_wr_en !== 1'b0;
  assign b_read_known   = i_b_mem_en === 1'b1 && i_b_rd_en === 1'b1;
  assign b_read_maybe   = i_b_mem_en !== 1'b0 && i_b_rd_en !== 1'b0;
  assign a_addr_unknown = ^i_a_addr === 1'bx;
  assign b_addr_unknown = ^i_b_addr === 1'bx;
  assign same_addr      = i_a_addr === i_b_addr;
  assign o_a_data       = a_data_r;
  assign o_b_data       = b_data_r;

  // ---------------------------------------------------------------------------
  // Port collisions
  // ---------------------------------------------------------------------------
  // The macro has no conflict handling, so an access of one address from both
  // ports with a write among them is a design error, reported and not modelled.
  always @(posedge i_a_clk) begin
    if (i_a_bist_en !== 1'b0 || i_b_bist_en !== 1'b0) begin
      $display("FAIL: %m BIST enable %b %b, BIST mode is not modelled", i_a_bist_en,
               i_b_bist_en);
    end
    if (a_read_known && b_write_known && same_addr) begin
      $display("FAIL: %m port A reads and port B writes address %0d in one cycle", i_a_addr);
    end
    if (b_read_known && a_write_known && same_addr) begin
      $display("FAIL: %m port B reads and port A writes address %0d in one cycle", i_b_addr);
    end
    if (a_write_known && b_write_known && same_addr) begin
      $display("FAIL: %m both ports write address %0d in one cycle", i_a_addr);
    end
  end

  // ---------------------------------------------------------------------------
  // Writes
  // ---------------------------------------------------------------------------
  // Both ports run on the A clock, because the block drives both clock pins
  // from its one clock and the array takes writes from one process. An access that may or may not happen, or goes to an unknown address,
  // fills everything it could reach with X, as in the one-port model.
  always @(posedge i_a_clk) begin
    if (a_write_maybe && a_addr_unknown) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
    end else if (a_write_known) begin
      mem[i_a_addr] <= (mem[i_a_addr] & ~i_a_mask) | (i_a_data & i_a_mask);
    end else if (a_write_maybe) begin
      mem[i_a_addr] <= (mem[i_a_addr] & ~i_a_mask) | ({WIDTH{1'bx}} & i_a_mask);
    end

    if (b_write_maybe && b_addr_unknown) begin
      for (int word = 0; word < DEPTH; word++) begin
        mem[word] <= 'x;
      end
    end else if (b_write_known) begin
      mem[i_b_addr] <= (mem[i_b_addr] & ~i_b_mask) | (i_b_data & i_b_mask);
    end else if (b_write_maybe) begin
      mem[i_b_addr] <= (mem[i_b_addr] & ~i_b_mask) | ({WIDTH{1'bx}} & i_b_mask);
    end
  end

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  // A read on the port that also writes returns X, because the datasheet
  // gives no write-through.
  always @(posedge i_a_clk) begin
    if (a_read_maybe && (!a_read_known || a_addr_unknown || a_write_maybe)) begin
      a_data_r <= 'x;
    end else if (a_read_known) begin
      a_data_r <= mem[i_a_addr];
    end else if (a_write_maybe) begin
      a_data_r <= 'x;
    end

    if (b_read_maybe && (!b_read_known || b_addr_unknown || b_write_maybe)) begin
      b_data_r <= 'x;
    end else if (b_read_known) begin
      b_data_r <= mem[i_b_addr];
    end else if (b_write_maybe) begin
      b_data_r <= 'x;
    end
  end

endmodule
