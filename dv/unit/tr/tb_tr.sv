// =============================================================================
// tb_tr.sv : TR pass engine and step control unit testbench
// =============================================================================
// Checks compare narrow design fields with 64-bit expected values.
/* verilator lint_off WIDTHEXPAND */
module tb_tr;
  import tdv_pkg::*;

  localparam int LANES = 2 * SAMPLES_PER_WORD;
  localparam int PAIRS = MAX_FFT / LANES;
  localparam int MAX_CASES = 256;
  localparam int STEP_W = 18;
  localparam int L_LIMIT = 55;
  localparam int READY_LEAD = 8;
  localparam int FIRST_OVERHEAD = 100;
  localparam longint TIMEOUT_CYCLES = 2_000_000;
  localparam int KERNEL_SAMPLES = 1 << KERNEL_ADDR_W;
  localparam int KERN_READ_LIMIT = 15;
  localparam int KERN_READ_GAP = 600;
  localparam int KERN_WRITE_LIMIT = 8;
  localparam int BURST_WRITES = 64;
  localparam int BURST_START = 256;

  localparam int MODE_FREE = 0;
  localparam int MODE_AFTER = 1;
  localparam int MODE_PAST = 2;
  localparam int MODE_LATE_VALID = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and time base
  // ---------------------------------------------------------------------------
  logic              clk;
  logic              rst_n;
  logic [TIME_W-1:0] timestamp;

  initial begin
    clk = 1'b0;
    forever #6.836 clk = ~clk;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timestamp <= '0;
    end else begin
      timestamp <= timestamp + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  buf_state_e                      buf_state         [NUM_BUFFERS];
  sym_desc_t                       buf_desc          [NUM_BUFFERS];
  logic        [    BUF_IDX_W-1:0] reduce_ptr;
  logic                            tr_take;
  logic                            tr_done;
  logic                            tr_rd_en;
  logic        [  PAIR_ADDR_W-1:0] tr_rd_pair;
  logic        [     2*WORD_W-1:0] tr_rd_data;
  logic                            tr_wr_en;
  logic        [  PAIR_ADDR_W-1:0] tr_wr_pair;
  logic        [     2*WORD_W-1:0] tr_wr_data;
  logic        [       TIME_W-1:0] tr_deadline;
  logic                            tr_deadline_valid;
  logic                            kern_wr_en;
  logic        [KERNEL_ADDR_W-1:0] kern_wr_addr;
  logic        [    CSAMPLE_W-1:0] kern_wr_data;
  logic                            load_wr_en;
  logic        [KERNEL_ADDR_W-1:0] load_wr_addr;
  logic        [    CSAMPLE_W-1:0] load_wr_data;
  logic                            burst_wr_en;
  logic        [KERNEL_ADDR_W-1:0] burst_wr_addr;
  logic        [    CSAMPLE_W-1:0] burst_wr_data;
  logic                            kern_wr_ready;
  logic                            kern_queue_empty;
  logic                            kern_rd_en;
  logic        [KERNEL_ADDR_W-1:0] kern_rd_addr;
  logic                            kern_rd_valid;
  logic        [    CSAMPLE_W-1:0] kern_rd_data;

  logic                            fetch;
  logic                            pass_start;
  logic        [  SIZE_CODE_W-1:0] size;
  logic        [KERNEL_BASE_W-1:0] kernel_base;
  logic        [ SAMPLE_IDX_W-1:0] step_index;
  logic signed [       STEP_W-1:0] step_i;
  logic signed [       STEP_W-1:0] step_q;
  logic                            fetch_valid;
  csample_t                        fetch_sample;
  logic                            peak_valid;
  logic        [             31:0] peak_power;
  logic        [ SAMPLE_IDX_W-1:0] peak_index;
  csample_t                        peak_sample;
  logic                            engine_busy;

  logic                            stat_valid;
  logic        [       PASS_W-1:0] stat_passes;
  logic        [              1:0] stat_exit;
  logic        [             15:0] stat_before;
  logic        [             15:0] stat_after;
  logic                            evt_deadline;

  tdv_tr_step u_step (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_buf_state        (buf_state),
      .i_buf_desc         (buf_desc),
      .i_reduce_ptr       (reduce_ptr),
      .o_tr_take          (tr_take),
      .o_tr_done          (tr_done),
      .i_timestamp        (timestamp),
      .i_tr_deadline      (tr_deadline),
      .i_tr_deadline_valid(tr_deadline_valid),
      .o_fetch            (fetch),
      .o_pass_start       (pass_start),
      .o_size             (size),
      .o_kernel_base      (kernel_base),
      .o_peak_index       (step_index),
      .o_step_i           (step_i),
      .o_step_q           (step_q),
      .i_fetch_valid      (fetch_valid),
      .i_fetch_sample     (fetch_sample),
      .i_peak_valid       (peak_valid),
      .i_peak_power       (peak_power),
      .i_peak_index       (peak_index),
      .i_peak_sample      (peak_sample),
      .o_stat_valid       (stat_valid),
      .o_stat_passes      (stat_passes),
      .o_stat_exit        (stat_exit),
      .o_stat_peak_before (stat_before),
      .o_stat_peak_after  (stat_after),
      .o_evt_deadline     (evt_deadline)
  );

  tdv_tr_engine u_engine (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_fetch           (fetch),
      .i_pass_start      (pass_start),
      .i_size            (size),
      .i_kernel_base     (kernel_base),
      .i_peak_index      (step_index),
      .i_step_i          (step_i),
      .i_step_q          (step_q),
      .o_fetch_valid     (fetch_valid),
      .o_fetch_sample    (fetch_sample),
      .o_peak_valid      (peak_valid),
      .o_peak_power      (peak_power),
      .o_peak_index      (peak_index),
      .o_peak_sample     (peak_sample),
      .o_busy            (engine_busy),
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
  // Cases
  // ---------------------------------------------------------------------------
  int            case_count;
  int            case_size    [MAX_CASES];
  int            case_base    [MAX_CASES];
  int            case_passes  [MAX_CASES];
  int            case_clip    [MAX_CASES];
  int            case_gain    [MAX_CASES];
  int            case_tr_en   [MAX_CASES];
  int            case_kvalid  [MAX_CASES];
  int            case_pindex  [MAX_CASES];
  longint        case_ppower  [MAX_CASES];
  int            case_mode    [MAX_CASES];
  int            case_deadline[MAX_CASES];
  int            case_run     [MAX_CASES];
  int            case_exit    [MAX_CASES];
  int            case_before  [MAX_CASES];
  int            case_after   [MAX_CASES];
  int            case_wait_for[MAX_CASES];
  int            case_files   [MAX_CASES];
  string         vector_dir;

  logic   [31:0] file_words   [  MAX_FFT];
  logic   [31:0] kernel_words [  MAX_FFT];

  int            errors;
  int            checks;

  function automatic int points(input int size_code);
    return 1024 << size_code;
  endfunction

  function automatic longint isqrt(input longint value);
    longint root;
    root = longint'($floor($sqrt(real'(value))));
    while (root * root > value) root--;
    while ((root + 1) * (root + 1) <= value) root++;
    return root;
  endfunction

  function automatic bit regions_overlap(input int a, input int b);
    int a_start = case_base[a];
    int b_start = case_base[b];
    int a_len = 1 << case_size[a];
    int b_len = 1 << case_size[b];
    for (int s = 0; s < a_len; s++) begin
      for (int t = 0; t < b_len; t++) begin
        if (((a_start + s) % 64) == ((b_start + t) % 64)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("FAIL: %s", text);
  endtask

  task automatic check_value(input string name, input longint got, input longint want);
    checks++;
    if (got != want) fail($sformatf("%s: got %0d, expected %0d", name, got, want));
  endtask

  // ---------------------------------------------------------------------------
  // Symbol store model with its TR port
  // ---------------------------------------------------------------------------
  logic [2*WORD_W-1:0] store       [NUM_BUFFERS][PAIRS];
  logic                rd_valid_s   [1:STORE_RD_LATENCY];
  logic [2*WORD_W-1:0] rd_data_s    [1:STORE_RD_LATENCY];
  logic [2*WORD_W-1:0] rd_noise;

  always_ff @(posedge clk) begin
    rd_valid_s[1] <= rst_n && tr_rd_en;
    rd_data_s[1]  <= store[reduce_ptr][tr_rd_pair];
    for (int k = 2; k <= STORE_RD_LATENCY; k++) begin
      rd_valid_s[k] <= rst_n && rd_valid_s[k-1];
      rd_data_s[k]  <= rd_data_s[k-1];
    end
    for (int w = 0; w < 2 * WORD_W / 32; w++) begin
      rd_noise[32*w+:32] <= $urandom;
    end
  end

  // Read data is valid only STORE_RD_LATENCY cycles after the request.
  assign tr_rd_data = rd_valid_s[STORE_RD_LATENCY] ? rd_data_s[STORE_RD_LATENCY] : rd_noise;

  // ---------------------------------------------------------------------------
  // Case sequencing, buffer states and checks
  // ---------------------------------------------------------------------------
  typedef enum int {
    P_WAIT_REGION,
    P_LOAD,
    P_DRAIN_QUEUE,
    P_PLACE,
    P_DONE
  } producer_e;

  int                        run_first;
  int                        run_last;
  logic                      run_done;

  producer_e                 producer;
  int                        load_case;
  int                        load_index;
  logic      [BUF_IDX_W-1:0] fill_ptr;
  logic      [BUF_IDX_W-1:0] check_ptr;
  int                        buf_case             [NUM_BUFFERS];
  logic                      head_seen            [NUM_BUFFERS];
  logic      [   TIME_W-1:0] head_time            [NUM_BUFFERS];
  int                        stat_case;
  int                        stat_seen_passes     [  MAX_CASES];
  int                        stat_seen_after      [  MAX_CASES];
  int                        checked;
  int                        stats_done;
  int                        release_delay;

  // Pass timing
  logic                      sweep_was;
  longint                    cycle;
  longint                    pass_first_read;
  longint                    pass_last_read;
  longint                    prev_first_read;
  longint                    prev_last_read;
  logic                      wait_first_write;
  logic                      first_write_of_pass;
  int                        max_l;
  longint                    period_1k;
  longint                    period_32k;
  longint                    take_cycle;
  longint                    tr_time_32_passes;
  int                        queue_full_cycles;
  int                        queue_full_run;
  int                        queue_full_longest;
  int                        deadline_wait_cycles;

  function automatic logic [BUF_IDX_W-1:0] next_buf(input logic [BUF_IDX_W-1:0] ptr);
    return (ptr == BUF_IDX_W'(NUM_BUFFERS - 1)) ? '0 : ptr + 1'b1;
  endfunction

  task automatic place_symbol(input int c, input logic [BUF_IDX_W-1:0] b);
    string     path;
    sym_desc_t desc;
    int        n;
    n    = points(case_size[c]);
    path = $sformatf("%s/x_%0d.hex", vector_dir, case_files[c]);
    $readmemh(path, file_words, 0, n - 1);
    for (int p = 0; p < n / LANES; p++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        store[b][p][32*lane+:32] = file_words[p*LANES+lane];
      end
    end
    desc              = '0;
    desc.size         = SIZE_CODE_W'(case_size[c]);
    desc.tr_en        = case_tr_en[c] != 0;
    desc.kernel_valid = case_kvalid[c] != 0;
    desc.kernel_base  = KERNEL_BASE_W'(case_base[c]);
    desc.passes       = PASS_W'(case_passes[c]);
    desc.clip         = 16'(case_clip[c]);
    desc.step_gain    = 16'(case_gain[c]);
    desc.peak_power   = 32'(case_ppower[c]);
    desc.peak_index   = SAMPLE_IDX_W'(case_pindex[c]);
    buf_desc[b]       = desc;
    buf_case[b]       = c;
    head_seen[b]      = 1'b0;
  endtask

  task automatic check_symbol(input int c, input logic [BUF_IDX_W-1:0] b);
    string         path;
    int            n;
    int            run;
    int            mismatches;
    longint        best;
    longint        power;
    logic   [31:0] got;
    logic   [31:0] want;
    n = points(case_size[c]);
    run = (case_mode[c] == MODE_AFTER) ? stat_seen_passes[c] : case_run[c];
    path = $sformatf("%s/e_%0d_%0d.hex", vector_dir, case_files[c], run);
    $readmemh(path, file_words, 0, n - 1);
    mismatches = 0;
    best       = 0;
    for (int k = 0; k < n; k++) begin
      got = store[b][k/LANES][32*(k%LANES)+:32];
      want = file_words[k];
      power = longint'($signed(want[15:0])) * longint'($signed(want[15:0])) +
          longint'($signed(want[31:16])) * longint'($signed(want[31:16]));
      if (power > best) best = power;
      if (got !== want) begin
        mismatches++;
        if (mismatches <= 3) begin
          fail($sformatf("case %0d sample %0d: got %08h, expected %08h", c, k, got, want));
        end
      end
    end
    checks++;
    if (mismatches != 0) fail($sformatf("case %0d: %0d samples differ", c, mismatches));
    if (case_mode[c] == MODE_AFTER) begin
      check_value($sformatf("case %0d PEAK_AFTER", c), stat_seen_after[c], isqrt(best));
    end
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      for (int b = 0; b < NUM_BUFFERS; b++) begin
        buf_state[b] <= BUF_FREE;
        buf_case[b]  <= 0;
        head_seen[b] <= 1'b0;
        head_time[b] <= '0;
        buf_desc[b]  <= '0;
      end
      reduce_ptr    <= '0;
      fill_ptr      <= '0;
      check_ptr     <= '0;
      producer      <= P_WAIT_REGION;
      load_case     <= run_first;
      load_index    <= 0;
      stat_case     <= run_first;
      checked       <= 0;
      stats_done    <= 0;
      load_wr_en    <= 1'b0;
      load_wr_addr  <= '0;
      load_wr_data  <= '0;
      run_done      <= 1'b0;
      release_delay <= 0;
    end else begin
      // Intake reduce side
      case (buf_state[reduce_ptr])
        BUF_WAIT_TR: begin
          if (!head_seen[reduce_ptr]) begin
            head_seen[reduce_ptr] <= 1'b1;
            head_time[reduce_ptr] <= timestamp;
          end
          if (!(buf_desc[reduce_ptr].tr_en && buf_desc[reduce_ptr].kernel_valid)) begin
            buf_state[reduce_ptr] <= BUF_WAIT_OUT;
            reduce_ptr            <= next_buf(reduce_ptr);
          end else if (tr_take) begin
            buf_state[reduce_ptr] <= BUF_TR;
            take_cycle            <= cycle;
          end
        end
        BUF_TR: begin
          if (tr_done) begin
            buf_state[reduce_ptr] <= BUF_WAIT_OUT;
            reduce_ptr            <= next_buf(reduce_ptr);
            if (case_passes[buf_case[reduce_ptr]] == 32 && stat_passes == 32) begin
              tr_time_32_passes <= cycle - take_cycle;
            end
          end
        end
        default: ;
      endcase

      if (tr_take && !((buf_state[reduce_ptr] == BUF_WAIT_TR) && buf_desc[reduce_ptr].tr_en &&
                       buf_desc[reduce_ptr].kernel_valid)) begin
        fail("tr_take without a wanted WAIT_TR buffer");
      end
      if (tr_done && buf_state[reduce_ptr] != BUF_TR) fail("tr_done outside TR");

      // TR port
      if ((tr_rd_en || tr_wr_en) && buf_state[reduce_ptr] != BUF_TR) begin
        fail("TR port access outside TR");
      end
      if (tr_rd_en && tr_wr_en && (tr_rd_pair[0] == tr_wr_pair[0])) begin
        fail("read and write meet in one row bank");
      end
      if (tr_rd_en && int'(tr_rd_pair) >= points(case_size[buf_case[reduce_ptr]]) / LANES) begin
        fail("read beyond the symbol");
      end
      if (tr_wr_en) begin
        store[reduce_ptr][tr_wr_pair] <= tr_wr_data;
      end

      // Kernel loader and symbol producer
      case (producer)
        P_WAIT_REGION: begin
          if (load_case > run_last) begin
            producer <= P_DONE;
          end else if (stats_done >= case_wait_for[load_case] - run_first) begin
            $readmemh($sformatf("%s/k_%0d.hex", vector_dir, case_files[load_case]), kernel_words,
                      0, points(case_size[load_case]) - 1);
            load_index <= 0;
            producer   <= P_LOAD;
          end
        end
        P_LOAD: begin
          if (!load_wr_en || kern_wr_ready) begin
            if (load_index == points(case_size[load_case])) begin
              load_wr_en <= 1'b0;
              producer   <= P_DRAIN_QUEUE;
            end else if (($urandom % 4) != 0) begin
              load_wr_en   <= 1'b1;
              load_wr_addr <= KERNEL_ADDR_W'(case_base[load_case] * 1024 + load_index);
              load_wr_data <= kernel_words[load_index];
              load_index   <= load_index + 1;
            end else begin
              load_wr_en <= 1'b0;
            end
          end
        end
        P_DRAIN_QUEUE: begin
          if (kern_queue_empty && !load_wr_en) producer <= P_PLACE;
        end
        P_PLACE: begin
          if (buf_state[fill_ptr] == BUF_FREE) begin
            place_symbol(load_case, fill_ptr);
            buf_state[fill_ptr] <= BUF_WAIT_TR;
            fill_ptr            <= next_buf(fill_ptr);
            load_case           <= load_case + 1;
            producer            <= P_WAIT_REGION;
          end
        end
        default: ;
      endcase

      // Statistics in reduce order
      if (stat_valid) begin
        if (stat_case > run_last) begin
          fail("statistics with no symbol");
        end else begin
          check_value($sformatf("case %0d EXIT", stat_case), stat_exit, case_exit[stat_case]);
          check_value($sformatf("case %0d PEAK_BEFORE", stat_case), stat_before,
                      case_before[stat_case]);
          check_value($sformatf("case %0d deadline event", stat_case), evt_deadline,
                      stat_exit == 2'd2);
          if (case_mode[stat_case] == MODE_AFTER) begin
            stat_seen_passes[stat_case] <= int'(stat_passes);
            stat_seen_after[stat_case]  <= int'(stat_after);
            checks++;
            if (int'(stat_passes) >= case_passes[stat_case]) begin
              fail($sformatf("case %0d: no deadline exit", stat_case));
            end
            if (int'(stat_passes) < (case_deadline[stat_case] - READY_LEAD - FIRST_OVERHEAD) /
                (points(
                    case_size[stat_case]
                ) / LANES + L_LIMIT) - 1) begin
              fail($sformatf(
                   "case %0d: %0d passes, fewer than the deadline allows", stat_case, stat_passes));
            end
            $display("case %0d: deadline exit after %0d passes", stat_case, stat_passes);
          end else begin
            check_value($sformatf("case %0d PASSES", stat_case), stat_passes, case_run[stat_case]);
            check_value($sformatf("case %0d PEAK_AFTER", stat_case), stat_after,
                        case_after[stat_case]);
          end
        end
        stat_case  <= stat_case + 1;
        stats_done <= stats_done + 1;
      end else if (evt_deadline) begin
        fail("deadline event without statistics");
      end

      // Release check against the deadline
      if (tr_done && (case_mode[buf_case[reduce_ptr]] == MODE_AFTER)) begin
        checks++;
        if (int'(timestamp + 1'b1) > int'(tr_deadline) - READY_LEAD) begin
          fail("symbol handed over after its deadline");
        end
      end

      // Checker, drains buffers in order
      if (buf_state[check_ptr] == BUF_WAIT_OUT && int'(stat_case) > buf_case[check_ptr]) begin
        if (release_delay == 0) begin
          check_symbol(buf_case[check_ptr], check_ptr);
          release_delay <= 1 + int'($urandom % 40);
        end else if (release_delay == 1) begin
          buf_state[check_ptr] <= BUF_FREE;
          check_ptr            <= next_buf(check_ptr);
          checked              <= checked + 1;
          release_delay        <= 0;
        end else begin
          release_delay <= release_delay - 1;
        end
      end

      if (checked == run_last - run_first + 1) run_done <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Deadline source
  // ---------------------------------------------------------------------------
  always_comb begin
    int c;
    c = buf_case[reduce_ptr];
    tr_deadline = head_time[reduce_ptr] + 32'h4000_0000;
    tr_deadline_valid = head_seen[reduce_ptr] &&
        ((buf_state[reduce_ptr] == BUF_WAIT_TR) || (buf_state[reduce_ptr] == BUF_TR));
    case (case_mode[c])
      MODE_AFTER: tr_deadline = head_time[reduce_ptr] + TIME_W'(case_deadline[c]);
      MODE_PAST: tr_deadline = head_time[reduce_ptr] - TIME_W'(case_deadline[c]);
      MODE_LATE_VALID: begin
        tr_deadline_valid = tr_deadline_valid &&
            (timestamp - head_time[reduce_ptr] >= TIME_W'(case_deadline[c]));
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Pass timing
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_was        <= 1'b0;
      wait_first_write <= 1'b0;
      prev_first_read  <= -1;
      prev_last_read   <= -1;
    end else begin
      sweep_was <= u_engine.u_sweep.sweep_r;
      if (u_engine.u_sweep.sweep_r && !sweep_was) begin
        pass_first_read <= cycle;
        if (prev_last_read >= 0 && u_step.passes_run_r != 0) begin
          if (u_step.size_r == 3'd0) period_1k <= cycle - prev_first_read;
          if (u_step.size_r == 3'd5) period_32k <= cycle - prev_first_read;
        end
        prev_first_read  <= cycle;
        wait_first_write <= prev_last_read >= 0 && u_step.passes_run_r != 0;
      end
      if (!u_engine.u_sweep.sweep_r && sweep_was) begin
        prev_last_read <= cycle - 1;
      end
      if (tr_wr_en && wait_first_write) begin
        wait_first_write <= 1'b0;
        if (int'(cycle - prev_last_read) > max_l) max_l <= int'(cycle - prev_last_read);
      end
      if (tr_done) prev_last_read <= -1;
      if (kern_wr_en && !kern_wr_ready) begin
        queue_full_cycles <= queue_full_cycles + 1;
        queue_full_run    <= queue_full_run + 1;
        if (queue_full_run + 1 > queue_full_longest) queue_full_longest <= queue_full_run + 1;
      end else begin
        queue_full_run <= 0;
      end
      if (u_step.state_r == 3'd3) deadline_wait_cycles <= deadline_wait_cycles + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Kernel writes in mid-sweep
  // ---------------------------------------------------------------------------
  // Once armed, a burst offers a write in every cycle from BURST_START cycles
  // into a sweep on, into the half of the store that the swept kernel leaves
  // free, so the queue fills while the sweep reads every bank.
  logic burst_armed;
  int   burst_free_base;
  int   burst_offered;
  int   burst_accepted;
  int   burst_in_sweep;
  int   burst_wait;
  int   burst_wait_longest;
  int   burst_full_cycles;
  int   sweep_cycles;
  int   burst_addr         [$];

  assign kern_wr_en   = load_wr_en || burst_wr_en;
  assign kern_wr_addr = burst_wr_en ? burst_wr_addr : load_wr_addr;
  assign kern_wr_data = burst_wr_en ? burst_wr_data : load_wr_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_wr_en   <= 1'b0;
      burst_wr_addr <= '0;
      burst_wr_data <= '0;
      burst_offered <= 0;
      burst_wait    <= 0;
      sweep_cycles  <= 0;
    end else begin
      sweep_cycles <= u_engine.u_sweep.sweep_r ? sweep_cycles + 1 : 0;

      if (burst_wr_en && !kern_wr_ready) begin
        burst_wait        <= burst_wait + 1;
        burst_full_cycles <= burst_full_cycles + 1;
        if (burst_wait + 1 > burst_wait_longest) burst_wait_longest <= burst_wait + 1;
      end else if (burst_wr_en) begin
        burst_wait     <= 0;
        burst_accepted <= burst_accepted + 1;
        if (u_engine.u_sweep.sweep_r) burst_in_sweep <= burst_in_sweep + 1;
        burst_addr.push_back(int'(burst_wr_addr));
      end

      if (!burst_wr_en || kern_wr_ready) begin
        if (burst_armed && burst_offered < BURST_WRITES &&
            (burst_offered != 0 || sweep_cycles >= BURST_START)) begin
          burst_wr_en   <= 1'b1;
          burst_wr_addr <= KERNEL_ADDR_W'(burst_free_base + int'($urandom % MAX_FFT));
          burst_wr_data <= $urandom;
          burst_offered <= burst_offered + 1;
        end else begin
          burst_wr_en <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Kernel read port
  // ---------------------------------------------------------------------------
  // The model applies every accepted write at once, and a request expects the
  // model as it stands after the writes accepted up to its own edge. Writes
  // still queued at a reset are lost, so a reset forgets every address.
  logic   [CSAMPLE_W-1:0] kernel_model             [KERNEL_SAMPLES];
  int                     known_addr               [             $];
  logic                   read_outstanding;
  logic   [CSAMPLE_W-1:0] read_expected;
  longint                 read_request_cycle;
  int                     read_wait;
  int                     kern_reads;
  int                     kern_reads_in_sweep;
  int                     kern_reads_behind_writes;
  int                     kern_reads_in_burst;
  longint                 kern_read_max_latency;
  int                     readback_addr            [             $];

  always @(posedge clk) begin
    if (!rst_n) begin
      kern_rd_en       <= 1'b0;
      kern_rd_addr     <= '0;
      read_outstanding <= 1'b0;
      read_wait        <= int'($urandom % KERN_READ_GAP);
      known_addr.delete();
    end else begin
      if (kern_wr_en && kern_wr_ready) begin
        kernel_model[kern_wr_addr] = kern_wr_data;
        known_addr.push_back(int'(kern_wr_addr));
      end

      if (kern_rd_en) begin
        read_expected      <= kernel_model[kern_rd_addr];
        read_request_cycle <= cycle;
        read_outstanding   <= 1'b1;
        kern_reads         <= kern_reads + 1;
        if (u_engine.u_sweep.sweep_r) kern_reads_in_sweep <= kern_reads_in_sweep + 1;
        if (!kern_queue_empty || (kern_wr_en && kern_wr_ready)) begin
          kern_reads_behind_writes <= kern_reads_behind_writes + 1;
        end
        if (burst_wr_en) kern_reads_in_burst <= kern_reads_in_burst + 1;
      end

      kern_rd_en <= 1'b0;
      if (kern_rd_valid) begin
        checks++;
        if (!read_outstanding) begin
          fail("kernel read data with no request");
        end else if (kern_rd_data !== read_expected) begin
          fail($sformatf("kernel read: got %08h, expected %08h", kern_rd_data, read_expected));
        end
        if (cycle - read_request_cycle > kern_read_max_latency) begin
          kern_read_max_latency <= cycle - read_request_cycle;
        end
        read_outstanding <= 1'b0;
        read_wait        <= int'($urandom % KERN_READ_GAP);
      end else if (!read_outstanding && !kern_rd_en && readback_addr.size() != 0) begin
        kern_rd_en   <= 1'b1;
        kern_rd_addr <= KERNEL_ADDR_W'(readback_addr.pop_front());
      end else if (!read_outstanding && !kern_rd_en && known_addr.size() != 0) begin
        // Reads follow each other closely during a burst, behind a full queue
        if (read_wait == 0 || burst_wr_en) begin
          kern_rd_en <= 1'b1;
          // Half the reads take the latest write, which is often still queued
          if ($urandom % 2 == 0) begin
            kern_rd_addr <= KERNEL_ADDR_W'(known_addr[$]);
          end else begin
            kern_rd_addr <= KERNEL_ADDR_W'(known_addr[$urandom%known_addr.size()]);
          end
        end else begin
          read_wait <= read_wait - 1;
        end
      end else if (read_outstanding && (cycle - read_request_cycle > 4 * KERN_READ_LIMIT)) begin
        fail("kernel read never returned");
        read_outstanding <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // RAM wrapper read data
  // ---------------------------------------------------------------------------
  // The kernel store macros sit behind tdv_ram_1p. Its read data loads only
  // after a read outside reset, so a read issued in reset must not show.
  localparam int RAM_DEPTH = 1024;
  localparam int RAM_WIDTH = 64;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

  logic                  ram_rst_n;
  logic                  ram_en;
  logic                  ram_wr;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [ RAM_WIDTH-1:0] ram_wdata;
  logic [ RAM_WIDTH-1:0] ram_rdata;

  tdv_ram_1p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .i_clk  (clk),
      .i_rst_n(ram_rst_n),
      .i_en   (ram_en),
      .i_wr   (ram_wr),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .i_wmask('1),
      .o_rdata(ram_rdata)
  );

  task automatic ram_access(input logic write, input int address, input logic [RAM_WIDTH-1:0] data);
    @(negedge clk);
    ram_en    = 1'b1;
    ram_wr    = write;
    ram_addr  = RAM_ADDR_W'(address);
    ram_wdata = data;
    @(negedge clk);
    ram_en = 1'b0;
    ram_wr = 1'b0;
  endtask

  task automatic check_ram(input string name, input logic [RAM_WIDTH-1:0] want);
    @(negedge clk);
    checks++;
    if (ram_rdata !== want) begin
      fail($sformatf("RAM wrapper %s: read data %016h, expected %016h", name, ram_rdata, want));
    end
  endtask

  initial begin
    ram_rst_n = 1'b0;
    ram_en    = 1'b0;
    ram_wr    = 1'b0;
    ram_addr  = '0;
    ram_wdata = '0;
    repeat (4) @(negedge clk);
    ram_rst_n = 1'b1;

    // Read, then a write that leaves the read data
    ram_access(1'b1, 1, 64'h1111_2222_3333_4444);
    ram_access(1'b1, 2, 64'h5555_6666_7777_8888);
    ram_access(1'b0, 1, '0);
    check_ram("after a read", 64'h1111_2222_3333_4444);
    ram_access(1'b1, 1, 64'h9999_aaaa_bbbb_cccc);
    check_ram("after a write", 64'h1111_2222_3333_4444);

    // Read in reset, then idle after it
    @(negedge clk);
    ram_rst_n = 1'b0;
    ram_access(1'b0, 2, '0);
    @(negedge clk);
    ram_rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check_ram("after a read in reset", 64'h1111_2222_3333_4444);
    ram_access(1'b0, 2, '0);
    check_ram("after reset", 64'h5555_6666_7777_8888);
  end

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  task automatic read_cases();
    int file;
    int code;
    if (!$value$plusargs("VECTORS=%s", vector_dir)) vector_dir = "build/unit_tr/vectors";
    file = $fopen({vector_dir, "/cases.txt"}, "r");
    if (file == 0) begin
      $display("FAIL: cannot open %s/cases.txt", vector_dir);
      $finish;
    end
    code = $fscanf(file, "%d", case_count);
    for (int c = 0; c < case_count; c++) begin
      int id;
      code = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
          id,
          case_size[c],
          case_base[c],
          case_passes[c],
          case_clip[c],
          case_gain[c],
          case_tr_en[c],
          case_kvalid[c],
          case_pindex[c],
          case_ppower[c],
          case_mode[c],
          case_deadline[c],
          case_run[c],
          case_exit[c],
          case_before[c],
          case_after[c],
          case_files[c]
      );
      if (code != 17 || id != c) begin
        $display("FAIL: bad line %0d in cases.txt", c);
        $finish;
      end
    end
    $fclose(file);
  endtask

  // Each kernel load waits until no earlier symbol that shares its region is
  // still ahead of the statistics.
  task automatic plan_regions(input int first, input int last);
    for (int c = first; c <= last; c++) begin
      case_wait_for[c] = first - 1;
      for (int e = first; e < c; e++) begin
        if (regions_overlap(c, e)) case_wait_for[c] = e;
      end
      case_wait_for[c] = case_wait_for[c] + 1;
    end
  endtask

  task automatic run_cases(input int first, input int last);
    longint start;
    run_first = first;
    run_last  = last;
    plan_regions(first, last);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    start = cycle;
    while (!run_done && (cycle - start) < TIMEOUT_CYCLES) @(posedge clk);
    if (!run_done) fail($sformatf("timeout in cases %0d to %0d", first, last));
  endtask

  task automatic wait_for_sweep();
    longint start = cycle;
    while (!u_engine.u_sweep.sweep_r && (cycle - start) < TIMEOUT_CYCLES) @(posedge clk);
    checks++;
    if (!u_engine.u_sweep.sweep_r) fail("no sweep after reset");
  endtask

  initial begin
    rst_n                    = 1'b0;
    cycle                    = 0;
    errors                   = 0;
    checks                   = 0;
    max_l                    = 0;
    period_1k                = 0;
    period_32k               = 0;
    tr_time_32_passes        = 0;
    queue_full_cycles        = 0;
    queue_full_run           = 0;
    queue_full_longest       = 0;
    deadline_wait_cycles     = 0;
    kern_reads               = 0;
    kern_reads_in_sweep      = 0;
    kern_reads_behind_writes = 0;
    kern_read_max_latency    = 0;
    kern_reads_in_burst      = 0;
    burst_armed              = 1'b0;
    burst_free_base          = 0;
    burst_accepted           = 0;
    burst_in_sweep           = 0;
    burst_wait_longest       = 0;
    burst_full_cycles        = 0;
    read_cases();

    // All cases, three buffers in flight
    run_cases(0, case_count - 1);
    $display("%s cases: %0d symbols bit-exact to the model", errors == 0 ? "PASS" : "FAIL",
             case_count);

    // Reset in the middle of a sweep, then the same symbol again
    run_first = 0;
    run_last  = 0;
    plan_regions(0, 0);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait_for_sweep();
    repeat (20) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    checks++;
    if (kern_queue_empty !== 1'b1 || kern_wr_ready !== 1'b0 || u_engine.o_busy !== 1'b0 ||
        tr_take !== 1'b0) begin
      fail("state not cleared by reset");
    end
    run_cases(0, 0);
    $display("%s reset: mid-sweep reset, then the symbol again", errors == 0 ? "PASS" : "FAIL");

    // A full kernel queue in mid-sweep at 32K, each write taken within the
    // limit while the sweep goes on, and the TR result still bit-exact
    begin
      int c32;
      int burst_errors;
      c32 = -1;
      for (int c = case_count - 1; c >= 0; c--) begin
        if (case_size[c] == 5) c32 = c;
      end
      burst_errors = errors;
      checks++;
      if (c32 < 0) begin
        fail("no 32K case for the mid-sweep burst");
      end else begin
        burst_free_base = ((case_base[c32] + 32) % 64) * 1024;
        burst_armed     = 1'b1;
        run_cases(c32, c32);
        burst_armed = 1'b0;
        checks++;
        if (burst_accepted != BURST_WRITES || burst_in_sweep != BURST_WRITES) begin
          fail($sformatf(
               "%0d of %0d burst writes taken, %0d of them in the sweep",
               burst_accepted,
               BURST_WRITES,
               burst_in_sweep
               ));
        end
        checks++;
        if (burst_full_cycles == 0) fail("kernel queue never full during the burst");
        checks++;
        if (burst_wait_longest > KERN_WRITE_LIMIT) begin
          fail($sformatf(
               "burst write waited %0d cycles, limit %0d", burst_wait_longest, KERN_WRITE_LIMIT));
        end
        checks++;
        if (kern_reads_in_burst == 0) fail("no kernel read during the burst");

        // Every burst write read back
        foreach (burst_addr[k]) readback_addr.push_back(burst_addr[k]);
        while (readback_addr.size() != 0 || read_outstanding || kern_rd_en) @(posedge clk);
      end
      $display(
          "%s mid-sweep writes: %0d in a 32K sweep, queue full %0d cycles, longest write wait %0d (limit %0d), %0d reads during the burst, all read back",
          errors == burst_errors ? "PASS" : "FAIL", burst_in_sweep, burst_full_cycles,
          burst_wait_longest, KERN_WRITE_LIMIT, kern_reads_in_burst);
    end

    // Stall paths reached
    checks++;
    if (queue_full_cycles == 0) fail("kernel queue never full");
    checks++;
    if (deadline_wait_cycles == 0) fail("no decision waited for a valid deadline");
    checks++;
    if (queue_full_longest > KERN_WRITE_LIMIT) begin
      fail($sformatf(
           "kernel write waited %0d cycles, limit %0d", queue_full_longest, KERN_WRITE_LIMIT));
    end
    $display(
        "%s stalls: kernel queue full %0d cycles (longest write wait %0d, limit %0d), deadline wait %0d cycles",
        (queue_full_cycles > 0 && deadline_wait_cycles > 0 && queue_full_longest <= KERN_WRITE_LIMIT) ? "PASS" : "FAIL",
        queue_full_cycles, queue_full_longest, KERN_WRITE_LIMIT, deadline_wait_cycles);

    // Kernel reads
    checks++;
    if (kern_reads_in_sweep == 0 || kern_reads_behind_writes == 0) begin
      fail("no kernel read met a sweep or a queued write");
    end
    checks++;
    if (kern_read_max_latency > KERN_READ_LIMIT) begin
      fail($sformatf(
           "kernel read took %0d cycles, limit %0d", kern_read_max_latency, KERN_READ_LIMIT));
    end
    $display(
        "%s kernel reads: %0d, %0d during a sweep, %0d behind queued writes, longest %0d cycles (limit %0d)",
        (kern_reads_in_sweep > 0 && kern_reads_behind_writes > 0 && kern_read_max_latency <= KERN_READ_LIMIT) ? "PASS" : "FAIL",
        kern_reads, kern_reads_in_sweep, kern_reads_behind_writes, kern_read_max_latency,
        KERN_READ_LIMIT);

    // Timing
    checks++;
    if (max_l > L_LIMIT) fail($sformatf("L = %0d cycles exceeds %0d", max_l, L_LIMIT));
    checks++;
    if (period_1k > 64 + L_LIMIT || period_32k > 2048 + L_LIMIT) fail("pass too long");
    checks++;
    if (tr_time_32_passes == 0 || tr_time_32_passes > 4 * (1024 + 8)) begin
      fail($sformatf("32 passes at 1K took %0d cycles", tr_time_32_passes));
    end
    $display("timing: L = %0d, pass period %0d cycles at 1K and %0d at 32K", max_l, period_1k,
             period_32k);
    $display("timing: 32 passes at 1K take %0d cycles from take to done (limit %0d)",
             tr_time_32_passes, 4 * (1024 + 8));
    $display("%s timing", (max_l <= L_LIMIT && period_1k <= 64 + L_LIMIT) ? "PASS" : "FAIL");

    if (errors == 0) begin
      $display("PASS: %0d checks", checks);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
