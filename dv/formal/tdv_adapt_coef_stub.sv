// =============================================================================
// tdv_adapt_coef_stub.sv : free working set plane for the sequencer proof
// =============================================================================
module tdv_adapt_coef
  import tdv_pkg::*;
  import tdv_adapt_seq_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_clk,
    input logic i_rst_n,

    input coef_plane_t [DPD_NUM_BANKS-1:0] i_banks,
    input logic                            i_active_bank,
    input logic                            i_live_bank,
    input logic                            i_load,

    input logic      i_write_en,
    input pair_idx_t i_write_pair,
    input coef_t     i_write_data,

    input logic                  i_extend,
    input logic [KNOT_IDX_W-1:0] i_extend_knot,
    input logic [ NUM_KNOTS-1:0] i_extend_mask,

    input  pair_idx_t i_read_pair,
    output coef_t     o_read_work,
    output coef_t     o_read_live,

    input  pair_idx_t i_word_pair,
    input  logic      i_word_hold,
    /* verilator lint_on UNUSEDSIGNAL */
    output coef_t     o_word,

    output coef_plane_t o_work
);

  // Left undriven on purpose: the script turns them into free values
  coef_t       free_word;
  coef_plane_t free_work;

  assign o_read_work = '0;
  assign o_read_live = '0;
  assign o_word      = free_word;
  assign o_work      = free_work;

endmodule
