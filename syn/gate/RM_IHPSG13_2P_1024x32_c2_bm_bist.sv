// =============================================================================
// RM_IHPSG13_2P_1024x32_c2_bm_bist.sv : 1024x32 two-port macro model
// =============================================================================
// Module and port names are the PDK's, so a netlist binds to this model. DLY
// only trims the macro's internal timing, and the BIST ports must stay off.
// Both port clocks must be the one design clock.
module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    input         A_CLK,
    input         A_MEN,
    input         A_WEN,
    input         A_REN,
    input  [ 9:0] A_ADDR,
    input  [31:0] A_DIN,
    input         A_DLY,
    output [31:0] A_DOUT,
    input  [31:0] A_BM,
    input         A_BIST_CLK,
    input         A_BIST_EN,
    input         A_BIST_MEN,
    input         A_BIST_WEN,
    input         A_BIST_REN,
    input  [ 9:0] A_BIST_ADDR,
    input  [31:0] A_BIST_DIN,
    input  [31:0] A_BIST_BM,
    input         B_CLK,
    input         B_MEN,
    input         B_WEN,
    input         B_REN,
    input  [ 9:0] B_ADDR,
    input  [31:0] B_DIN,
    input         B_DLY,
    output [31:0] B_DOUT,
    input  [31:0] B_BM,
    input         B_BIST_CLK,
    input         B_BIST_EN,
    input         B_BIST_MEN,
    input         B_BIST_WEN,
    input         B_BIST_REN,
    input  [ 9:0] B_BIST_ADDR,
    input  [31:0] B_BIST_DIN,
    input  [31:0] B_BIST_BM
);

  tdv_gate_sram_2p #(
      .DEPTH(1024),
      .WIDTH(32)
  ) u_model (
      .i_clk      (A_CLK),
      .i_a_mem_en (A_MEN),
      .i_a_wr_en  (A_WEN),
      .i_a_rd_en  (A_REN),
      .i_a_addr   (A_ADDR),
      .i_a_data   (A_DIN),
      .i_a_mask   (A_BM),
      .i_a_bist_en(A_BIST_EN),
      .o_a_data   (A_DOUT),
      .i_b_mem_en (B_MEN),
      .i_b_wr_en  (B_WEN),
      .i_b_rd_en  (B_REN),
      .i_b_addr   (B_ADDR),
      .i_b_data   (B_DIN),
      .i_b_mask   (B_BM),
      .i_b_bist_en(B_BIST_EN),
      .o_b_data   (B_DOUT)
  );

  // ---------------------------------------------------------------------------
  // One clock
  // ---------------------------------------------------------------------------
  always @(posedge A_CLK) begin
    if (B_CLK !== 1'b1) begin
      $display("FAIL: %m port clocks differ, A rises with B at %b", B_CLK);
    end
  end

endmodule
