// =============================================================================
// tdv_ram_2p.sv : two-port SRAM wrapper, one read and one write port
// =============================================================================
module tdv_ram_2p #(
    parameter int DEPTH  = 1024,
    parameter int WIDTH  = 96,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wdata
);

  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] rdata_r;
  logic             rd_r;

`ifdef TDV_SRAM_MACRO
  // ---------------------------------------------------------------------------
  // IHP SG13G2 macros
  // ---------------------------------------------------------------------------
  // Port A reads and port B writes, each macro one 32-bit slice of the word.
  // A store of 256 words or fewer takes the 256-word macro, its address
  // zero-extended. The test inputs of each port share the nets of its
  // functional inputs, which the macro ignores while the test enable is low.
  localparam int MACRO_W = 32;
  localparam int MACROS = WIDTH / MACRO_W;

  if (DEPTH == 1024 && WIDTH == MACROS * MACRO_W) begin : g_1024x32
    for (genvar m = 0; m < MACROS; m++) begin : g_slice
      // Port B only writes, so its read data is left open
      /* verilator lint_off PINCONNECTEMPTY */
      RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (i_clk),
          .A_MEN      (i_rd_en),
          .A_WEN      (1'b0),
          .A_REN      (i_rd_en),
          .A_ADDR     (i_rd_addr),
          .A_DIN      ('0),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rdata[m*MACRO_W+:MACRO_W]),
          .A_BM       ('0),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(i_rd_addr),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (i_clk),
          .B_MEN      (i_wr_en),
          .B_WEN      (i_wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (i_wr_addr),
          .B_DIN      (i_wdata[m*MACRO_W+:MACRO_W]),
          .B_DLY      (1'b1),
          .B_DOUT     (),
          .B_BM       ('1),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR(i_wr_addr),
          .B_BIST_DIN (i_wdata[m*MACRO_W+:MACRO_W]),
          .B_BIST_BM  ('1)
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end else if (DEPTH <= 256 && WIDTH == MACROS * MACRO_W) begin : g_256x32
    localparam int MACRO_ADDR_W = 8;

    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [MACRO_ADDR_W-1:0] macro_wr_addr;

    always_comb begin
      macro_rd_addr             = '0;
      macro_wr_addr             = '0;
      macro_rd_addr[ADDR_W-1:0] = i_rd_addr;
      macro_wr_addr[ADDR_W-1:0] = i_wr_addr;
    end

    for (genvar m = 0; m < MACROS; m++) begin : g_slice
      /* verilator lint_off PINCONNECTEMPTY */
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (i_clk),
          .A_MEN      (i_rd_en),
          .A_WEN      (1'b0),
          .A_REN      (i_rd_en),
          .A_ADDR     (macro_rd_addr),
          .A_DIN      ('0),
          .A_DLY      (1'b1),
          .A_DOUT     (macro_rdata[m*MACRO_W+:MACRO_W]),
          .A_BM       ('0),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR(macro_rd_addr),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (i_clk),
          .B_MEN      (i_wr_en),
          .B_WEN      (i_wr_en),
          .B_REN      (1'b0),
          .B_ADDR     (macro_wr_addr),
          .B_DIN      (i_wdata[m*MACRO_W+:MACRO_W]),
          .B_DLY      (1'b1),
          .B_DOUT     (),
          .B_BM       ('1),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR(macro_wr_addr),
          .B_BIST_DIN (i_wdata[m*MACRO_W+:MACRO_W]),
          .B_BIST_BM  ('1)
      );
      /* verilator lint_on PINCONNECTEMPTY */
    end
  end else begin : g_unsupported
    $error("tdv_ram_2p: no macro for this depth and width");
  end
`else
  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] mem_rdata_r;

`ifndef SYNTHESIS
  // Random contents at power-up, as in the macro. Verilator's random reset
  // gives every word of an array the same value, so the words are filled
  // here, from the simulation seed.
  initial begin
    for (int word = 0; word < DEPTH; word++) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        mem[word][bit_index+:32] = $urandom;
      end
    end
  end
`endif

  // A plain always block, because the array is also filled at power-up
  always @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wdata;
    end
    if (i_rd_en) begin
      mem_rdata_r <= mem[i_rd_addr];
    end
  end

  assign macro_rdata = mem_rdata_r;
`endif

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_r <= 1'b0;
    end else begin
      rd_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_r) begin
      rdata_r <= macro_rdata;
    end
  end

  assign o_rdata = rdata_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The macro does not resolve a read and a write of one address in one
  // cycle, so the user must forward instead.
  a_no_read_write_collision :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_en && i_wr_en |-> i_rd_addr != i_wr_addr);
  a_rd_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> (int'(i_rd_addr) < DEPTH));
  a_wr_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> (int'(i_wr_addr) < DEPTH));
  a_no_x_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_rd_en, i_wr_en}));
`endif

endmodule
