// =============================================================================
// tdv_intake_store.sv : symbol buffers as four bit slices
// =============================================================================
module tdv_intake_store
  import tdv_pkg::*;
#(
    localparam int SLICE_W = MACRO_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Roles of the next cycle
    input logic [NUM_BUFFERS-1:0] i_fill_role_nxt,
    input logic [NUM_BUFFERS-1:0] i_tr_role_nxt,
    input logic [NUM_BUFFERS-1:0] i_drain_role_nxt,

    // Fill write port
    input logic                  i_wr_en,
    input logic [ BUF_IDX_W-1:0] i_wr_buf,
    input logic [ROW_ADDR_W-1:0] i_wr_row,
    input logic [ ROW_BANKS-1:0] i_wr_banks,
    input logic [    WORD_W-1:0] i_wr_data,

    // Drain port
    input  logic                   i_drain_rd_en,
    input  logic [WORD_ADDR_W-1:0] i_drain_rd_addr,
    output logic [     WORD_W-1:0] o_drain_rd_data,

    // TR port
    input  logic                   i_tr_rd_en,
    input  logic [PAIR_ADDR_W-1:0] i_tr_rd_pair,
    output logic [   2*WORD_W-1:0] o_tr_rd_data,
    input  logic                   i_tr_wr_en,
    input  logic [PAIR_ADDR_W-1:0] i_tr_wr_pair,
    input  logic [   2*WORD_W-1:0] i_tr_wr_data
);

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------
  // Slice c holds bits 64c to 64c + 63 of every word in every buffer, and of
  // both halves of a TR pair. Each slice registers the roles, its reset and
  // the requests for itself, so the store is wiring only and the slices are
  // identical.
  for (genvar c = 0; c < MACROS_PER_ROW; c++) begin : g_slice
    logic [2*SLICE_W-1:0] tr_rd_data;
    logic [2*SLICE_W-1:0] tr_wr_data;

    assign tr_wr_data = {i_tr_wr_data[WORD_W+c*SLICE_W+:SLICE_W], i_tr_wr_data[c*SLICE_W+:SLICE_W]};
    assign o_tr_rd_data[c*SLICE_W+:SLICE_W] = tr_rd_data[0+:SLICE_W];
    assign o_tr_rd_data[WORD_W+c*SLICE_W+:SLICE_W] = tr_rd_data[SLICE_W+:SLICE_W];

    tdv_intake_store_slice u_slice (
        .i_clk           (i_clk),
        .i_rst_n         (i_rst_n),
        .i_fill_role_nxt (i_fill_role_nxt),
        .i_tr_role_nxt   (i_tr_role_nxt),
        .i_drain_role_nxt(i_drain_role_nxt),
        .i_wr_en         (i_wr_en),
        .i_wr_buf        (i_wr_buf),
        .i_wr_row        (i_wr_row),
        .i_wr_banks      (i_wr_banks),
        .i_wr_data       (i_wr_data[c*SLICE_W+:SLICE_W]),
        .i_drain_rd_en   (i_drain_rd_en),
        .i_drain_rd_addr (i_drain_rd_addr),
        .o_drain_rd_data (o_drain_rd_data[c*SLICE_W+:SLICE_W]),
        .i_tr_rd_en      (i_tr_rd_en),
        .i_tr_rd_pair    (i_tr_rd_pair),
        .o_tr_rd_data    (tr_rd_data),
        .i_tr_wr_en      (i_tr_wr_en),
        .i_tr_wr_pair    (i_tr_wr_pair),
        .i_tr_wr_data    (tr_wr_data)
    );
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_fill_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_en |-> i_wr_banks != '0);
  a_tr_rd_wr_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tr_rd_en && i_tr_wr_en) |-> (i_tr_rd_pair[0] != i_tr_wr_pair[0]));
  a_no_x_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_wr_en, i_drain_rd_en, i_tr_rd_en, i_tr_wr_en}
  ));
`endif

endmodule
