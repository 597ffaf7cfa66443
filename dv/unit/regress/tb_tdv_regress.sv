// =============================================================================
// tb_tdv_regress.sv : regression accumulator unit testbench
// =============================================================================
module tb_tdv_regress;
  import tdv_pkg::*;
  import tdv_adapt_pkg::*;

  localparam int MAX_SAMPLES = CAP_MAX;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int RESET_CYCLES = 3;
  localparam int FIRST_OFFER = 17;
  localparam int GAP_MAX = 24;

  // ---------------------------------------------------------------------------
  // Clock and cycle count
  // ---------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #6.836 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------
  logic                            start;
  logic                            abort;
  problem_e                        problem;
  dpd_bank_t                       work;
  logic        [    CAP_LEN_W-1:0] cap_len;
  logic        [ KNOT_COUNT_W-1:0] min_count;
  logic        [UNKNOWN_CNT_W-1:0] min_occupied;
  logic                            busy;
  logic                            done;
  logic                            knot_reject;
  logic        [UNKNOWN_CNT_W-1:0] size;
  logic        [    NUM_KNOTS-1:0] trained;
  logic signed [    BFP_EXP_W-1:0] col_exp      [MAX_UNKNOWNS];
  logic signed [    BFP_EXP_W-1:0] rhs_exp;
  logic                            replay_start;
  logic                            replay_valid;
  logic                            replay_ready;
  replay_t                         replay;
  logic                            load_en;
  logic                            load_rhs;
  logic        [UNKNOWN_IDX_W-1:0] load_row;
  logic        [UNKNOWN_IDX_W-1:0] load_col;
  cgram_t                          load_data;

  tdv_regress u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start            (start),
      .i_abort            (abort),
      .i_problem          (problem),
      .i_work             (work),
      .i_cap_len          (cap_len),
      .i_knot_min_count   (min_count),
      .i_knot_min_occupied(min_occupied),
      .o_busy             (busy),
      .o_done             (done),
      .o_knot_reject      (knot_reject),
      .o_size             (size),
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

  // ---------------------------------------------------------------------------
  // Case files
  // ---------------------------------------------------------------------------
  string base;
  int    cfg_problem;
  int    cfg_cap_len;
  int    cfg_min_count;
  int    cfg_min_occupied;
  int    cfg_gap;
  int    cfg_reset_at;
  int    cfg_seed;
  int    cfg_abort;
  int    z_i              [MAX_SAMPLES];
  int    z_q              [MAX_SAMPLES];
  int    x_i              [MAX_SAMPLES];
  int    x_q              [MAX_SAMPLES];
  int    u_i              [MAX_SAMPLES];
  int    u_q              [MAX_SAMPLES];
  int    delay            [MAX_SAMPLES];
  int    bank_words       [ BANK_WORDS];
  int    errors;

  task automatic fail(input string text);
    $display("FAIL tb_tdv_regress: %s (cycle %0d)", text, cycle);
    errors++;
  endtask

  task automatic read_case();
    int handle;
    int count;
    handle = $fopen({base, ".cfg"}, "r");
    if (handle == 0) $fatal(1, "FAIL tb_tdv_regress: cannot open %s.cfg", base);
    count = $fscanf(
        handle,
        "%d %d %d %d %d %d %d %d",
        cfg_problem,
        cfg_cap_len,
        cfg_min_count,
        cfg_min_occupied,
        cfg_gap,
        cfg_reset_at,
        cfg_seed,
        cfg_abort
    );
    if (count != 8) $fatal(1, "FAIL tb_tdv_regress: bad settings line");
    $fclose(handle);

    handle = $fopen({base, ".replay"}, "r");
    if (handle == 0) $fatal(1, "FAIL tb_tdv_regress: cannot open %s.replay", base);
    for (int n = 0; n < cfg_cap_len; n++) begin
      count = $fscanf(handle, "%d %d %d %d %d %d %d", z_i[n], z_q[n], x_i[n], x_q[n], u_i[n],
                      u_q[n], delay[n]);
      if (count != 7) $fatal(1, "FAIL tb_tdv_regress: short replay file");
    end
    $fclose(handle);

    handle = $fopen({base, ".bank"}, "r");
    if (handle == 0) $fatal(1, "FAIL tb_tdv_regress: cannot open %s.bank", base);
    for (int k = 0; k < BANK_WORDS; k++) begin
      count = $fscanf(handle, "%d", bank_words[k]);
      if (count != 1) $fatal(1, "FAIL tb_tdv_regress: short bank file");
    end
    $fclose(handle);
  endtask

  function automatic dpd_bank_t bank_from_words();
    dpd_bank_t result;
    for (int t = 0; t < FIR_TAPS; t++) begin
      result.h_in[t].i  = COEF_W'(bank_words[BANK_HIN_BASE+2*t]);
      result.h_in[t].q  = COEF_W'(bank_words[BANK_HIN_BASE+2*t+1]);
      result.h_out[t].i = COEF_W'(bank_words[BANK_HOUT_BASE+2*t]);
      result.h_out[t].q = COEF_W'(bank_words[BANK_HOUT_BASE+2*t+1]);
    end
    for (int k = 0; k < NUM_KNOTS; k++) begin
      result.knot[k].i = COEF_W'(bank_words[BANK_KNOT_BASE+2*k]);
      result.knot[k].q = COEF_W'(bank_words[BANK_KNOT_BASE+2*k+1]);
    end
    result.knot_scale = KNOT_SCALE_W'(bank_words[BANK_SCALE_IDX]);
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Replay source
  // ---------------------------------------------------------------------------
  // The first triple of a pass is offered FIRST_OFFER cycles after the
  // request. Triple n is then offered once ready has been high without valid
  // for delay[n] cycles, plus 1 to GAP_MAX cycles on cfg_gap percent of the
  // triples, so that the gaps meet the unit's ready slots. A stalled triple
  // holds its data until taken.
  logic   pass_active;
  int     pass_index;
  int     passes;
  longint request_cycle;
  int     lost;
  int     wanted;
  string  xfers         [$];

  function automatic replay_t beat(input int n);
    replay_t result;
    result.z.i   = Z_W'(z_i[n]);
    result.z.q   = Z_W'(z_q[n]);
    result.x.i   = SAMPLE_W'(x_i[n]);
    result.x.q   = SAMPLE_W'(x_q[n]);
    result.u.i   = SAMPLE_W'(u_i[n]);
    result.u.q   = SAMPLE_W'(u_q[n]);
    result.first = n == 0;
    result.last  = n == cfg_cap_len - 1;
    return result;
  endfunction

  function automatic int gap_before(input int n);
    int gap;
    gap = n < cfg_cap_len ? delay[n] : 0;
    if ($urandom_range(99) < cfg_gap) gap += $urandom_range(GAP_MAX, 1);
    return gap;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_active = 1'b0;
      passes      = 0;
      lost        = 0;
      replay_valid <= 1'b0;
      replay       <= replay_t'({$urandom, $urandom, $urandom});
      if (replay_ready) fail("replay ready in reset");
    end else begin
      if (replay_valid && replay_ready) begin
        xfers.push_back($sformatf("xfer %0d %0d %0d %0d", passes, pass_index, cycle, lost));
        pass_index++;
        lost   = 0;
        wanted = gap_before(pass_index);
        if (pass_index == cfg_cap_len) begin
          pass_active = 1'b0;
        end
      end else if (replay_ready) begin
        lost++;
        if (!pass_active && !replay_start) fail("replay ready outside a pass");
      end
      // The replay source takes the abort too
      if (abort) begin
        pass_active = 1'b0;
      end
      if (replay_start) begin
        if (pass_active) fail("new replay pass requested before the last triple");
        pass_active   = 1'b1;
        pass_index    = 0;
        lost          = 0;
        wanted        = gap_before(0);
        request_cycle = cycle;
        passes++;
      end
      if (pass_active && replay_valid && !replay_ready) begin
        replay_valid <= 1'b1;
      end else if (pass_active && cycle >= request_cycle + FIRST_OFFER - 1 && lost >= wanted) begin
        replay_valid <= 1'b1;
        replay       <= beat(pass_index);
      end else begin
        replay_valid <= 1'b0;
        replay       <= replay_t'({$urandom, $urandom, $urandom});
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Solver storage model
  // ---------------------------------------------------------------------------
  string                    loads  [$];
  logic signed [GRAM_W-1:0] load_i;
  logic signed [GRAM_W-1:0] load_q;

  assign load_i = load_data[GRAM_W-1:0];
  assign load_q = load_data[2*GRAM_W-1:GRAM_W];

  always @(posedge clk) begin
    if (rst_n && load_en) begin
      loads.push_back($sformatf(
                      "load %0d %0d %0d %0d %0d", load_rhs, load_row, load_col, load_i, load_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle count
  // ---------------------------------------------------------------------------
  longint start_cycle;
  longint done_cycle;

  always @(posedge clk) begin
    if (rst_n && start && !abort && !busy) start_cycle = cycle;
  end

  // ---------------------------------------------------------------------------
  // Abort checks
  // ---------------------------------------------------------------------------
  // From the cycle after an abort until the next start, no output event
  logic aborted;

  always @(posedge clk) begin
    if (rst_n && aborted) begin
      if (done) fail("done after an abort");
      if (load_en) fail("load after an abort");
      if (replay_start) fail("replay request after an abort");
    end
  end

  task automatic pulse_abort();
    abort <= 1'b1;
    @(posedge clk);
    abort <= 1'b0;
    #1;
    aborted = 1'b1;
  endtask

  // Start in the first cycle after busy falls, at most 16 cycles after the abort
  task automatic restart_after_abort();
    int wait_cycles;
    wait_cycles = 0;
    while (busy) begin
      @(posedge clk);
      #1;
      wait_cycles++;
      if (wait_cycles > 16) begin
        fail("busy 16 cycles after an abort");
        break;
      end
    end
    loads.delete();
    xfers.delete();
    passes  = 0;
    aborted = 1'b0;
    start   = 1'b1;
    @(posedge clk);
    start <= 1'b0;
    #1;
    if (!busy) fail("start in the first cycle after an abort was not taken");
    if (!replay_start) fail("no replay request in the cycle after the start");
  endtask

  task automatic wait_pass(input int pass, input int index);
    while (!(passes == pass && pass_active && pass_index >= index)) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        $finish;
      end
    end
  endtask

  // Abort in the scan pass, in the accumulation pass and in the load, each
  // followed by a start in the first cycle after busy falls. Before the last
  // start an abort while idle and an abort that meets a start are checked.
  task automatic abort_sequence();
    wait_pass(1, cfg_cap_len / 2);
    pulse_abort();
    restart_after_abort();

    wait_pass(2, cfg_cap_len / 3);
    pulse_abort();
    restart_after_abort();

    while (!load_en) begin
      @(posedge clk);
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        $finish;
      end
    end
    pulse_abort();
    while (busy) @(posedge clk);
    repeat (4) @(posedge clk);

    pulse_abort();
    repeat (4) @(posedge clk);
    #1;
    if (busy) fail("abort while idle started the unit");

    @(posedge clk);
    start <= 1'b1;
    abort <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    abort <= 1'b0;
    repeat (2) @(posedge clk);
    #1;
    if (busy) fail("start in the cycle of an abort was taken");
    restart_after_abort();
  endtask

  // ---------------------------------------------------------------------------
  // Two-port RAM wrapper read data
  // ---------------------------------------------------------------------------
  // The entry copies sit behind tdv_ram_2p. Its read data loads only after a
  // read outside reset, so a read issued in reset must not show.
  localparam int RAM_DEPTH = 1024;
  localparam int RAM_WIDTH = 96;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);

  logic                  ram_rst_n;
  logic                  ram_rd_en;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  logic [ RAM_WIDTH-1:0] ram_rdata;
  logic                  ram_wr_en;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  logic [ RAM_WIDTH-1:0] ram_wdata;

  tdv_ram_2p #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(RAM_WIDTH)
  ) u_ram (
      .i_clk    (clk),
      .i_rst_n  (ram_rst_n),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rdata  (ram_rdata),
      .i_wr_en  (ram_wr_en),
      .i_wr_addr(ram_wr_addr),
      .i_wdata  (ram_wdata)
  );

  task automatic ram_write(input int address, input logic [RAM_WIDTH-1:0] data);
    @(negedge clk);
    ram_wr_en   = 1'b1;
    ram_wr_addr = RAM_ADDR_W'(address);
    ram_wdata   = data;
    @(negedge clk);
    ram_wr_en = 1'b0;
  endtask

  task automatic ram_read(input int address);
    @(negedge clk);
    ram_rd_en   = 1'b1;
    ram_rd_addr = RAM_ADDR_W'(address);
    @(negedge clk);
    ram_rd_en = 1'b0;
  endtask

  task automatic check_ram(input string name, input logic [RAM_WIDTH-1:0] want);
    @(negedge clk);
    if (ram_rdata !== want) begin
      fail($sformatf("RAM wrapper %s: read data %024h, expected %024h", name, ram_rdata, want));
    end
  endtask

  initial begin
    ram_rst_n   = 1'b0;
    ram_rd_en   = 1'b0;
    ram_rd_addr = '0;
    ram_wr_en   = 1'b0;
    ram_wr_addr = '0;
    ram_wdata   = '0;
    repeat (4) @(negedge clk);
    ram_rst_n = 1'b1;

    // Read, then a write to the same word that leaves the read data
    ram_write(1, 96'h1111_2222_3333_4444_5555_6666);
    ram_write(2, 96'h7777_8888_9999_aaaa_bbbb_cccc);
    ram_read(1);
    check_ram("after a read", 96'h1111_2222_3333_4444_5555_6666);
    ram_write(1, 96'hdddd_eeee_ffff_0000_1234_5678);
    check_ram("after a write", 96'h1111_2222_3333_4444_5555_6666);

    // Read in reset, then idle after it
    @(negedge clk);
    ram_rst_n = 1'b0;
    ram_read(2);
    @(negedge clk);
    ram_rst_n = 1'b1;
    repeat (3) @(negedge clk);
    check_ram("after a read in reset", 96'h1111_2222_3333_4444_5555_6666);
    ram_read(2);
    check_ram("after reset", 96'h7777_8888_9999_aaaa_bbbb_cccc);
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic write_result();
    int handle;
    handle = $fopen({base, ".result"}, "w");
    $fdisplay(handle, "done %0d %0d %08x %0d %0d %0d", knot_reject, size, trained, rhs_exp, passes,
              done_cycle - start_cycle);
    for (int j = 0; j < MAX_UNKNOWNS; j++) begin
      $fdisplay(handle, "exp %0d %0d", j, col_exp[j]);
    end
    foreach (loads[k]) begin
      $fdisplay(handle, "%s", loads[k]);
    end
    foreach (xfers[k]) begin
      $fdisplay(handle, "%s", xfers[k]);
    end
    $fclose(handle);
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    passes = 0;
    if (!$value$plusargs("case=%s", base)) $fatal(1, "FAIL tb_tdv_regress: no +case");
    read_case();
    void'($urandom(cfg_seed));
    work         = bank_from_words();
    problem      = problem_e'(cfg_problem);
    cap_len      = CAP_LEN_W'(cfg_cap_len);
    min_count    = KNOT_COUNT_W'(cfg_min_count);
    min_occupied = UNKNOWN_CNT_W'(cfg_min_occupied);
    start        = 1'b0;
    abort        = 1'b0;
    aborted      = 1'b0;
    rst_n        = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    start <= 1'b1;
    @(posedge clk);
    start <= 1'b0;

    // Reset in the accumulation pass, then start in the first cycle after it
    if (cfg_reset_at > 0) begin
      wait_pass(2, cfg_reset_at);
      rst_n <= 1'b0;
      repeat (RESET_CYCLES) @(posedge clk);
      loads.delete();
      xfers.delete();
      rst_n <= 1'b1;
      start <= 1'b1;
      @(posedge clk);
      start <= 1'b0;
      #1;
      if (!busy) fail("start in the first cycle after reset was not taken");
    end

    if (cfg_abort != 0) begin
      abort_sequence();
    end

    // Busy holds from the start until done
    while (!done) begin
      @(posedge clk);
      #1;
      if (!busy && !done) begin
        fail("busy fell without done");
        $finish;
      end
      if (cycle > WATCHDOG_CYCLES) begin
        fail("watchdog");
        $finish;
      end
    end
    done_cycle = cycle;
    write_result();
    @(posedge clk);
    #1;
    if (done) fail("done longer than one cycle");
    @(posedge clk);
    #1;
    if (busy) fail("busy after done");
    $display("tb_tdv_regress: %s passes %0d loads %0d cycles %0d", base, passes, loads.size(),
             cycle);
    if (errors == 0) begin
      $display("tb_tdv_regress: run complete");
    end
    $finish;
  end

endmodule
