// =============================================================================
// tdv_top.sv : Turtledove-DFE top level
// =============================================================================
module tdv_top
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Modulator stream
    input  logic                  i_in_tvalid,
    output logic                  o_in_tready,
    input  logic [ CSAMPLE_W-1:0] i_in_tdata,
    input  logic                  i_in_tlast,
    input  logic [IN_TUSER_W-1:0] i_in_tuser,

    // DAC stream
    output logic                   o_dac_tvalid,
    input  logic                   i_dac_tready,
    output logic [  CSAMPLE_W-1:0] o_dac_tdata,
    output logic [DAC_TUSER_W-1:0] o_dac_tuser,

    // Observation stream
    input  logic                 i_obs_tvalid,
    output logic                 o_obs_tready,
    input  logic [CSAMPLE_W-1:0] i_obs_tdata,

    // APB4 completer
    input  logic                                i_apb_psel,
    input  logic                                i_apb_penable,
    input  logic                                i_apb_pwrite,
    input  logic [tdv_regs_pkg::APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [tdv_regs_pkg::APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [tdv_regs_pkg::APB_STRB_W-1:0] i_apb_pstrb,
    input  logic [tdv_regs_pkg::APB_PROT_W-1:0] i_apb_pprot,
    output logic [tdv_regs_pkg::APB_DATA_W-1:0] o_apb_prdata,
    output logic                                o_apb_pready,
    output logic                                o_apb_pslverr,

    output logic o_irq
);

  // ---------------------------------------------------------------------------
  // Transmit enable
  // ---------------------------------------------------------------------------
  // The enable is the output buffer's registered grant, so i_dac_tready
  // reaches only the buffer and never the datapath enables.
  localparam int DAC_BUFFER_DEPTH = 2;

  logic                            tx_enable;

  // ---------------------------------------------------------------------------
  // Interconnect
  // ---------------------------------------------------------------------------
  intake_cfg_t                     intake_cfg;
  logic        [    NUM_SLOTS-1:0] slot_valid;
  logic        [KERNEL_BASE_W-1:0] slot_base           [  NUM_SLOTS];
  logic        [    NUM_SLOTS-1:0] slot_busy;

  buf_state_e                      buf_state           [NUM_BUFFERS];
  sym_desc_t                       buf_desc            [NUM_BUFFERS];
  logic        [    BUF_IDX_W-1:0] fill_ptr;
  logic        [    BUF_IDX_W-1:0] reduce_ptr;
  logic        [    BUF_IDX_W-1:0] drain_ptr;

  logic                            drain_start;
  logic                            drain_done;
  logic                            drain_rd_en;
  logic        [  WORD_ADDR_W-1:0] drain_rd_addr;
  logic        [       WORD_W-1:0] drain_rd_data;

  logic                            tr_take;
  logic                            tr_done;
  logic                            tr_rd_en;
  logic        [  PAIR_ADDR_W-1:0] tr_rd_pair;
  logic        [     2*WORD_W-1:0] tr_rd_data;
  logic                            tr_wr_en;
  logic        [  PAIR_ADDR_W-1:0] tr_wr_pair;
  logic        [     2*WORD_W-1:0] tr_wr_data;

  logic        [       TIME_W-1:0] timestamp;
  logic        [       TIME_W-1:0] tr_deadline;
  logic                            tr_deadline_valid;

  logic                            evt_early_last;
  logic                            evt_late_last;
  logic                            evt_late_beat;
  logic                            evt_bad_code;
  logic                            evt_symbol_in;
  logic                            evt_kernel_invalid;
  logic                            evt_underflow;
  logic                            evt_size_change;
  logic                            evt_symbol_out;
  logic                            evt_tr_deadline;
  logic                            tr_stat_valid;
  logic        [       PASS_W-1:0] tr_stat_passes;
  logic        [    TR_EXIT_W-1:0] tr_stat_exit;
  logic        [     SAMPLE_W-1:0] tr_stat_peak_before;
  logic        [     SAMPLE_W-1:0] tr_stat_peak_after;

  csample_t                        guard_sample;
  logic                            guard_valid;
  logic                            guard_marker;
  csample_t                        interp_sample;
  logic                            interp_marker;
  logic        [             15:0] lim_clip;
  logic                            lim_bypass;

  dpd_mode_e                       dpd_mode;
  logic                            coef_wr_en;
  logic                            coef_wr_bank;
  logic        [ BANK_INDEX_W-1:0] coef_wr_index;
  logic        [             31:0] coef_wr_data;
  logic                            coef_rd_en;
  logic                            coef_rd_bank;
  logic        [ BANK_INDEX_W-1:0] coef_rd_index;
  logic        [             31:0] coef_rd_data;
  logic                            switch_req;
  logic        [             31:0] switch_timeout;
  logic                            switch_pending;
  logic                            switch_done;
  logic                            switch_timeout_evt;
  logic                            active_bank;
  logic        [              1:0] bank_locked;
  dpd_mode_e                       active_mode;
  csample_t                        tap_x;
  csample_t                        tap_u;
  logic                            tap_valid;
  logic                            tap_marker;
  logic                            tap_bank;
  dpd_bank_t   [DPD_NUM_BANKS-1:0] dpd_banks;
  csample_t                        dac_sample;
  logic                            dac_marker;

  logic                            kern_wr_en;
  logic        [KERNEL_ADDR_W-1:0] kern_wr_addr;
  logic        [    CSAMPLE_W-1:0] kern_wr_data;
  logic                            kern_wr_ready;
  logic                            kern_queue_empty;
  logic                            kern_rd_en;
  logic        [KERNEL_ADDR_W-1:0] kern_rd_addr;
  logic                            kern_rd_valid;
  logic        [    CSAMPLE_W-1:0] kern_rd_data;

  // ---------------------------------------------------------------------------
  // Symbol intake and store
  // ---------------------------------------------------------------------------
  tdv_intake u_intake (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_in_tvalid         (i_in_tvalid),
      .o_in_tready         (o_in_tready),
      .i_in_tdata          (i_in_tdata),
      .i_in_tlast          (i_in_tlast),
      .i_in_tuser          (i_in_tuser),
      .i_cfg               (intake_cfg),
      .i_slot_valid        (slot_valid),
      .i_slot_base         (slot_base),
      .o_slot_busy         (slot_busy),
      .i_timestamp         (timestamp),
      .o_buf_state         (buf_state),
      .o_buf_desc          (buf_desc),
      .o_fill_ptr          (fill_ptr),
      .o_reduce_ptr        (reduce_ptr),
      .o_drain_ptr         (drain_ptr),
      .i_drain_start       (drain_start),
      .i_drain_done        (drain_done),
      .i_drain_rd_en       (drain_rd_en),
      .i_drain_rd_addr     (drain_rd_addr),
      .o_drain_rd_data     (drain_rd_data),
      .i_tr_take           (tr_take),
      .i_tr_done           (tr_done),
      .i_tr_rd_en          (tr_rd_en),
      .i_tr_rd_pair        (tr_rd_pair),
      .o_tr_rd_data        (tr_rd_data),
      .i_tr_wr_en          (tr_wr_en),
      .i_tr_wr_pair        (tr_wr_pair),
      .i_tr_wr_data        (tr_wr_data),
      .o_evt_early_last    (evt_early_last),
      .o_evt_late_last     (evt_late_last),
      .o_evt_late_beat     (evt_late_beat),
      .o_evt_bad_code      (evt_bad_code),
      .o_evt_symbol_in     (evt_symbol_in),
      .o_evt_kernel_invalid(evt_kernel_invalid)
  );

  // ---------------------------------------------------------------------------
  // TR step control and pass engine
  // ---------------------------------------------------------------------------
  logic                            tr_fetch;
  logic                            tr_pass_start;
  logic        [  SIZE_CODE_W-1:0] tr_size;
  logic        [KERNEL_BASE_W-1:0] tr_kernel_base;
  logic        [ SAMPLE_IDX_W-1:0] tr_step_peak_index;
  logic signed [    TR_STEP_W-1:0] tr_step_i;
  logic signed [    TR_STEP_W-1:0] tr_step_q;
  logic                            tr_fetch_valid;
  csample_t                        tr_fetch_sample;
  logic                            tr_peak_valid;
  logic        [ PEAK_POWER_W-1:0] tr_peak_power;
  logic        [ SAMPLE_IDX_W-1:0] tr_peak_index;
  csample_t                        tr_peak_sample;
  logic                            tr_busy;

  tdv_tr_step u_tr_step (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_buf_state        (buf_state),
      .i_buf_desc         (buf_desc),
      .i_reduce_ptr       (reduce_ptr),
      .o_tr_take          (tr_take),
      .o_tr_done          (tr_done),
      .i_timestamp        (timestamp),
      .i_tr_deadline      (tr_deadline),
      .i_tr_deadline_valid(tr_deadline_valid),
      .o_fetch            (tr_fetch),
      .o_pass_start       (tr_pass_start),
      .o_size             (tr_size),
      .o_kernel_base      (tr_kernel_base),
      .o_peak_index       (tr_step_peak_index),
      .o_step_i           (tr_step_i),
      .o_step_q           (tr_step_q),
      .i_fetch_valid      (tr_fetch_valid),
      .i_fetch_sample     (tr_fetch_sample),
      .i_peak_valid       (tr_peak_valid),
      .i_peak_power       (tr_peak_power),
      .i_peak_index       (tr_peak_index),
      .i_peak_sample      (tr_peak_sample),
      .o_stat_valid       (tr_stat_valid),
      .o_stat_passes      (tr_stat_passes),
      .o_stat_exit        (tr_stat_exit),
      .o_stat_peak_before (tr_stat_peak_before),
      .o_stat_peak_after  (tr_stat_peak_after),
      .o_evt_deadline     (evt_tr_deadline)
  );

  tdv_tr_engine u_tr_engine (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_fetch           (tr_fetch),
      .i_pass_start      (tr_pass_start),
      .i_size            (tr_size),
      .i_kernel_base     (tr_kernel_base),
      .i_peak_index      (tr_step_peak_index),
      .i_step_i          (tr_step_i),
      .i_step_q          (tr_step_q),
      .o_fetch_valid     (tr_fetch_valid),
      .o_fetch_sample    (tr_fetch_sample),
      .o_peak_valid      (tr_peak_valid),
      .o_peak_power      (tr_peak_power),
      .o_peak_index      (tr_peak_index),
      .o_peak_sample     (tr_peak_sample),
      .o_busy            (tr_busy),
      .o_tr_rd_en        (tr_rd_en),
      .o_tr_rd_pair      (tr_rd_pair),
      .i_tr_rd_data      (tr_rd_data),
      .o_tr_wr_en        (tr_wr_en),
      .o_tr_wr_pair      (tr_wr_pair),
      .o_tr_wr_data      (tr_wr_data),
      .i_kern_wr_en      (kern_wr_en),
      .i_kern_wr_addr    (kern_wr_addr),
      .i_kern_wr_data    (kern_wr_data),
      .o_kern_wr_ready   (kern_wr_ready),
      .o_kern_queue_empty(kern_queue_empty),
      .i_kern_rd_en      (kern_rd_en),
      .i_kern_rd_addr    (kern_rd_addr),
      .o_kern_rd_valid   (kern_rd_valid),
      .o_kern_rd_data    (kern_rd_data)
  );

  // ---------------------------------------------------------------------------
  // Guard insertion
  // ---------------------------------------------------------------------------
  tdv_guard u_guard (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (tx_enable),
      .o_timestamp        (timestamp),
      .i_buf_state        (buf_state),
      .i_buf_desc         (buf_desc),
      .i_drain_ptr        (drain_ptr),
      .i_reduce_ptr       (reduce_ptr),
      .o_drain_start      (drain_start),
      .o_drain_done       (drain_done),
      .o_drain_rd_en      (drain_rd_en),
      .o_drain_rd_addr    (drain_rd_addr),
      .i_drain_rd_data    (drain_rd_data),
      .o_tr_deadline      (tr_deadline),
      .o_tr_deadline_valid(tr_deadline_valid),
      .o_sample           (guard_sample),
      .o_valid            (guard_valid),
      .o_marker           (guard_marker),
      .o_evt_underflow    (evt_underflow),
      .o_evt_size_change  (evt_size_change),
      .o_evt_symbol_out   (evt_symbol_out)
  );

  // ---------------------------------------------------------------------------
  // Interpolator and peak limiter
  // ---------------------------------------------------------------------------
  tdv_interp u_interp (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enable    (tx_enable),
      .i_valid     (guard_valid),
      .i_sample    (guard_sample),
      .i_marker    (guard_marker),
      .i_lim_clip  (lim_clip),
      .i_lim_bypass(lim_bypass),
      .o_sample    (interp_sample),
      .o_marker    (interp_marker)
  );

  // ---------------------------------------------------------------------------
  // Predistorter datapath
  // ---------------------------------------------------------------------------
  tdv_dpd u_dpd (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_enable        (tx_enable),
      .i_sample        (interp_sample),
      .i_marker        (interp_marker),
      .i_mode          (dpd_mode),
      .i_coef_wr_en    (coef_wr_en),
      .i_coef_wr_bank  (coef_wr_bank),
      .i_coef_wr_index (coef_wr_index),
      .i_coef_wr_data  (coef_wr_data),
      .i_coef_rd_en    (coef_rd_en),
      .i_coef_rd_bank  (coef_rd_bank),
      .i_coef_rd_index (coef_rd_index),
      .o_coef_rd_data  (coef_rd_data),
      .i_switch_req    (switch_req),
      .i_switch_timeout(switch_timeout),
      .o_switch_pending(switch_pending),
      .o_switch_done   (switch_done),
      .o_switch_timeout(switch_timeout_evt),
      .o_active_bank   (active_bank),
      .o_bank_locked   (bank_locked),
      .o_active_mode   (active_mode),
      .o_tap_x         (tap_x),
      .o_tap_u         (tap_u),
      .o_tap_valid     (tap_valid),
      .o_tap_marker    (tap_marker),
      .o_tap_bank      (tap_bank),
      .o_banks         (dpd_banks),
      .o_sample        (dac_sample),
      .o_marker        (dac_marker)
  );

  // ---------------------------------------------------------------------------
  // DAC output buffer
  // ---------------------------------------------------------------------------
  // The DPD input travels with its output, so the capture taps show the pair
  // of the sample on o_dac_tdata and see a stall as a missing transfer.
  typedef struct packed {
    logic     bank;
    logic     marker;
    csample_t x;
    csample_t u;
  } dac_entry_t;

  dac_entry_t dac_push_entry;
  dac_entry_t dac_head;
  logic       dac_transfer;

  assign dac_push_entry = '{bank: tap_bank, marker: dac_marker, x: tap_x, u: dac_sample};

  tdv_skid_fifo #(
      .WIDTH($bits(dac_entry_t)),
      .DEPTH(DAC_BUFFER_DEPTH)
  ) u_dac_buffer (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_accept(tx_enable),
      .i_push  (tx_enable),
      .i_data  (dac_push_entry),
      .o_valid (o_dac_tvalid),
      .i_ready (i_dac_tready),
      .o_data  (dac_head)
  );

  assign dac_transfer = o_dac_tvalid && i_dac_tready;
  assign o_dac_tdata  = dac_head.u;
  // The buffer entries carry no reset, so the marker is held low while the
  // stream is not valid to keep the control output known from reset.
  assign o_dac_tuser  = dac_head.marker && o_dac_tvalid;

  csample_t capture_x;
  csample_t capture_u;
  logic     capture_valid;
  logic     capture_bank;

  assign capture_x     = dac_head.x;
  assign capture_u     = dac_head.u;
  assign capture_valid = dac_transfer;
  assign capture_bank  = dac_head.bank;

  // ---------------------------------------------------------------------------
  // Adaptation path
  // ---------------------------------------------------------------------------
  adapt_cfg_t                                       adapt_cfg;
  capture_cfg_t                                     capture_cfg;
  logic                                             cmd_start;
  logic                                             cmd_stop;
  logic                                             cmd_capture;
  logic                                             sw_coef_wr_en;
  logic                                             sw_coef_wr_bank;
  logic                                             adapt_coef_wr_en;
  logic                                             adapt_coef_wr_bank;
  logic            [              BANK_INDEX_W-1:0] adapt_coef_wr_index;
  logic            [               COEF_DATA_W-1:0] adapt_coef_wr_data;
  logic                                             adapt_switch_req;
  adapt_step_e                                      adapt_step;
  logic            [                  ROUNDS_W-1:0] adapt_round_count;
  logic                                             adapt_busy;
  logic                                             adapt_unchecked;
  logic                                             adapt_prev_bank;
  adapt_phase_e                                     adapt_phase;
  logic                                             evt_capture_done;
  logic                                             evt_capture_reject;
  logic                                             evt_knot_reject;
  logic                                             evt_solver_reject;
  logic                                             evt_round_done;
  logic                                             evt_rollback;
  logic                                             evt_adapt_done;
  logic                                             evt_check_failed;
  logic                                             evt_adapt_timeout;

  logic                                             capture_start;
  logic                                             capture_busy;
  logic                                             capture_aligning;
  logic                                             capture_done;
  capture_result_t                                  capture_result;
  logic                                             cap_rd_en;
  logic            [tdv_regs_pkg::CAP_RD_SEL_W-1:0] cap_rd_sel;
  logic            [                   Y_IDX_W-1:0] cap_rd_addr;
  logic            [                 CSAMPLE_W-1:0] cap_rd_data;
  logic                                             cap_read_active;

  logic                                             replay_start;
  logic                                             replay_valid;
  logic                                             replay_ready;
  replay_t                                          replay;

  logic                                             regress_start;
  logic                                             regress_busy;
  problem_e                                         problem;
  dpd_bank_t                                        work;
  logic                                             regress_done;
  logic                                             knot_reject;
  logic            [             UNKNOWN_CNT_W-1:0] regress_size;
  logic            [                 NUM_KNOTS-1:0] trained;
  logic signed     [                 BFP_EXP_W-1:0] col_exp             [MAX_UNKNOWNS];
  logic signed     [                 BFP_EXP_W-1:0] rhs_exp;
  logic                                             load_en;
  logic                                             load_rhs;
  logic            [             UNKNOWN_IDX_W-1:0] load_row;
  logic            [             UNKNOWN_IDX_W-1:0] load_col;
  cgram_t                                           load_data;

  logic                                             adapt_abort;
  logic                                             solver_start;
  logic                                             solver_busy;
  logic            [             UNKNOWN_CNT_W-1:0] solver_size;
  logic                                             solver_done;
  logic                                             solver_reject;
  logic            [             UNKNOWN_IDX_W-1:0] sol_idx;
  csolution_t                                       sol;

  tdv_obs_align u_obs_align (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_abort        (adapt_abort),
      .i_tap_x        (capture_x),
      .i_tap_u        (capture_u),
      .i_tap_valid    (capture_valid),
      .i_tap_bank     (capture_bank),
      .i_obs_tvalid   (i_obs_tvalid),
      .o_obs_tready   (o_obs_tready),
      .i_obs_tdata    (i_obs_tdata),
      .i_cfg          (capture_cfg),
      .i_capture_start(capture_start),
      .o_busy         (capture_busy),
      .o_aligning     (capture_aligning),
      .o_capture_done (capture_done),
      .o_result       (capture_result),
      .i_replay_start (replay_start),
      .o_replay_valid (replay_valid),
      .i_replay_ready (replay_ready),
      .o_replay       (replay),
      .i_rd_en        (cap_rd_en),
      .i_rd_sel       (cap_rd_sel),
      .i_rd_addr      (cap_rd_addr),
      .o_rd_data      (cap_rd_data)
  );

  tdv_regress u_regress (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (regress_start),
      .i_abort            (adapt_abort),
      .i_problem          (problem),
      .i_work             (work),
      .i_cap_len          (capture_cfg.cap_len),
      .i_knot_min_count   (adapt_cfg.knot_min_count),
      .i_knot_min_occupied(adapt_cfg.knot_min_occupied),
      .o_busy             (regress_busy),
      .o_done             (regress_done),
      .o_knot_reject      (knot_reject),
      .o_size             (regress_size),
      .o_trained          (trained),
      .o_col_exp          (col_exp),
      .o_rhs_exp          (rhs_exp),
      .o_replay_start     (replay_start),
      .i_replay_valid     (replay_valid),
      .o_replay_ready     (replay_ready),
      .i_replay           (replay),
      .o_load_en          (load_en),
      .o_load_rhs         (load_rhs),
      .o_load_row         (load_row),
      .o_load_col         (load_col),
      .o_load_data        (load_data)
  );

  tdv_solver u_solver (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load_en  (load_en),
      .i_load_rhs (load_rhs),
      .i_load_row (load_row),
      .i_load_col (load_col),
      .i_load_data(load_data),
      .i_start    (solver_start),
      .i_abort    (adapt_abort),
      .i_size     (solver_size),
      .i_lambda   (adapt_cfg.lambda),
      .i_epsilon  (adapt_cfg.epsilon),
      .i_pivot_min(adapt_cfg.pivot_min),
      .o_busy     (solver_busy),
      .o_done     (solver_done),
      .o_reject   (solver_reject),
      .i_sol_idx  (sol_idx),
      .o_sol      (sol)
  );

  tdv_adapt u_adapt (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_cfg               (adapt_cfg),
      .i_coarse_delay      (capture_cfg.coarse_delay),
      .i_mode              (dpd_mode),
      .i_cmd_start         (cmd_start),
      .i_cmd_stop          (cmd_stop),
      .i_cmd_capture       (cmd_capture),
      .i_banks             (dpd_banks),
      .i_active_bank       (active_bank),
      .i_bank_locked       (bank_locked),
      .i_switch_done       (switch_done),
      .i_switch_timeout    (switch_timeout_evt),
      .i_sw_wr_en          (sw_coef_wr_en),
      .i_sw_wr_bank        (sw_coef_wr_bank),
      .o_coef_wr_en        (adapt_coef_wr_en),
      .o_coef_wr_bank      (adapt_coef_wr_bank),
      .o_coef_wr_index     (adapt_coef_wr_index),
      .o_coef_wr_data      (adapt_coef_wr_data),
      .o_switch_req        (adapt_switch_req),
      .o_capture_start     (capture_start),
      .i_capture_busy      (capture_busy),
      .i_capture_aligning  (capture_aligning),
      .i_capture_done      (capture_done),
      .i_capture_result    (capture_result),
      .i_read_active       (cap_read_active),
      .o_abort             (adapt_abort),
      .o_regress_start     (regress_start),
      .o_problem           (problem),
      .o_work              (work),
      .i_regress_done      (regress_done),
      .i_knot_reject       (knot_reject),
      .i_regress_size      (regress_size),
      .i_trained           (trained),
      .i_col_exp           (col_exp),
      .i_rhs_exp           (rhs_exp),
      .o_solver_start      (solver_start),
      .o_solver_size       (solver_size),
      .o_sol_idx           (sol_idx),
      .i_solver_done       (solver_done),
      .i_solver_reject     (solver_reject),
      .i_sol               (sol),
      .o_step              (adapt_step),
      .o_round_count       (adapt_round_count),
      .o_busy              (adapt_busy),
      .o_unchecked         (adapt_unchecked),
      .o_prev_bank         (adapt_prev_bank),
      .o_phase             (adapt_phase),
      .o_evt_capture_done  (evt_capture_done),
      .o_evt_capture_reject(evt_capture_reject),
      .o_evt_knot_reject   (evt_knot_reject),
      .o_evt_solver_reject (evt_solver_reject),
      .o_evt_round_done    (evt_round_done),
      .o_evt_rollback      (evt_rollback),
      .o_evt_adapt_done    (evt_adapt_done),
      .o_evt_check_failed  (evt_check_failed),
      .o_evt_timeout       (evt_adapt_timeout)
  );

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  tdv_regs u_regs (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_apb_psel           (i_apb_psel),
      .i_apb_penable        (i_apb_penable),
      .i_apb_pwrite         (i_apb_pwrite),
      .i_apb_paddr          (i_apb_paddr),
      .i_apb_pwdata         (i_apb_pwdata),
      .i_apb_pstrb          (i_apb_pstrb),
      .i_apb_pprot          (i_apb_pprot),
      .o_apb_prdata         (o_apb_prdata),
      .o_apb_pready         (o_apb_pready),
      .o_apb_pslverr        (o_apb_pslverr),
      .o_irq                (o_irq),
      .o_intake_cfg         (intake_cfg),
      .o_slot_valid         (slot_valid),
      .o_slot_base          (slot_base),
      .i_slot_busy          (slot_busy),
      .o_lim_clip           (lim_clip),
      .o_lim_bypass         (lim_bypass),
      .o_dpd_mode           (dpd_mode),
      .o_coef_wr_en         (coef_wr_en),
      .o_coef_wr_bank       (coef_wr_bank),
      .o_coef_wr_index      (coef_wr_index),
      .o_coef_wr_data       (coef_wr_data),
      .o_coef_rd_en         (coef_rd_en),
      .o_coef_rd_bank       (coef_rd_bank),
      .o_coef_rd_index      (coef_rd_index),
      .i_coef_rd_data       (coef_rd_data),
      .o_switch_req         (switch_req),
      .o_switch_timeout     (switch_timeout),
      .i_switch_pending     (switch_pending),
      .i_switch_done        (switch_done),
      .i_switch_timeout     (switch_timeout_evt),
      .i_active_bank        (active_bank),
      .i_bank_locked        (bank_locked),
      .i_active_mode        (active_mode),
      .o_kern_wr_en         (kern_wr_en),
      .o_kern_wr_addr       (kern_wr_addr),
      .o_kern_wr_data       (kern_wr_data),
      .i_kern_wr_ready      (kern_wr_ready),
      .i_kern_queue_empty   (kern_queue_empty),
      .o_kern_rd_en         (kern_rd_en),
      .o_kern_rd_addr       (kern_rd_addr),
      .i_kern_rd_valid      (kern_rd_valid),
      .i_kern_rd_data       (kern_rd_data),
      .i_buf_state          (buf_state),
      .i_fill_ptr           (fill_ptr),
      .i_reduce_ptr         (reduce_ptr),
      .i_drain_ptr          (drain_ptr),
      .i_timestamp          (timestamp),
      .i_evt_early_last     (evt_early_last),
      .i_evt_late_last      (evt_late_last),
      .i_evt_late_beat      (evt_late_beat),
      .i_evt_bad_code       (evt_bad_code),
      .i_evt_symbol_in      (evt_symbol_in),
      .i_evt_kernel_invalid (evt_kernel_invalid),
      .i_evt_underflow      (evt_underflow),
      .i_evt_size_change    (evt_size_change),
      .i_evt_symbol_out     (evt_symbol_out),
      .i_tr_stat_valid      (tr_stat_valid),
      .i_tr_stat_passes     (tr_stat_passes),
      .i_tr_stat_exit       (tr_stat_exit),
      .i_tr_stat_peak_before(tr_stat_peak_before),
      .i_tr_stat_peak_after (tr_stat_peak_after),
      .i_evt_tr_deadline    (evt_tr_deadline),
      .i_adapt_coef_wr_en   (adapt_coef_wr_en),
      .i_adapt_coef_wr_bank (adapt_coef_wr_bank),
      .i_adapt_coef_wr_index(adapt_coef_wr_index),
      .i_adapt_coef_wr_data (adapt_coef_wr_data),
      .i_adapt_switch_req   (adapt_switch_req),
      .o_sw_coef_wr_en      (sw_coef_wr_en),
      .o_sw_coef_wr_bank    (sw_coef_wr_bank),
      .o_adapt_cfg          (adapt_cfg),
      .o_capture_cfg        (capture_cfg),
      .o_cmd_start          (cmd_start),
      .o_cmd_stop           (cmd_stop),
      .o_cmd_capture        (cmd_capture),
      .i_adapt_step         (adapt_step),
      .i_adapt_round_count  (adapt_round_count),
      .i_adapt_busy         (adapt_busy),
      .i_adapt_unchecked    (adapt_unchecked),
      .i_adapt_prev_bank    (adapt_prev_bank),
      .i_adapt_phase        (adapt_phase),
      .i_evt_capture_done   (evt_capture_done),
      .i_evt_capture_reject (evt_capture_reject),
      .i_evt_knot_reject    (evt_knot_reject),
      .i_evt_solver_reject  (evt_solver_reject),
      .i_evt_round_done     (evt_round_done),
      .i_evt_rollback       (evt_rollback),
      .i_evt_adapt_done     (evt_adapt_done),
      .i_evt_check_failed   (evt_check_failed),
      .i_evt_adapt_timeout  (evt_adapt_timeout),
      .i_capture_busy       (capture_busy),
      .i_capture_done       (capture_done),
      .i_capture_result     (capture_result),
      .o_cap_rd_en          (cap_rd_en),
      .o_cap_rd_sel         (cap_rd_sel),
      .o_cap_rd_addr        (cap_rd_addr),
      .i_cap_rd_data        (cap_rd_data),
      .o_cap_read_active    (cap_read_active)
  );


  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  // DPD output pairs in the order they left the datapath, each to be seen
  // exactly once on the taps and the DAC stream
  dac_entry_t tap_order          [$];
  dac_entry_t tap_expected;
  logic       tap_expected_valid;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      tap_order.delete();
    end else begin
      if (dac_transfer && tap_order.size() > 0) begin
        void'(tap_order.pop_front());
      end
      if (tap_valid) begin
        tap_order.push_back('{bank: tap_bank, marker: tap_marker, x: tap_x, u: tap_u});
      end
    end
  end

  always_comb begin
    tap_expected_valid = tap_order.size() > 0;
    tap_expected       = tap_expected_valid ? tap_order[0] : '0;
  end

  a_reset_quiet :
  assert property (@(posedge i_clk)
      !i_rst_n |=> !o_in_tready && !o_obs_tready && !o_dac_tvalid && !o_apb_pready);
  a_dac_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_dac_tvalid && !i_dac_tready) |=> $stable(
      o_dac_tdata
  ) && $stable(
      o_dac_tuser
  ));
  a_dac_valid_late_after_reset :
  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |=> !o_dac_tvalid);
  a_dac_valid_out_of_reset :
  assert property (@(posedge i_clk) $past(
      i_rst_n, 2
  ) && $past(
      i_rst_n
  ) && i_rst_n |-> o_dac_tvalid);
  a_dac_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dac_tvalid |=> o_dac_tvalid);
  a_dac_enable_from_dpd :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tap_valid == tx_enable);
  a_tap_pair_on_transfer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dac_transfer |-> tap_expected_valid && (dac_head == tap_expected));
  a_tr_idle_after_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !tr_busy);
  a_regress_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) regress_start |-> !regress_busy);
  a_solver_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_en |-> !solver_busy);
  a_solver_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) solver_start |-> !solver_busy);
  a_obs_ready_out_of_reset :
  assert property (@(posedge i_clk) $past(i_rst_n) && i_rst_n |-> o_obs_tready);
`endif

endmodule
