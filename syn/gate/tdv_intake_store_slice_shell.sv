// =============================================================================
// tdv_intake_store_slice_shell.sv : store slice netlist behind the RTL ports
// =============================================================================
module tdv_intake_store_slice
  import tdv_pkg::*;
#(
    localparam int SLICE_W = MACRO_W
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic [NUM_BUFFERS-1:0] i_fill_role_nxt,
    input  logic [NUM_BUFFERS-1:0] i_tr_role_nxt,
    input  logic [NUM_BUFFERS-1:0] i_drain_role_nxt,
    input  logic                   i_wr_en,
    input  logic [  BUF_IDX_W-1:0] i_wr_buf,
    input  logic [ ROW_ADDR_W-1:0] i_wr_row,
    input  logic [  ROW_BANKS-1:0] i_wr_banks,
    input  logic [    SLICE_W-1:0] i_wr_data,
    input  logic                   i_drain_rd_en,
    input  logic [WORD_ADDR_W-1:0] i_drain_rd_addr,
    output logic [    SLICE_W-1:0] o_drain_rd_data,
    input  logic                   i_tr_rd_en,
    input  logic [PAIR_ADDR_W-1:0] i_tr_rd_pair,
    output logic [  2*SLICE_W-1:0] o_tr_rd_data,
    input  logic                   i_tr_wr_en,
    input  logic [PAIR_ADDR_W-1:0] i_tr_wr_pair,
    input  logic [  2*SLICE_W-1:0] i_tr_wr_data
);

  tdv_intake_store_slice_netlist u_netlist (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fill_role_nxt (i_fill_role_nxt),
      .i_tr_role_nxt   (i_tr_role_nxt),
      .i_drain_role_nxt(i_drain_role_nxt),
      .i_wr_en         (i_wr_en),
      .i_wr_buf        (i_wr_buf),
      .i_wr_row        (i_wr_row),
      .i_wr_banks      (i_wr_banks),
      .i_wr_data       (i_wr_data),
      .i_drain_rd_en   (i_drain_rd_en),
      .i_drain_rd_addr (i_drain_rd_addr),
      .o_drain_rd_data (o_drain_rd_data),
      .i_tr_rd_en      (i_tr_rd_en),
      .i_tr_rd_pair    (i_tr_rd_pair),
      .o_tr_rd_data    (o_tr_rd_data),
      .i_tr_wr_en      (i_tr_wr_en),
      .i_tr_wr_pair    (i_tr_wr_pair),
      .i_tr_wr_data    (i_tr_wr_data)
  );

endmodule
