// =============================================================================
// tdv_adapt_shell.sv : sequencer netlist behind the RTL ports
// =============================================================================
module tdv_adapt
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_adapt_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Settings and commands. The solver and regression fields of the
    // settings are wired to those units directly.
    input adapt_cfg_t                i_cfg,
    input logic       [COARSE_W-1:0] i_coarse_delay,
    input dpd_mode_e                 i_mode,
    input logic                      i_cmd_start,
    input logic                      i_cmd_stop,
    input logic                      i_cmd_capture,

    // DPD banks and switch
    input dpd_bank_t [DPD_NUM_BANKS-1:0] i_banks,
    input logic                          i_active_bank,
    input logic      [DPD_NUM_BANKS-1:0] i_bank_locked,
    input logic                          i_switch_done,
    input logic                          i_switch_timeout,
    input logic                          i_sw_wr_en,
    input logic                          i_sw_wr_bank,

    output logic                    o_coef_wr_en,
    output logic                    o_coef_wr_bank,
    output logic [BANK_INDEX_W-1:0] o_coef_wr_index,
    output logic [ COEF_DATA_W-1:0] o_coef_wr_data,
    output logic                    o_switch_req,

    // Capture and alignment
    output logic            o_capture_start,
    input  logic            i_capture_busy,
    input  logic            i_capture_aligning,
    input  logic            i_capture_done,
    // Only the cause, the bank, E and P of a capture decide anything here
    input  capture_result_t i_capture_result,
    input  logic            i_read_active,

    // Abort of the capture, regression and solver
    output logic o_abort,

    // Regression
    output logic                            o_regress_start,
    output problem_e                        o_problem,
    output dpd_bank_t                       o_work,
    input  logic                            i_regress_done,
    input  logic                            i_knot_reject,
    input  logic        [UNKNOWN_CNT_W-1:0] i_regress_size,
    input  logic        [    NUM_KNOTS-1:0] i_trained,
    input  logic signed [    BFP_EXP_W-1:0] i_col_exp      [MAX_UNKNOWNS],
    input  logic signed [    BFP_EXP_W-1:0] i_rhs_exp,

    // Solver
    output logic                           o_solver_start,
    output logic       [UNKNOWN_CNT_W-1:0] o_solver_size,
    output logic       [UNKNOWN_IDX_W-1:0] o_sol_idx,
    input  logic                           i_solver_done,
    input  logic                           i_solver_reject,
    input  csolution_t                     i_sol,

    // Status
    output adapt_step_e                 o_step,
    output logic         [ROUNDS_W-1:0] o_round_count,
    output logic                        o_busy,
    output logic                        o_unchecked,
    output logic                        o_prev_bank,
    output adapt_phase_e                o_phase,

    // One-cycle events
    output logic o_evt_capture_done,
    output logic o_evt_capture_reject,
    output logic o_evt_knot_reject,
    output logic o_evt_solver_reject,
    output logic o_evt_round_done,
    output logic o_evt_rollback,
    output logic o_evt_adapt_done,
    output logic o_evt_check_failed,
    output logic o_evt_timeout
);

  logic [MAX_UNKNOWNS*BFP_EXP_W-1:0] col_exp_flat;

  // ---------------------------------------------------------------------------
  // Array port
  // ---------------------------------------------------------------------------
  // Synthesis packs an unpacked array port with element 0 in the top bits.
  for (genvar column = 0; column < MAX_UNKNOWNS; column++) begin : g_column
    assign col_exp_flat[(MAX_UNKNOWNS-1-column)*BFP_EXP_W+:BFP_EXP_W] = i_col_exp[column];
  end

  tdv_adapt_netlist u_netlist (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_coarse_delay      (i_coarse_delay),
      .i_mode              (i_mode),
      .i_cmd_start         (i_cmd_start),
      .i_cmd_stop          (i_cmd_stop),
      .i_cmd_capture       (i_cmd_capture),
      .i_banks             (i_banks),
      .i_active_bank       (i_active_bank),
      .i_bank_locked       (i_bank_locked),
      .i_switch_done       (i_switch_done),
      .i_switch_timeout    (i_switch_timeout),
      .i_sw_wr_en          (i_sw_wr_en),
      .i_sw_wr_bank        (i_sw_wr_bank),
      .o_coef_wr_en        (o_coef_wr_en),
      .o_coef_wr_bank      (o_coef_wr_bank),
      .o_coef_wr_index     (o_coef_wr_index),
      .o_coef_wr_data      (o_coef_wr_data),
      .o_switch_req        (o_switch_req),
      .o_capture_start     (o_capture_start),
      .i_capture_busy      (i_capture_busy),
      .i_capture_aligning  (i_capture_aligning),
      .i_capture_done      (i_capture_done),
      .i_capture_result    (i_capture_result),
      .i_read_active       (i_read_active),
      .o_abort             (o_abort),
      .o_regress_start     (o_regress_start),
      .o_problem           (o_problem),
      .o_work              (o_work),
      .i_regress_done      (i_regress_done),
      .i_knot_reject       (i_knot_reject),
      .i_regress_size      (i_regress_size),
      .i_trained           (i_trained),
      .i_col_exp           (col_exp_flat),
      .i_rhs_exp           (i_rhs_exp),
      .o_solver_start      (o_solver_start),
      .o_solver_size       (o_solver_size),
      .o_sol_idx           (o_sol_idx),
      .i_solver_done       (i_solver_done),
      .i_solver_reject     (i_solver_reject),
      .i_sol               (i_sol),
      .o_step              (o_step),
      .o_round_count       (o_round_count),
      .o_busy              (o_busy),
      .o_unchecked         (o_unchecked),
      .o_prev_bank         (o_prev_bank),
      .o_phase             (o_phase),
      .o_evt_capture_done  (o_evt_capture_done),
      .o_evt_capture_reject(o_evt_capture_reject),
      .o_evt_knot_reject   (o_evt_knot_reject),
      .o_evt_solver_reject (o_evt_solver_reject),
      .o_evt_round_done    (o_evt_round_done),
      .o_evt_rollback      (o_evt_rollback),
      .o_evt_adapt_done    (o_evt_adapt_done),
      .o_evt_check_failed  (o_evt_check_failed),
      .o_evt_timeout       (o_evt_timeout)
  );

endmodule
