// =============================================================================
// tdv_gate_sram_1p.sv : one-port SRAM macro model for netlists
// =============================================================================
module tdv_gate_sram_1p #(
    parameter int DEPTH  = 2048,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_mem_en,
    input  logic              i_wr_en,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_data,
    input  logic [ WIDTH-1:0] i_mask,
    input  logic              i_bist_en,
    output logic [ WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] mem          [DEPTH];
  logic [WIDTH-1:0] data_r;
  logic [WIDTH-1:0] written;
  logic             write_known;
  logic             write_maybe;
  logic             read_known;
  logic             read_maybe;
  logic             addr_unknown;

  assign written      = (mem[i_addr] & ~i_mask) | (i_data & i_mask);
  assign write_known  = i_mem_en === 1'b1 && i_wr_en === 1'b1;
  assign write_maybe  = i_mem_en !== 1'b0 && i_wr_en !== 1'b0;
  assign read_known   = i_mem_en === 1'b1 && i_rd_en === 1'b1;
  assign read_maybe   = i_mem_en !== 1'b0 && i_rd_en !== 1'b0;
  assign addr_unknown = ^i_addr === 1'bx;
  assign o_data       = data_r;

  // ---------------------------------------------------------------------------
  // Write, read and write-through
  // ---------------------------------------------------------------------------
  // An access that may or may not happen, or goes to an unknown address, fills
  // everything it could reach with X (the masked word, or the whole array), so
  // a check from reset can never pass on contents the design did not write.
  // The datasheet gives no read data after a write alone, so it is X as well.
  always @(posedge i_clk) begin
    if (i_bist_en !== 1'b0) begin
      $display("FAIL: %m BIST enable %b, BIST mode is not modelled", i_bist_en);
      data_r <= 'x;
    end else begin
      if (write_maybe && addr_unknown) begin
        for (int word = 0; word < DEPTH; word++) begin
          mem[word] <= 'x;
        end
      end else if (write_known) begin
        mem[i_addr] <= written;
      end else if (write_maybe) begin
        mem[i_addr] <= (mem[i_addr] & ~i_mask) | ({WIDTH{1'bx}} & i_mask);
      end

      if (read_maybe && (!read_known || addr_unknown)) begin
        data_r <= 'x;
      end else if (read_known && write_known) begin
        data_r <= written;
      end else if (read_known && write_maybe) begin
        data_r <= 'x;
      end else if (read_known) begin
        data_r <= mem[i_addr];
      end else if (write_maybe) begin
        data_r <= 'x;
      end
    end
  end

endmodule
