// =============================================================================
// tb_guard.sv : guard insertion bring-up testbench
// =============================================================================
module tb_guard;
  import tdv_pkg::*;

  localparam int SEED = 20251;
  localparam int SLOT_CYCLES = 8;
  localparam int GARBAGE_WORDS = 8;
  localparam int TIMEOUT_CYCLES = 4_000_000;

  typedef struct {
    int size;
    int guard;
    int reserve;
    int gap;
    int fill_cycles;
    int tr_cycles;
  } sym_spec_t;

  typedef struct {
    int symbols;
    int chain_starts;
    int free_starts;
    int underflows;
    int size_changes;
    int unaligned_starts;
    int stalled_cycles;
    int deadline_checks;
  } phase_stats_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic                         enable_r;
  logic       [     TIME_W-1:0] timestamp;
  buf_state_e                   buf_state_r       [NUM_BUFFERS];
  sym_desc_t                    buf_desc_r        [NUM_BUFFERS];
  logic       [  BUF_IDX_W-1:0] drain_ptr_r;
  logic       [  BUF_IDX_W-1:0] reduce_ptr_r;
  logic       [  BUF_IDX_W-1:0] fill_ptr_r;
  logic                         drain_start;
  logic                         drain_done;
  logic                         drain_rd_en;
  logic       [WORD_ADDR_W-1:0] drain_rd_addr;
  logic       [     WORD_W-1:0] drain_rd_data;
  logic       [     TIME_W-1:0] tr_deadline;
  logic                         tr_deadline_valid;
  csample_t                     sample;
  logic                         valid;
  logic                         marker;
  logic                         evt_underflow;
  logic                         evt_size_change;
  logic                         evt_symbol_out;

  tdv_guard u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (enable_r),
      .o_timestamp        (timestamp),
      .i_buf_state        (buf_state_r),
      .i_buf_desc         (buf_desc_r),
      .i_drain_ptr        (drain_ptr_r),
      .i_reduce_ptr       (reduce_ptr_r),
      .o_drain_start      (drain_start),
      .o_drain_done       (drain_done),
      .o_drain_rd_en      (drain_rd_en),
      .o_drain_rd_addr    (drain_rd_addr),
      .i_drain_rd_data    (drain_rd_data),
      .o_tr_deadline      (tr_deadline),
      .o_tr_deadline_valid(tr_deadline_valid),
      .o_sample           (sample),
      .o_valid            (valid),
      .o_marker           (marker),
      .o_evt_underflow    (evt_underflow),
      .o_evt_size_change  (evt_size_change),
      .o_evt_symbol_out   (evt_symbol_out)
  );

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  int errors;

  function automatic int fft_size(int size);
    return 1024 << size;
  endfunction

  function automatic int guard_size(int size, int guard);
    int numerator[7] = '{2, 8, 16, 19, 32, 38, 64};
    return (fft_size(size) * numerator[guard]) / 256;
  endfunction

  function automatic int unsigned round_slot(int unsigned value);
    return (value + 32'(SLOT_CYCLES - 1)) & ~32'(SLOT_CYCLES - 1);
  endfunction

  function automatic logic [CSAMPLE_W-1:0] pattern(int seq, int index);
    return {16'(seq) ^ 16'hA500, 16'(index)};
  endfunction

  function automatic bit time_before(int unsigned a, int unsigned b);
    return $signed(a - b) < 0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR t=%0t %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus control
  // ---------------------------------------------------------------------------
  sym_spec_t    spec_queue    [$];
  int           stall_percent;
  phase_stats_t stats;
  bit           quiet;

  // ---------------------------------------------------------------------------
  // Intake model: buffers, rotation and drain port
  // ---------------------------------------------------------------------------
  typedef enum int {
    SOURCE_IDLE,
    SOURCE_GAP,
    SOURCE_FILL
  } source_state_e;

  logic          [     WORD_W-1:0] memory       [     NUM_BUFFERS] [BUF_WORDS];
  logic          [     WORD_W-1:0] port_data_r  [     NUM_BUFFERS];
  logic                            port_valid_r [STORE_RD_LATENCY];
  logic          [  BUF_IDX_W-1:0] port_buf_r   [STORE_RD_LATENCY];
  logic          [WORD_ADDR_W-1:0] port_addr_r  [STORE_RD_LATENCY];
  source_state_e                   source_state;
  sym_spec_t                       source_spec;
  int                              source_count;
  int                              next_seq;
  int                              buf_seq      [     NUM_BUFFERS];
  sym_spec_t                       buf_spec     [     NUM_BUFFERS];
  int                              tr_count;
  int                              read_count   [     NUM_BUFFERS];
  int                              expect_addr  [     NUM_BUFFERS];
  bit                              expect_prefix[     NUM_BUFFERS];

  assign drain_rd_data = port_data_r[drain_ptr_r];

  function automatic int unsigned start_time(int buffer);
    int span;
    span = fft_size(buf_spec[buffer].size) +
        guard_size(buf_spec[buffer].size, buf_spec[buffer].guard);
    return round_slot(buf_desc_r[buffer].fill_done + 32'(buf_spec[buffer].reserve * span / 2));
  endfunction

  function automatic int unsigned period(int buffer);
    return 32'(SLOT_CYCLES * (fft_size(buf_spec[buffer].size) +
                              guard_size(buf_spec[buffer].size, buf_spec[buffer].guard)));
  endfunction

  function automatic logic [BUF_IDX_W-1:0] next_buf(logic [BUF_IDX_W-1:0] buffer);
    return (buffer == BUF_IDX_W'(NUM_BUFFERS - 1)) ? '0 : buffer + 1'b1;
  endfunction

  task automatic fill_memory(int buffer, int seq, int size);
    int words;
    words = fft_size(size) / SAMPLES_PER_WORD;
    for (int word = 0; word < words; word++) begin
      for (int lane = 0; lane < SAMPLES_PER_WORD; lane++) begin
        memory[buffer][word][lane*CSAMPLE_W+:CSAMPLE_W] =
            pattern(seq, word * SAMPLES_PER_WORD + lane);
      end
    end
    for (int word = words; word < words + GARBAGE_WORDS && word < BUF_WORDS; word++) begin
      memory[buffer][word] = {(WORD_W / 32) {32'hDEAD_BEEF}};
    end
  endtask

  // ---------------------------------------------------------------------------
  // Schedule reference model
  // ---------------------------------------------------------------------------
  int unsigned                 model_time;
  bit                          cur_active;
  int                          cur_seq;
  int                          cur_fft;
  int                          cur_guard;
  int                          cur_slot;
  int unsigned                 cur_end;
  bit                          have_previous;
  int                          previous_size;
  logic        [CSAMPLE_W-1:0] expect_sample;
  bit                          expect_marker;
  bit                          expect_underflow;
  bit                          expect_size_change;
  bit                          deadline_seen      [int];
  int unsigned                 deadline_value     [int];
  bit                          expect_valid_d1;
  bit                          expect_valid_d2;
  int unsigned                 expect_deadline_d1;
  int unsigned                 expect_deadline_d2;
  logic        [BUF_IDX_W-1:0] expect_ptr_d1;
  logic        [BUF_IDX_W-1:0] expect_ptr_d2;

  function automatic int slot_index(int slot);
    return (slot < cur_guard) ? cur_fft - cur_guard + slot : slot - cur_guard;
  endfunction

  // Deadline of the symbol at the reduce pointer, from the schedule rules
  task automatic model_deadline(output bit dl_valid, output int unsigned dl_value);
    logic [BUF_IDX_W-1:0] buffer;
    int unsigned base;
    int unsigned earliest;
    dl_valid = 1'b0;
    dl_value = 0;
    if (buf_state_r[reduce_ptr_r] != BUF_WAIT_TR && buf_state_r[reduce_ptr_r] != BUF_TR) begin
      return;
    end
    dl_valid = 1'b1;
    if (cur_active) begin
      base = cur_end;
    end else begin
      base = start_time(int'(drain_ptr_r));
      earliest = round_slot(model_time) + SLOT_CYCLES;
      if (buf_state_r[drain_ptr_r] == BUF_WAIT_OUT && time_before(base, earliest)) begin
        base = earliest;
      end
    end
    buffer = drain_ptr_r;
    while (buffer != reduce_ptr_r) begin
      if (buf_state_r[buffer] == BUF_WAIT_OUT) begin
        base += period(int'(buffer));
      end
      buffer = next_buf(buffer);
    end
    dl_value = base;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle process
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    bit                          slot;
    bit                          take;
    bit                          chain;
    bit                          dl_valid;
    int unsigned                 dl_value;
    int                          buffer;
    int                          fft;
    int                          guard;
    logic        [BUF_IDX_W-1:0] b;

    if (!rst_n) begin
      // -----------------------------------------------------------------------
      // Reset of the intake model and the reference
      // -----------------------------------------------------------------------
      for (int i = 0; i < NUM_BUFFERS; i++) begin
        buf_state_r[i] <= BUF_FREE;
        buf_desc_r[i]  <= '0;
        port_data_r[i] <= '0;
        read_count[i] = 0;
      end
      for (int i = 0; i < STORE_RD_LATENCY; i++) begin
        port_valid_r[i] <= 1'b0;
        port_buf_r[i]   <= '0;
        port_addr_r[i]  <= '0;
      end
      drain_ptr_r  <= '0;
      reduce_ptr_r <= '0;
      fill_ptr_r   <= '0;
      source_state       = SOURCE_IDLE;
      model_time         = 0;
      cur_active         = 1'b0;
      have_previous      = 1'b0;
      expect_sample      = '0;
      expect_marker      = 1'b0;
      expect_underflow   = 1'b0;
      expect_size_change = 1'b0;
      expect_valid_d1    = 1'b0;
      expect_valid_d2    = 1'b0;
      deadline_seen.delete();
      deadline_value.delete();
      enable_r <= 1'b1;
    end else begin
      // -----------------------------------------------------------------------
      // Time base and slot cadence
      // -----------------------------------------------------------------------
      if (timestamp != model_time) begin
        fail($sformatf("timestamp %0d expected %0d", timestamp, model_time));
      end
      slot = enable_r && (model_time % SLOT_CYCLES == 0);
      if (valid != slot) begin
        fail($sformatf("o_valid %0b expected %0b at time %0d", valid, slot, model_time));
      end
      if (!enable_r) begin
        stats.stalled_cycles++;
      end

      // -----------------------------------------------------------------------
      // TR deadline
      // -----------------------------------------------------------------------
      if (tr_deadline_valid &&
          (buf_state_r[reduce_ptr_r] == BUF_WAIT_TR || buf_state_r[reduce_ptr_r] == BUF_TR)) begin
        deadline_seen[buf_seq[reduce_ptr_r]]  = 1'b1;
        deadline_value[buf_seq[reduce_ptr_r]] = tr_deadline;
      end
      if (expect_valid_d1 && expect_valid_d2 && expect_deadline_d1 == expect_deadline_d2 &&
          expect_ptr_d1 == reduce_ptr_r && expect_ptr_d2 == reduce_ptr_r) begin
        if (!tr_deadline_valid || tr_deadline != expect_deadline_d1) begin
          fail($sformatf(
               "deadline %0b/%0d expected %0d at time %0d",
               tr_deadline_valid,
               tr_deadline,
               expect_deadline_d1,
               model_time
               ));
        end
      end
      if (!expect_valid_d1 && !expect_valid_d2 && tr_deadline_valid) begin
        fail($sformatf("deadline valid with no symbol in TR at time %0d", model_time));
      end
      model_deadline(dl_valid, dl_value);
      expect_valid_d2    = expect_valid_d1;
      expect_deadline_d2 = expect_deadline_d1;
      expect_valid_d1    = dl_valid;
      expect_deadline_d1 = dl_value;
      expect_ptr_d2      = expect_ptr_d1;
      expect_ptr_d1      = reduce_ptr_r;

      // -----------------------------------------------------------------------
      // Slot contents and the decision for the slot after it
      // -----------------------------------------------------------------------
      take               = 1'b0;
      if (slot) begin
        if (sample !== expect_sample || marker !== expect_marker ||
            evt_symbol_out !== expect_marker || evt_underflow !== expect_underflow ||
            evt_size_change !== expect_size_change) begin
          fail($sformatf(
               "slot %0d: sample %08h marker %0b sym %0b uf %0b chg %0b, expected %08h %0b %0b %0b",
               model_time,
               sample,
               marker,
               evt_symbol_out,
               evt_underflow,
               evt_size_change,
               expect_sample,
               expect_marker,
               expect_underflow,
               expect_size_change
               ));
        end

        expect_marker      = 1'b0;
        expect_underflow   = 1'b0;
        expect_size_change = 1'b0;
        if (cur_active && cur_slot < cur_fft + cur_guard - 1) begin
          cur_slot++;
          expect_sample = pattern(cur_seq, slot_index(cur_slot));
        end else begin
          chain  = cur_active;
          buffer = int'(drain_ptr_r);
          if (buf_state_r[buffer] == BUF_WAIT_OUT && (chain || !time_before(
                  model_time + SLOT_CYCLES, start_time(buffer)
              ))) begin
            take               = 1'b1;
            fft                = fft_size(buf_spec[buffer].size);
            guard              = guard_size(buf_spec[buffer].size, buf_spec[buffer].guard);
            cur_active         = 1'b1;
            cur_seq            = buf_seq[buffer];
            cur_fft            = fft;
            cur_guard          = guard;
            cur_slot           = 0;
            cur_end            = model_time + SLOT_CYCLES + period(buffer);
            expect_sample      = pattern(cur_seq, slot_index(0));
            expect_marker      = 1'b1;
            expect_size_change = have_previous && (previous_size != buf_spec[buffer].size);
            have_previous      = 1'b1;
            previous_size      = buf_spec[buffer].size;
            stats.symbols++;
            if (chain) stats.chain_starts++;
            else stats.free_starts++;
            if (expect_size_change) stats.size_changes++;
            if ((fft - guard) % SAMPLES_PER_WORD != 0) stats.unaligned_starts++;
            if (deadline_seen.exists(cur_seq)) begin
              stats.deadline_checks++;
              if (chain && deadline_value[cur_seq] != model_time + SLOT_CYCLES) begin
                fail($sformatf(
                     "symbol %0d started at %0d, deadline was %0d",
                     cur_seq,
                     model_time + SLOT_CYCLES,
                     deadline_value[cur_seq]
                     ));
              end
              if (!chain && time_before(model_time + SLOT_CYCLES, deadline_value[cur_seq])) begin
                fail($sformatf(
                     "symbol %0d started at %0d before its deadline %0d",
                     cur_seq,
                     model_time + SLOT_CYCLES,
                     deadline_value[cur_seq]
                     ));
              end
            end
            if (!quiet) begin
              $display("  symbol %0d starts at %0d (%s), N %0d G %0d", cur_seq,
                       model_time + SLOT_CYCLES, chain ? "chained" : "free", fft, guard);
            end
          end else begin
            cur_active       = 1'b0;
            expect_sample    = '0;
            expect_underflow = chain;
            if (chain) begin
              stats.underflows++;
              if (!quiet) $display("  underflow at %0d", model_time + SLOT_CYCLES);
            end
          end
        end
      end else if (evt_underflow || evt_size_change || evt_symbol_out || marker) begin
        fail($sformatf("event outside a slot at time %0d", model_time));
      end
      if (drain_start != take) begin
        fail($sformatf("o_drain_start %0b expected %0b at time %0d", drain_start, take, model_time
             ));
      end

      // -----------------------------------------------------------------------
      // Drain port
      // -----------------------------------------------------------------------
      b = drain_ptr_r;
      if (drain_start && buf_state_r[b] != BUF_WAIT_OUT) begin
        fail("drain start on a buffer not in WAIT_OUT");
      end
      if (drain_rd_en) begin
        if (buf_state_r[b] != BUF_DRAIN) begin
          fail($sformatf("read of buffer %0d in state %0d", b, buf_state_r[b]));
        end else if (int'(drain_rd_addr) != expect_addr[b]) begin
          fail($sformatf("read address %0d expected %0d", drain_rd_addr, expect_addr[b]));
        end
        read_count[b]++;
        if (expect_prefix[b] && expect_addr[b] == fft_size(buf_spec[b].size) / 8 - 1) begin
          expect_prefix[b] = 1'b0;
          expect_addr[b]   = 0;
        end else begin
          expect_addr[b]++;
        end
      end
      port_valid_r[0] <= drain_rd_en;
      port_buf_r[0]   <= b;
      port_addr_r[0]  <= drain_rd_addr;
      for (int i = 1; i < STORE_RD_LATENCY; i++) begin
        port_valid_r[i] <= port_valid_r[i-1];
        port_buf_r[i]   <= port_buf_r[i-1];
        port_addr_r[i]  <= port_addr_r[i-1];
      end
      if (port_valid_r[STORE_RD_LATENCY-2]) begin
        port_data_r[port_buf_r[STORE_RD_LATENCY-2]] <=
            memory[port_buf_r[STORE_RD_LATENCY-2]][port_addr_r[STORE_RD_LATENCY-2]];
      end

      if (drain_start && buf_state_r[b] == BUF_WAIT_OUT) begin
        buf_state_r[b] <= BUF_DRAIN;
        fft = fft_size(buf_spec[b].size);
        guard = guard_size(buf_spec[b].size, buf_spec[b].guard);
        read_count[b] = 0;
        expect_addr[b] = (fft - guard) / SAMPLES_PER_WORD;
        expect_prefix[b] = 1'b1;
      end
      if (drain_done) begin
        fft   = fft_size(buf_spec[b].size);
        guard = guard_size(buf_spec[b].size, buf_spec[b].guard);
        if (buf_state_r[b] != BUF_DRAIN) begin
          fail("drain done on a buffer not in DRAIN");
        end
        if (read_count[b] != fft / 8 + (fft / 8 - (fft - guard) / 8)) begin
          fail($sformatf("buffer %0d done after %0d reads", b, read_count[b]));
        end
        buf_state_r[b] <= BUF_FREE;
        drain_ptr_r    <= next_buf(b);
      end

      // -----------------------------------------------------------------------
      // Reduction
      // -----------------------------------------------------------------------
      b = reduce_ptr_r;
      if (buf_state_r[b] == BUF_WAIT_TR) begin
        if (buf_spec[b].tr_cycles == 0) begin
          buf_state_r[b] <= BUF_WAIT_OUT;
          reduce_ptr_r   <= next_buf(b);
        end else begin
          buf_state_r[b] <= BUF_TR;
          tr_count = buf_spec[b].tr_cycles;
        end
      end else if (buf_state_r[b] == BUF_TR) begin
        tr_count--;
        if (tr_count <= 0) begin
          buf_state_r[b] <= BUF_WAIT_OUT;
          reduce_ptr_r   <= next_buf(b);
        end
      end

      // -----------------------------------------------------------------------
      // Symbol source and fill
      // -----------------------------------------------------------------------
      b = fill_ptr_r;
      case (source_state)
        SOURCE_IDLE: begin
          if (spec_queue.size() != 0) begin
            source_spec  = spec_queue.pop_front();
            source_count = source_spec.gap;
            source_state = SOURCE_GAP;
          end
        end
        SOURCE_GAP: begin
          if (source_count > 0) begin
            source_count--;
          end else if (buf_state_r[b] == BUF_FREE) begin
            buf_state_r[b]          <= BUF_FILL;
            buf_desc_r[b]           <= '0;
            buf_desc_r[b].size      <= SIZE_CODE_W'(source_spec.size);
            buf_desc_r[b].guard     <= GUARD_CODE_W'(source_spec.guard);
            buf_desc_r[b].reserve   <= 5'(source_spec.reserve);
            buf_desc_r[b].fill_done <= 32'h5555_5555;
            buf_spec[b] = source_spec;
            buf_seq[b]  = next_seq;
            fill_memory(int'(b), next_seq, source_spec.size);
            next_seq++;
            source_count = source_spec.fill_cycles;
            source_state = SOURCE_FILL;
          end
        end
        default: begin
          if (source_count > 0) begin
            source_count--;
          end else begin
            buf_state_r[b]          <= BUF_WAIT_TR;
            buf_desc_r[b].fill_done <= model_time;
            fill_ptr_r              <= next_buf(b);
            source_state = SOURCE_IDLE;
          end
        end
      endcase

      if (enable_r) begin
        model_time++;
      end
      enable_r <= ($urandom_range(99) >= stall_percent);
    end
  end

  // ---------------------------------------------------------------------------
  // Scenarios
  // ---------------------------------------------------------------------------
  function automatic sym_spec_t spec(int size, int guard, int reserve, int gap, int fill_cycles,
                                     int tr_cycles);
    sym_spec_t s;
    s.size        = size;
    s.guard       = guard;
    s.reserve     = reserve;
    s.gap         = gap;
    s.fill_cycles = fill_cycles;
    s.tr_cycles   = tr_cycles;
    return s;
  endfunction

  task automatic apply_reset(int cycles);
    @(negedge clk) rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk) rst_n = 1'b1;
  endtask

  // Wait until the source has drained and the output has been idle a while
  task automatic run_until_idle(int idle_slots);
    int idle;
    int cycles;
    idle   = 0;
    cycles = 0;
    while (idle < idle_slots * SLOT_CYCLES && cycles < TIMEOUT_CYCLES) begin
      @(posedge clk);
      cycles++;
      if (spec_queue.size() == 0 && source_state == SOURCE_IDLE && !cur_active &&
          buf_state_r[0] == BUF_FREE && buf_state_r[1] == BUF_FREE && buf_state_r[2] == BUF_FREE) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
    if (cycles >= TIMEOUT_CYCLES) begin
      fail("scenario timed out");
    end
  endtask

  task automatic begin_phase(string name, int stall);
    $display("phase %s, stall %0d%%", name, stall);
    stats = '{default: 0};
    stall_percent = stall;
  endtask

  task automatic expect_stat(string what, int value, int low, int high);
    if (value < low || value > high) begin
      fail($sformatf("%s = %0d, expected %0d to %0d", what, value, low, high));
    end
  endtask

  initial begin
    void'($urandom(SEED));
    errors        = 0;
    next_seq      = 1;
    stall_percent = 0;
    quiet         = 1'b0;
    rst_n         = 1'b0;
    stats         = '{default: 0};
    apply_reset(4);

    // Back-to-back 1K symbols with a quarter guard, then the final underflow
    begin_phase("back_to_back", 0);
    for (int i = 0; i < 5; i++) spec_queue.push_back(spec(0, 6, 8, 0, 1100, 900));
    run_until_idle(4);
    expect_stat("symbols", stats.symbols, 5, 5);
    expect_stat("chained starts", stats.chain_starts, 4, 4);
    expect_stat("underflows", stats.underflows, 1, 1);
    expect_stat("deadline checks", stats.deadline_checks, 4, 5);

    // Unaligned prefix (1K, 19/256) and the shortest guard, with stalls
    begin_phase("unaligned_stalls", 35);
    for (int i = 0; i < 4; i++) spec_queue.push_back(spec(0, 3, 8, 0, 1100, 700));
    for (int i = 0; i < 3; i++) spec_queue.push_back(spec(0, 0, 4, 0, 1100, 300));
    run_until_idle(4);
    expect_stat("symbols", stats.symbols, 7, 7);
    expect_stat("unaligned starts", stats.unaligned_starts, 4, 4);
    expect_stat("chained starts", stats.chain_starts, 6, 6);
    expect_stat("underflows", stats.underflows, 1, 1);

    // Size changes 1K, 2K, 2K, 4K, 1K with TR off on some symbols
    begin_phase("size_change", 20);
    spec_queue.push_back(spec(0, 4, 8, 0, 1100, 500));
    spec_queue.push_back(spec(1, 4, 8, 0, 2100, 0));
    spec_queue.push_back(spec(1, 2, 8, 0, 2100, 1500));
    spec_queue.push_back(spec(2, 1, 8, 0, 4200, 0));
    spec_queue.push_back(spec(0, 5, 8, 0, 1100, 200));
    run_until_idle(4);
    expect_stat("symbols", stats.symbols, 5, 5);
    expect_stat("size changes", stats.size_changes, 3, 3);
    expect_stat("underflows", stats.underflows, 1, 1);

    // A late symbol in mid-stream, then the restart from its fill-done time
    begin_phase("underflow_restart", 15);
    spec_queue.push_back(spec(0, 6, 8, 0, 1100, 400));
    spec_queue.push_back(spec(0, 6, 8, 0, 1100, 400));
    spec_queue.push_back(spec(0, 6, 8, 30000, 1100, 400));
    spec_queue.push_back(spec(0, 6, 8, 0, 1100, 400));
    spec_queue.push_back(spec(0, 6, 0, 0, 1100, 0));
    run_until_idle(4);
    expect_stat("symbols", stats.symbols, 5, 5);
    expect_stat("free starts", stats.free_starts, 2, 2);
    expect_stat("underflows", stats.underflows, 2, 2);

    // TR overruns its slot, so the symbol underflows and restarts late
    begin_phase("tr_overrun", 10);
    spec_queue.push_back(spec(0, 1, 16, 0, 1100, 400));
    spec_queue.push_back(spec(0, 1, 2, 0, 1100, 40000));
    spec_queue.push_back(spec(0, 1, 2, 0, 1100, 400));
    run_until_idle(4);
    expect_stat("symbols", stats.symbols, 3, 3);
    expect_stat("underflows", stats.underflows, 2, 2);

    // Reset in mid-traffic, then traffic from the first cycle after reset
    begin_phase("reset_mid_traffic", 25);
    for (int i = 0; i < 4; i++) spec_queue.push_back(spec(0, 3, 8, 0, 1100, 600));
    repeat (20000) @(posedge clk);
    spec_queue.delete();
    apply_reset(3);
    begin_phase("after_reset", 25);
    for (int i = 0; i < 3; i++) spec_queue.push_back(spec(1, 0, 8, 0, 2100, 600));
    run_until_idle(4);
    expect_stat("symbols", stats.symbols, 3, 3);
    expect_stat("size changes", stats.size_changes, 0, 0);
    expect_stat("underflows", stats.underflows, 1, 1);

    // Time base wrap: a deposit just below 2^32, then symbols across the wrap.
    // A gate-level run leaves it out, because the netlist has no time base
    // register to deposit into.
`ifndef TDV_GATE_LEVEL
    apply_reset(2);
    begin_phase("time_wrap", 20);
    @(negedge clk);
    $assertoff;
    force u_dut.timestamp_r = 32'hFFFF_6000;
    model_time = 32'hFFFF_6000;
    #1 release u_dut.timestamp_r;
    repeat (2 * SLOT_CYCLES) @(posedge clk);
    $asserton;
    for (int i = 0; i < 4; i++) spec_queue.push_back(spec(0, 6, 16, 0, 1100, 900));
    spec_queue.push_back(spec(0, 6, 4, 80000, 1100, 900));
    run_until_idle(4);
    expect_stat("symbols", stats.symbols, 5, 5);
    expect_stat("chained starts", stats.chain_starts, 3, 3);
    expect_stat("underflows", stats.underflows, 2, 2);
`endif

    // Largest size, 32K with guard 19/128, and a 16K symbol behind it
    begin_phase("large", 20);
    spec_queue.push_back(spec(5, 5, 8, 0, 33000, 20000));
    spec_queue.push_back(spec(5, 6, 8, 0, 33000, 20000));
    spec_queue.push_back(spec(4, 3, 8, 0, 17000, 0));
    run_until_idle(4);
    expect_stat("symbols", stats.symbols, 3, 3);
    expect_stat("chained starts", stats.chain_starts, 2, 2);
    expect_stat("size changes", stats.size_changes, 2, 2);

    // Random traffic on a fixed seed
    begin_phase("random", 30);
    quiet = 1'b1;
    for (int i = 0; i < 40; i++) begin
      int size;
      int guard;
      int reserve;
      int gap;
      int fill_cycles;
      int tr_cycles;
      size        = ($urandom_range(9) == 0) ? 2 : $urandom_range(1);
      guard       = $urandom_range(6);
      reserve     = $urandom_range(16);
      gap         = ($urandom_range(3) == 0) ? $urandom_range(60000) : 0;
      fill_cycles = $urandom_range(3000, 1200) << size;
      tr_cycles   = ($urandom_range(3) == 0) ? 0 : $urandom_range(8000) << size;
      spec_queue.push_back(spec(size, guard, reserve, gap, fill_cycles, tr_cycles));
    end
    run_until_idle(4);
    $display("  random: %0d symbols, %0d chained, %0d free, %0d underflows, %0d size changes",
             stats.symbols, stats.chain_starts, stats.free_starts, stats.underflows,
             stats.size_changes);
    expect_stat("symbols", stats.symbols, 40, 40);
    expect_stat("chained starts", stats.chain_starts, 10, 40);
    expect_stat("underflows", stats.underflows, 2, 40);

    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
