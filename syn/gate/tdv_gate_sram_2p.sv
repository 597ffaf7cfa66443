// =============================================================================
// tdv_gate_sram_2p.sv : two-port SRAM macro model for netlists
// =============================================================================
module tdv_gate_sram_2p #(
    parameter int DEPTH  = 1024,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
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

  logic [WIDTH-1:0] mem            [DEPTH];
  logic [WIDTH-1:0] a_data_r;
  logic [WIDTH-1:0] b_data_r;
  logic [WIDTH-1:0] a_written;
  logic [WIDTH-1:0] b_written;
  logic             a_write_known;
  logic             a_write_maybe;
  logic             a_read_known;
  logic             a_read_maybe;
  logic             a_addr_unknown;
  logic             b_write_known;
  logic             b_write_maybe;
  logic             b_read_known;
  logic             b_read_maybe;
  logic             b_addr_unknown;
  logic             same_addr;

  assign a_written      = (mem[i_a_addr] & ~i_a_mask) | (i_a_data & i_a_mask);
  assign b_written      = (mem[i_b_addr] & ~i_b_mask) | (i_b_data & i_b_mask);
  assign a_write_known  = i_a_mem_en === 1'b1 && i_a_wr_en === 1'b1;
  assign a_write_maybe  = i_a_mem_en !== 1'b0 && i_a_wr_en !== 1'b0;
  assign a_read_known   = i_a_mem_en === 1'b1 && i_a_rd_en === 1'b1;
  assign a_read_maybe   = i_a_mem_en !== 1'b0 && i_a_rd_en !== 1'b0;
  assign a_addr_unknown = ^i_a_addr === 1'bx;
  assign b_write_known  = i_b_mem_en === 1'b1 && i_b_wr_en === 1'b1;
  assign b_write_maybe  = i_b_mem_en !== 1'b0 && i_b_wr_en !== 1'b0;
  assign b_read_known   = i_b_mem_en === 1'b1 && i_b_rd_en === 1'b1;
  assign b_read_maybe   = i_b_mem_en !== 1'b0 && i_b_rd_en !== 1'b0;
  assign b_addr_unknown = ^i_b_addr === 1'bx;
  assign same_addr      = a_addr_unknown || b_addr_unknown || i_a_addr == i_b_addr;
  assign o_a_data       = a_data_r;
  assign o_b_data       = b_data_r;

  // ---------------------------------------------------------------------------
  // Writes, reads and port collisions
  // ---------------------------------------------------------------------------
  // Each port follows the one-port model. The macro resolves no access of
  // one address from both ports in one cycle, so a read that meets a possible
  // write of the other port returns X, and two possible writes leave X. The
  // ports share one clock here, so port B is sampled on the clock of port A.
  always @(posedge i_clk) begin
    if (i_a_bist_en !== 1'b0 || i_b_bist_en !== 1'b0) begin
      $display("FAIL: %m BIST enable %b %b, BIST mode is not modelled", i_a_bist_en, i_b_bist_en);
      a_data_r <= 'x;
      b_data_r <= 'x;
    end else begin
      if ((a_write_maybe && a_addr_unknown) || (b_write_maybe && b_addr_unknown)) begin
        for (int word = 0; word < DEPTH; word++) begin
          mem[word] <= 'x;
        end
      end else if (a_write_maybe && b_write_maybe && same_addr) begin
        mem[i_a_addr] <= 'x;
      end else begin
        if (a_write_known) begin
          mem[i_a_addr] <= a_written;
        end else if (a_write_maybe) begin
          mem[i_a_addr] <= (mem[i_a_addr] & ~i_a_mask) | ({WIDTH{1'bx}} & i_a_mask);
        end
        if (b_write_known) begin
          mem[i_b_addr] <= b_written;
        end else if (b_write_maybe) begin
          mem[i_b_addr] <= (mem[i_b_addr] & ~i_b_mask) | ({WIDTH{1'bx}} & i_b_mask);
        end
      end

      if (a_read_maybe && (!a_read_known || a_addr_unknown)) begin
        a_data_r <= 'x;
      end else if (a_read_known && b_write_maybe && same_addr) begin
        a_data_r <= 'x;
      end else if (a_read_known && a_write_known) begin
        a_data_r <= a_written;
      end else if (a_read_known && a_write_maybe) begin
        a_data_r <= 'x;
      end else if (a_read_known) begin
        a_data_r <= mem[i_a_addr];
      end else if (a_write_maybe) begin
        a_data_r <= 'x;
      end

      if (b_read_maybe && (!b_read_known || b_addr_unknown)) begin
        b_data_r <= 'x;
      end else if (b_read_known && a_write_maybe && same_addr) begin
        b_data_r <= 'x;
      end else if (b_read_known && b_write_known) begin
        b_data_r <= b_written;
      end else if (b_read_known && b_write_maybe) begin
        b_data_r <= 'x;
      end else if (b_read_known) begin
        b_data_r <= mem[i_b_addr];
      end else if (b_write_maybe) begin
        b_data_r <= 'x;
      end
    end
  end

endmodule
