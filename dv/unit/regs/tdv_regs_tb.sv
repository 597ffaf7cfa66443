// =============================================================================
// tdv_regs_tb.sv : register unit bring-up testbench
// =============================================================================
module tdv_regs_tb;

  import tdv_pkg::*;
  import tdv_adapt_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map and reset values from the interface specification
  // ---------------------------------------------------------------------------
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CTRL = 12'h004;
  localparam logic [11:0] A_FRAME = 12'h008;
  localparam logic [11:0] A_TR_CFG = 12'h00C;
  localparam logic [11:0] A_TR_CLIP = 12'h010;
  localparam logic [11:0] A_LIM_CLIP = 12'h014;
  localparam logic [11:0] A_DPD_SWITCH = 12'h018;
  localparam logic [11:0] A_SWITCH_TIMEOUT = 12'h01C;
  localparam logic [11:0] A_STATUS = 12'h020;
  localparam logic [11:0] A_IRQ_MASK = 12'h024;
  localparam logic [11:0] A_IRQ_STATUS = 12'h028;
  localparam logic [11:0] A_BUF_STATE = 12'h02C;
  localparam logic [11:0] A_TIMESTAMP = 12'h030;
  localparam logic [11:0] A_CNT_SYM_IN = 12'h040;
  localparam logic [11:0] A_CNT_SYM_OUT = 12'h044;
  localparam logic [11:0] A_CNT_EARLY_LAST = 12'h048;
  localparam logic [11:0] A_CNT_LATE_BEATS = 12'h04C;
  localparam logic [11:0] A_CNT_BAD_CODE = 12'h050;
  localparam logic [11:0] A_CNT_UNDERFLOW = 12'h054;
  localparam logic [11:0] A_CNT_SWITCH = 12'h058;
  localparam logic [11:0] A_TR_STAT0 = 12'h060;
  localparam logic [11:0] A_TR_STAT1 = 12'h064;
  localparam logic [11:0] A_KADDR = 12'h080;
  localparam logic [11:0] A_KDATA = 12'h084;
  localparam logic [11:0] A_KSTATUS = 12'h088;
  localparam logic [11:0] A_SLOT0 = 12'h100;
  localparam logic [11:0] A_BANK0 = 12'h400;
  localparam logic [11:0] A_BANK1 = 12'h600;

  localparam logic [31:0] ID_VALUE = 32'h5444_5631;
  localparam logic [31:0] R_CTRL = 32'h0000_0004;
  localparam logic [31:0] R_FRAME = 32'h0000_0043;
  localparam logic [31:0] R_TR_CFG = 32'h8000_0810;
  localparam logic [31:0] R_TR_CLIP = 32'h0000_4000;
  localparam logic [31:0] R_LIM_CLIP = 32'h0000_7FFF;
  localparam logic [31:0] R_SWITCH_TIMEOUT = 32'h0008_0000;


  localparam int BANK_WORDS_TB = 97;

  // Adaptation registers, Table 7.6
  localparam logic [11:0] A_ADAPT_CTRL = 12'h200;
  localparam logic [11:0] A_ADAPT_STATUS = 12'h204;
  localparam logic [11:0] A_ADAPT_ROUNDS = 12'h208;
  localparam logic [11:0] A_ADAPT_ITERS = 12'h20C;
  localparam logic [11:0] A_ADAPT_DAMPING = 12'h210;
  localparam logic [11:0] A_ADAPT_LAMBDA = 12'h214;
  localparam logic [11:0] A_ADAPT_EPSILON = 12'h218;
  localparam logic [11:0] A_PIVOT_MIN = 12'h21C;
  localparam logic [11:0] A_NMSE_MARGIN = 12'h220;
  localparam logic [11:0] A_CAP_LEN = 12'h224;
  localparam logic [11:0] A_CORR_LEN = 12'h228;
  localparam logic [11:0] A_COARSE_DELAY = 12'h22C;
  localparam logic [11:0] A_CLIP_LIMIT = 12'h230;
  localparam logic [11:0] A_KNOT_MIN_COUNT = 12'h234;
  localparam logic [11:0] A_KNOT_MIN_OCCUPIED = 12'h238;
  localparam logic [11:0] A_CHECK_REJECT_LIMIT = 12'h23C;
  localparam logic [11:0] A_SETTLE = 12'h240;
  localparam logic [11:0] A_ERR_LO = 12'h244;
  localparam logic [11:0] A_ERR_HI = 12'h248;
  localparam logic [11:0] A_PWR_LO = 12'h24C;
  localparam logic [11:0] A_PWR_HI = 12'h250;
  localparam logic [11:0] A_ALIGN = 12'h254;
  localparam logic [11:0] A_GAIN = 12'h258;
  localparam logic [11:0] A_CAP_STATUS = 12'h25C;
  localparam logic [11:0] A_CAP_ADDR = 12'h260;
  localparam logic [11:0] A_CAP_X = 12'h264;
  localparam logic [11:0] A_CAP_U = 12'h268;
  localparam logic [11:0] A_CAP_Y = 12'h26C;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT connections
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic                            psel;
  logic                            penable;
  logic                            pwrite;
  logic        [             11:0] paddr;
  logic        [             31:0] pwdata;
  logic        [              3:0] pstrb;
  logic        [              2:0] pprot;
  logic        [             31:0] prdata;
  logic                            pready;
  logic                            pslverr;
  logic                            irq;

  intake_cfg_t                     intake_cfg;
  logic        [    NUM_SLOTS-1:0] slot_valid;
  logic        [KERNEL_BASE_W-1:0] slot_base                 [  NUM_SLOTS];
  logic        [    NUM_SLOTS-1:0] slot_busy = '0;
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
  logic                            kern_wr_en;
  logic        [KERNEL_ADDR_W-1:0] kern_wr_addr;
  logic        [    CSAMPLE_W-1:0] kern_wr_data;
  logic                            kern_wr_ready;
  logic                            kern_queue_empty = 1'b1;
  buf_state_e                      buf_state                 [NUM_BUFFERS];
  logic        [    BUF_IDX_W-1:0] fill_ptr = '0;
  logic        [    BUF_IDX_W-1:0] reduce_ptr = '0;
  logic        [    BUF_IDX_W-1:0] drain_ptr = '0;
  logic        [       TIME_W-1:0] timestamp = '0;

  logic                            evt_early_last = 1'b0;
  logic                            evt_late_last = 1'b0;
  logic                            evt_late_beat = 1'b0;
  logic                            evt_bad_code = 1'b0;
  logic                            evt_symbol_in = 1'b0;
  logic                            evt_kernel_invalid = 1'b0;
  logic                            evt_underflow = 1'b0;
  logic                            evt_size_change = 1'b0;
  logic                            evt_symbol_out = 1'b0;
  logic                            evt_tr_deadline = 1'b0;
  logic                            tr_stat_valid = 1'b0;
  logic        [              5:0] tr_stat_passes = '0;
  logic        [              1:0] tr_stat_exit = '0;
  logic        [             15:0] tr_stat_peak_before = '0;
  logic        [             15:0] tr_stat_peak_after = '0;

  // Adaptation path
  logic                       adapt_coef_wr_en = 1'b0;
  logic                       adapt_coef_wr_bank = 1'b0;
  logic [ BANK_INDEX_W-1:0]   adapt_coef_wr_index = '0;
  logic [             31:0]   adapt_coef_wr_data = '0;
  logic                       adapt_switch_req = 1'b0;
  logic                       sw_coef_wr_en;
  logic                       sw_coef_wr_bank;
  adapt_cfg_t                 adapt_cfg;
  capture_cfg_t               capture_cfg;
  logic                       cmd_start;
  logic                       cmd_stop;
  logic                       cmd_capture;
  adapt_step_e                adapt_step = STEP_IDLE;
  logic [     ROUNDS_W-1:0]   adapt_round_count = '0;
  logic                       adapt_busy = 1'b0;
  logic                       adapt_unchecked = 1'b0;
  logic                       adapt_prev_bank = 1'b0;
  adapt_phase_e               adapt_phase = PHASE_IDLE;
  logic [              7:0]   adapt_events = '0;
  logic                       capture_busy = 1'b0;
  logic                       capture_done = 1'b0;
  capture_result_t            capture_result = '0;
  logic                       cap_rd_en;
  logic [              1:0]   cap_rd_sel;
  logic [      Y_IDX_W-1:0]   cap_rd_addr;
  logic [             31:0]   cap_rd_data;
  logic                       cap_read_active;
  logic [             31:0]   cap_pipe                  [3];
  int                         cmd_start_count = 0;
  int                         cmd_stop_count = 0;
  int                         cmd_capture_count = 0;

  // Capture memory stand-in: word = select, index, valid three cycles later
  always @(posedge clk) begin
    cap_pipe[0] <= cap_rd_en ? {6'h2A, 8'(cap_rd_sel), 3'b000, cap_rd_addr} : 32'hDEAD_BEEF;
    cap_pipe[1] <= cap_pipe[0];
    cap_pipe[2] <= cap_pipe[1];
    if (cmd_start) cmd_start_count++;
    if (cmd_stop) cmd_stop_count++;
    if (cmd_capture) cmd_capture_count++;
  end
  assign cap_rd_data = cap_pipe[2];

  initial begin
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      buf_state[b] = BUF_FREE;
    end
  end

  // ---------------------------------------------------------------------------
  // DPD stand-in: two banks, switch sequence and locks
  // ---------------------------------------------------------------------------
  logic      [31:0] bank_mem             [2][BANK_WORDS_TB];
  logic             active_bank_m;
  logic             pending_m;
  logic             transition_m;
  dpd_mode_e        active_mode_m;
  logic             switch_done_m;
  logic             switch_timeout_m;
  logic      [ 1:0] bank_locked;
  logic      [ 1:0] lock_force = 2'b00;
  logic             marker_pulse = 1'b0;
  logic             leave_pulse = 1'b0;
  logic             timeout_pulse = 1'b0;
  int               locked_writes = 0;

  // Identity coefficients, Table 7.7
  function automatic logic [31:0] bank_reset_word(int index);
    if (index == 96) return 32'h0001_F000;
    if (index == 0 || index == 80) return 32'h0001_0000;
    if (index >= 16 && index < 80 && index % 2 == 0) return 32'h0001_0000;
    return 32'h0;
  endfunction

  assign bank_locked = lock_force |
      ((pending_m || transition_m) ? 2'b11 : (active_bank_m ? 2'b10 : 2'b01));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int w = 0; w < BANK_WORDS_TB; w++) begin
          bank_mem[b][w] <= bank_reset_word(w);
        end
      end
      active_bank_m    <= 1'b0;
      pending_m        <= 1'b0;
      transition_m     <= 1'b0;
      active_mode_m    <= DPD_BYPASS;
      switch_done_m    <= 1'b0;
      switch_timeout_m <= 1'b0;
      coef_rd_data     <= '0;
    end else begin
      switch_done_m    <= 1'b0;
      switch_timeout_m <= 1'b0;
      if (coef_wr_en) begin
        if (bank_locked[coef_wr_bank]) begin
          locked_writes <= locked_writes + 1;
        end
        bank_mem[coef_wr_bank][coef_wr_index] <= (coef_wr_index == 7'd96) ?
            {12'h0, coef_wr_data[19:0]} : {14'h0, coef_wr_data[17:0]};
      end
      if (coef_rd_en) begin
        coef_rd_data <= bank_mem[coef_rd_bank][coef_rd_index];
      end
      if (switch_req) begin
        pending_m <= 1'b1;
      end
      if (marker_pulse) begin
        active_mode_m <= dpd_mode;
        if (pending_m) begin
          pending_m     <= 1'b0;
          transition_m  <= 1'b1;
          active_bank_m <= ~active_bank_m;
        end
      end
      if (leave_pulse && transition_m) begin
        transition_m  <= 1'b0;
        switch_done_m <= 1'b1;
      end
      if (timeout_pulse && pending_m) begin
        pending_m        <= 1'b0;
        switch_timeout_m <= 1'b1;
      end
    end
  end

  // The sequencer clears its unchecked flag on a software write to the
  // previous bank, so the write strobe must name the bank that was written.
  always @(posedge clk) begin
    if (rst_n && sw_coef_wr_en) begin
      check(coef_wr_en && sw_coef_wr_bank == coef_wr_bank, $sformatf(
            "software write strobe names bank %0b, bank %0b written", sw_coef_wr_bank, coef_wr_bank));
    end
  end

  // ---------------------------------------------------------------------------
  // Kernel store stand-in
  // ---------------------------------------------------------------------------
  int                       stall_left = 0;
  logic [KERNEL_ADDR_W-1:0] kern_addr_log  [$];
  logic [             31:0] kern_data_log  [$];

  assign kern_wr_ready = stall_left == 0;

  // Read port: the sample written last at the address, a set delay later
  logic                     kern_rd_en;
  logic [KERNEL_ADDR_W-1:0] kern_rd_addr;
  logic                     kern_rd_valid = 1'b0;
  logic [    CSAMPLE_W-1:0] kern_rd_data = '0;
  logic [    CSAMPLE_W-1:0] kern_mem       [logic [KERNEL_ADDR_W-1:0]];
  int                       kern_rd_delay = 5;
  int                       kern_rd_left = -1;
  logic [KERNEL_ADDR_W-1:0] kern_rd_pending;
  int                       kern_rd_requests = 0;

  always @(posedge clk) begin
    kern_rd_valid <= 1'b0;
    if (kern_wr_en && kern_wr_ready) begin
      kern_mem[kern_wr_addr] = kern_wr_data;
    end
    if (kern_rd_en) begin
      kern_rd_requests++;
      kern_rd_pending = kern_rd_addr;
      kern_rd_left    = kern_rd_delay - 2;
      if (kern_rd_delay == 1) begin
        kern_rd_valid <= 1'b1;
        kern_rd_data  <= kern_mem.exists(kern_rd_addr) ? kern_mem[kern_rd_addr] : 32'h0;
      end
    end else if (kern_rd_left > 0) begin
      kern_rd_left--;
    end else if (kern_rd_left == 0) begin
      kern_rd_left  = -1;
      kern_rd_valid <= 1'b1;
      kern_rd_data  <= kern_mem.exists(kern_rd_pending) ? kern_mem[kern_rd_pending] : 32'h0;
    end
  end

  always @(posedge clk) begin
    if (kern_wr_en && !kern_wr_ready) begin
      stall_left <= stall_left - 1;
    end
    if (kern_wr_en && kern_wr_ready) begin
      kern_addr_log.push_back(kern_wr_addr);
      kern_data_log.push_back(kern_wr_data);
    end
  end

  // ---------------------------------------------------------------------------
  // Pulse monitors
  // ---------------------------------------------------------------------------
  int   switch_req_count = 0;
  int   coef_wr_count = 0;
  int   errors = 0;
  logic switch_req_prev = 1'b0;
  logic coef_wr_prev = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      if (switch_req) switch_req_count++;
      if (coef_wr_en) coef_wr_count++;
      if (switch_req && switch_req_prev) begin
        errors++;
        $display("ERROR switch request wider than one cycle at %0t", $time);
      end
      if (coef_wr_en && coef_wr_prev) begin
        errors++;
        $display("ERROR coefficient write wider than one cycle at %0t", $time);
      end
    end
    switch_req_prev = switch_req;
    coef_wr_prev    = coef_wr_en;
  end

  // ---------------------------------------------------------------------------
  // DUT and master
  // ---------------------------------------------------------------------------
  tdv_tb_apb_master u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_prdata (prdata),
      .i_pready (pready),
      .i_pslverr(pslverr)
  );

  tdv_regs u_dut (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_apb_psel           (psel),
      .i_apb_penable        (penable),
      .i_apb_pwrite         (pwrite),
      .i_apb_paddr          (paddr),
      .i_apb_pwdata         (pwdata),
      .i_apb_pstrb          (pstrb),
      .i_apb_pprot          (pprot),
      .o_apb_prdata         (prdata),
      .o_apb_pready         (pready),
      .o_apb_pslverr        (pslverr),
      .o_irq                (irq),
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
      .i_switch_pending     (pending_m),
      .i_switch_done        (switch_done_m),
      .i_switch_timeout     (switch_timeout_m),
      .i_active_bank        (active_bank_m),
      .i_bank_locked        (bank_locked),
      .i_active_mode        (active_mode_m),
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
      .i_evt_capture_done   (adapt_events[0]),
      .i_evt_capture_reject (adapt_events[1]),
      .i_evt_knot_reject    (adapt_events[2]),
      .i_evt_solver_reject  (adapt_events[3]),
      .i_evt_round_done     (adapt_events[4]),
      .i_evt_rollback       (adapt_events[5]),
      .i_evt_adapt_done     (adapt_events[6]),
      .i_evt_check_failed   (adapt_events[7]),
      .i_evt_adapt_timeout  (1'b0),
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
  // Check helpers
  // ---------------------------------------------------------------------------
  int last_waits;
  bit last_error;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      errors++;
      $display("ERROR %s (at %0t)", message, $time);
    end
  endtask

  task automatic access (input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, input bit hold, output logic [31:0] rdata);
    bit aborted;
    u_apb.transfer(write, addr, wdata, strb, hold, rdata, last_error, last_waits, aborted);
    check(!aborted, $sformatf("transfer to 0x%03h did not complete", addr));
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data, input bit expect_error,
                       input logic [3:0] strb = 4'hF, input int expect_waits = 0,
                       input bit hold = 1'b0);
    logic [31:0] unused;
    access (1'b1, addr, data, strb, hold, unused);
    check(last_error == expect_error, $sformatf(
          "write 0x%03h = 0x%08h: PSLVERR %0b, expected %0b", addr, data, last_error, expect_error
          ));
    check(last_waits == expect_waits, $sformatf(
          "write 0x%03h: %0d wait states, expected %0d", addr, last_waits, expect_waits));
  endtask

  task automatic read(input logic [11:0] addr, input logic [31:0] expected,
                      input int expect_waits = 0, input bit hold = 1'b0);
    logic [31:0] data;
    access (1'b0, addr, '0, 4'h0, hold, data);
    check(!last_error, $sformatf("read 0x%03h: unexpected PSLVERR", addr));
    check(data === expected, $sformatf("read 0x%03h = 0x%08h, expected 0x%08h", addr, data, expected
          ));
    check(last_waits == expect_waits, $sformatf(
          "read 0x%03h: %0d wait states, expected %0d", addr, last_waits, expect_waits));
  endtask

  task automatic read_error(input logic [11:0] addr);
    logic [31:0] data;
    access (1'b0, addr, '0, 4'h0, 1'b0, data);
    check(last_error, $sformatf("read 0x%03h: PSLVERR expected", addr));
  endtask

  task automatic cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // Pulse one event input for one cycle, starting at the next falling edge
  task automatic pulse(input int which);
    @(negedge clk);
    drive_event(which, 1'b1);
    @(negedge clk);
    drive_event(which, 1'b0);
  endtask

  task automatic drive_event(input int which, input logic value);
    case (which)
      0: evt_early_last = value;
      1: evt_late_last = value;
      2: evt_late_beat = value;
      3: evt_bad_code = value;
      4: evt_symbol_in = value;
      5: evt_kernel_invalid = value;
      6: evt_underflow = value;
      7: evt_size_change = value;
      8: evt_symbol_out = value;
      9: evt_tr_deadline = value;
      default: ;
    endcase
  endtask

  task automatic apply_reset(input int length);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (length) begin
      @(negedge clk);
      check(!pready, "PREADY high in reset");
    end
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Test bookkeeping
  // ---------------------------------------------------------------------------
  int test_errors;
  int failed_tests = 0;

  task automatic begin_test();
    test_errors = errors;
  endtask

  task automatic end_test(input string name);
    if (errors == test_errors) begin
      $display("PASS %s", name);
    end else begin
      $display("FAIL %s: %0d errors", name, errors - test_errors);
      failed_tests++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_reset_values();
    begin_test();
    // First access in the first cycle after reset ends
    read(A_ID, ID_VALUE);
    read(A_CTRL, R_CTRL);
    read(A_FRAME, R_FRAME);
    read(A_TR_CFG, R_TR_CFG);
    read(A_TR_CLIP, R_TR_CLIP);
    read(A_LIM_CLIP, R_LIM_CLIP);
    read(A_DPD_SWITCH, 32'h0000_1000);
    read(A_SWITCH_TIMEOUT, R_SWITCH_TIMEOUT);
    read(A_STATUS, 32'h0);
    read(A_IRQ_MASK, 32'h0);
    read(A_IRQ_STATUS, 32'h0);
    read(A_BUF_STATE, 32'h0);
    read(A_TIMESTAMP, 32'h0);
    for (int c = 0; c < 7; c++) begin
      read(A_CNT_SYM_IN + 12'(4 * c), 32'h0);
    end
    read(A_TR_STAT0, 32'h0);
    read(A_TR_STAT1, 32'h0);
    read(A_KADDR, 32'h0);
    read(A_KSTATUS, 32'h1);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      read(A_SLOT0 + 12'(4 * s), 32'h0);
    end
    for (int w = 0; w < BANK_WORDS_TB; w++) begin
      read(A_BANK0 + 12'(4 * w), bank_reset_word(w), 1);
      read(A_BANK1 + 12'(4 * w), bank_reset_word(w), 1);
    end

    // Unit outputs
    check(intake_cfg.tr_en == 1'b1 && intake_cfg.sb_override == 1'b0, "intake enables at reset");
    check(intake_cfg.size == 3'd3 && intake_cfg.guard == 3'd4, "intake size and guard at reset");
    check(intake_cfg.passes == 6'd16 && intake_cfg.reserve == 5'd8, "intake passes at reset");
    check(intake_cfg.clip == 16'h4000 && intake_cfg.step_gain == 16'h8000,
          "intake levels at reset");
    check(lim_clip == 16'h7FFF && !lim_bypass, "limiter outputs at reset");
    check(dpd_mode == DPD_BYPASS, "DPD mode at reset");
    check(switch_timeout == 32'h0008_0000, "switch timeout output at reset");
    check(slot_valid == '0, "slot valid at reset");
    check(!irq, "interrupt at reset");
    end_test("reset_values");
  endtask

  task automatic test_read_write();
    begin_test();
    write(A_CTRL, 32'hFFFF_FFF9, 1'b0);
    read(A_CTRL, 32'h0000_0019);
    check(intake_cfg.sb_override && !intake_cfg.tr_en && lim_bypass && dpd_mode == DPD_FROZEN,
          "CTRL outputs");
    write(A_CTRL, 32'h0000_0006, 1'b0);
    read(A_CTRL, 32'h0000_0006);
    check(dpd_mode == DPD_ADAPTIVE && intake_cfg.tr_en && !lim_bypass, "CTRL outputs, adaptive");

    write(A_FRAME, 32'hFFFF_FF8D, 1'b0);
    read(A_FRAME, 32'h0000_0005);
    write(A_FRAME, 32'h0000_0061, 1'b0);
    read(A_FRAME, 32'h0000_0061);
    check(intake_cfg.size == 3'd1 && intake_cfg.guard == 3'd6, "FRAME outputs");

    write(A_TR_CFG, 32'h1234_F0E0, 1'b0);
    read(A_TR_CFG, 32'h1234_1020);
    check(
        intake_cfg.passes == 6'd32 && intake_cfg.reserve == 5'd16 &&
          intake_cfg.step_gain == 16'h1234,
        "TR_CFG outputs");
    write(A_TR_CFG, 32'h0000_0001, 1'b0);
    read(A_TR_CFG, 32'h0000_0001);

    write(A_TR_CLIP, 32'hABCD_1234, 1'b0);
    read(A_TR_CLIP, 32'h0000_1234);
    check(intake_cfg.clip == 16'h1234, "TR_CLIP output");
    write(A_LIM_CLIP, 32'h5555_2345, 1'b0);
    read(A_LIM_CLIP, 32'h0000_2345);
    check(lim_clip == 16'h2345, "LIM_CLIP output");
    write(A_SWITCH_TIMEOUT, 32'h0000_0000, 1'b0);
    read(A_SWITCH_TIMEOUT, 32'h0000_0000);
    write(A_SWITCH_TIMEOUT, 32'hDEAD_BEEF, 1'b0);
    read(A_SWITCH_TIMEOUT, 32'hDEAD_BEEF);
    check(switch_timeout == 32'hDEAD_BEEF, "SWITCH_TIMEOUT output");
    write(A_IRQ_MASK, 32'hFFFF_FFFF, 1'b0);
    read(A_IRQ_MASK, 32'hFFFF_FFFF);
    write(A_IRQ_MASK, 32'h0, 1'b0);
    write(A_KADDR, 32'h0000_2345, 1'b0);
    read(A_KADDR, 32'h0000_2345);
    write(A_KADDR, 32'h0, 1'b0);

    // Back-to-back transfers with no idle cycle
    write(A_TR_CLIP, 32'h0000_0777, 1'b0, 4'hF, 0, 1'b1);
    read(A_TR_CLIP, 32'h0000_0777, 0, 1'b1);
    write(A_LIM_CLIP, 32'h0000_0888, 1'b0, 4'hF, 0, 1'b1);
    read(A_BANK0, 32'h0001_0000, 1, 1'b1);
    read(A_LIM_CLIP, 32'h0000_0888);

    // Restore reset values
    write(A_CTRL, R_CTRL, 1'b0);
    write(A_FRAME, R_FRAME, 1'b0);
    write(A_TR_CFG, R_TR_CFG, 1'b0);
    write(A_TR_CLIP, R_TR_CLIP, 1'b0);
    write(A_LIM_CLIP, R_LIM_CLIP, 1'b0);
    write(A_SWITCH_TIMEOUT, R_SWITCH_TIMEOUT, 1'b0);
    end_test("read_write");
  endtask

  task automatic test_read_only();
    logic [11:0] read_only[14] = '{
        A_ID,
        A_IRQ_STATUS,
        A_BUF_STATE,
        A_TIMESTAMP,
        A_CNT_SYM_IN,
        A_CNT_SYM_OUT,
        A_CNT_EARLY_LAST,
        A_CNT_LATE_BEATS,
        A_CNT_BAD_CODE,
        A_CNT_UNDERFLOW,
        A_CNT_SWITCH,
        A_TR_STAT0,
        A_TR_STAT1,
        A_KSTATUS
    };
    begin_test();
    foreach (read_only[r]) begin
      write(read_only[r], 32'hFFFF_FFFF, 1'b1);
    end
    read(A_ID, ID_VALUE);
    read(A_KSTATUS, 32'h1);
    read(A_CNT_SYM_IN, 32'h0);

    // Live read-only fields
    buf_state[0] = BUF_FILL;
    buf_state[1] = BUF_WAIT_OUT;
    buf_state[2] = BUF_DRAIN;
    fill_ptr     = 2'd1;
    reduce_ptr   = 2'd2;
    drain_ptr    = 2'd0;
    timestamp    = 32'h89AB_CDEF;
    read(A_BUF_STATE, 32'h0021_0541);
    read(A_TIMESTAMP, 32'h89AB_CDEF);
    kern_queue_empty = 1'b0;
    read(A_KSTATUS, 32'h0);
    kern_queue_empty = 1'b1;
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      buf_state[b] = BUF_FREE;
    end
    fill_ptr   = '0;
    reduce_ptr = '0;
    timestamp  = '0;
    end_test("read_only");
  endtask

  task automatic test_errors_protocol();
    logic [11:0] unmapped[21] = '{
        12'h270,
        12'h300,
        12'h37C,
        12'h034,
        12'h038,
        12'h03C,
        12'h05C,
        12'h068,
        12'h07C,
        12'h08C,
        12'h0FC,
        12'h160,
        12'h1FC,
        12'h3FC,
        12'h584,
        12'h5FC,
        12'h784,
        12'h7FC,
        12'h800,
        12'hC00,
        12'hFFC
    };
    begin_test();
    foreach (unmapped[u]) begin
      read_error(unmapped[u]);
      write(unmapped[u], 32'h0, 1'b1);
    end

    // Misaligned addresses
    read_error(12'h001);
    read_error(12'h006);
    read_error(12'h403);
    write(12'h005, 32'h0000_0000, 1'b1);
    write(12'h00A, 32'h0000_0000, 1'b1);
    write(12'h605, 32'h0000_0000, 1'b1);
    read(A_CTRL, R_CTRL);
    read(A_FRAME, R_FRAME);

    // Partial strobes
    write(A_CTRL, 32'h0, 1'b1, 4'h7);
    write(A_CTRL, 32'h0, 1'b1, 4'h0);
    write(A_TR_CLIP, 32'h0, 1'b1, 4'h3);
    write(A_IRQ_MASK, 32'hFFFF_FFFF, 1'b1, 4'hE);
    write(A_BANK1, 32'h0, 1'b1, 4'h1);
    write(A_KDATA, 32'h0, 1'b1, 4'h8);
    read(A_CTRL, R_CTRL);
    read(A_TR_CLIP, R_TR_CLIP);
    read(A_IRQ_MASK, 32'h0);
    read(A_BANK1, 32'h0001_0000, 1);
    read(A_KADDR, 32'h0);
    read(A_STATUS, 32'h0);

    // Field ranges
    write(A_CTRL, 32'h0000_0007, 1'b1);
    write(A_CTRL, 32'h0000_0003, 1'b1);
    write(A_FRAME, 32'h0000_0046, 1'b1);
    write(A_FRAME, 32'h0000_0047, 1'b1);
    write(A_FRAME, 32'h0000_0070, 1'b1);
    write(A_TR_CFG, 32'h8000_0800, 1'b1);
    write(A_TR_CFG, 32'h8000_0821, 1'b1);
    write(A_TR_CFG, 32'h8000_083F, 1'b1);
    write(A_TR_CFG, 32'h8000_1110, 1'b1);
    write(A_TR_CFG, 32'h8000_1F10, 1'b1);
    read(A_CTRL, R_CTRL);
    read(A_FRAME, R_FRAME);
    read(A_TR_CFG, R_TR_CFG);

    // Range edges that are legal
    write(A_FRAME, 32'h0000_0065, 1'b0);
    write(A_FRAME, R_FRAME, 1'b0);
    write(A_TR_CFG, 32'h0000_1020, 1'b0);
    write(A_TR_CFG, R_TR_CFG, 1'b0);
    end_test("errors_protocol");
  endtask

  // Refused write that leaves the register as it was
  task automatic refuse_word(input logic [11:0] addr, input logic [31:0] outside,
                             input logic [31:0] kept);
    write(addr, outside, 1'b1);
    read(addr, kept);
  endtask

  task automatic test_word_ranges();
    begin_test();

    // Kernel address
    write(A_KADDR, 32'h0000_0F0F, 1'b0);
    refuse_word(A_KADDR, 32'h0001_0000, 32'h0000_0F0F);
    refuse_word(A_KADDR, 32'hFFFF_FFFF, 32'h0000_0F0F);
    refuse_word(A_KADDR, 32'h0001_2345, 32'h0000_0F0F);
    check(kern_wr_addr == 16'h0F0F && kern_rd_addr == 16'h0F0F, "kernel address output");
    write(A_KADDR, 32'h0000_FFFF, 1'b0);
    read(A_KADDR, 32'h0000_FFFF);
    write(A_KADDR, 32'h0, 1'b0);

    // Adaptation settings
    write(A_ADAPT_ROUNDS, 32'd5, 1'b0);
    refuse_word(A_ADAPT_ROUNDS, 32'h0000_0101, 32'd5);
    refuse_word(A_ADAPT_ROUNDS, 32'h8000_0005, 32'd5);
    write(A_ADAPT_ITERS, 32'd3, 1'b0);
    refuse_word(A_ADAPT_ITERS, 32'h0000_0013, 32'd3);
    refuse_word(A_ADAPT_ITERS, 32'h0001_0003, 32'd3);
    write(A_CHECK_REJECT_LIMIT, 32'd4, 1'b0);
    refuse_word(A_CHECK_REJECT_LIMIT, 32'h0000_0014, 32'd4);
    refuse_word(A_CHECK_REJECT_LIMIT, 32'hFFFF_FFF4, 32'd4);
    write(A_ADAPT_DAMPING, 32'h4000, 1'b0);
    refuse_word(A_ADAPT_DAMPING, 32'h0001_0000, 32'h4000);
    refuse_word(A_ADAPT_DAMPING, 32'h0001_4000, 32'h4000);
    write(A_CAP_LEN, 32'd4096, 1'b0);
    refuse_word(A_CAP_LEN, 32'h0000_8040, 32'd4096);
    refuse_word(A_CAP_LEN, 32'h0001_1000, 32'd4096);
    write(A_CORR_LEN, 32'd256, 1'b0);
    refuse_word(A_CORR_LEN, 32'h0000_8040, 32'd256);
    refuse_word(A_CORR_LEN, 32'h0001_0100, 32'd256);
    write(A_COARSE_DELAY, 32'd32, 1'b0);
    refuse_word(A_COARSE_DELAY, 32'h0001_0020, 32'd32);
    refuse_word(A_COARSE_DELAY, 32'hFFFF_0004, 32'd32);
    write(A_KNOT_MIN_OCCUPIED, 32'd9, 1'b0);
    refuse_word(A_KNOT_MIN_OCCUPIED, 32'h0000_0048, 32'd9);
    refuse_word(A_KNOT_MIN_OCCUPIED, 32'h0001_0009, 32'd9);
    check(
        adapt_cfg.rounds == 5 && adapt_cfg.iters == 3 && adapt_cfg.check_reject_limit == 4 &&
          adapt_cfg.damping == 16'h4000 && adapt_cfg.knot_min_occupied == 9,
        "sequencer settings after refused writes");
    check(
        capture_cfg.cap_len == 4096 && capture_cfg.corr_len == 256 &&
          capture_cfg.coarse_delay == 32,
        "capture settings after refused writes");

    // Restore reset values
    write(A_ADAPT_ROUNDS, 32'd8, 1'b0);
    write(A_ADAPT_ITERS, 32'd1, 1'b0);
    write(A_CHECK_REJECT_LIMIT, 32'd2, 1'b0);
    write(A_ADAPT_DAMPING, 32'h6000, 1'b0);
    write(A_CAP_LEN, 32'd16384, 1'b0);
    write(A_CORR_LEN, 32'd4096, 1'b0);
    write(A_COARSE_DELAY, 32'd16, 1'b0);
    write(A_KNOT_MIN_OCCUPIED, 32'd8, 1'b0);
    end_test("word_ranges");
  endtask

  task automatic test_status_w1c();
    begin_test();
    pulse(0);
    pulse(1);
    pulse(3);
    pulse(5);
    pulse(7);
    pulse(6);
    cycles(1);
    read(A_STATUS, 32'h0000_009F);

    // Write one clears, zero and undefined bits do nothing
    write(A_STATUS, 32'hFF00_FC00, 1'b0);
    read(A_STATUS, 32'h0000_009F);
    write(A_STATUS, 32'h0000_0005, 1'b0);
    read(A_STATUS, 32'h0000_009A);

    // An event on the clearing edge wins, one a cycle earlier is cleared
    fork
      write(A_STATUS, 32'h0000_0008, 1'b0);
      begin
        @(negedge clk);
        @(negedge clk);
        evt_underflow = 1'b1;
        @(negedge clk);
        evt_underflow = 1'b0;
      end
    join
    read(A_STATUS, 32'h0000_009A);
    fork
      write(A_STATUS, 32'h0000_0008, 1'b0);
      begin
        @(negedge clk);
        evt_underflow = 1'b1;
        @(negedge clk);
        evt_underflow = 1'b0;
      end
    join
    read(A_STATUS, 32'h0000_0092);

    // TR deadline exit
    write(A_STATUS, 32'hFFFF_FFFF, 1'b0);
    pulse(9);
    cycles(1);
    read(A_STATUS, 32'h0000_0100);

    // Status bits without an event source in this build stay clear
    write(A_STATUS, 32'hFFFF_FFFF, 1'b0);
    read(A_STATUS, 32'h0);

    // TR statistics load on their valid pulse and hold
    @(negedge clk);
    tr_stat_passes      = 6'd17;
    tr_stat_exit        = 2'd2;
    tr_stat_peak_before = 16'h5A5A;
    tr_stat_peak_after  = 16'h1234;
    tr_stat_valid       = 1'b1;
    @(negedge clk);
    tr_stat_valid       = 1'b0;
    tr_stat_passes      = '0;
    tr_stat_exit        = '0;
    tr_stat_peak_before = '0;
    tr_stat_peak_after  = '0;
    read(A_TR_STAT0, 32'h0000_0211);
    read(A_TR_STAT1, 32'h1234_5A5A);
    end_test("status_w1c");
  endtask

  task automatic test_counters();
    int counts[9] = '{3, 5, 7, 2, 11, 4, 6, 1, 9};
    logic [31:0] base[7];
    begin_test();

    // Counters are cleared only by reset, so earlier tests set the baseline
    for (int c = 0; c < 7; c++) begin
      access (1'b0, A_CNT_SYM_IN + 12'(4 * c), '0, 4'h0, 1'b0, base[c]);
    end
    for (int e = 0; e < 9; e++) begin
      for (int n = 0; n < counts[e]; n++) begin
        pulse(e);
      end
    end

    // Back-to-back events count one each
    @(negedge clk);
    evt_symbol_in = 1'b1;
    evt_late_beat = 1'b1;
    repeat (4) @(negedge clk);
    evt_symbol_in = 1'b0;
    evt_late_beat = 1'b0;
    cycles(1);

    read(A_CNT_SYM_IN, base[0] + 32'd15);
    read(A_CNT_SYM_OUT, base[1] + 32'd9);
    read(A_CNT_EARLY_LAST, base[2] + 32'd3);
    read(A_CNT_LATE_BEATS, base[3] + 32'd11);
    read(A_CNT_BAD_CODE, base[4] + 32'd2);
    read(A_CNT_UNDERFLOW, base[5] + 32'd6);
    read(A_CNT_SWITCH, base[6] + 32'd0);
    read(A_STATUS, 32'h0000_009F);
    write(A_STATUS, 32'hFFFF_FFFF, 1'b0);
    end_test("counters");
  endtask

  task automatic test_irq();
    begin_test();
    check(!irq, "interrupt idle");
    pulse(3);
    cycles(2);
    check(!irq, "masked status raised the interrupt");
    read(A_IRQ_STATUS, 32'h0);

    // Mask change drives the interrupt on the next cycle
    write(A_IRQ_MASK, 32'h0000_0004, 1'b0);
    cycles(1);
    check(irq, "interrupt after mask set");
    read(A_IRQ_STATUS, 32'h0000_0004);
    write(A_IRQ_MASK, 32'h0000_0000, 1'b0);
    cycles(1);
    check(!irq, "interrupt after mask clear");

    // Event with the mask already set
    write(A_IRQ_MASK, 32'h0000_0010, 1'b0);
    check(!irq, "interrupt before event");
    pulse(7);
    @(negedge clk);
    check(irq, "interrupt after event");
    read(A_IRQ_STATUS, 32'h0000_0010);
    write(A_STATUS, 32'h0000_0010, 1'b0);
    cycles(1);
    check(!irq, "interrupt after clear");
    read(A_STATUS, 32'h0000_0004);
    write(A_STATUS, 32'h0000_0004, 1'b0);
    write(A_IRQ_MASK, 32'h0, 1'b0);
    end_test("irq");
  endtask

  task automatic test_kernel_load();
    logic [31:0] data;
    begin_test();
    kern_addr_log.delete();
    kern_data_log.delete();

    // Issued writes, address increment and wrap
    write(A_KADDR, 32'h0000_FFFE, 1'b0);
    write(A_KDATA, 32'h1111_0001, 1'b0);
    write(A_KDATA, 32'h1111_0002, 1'b0);
    write(A_KDATA, 32'h1111_0003, 1'b0);
    read(A_KADDR, 32'h0000_0001);
    check(kern_addr_log.size() == 3, "three kernel writes issued");
    if (kern_addr_log.size() == 3) begin
      check(
          kern_addr_log[0] == 16'hFFFE && kern_addr_log[1] == 16'hFFFF && kern_addr_log[2] == 16'h0,
          "kernel write addresses");
      check(kern_data_log[2] == 32'h1111_0003, "kernel write data");
    end

    // Queue full: wait states follow the stall
    for (int stall = 1; stall <= 8; stall++) begin
      stall_left = stall;
      write(A_KDATA, 32'h2000_0000 + stall, 1'b0, 4'hF, stall);
    end
    read(A_KADDR, 32'h0000_0009);
    check(kern_addr_log.size() == 11, "stalled kernel writes issued once each");

    // Reads return the stored sample once the store answers and step the address
    read(A_KDATA, 32'h0, 5);
    read(A_KADDR, 32'h0000_000A);
    write(A_KADDR, 32'h0000_0001, 1'b0);
    kern_rd_delay = 1;
    read(A_KDATA, 32'h2000_0001, 1);
    kern_rd_delay = 15;
    read(A_KDATA, 32'h2000_0002, 15, 1'b1);
    kern_rd_delay = 5;
    read(A_KADDR, 32'h0000_0003);
    write(A_KADDR, 32'h0000_000A, 1'b0);
    check(kern_rd_requests == 3, "kernel read requests");

    // Slot 3 is type 0 at 8K: samples 4096 to 12287 with base 4
    write(A_SLOT0 + 12'd12, 32'h8000_0004, 1'b0);
    read(A_SLOT0 + 12'd12, 32'h8000_0004);
    check(slot_valid[3] && slot_base[3] == 6'd4, "slot 3 outputs");
    write(A_KADDR, 32'd4095, 1'b0);
    write(A_KDATA, 32'h3000_0000, 1'b0);
    write(A_KDATA, 32'h3000_0001, 1'b1);
    read(A_KADDR, 32'd4096);
    read(A_STATUS, 32'h0000_0200);
    write(A_STATUS, 32'h0000_0200, 1'b0);
    write(A_KADDR, 32'd12287, 1'b0);
    write(A_KDATA, 32'h3000_0002, 1'b1);
    read(A_KADDR, 32'd12287);
    write(A_KADDR, 32'd12288, 1'b0);
    write(A_KDATA, 32'h3000_0003, 1'b0);
    check(kern_addr_log.size() == 13, "refused kernel writes not issued");

    // Base change refused while valid, same base accepted
    write(A_SLOT0 + 12'd12, 32'h8000_0005, 1'b1);
    write(A_SLOT0 + 12'd12, 32'h0000_0005, 1'b1);
    read(A_SLOT0 + 12'd12, 32'h8000_0004);
    write(A_SLOT0 + 12'd12, 32'h0000_0004, 1'b0);
    read(A_SLOT0 + 12'd12, 32'h0000_0004);
    check(!slot_valid[3], "slot 3 cleared");

    // Busy blocks base changes and kernel writes
    slot_busy[3] = 1'b1;
    read(A_SLOT0 + 12'd12, 32'h4000_0004);
    write(A_SLOT0 + 12'd12, 32'h0000_0006, 1'b1);
    write(A_KADDR, 32'd5000, 1'b0);
    write(A_KDATA, 32'h3000_0004, 1'b1);
    slot_busy[3] = 1'b0;
    write(A_KDATA, 32'h3000_0005, 1'b0);
    write(A_SLOT0 + 12'd12, 32'h0000_0006, 1'b0);
    read(A_SLOT0 + 12'd12, 32'h0000_0006);
    check(slot_base[3] == 6'd6, "slot 3 base output");

    // VALID waits for the kernel write queue to drain
    kern_queue_empty = 1'b0;
    write(A_SLOT0 + 12'd12, 32'h8000_0006, 1'b0);
    read(A_SLOT0 + 12'd12, 32'h0000_0006);
    check(!slot_valid[3], "slot valid before the queue drains");
    write(A_KADDR, 32'd6144, 1'b0);
    write(A_KDATA, 32'h3000_0006, 1'b1);
    kern_queue_empty = 1'b1;
    cycles(2);
    check(slot_valid[3], "slot valid after the queue drains");
    read(A_SLOT0 + 12'd12, 32'h8000_0006);

    // Slot 5 is type 0 at 32K, base 63 runs past the end of the store
    write(A_SLOT0 + 12'd20, 32'h8000_003F, 1'b0);
    write(A_KADDR, 32'd64511, 1'b0);
    write(A_KDATA, 32'h3000_0007, 1'b0);
    write(A_KDATA, 32'h3000_0008, 1'b1);
    write(A_KADDR, 32'd31743, 1'b0);
    write(A_KDATA, 32'h3000_0009, 1'b1);
    write(A_KADDR, 32'd31744, 1'b0);
    write(A_KDATA, 32'h3000_000A, 1'b0);

    // Every slot holds its own base
    write(A_SLOT0 + 12'd12, 32'h0000_0006, 1'b0);
    write(A_SLOT0 + 12'd20, 32'h0000_003F, 1'b0);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      write(A_SLOT0 + 12'(4 * s), 32'(s + 1), 1'b0);
    end
    for (int s = 0; s < NUM_SLOTS; s++) begin
      read(A_SLOT0 + 12'(4 * s), 32'(s + 1));
      check(slot_base[s] == 6'(s + 1), $sformatf("slot %0d base output", s));
    end
    check(slot_valid == '0, "all slots cleared");
    write(A_STATUS, 32'hFFFF_FFFF, 1'b0);
    write(A_KADDR, 32'h0, 1'b0);
    end_test("kernel_load");
  endtask

  task automatic test_bank_window();
    int writes_before;
    begin_test();
    writes_before = coef_wr_count;

    // Bank 0 active and locked, bank 1 writable
    write(A_BANK0 + 12'd8, 32'h0000_1234, 1'b1);
    write(A_BANK1 + 12'd20, 32'h0003_FFFF, 1'b0);
    read(A_BANK1 + 12'd20, 32'hFFFF_FFFF, 1);
    write(A_BANK1 + 12'd20, 32'hFFFC_0001, 1'b0);
    read(A_BANK1 + 12'd20, 32'h0000_0001, 1);
    write(A_BANK1 + 12'd384, 32'hFFFF_FFFF, 1'b0);
    read(A_BANK1 + 12'd384, 32'h000F_FFFF, 1);
    write(A_BANK1 + 12'd384, 32'h0001_F000, 1'b0);
    check(coef_wr_count == writes_before + 4, "four coefficient writes");
    read(A_BANK0 + 12'd8, 32'h0, 1);

    // Bank locked from the testbench
    lock_force = 2'b10;
    write(A_BANK1 + 12'd24, 32'h0000_0042, 1'b1);
    lock_force = 2'b00;
    write(A_BANK1 + 12'd24, 32'h0000_0042, 1'b0);
    read(A_BANK1 + 12'd24, 32'h0000_0042, 1);

    // Adaptive mode refuses bank writes and switch requests
    write(A_CTRL, 32'h0000_0006, 1'b0);
    write(A_BANK1 + 12'd24, 32'h0000_0043, 1'b1);
    write(A_DPD_SWITCH, 32'h0000_0001, 1'b1);
    write(A_CTRL, R_CTRL, 1'b0);
    read(A_BANK1 + 12'd24, 32'h0000_0042, 1);
    check(switch_req_count == 0, "no switch request in adaptive mode");
    check(coef_wr_count == writes_before + 5, "refused coefficient writes not issued");
    end_test("bank_window");
  endtask

  task automatic test_switch_request();
    begin_test();
    write(A_DPD_SWITCH, 32'h0000_0000, 1'b0);
    check(switch_req_count == 0, "REQ written as zero");

    // Accepted request and immediate write to the shadow bank
    write(A_DPD_SWITCH, 32'h0000_0001, 1'b0, 4'hF, 0, 1'b1);
    write(A_BANK1, 32'h0000_0001, 1'b1);
    check(switch_req_count == 1, "one switch request pulse");
    read(A_DPD_SWITCH, 32'h0000_3010);

    // Pending and transition refuse a second request
    write(A_DPD_SWITCH, 32'h0000_0001, 1'b1);
    @(negedge clk);
    write(A_CTRL, 32'h0000_0001, 1'b0);
    marker_pulse = 1'b1;
    @(negedge clk);
    marker_pulse = 1'b0;
    read(A_DPD_SWITCH, 32'h0001_3120);
    write(A_DPD_SWITCH, 32'h0000_0001, 1'b1);
    write(A_BANK0, 32'h0000_0001, 1'b1);
    write(A_BANK1, 32'h0000_0001, 1'b1);
    check(switch_req_count == 1, "refused requests give no pulse");
    @(negedge clk);
    leave_pulse = 1'b1;
    @(negedge clk);
    leave_pulse = 1'b0;
    cycles(1);
    read(A_DPD_SWITCH, 32'h0001_2100);
    read(A_STATUS, 32'h0000_0020);
    read(A_CNT_SWITCH, 32'd1);

    // Bank 1 is active now, bank 0 is the shadow
    write(A_BANK0 + 12'd4, 32'h0000_0077, 1'b0);
    write(A_BANK1 + 12'd4, 32'h0000_0077, 1'b1);
    read(A_BANK0 + 12'd4, 32'h0000_0077, 1);

    // A request that times out
    write(A_DPD_SWITCH, 32'h0000_0001, 1'b0);
    check(switch_req_count == 2, "second switch request pulse");
    @(negedge clk);
    timeout_pulse = 1'b1;
    @(negedge clk);
    timeout_pulse = 1'b0;
    cycles(1);
    read(A_DPD_SWITCH, 32'h0001_2100);
    read(A_STATUS, 32'h0000_0060);
    write(A_STATUS, 32'h0000_0060, 1'b0);
    write(A_CTRL, R_CTRL, 1'b0);
    check(locked_writes == 0, "no write reached a locked bank");
    end_test("switch_request");
  endtask

  // Register shadow for the random test
  typedef struct {
    logic [11:0] addr;
    logic [31:0] mask;
    logic [31:0] value;
  } shadow_t;

  function automatic bit value_legal(input logic [11:0] addr, input logic [31:0] data);
    case (addr)
      A_CTRL:   return data[1:0] != 2'd3;
      A_FRAME:  return data[2:0] <= 3'd5 && data[6:4] != 3'd7;
      A_TR_CFG: return data[5:0] >= 6'd1 && data[5:0] <= 6'd32 && data[12:8] <= 5'd16;
      A_KADDR:  return data <= 32'h0000_FFFF;
      default:  return 1'b1;
    endcase
  endfunction

  task automatic test_random();
    shadow_t shadow[8];
    logic [31:0] data;
    logic [31:0] wdata;
    logic [3:0] strb;
    logic [11:0] addr;
    int pick;
    bit expect_error;
    begin_test();
    shadow[0] = '{A_CTRL, 32'h0000_001F, R_CTRL};
    shadow[1] = '{A_FRAME, 32'h0000_0077, R_FRAME};
    shadow[2] = '{A_TR_CFG, 32'hFFFF_1F3F, R_TR_CFG};
    shadow[3] = '{A_TR_CLIP, 32'h0000_FFFF, R_TR_CLIP};
    shadow[4] = '{A_LIM_CLIP, 32'h0000_FFFF, R_LIM_CLIP};
    shadow[5] = '{A_SWITCH_TIMEOUT, 32'hFFFF_FFFF, R_SWITCH_TIMEOUT};
    shadow[6] = '{A_IRQ_MASK, 32'hFFFF_FFFF, 32'h0};
    shadow[7] = '{A_KADDR, 32'h0000_FFFF, 32'h0};

    for (int n = 0; n < 600; n++) begin
      pick = $urandom_range(7);
      addr = shadow[pick].addr;
      if ($urandom_range(19) == 0) begin
        addr[1:0] = 2'($urandom_range(3));
      end
      if ($urandom_range(2) == 0) begin
        access (1'b0, addr, '0, 4'h0, 1'($urandom_range(1)), data);
        expect_error = addr[1:0] != 2'b00;
        check(last_error == expect_error, $sformatf("random read 0x%03h PSLVERR", addr));
        if (!expect_error) begin
          check(data == shadow[pick].value, $sformatf(
                "random read 0x%03h = 0x%08h, expected 0x%08h", addr, data, shadow[pick].value));
        end
      end else begin
        wdata = $urandom();
        if ($urandom_range(1) == 0) begin
          wdata[5:0] = 6'($urandom_range(1, 32));
          wdata[12:8] = 5'($urandom_range(16));
          wdata[6:4] = 3'($urandom_range(6));
          wdata[2:0] = 3'($urandom_range(5));
          wdata[1] = 1'b0;
          if (shadow[pick].addr == A_KADDR) begin
            wdata[31:16] = '0;
          end
        end
        strb = ($urandom_range(9) == 0) ? 4'($urandom_range(14)) : 4'hF;
        access (1'b1, addr, wdata, strb, 1'($urandom_range(1)), data);
        expect_error = addr[1:0] != 2'b00 || strb != 4'hF || !value_legal(addr, wdata);
        check(last_error == expect_error, $sformatf(
              "random write 0x%03h = 0x%08h strobe %h PSLVERR", addr, wdata, strb));
        if (!expect_error) begin
          shadow[pick].value = wdata & shadow[pick].mask;
        end
      end
    end
    @(negedge clk);
    u_apb.release_bus();

    check(intake_cfg.clip == shadow[3].value[15:0], "random TR clip output");
    check(lim_clip == shadow[4].value[15:0], "random limiter clip output");
    check(switch_timeout == shadow[5].value, "random switch timeout output");
    check(dpd_mode == dpd_mode_e'(shadow[0].value[1:0]), "random DPD mode output");
    end_test("random_registers");
  endtask


  // ---------------------------------------------------------------------------
  // Adaptation registers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] cap_word(input int select, input int index);
    return {6'h2A, 8'(select), 3'b000, 15'(index)};
  endfunction

  task automatic test_adapt_reset_values();
    begin_test();
    apply_reset(3);
    read(A_ADAPT_CTRL, 32'h0);
    read(A_ADAPT_STATUS, 32'h0);
    read(A_ADAPT_ROUNDS, 32'd8);
    read(A_ADAPT_ITERS, 32'd1);
    read(A_ADAPT_DAMPING, 32'h6000);
    read(A_ADAPT_LAMBDA, 32'h0010);
    read(A_ADAPT_EPSILON, 32'h0100);
    read(A_PIVOT_MIN, 32'h40);
    read(A_NMSE_MARGIN, 32'hA000);
    read(A_CAP_LEN, 32'd16384);
    read(A_CORR_LEN, 32'd4096);
    read(A_COARSE_DELAY, 32'd16);
    read(A_CLIP_LIMIT, 32'd0);
    read(A_KNOT_MIN_COUNT, 32'd16);
    read(A_KNOT_MIN_OCCUPIED, 32'd8);
    read(A_CHECK_REJECT_LIMIT, 32'd2);
    read(A_SETTLE, 32'd0);
    for (logic [11:0] a = A_ERR_LO; a <= A_CAP_ADDR; a += 4) begin
      read(a, 32'h0);
    end
    check(adapt_cfg.rounds == 8 && adapt_cfg.iters == 1 && adapt_cfg.damping == 16'h6000,
          "sequencer settings at reset");
    check(capture_cfg.cap_len == 16384 && capture_cfg.corr_len == 4096 &&
          capture_cfg.coarse_delay == 16 && capture_cfg.clip_limit == 0,
          "capture settings at reset");
    end_test("adapt_reset_values");
  endtask

  task automatic test_adapt_settings();
    logic [11:0] read_only[] = '{A_ADAPT_STATUS, A_ERR_LO, A_ERR_HI, A_PWR_LO, A_PWR_HI, A_ALIGN,
                                 A_GAIN, A_CAP_STATUS, A_CAP_X, A_CAP_U, A_CAP_Y};
    begin_test();
    // Legal values are stored and reach the units
    write(A_ADAPT_ROUNDS, 32'd255, 1'b0);
    write(A_ADAPT_ITERS, 32'd15, 1'b0);
    write(A_ADAPT_DAMPING, 32'h8000, 1'b0);
    write(A_ADAPT_LAMBDA, 32'h1234, 1'b0);
    write(A_ADAPT_EPSILON, 32'h5678, 1'b0);
    write(A_PIVOT_MIN, 32'hDEAD_BEEF, 1'b0);
    write(A_NMSE_MARGIN, 32'hFFFF, 1'b0);
    write(A_CAP_LEN, 32'd64, 1'b0);  // below CORR_LEN is legal for CAP_LEN itself
    write(A_CORR_LEN, 32'd64, 1'b0);
    write(A_CAP_LEN, 32'd64, 1'b0);
    write(A_COARSE_DELAY, 32'd65535, 1'b0);
    write(A_CLIP_LIMIT, 32'd1234, 1'b0);
    write(A_KNOT_MIN_COUNT, 32'd32767, 1'b0);
    write(A_KNOT_MIN_OCCUPIED, 32'd32, 1'b0);
    write(A_CHECK_REJECT_LIMIT, 32'd15, 1'b0);
    write(A_SETTLE, 32'hFFFF_FFFF, 1'b0);
    write(A_CAP_ADDR, 32'd100, 1'b0);
    read(A_ADAPT_ROUNDS, 32'd255);
    read(A_ADAPT_ITERS, 32'd15);
    read(A_ADAPT_DAMPING, 32'h8000);
    read(A_ADAPT_LAMBDA, 32'h1234);
    read(A_ADAPT_EPSILON, 32'h5678);
    read(A_PIVOT_MIN, 32'hDEAD_BEEF);
    read(A_NMSE_MARGIN, 32'hFFFF);
    read(A_CAP_LEN, 32'd64);
    read(A_CORR_LEN, 32'd64);
    read(A_COARSE_DELAY, 32'd65535);
    read(A_CLIP_LIMIT, 32'd1234);
    read(A_KNOT_MIN_COUNT, 32'd32767);
    read(A_KNOT_MIN_OCCUPIED, 32'd32);
    read(A_CHECK_REJECT_LIMIT, 32'd15);
    read(A_SETTLE, 32'hFFFF_FFFF);
    read(A_CAP_ADDR, 32'd100);
    check(adapt_cfg.lambda == 16'h1234 && adapt_cfg.epsilon == 16'h5678 &&
          adapt_cfg.pivot_min == 32'hDEAD_BEEF && adapt_cfg.settle == 32'hFFFF_FFFF,
          "solver settings output");
    check(capture_cfg.cap_len == 64 && capture_cfg.coarse_delay == 16'hFFFF &&
          capture_cfg.clip_limit == 1234, "capture settings output");

    // Out of range values error and change nothing
    write(A_ADAPT_ROUNDS, 32'd0, 1'b1);
    write(A_ADAPT_ROUNDS, 32'd256, 1'b1);
    write(A_ADAPT_ITERS, 32'd0, 1'b1);
    write(A_ADAPT_ITERS, 32'd16, 1'b1);
    write(A_ADAPT_DAMPING, 32'h8001, 1'b1);
    write(A_CAP_LEN, 32'd63, 1'b1);
    write(A_CAP_LEN, 32'd16385, 1'b1);
    write(A_CORR_LEN, 32'd63, 1'b1);
    write(A_CORR_LEN, 32'd65, 1'b1);  // above CAP_LEN
    write(A_COARSE_DELAY, 32'd3, 1'b1);
    write(A_COARSE_DELAY, 32'h0001_0000, 1'b1);
    write(A_KNOT_MIN_OCCUPIED, 32'd1, 1'b1);
    write(A_KNOT_MIN_OCCUPIED, 32'd33, 1'b1);
    write(A_CHECK_REJECT_LIMIT, 32'd0, 1'b1);
    write(A_ADAPT_ROUNDS, 32'd7, 1'b1, 4'h1);
    read(A_ADAPT_ROUNDS, 32'd255);
    read(A_ADAPT_ITERS, 32'd15);
    read(A_ADAPT_DAMPING, 32'h8000);
    read(A_CAP_LEN, 32'd64);
    read(A_CORR_LEN, 32'd64);
    read(A_COARSE_DELAY, 32'd65535);
    read(A_KNOT_MIN_OCCUPIED, 32'd32);
    read(A_CHECK_REJECT_LIMIT, 32'd15);

    // Read-only registers refuse writes
    foreach (read_only[n]) begin
      write(read_only[n], 32'h1, 1'b1);
    end
    // Unmapped words past the block
    read_error(12'h270);
    read_error(12'h3FC);
    end_test("adapt_settings");
  endtask

  task automatic test_adapt_commands();
    begin_test();
    write(A_CTRL, 32'h0000_0005, 1'b0);  // frozen
    cmd_start_count   = 0;
    cmd_stop_count    = 0;
    cmd_capture_count = 0;
    write(A_ADAPT_CTRL, 32'h1, 1'b1);
    cycles(2);
    check(cmd_start_count == 0, "START outside adaptive mode reached the sequencer");
    write(A_ADAPT_CTRL, 32'h6, 1'b0);
    cycles(2);
    check(cmd_stop_count == 1 && cmd_capture_count == 1, "STOP and CAPTURE outside adaptive");
    write(A_CTRL, 32'h0000_0006, 1'b0);  // adaptive
    write(A_ADAPT_CTRL, 32'h1, 1'b0);
    cycles(2);
    check(cmd_start_count == 1, "START in adaptive mode");
    read(A_ADAPT_CTRL, 32'h0);

    // Software writes and switch requests are refused in adaptive mode
    write(A_BANK0 + 12'(4 * 3), 32'h1, 1'b1);
    write(A_BANK1 + 12'(4 * 3), 32'h1, 1'b1);
    write(A_DPD_SWITCH, 32'h1, 1'b1);

    // Sequencer status
    adapt_step        = STEP_WRITE;
    adapt_round_count = 8'd37;
    adapt_busy        = 1'b1;
    adapt_unchecked   = 1'b1;
    adapt_prev_bank   = 1'b1;
    adapt_phase       = PHASE_WRITE;
    read(A_ADAPT_STATUS, 32'h0007_2579);

    // Every phase value in bits 7:4, next to the step and the round count
    adapt_step = STEP_SWITCH;
    for (int value = PHASE_IDLE; value <= PHASE_CHECK; value++) begin
      adapt_phase = adapt_phase_e'(value);
      read(A_ADAPT_STATUS, 32'h0007_250A | (32'(value) << 4));
    end
    adapt_step        = STEP_IDLE;
    adapt_phase       = PHASE_IDLE;
    adapt_round_count = '0;
    adapt_busy        = 1'b0;
    adapt_unchecked   = 1'b0;
    adapt_prev_bank   = 1'b0;

    // The sequencer owns the bank port in adaptive mode
    @(negedge clk);
    adapt_coef_wr_en    = 1'b1;
    adapt_coef_wr_bank  = 1'b1;
    adapt_coef_wr_index = 7'd5;
    adapt_coef_wr_data  = 32'h0000_1234;
    @(negedge clk);
    adapt_coef_wr_en = 1'b0;
    check(bank_mem[1][5] == 32'h0000_1234, "sequencer write did not reach the bank");
    check(!sw_coef_wr_en, "sequencer write reported as a software write");
    @(negedge clk);
    adapt_switch_req = 1'b1;
    @(negedge clk);
    adapt_switch_req = 1'b0;
    check(pending_m, "sequencer switch request lost");
    pulse_marker_leave();
    write(A_CTRL, 32'h0000_0004, 1'b0);
    end_test("adapt_commands");
  endtask

  task automatic pulse_marker_leave();
    @(negedge clk);
    marker_pulse = 1'b1;
    @(negedge clk);
    marker_pulse = 1'b0;
    leave_pulse  = 1'b1;
    @(negedge clk);
    leave_pulse = 1'b0;
  endtask

  task automatic test_adapt_events();
    begin_test();
    write(A_STATUS, 32'hFFFF_FFFF, 1'b0);
    for (int e = 0; e < 8; e++) begin
      @(negedge clk);
      adapt_events[e] = 1'b1;
      @(negedge clk);
      adapt_events[e] = 1'b0;
      read(A_STATUS, 32'(1 << (16 + e)));
      write(A_STATUS, 32'(1 << (16 + e)), 1'b0);
    end
    read(A_STATUS, 32'h0);
    end_test("adapt_events");
  endtask

  task automatic test_capture_results();
    capture_result_t result;
    begin_test();
    // Accepted capture
    result            = '0;
    result.bank       = 1'b1;
    result.delay      = 6'd45;
    result.frac       = -16'sd1234;
    result.gain.i     = 16'sh1000;
    result.gain.q     = -16'sh0100;
    result.err        = 48'hABCD_1234_5678;
    result.pwr        = 48'h0123_8765_4321;
    result.clip_count = 15'd3;
    @(negedge clk);
    capture_result = result;
    capture_done   = 1'b1;
    @(negedge clk);
    capture_done = 1'b0;
    read(A_ERR_LO, 32'h1234_5678);
    read(A_ERR_HI, 32'h0000_ABCD);
    read(A_PWR_LO, 32'h8765_4321);
    read(A_PWR_HI, 32'h0000_0123);
    read(A_ALIGN, {16'hFB2E, 16'd45});
    read(A_GAIN, 32'hFF00_1000);
    read(A_CAP_STATUS, 32'h0003_0100);

    // A rejected capture changes the causes only
    result.cause      = 4'b0101;
    result.bank       = 1'b0;
    result.err        = 48'h1;
    result.clip_count = 15'd9;
    @(negedge clk);
    capture_result = result;
    capture_done   = 1'b1;
    @(negedge clk);
    capture_done = 1'b0;
    read(A_ERR_LO, 32'h1234_5678);
    read(A_CAP_STATUS, 32'h0009_0005);
    capture_busy = 1'b1;
    read(A_CAP_STATUS, 32'h0009_0085);
    capture_busy = 1'b0;
    end_test("capture_results");
  endtask

  task automatic test_capture_readback();
    begin_test();
    write(A_CAP_LEN, 32'd128, 1'b0);
    write(A_CAP_ADDR, 32'd7, 1'b0);
    read(A_CAP_X, cap_word(0, 7), 3);
    read(A_CAP_U, cap_word(1, 7), 3);
    read(A_CAP_ADDR, 32'd7);
    read(A_CAP_Y, cap_word(2, 7), 3);
    read(A_CAP_Y, cap_word(2, 8), 3, 1'b1);
    read(A_CAP_ADDR, 32'd9);

    // Index limits: x and u below CAP_LEN, y below CAP_LEN + 72
    write(A_CAP_ADDR, 32'd127, 1'b0);
    read(A_CAP_X, cap_word(0, 127), 3);
    write(A_CAP_ADDR, 32'd128, 1'b0);
    read_error(A_CAP_X);
    check(last_waits == 0, "erroring capture read waited");
    read_error(A_CAP_U);
    read(A_CAP_Y, cap_word(2, 128), 3);
    write(A_CAP_ADDR, 32'd199, 1'b0);
    read(A_CAP_Y, cap_word(2, 199), 3);
    read_error(A_CAP_Y);
    read(A_CAP_ADDR, 32'd200);

    // Refused while the capture memories are busy, and no increment
    write(A_CAP_ADDR, 32'd3, 1'b0);
    capture_busy = 1'b1;
    read_error(A_CAP_Y);
    read_error(A_CAP_X);
    capture_busy = 1'b0;
    read(A_CAP_ADDR, 32'd3);
    write(A_CAP_LEN, 32'd16384, 1'b0);
    end_test("capture_readback");
  endtask

  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    bit error;
    int waits;
    bit aborted;
    begin_test();
    write(A_CTRL, 32'h0000_0019, 1'b0);
    write(A_SLOT0, 32'h8000_0002, 1'b0);
    write(A_KADDR, 32'h0, 1'b0);
    pulse(0);
    pulse(4);
    stall_left = 40;
    fork
      u_apb.transfer(1'b1, A_KDATA, 32'h5555_AAAA, 4'hF, 1'b0, data, error, waits, aborted);
      begin
        repeat (5) @(negedge clk);
        check(!pready && kern_wr_en, "kernel write waiting");
        apply_reset(3);
      end
    join
    check(aborted, "transfer cut by reset");
    stall_left = 0;

    // First access in the first cycle after reset
    read(A_CTRL, R_CTRL);
    read(A_SLOT0, 32'h0);
    read(A_STATUS, 32'h0);
    read(A_CNT_EARLY_LAST, 32'h0);
    read(A_CNT_SYM_IN, 32'h0);
    read(A_KADDR, 32'h0);
    read(A_DPD_SWITCH, 32'h0000_1000);
    check(!kern_wr_en && slot_valid == '0, "kernel port idle after reset");

    // Reset in the middle of a bank read
    fork
      u_apb.transfer(1'b0, A_BANK1, '0, 4'h0, 1'b0, data, error, waits, aborted);
      begin
        @(negedge clk);
        @(negedge clk);
        apply_reset(2);
      end
    join
    read(A_BANK1, 32'h0001_0000, 1);
    end_test("reset_mid_traffic");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    void'($urandom(32'h7D0E_0001));
    repeat (3) @(negedge clk);
    apply_reset(4);

    test_reset_values();
    test_read_write();
    test_read_only();
    test_errors_protocol();
    test_word_ranges();
    test_status_w1c();
    test_counters();
    test_irq();
    test_kernel_load();
    test_bank_window();
    test_switch_request();
    test_random();
    test_adapt_reset_values();
    test_adapt_settings();
    test_adapt_commands();
    test_adapt_events();
    test_capture_results();
    test_capture_readback();
    test_reset_mid_traffic();

    if (failed_tests == 0 && errors == 0) begin
      $display("regs testbench: %0d transfers, all tests passed", u_apb.transfers);
      $finish;
    end else begin
      $display("regs testbench: %0d failing tests, %0d errors", failed_tests, errors);
      $fatal(1, "regs testbench failed");
    end
  end

  initial begin
    #5ms;
    $display("FAIL timeout");
    $fatal(1, "regs testbench timed out");
  end

endmodule
