// =============================================================================
// tdv_regs.sv : APB4 register file and kernel load port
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [   APB_DATA_W-1:0] i_coef_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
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

  localparam int COUNTER_IDX_W = 3;
  localparam int COEF_SIGN_BIT = COEF_W - 1;

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------
  reg_sel_t                      sel;
  logic     [ COUNTER_IDX_W-1:0] counter_index;
  logic     [    SLOT_IDX_W-1:0] slot_number;
  logic                          bank_select;
  logic     [  BANK_INDEX_W-1:0] bank_index;

  logic                          start;
  logic                          complete;
  logic                          commit;
  logic                          wr_commit;

  logic                          active_r;
  logic                          active_nxt;
  logic                          pready_r;
  logic                          pready_nxt;
  logic                          error_r;
  logic                          error_nxt;
  logic                          pslverr_r;
  logic                          pslverr_nxt;
  logic     [    APB_DATA_W-1:0] prdata_r;
  logic     [    APB_DATA_W-1:0] prdata_nxt;
  logic                          coef_wait_r;
  logic                          coef_wait_nxt;
  logic                          kern_wait_r;
  logic                          kern_wait_nxt;
  logic                          refused_r;
  logic                          refused_nxt;

  logic                          addr_error;
  logic                          strb_error;
  logic                          readonly_error;
  logic                          range_error;
  logic                          bank_error;
  logic                          request_error;
  logic                          base_error;
  logic                          kernel_error;
  logic                          read_error;
  logic                          write_error;
  logic                          access_error;
  logic                          coef_rd_issue;
  logic                          kern_issue;
  logic                          cap_rd_issue;
  logic                          kern_rd_issue;
  logic                          kern_rd_wait_r;
  logic                          kern_rd_wait_nxt;
  logic     [CAP_RD_LATENCY-1:0] cap_wait_r;
  logic     [CAP_RD_LATENCY-1:0] cap_wait_nxt;
  logic                          adapt_readonly;
  logic                          adapt_range_error;
  logic                          adapt_cap_read;
  logic                          adapt_cap_error;
  logic     [    APB_DATA_W-1:0] adapt_value;
  logic                          apb_coef_wr_en;
  logic                          apb_switch_req;

  ctrl_t                         ctrl_r;
  ctrl_t                         ctrl_nxt;
  frame_t                        frame_r;
  frame_t                        frame_nxt;
  tr_cfg_t                       tr_cfg_r;
  tr_cfg_t                       tr_cfg_nxt;
  logic     [       LEVEL_W-1:0] tr_clip_r;
  logic     [       LEVEL_W-1:0] tr_clip_nxt;
  logic     [       LEVEL_W-1:0] lim_clip_r;
  logic     [       LEVEL_W-1:0] lim_clip_nxt;
  logic     [    APB_DATA_W-1:0] switch_timeout_r;
  logic     [    APB_DATA_W-1:0] switch_timeout_nxt;
  logic     [ KERNEL_ADDR_W-1:0] kaddr_r;
  logic     [ KERNEL_ADDR_W-1:0] kaddr_nxt;

  ctrl_t                         wr_ctrl;
  frame_t                        wr_frame;
  tr_cfg_t                       wr_tr_cfg;
  logic                          adaptive;
  logic                          switch_transition;

  logic     [      STATUS_W-1:0] status;
  logic     [      STATUS_W-1:0] irq_mask;
  logic     [      STATUS_W-1:0] status_event;
  logic                          kernel_refused;
  logic     [  NUM_COUNTERS-1:0] count_event;
  logic     [     COUNTER_W-1:0] count              [NUM_COUNTERS];

  logic     [     NUM_SLOTS-1:0] slot_valid;
  logic     [ KERNEL_BASE_W-1:0] slot_base          [   NUM_SLOTS];
  logic     [     NUM_SLOTS-1:0] base_locked;
  logic                          kaddr_blocked;

  logic     [    APB_DATA_W-1:0] read_value;
  logic     [    APB_DATA_W-1:0] coef_value;
  logic     [    APB_DATA_W-1:0] tr_stat0_r;
  logic     [    APB_DATA_W-1:0] tr_stat1_r;

  // ---------------------------------------------------------------------------
  // Address decode
  // ---------------------------------------------------------------------------
  assign counter_index = i_apb_paddr[BANK_INDEX_LSB+:COUNTER_IDX_W];
  assign slot_number    = i_apb_paddr[BANK_INDEX_LSB+:SLOT_IDX_W];
  assign bank_select   = i_apb_paddr[BANK_SELECT_BIT];
  assign bank_index    = i_apb_paddr[BANK_INDEX_LSB+:BANK_INDEX_W];

  always_comb begin
    sel = SEL_NONE;
    if (i_apb_paddr[1:0] == 2'b00) begin
      case (i_apb_paddr)
        ADDR_ID:             sel = SEL_ID;
        ADDR_CTRL:           sel = SEL_CTRL;
        ADDR_FRAME:          sel = SEL_FRAME;
        ADDR_TR_CFG:         sel = SEL_TR_CFG;
        ADDR_TR_CLIP:        sel = SEL_TR_CLIP;
        ADDR_LIM_CLIP:       sel = SEL_LIM_CLIP;
        ADDR_DPD_SWITCH:     sel = SEL_DPD_SWITCH;
        ADDR_SWITCH_TIMEOUT: sel = SEL_SWITCH_TIMEOUT;
        ADDR_STATUS:         sel = SEL_STATUS;
        ADDR_IRQ_MASK:       sel = SEL_IRQ_MASK;
        ADDR_IRQ_STATUS:     sel = SEL_IRQ_STATUS;
        ADDR_BUF_STATE:      sel = SEL_BUF_STATE;
        ADDR_TIMESTAMP:      sel = SEL_TIMESTAMP;
        ADDR_TR_STAT0:       sel = SEL_TR_STAT;
        ADDR_TR_STAT1:       sel = SEL_TR_STAT;
        ADDR_KADDR:          sel = SEL_KADDR;
        ADDR_KDATA:          sel = SEL_KDATA;
        ADDR_KSTATUS:        sel = SEL_KSTATUS;
        default:             sel = SEL_NONE;
      endcase

      if (i_apb_paddr >= ADDR_CNT_FIRST && i_apb_paddr <= ADDR_CNT_LAST) begin
        sel = SEL_COUNTER;
      end
      if (i_apb_paddr >= ADDR_SLOT_FIRST && i_apb_paddr <= ADDR_SLOT_LAST) begin
        sel = SEL_SLOT;
      end
      if (i_apb_paddr >= ADDR_ADAPT_FIRST && i_apb_paddr <= ADDR_ADAPT_LAST) begin
        sel = SEL_ADAPT;
      end
      if (i_apb_paddr[BANK_WINDOW_MSB:BANK_WINDOW_LSB] == 2'b01 && bank_index <= SCALE_INDEX) begin
        sel = SEL_BANK;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write data fields
  // ---------------------------------------------------------------------------
  assign wr_ctrl = '{
          lim_bypass: i_apb_pwdata[CTRL_LIM_BYPASS_BIT],
          sb_override: i_apb_pwdata[CTRL_SB_OVERRIDE_BIT],
          tr_en: i_apb_pwdata[CTRL_TR_EN_BIT],
          dpd_mode: i_apb_pwdata[CTRL_DPD_MODE_LSB+:2]
      };
  assign wr_frame = '{
          guard: i_apb_pwdata[FRAME_GUARD_LSB+:GUARD_CODE_W],
          size: i_apb_pwdata[FRAME_SIZE_LSB+:SIZE_CODE_W]
      };
  assign wr_tr_cfg = '{
          step_gain: i_apb_pwdata[TR_CFG_STEP_GAIN_LSB+:16],
          reserve: i_apb_pwdata[TR_CFG_RESERVE_LSB+:RESERVE_W],
          passes: i_apb_pwdata[TR_CFG_PASSES_LSB+:PASS_W]
      };

  assign adaptive = ctrl_r.dpd_mode == DPD_ADAPTIVE;
  assign switch_transition = &i_bank_locked && !i_switch_pending;

  // ---------------------------------------------------------------------------
  // Access checks
  // ---------------------------------------------------------------------------
  always_comb begin
    addr_error     = sel == SEL_NONE;
    strb_error     = i_apb_pstrb != '1;
    readonly_error = 1'b0;
    range_error    = 1'b0;
    bank_error     = 1'b0;
    request_error  = 1'b0;
    base_error     = 1'b0;
    kernel_error   = 1'b0;

    case (sel)
      SEL_ID, SEL_IRQ_STATUS, SEL_BUF_STATE, SEL_TIMESTAMP, SEL_COUNTER, SEL_TR_STAT, SEL_KSTATUS: begin
        readonly_error = 1'b1;
      end
      SEL_CTRL: begin
        range_error = wr_ctrl.dpd_mode == DPD_MODE_ILLEGAL;
      end
      SEL_FRAME: begin
        range_error = wr_frame.size > SIZE_MAX || wr_frame.guard == GUARD_INVALID;
      end
      SEL_TR_CFG: begin
        range_error = wr_tr_cfg.passes < PASSES_MIN ||
            wr_tr_cfg.passes > PASSES_MAX || wr_tr_cfg.reserve > RESERVE_MAX;
      end
      SEL_KADDR: begin
        range_error = i_apb_pwdata > KADDR_MAX;
      end
      SEL_DPD_SWITCH: begin
        request_error = i_apb_pwdata[SWITCH_REQ_BIT] && (i_switch_pending || switch_transition || adaptive);
      end
      SEL_KDATA: begin
        kernel_error = kaddr_blocked;
      end
      SEL_SLOT: begin
        base_error = base_locked[slot_number] &&
            i_apb_pwdata[SLOT_BASE_LSB+:KERNEL_BASE_W] != slot_base[slot_number];
      end
      SEL_BANK: begin
        bank_error = i_bank_locked[bank_select] || adaptive;
      end
      SEL_ADAPT: begin
        readonly_error = adapt_readonly;
        range_error    = adapt_range_error;
      end
      default: begin
      end
    endcase

    read_error = addr_error || (adapt_cap_error && sel == SEL_ADAPT);
    write_error = addr_error || strb_error || readonly_error || range_error || bank_error ||
        request_error || base_error || kernel_error;
    access_error = i_apb_pwrite ? write_error : read_error;
  end

  // ---------------------------------------------------------------------------
  // Transfer control
  // ---------------------------------------------------------------------------
  // A transfer is decided in its first selected cycle and completes on the
  // edge at which PREADY is high, where writes take effect. The decision is
  // normally made in the setup phase, but an access phase that finds the
  // completer idle (one left over from a reset) is decided the same way.
  assign start = i_apb_psel && !active_r;
  assign complete = i_apb_psel && i_apb_penable && pready_r;
  assign commit = complete && !error_r;
  assign wr_commit = commit && i_apb_pwrite;

  assign coef_rd_issue = start && !i_apb_pwrite && sel == SEL_BANK;
  // Each issue takes only the checks of its own direction, which keeps the
  // write checks off the address-to-output paths of reads.
  assign kern_issue = start && i_apb_pwrite && sel == SEL_KDATA && !write_error;
  assign kern_rd_issue = start && !i_apb_pwrite && sel == SEL_KDATA && !read_error;
  assign cap_rd_issue = start && !i_apb_pwrite && sel == SEL_ADAPT && adapt_cap_read && !read_error;

  always_comb begin
    active_nxt       = (start || active_r) && !pready_r;
    pready_nxt       = 1'b0;
    error_nxt        = error_r;
    refused_nxt      = refused_r;
    prdata_nxt       = prdata_r;
    coef_wait_nxt    = coef_rd_issue;
    kern_wait_nxt    = o_kern_wr_en && !i_kern_wr_ready;
    cap_wait_nxt     = {cap_wait_r[CAP_RD_LATENCY-2:0], cap_rd_issue};
    kern_rd_wait_nxt = (kern_rd_issue || kern_rd_wait_r) && !i_kern_rd_valid;

    if (start) begin
      pready_nxt  = !(coef_rd_issue || cap_rd_issue || kern_rd_issue ||
          (kern_issue && !i_kern_wr_ready));
      error_nxt = access_error;
      refused_nxt = i_apb_pwrite && sel == SEL_KDATA && kernel_error && !strb_error;
      prdata_nxt = (i_apb_pwrite || access_error) ? '0 : read_value;
    end else if (coef_wait_r) begin
      pready_nxt = 1'b1;
      prdata_nxt = coef_value;
    end else if (kern_rd_wait_r && i_kern_rd_valid) begin
      pready_nxt = 1'b1;
      prdata_nxt = i_kern_rd_data;
    end else if (cap_wait_r[CAP_RD_LATENCY-1]) begin
      pready_nxt = 1'b1;
      prdata_nxt = i_cap_rd_data;
    end else if (kern_wait_r) begin
      pready_nxt = i_kern_wr_ready;
    end

    pslverr_nxt = pready_nxt && error_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r    <= 1'b0;
      pready_r    <= 1'b0;
      error_r     <= 1'b0;
      pslverr_r   <= 1'b0;
      refused_r   <= 1'b0;
      prdata_r    <= '0;
      coef_wait_r <= 1'b0;
      kern_wait_r <= 1'b0;
    end else begin
      active_r    <= active_nxt;
      pready_r    <= pready_nxt;
      error_r     <= error_nxt;
      pslverr_r   <= pslverr_nxt;
      refused_r   <= refused_nxt;
      prdata_r    <= prdata_nxt;
      coef_wait_r <= coef_wait_nxt;
      kern_wait_r <= kern_wait_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_wait_r     <= '0;
      kern_rd_wait_r <= 1'b0;
    end else begin
      cap_wait_r     <= cap_wait_nxt;
      kern_rd_wait_r <= kern_rd_wait_nxt;
    end
  end

  assign o_apb_pready  = pready_r;
  assign o_apb_pslverr = pslverr_r;
  assign o_apb_prdata  = prdata_r;

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------
  always_comb begin
    ctrl_nxt           = ctrl_r;
    frame_nxt          = frame_r;
    tr_cfg_nxt         = tr_cfg_r;
    tr_clip_nxt        = tr_clip_r;
    lim_clip_nxt       = lim_clip_r;
    switch_timeout_nxt = switch_timeout_r;
    kaddr_nxt          = kaddr_r;

    if (wr_commit) begin
      case (sel)
        SEL_CTRL:           ctrl_nxt = wr_ctrl;
        SEL_FRAME:          frame_nxt = wr_frame;
        SEL_TR_CFG:         tr_cfg_nxt = wr_tr_cfg;
        SEL_TR_CLIP:        tr_clip_nxt = i_apb_pwdata[LEVEL_W-1:0];
        SEL_LIM_CLIP:       lim_clip_nxt = i_apb_pwdata[LEVEL_W-1:0];
        SEL_SWITCH_TIMEOUT: switch_timeout_nxt = i_apb_pwdata;
        SEL_KADDR:          kaddr_nxt = i_apb_pwdata[KERNEL_ADDR_W-1:0];
        default:            ;
      endcase
    end

    // Both a stored and a returned sample step the address
    if (commit && sel == SEL_KDATA) begin
      kaddr_nxt = kaddr_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctrl_r           <= CTRL_RESET;
      frame_r          <= FRAME_RESET;
      tr_cfg_r         <= TR_CFG_RESET;
      tr_clip_r        <= TR_CLIP_RESET;
      lim_clip_r       <= LIM_CLIP_RESET;
      switch_timeout_r <= SWITCH_TIMEOUT_RESET;
      kaddr_r          <= '0;
    end else begin
      ctrl_r           <= ctrl_nxt;
      frame_r          <= frame_nxt;
      tr_cfg_r         <= tr_cfg_nxt;
      tr_clip_r        <= tr_clip_nxt;
      lim_clip_r       <= lim_clip_nxt;
      switch_timeout_r <= switch_timeout_nxt;
      kaddr_r          <= kaddr_nxt;
    end
  end

  // ---------------------------------------------------------------------------
  // Kernel slots
  // ---------------------------------------------------------------------------
  tdv_regs_slots u_slots (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_wr_en           (wr_commit && sel == SEL_SLOT),
      .i_wr_index        (slot_number),
      .i_wr_base         (i_apb_pwdata[SLOT_BASE_LSB+:KERNEL_BASE_W]),
      .i_wr_valid        (i_apb_pwdata[SLOT_VALID_BIT]),
      .i_slot_busy       (i_slot_busy),
      .i_kern_queue_empty(i_kern_queue_empty),
      .i_kaddr           (kaddr_r),
      .o_slot_valid      (slot_valid),
      .o_slot_base       (slot_base),
      .o_base_locked     (base_locked),
      .o_kaddr_blocked   (kaddr_blocked)
  );

  // ---------------------------------------------------------------------------
  // Status, interrupt and counters
  // ---------------------------------------------------------------------------
  assign kernel_refused = complete && refused_r;

  always_comb begin
    status_event                    = '0;
    status_event[ST_IN_EARLY_LAST]  = i_evt_early_last;
    status_event[ST_IN_LATE_LAST]   = i_evt_late_last;
    status_event[ST_IN_BAD_CODE]    = i_evt_bad_code;
    status_event[ST_UNDERFLOW]      = i_evt_underflow;
    status_event[ST_SIZE_CHANGE]    = i_evt_size_change;
    status_event[ST_SWITCH_DONE]    = i_switch_done;
    status_event[ST_SWITCH_TIMEOUT] = i_switch_timeout;
    status_event[ST_KERNEL_INVALID] = i_evt_kernel_invalid;
    status_event[ST_KERNEL_REFUSED] = kernel_refused;
    status_event[ST_TR_DEADLINE]    = i_evt_tr_deadline;
    status_event[ST_CAPTURE_DONE]   = i_evt_capture_done;
    status_event[ST_CAPTURE_REJECT] = i_evt_capture_reject;
    status_event[ST_KNOT_REJECT]    = i_evt_knot_reject;
    status_event[ST_SOLVER_REJECT]  = i_evt_solver_reject;
    status_event[ST_ROUND_DONE]     = i_evt_round_done;
    status_event[ST_ROLLBACK]       = i_evt_rollback;
    status_event[ST_ADAPT_DONE]     = i_evt_adapt_done;
    status_event[ST_CHECK_FAILED]   = i_evt_check_failed;
    status_event[ST_ADAPT_TIMEOUT]  = i_evt_adapt_timeout;

    count_event                     = '0;
    count_event[CNT_SYM_IN]         = i_evt_symbol_in;
    count_event[CNT_SYM_OUT]        = i_evt_symbol_out;
    count_event[CNT_EARLY_LAST]     = i_evt_early_last;
    count_event[CNT_LATE_BEATS]     = i_evt_late_beat;
    count_event[CNT_BAD_CODE]       = i_evt_bad_code;
    count_event[CNT_UNDERFLOW]      = i_evt_underflow;
    count_event[CNT_SWITCH]         = i_switch_done;
  end

  tdv_regs_status #(
      .DEFINED(STATUS_DEFINED)
  ) u_status (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_event       (status_event),
      .i_clear_en    (wr_commit && sel == SEL_STATUS),
      .i_clear_mask  (i_apb_pwdata),
      .i_mask_wr_en  (wr_commit && sel == SEL_IRQ_MASK),
      .i_mask_wr_data(i_apb_pwdata),
      .o_status      (status),
      .o_mask        (irq_mask),
      .o_irq         (o_irq)
  );

  tdv_regs_counters #(
      .NUM    (NUM_COUNTERS),
      .COUNT_W(COUNTER_W)
  ) u_counters (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_event(count_event),
      .o_count(count)
  );

  // ---------------------------------------------------------------------------
  // TR statistics
  // ---------------------------------------------------------------------------
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tr_stat0_r <= '0;
      tr_stat1_r <= '0;
    end else if (i_tr_stat_valid) begin
      tr_stat0_r                                    <= '0;
      tr_stat0_r[TR_STAT_PASSES_LSB+:PASS_W]        <= i_tr_stat_passes;
      tr_stat0_r[TR_STAT_EXIT_LSB+:TR_EXIT_W]       <= i_tr_stat_exit;
      tr_stat1_r[TR_STAT_PEAK_BEFORE_LSB+:SAMPLE_W] <= i_tr_stat_peak_before;
      tr_stat1_r[TR_STAT_PEAK_AFTER_LSB+:SAMPLE_W]  <= i_tr_stat_peak_after;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  always_comb begin
    read_value = '0;
    case (sel)
      SEL_ID:             read_value = ID_VALUE;
      SEL_CTRL: begin
        read_value[CTRL_DPD_MODE_LSB+:2] = ctrl_r.dpd_mode;
        read_value[CTRL_TR_EN_BIT]       = ctrl_r.tr_en;
        read_value[CTRL_SB_OVERRIDE_BIT] = ctrl_r.sb_override;
        read_value[CTRL_LIM_BYPASS_BIT]  = ctrl_r.lim_bypass;
      end
      SEL_FRAME: begin
        read_value[FRAME_SIZE_LSB+:SIZE_CODE_W]   = frame_r.size;
        read_value[FRAME_GUARD_LSB+:GUARD_CODE_W] = frame_r.guard;
      end
      SEL_TR_CFG: begin
        read_value[TR_CFG_PASSES_LSB+:PASS_W]     = tr_cfg_r.passes;
        read_value[TR_CFG_RESERVE_LSB+:RESERVE_W] = tr_cfg_r.reserve;
        read_value[TR_CFG_STEP_GAIN_LSB+:16]      = tr_cfg_r.step_gain;
      end
      SEL_TR_CLIP:        read_value[LEVEL_W-1:0] = tr_clip_r;
      SEL_LIM_CLIP:       read_value[LEVEL_W-1:0] = lim_clip_r;
      SEL_DPD_SWITCH: begin
        read_value[SWITCH_PENDING_BIT]    = i_switch_pending;
        read_value[SWITCH_TRANSITION_BIT] = switch_transition;
        read_value[SWITCH_ACTIVE_BIT]     = i_active_bank;
        read_value[SWITCH_LOCKED_LSB+:2]  = i_bank_locked;
        read_value[SWITCH_MODE_LSB+:2]    = i_active_mode;
      end
      SEL_SWITCH_TIMEOUT: read_value = switch_timeout_r;
      SEL_STATUS:         read_value = status;
      SEL_IRQ_MASK:       read_value = irq_mask;
      SEL_IRQ_STATUS:     read_value = status & irq_mask;
      SEL_BUF_STATE: begin
        for (int b = 0; b < NUM_BUFFERS; b++) begin
          read_value[b*BUF_STATE_STRIDE+:3] = i_buf_state[b];
        end
        read_value[BUF_FILL_PTR_LSB+:BUF_IDX_W]   = i_fill_ptr;
        read_value[BUF_REDUCE_PTR_LSB+:BUF_IDX_W] = i_reduce_ptr;
        read_value[BUF_DRAIN_PTR_LSB+:BUF_IDX_W]  = i_drain_ptr;
      end
      SEL_TIMESTAMP:      read_value = i_timestamp;
      SEL_COUNTER:        read_value = count[counter_index];
      SEL_KADDR:          read_value[KERNEL_ADDR_W-1:0] = kaddr_r;
      SEL_KSTATUS:        read_value[KSTATUS_EMPTY_BIT] = i_kern_queue_empty;
      SEL_SLOT: begin
        read_value[SLOT_BASE_LSB+:KERNEL_BASE_W] = slot_base[slot_number];
        read_value[SLOT_BUSY_BIT]                = i_slot_busy[slot_number];
        read_value[SLOT_VALID_BIT]               = slot_valid[slot_number];
      end
      SEL_TR_STAT:        read_value = i_apb_paddr[2] ? tr_stat1_r : tr_stat0_r;
      SEL_ADAPT:          read_value = adapt_value;
      default:            read_value = '0;
    endcase
  end

  // Coefficients are sign-extended from bit 17, the knot scale is unsigned
  always_comb begin
    if (bank_index == SCALE_INDEX) begin
      coef_value = APB_DATA_W'(i_coef_rd_data[KNOT_SCALE_W-1:0]);
    end else begin
      coef_value = {
        {(APB_DATA_W - COEF_W) {i_coef_rd_data[COEF_SIGN_BIT]}}, i_coef_rd_data[COEF_W-1:0]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Unit outputs
  // ---------------------------------------------------------------------------
  assign o_intake_cfg = '{
          sb_override: ctrl_r.sb_override,
          size: frame_r.size,
          guard: frame_r.guard,
          tr_en: ctrl_r.tr_en,
          passes: tr_cfg_r.passes,
          clip: tr_clip_r,
          step_gain: tr_cfg_r.step_gain,
          reserve: tr_cfg_r.reserve
      };
  assign o_slot_valid = slot_valid;
  assign o_slot_base = slot_base;
  assign o_lim_clip = lim_clip_r;
  assign o_lim_bypass = ctrl_r.lim_bypass;
  assign o_dpd_mode = dpd_mode_e'(ctrl_r.dpd_mode);
  assign o_switch_timeout = switch_timeout_r;
  assign apb_switch_req = wr_commit && sel == SEL_DPD_SWITCH && i_apb_pwdata[SWITCH_REQ_BIT];

  // The lock term repeats the check made when the transfer was decided, so a
  // locked bank cannot be written even if a lock were to arrive in between.
  assign apb_coef_wr_en = wr_commit && sel == SEL_BANK && !i_bank_locked[bank_select];

  // Bank port shared with the sequencer. Software writes and requests are
  // refused in adaptive mode and the sequencer acts only in adaptive mode,
  // so the two never drive the port in the same cycle.
  assign o_switch_req = apb_switch_req || i_adapt_switch_req;
  assign o_coef_wr_en = apb_coef_wr_en || i_adapt_coef_wr_en;
  assign o_coef_wr_bank = i_adapt_coef_wr_en ? i_adapt_coef_wr_bank : bank_select;
  assign o_coef_wr_index = i_adapt_coef_wr_en ? i_adapt_coef_wr_index : bank_index;
  assign o_coef_wr_data = i_adapt_coef_wr_en ? i_adapt_coef_wr_data : i_apb_pwdata;
  assign o_sw_coef_wr_en = apb_coef_wr_en;
  assign o_sw_coef_wr_bank = bank_select;
  assign o_coef_rd_en = coef_rd_issue;
  assign o_coef_rd_bank = bank_select;
  assign o_coef_rd_index = bank_index;

  // ---------------------------------------------------------------------------
  // Adaptation registers
  // ---------------------------------------------------------------------------
  tdv_regs_adapt u_adapt (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_addr          (i_apb_paddr),
      .i_wdata         (i_apb_pwdata),
      .i_wr_commit     (wr_commit && sel == SEL_ADAPT),
      .i_rd_commit     (commit && !i_apb_pwrite && sel == SEL_ADAPT),
      .i_dpd_mode      (dpd_mode_e'(ctrl_r.dpd_mode)),
      .o_readonly      (adapt_readonly),
      .o_range_error   (adapt_range_error),
      .o_cap_read      (adapt_cap_read),
      .o_cap_error     (adapt_cap_error),
      .o_read_value    (adapt_value),
      .o_cfg           (o_adapt_cfg),
      .o_capture_cfg   (o_capture_cfg),
      .o_cmd_start     (o_cmd_start),
      .o_cmd_stop      (o_cmd_stop),
      .o_cmd_capture   (o_cmd_capture),
      .i_step          (i_adapt_step),
      .i_round_count   (i_adapt_round_count),
      .i_busy          (i_adapt_busy),
      .i_unchecked     (i_adapt_unchecked),
      .i_prev_bank     (i_adapt_prev_bank),
      .i_phase         (i_adapt_phase),
      .i_capture_busy  (i_capture_busy),
      .i_capture_done  (i_capture_done),
      .i_capture_result(i_capture_result),
      .o_cap_rd_sel    (o_cap_rd_sel),
      .o_cap_rd_addr   (o_cap_rd_addr)
  );

  assign o_kern_rd_en      = kern_rd_issue;
  assign o_kern_rd_addr    = kaddr_r;
  assign o_cap_rd_en       = cap_rd_issue;
  assign o_cap_read_active = cap_rd_issue || |cap_wait_r;

  // A kernel write is offered from the cycle the transfer is decided and held
  // until the store takes it, so a store that is not full costs no wait state.
  assign o_kern_wr_en      = kern_issue || kern_wait_r;
  assign o_kern_wr_addr    = kaddr_r;
  assign o_kern_wr_data    = i_apb_pwdata;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int KERN_WAIT_W = 4;
  localparam logic [KERN_WAIT_W-1:0] KERN_WAIT_MAX = KERN_WAIT_W'(8);
  localparam logic [KERN_WAIT_W-1:0] KERN_READ_WAIT_MAX = KERN_WAIT_W'(15);
  logic [KERN_WAIT_W-1:0] kern_wait_count_r;
  logic [KERN_WAIT_W-1:0] kern_rd_wait_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !kern_wait_r) begin
      kern_wait_count_r <= '0;
    end else begin
      kern_wait_count_r <= kern_wait_count_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !kern_rd_wait_r) begin
      kern_rd_wait_count_r <= '0;
    end else begin
      kern_rd_wait_count_r <= kern_rd_wait_count_r + 1'b1;
    end
  end

  // APB protocol seen from the completer
  a_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_apb_pready);
  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_psel |-> !$isunknown(
      {i_apb_penable, i_apb_pwrite, i_apb_paddr, i_apb_pprot}
  ));
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_apb_psel && i_apb_pwrite) |-> !$isunknown(
      {i_apb_pwdata, i_apb_pstrb}
  ));
  a_penable_with_psel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_apb_penable |-> i_apb_psel);
  a_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_apb_psel && !i_apb_penable) |=> (i_apb_psel && i_apb_penable));
  a_access_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_apb_psel && i_apb_penable && !o_apb_pready) |=>
      (i_apb_psel && i_apb_penable && $stable(
      {i_apb_paddr, i_apb_pwrite, i_apb_pwdata, i_apb_pstrb}
  )));
  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_apb_pready |-> (i_apb_psel && i_apb_penable));
  a_pslverr_with_pready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_apb_pslverr |-> o_apb_pready);

  // Wait states
  a_coef_read_one_wait :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_coef_rd_en |=> !o_apb_pready ##1 o_apb_pready);
  a_kern_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kern_wait_r |-> kern_wait_count_r < KERN_WAIT_MAX);
  a_kern_read_wait_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      kern_rd_wait_r |-> kern_rd_wait_count_r < KERN_READ_WAIT_MAX);

  // Kernel write handshake
  a_kern_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_kern_wr_en && !i_kern_wr_ready) |=> (o_kern_wr_en && $stable(
      o_kern_wr_addr
  ) && $stable(
      o_kern_wr_data
  )));

  // Kernel address range
  a_kaddr_write_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_commit && sel == SEL_KADDR) |-> i_apb_pwdata <= KADDR_MAX);

  // Bank protection and one-cycle pulses
  a_coef_write_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (wr_commit && sel == SEL_BANK) |-> !i_bank_locked[bank_select] && !adaptive);
  a_coef_write_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) apb_coef_wr_en |=> !apb_coef_wr_en);
  a_switch_req_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      apb_switch_req |-> !i_switch_pending && !switch_transition && !adaptive);
  a_switch_req_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_switch_req |=> !o_switch_req);
  a_port_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(apb_coef_wr_en && i_adapt_coef_wr_en) && !(apb_switch_req && i_adapt_switch_req));
  a_adapt_write_adaptive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_adapt_coef_wr_en || i_adapt_switch_req) |-> adaptive);
  a_cap_read_three_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cap_rd_en |=> !o_apb_pready ##1 !o_apb_pready ##1 !o_apb_pready ##1 o_apb_pready);
  a_kern_read_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kern_rd_en |-> !kern_rd_wait_r);
  a_kern_read_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_kern_rd_valid |-> kern_rd_wait_r);
  a_one_issue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_coef_rd_en && o_kern_wr_en));
`endif

endmodule
