// =============================================================================
// tdv_ram_1p.sv : one-port SRAM wrapper with registered read data
// =============================================================================
module tdv_ram_1p #(
    parameter int DEPTH  = 1024,
    parameter int WIDTH  = 64,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic [ WIDTH-1:0] i_wmask,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] macro_rdata;
  logic [WIDTH-1:0] rdata_r;
  logic             rd_r;

`ifdef TDV_SRAM_MACRO
  // ---------------------------------------------------------------------------
  // IHP SG13G2 macros
  // ---------------------------------------------------------------------------
  // The test address, data and mask inputs share the functional nets. The
  // macro ignores them while A_BIST_EN is low, and a shared net needs no tie
  // cell of its own.
  if (DEPTH == 1024 && WIDTH == 64) begin : g_1024x64
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (i_en & i_wr),
        .A_REN      (i_en & ~i_wr),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_rdata),
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(i_addr),
        .A_BIST_DIN (i_wdata),
        .A_BIST_BM  (i_wmask)
    );
  end else if (DEPTH == 2048 && WIDTH == 64) begin : g_2048x64
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_en),
        .A_WEN      (i_en & i_wr),
        .A_REN      (i_en & ~i_wr),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (macro_rdata),
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR(i_addr),
        .A_BIST_DIN (i_wdata),
        .A_BIST_BM  (i_wmask)
    );
  end else begin : g_unsupported
    $error("tdv_ram_1p: no macro for this depth and width");
  end
`else
  // ---------------------------------------------------------------------------
  // Behavioural model
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] mem_rdata_r;

  always_ff @(posedge i_clk) begin
    if (i_en && i_wr) begin
      mem[i_addr] <= (mem[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
    end
    if (i_en && !i_wr) begin
      mem_rdata_r <= mem[i_addr];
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
      rd_r <= i_en & ~i_wr;
    end
  end

  // Read data only loads after a read, so a write cycle leaves it unchanged.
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
  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> (int'(i_addr) < DEPTH));
  a_no_x_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_en, i_wr}));
`endif

endmodule
