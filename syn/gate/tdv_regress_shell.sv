// =============================================================================
// tdv_regress_shell.sv : regression netlist behind the RTL ports
// =============================================================================
module tdv_regress
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_start,
    input  logic                            i_abort,
    input  problem_e                        i_problem,
    input  dpd_bank_t                       i_work,
    input  logic        [    CAP_LEN_W-1:0] i_cap_len,
    input  logic        [ KNOT_COUNT_W-1:0] i_knot_min_count,
    input  logic        [UNKNOWN_CNT_W-1:0] i_knot_min_occupied,
    output logic                            o_busy,
    output logic                            o_done,
    output logic                            o_knot_reject,
    output logic        [UNKNOWN_CNT_W-1:0] o_size,
    output logic        [    NUM_KNOTS-1:0] o_trained,
    output logic signed [    BFP_EXP_W-1:0] o_col_exp          [MAX_UNKNOWNS],
    output logic signed [    BFP_EXP_W-1:0] o_rhs_exp,
    output logic                            o_replay_start,
    input  logic                            i_replay_valid,
    output logic                            o_replay_ready,
    input  replay_t                         i_replay,
    output logic                            o_load_en,
    output logic                            o_load_rhs,
    output logic        [UNKNOWN_IDX_W-1:0] o_load_row,
    output logic        [UNKNOWN_IDX_W-1:0] o_load_col,
    output cgram_t                          o_load_data
);

  logic [MAX_UNKNOWNS*BFP_EXP_W-1:0] col_exp_flat;

  // ---------------------------------------------------------------------------
  // Array port
  // ---------------------------------------------------------------------------
  // Synthesis packs an unpacked array port with element 0 in the top bits.
  for (genvar column = 0; column < MAX_UNKNOWNS; column++) begin : g_column
    assign o_col_exp[column] = col_exp_flat[(MAX_UNKNOWNS-1-column)*BFP_EXP_W+:BFP_EXP_W];
  end

  tdv_regress_netlist u_netlist (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (i_start),
      .i_abort            (i_abort),
      .i_problem          (i_problem),
      .i_work             (i_work),
      .i_cap_len          (i_cap_len),
      .i_knot_min_count   (i_knot_min_count),
      .i_knot_min_occupied(i_knot_min_occupied),
      .o_busy             (o_busy),
      .o_done             (o_done),
      .o_knot_reject      (o_knot_reject),
      .o_size             (o_size),
      .o_trained          (o_trained),
      .o_col_exp          (col_exp_flat),
      .o_rhs_exp          (o_rhs_exp),
      .o_replay_start     (o_replay_start),
      .i_replay_valid     (i_replay_valid),
      .o_replay_ready     (o_replay_ready),
      .i_replay           (i_replay),
      .o_load_en          (o_load_en),
      .o_load_rhs         (o_load_rhs),
      .o_load_row         (o_load_row),
      .o_load_col         (o_load_col),
      .o_load_data        (o_load_data)
  );

  // ---------------------------------------------------------------------------
  // Known control outputs
  // ---------------------------------------------------------------------------
  logic [6:0] control;
  int         unknown_cycles;

  assign control = {
    o_busy, o_done, o_knot_reject, o_replay_start, o_replay_ready, o_load_en, o_load_rhs
  };

  initial unknown_cycles = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && ^control === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      $display("FAIL: unknown control output %b at %0t", control, $time);
    end
  end

endmodule
