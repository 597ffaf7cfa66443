// =============================================================================
// cover_points_adapt.sv : adaptation cover points bound into tdv_adapt
// =============================================================================
module tdv_cover_points_adapt
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
(
    input logic                       i_clk,
    input logic                       i_rst_n,
    input dpd_mode_e                  i_mode,
    input logic                       i_cmd_stop,
    input logic                       i_busy,
    input adapt_step_e                i_step,
    input adapt_phase_e               i_phase,
    input logic                       i_capture_start,
    input logic                       i_capture_done,
    input logic                       i_capture_bank,
    input logic                       i_active_bank,
    input logic                       i_switch_timeout,
    input logic         [CAUSE_W-1:0] i_cause,
    input logic                       i_regress_start,
    input problem_e                   i_problem,
    input logic                       i_coef_wr_en,
    input logic                       i_evt_knot_reject,
    input logic                       i_evt_solver_reject,
    input logic                       i_evt_round_done,
    input logic                       i_evt_rollback,
    input logic                       i_evt_adapt_done,
    input logic                       i_evt_check_failed,
    input logic                       i_abort,
    input logic                       i_evt_timeout
);

  logic mid_round;

  assign mid_round = i_busy && i_step != STEP_IDLE && i_step != STEP_SETTLE;

  // ---------------------------------------------------------------------------
  // Capture outcome
  // ---------------------------------------------------------------------------
  c_adapt_capture_accepted :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capture_done && i_cause == '0);
  c_adapt_reject_gap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capture_done && i_cause[CAUSE_GAP]);
  c_adapt_reject_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capture_done && i_cause[CAUSE_STALL]);
  c_adapt_reject_clip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capture_done && i_cause[CAUSE_CLIP]);
  c_adapt_reject_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capture_done && i_cause[CAUSE_BANK]);
  c_adapt_software_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_capture_start && !i_busy);
  c_adapt_capture_other_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_capture_done && i_cause == '0 && i_capture_bank != i_active_bank);

  // ---------------------------------------------------------------------------
  // Problems
  // ---------------------------------------------------------------------------
  c_adapt_problem_knots :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_regress_start && i_problem == PROB_KNOTS);
  c_adapt_problem_hout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_regress_start && i_problem == PROB_HOUT);
  c_adapt_problem_hin :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_regress_start && i_problem == PROB_HIN);
  c_adapt_knot_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_knot_reject);
  c_adapt_solver_reject :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_solver_reject);

  // ---------------------------------------------------------------------------
  // Round outcome
  // ---------------------------------------------------------------------------
  c_adapt_shadow_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_coef_wr_en);
  c_adapt_round_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_round_done);
  c_adapt_rollback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_rollback);
  c_adapt_check_failed :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_check_failed);
  c_adapt_done :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_adapt_done);
  c_adapt_final_rollback :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_adapt_done && i_evt_rollback);

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  c_adapt_phase_idle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_IDLE && $past(
      i_phase != PHASE_IDLE
  ));
  c_adapt_phase_settle :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_SETTLE);
  c_adapt_phase_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_CAPTURE);
  c_adapt_phase_align :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_ALIGN);
  c_adapt_phase_regress :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_REGRESS);
  c_adapt_phase_solve :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_SOLVE);
  c_adapt_phase_update :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_UPDATE);
  c_adapt_phase_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_WRITE);
  c_adapt_phase_check :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_phase == PHASE_CHECK);
  c_adapt_halt_in_solve :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd_stop || i_mode != DPD_ADAPTIVE) && i_phase == PHASE_SOLVE);

  // ---------------------------------------------------------------------------
  // Interruptions
  // ---------------------------------------------------------------------------
  c_adapt_stop_mid_round :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_stop && mid_round);
  c_adapt_mode_left_mid_round :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_mode != DPD_ADAPTIVE && mid_round);
  c_adapt_stop_in_write :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_cmd_stop || i_mode != DPD_ADAPTIVE) && i_step == STEP_WRITE);
  c_adapt_switch_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
      i_switch_timeout && i_busy && (i_step == STEP_SWITCH || i_step == STEP_ROLLBACK));
  c_adapt_abort_capture :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort && $past(i_step == STEP_CAPTURE));
  c_adapt_abort_problem :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_abort && $past(
      i_step == STEP_KNOTS || i_step == STEP_HOUT || i_step == STEP_HIN
  ));
  c_adapt_round_after_exit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_round_done && !i_busy);
  c_adapt_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_evt_timeout);
  c_adapt_reset_mid_round :
  cover property (@(posedge i_clk) !i_rst_n && $past(i_rst_n && mid_round));

endmodule

bind tdv_adapt tdv_cover_points_adapt u_cover_points_adapt (
    .i_clk              (i_clk),
    .i_rst_n            (i_rst_n),
    .i_mode             (i_mode),
    .i_cmd_stop         (i_cmd_stop),
    .i_busy             (o_busy),
    .i_step             (o_step),
    .i_phase            (o_phase),
    .i_capture_start    (o_capture_start),
    .i_capture_done     (i_capture_done),
    .i_capture_bank     (i_capture_result.bank),
    .i_active_bank      (i_active_bank),
    .i_switch_timeout   (i_switch_timeout),
    .i_cause            (i_capture_result.cause),
    .i_regress_start    (o_regress_start),
    .i_problem          (o_problem),
    .i_coef_wr_en       (o_coef_wr_en),
    .i_evt_knot_reject  (o_evt_knot_reject),
    .i_evt_solver_reject(o_evt_solver_reject),
    .i_evt_round_done   (o_evt_round_done),
    .i_evt_rollback     (o_evt_rollback),
    .i_evt_adapt_done   (o_evt_adapt_done),
    .i_evt_check_failed (o_evt_check_failed),
    .i_abort            (o_abort),
    .i_evt_timeout      (o_evt_timeout)
);
