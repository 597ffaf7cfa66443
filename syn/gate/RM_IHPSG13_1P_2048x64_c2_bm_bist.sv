// =============================================================================
// RM_IHPSG13_1P_2048x64_c2_bm_bist.sv : 2048x64 one-port macro model
// =============================================================================
// Module and port names are the PDK's, so a netlist binds to this model. A_DLY
// only trims the macro's internal timing, and the BIST port must stay off.
module RM_IHPSG13_1P_2048x64_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [10:0] A_ADDR,
    input  [63:0] A_DIN,
    input         A_DLY,
    output [63:0] A_DOUT,
    input  [63:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [10:0] A_BIST_ADDR,
    input  [63:0] A_BIST_DIN,
    input  [63:0] A_BIST_BM
);

  tdv_gate_sram_1p #(
      .DEPTH(2048),
      .WIDTH(64)
  ) u_model (
      .i_clk    (A_CLK),
      .i_mem_en (A_MEN),
      .i_wr_en  (A_WEN),
      .i_rd_en  (A_REN),
      .i_addr   (A_ADDR),
      .i_data   (A_DIN),
      .i_mask   (A_BM),
      .i_bist_en(A_BIST_EN),
      .o_data   (A_DOUT)
  );

endmodule
