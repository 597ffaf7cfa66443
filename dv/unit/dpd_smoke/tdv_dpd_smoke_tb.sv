// =============================================================================
// tdv_dpd_smoke_tb.sv : DPD bring-up check with identity-equivalent banks
// =============================================================================
module tdv_dpd_smoke_tb;
  import tdv_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  localparam int LATENCY = 35;
  localparam int SYMBOL_LEN = 150;
  localparam int SEED = 7;
  localparam int STALL_CYCLES = 8;
  localparam logic [31:0] ONE = 32'h0001_0000;
  localparam logic [31:0] MINUS_ONE = 32'hABCF_0000;  // -1.0 with junk above bit 17

  typedef enum int {
    KIND_IDENTITY,
    KIND_J_MINUS_J,
    KIND_J_J
  } bank_kind_e;

  typedef struct {
    csample_t x;
    csample_t u;
    logic     marker;
    logic     bank_switch;
  } expect_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                         clk;
  logic                         rst_n;
  logic                         enable;
  csample_t                     sample_in;
  logic                         marker_in;
  dpd_mode_e                    mode;
  logic                         wr_en;
  logic                         wr_bank;
  logic      [BANK_INDEX_W-1:0] wr_index;
  logic      [            31:0] wr_data;
  logic                         rd_en;
  logic                         rd_bank;
  logic      [BANK_INDEX_W-1:0] rd_index;
  logic      [            31:0] rd_data;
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
  csample_t                     sample_out;
  logic                         marker_out;

  tdv_dpd u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_sample        (sample_in),
      .i_marker        (marker_in),
      .i_mode          (mode),
      .i_coef_wr_en    (wr_en),
      .i_coef_wr_bank  (wr_bank),
      .i_coef_wr_index (wr_index),
      .i_coef_wr_data  (wr_data),
      .i_coef_rd_en    (rd_en),
      .i_coef_rd_bank  (rd_bank),
      .i_coef_rd_index (rd_index),
      .o_coef_rd_data  (rd_data),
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
      .o_sample        (sample_out),
      .o_marker        (marker_out)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int         errors = 0;
  int         outputs_checked = 0;
  int         markers_in = 0;
  int         switches_done = 0;
  int         timeouts_seen = 0;
  int         enable_percent = 100;
  bit         request_next = 1'b0;
  bit         request_with_marker = 1'b0;
  bit         stall_on_switch = 1'b0;
  int         stall_done_checks = 0;
  int         stall_unlocked_cycles = 0;
  int         stall_writes = 0;
  bank_kind_e bank_kind                  [2];

  task automatic fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  function automatic sample_t negate(input sample_t value);
    return (value == -16'sd32768) ? 16'sd32767 : -value;
  endfunction

  function automatic csample_t expected_u(input csample_t x, input logic bank, input logic bypass);
    csample_t u;
    u = x;
    if (!bypass && bank_kind[bank] == KIND_J_J) begin
      u.i = negate(x.i);
      u.q = negate(x.q);
    end
    return u;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus stream
  // ---------------------------------------------------------------------------
  // A sample and its marker are held until an enabled cycle takes them. With
  // stall_on_switch set, enable is held low for STALL_CYCLES from the edge that
  // loads the next switch marker into the output register.
  int   taken = 0;
  int   switch_countdown = 0;
  int   stall_left = 0;
  logic stall_active;
  logic stall_first;

  always @(posedge clk) begin
    logic next_enable;
    logic next_marker;
    if (!rst_n) begin
      taken = 0;
      switch_countdown = 0;
      stall_left = 0;
      enable       <= 1'b0;
      sample_in    <= '0;
      marker_in    <= 1'b0;
      switch_req   <= 1'b0;
      stall_active <= 1'b0;
      stall_first  <= 1'b0;
    end else begin
      next_marker = marker_in;
      if (enable) begin
        taken++;
        sample_in.i <= sample_t'($urandom);
        sample_in.q <= sample_t'($urandom);
        next_marker = (taken % SYMBOL_LEN) == 5;
      end

      // Directed stall on the switch marker
      stall_first <= 1'b0;
      if (stall_left > 0) begin
        stall_left--;
      end
      if (enable && switch_countdown > 0) begin
        switch_countdown--;
        if (switch_countdown == 0) begin
          stall_left = STALL_CYCLES;
          stall_first <= 1'b1;
        end
      end
      if (stall_on_switch && enable && marker_in && switch_pending && !switch_timeout_evt) begin
        switch_countdown = LATENCY - 1;
        stall_on_switch  = 1'b0;
      end
      stall_active <= stall_left > 0;

      next_enable = (stall_left == 0) && ($urandom_range(99) < enable_percent);
      marker_in <= next_marker;
      enable    <= next_enable;
      if (request_next) begin
        switch_req <= 1'b1;
        request_next = 1'b0;
      end else if (request_with_marker && next_marker && next_enable) begin
        switch_req <= 1'b1;
        request_with_marker = 1'b0;
      end else begin
        switch_req <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model and checks
  // ---------------------------------------------------------------------------
  expect_t   pipe             [$];
  logic      model_bank;
  dpd_mode_e model_mode;
  logic      model_pending;
  logic      model_transition;
  int        model_elapsed;
  logic      front_new;

  task automatic model_reset();
    expect_t idle;
    idle = '{x: '0, u: '0, marker: 1'b0, bank_switch: 1'b0};
    pipe.delete();
    for (int k = 0; k < LATENCY; k++) begin
      pipe.push_back(idle);
    end
    model_bank       = 1'b0;
    model_mode       = DPD_BYPASS;
    model_pending    = 1'b0;
    model_transition = 1'b0;
    model_elapsed    = 0;
  endtask

  always @(posedge clk) begin
    expect_t       entering;
    expect_t       leaving;
    logic          timeout_due;
    logic          done_due;
    logic    [1:0] locks;
    logic          transition_now;
    if (!rst_n) begin
      model_reset();
      front_new = 1'b0;
    end else begin
      // Control outputs against the model state of this cycle. Done is due in
      // the first cycle the switch sample is on the output, enabled or not.
      locks = (model_pending || model_transition) ? 2'b11 : (model_bank ? 2'b10 : 2'b01);
      timeout_due = model_pending && (model_elapsed >= int'(switch_timeout));
      done_due = front_new && pipe[0].bank_switch;
      transition_now = model_transition;
      if (switch_pending !== model_pending) fail("switch pending");
      if (active_mode !== model_mode) fail("active mode");
      if (active_bank !== model_bank) fail("active bank");
      if (bank_locked !== locks) fail($sformatf("bank locks %b, expected %b", bank_locked, locks));
      if (switch_timeout_evt !== timeout_due) fail("switch timeout pulse");
      if (switch_done !== done_due) fail("switch done pulse");
      if (tap_valid !== enable) fail("tap valid");
      if (wr_en && bank_locked[wr_bank]) fail("testbench wrote a locked bank");
      if (switch_done) switches_done++;
      if (switch_timeout_evt) timeouts_seen++;
      if (done_due) model_transition = 1'b0;

      // Directed stall: done in the first stalled cycle, then the old bank is free
      if (stall_active && enable) fail("enable high during a directed stall");
      if (stall_first) begin
        stall_done_checks++;
        if (!switch_done || !marker_out) fail("switch done not in the first stalled cycle");
      end else if (stall_active) begin
        if (!marker_out) fail("switch marker left the output during the stall");
        if (bank_locked[!active_bank]) fail("old bank still locked during the stall");
        stall_unlocked_cycles++;
      end
      if (stall_active && wr_en) stall_writes++;

      // Sample leaving
      if (enable) begin
        leaving = pipe.pop_front();
        outputs_checked++;
        if (sample_out !== leaving.u || marker_out !== leaving.marker || tap_x !== leaving.x
            || tap_u !== leaving.u || tap_marker !== leaving.marker) begin
          fail($sformatf(
               "output %0d: u %h x %h m %b, expected u %h x %h m %b",
               outputs_checked,
               sample_out,
               tap_x,
               marker_out,
               leaving.u,
               leaving.x,
               leaving.marker
               ));
        end
      end
      front_new = enable;

      // Switch request and timeout
      entering.bank_switch = 1'b0;
      if (model_pending) begin
        if (timeout_due) begin
          model_pending = 1'b0;
        end else if (enable && marker_in) begin
          model_pending        = 1'b0;
          model_transition     = 1'b1;
          model_bank           = !model_bank;
          entering.bank_switch = 1'b1;
        end else begin
          model_elapsed++;
        end
      end
      if (switch_req && !model_pending && !transition_now && !entering.bank_switch) begin
        model_pending = 1'b1;
        model_elapsed = 0;
      end

      // Sample entering
      if (enable) begin
        if (marker_in) begin
          model_mode = mode;
          markers_in++;
        end
        entering.x      = sample_in;
        entering.marker = marker_in;
        entering.u      = expected_u(sample_in, model_bank, model_mode == DPD_BYPASS);
        pipe.push_back(entering);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Register port tasks
  // ---------------------------------------------------------------------------
  task automatic write_word(input logic bank, input int index, input logic [31:0] data);
    while (bank_locked[bank]) @(posedge clk);
    wr_en    <= 1'b1;
    wr_bank  <= bank;
    wr_index <= BANK_INDEX_W'(index);
    wr_data  <= data;
    @(posedge clk);
    wr_en <= 1'b0;
  endtask

  task automatic read_check(input logic bank, input int index, input logic [31:0] expected);
    rd_en    <= 1'b1;
    rd_bank  <= bank;
    rd_index <= BANK_INDEX_W'(index);
    @(posedge clk);
    rd_en <= 1'b0;
    @(posedge clk);
    if (rd_data !== expected) begin
      fail($sformatf("bank %0d word %0d reads %h, expected %h", bank, index, rd_data, expected));
    end
  endtask

  task automatic wait_markers(input int count);
    int target;
    target = markers_in + count;
    while (markers_in < target) @(posedge clk);
  endtask

  task automatic switch_banks();
    int target;
    target = switches_done + 1;
    wait_markers(1);
    request_next = 1'b1;
    while (switches_done < target) @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int timeouts_before;
    void'($urandom(SEED));
    bank_kind[0]   = KIND_IDENTITY;
    bank_kind[1]   = KIND_IDENTITY;
    rst_n          = 1'b0;
    mode           = DPD_BYPASS;
    wr_en          = 1'b0;
    wr_bank        = 1'b0;
    wr_index       = '0;
    wr_data        = '0;
    rd_en          = 1'b0;
    rd_bank        = 1'b0;
    rd_index       = '0;
    switch_timeout = 32'd100000;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Identity in bypass, then frozen from a marker
    wait_markers(2);
    mode <= DPD_FROZEN;
    wait_markers(2);
    if (active_mode !== DPD_FROZEN) fail("frozen mode not applied");

    // Bank 1 with h_in = j and h_out = -j
    read_check(1'b0, 0, ONE);
    read_check(1'b1, 96, 32'h0001_F000);
    write_word(1'b1, 0, 32'h0);
    write_word(1'b1, 1, ONE);
    write_word(1'b1, 80, 32'h0);
    write_word(1'b1, 81, MINUS_ONE);
    bank_kind[1] = KIND_J_MINUS_J;
    read_check(1'b1, 1, ONE);
    read_check(1'b1, 81, 32'hFFFF_0000);
    read_check(1'b1, 16, ONE);
    enable_percent = 70;
    switch_banks();
    wait_markers(1);
    mode <= DPD_ADAPTIVE;
    wait_markers(2);

    // Back to bank 0, then bank 1 with h_out = j so that u = -x
    switch_banks();
    write_word(1'b1, 81, ONE);
    write_word(1'b1, 96, 32'hFFFF_FFFF);
    bank_kind[1] = KIND_J_J;
    read_check(1'b1, 96, 32'h000F_FFFF);
    switch_banks();
    wait_markers(1);
    mode <= DPD_BYPASS;
    wait_markers(2);
    mode <= DPD_FROZEN;
    wait_markers(2);

    // A request on the marker's own edge waits for the next marker
    request_with_marker = 1'b1;
    wait_markers(1);
    @(posedge clk);
    if (!switch_pending) fail("request with marker not pending");
    wait_markers(1);
    repeat (LATENCY + 2) @(posedge clk);
    if (active_bank !== 1'b0) fail("request with marker did not switch at the next marker");

    // Timeouts, 25 cycles and at once
    timeouts_before = timeouts_seen;
    switch_timeout <= 32'd25;
    wait_markers(1);
    request_next = 1'b1;
    repeat (40) @(posedge clk);
    switch_timeout <= 32'd0;
    request_next = 1'b1;
    repeat (5) @(posedge clk);
    if (timeouts_seen != timeouts_before + 2) fail("timeout count");
    if (active_bank !== 1'b0) fail("timed-out request switched");
    switch_timeout <= 32'd100000;
    wait_markers(2);

    // Switch marker held on the output by a stalled DAC, with a write to the
    // old bank inside the stall
    stall_on_switch = 1'b1;
    switch_banks();
    write_word(1'b0, 0, ONE);
    repeat (STALL_CYCLES) @(posedge clk);
    if (stall_done_checks != 1) fail("directed stall on the switch marker did not run");
    if (stall_unlocked_cycles != STALL_CYCLES - 1) fail("old bank not free for the whole stall");
    if (stall_writes != 1) fail("old bank not written inside the stall");
    wait_markers(1);

    // Reset in mid-traffic loads identity and selects bypass
    rst_n <= 1'b0;
    bank_kind[1] = KIND_IDENTITY;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    mode  <= DPD_BYPASS;
    read_check(1'b1, 81, 32'h0);
    read_check(1'b1, 80, ONE);
    wait_markers(2);
    repeat (LATENCY + 10) @(posedge clk);

    if (switches_done != 5) fail($sformatf("%0d switches done, expected 5", switches_done));
    if (errors == 0 && outputs_checked > 2000) begin
      $display("PASS dpd_smoke: %0d outputs, %0d switches, %0d timeouts", outputs_checked,
               switches_done, timeouts_seen);
    end else begin
      $display("FAIL dpd_smoke: %0d errors, %0d outputs checked", errors, outputs_checked);
    end
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL dpd_smoke: timeout");
    $finish;
  end

endmodule
