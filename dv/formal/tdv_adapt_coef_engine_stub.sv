// =============================================================================
// tdv_adapt_coef_engine_stub.sv : free update engine for the sequencer proof
// =============================================================================
module tdv_adapt_coef_engine
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_adapt_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                            i_update_start,
    input  problem_e                        i_problem,
    input  logic        [    NUM_KNOTS-1:0] i_trained,
    input  logic signed [    BFP_EXP_W-1:0] i_col_exp     [MAX_UNKNOWNS],
    input  logic signed [    BFP_EXP_W-1:0] i_rhs_exp,
    output logic        [UNKNOWN_IDX_W-1:0] o_sol_idx,
    input  csolution_t                      i_sol,

    input logic                 i_damp_start,
    input logic [DAMPING_W-1:0] i_damping,

    output pair_idx_t                   o_read_pair,
    input  ccoef_t                      i_read_work,
    input  ccoef_t                      i_read_live,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                        o_write_en,
    output pair_idx_t                   o_write_pair,
    output pair_mask_t                  o_write_mask,
    output ccoef_t                      o_write_data,
    output logic                        o_extend,
    output logic       [KNOT_IDX_W-1:0] o_extend_knot,
    output logic       [ NUM_KNOTS-1:0] o_extend_mask,
    output logic                        o_scale_copy,

    output logic o_done
);

  localparam int RESPONSE = 3;
  localparam int AGE_W = 3;

  // Left undriven on purpose: the script turns them into free values
  logic                     free_done;
  logic [UNKNOWN_IDX_W-1:0] free_idx;

  logic                     busy_r;
  logic [        AGE_W-1:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      age_r  <= '0;
    end else if (i_abort) begin
      busy_r <= 1'b0;
    end else if (i_update_start || i_damp_start) begin
      busy_r <= 1'b1;
      age_r  <= '0;
    end else if (o_done) begin
      busy_r <= 1'b0;
    end else if (busy_r) begin
      age_r <= age_r + 1'b1;
    end
  end

  assign o_done        = busy_r && free_done && !i_abort;
  assign o_sol_idx     = free_idx;
  assign o_read_pair   = '0;
  assign o_write_en    = 1'b0;
  assign o_write_pair  = '0;
  assign o_write_mask  = '0;
  assign o_write_data  = '0;
  assign o_extend      = 1'b0;
  assign o_extend_knot = '0;
  assign o_extend_mask = '0;
  assign o_scale_copy  = 1'b0;

`ifdef FORMAL_BOUNDED
  always_comb begin
    if (busy_r && age_r == AGE_W'(RESPONSE)) assume (free_done);
  end
`endif

endmodule
