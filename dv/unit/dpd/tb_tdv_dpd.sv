// =============================================================================
// tb_tdv_dpd.sv : predistorter unit testbench
// =============================================================================
module tb_tdv_dpd;
  import tdv_pkg::*;

  localparam real CLK_PERIOD = 13.672;
  localparam int WRITE_QUEUE_DEPTH = 256;

  // ---------------------------------------------------------------------------
  // DUT connections
  // ---------------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n;
  logic                         enable;
  csample_t                     sample;
  logic                         marker;
  dpd_mode_e                    mode;
  logic                         coef_wr_en;
  logic                         coef_wr_bank;
  logic      [BANK_INDEX_W-1:0] coef_wr_index;
  logic      [            31:0] coef_wr_data;
  logic                         coef_rd_en;
  logic                         coef_rd_bank;
  logic      [BANK_INDEX_W-1:0] coef_rd_index;
  logic      [            31:0] coef_rd_data;
  logic                         switch_req;
  logic      [            31:0] switch_timeout;
  logic                         switch_pending;
  logic                         switch_done;
  logic                         switch_timeout_evt;
  logic                         active_bank;
  logic      [             1:0] bank_locked;
  dpd_mode_e                    active_mode;
  csample_t                     tap_x;
  csample_t                     tap_u;
  logic                         tap_valid;
  logic                         tap_marker;
  csample_t                     out_sample;
  logic                         out_marker;

  tdv_dpd u_dpd (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_sample        (sample),
      .i_marker        (marker),
      .i_mode          (mode),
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
      .o_sample        (out_sample),
      .o_marker        (out_marker)
  );

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2.0) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Shadow write queue
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                    bank;
    logic [BANK_INDEX_W-1:0] index;
    logic [31:0]             data;
  } coef_write_t;

  coef_write_t        write_queue     [$];
  int unsigned        deferred_writes;

  // ---------------------------------------------------------------------------
  // Plan player
  // ---------------------------------------------------------------------------
  // Inputs change and outputs are logged on the falling edge, so each log
  // line holds what the DUT samples and shows at the following rising edge.
  string              plan_path;
  string              log_path;
  int                 plan_fd;
  int                 log_fd;
  int                 fields;
  int unsigned        cycle;

  logic        [ 3:0] plan_rst_n;
  logic        [ 3:0] plan_enable;
  logic        [ 3:0] plan_marker;
  logic        [31:0] plan_sample;
  logic        [ 3:0] plan_mode;
  logic        [ 3:0] plan_req;
  logic        [ 3:0] plan_wr_en;
  logic        [ 3:0] plan_wr_bank;
  logic        [ 7:0] plan_wr_index;
  logic        [31:0] plan_wr_data;
  logic        [ 3:0] plan_rd_en;
  logic        [ 3:0] plan_rd_bank;
  logic        [ 7:0] plan_rd_index;
  logic        [31:0] plan_timeout;

  initial begin
    rst_n           = 1'b0;
    enable          = 1'b0;
    sample          = '0;
    marker          = 1'b0;
    mode            = DPD_BYPASS;
    coef_wr_en      = 1'b0;
    coef_wr_bank    = 1'b0;
    coef_wr_index   = '0;
    coef_wr_data    = '0;
    coef_rd_en      = 1'b0;
    coef_rd_bank    = 1'b0;
    coef_rd_index   = '0;
    switch_req      = 1'b0;
    switch_timeout  = '0;
    deferred_writes = 0;
    cycle           = 0;

    if (!$value$plusargs("plan=%s", plan_path)) $fatal(1, "no +plan= given");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "no +log= given");
    plan_fd = $fopen(plan_path, "r");
    if (plan_fd == 0) $fatal(1, "cannot open %s", plan_path);
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_path);

    forever begin
      @(negedge clk);
      fields = $fscanf(
          plan_fd,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
          plan_rst_n,
          plan_enable,
          plan_marker,
          plan_sample,
          plan_mode,
          plan_req,
          plan_wr_en,
          plan_wr_bank,
          plan_wr_index,
          plan_wr_data,
          plan_rd_en,
          plan_rd_bank,
          plan_rd_index,
          plan_timeout
      );
      if (fields != 14) break;

      // Stream and control
      rst_n          = plan_rst_n[0];
      enable         = plan_enable[0];
      marker         = plan_marker[0];
      sample         = plan_sample;
      mode           = dpd_mode_e'(plan_mode[1:0]);
      switch_req     = plan_req[0];
      switch_timeout = plan_timeout;
      coef_rd_en     = plan_rd_en[0];
      coef_rd_bank   = plan_rd_bank[0];
      coef_rd_index  = plan_rd_index[BANK_INDEX_W-1:0];

      // Shadow writes wait while the bank shows locked
      if (plan_wr_en[0]) begin
        if (write_queue.size() >= WRITE_QUEUE_DEPTH) $fatal(1, "write queue overflow");
        write_queue.push_back('{plan_wr_bank[0], plan_wr_index[BANK_INDEX_W-1:0], plan_wr_data});
      end
      coef_wr_en = 1'b0;
      if (write_queue.size() > 0) begin
        if (!bank_locked[write_queue[0].bank]) begin
          coef_wr_en    = 1'b1;
          coef_wr_bank  = write_queue[0].bank;
          coef_wr_index = write_queue[0].index;
          coef_wr_data  = write_queue[0].data;
          void'(write_queue.pop_front());
        end else begin
          deferred_writes++;
        end
      end

      $fdisplay(log_fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h", out_sample,
                out_marker, switch_pending, switch_done, switch_timeout_evt, active_bank,
                bank_locked, active_mode, tap_x, tap_u, tap_valid, tap_marker, coef_rd_data,
                coef_wr_en, coef_wr_bank, coef_wr_index, coef_wr_data);
      cycle++;
    end

    $fclose(plan_fd);
    $fclose(log_fd);
    $display("tb_tdv_dpd: %0d cycles, %0d deferred write cycles, %0d writes left", cycle,
             deferred_writes, write_queue.size());
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_write_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) coef_wr_en |-> !bank_locked[coef_wr_bank]);

  a_active_locked :
  assert property (@(posedge clk) disable iff (!rst_n) bank_locked[active_bank]);

  a_pending_locks_both :
  assert property (@(posedge clk) disable iff (!rst_n) switch_pending |-> (&bank_locked));

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) switch_done |=> !switch_done);

  a_timeout_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) switch_timeout_evt |=> !switch_timeout_evt);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        out_marker,
        switch_pending,
        switch_done,
        switch_timeout_evt,
        active_bank,
        bank_locked,
        active_mode,
        tap_valid,
        tap_marker
      }
  ));

endmodule
