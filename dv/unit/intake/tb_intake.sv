// =============================================================================
// tb_intake.sv : bring-up testbench for the symbol intake
// =============================================================================
module tb_intake;
  import tdv_pkg::*;

  localparam int HALF_PERIOD = 7;
  localparam int TIMEOUT_CYCLES = 400_000;
  localparam logic [CSAMPLE_W-1:0] TR_PATTERN = 32'hA5A5_5A5A;

  localparam int DATA_RANDOM = 0;
  localparam int DATA_ZERO = 1;
  localparam int DATA_TIES = 2;

  // ---------------------------------------------------------------------------
  // Expected symbol
  // ---------------------------------------------------------------------------
  class exp_symbol;
    int                     points;
    int                     size;
    int                     guard;
    int                     sym_type;
    bit                     tr_en;
    bit                     tr_run;
    int                     slot;
    bit                     kernel_valid;
    int                     kernel_base;
    int                     passes;
    int                     clip;
    int                     step_gain;
    int                     reserve;
    bit                     early;
    bit                     late;
    bit                     zero_fill;
    longint                 peak_power;
    int                     peak_index;
    longint                 close_time;
    logic   [CSAMPLE_W-1:0] sample       [];
  endclass

  // ---------------------------------------------------------------------------
  // Clock, reset and time base
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [TIME_W-1:0] timestamp;

  always #(HALF_PERIOD) clk = ~clk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timestamp <= '0;
    end else begin
      timestamp <= timestamp + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------
  logic                            in_tvalid = 1'b0;
  logic                            in_tready;
  logic        [    CSAMPLE_W-1:0] in_tdata = '0;
  logic                            in_tlast = 1'b0;
  logic        [   IN_TUSER_W-1:0] in_tuser = '0;
  intake_cfg_t                     cfg;
  logic        [    NUM_SLOTS-1:0] slot_valid;
  logic        [KERNEL_BASE_W-1:0] slot_base          [  NUM_SLOTS];
  logic        [    NUM_SLOTS-1:0] slot_busy;
  buf_state_e                      buf_state          [NUM_BUFFERS];
  sym_desc_t                       buf_desc           [NUM_BUFFERS];
  logic        [    BUF_IDX_W-1:0] fill_ptr;
  logic        [    BUF_IDX_W-1:0] reduce_ptr;
  logic        [    BUF_IDX_W-1:0] drain_ptr;
  logic                            drain_start = 1'b0;
  logic                            drain_done = 1'b0;
  logic                            drain_rd_en = 1'b0;
  logic        [  WORD_ADDR_W-1:0] drain_rd_addr = '0;
  logic        [       WORD_W-1:0] drain_rd_data;
  logic                            tr_take = 1'b0;
  logic                            tr_done = 1'b0;
  logic                            tr_rd_en = 1'b0;
  logic        [  PAIR_ADDR_W-1:0] tr_rd_pair = '0;
  logic        [     2*WORD_W-1:0] tr_rd_data;
  logic                            tr_wr_en = 1'b0;
  logic        [  PAIR_ADDR_W-1:0] tr_wr_pair = '0;
  logic        [     2*WORD_W-1:0] tr_wr_data = '0;
  logic                            evt_early_last;
  logic                            evt_late_last;
  logic                            evt_late_beat;
  logic                            evt_bad_code;
  logic                            evt_symbol_in;
  logic                            evt_kernel_invalid;

  tdv_intake u_dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_in_tvalid         (in_tvalid),
      .o_in_tready         (in_tready),
      .i_in_tdata          (in_tdata),
      .i_in_tlast          (in_tlast),
      .i_in_tuser          (in_tuser),
      .i_cfg               (cfg),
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
  // Scoreboard
  // ---------------------------------------------------------------------------
  exp_symbol expect_q               [$];
  int        errors = 0;
  int        symbols_checked = 0;
  int        words_checked = 0;
  int        tr_symbols = 0;
  int        tr_before = 0;
  int        d_f_value = -1;
  int        d_f_samples = 0;
  int        stall_cycles = 0;

  int        exp_symbol_in = 0;
  int        exp_early = 0;
  int        exp_late = 0;
  int        exp_late_beats = 0;
  int        exp_bad = 0;
  int        exp_kernel_invalid = 0;
  int        got_symbol_in = 0;
  int        got_early = 0;
  int        got_late = 0;
  int        got_late_beats = 0;
  int        got_bad = 0;
  int        got_kernel_invalid = 0;

  function automatic void fail(input string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR t=%0t: %s", $time, what);
    end
  endfunction

  logic rst_n_sampled = 1'b0;

  always_ff @(posedge clk) begin
    rst_n_sampled <= rst_n;
  end

  // Events are single-cycle pulses, so one look per cycle counts them.
  always @(negedge clk) begin
    if (rst_n_sampled) begin
      got_symbol_in += int'(evt_symbol_in);
      got_early += int'(evt_early_last);
      got_late += int'(evt_late_last);
      got_late_beats += int'(evt_late_beat);
      got_bad += int'(evt_bad_code);
      got_kernel_invalid += int'(evt_kernel_invalid);
      if (in_tvalid && !in_tready && (buf_state[0] != BUF_FREE) && (buf_state[1] != BUF_FREE)
          && (buf_state[2] != BUF_FREE)) begin
        stall_cycles++;
      end
    end else if (in_tready) begin
      fail("o_in_tready high after a reset edge");
    end
  end

  // ---------------------------------------------------------------------------
  // Stream source
  // ---------------------------------------------------------------------------
  function automatic logic [CSAMPLE_W-1:0] make_sample(input int mode);
    logic signed [SAMPLE_W-1:0] i;
    logic signed [SAMPLE_W-1:0] q;
    case (mode)
      DATA_ZERO: return '0;
      DATA_TIES: begin
        i = SAMPLE_W'(int'($urandom_range(0, 6)) - 3);
        q = SAMPLE_W'(int'($urandom_range(0, 6)) - 3);
        return {q, i};
      end
      default:   return $urandom;
    endcase
  endfunction

  function automatic longint power_of(input logic [CSAMPLE_W-1:0] value);
    longint i;
    longint q;
    i = longint'($signed(value[15:0]));
    q = longint'($signed(value[31:16]));
    return i * i + q * q;
  endfunction

  // One beat, driven on the falling edge. o_in_tready is a register output,
  // so its value here is the one the next rising edge samples.
  task automatic put_beat(input logic [CSAMPLE_W-1:0] data, input bit last,
                          input logic [IN_TUSER_W-1:0] user, input int gap_pct,
                          output longint accept_time, output bit aborted);
    aborted = 1'b0;
    while ($urandom_range(
        0, 99
    ) < gap_pct) begin
      @(negedge clk);
      in_tvalid = 1'b0;
      in_tdata  = $urandom;
      in_tlast  = 1'($urandom);
    end
    @(negedge clk);
    in_tvalid = 1'b1;
    in_tdata  = data;
    in_tlast  = last;
    in_tuser  = user;
    while (!in_tready || !rst_n) begin
      @(negedge clk);
      if (!rst_n) begin
        in_tvalid = 1'b0;
        aborted   = 1'b1;
        return;
      end
    end
    accept_time = longint'(timestamp);
  endtask

  task automatic idle_source();
    @(negedge clk);
    in_tvalid = 1'b0;
  endtask

  task automatic send_symbol(input int size, input int guard, input int sym_type, input bit tr_en,
                             input int beats, input bit has_last, input int gap_pct,
                             input int mode);
    exp_symbol                  sym;
    int                         eff_size;
    int                         eff_guard;
    bit                         code_ok;
    int                         points;
    logic      [IN_TUSER_W-1:0] user;
    longint                     accept_time;
    bit                         aborted;

    eff_size = cfg.sb_override ? int'(cfg.size) : size;
    eff_guard = cfg.sb_override ? int'(cfg.guard) : guard;
    code_ok = (eff_size <= 5) && (eff_guard <= 6);
    points = 1024 << (eff_size % 6);
    user = {tr_en, 2'(sym_type), 3'(guard), 3'(size)};
    sym = null;

    for (int k = 0; k < beats; k++) begin
      logic [CSAMPLE_W-1:0] data;
      bit                   last;
      data = make_sample(mode);
      last = has_last && (k == beats - 1);
      put_beat(data, last, user, gap_pct, accept_time, aborted);
      if (aborted) begin
        return;
      end

      if (k == 0 && code_ok) begin
        sym = new();
        sym.points = points;
        sym.size = eff_size;
        sym.guard = eff_guard;
        sym.sym_type = sym_type;
        sym.tr_en = tr_en && cfg.tr_en;
        sym.slot = sym_type * 6 + eff_size;
        sym.kernel_valid = slot_valid[sym.slot];
        sym.kernel_base = int'(slot_base[sym.slot]);
        sym.tr_run = sym.tr_en && sym.kernel_valid;
        sym.passes = int'(cfg.passes);
        sym.clip = int'(cfg.clip);
        sym.step_gain = int'(cfg.step_gain);
        sym.reserve = int'(cfg.reserve);
        sym.early = has_last && (beats < points);
        sym.late = beats > points;
        sym.zero_fill = sym.early && (((beats - 1) >> 3) != (points >> 3) - 1);
        sym.peak_power = -1;
        sym.sample = new[points];
        foreach (sym.sample[n]) sym.sample[n] = '0;
        expect_q.push_back(sym);
      end else if (k == 0) begin
        exp_bad++;
      end

      if (sym != null && k < points) begin
        sym.sample[k] = data;
        if (power_of(data) > sym.peak_power) begin
          sym.peak_power = power_of(data);
          sym.peak_index = k;
        end
        if (last || (k == points - 1)) begin
          sym.close_time = accept_time;
          exp_symbol_in++;
          exp_early += int'(sym.early);
          exp_late += int'(sym.late);
          exp_kernel_invalid += int'(sym.tr_en && !sym.kernel_valid);
        end
      end else if (sym != null) begin
        exp_late_beats++;
      end
    end
    idle_source();
  endtask

  // ---------------------------------------------------------------------------
  // Drain client
  // ---------------------------------------------------------------------------
  typedef enum int {
    D_IDLE,
    D_READ,
    D_RETURN,
    D_HOLD
  } drain_phase_e;

  bit                        drain_enable = 1'b1;
  int                        drain_gap_pct = 30;
  drain_phase_e              drain_phase = D_IDLE;
  exp_symbol                 drain_sym;
  int                        drain_word;
  int                        drain_words;
  int                        drain_wait;
  bit                        drain_started;
  bit                        pipe_valid           [STORE_RD_LATENCY];
  int                        pipe_word            [STORE_RD_LATENCY];
  logic         [WORD_W-1:0] last_word;

  function automatic logic [WORD_W-1:0] expected_word(input exp_symbol sym, input int word);
    logic [WORD_W-1:0] value;
    for (int j = 0; j < SAMPLES_PER_WORD; j++) begin
      logic [CSAMPLE_W-1:0] s;
      s = sym.sample[SAMPLES_PER_WORD*word+j];
      if (sym.tr_run) begin
        s = s ^ TR_PATTERN;
      end
      value[CSAMPLE_W*j+:CSAMPLE_W] = s;
    end
    return value;
  endfunction

  task automatic check_desc(input sym_desc_t d, input exp_symbol sym);
    string tag;
    tag = $sformatf("symbol %0d", symbols_checked);
    if (int'(d.size) != sym.size) fail($sformatf("%s size %0d", tag, d.size));
    if (int'(d.guard) != sym.guard) fail($sformatf("%s guard %0d", tag, d.guard));
    if (int'(d.sym_type) != sym.sym_type) fail($sformatf("%s type", tag));
    if (d.tr_en != sym.tr_en) fail($sformatf("%s tr_en", tag));
    if (d.kernel_valid != sym.kernel_valid) fail($sformatf("%s kernel_valid", tag));
    if (int'(d.slot) != sym.slot) fail($sformatf("%s slot", tag));
    if (int'(d.kernel_base) != sym.kernel_base) fail($sformatf("%s kernel_base", tag));
    if (int'(d.passes) != sym.passes) fail($sformatf("%s passes", tag));
    if (int'(d.clip) != sym.clip) fail($sformatf("%s clip", tag));
    if (int'(d.step_gain) != sym.step_gain) fail($sformatf("%s step_gain", tag));
    if (int'(d.reserve) != sym.reserve) fail($sformatf("%s reserve", tag));
    if (d.early_last != sym.early) fail($sformatf("%s early_last", tag));
    if (d.late_last != sym.late) fail($sformatf("%s late_last", tag));
    if (longint'(d.peak_power) != sym.peak_power) begin
      fail($sformatf("%s peak_power %0d, expected %0d", tag, d.peak_power, sym.peak_power));
    end
    if (int'(d.peak_index) != sym.peak_index) begin
      fail($sformatf("%s peak_index %0d, expected %0d", tag, d.peak_index, sym.peak_index));
    end
    if (!sym.zero_fill) begin
      int delay;
      delay = int'(longint'(d.fill_done) - sym.close_time);
      if (d_f_value < 0) begin
        d_f_value = delay;
      end else if (delay != d_f_value) begin
        fail($sformatf("%s D_F %0d, earlier symbols %0d", tag, delay, d_f_value));
      end
      d_f_samples++;
    end else if (longint'(d.fill_done) <= sym.close_time) begin
      fail($sformatf("%s fill_done before its close", tag));
    end
  endtask

  always @(negedge clk) begin
    if (!rst_n) begin
      drain_phase   = D_IDLE;
      drain_start   = 1'b0;
      drain_done    = 1'b0;
      drain_rd_en   = 1'b0;
      foreach (pipe_valid[k]) pipe_valid[k] = 1'b0;
    end else begin
      // Word requested STORE_RD_LATENCY cycles ago
      if (pipe_valid[STORE_RD_LATENCY-1]) begin
        logic [WORD_W-1:0] want;
        want = expected_word(drain_sym, pipe_word[STORE_RD_LATENCY-1]);
        words_checked++;
        if (drain_rd_data !== want) begin
          fail($sformatf(
               "symbol %0d word %0d: got %h expected %h",
               symbols_checked,
               pipe_word[STORE_RD_LATENCY-1],
               drain_rd_data,
               want
               ));
        end
        last_word = drain_rd_data;
      end
      for (int k = STORE_RD_LATENCY - 1; k > 0; k--) begin
        pipe_valid[k] = pipe_valid[k-1];
        pipe_word[k]  = pipe_word[k-1];
      end
      pipe_valid[0] = 1'b0;
      drain_start   = 1'b0;
      drain_done    = 1'b0;
      drain_rd_en   = 1'b0;

      case (drain_phase)
        D_IDLE: begin
          if (drain_enable && (buf_state[drain_ptr] == BUF_WAIT_OUT)) begin
            if (expect_q.size() == 0) begin
              fail("buffer ready with no symbol expected");
            end else begin
              drain_sym = expect_q.pop_front();
              check_desc(buf_desc[drain_ptr], drain_sym);
              drain_words = drain_sym.points / SAMPLES_PER_WORD;
              // Word 0 is read ahead while the buffer still waits
              drain_rd_en = 1'b1;
              drain_rd_addr = '0;
              pipe_valid[0] = 1'b1;
              pipe_word[0] = 0;
              drain_word = 1;
              drain_started = 1'b0;
              drain_phase = D_READ;
            end
          end
        end
        D_READ: begin
          if (!drain_started) begin
            drain_start   = 1'b1;
            drain_started = 1'b1;
          end
          if (drain_started && ($urandom_range(0, 99) >= drain_gap_pct)) begin
            drain_rd_en   = 1'b1;
            drain_rd_addr = WORD_ADDR_W'(drain_word);
            pipe_valid[0] = 1'b1;
            pipe_word[0]  = drain_word;
            drain_word++;
            if (drain_word == drain_words) begin
              // Done with the last read, so the pointer moves while the
              // word is still on its way back
              drain_done  = 1'b1;
              drain_phase = D_RETURN;
            end
          end
        end
        D_RETURN: begin
          if (!pipe_valid.or()) begin
            drain_wait  = 3;
            drain_phase = D_HOLD;
            symbols_checked++;
            tr_symbols += int'(drain_sym.tr_run);
          end
        end
        D_HOLD: begin
          if (drain_rd_data !== last_word) begin
            fail("drain data not held after the last read");
          end
          drain_wait--;
          if (drain_wait == 0) begin
            drain_phase = D_IDLE;
          end
        end
        default: drain_phase = D_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // TR client
  // ---------------------------------------------------------------------------
  // Reads pair t while writing pair t - TR_RMW back with every sample changed.
  // TR_RMW is the first odd distance at or past the read latency, so a read
  // and a write always meet on opposite row-bank pairs.
  localparam int TR_RMW = STORE_RD_LATENCY | 1;

  bit                  tr_active = 1'b0;
  int                  tr_step;
  int                  tr_pairs;
  int                  tr_slot;
  logic [2*WORD_W-1:0] tr_data          [int];

  always @(negedge clk) begin
    if (!rst_n) begin
      tr_active = 1'b0;
      tr_take   = 1'b0;
      tr_done   = 1'b0;
      tr_rd_en  = 1'b0;
      tr_wr_en  = 1'b0;
      tr_data.delete();
    end else begin
      tr_take  = 1'b0;
      tr_done  = 1'b0;
      tr_rd_en = 1'b0;
      tr_wr_en = 1'b0;
      if (!tr_active) begin
        if ((buf_state[reduce_ptr] == BUF_WAIT_TR) && buf_desc[reduce_ptr].tr_en && buf_desc[reduce_ptr].kernel_valid) begin
          tr_take   = 1'b1;
          tr_active = 1'b1;
          tr_step   = 0;
          tr_pairs  = int'(fft_points(buf_desc[reduce_ptr].size)) / 16;
          tr_slot   = int'(buf_desc[reduce_ptr].slot);
          tr_data.delete();
        end
      end else begin
        if (buf_state[reduce_ptr] != BUF_TR) begin
          fail("TR buffer left TR early");
        end
        if (!slot_busy[tr_slot]) begin
          fail($sformatf("slot %0d not busy during TR", tr_slot));
        end
        if (tr_step >= STORE_RD_LATENCY && tr_step - STORE_RD_LATENCY < tr_pairs) begin
          tr_data[tr_step-STORE_RD_LATENCY] = tr_rd_data;
        end
        if (tr_step < tr_pairs) begin
          tr_rd_en   = 1'b1;
          tr_rd_pair = PAIR_ADDR_W'(tr_step);
        end
        if (tr_step >= TR_RMW && tr_step - TR_RMW < tr_pairs) begin
          tr_wr_en   = 1'b1;
          tr_wr_pair = PAIR_ADDR_W'(tr_step - TR_RMW);
          tr_wr_data = tr_data[tr_step-TR_RMW] ^ {(2 * WORD_W / CSAMPLE_W) {TR_PATTERN}};
        end
        if (tr_step == tr_pairs + TR_RMW) begin
          tr_done   = 1'b1;
          tr_active = 1'b0;
        end
        tr_step++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_drained();
    int guard_cycles;
    guard_cycles = 0;
    while ((expect_q.size() != 0) || (drain_phase != D_IDLE) || tr_active
           || (buf_state[0] != BUF_FREE) || (buf_state[1] != BUF_FREE)
           || (buf_state[2] != BUF_FREE)) begin
      @(negedge clk);
      guard_cycles++;
      if (guard_cycles > 100_000) begin
        fail("store did not drain");
        return;
      end
    end
  endtask

  task automatic reset_cfg();
    cfg.sb_override = 1'b0;
    cfg.size        = 3'd3;
    cfg.guard       = 3'd4;
    cfg.tr_en       = 1'b1;
    cfg.passes      = 6'd16;
    cfg.clip        = 16'h4000;
    cfg.step_gain   = 16'h8000;
    cfg.reserve     = 5'd8;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 2024;
    end
    void'($urandom(seed));
    reset_cfg();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_base[s] = KERNEL_BASE_W'($urandom);
    end
    slot_valid = 24'h00_0083;  // slots 0, 1 and 7

    rst_n = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    @(negedge clk);
    if (in_tready) fail("o_in_tready high in the first cycle after reset");
    @(negedge clk);
    if (!in_tready) fail("o_in_tready low in the second cycle after reset");

    // Sizes, guards and input errors
    send_symbol(0, 6, 0, 1'b1, 1024, 1'b1, 50, DATA_RANDOM);
    send_symbol(1, 1, 1, 1'b0, 2048, 1'b1, 0, DATA_RANDOM);
    send_symbol(0, 3, 2, 1'b1, 300, 1'b1, 0, DATA_TIES);
    send_symbol(0, 0, 3, 1'b0, 1024 + 5, 1'b1, 20, DATA_RANDOM);
    send_symbol(1, 7, 0, 1'b0, 50, 1'b1, 10, DATA_RANDOM);
    send_symbol(6, 0, 0, 1'b0, 1, 1'b1, 0, DATA_RANDOM);
    send_symbol(0, 2, 0, 1'b1, 1, 1'b1, 0, DATA_RANDOM);
    send_symbol(0, 5, 1, 1'b0, 1021, 1'b1, 0, DATA_TIES);
    send_symbol(1, 6, 0, 1'b1, 2048, 1'b1, 5, DATA_TIES);
    send_symbol(0, 1, 0, 1'b0, 200, 1'b1, 0, DATA_ZERO);
    send_symbol(1, 4, 1, 1'b0, 2048 + 1, 1'b1, 0, DATA_RANDOM);
    cfg.sb_override = 1'b1;
    cfg.size        = 3'd0;
    cfg.guard       = 3'd1;
    cfg.passes      = 6'd32;
    send_symbol(1, 7, 0, 1'b1, 1024, 1'b1, 0, DATA_RANDOM);
    reset_cfg();
    wait_drained();
    $display("INFO errors and sizes: %0d symbols checked", symbols_checked);

    // No free buffer
    drain_enable = 1'b0;
    fork
      begin
        for (int k = 0; k < 4; k++) begin
          send_symbol(k % 2, 2, 0, 1'b0, 1024 << (k % 2), 1'b1, 0, DATA_RANDOM);
        end
      end
      begin
        wait_cycles(6000);
        if (stall_cycles == 0) fail("no back-pressure with all buffers busy");
        drain_enable = 1'b1;
      end
    join
    wait_drained();
    $display("INFO back-pressure: %0d stall cycles", stall_cycles);

    // TR port
    tr_before = tr_symbols;
    drain_gap_pct = 0;
    send_symbol(0, 4, 0, 1'b1, 1024, 1'b1, 0, DATA_RANDOM);
    send_symbol(1, 4, 1, 1'b1, 2048, 1'b1, 0, DATA_RANDOM);
    send_symbol(0, 4, 0, 1'b0, 1024, 1'b1, 0, DATA_RANDOM);
    send_symbol(0, 4, 2, 1'b1, 1024, 1'b1, 0, DATA_RANDOM);
    send_symbol(1, 4, 1, 1'b1, 700, 1'b1, 0, DATA_RANDOM);
    wait_drained();
    drain_gap_pct = 30;
    if (tr_symbols - tr_before != 3) begin
      fail($sformatf("%0d symbols took the TR path, expected 3", tr_symbols - tr_before));
    end
    if (slot_busy != '0) fail("slot busy with every buffer free");

    // Reset in mid-traffic, with the next symbol waiting on the first cycle
    fork
      begin
        send_symbol(0, 4, 0, 1'b0, 1024, 1'b1, 0, DATA_RANDOM);
        send_symbol(1, 4, 0, 1'b0, 2048, 1'b1, 0, DATA_RANDOM);
      end
      begin
        while (buf_state[drain_ptr] != BUF_DRAIN) @(negedge clk);
        wait_cycles(40);
        rst_n = 1'b0;
      end
    join
    expect_q.delete();
    wait_cycles(3);
    for (int b = 0; b < NUM_BUFFERS; b++) begin
      if (buf_state[b] != BUF_FREE) fail("buffer not free in reset");
    end
    if (slot_busy != '0) fail("slot busy in reset");
    fork
      send_symbol(0, 1, 1, 1'b0, 1024, 1'b1, 0, DATA_RANDOM);
      begin
        @(negedge clk);
        rst_n = 1'b1;
        @(negedge clk);
        if (in_tready) fail("o_in_tready high in the first cycle after reset");
        @(negedge clk);
        if (!in_tready) fail("o_in_tready low in the second cycle after reset");
      end
    join
    send_symbol(1, 6, 0, 1'b1, 2048, 1'b1, 30, DATA_RANDOM);
    wait_drained();

    // Results
    if (got_symbol_in != exp_symbol_in) begin
      fail($sformatf("symbol_in events %0d, expected %0d", got_symbol_in, exp_symbol_in));
    end
    if (got_early != exp_early)
      fail($sformatf("early events %0d, expected %0d", got_early, exp_early));
    if (got_late != exp_late) fail($sformatf("late events %0d, expected %0d", got_late, exp_late));
    if (got_late_beats != exp_late_beats) begin
      fail($sformatf("late beat events %0d, expected %0d", got_late_beats, exp_late_beats));
    end
    if (got_bad != exp_bad) fail($sformatf("bad code events %0d, expected %0d", got_bad, exp_bad));
    if (got_kernel_invalid != exp_kernel_invalid) begin
      fail($sformatf(
           "kernel invalid events %0d, expected %0d", got_kernel_invalid, exp_kernel_invalid));
    end
    if (slot_busy != '0) fail("slot busy at the end");

    $display("INFO %0d symbols, %0d words, %0d through TR", symbols_checked, words_checked,
             tr_symbols);
    $display("INFO D_F = %0d cycles over %0d symbols", d_f_value, d_f_samples);
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("FAIL: timeout");
    $fatal(1);
  end

endmodule
