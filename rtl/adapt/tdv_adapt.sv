// =============================================================================
// tdv_adapt.sv : adaptation sequencer
// =============================================================================
module tdv_adapt
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_adapt_seq_pkg::*;
#(
    parameter int WATCHDOG_BITS = WATCHDOG_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Settings and commands. The solver and regression fields of the
    // settings are wired to those units directly.
    /* verilator lint_off UNUSEDSIGNAL */
    input adapt_cfg_t                i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  capture_result_t i_capture_result,
    /* verilator lint_on UNUSEDSIGNAL */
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

  // ---------------------------------------------------------------------------
  // Bank and working set views
  // ---------------------------------------------------------------------------
  coef_plane_t [DPD_NUM_BANKS-1:0]                   bank_plane [NUM_PLANES];
  logic        [DPD_NUM_BANKS-1:0][KNOT_SCALE_W-1:0] bank_scale;
  coef_plane_t                                       work_plane [NUM_PLANES];
  logic        [ KNOT_SCALE_W-1:0]                   work_scale;

  for (genvar b = 0; b < DPD_NUM_BANKS; b++) begin : g_bank
    for (genvar t = 0; t < FIR_TAPS; t++) begin : g_tap
      assign bank_plane[PLANE_I][b][HIN_PAIR_BASE+t]  = i_banks[b].h_in[t].i;
      assign bank_plane[PLANE_Q][b][HIN_PAIR_BASE+t]  = i_banks[b].h_in[t].q;
      assign bank_plane[PLANE_I][b][HOUT_PAIR_BASE+t] = i_banks[b].h_out[t].i;
      assign bank_plane[PLANE_Q][b][HOUT_PAIR_BASE+t] = i_banks[b].h_out[t].q;
    end
    for (genvar k = 0; k < NUM_KNOTS; k++) begin : g_knot
      assign bank_plane[PLANE_I][b][KNOT_PAIR_BASE+k] = i_banks[b].knot[k].i;
      assign bank_plane[PLANE_Q][b][KNOT_PAIR_BASE+k] = i_banks[b].knot[k].q;
    end
    assign bank_scale[b] = i_banks[b].knot_scale;
  end

  for (genvar t = 0; t < FIR_TAPS; t++) begin : g_work_tap
    assign o_work.h_in[t].i  = work_plane[PLANE_I][HIN_PAIR_BASE+t];
    assign o_work.h_in[t].q  = work_plane[PLANE_Q][HIN_PAIR_BASE+t];
    assign o_work.h_out[t].i = work_plane[PLANE_I][HOUT_PAIR_BASE+t];
    assign o_work.h_out[t].q = work_plane[PLANE_Q][HOUT_PAIR_BASE+t];
  end

  for (genvar k = 0; k < NUM_KNOTS; k++) begin : g_work_knot
    assign o_work.knot[k].i = work_plane[PLANE_I][KNOT_PAIR_BASE+k];
    assign o_work.knot[k].q = work_plane[PLANE_Q][KNOT_PAIR_BASE+k];
  end

  assign o_work.knot_scale = work_scale;

  // ---------------------------------------------------------------------------
  // Rounds, bank checks, update and writer
  // ---------------------------------------------------------------------------
  logic                       coef_load;
  logic                       live_bank;
  pair_idx_t                  read_pair;
  coef_t                      read_work   [NUM_PLANES];
  coef_t                      read_live   [NUM_PLANES];
  logic                       write_en    [NUM_PLANES];
  pair_idx_t                  write_pair;
  coef_t                      write_data  [NUM_PLANES];
  logic                       extend;
  logic      [KNOT_IDX_W-1:0] extend_knot;
  logic      [ NUM_KNOTS-1:0] extend_mask;
  pair_idx_t                  word_pair;
  logic                       word_hold;
  coef_t                      word        [NUM_PLANES];

  tdv_adapt_control #(
      .WATCHDOG_BITS(WATCHDOG_BITS)
  ) u_control (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (i_cfg),
      .i_coarse_delay      (i_coarse_delay),
      .i_mode              (i_mode),
      .i_cmd_start         (i_cmd_start),
      .i_cmd_stop          (i_cmd_stop),
      .i_cmd_capture       (i_cmd_capture),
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
      .i_regress_done      (i_regress_done),
      .i_knot_reject       (i_knot_reject),
      .i_regress_size      (i_regress_size),
      .i_trained           (i_trained),
      .i_col_exp           (i_col_exp),
      .i_rhs_exp           (i_rhs_exp),
      .o_solver_start      (o_solver_start),
      .o_solver_size       (o_solver_size),
      .o_sol_idx           (o_sol_idx),
      .i_solver_done       (i_solver_done),
      .i_solver_reject     (i_solver_reject),
      .i_sol               (i_sol),
      .i_bank_scale        (bank_scale),
      .o_work_scale        (work_scale),
      .o_coef_load         (coef_load),
      .o_live_bank         (live_bank),
      .o_read_pair         (read_pair),
      .i_read_work         (read_work),
      .i_read_live         (read_live),
      .o_write_en          (write_en),
      .o_write_pair        (write_pair),
      .o_write_data        (write_data),
      .o_extend            (extend),
      .o_extend_knot       (extend_knot),
      .o_extend_mask       (extend_mask),
      .o_word_pair         (word_pair),
      .o_word_hold         (word_hold),
      .i_word              (word),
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

  // ---------------------------------------------------------------------------
  // Working set, I and Q planes
  // ---------------------------------------------------------------------------
  tdv_adapt_coef u_coef_i (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_banks      (bank_plane[PLANE_I]),
      .i_active_bank(i_active_bank),
      .i_live_bank  (live_bank),
      .i_load       (coef_load),
      .i_write_en   (write_en[PLANE_I]),
      .i_write_pair (write_pair),
      .i_write_data (write_data[PLANE_I]),
      .i_extend     (extend),
      .i_extend_knot(extend_knot),
      .i_extend_mask(extend_mask),
      .i_read_pair  (read_pair),
      .o_read_work  (read_work[PLANE_I]),
      .o_read_live  (read_live[PLANE_I]),
      .i_word_pair  (word_pair),
      .i_word_hold  (word_hold),
      .o_word       (word[PLANE_I]),
      .o_work       (work_plane[PLANE_I])
  );

  tdv_adapt_coef u_coef_q (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_banks      (bank_plane[PLANE_Q]),
      .i_active_bank(i_active_bank),
      .i_live_bank  (live_bank),
      .i_load       (coef_load),
      .i_write_en   (write_en[PLANE_Q]),
      .i_write_pair (write_pair),
      .i_write_data (write_data[PLANE_Q]),
      .i_extend     (extend),
      .i_extend_knot(extend_knot),
      .i_extend_mask(extend_mask),
      .i_read_pair  (read_pair),
      .o_read_work  (read_work[PLANE_Q]),
      .o_read_live  (read_live[PLANE_Q]),
      .i_word_pair  (word_pair),
      .i_word_hold  (word_hold),
      .o_word       (word[PLANE_Q]),
      .o_work       (work_plane[PLANE_Q])
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_x_planes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {coef_load, write_en[PLANE_I], write_en[PLANE_Q], extend, word_hold}
  ));
`endif

endmodule
