// =============================================================================
// tdv_regs_shell.sv : register file netlist behind the RTL ports
// =============================================================================
module tdv_regs
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;
  import tdv_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // APB4 completer
    input  logic                  i_apb_psel,
    input  logic                  i_apb_penable,
    input  logic                  i_apb_pwrite,
    input  logic [APB_ADDR_W-1:0] i_apb_paddr,
    input  logic [APB_DATA_W-1:0] i_apb_pwdata,
    input  logic [APB_STRB_W-1:0] i_apb_pstrb,
    input  logic [APB_PROT_W-1:0] i_apb_pprot,
    output logic [APB_DATA_W-1:0] o_apb_prdata,
    output logic                  o_apb_pready,
    output logic                  o_apb_pslverr,

    output logic o_irq,

    // Intake and kernel slots
    output intake_cfg_t                     o_intake_cfg,
    output logic        [    NUM_SLOTS-1:0] o_slot_valid,
    output logic        [KERNEL_BASE_W-1:0] o_slot_base [NUM_SLOTS],
    input  logic        [    NUM_SLOTS-1:0] i_slot_busy,

    // Limiter
    output logic [LEVEL_W-1:0] o_lim_clip,
    output logic               o_lim_bypass,

    // DPD banks and switch
    output dpd_mode_e                     o_dpd_mode,
    output logic                          o_coef_wr_en,
    output logic                          o_coef_wr_bank,
    output logic      [ BANK_INDEX_W-1:0] o_coef_wr_index,
    output logic      [   APB_DATA_W-1:0] o_coef_wr_data,
    output logic                          o_coef_rd_en,
    output logic                          o_coef_rd_bank,
    output logic      [ BANK_INDEX_W-1:0] o_coef_rd_index,
    // Bank words carry at most 20 bits, the rest is not read
    input  logic      [   APB_DATA_W-1:0] i_coef_rd_data,
    output logic                          o_switch_req,
    output logic      [   APB_DATA_W-1:0] o_switch_timeout,
    input  logic                          i_switch_pending,
    input  logic                          i_switch_done,
    input  logic                          i_switch_timeout,
    input  logic                          i_active_bank,
    input  logic      [DPD_NUM_BANKS-1:0] i_bank_locked,
    input  dpd_mode_e                     i_active_mode,

    // Kernel store
    output logic                     o_kern_wr_en,
    output logic [KERNEL_ADDR_W-1:0] o_kern_wr_addr,
    output logic [    CSAMPLE_W-1:0] o_kern_wr_data,
    input  logic                     i_kern_wr_ready,
    input  logic                     i_kern_queue_empty,
    output logic                     o_kern_rd_en,
    output logic [KERNEL_ADDR_W-1:0] o_kern_rd_addr,
    input  logic                     i_kern_rd_valid,
    input  logic [    CSAMPLE_W-1:0] i_kern_rd_data,

    // Buffer state and time base
    input buf_state_e                 i_buf_state [NUM_BUFFERS],
    input logic       [BUF_IDX_W-1:0] i_fill_ptr,
    input logic       [BUF_IDX_W-1:0] i_reduce_ptr,
    input logic       [BUF_IDX_W-1:0] i_drain_ptr,
    input logic       [   TIME_W-1:0] i_timestamp,

    // Events
    input logic i_evt_early_last,
    input logic i_evt_late_last,
    input logic i_evt_late_beat,
    input logic i_evt_bad_code,
    input logic i_evt_symbol_in,
    input logic i_evt_kernel_invalid,
    input logic i_evt_underflow,
    input logic i_evt_size_change,
    input logic i_evt_symbol_out,

    // TR statistics of the last reduced symbol
    input logic                 i_tr_stat_valid,
    input logic [   PASS_W-1:0] i_tr_stat_passes,
    input logic [TR_EXIT_W-1:0] i_tr_stat_exit,
    input logic [ SAMPLE_W-1:0] i_tr_stat_peak_before,
    input logic [ SAMPLE_W-1:0] i_tr_stat_peak_after,
    input logic                 i_evt_tr_deadline,

    // Sequencer writes, switch requests and status
    input  logic                            i_adapt_coef_wr_en,
    input  logic                            i_adapt_coef_wr_bank,
    input  logic         [BANK_INDEX_W-1:0] i_adapt_coef_wr_index,
    input  logic         [ COEF_DATA_W-1:0] i_adapt_coef_wr_data,
    input  logic                            i_adapt_switch_req,
    output logic                            o_sw_coef_wr_en,
    output logic                            o_sw_coef_wr_bank,
    output adapt_cfg_t                      o_adapt_cfg,
    output capture_cfg_t                    o_capture_cfg,
    output logic                            o_cmd_start,
    output logic                            o_cmd_stop,
    output logic                            o_cmd_capture,
    input  adapt_step_e                     i_adapt_step,
    input  logic         [    ROUNDS_W-1:0] i_adapt_round_count,
    input  logic                            i_adapt_busy,
    input  logic                            i_adapt_unchecked,
    input  logic                            i_adapt_prev_bank,
    input  adapt_phase_e                    i_adapt_phase,
    input  logic                            i_evt_capture_done,
    input  logic                            i_evt_capture_reject,
    input  logic                            i_evt_knot_reject,
    input  logic                            i_evt_solver_reject,
    input  logic                            i_evt_round_done,
    input  logic                            i_evt_rollback,
    input  logic                            i_evt_adapt_done,
    input  logic                            i_evt_check_failed,
    input  logic                            i_evt_adapt_timeout,

    // Capture results and readback
    input  logic                               i_capture_busy,
    input  logic                               i_capture_done,
    input  capture_result_t                    i_capture_result,
    output logic                               o_cap_rd_en,
    output logic            [CAP_RD_SEL_W-1:0] o_cap_rd_sel,
    output logic            [     Y_IDX_W-1:0] o_cap_rd_addr,
    input  logic            [  APB_DATA_W-1:0] i_cap_rd_data,
    output logic                               o_cap_read_active
);

  localparam int STATE_W = $bits(buf_state_e);

  logic [NUM_SLOTS*KERNEL_BASE_W-1:0] slot_base_flat;
  logic [NUM_BUFFERS*STATE_W-1:0] buf_state_flat;

  // ---------------------------------------------------------------------------
  // Array ports
  // ---------------------------------------------------------------------------
  // Synthesis packs an unpacked array port with element 0 in the top bits.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assign o_slot_base[slot] = slot_base_flat[(NUM_SLOTS-1-slot)*KERNEL_BASE_W+:KERNEL_BASE_W];
  end

  for (genvar index = 0; index < NUM_BUFFERS; index++) begin : g_buffer
    assign buf_state_flat[(NUM_BUFFERS-1-index)*STATE_W+:STATE_W] = i_buf_state[index];
  end

  tdv_regs_netlist u_netlist (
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
      .o_intake_cfg         (o_intake_cfg),
      .o_slot_valid         (o_slot_valid),
      .o_slot_base          (slot_base_flat),
      .i_slot_busy          (i_slot_busy),
      .o_lim_clip           (o_lim_clip),
      .o_lim_bypass         (o_lim_bypass),
      .o_dpd_mode           (o_dpd_mode),
      .o_coef_wr_en         (o_coef_wr_en),
      .o_coef_wr_bank       (o_coef_wr_bank),
      .o_coef_wr_index      (o_coef_wr_index),
      .o_coef_wr_data       (o_coef_wr_data),
      .o_coef_rd_en         (o_coef_rd_en),
      .o_coef_rd_bank       (o_coef_rd_bank),
      .o_coef_rd_index      (o_coef_rd_index),
      .i_coef_rd_data       (i_coef_rd_data),
      .o_switch_req         (o_switch_req),
      .o_switch_timeout     (o_switch_timeout),
      .i_switch_pending     (i_switch_pending),
      .i_switch_done        (i_switch_done),
      .i_switch_timeout     (i_switch_timeout),
      .i_active_bank        (i_active_bank),
      .i_bank_locked        (i_bank_locked),
      .i_active_mode        (i_active_mode),
      .o_kern_wr_en         (o_kern_wr_en),
      .o_kern_wr_addr       (o_kern_wr_addr),
      .o_kern_wr_data       (o_kern_wr_data),
      .i_kern_wr_ready      (i_kern_wr_ready),
      .i_kern_queue_empty   (i_kern_queue_empty),
      .o_kern_rd_en         (o_kern_rd_en),
      .o_kern_rd_addr       (o_kern_rd_addr),
      .i_kern_rd_valid      (i_kern_rd_valid),
      .i_kern_rd_data       (i_kern_rd_data),
      .i_buf_state          (buf_state_flat),
      .i_fill_ptr           (i_fill_ptr),
      .i_reduce_ptr         (i_reduce_ptr),
      .i_drain_ptr          (i_drain_ptr),
      .i_timestamp          (i_timestamp),
      .i_evt_early_last     (i_evt_early_last),
      .i_evt_late_last      (i_evt_late_last),
      .i_evt_late_beat      (i_evt_late_beat),
      .i_evt_bad_code       (i_evt_bad_code),
      .i_evt_symbol_in      (i_evt_symbol_in),
      .i_evt_kernel_invalid (i_evt_kernel_invalid),
      .i_evt_underflow      (i_evt_underflow),
      .i_evt_size_change    (i_evt_size_change),
      .i_evt_symbol_out     (i_evt_symbol_out),
      .i_tr_stat_valid      (i_tr_stat_valid),
      .i_tr_stat_passes     (i_tr_stat_passes),
      .i_tr_stat_exit       (i_tr_stat_exit),
      .i_tr_stat_peak_before(i_tr_stat_peak_before),
      .i_tr_stat_peak_after (i_tr_stat_peak_after),
      .i_evt_tr_deadline    (i_evt_tr_deadline),
      .i_adapt_coef_wr_en   (i_adapt_coef_wr_en),
      .i_adapt_coef_wr_bank (i_adapt_coef_wr_bank),
      .i_adapt_coef_wr_index(i_adapt_coef_wr_index),
      .i_adapt_coef_wr_data (i_adapt_coef_wr_data),
      .i_adapt_switch_req   (i_adapt_switch_req),
      .o_sw_coef_wr_en      (o_sw_coef_wr_en),
      .o_sw_coef_wr_bank    (o_sw_coef_wr_bank),
      .o_adapt_cfg          (o_adapt_cfg),
      .o_capture_cfg        (o_capture_cfg),
      .o_cmd_start          (o_cmd_start),
      .o_cmd_stop           (o_cmd_stop),
      .o_cmd_capture        (o_cmd_capture),
      .i_adapt_step         (i_adapt_step),
      .i_adapt_round_count  (i_adapt_round_count),
      .i_adapt_busy         (i_adapt_busy),
      .i_adapt_unchecked    (i_adapt_unchecked),
      .i_adapt_prev_bank    (i_adapt_prev_bank),
      .i_adapt_phase        (i_adapt_phase),
      .i_evt_capture_done   (i_evt_capture_done),
      .i_evt_capture_reject (i_evt_capture_reject),
      .i_evt_knot_reject    (i_evt_knot_reject),
      .i_evt_solver_reject  (i_evt_solver_reject),
      .i_evt_round_done     (i_evt_round_done),
      .i_evt_rollback       (i_evt_rollback),
      .i_evt_adapt_done     (i_evt_adapt_done),
      .i_evt_check_failed   (i_evt_check_failed),
      .i_evt_adapt_timeout  (i_evt_adapt_timeout),
      .i_capture_busy       (i_capture_busy),
      .i_capture_done       (i_capture_done),
      .i_capture_result     (i_capture_result),
      .o_cap_rd_en          (o_cap_rd_en),
      .o_cap_rd_sel         (o_cap_rd_sel),
      .o_cap_rd_addr        (o_cap_rd_addr),
      .i_cap_rd_data        (i_cap_rd_data),
      .o_cap_read_active    (o_cap_read_active)
  );

endmodule
