// =============================================================================
// tdv_tb_gate_top.sv : top-level case on the block netlist
// =============================================================================
module tdv_tb_gate_top;
  timeunit 1ns; timeprecision 1ps;

  localparam realtime CLK_PERIOD = 13.672ns;
  localparam realtime DRIVE_SKEW = 1ns;
  localparam int DATA_W = 32;
  localparam int USER_W = 9;
  localparam int ADDR_W = 12;
  localparam int RESET_CYCLES = 8;

  // Array sizes
  localparam int MAX_BEATS = 1 << 17;
  localparam int MAX_OPS = 1 << 14;
  localparam int MAX_EXPECTED = 1 << 18;

  localparam int SLOT_CYCLES = 8;

  // Wait states of the interface specification, section 6.1
  localparam logic [11:0] REG_KDATA = 12'h084;
  localparam logic [11:0] REG_IRQ_MASK = 12'h024;
  localparam logic [11:0] REG_BANK_FIRST = 12'h400;
  localparam logic [11:0] REG_BANK_LAST = 12'h780;
  localparam logic [11:0] REG_CAP_X = 12'h264;
  localparam logic [11:0] REG_CAP_Y = 12'h26C;
  localparam int KDATA_WRITE_WAITS = 8;
  localparam int KDATA_READ_WAITS = 15;
  localparam int CAP_READ_WAITS = 3;
  localparam int MAX_WAITS = 4096;

  localparam int MISMATCH_LIMIT = 20;
  localparam int ERROR_LIMIT = 200;
  localparam int PROGRESS_CYCLES = 1000;

  // ---------------------------------------------------------------------------
  // Clock and cycle count
  // ---------------------------------------------------------------------------
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  // Rising edges before the current one
  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Ports of the block
  // ---------------------------------------------------------------------------
  logic              in_tvalid;
  logic              in_tready;
  logic [DATA_W-1:0] in_tdata;
  logic              in_tlast;
  logic [USER_W-1:0] in_tuser;
  logic              dac_tvalid;
  logic              dac_tready;
  logic [DATA_W-1:0] dac_tdata;
  logic [       0:0] dac_tuser;
  logic              obs_tvalid;
  logic              obs_tready;
  logic [DATA_W-1:0] obs_tdata;
  logic              apb_psel;
  logic              apb_penable;
  logic              apb_pwrite;
  logic [ADDR_W-1:0] apb_paddr;
  logic [      31:0] apb_pwdata;
  logic [       3:0] apb_pstrb;
  logic [       2:0] apb_pprot;
  logic [      31:0] apb_prdata;
  logic              apb_pready;
  logic              apb_pslverr;
  logic              irq;

  tdv_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_tvalid  (in_tvalid),
      .o_in_tready  (in_tready),
      .i_in_tdata   (in_tdata),
      .i_in_tlast   (in_tlast),
      .i_in_tuser   (in_tuser),
      .o_dac_tvalid (dac_tvalid),
      .i_dac_tready (dac_tready),
      .o_dac_tdata  (dac_tdata),
      .o_dac_tuser  (dac_tuser),
      .i_obs_tvalid (obs_tvalid),
      .o_obs_tready (obs_tready),
      .i_obs_tdata  (obs_tdata),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (apb_pwrite),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (apb_pwdata),
      .i_apb_pstrb  (apb_pstrb),
      .i_apb_pprot  (apb_pprot),
      .o_apb_prdata (apb_prdata),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq)
  );

  // ---------------------------------------------------------------------------
  // Outputs as the next rising edge sees them
  // ---------------------------------------------------------------------------
  // Outputs are sampled on the falling edge, because the flops of a netlist
  // can change in the same time step as a rising-edge process that reads
  // them. Inputs change only just after a rising edge, so the value is the
  // one the next rising edge samples.
  logic              in_tready_s;
  logic              dac_tvalid_s;
  logic [DATA_W-1:0] dac_tdata_s;
  logic              dac_tuser_s;
  logic              obs_tready_s;
  logic [      31:0] apb_prdata_s;
  logic              apb_pready_s;
  logic              apb_pslverr_s;
  logic              irq_s;

  always @(negedge clk) begin
    in_tready_s   <= in_tready;
    dac_tvalid_s  <= dac_tvalid;
    dac_tdata_s   <= dac_tdata;
    dac_tuser_s   <= dac_tuser[0];
    obs_tready_s  <= obs_tready;
    apb_prdata_s  <= apb_prdata;
    apb_pready_s  <= apb_pready;
    apb_pslverr_s <= apb_pslverr;
    irq_s         <= irq;
  end

  // ---------------------------------------------------------------------------
  // Errors and events
  // ---------------------------------------------------------------------------
  string run_dir = ".";
  int    events_fd = 0;
  int    dac_fd = 0;
  int    error_count = 0;
  string first_error = "";
  bit    finished = 1'b0;

  task automatic tb_error(input string text);
    if (error_count == 0) first_error = text;
    if (error_count < 50) $display("TB_ERROR %0d %s", cycle, text);
    error_count++;
  endtask

  task automatic log_event(input string text);
    if (events_fd != 0) $fdisplay(events_fd, "%s", text);
  endtask

  // ---------------------------------------------------------------------------
  // Run folder
  // ---------------------------------------------------------------------------
  int                  beat_count = 0;
  int                  beat_gap                    [   MAX_BEATS];
  logic   [DATA_W-1:0] beat_data                   [   MAX_BEATS];
  int                  beat_last                   [   MAX_BEATS];
  logic   [USER_W-1:0] beat_user                   [   MAX_BEATS];

  int                  op_count = 0;
  int                  op_beat                     [     MAX_OPS];
  bit                  op_write                    [     MAX_OPS];
  logic   [ADDR_W-1:0] op_addr                     [     MAX_OPS];
  logic   [      31:0] op_data                     [     MAX_OPS];
  int                  op_err                      [     MAX_OPS];
  logic   [       3:0] op_strb                     [     MAX_OPS];
  logic   [      31:0] op_read_value               [     MAX_OPS];
  logic   [      31:0] op_read_mask                [     MAX_OPS];

  int                  expected_count = 0;
  logic   [DATA_W-1:0] expected_word               [MAX_EXPECTED];
  bit                  expected_marker             [MAX_EXPECTED];

  int                  dac_transfers = 0;
  logic   [DATA_W-1:0] dac_word                    [MAX_EXPECTED];
  bit                  dac_marker                  [MAX_EXPECTED];
  int                  marker_at = -1;
  int                  dac_compared = 0;
  int                  dac_mismatches = 0;

  int                  run_after_last = 20000;
  longint              watchdog_cycles = 2_000_000;
  int                  ready_pct = 100;
  int                  first_marker = 0;
  int                  reserve = 0;
  int                  late_slots = 0;
  int                  fill_delay = -1;
  int                  tx_latency = -1;

  task automatic open_input(input string name, output int fd);
    fd = $fopen({run_dir, "/", name}, "r");
    if (fd == 0) tb_error({"cannot open ", run_dir, "/", name});
  endtask

  // key value lines of config.txt and gate_config.txt
  task automatic load_settings(input string name);
    string line, key;
    longint value;
    int fd;
    open_input(name, fd);
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s %d", key, value) != 2) continue;
      if (key == "run_after_last") run_after_last = int'(value);
      else if (key == "watchdog_cycles") watchdog_cycles = value;
      else if (key == "dac_ready_pct") ready_pct = int'(value);
      else if (key == "first_marker") first_marker = int'(value);
      else if (key == "samples") expected_count = int'(value);
      else if (key == "reserve") reserve = int'(value);
      else if (key == "late_slots") late_slots = int'(value);
      else if (key == "fill_delay") fill_delay = int'(value);
      else if (key == "tx_latency") tx_latency = int'(value);
      else if (key == "reset_at_beat" && value >= 0)
        tb_error("the gate-level bench takes no reset in traffic");
    end
    $fclose(fd);
  endtask

  task automatic load_beats();
    string line;
    int fd, gap, last;
    logic [DATA_W-1:0] data;
    logic [USER_W-1:0] user;
    open_input("beats.txt", fd);
    if (fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%d %h %d %h", gap, data, last, user) != 4) continue;
      if (beat_count == MAX_BEATS) begin
        tb_error("beats.txt: more beats than the bench holds");
        break;
      end
      beat_gap[beat_count]  = gap;
      beat_data[beat_count] = data;
      beat_last[beat_count] = last;
      beat_user[beat_count] = user;
      beat_count++;
    end
    $fclose(fd);
  endtask

  // Plain transfers only, with their expected read data from gate_reads.txt
  task automatic load_apb();
    string line, kind, err;
    int fd, read_fd, index, at_beat, at_cycle, sync;
    logic [31:0] addr, data, strb, value, mask;
    open_input("apb.txt", fd);
    open_input("gate_reads.txt", read_fd);
    if (fd == 0 || read_fd == 0) return;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%d %d %d %d %s", index, at_beat, at_cycle, sync, kind) != 5) continue;
      if ((kind != "R" && kind != "W") || at_cycle >= 0 || sync == 0) begin
        tb_error({"apb.txt: the gate-level bench runs plain transfers only, not '", line, "'"});
        continue;
      end
      if ($sscanf(
              line,
              "%d %d %d %d %s %h %h %s %h",
              index,
              at_beat,
              at_cycle,
              sync,
              kind,
              addr,
              data,
              err,
              strb
          ) != 9 || $fscanf(
              read_fd, "%h %h", value, mask
          ) != 2) begin
        tb_error({"apb.txt: bad transfer '", line, "'"});
        continue;
      end
      if (op_count == MAX_OPS) begin
        tb_error("apb.txt: more transfers than the bench holds");
        break;
      end
      op_beat[op_count]       = at_beat;
      op_write[op_count]      = kind == "W";
      op_addr[op_count]       = addr[ADDR_W-1:0];
      op_data[op_count]       = data;
      op_err[op_count]        = err == "0" ? 0 : err == "1" ? 1 : -1;
      op_strb[op_count]       = strb[3:0];
      op_read_value[op_count] = value;
      op_read_mask[op_count]  = mask;
      op_count++;
    end
    $fclose(fd);
    $fclose(read_fd);
  endtask

  task automatic load_expected();
    int fd, marker, count;
    logic [DATA_W-1:0] word;
    open_input("gate_dac.txt", fd);
    if (fd == 0) return;
    count = 0;
    while (count < expected_count && count < MAX_EXPECTED && $fscanf(
        fd, "%h %d", word, marker
    ) == 2) begin
      expected_word[count]   = word;
      expected_marker[count] = marker != 0;
      count++;
    end
    $fclose(fd);
    if (count != expected_count) begin
      tb_error($sformatf("gate_dac.txt: %0d samples read, %0d expected", count, expected_count));
      expected_count = count;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Idle junk
  // ---------------------------------------------------------------------------
  int unsigned junk_state = 32'h1234_5678;

  task automatic next_junk(output logic [31:0] value);
    junk_state = junk_state ^ (junk_state << 13);
    junk_state = junk_state ^ (junk_state >> 17);
    junk_state = junk_state ^ (junk_state << 5);
    value = junk_state;
  endtask

  // ---------------------------------------------------------------------------
  // Modulator stream
  // ---------------------------------------------------------------------------
  longint first_close_cycle = -1;
  int     beats_accepted = 0;

  task automatic tick();
    @(posedge clk);
    #(DRIVE_SKEW);
  endtask

  task automatic source_idle();
    logic [31:0] junk;
    in_tvalid = 1'b0;
    in_tlast  = 1'b0;
    next_junk(junk);
    in_tdata = junk;
    next_junk(junk);
    in_tuser = junk[USER_W-1:0];
  endtask

  // Field 1 or 2 of tlast marks the closing beat, bit 0 drives tlast
  task automatic send_beat(input int beat);
    bit accepted;
    in_tvalid = 1'b1;
    in_tdata  = beat_data[beat];
    in_tlast  = beat_last[beat][0];
    in_tuser  = beat_user[beat];
    do begin
      @(posedge clk);
      accepted = in_tready_s === 1'b1;
      if (accepted && (beat_last[beat] == 1 || beat_last[beat] == 2)) begin
        log_event($sformatf("inlast %0d %0d", cycle, dac_transfers));
        if (first_close_cycle < 0) first_close_cycle = cycle;
      end
      #(DRIVE_SKEW);
    end while (!accepted);
    beats_accepted++;
    source_idle();
  endtask

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------
  int apb_done = 0;
  bit irq_mask_written = 1'b0;

  function automatic int max_waits(input bit write, input logic [11:0] addr);
    if (addr == REG_KDATA) return write ? KDATA_WRITE_WAITS : KDATA_READ_WAITS;
    if (!write && addr >= REG_CAP_X && addr <= REG_CAP_Y) return CAP_READ_WAITS;
    if (!write && addr >= REG_BANK_FIRST && addr <= REG_BANK_LAST && (addr & 12'h1FF) <= 12'h180)
      return 1;
    return 0;
  endfunction

  function automatic bit exact_waits(input bit write, input logic [11:0] addr);
    return !write && max_waits(write, addr) != 0 && addr != REG_KDATA;
  endfunction

  task automatic apb_idle();
    logic [31:0] junk;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    next_junk(junk);
    apb_pwrite = junk[0];
    apb_paddr  = junk[ADDR_W:1];
    next_junk(junk);
    apb_pwdata = junk;
    apb_pstrb  = junk[3:0];
    apb_pprot  = junk[6:4];
  endtask

  task automatic apb_transfer(input int index);
    logic [31:0] junk, rdata;
    bit write, slverr, ready;
    logic [11:0] addr;
    int waits, allowed;
    longint done_cycle;
    string  label;
    write = op_write[index];
    addr  = op_addr[index];
    label = $sformatf("APB %s 0x%03h (transfer %0d)", write ? "W" : "R", addr, index);

    // Setup phase
    next_junk(junk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = write ? op_data[index] : junk;
    apb_pstrb = write ? op_strb[index] : 4'b0000;
    apb_pprot = junk[2:0];
    tick();

    // Access phase
    apb_penable = 1'b1;
    waits = -1;
    ready = 1'b0;
    while (!ready && waits < MAX_WAITS) begin
      @(posedge clk);
      ready = apb_pready_s === 1'b1;
      rdata = write ? op_data[index] : apb_prdata_s;
      slverr = apb_pslverr_s;
      done_cycle = cycle;
      waits++;
      #(DRIVE_SKEW);
    end
    apb_idle();

    if (!ready) begin
      tb_error($sformatf("%s: no PREADY after %0d wait states", label, waits));
      return;
    end
    log_event($sformatf(
              "apb %0d %s %03h %08h %0d", done_cycle, write ? "W" : "R", addr, rdata, slverr));
    if ($isunknown(apb_pslverr_s) || (!write && !slverr && $isunknown(rdata)))
      tb_error($sformatf("%s: unknown PSLVERR or PRDATA %08h", label, rdata));
    else if (op_err[index] >= 0 && int'(slverr) != op_err[index])
      tb_error($sformatf("%s: PSLVERR %0d, expected %0d", label, slverr, op_err[index]));
    else if (!write && !slverr && ((rdata ^ op_read_value[index]) & op_read_mask[index]) != 0)
      tb_error($sformatf("%s: read %08h, expected %08h", label, rdata, op_read_value[index]));
    allowed = max_waits(write, addr);
    if (!slverr && (exact_waits(write, addr) ? waits != allowed : waits > allowed))
      tb_error($sformatf("%s: %0d wait states, %0d allowed", label, waits, allowed));
    if (write && !slverr && addr == REG_IRQ_MASK) irq_mask_written = 1'b1;
  endtask

  // Every transfer due at or before the beat, in file order
  task automatic apb_upto(input int beat);
    while (apb_done < op_count && op_beat[apb_done] <= beat) begin
      apb_transfer(apb_done);
      apb_done++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Observation ADC
  // ---------------------------------------------------------------------------
  // The ADC delivers a sample in every cycle. The frozen bank runs no capture,
  // so the block only has to take them.
  always @(posedge clk) begin
    logic [31:0] junk;
    #(DRIVE_SKEW);
    next_junk(junk);
    obs_tvalid = 1'b1;
    obs_tdata  = junk;
  end

  // ---------------------------------------------------------------------------
  // Handshake and reset checks
  // ---------------------------------------------------------------------------
  // edge_rst_r is i_rst_n as the previous rising edge sampled it, so it is
  // low in the cycles in which the ports must refuse transfers.
  logic   edge_rst_r;
  logic   edge_rst_2r;
  int     edges = 0;
  longint run_cycle = -1;
  bit     started = 1'b0;

  always @(posedge clk) begin
    if (edges > 0 && edge_rst_r === 1'b0) begin
      if (in_tready_s !== 1'b0 || obs_tready_s !== 1'b0 || apb_pready_s !== 1'b0 ||
          dac_tvalid_s !== 1'b0)
        tb_error($sformatf(
                 "port not refusing in reset: in_tready %b obs_tready %b pready %b dac_tvalid %b",
                 in_tready_s,
                 obs_tready_s,
                 apb_pready_s,
                 dac_tvalid_s
                 ));
    end
    if (edges > 0 && edge_rst_r === 1'b1) begin
      if (obs_tready_s !== 1'b1) tb_error($sformatf("o_obs_tready %b outside reset", obs_tready_s));
      if ($isunknown(in_tready_s) || $isunknown(apb_pready_s))
        tb_error("o_in_tready or o_apb_pready unknown outside reset");
      if (irq_s !== 1'b0 && !(irq_mask_written && irq_s === 1'b1))
        tb_error($sformatf("o_irq %b with IRQ_MASK clear", irq_s));
      if (edges > 1 && edge_rst_2r === 1'b1 && dac_tvalid_s !== 1'b1)
        tb_error($sformatf("o_dac_tvalid %b outside reset", dac_tvalid_s));
      if (edges > 1 && edge_rst_2r === 1'b0 && dac_tvalid_s !== 1'b0)
        tb_error("o_dac_tvalid high in the first cycle after reset");
    end
    if (edges > 0 && rst_n && edge_rst_r === 1'b0) begin
      run_cycle = cycle;
      log_event($sformatf("dac_run %0d", cycle));
    end
    if (started) begin
      edges <= edges + 1;
      edge_rst_2r <= edge_rst_r;
      edge_rst_r <= rst_n;
    end
  end

  // ---------------------------------------------------------------------------
  // DAC stream against the model
  // ---------------------------------------------------------------------------
  // Transfer d of the stream is compared with line d - P + first_marker of
  // gate_dac.txt, P being the transfer of the first marker. The schedule fixes
  // P from the first closing beat: the first slot at or after F + R, plus
  // L_TX. Transfers are kept until the first marker places them.
  function automatic longint expected_first_marker();
    longint fill_done;
    fill_done = first_close_cycle + fill_delay - (run_cycle + 1);
    return ((fill_done + reserve + SLOT_CYCLES - 1) / SLOT_CYCLES) * SLOT_CYCLES + tx_latency;
  endfunction

  task automatic compare_sample(input int index);
    int line;
    logic [DATA_W-1:0] want;
    bit want_marker;
    line = index - marker_at + first_marker;
    want = line >= 0 && line < expected_count ? expected_word[line] : '0;
    want_marker = line >= 0 && line < expected_count ? expected_marker[line] : 1'b0;
    dac_compared++;
    if (dac_word[index] !== want || dac_marker[index] !== want_marker) begin
      dac_mismatches++;
      tb_error($sformatf(
               "DAC sample %0d (model line %0d): expected %08h marker %0d, observed %08h marker %0d",
               index,
               line,
               want,
               want_marker,
               dac_word[index],
               dac_marker[index]
               ));
    end
  endtask

  task automatic place_first_marker(input int index);
    longint low;
    int k;
    low = expected_first_marker();
    marker_at = index;
    if (first_close_cycle < 0)
      tb_error($sformatf("DAC marker at sample %0d before any symbol closed", index));
    else if (index < low || index > low + late_slots * SLOT_CYCLES || (index - low) % SLOT_CYCLES != 0)
      tb_error($sformatf(
               "first marker at DAC sample %0d, the schedule gives %0d%s",
               index,
               low,
               late_slots != 0 ? " or one slot later" : ""
               ));
    for (k = 0; k < index; k++) compare_sample(k);
  endtask

  always @(posedge clk) begin
    if (started && rst_n && dac_tvalid_s === 1'b1 && dac_tready === 1'b1) begin
      if (dac_fd != 0) $fdisplay(dac_fd, "%08h %0d %0d", dac_tdata_s, dac_tuser_s, cycle);
      if (dac_tuser_s === 1'b1) log_event($sformatf("marker %0d %0d", cycle, dac_transfers));
      if (dac_transfers < MAX_EXPECTED) begin
        dac_word[dac_transfers]   = dac_tdata_s;
        dac_marker[dac_transfers] = dac_tuser_s;
        if (marker_at < 0 && dac_tuser_s === 1'b1) place_first_marker(dac_transfers);
        if (marker_at >= 0) compare_sample(dac_transfers);
      end
      dac_transfers++;
      if (dac_mismatches >= MISMATCH_LIMIT)
        finish_test($sformatf("%0d DAC mismatches, stopped early", dac_mismatches));
    end
  end

  // ---------------------------------------------------------------------------
  // Progress
  // ---------------------------------------------------------------------------
  // A slow netlist run stops at the error limit rather than run out its time.
  // Progress lines are flushed, because the simulator's output is a pipe.
  always @(posedge clk) begin
    if (error_count >= ERROR_LIMIT)
      finish_test($sformatf("%0d errors, stopped early", error_count));
    if (cycle % PROGRESS_CYCLES == 0) begin
      $display("TB_PROGRESS cycle %0d beats %0d/%0d apb %0d/%0d dac %0d", cycle, beats_accepted,
               beat_count, apb_done, op_count, dac_transfers);
      $fflush();
    end
  end

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------
  task automatic finish_test(input string reason);
    int last_line;
    if (finished) return;
    finished = 1'b1;
    if (reason != "") tb_error(reason);
    else if (marker_at < 0) tb_error("no marker on the DAC stream");
    else begin
      last_line = marker_at - first_marker + expected_count - 1;
      if (dac_transfers <= last_line)
        tb_error($sformatf(
                 "DAC stream ended at sample %0d, before the model's last at %0d",
                 dac_transfers,
                 last_line
                 ));
    end
    $display("TB_SUMMARY cycles %0d beats %0d/%0d apb %0d/%0d dac %0d compared %0d mismatches %0d",
             cycle, beats_accepted, beat_count, apb_done, op_count, dac_transfers, dac_compared,
             dac_mismatches);
    if (events_fd != 0) $fclose(events_fd);
    if (dac_fd != 0) $fclose(dac_fd);
    events_fd = 0;
    dac_fd = 0;
    if (error_count == 0) $display("TB_RESULT PASS");
    else $display("TB_RESULT FAIL %s (%0d errors)", first_error, error_count);
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  initial begin
    int beat;
    void'($value$plusargs("run_dir=%s", run_dir));
    load_settings("config.txt");
    load_settings("gate_config.txt");
    load_beats();
    load_apb();
    load_expected();
    if (ready_pct != 100) tb_error("the gate-level bench drives i_dac_tready high only");
    if (fill_delay < 0 || tx_latency < 0)
      tb_error("gate_config.txt: fill_delay or tx_latency missing");
    events_fd = $fopen({run_dir, "/events.txt"}, "w");
    dac_fd = $fopen({run_dir, "/dac.txt"}, "w");
    if (events_fd == 0 || dac_fd == 0) tb_error({"cannot write to ", run_dir});
    if (error_count != 0) finish_test("");

    // Reset from unknown state
    dac_tready = 1'b1;
    rst_n = 1'b0;
    source_idle();
    apb_idle();
    started = 1'b1;
    @(posedge clk);
    #(DRIVE_SKEW);
    repeat (RESET_CYCLES - 1) tick();
    rst_n = 1'b1;
    tick();

    // Beats, each after the transfers due at or before it
    for (beat = 0; beat < beat_count; beat++) begin
      fork
        apb_upto(beat);
        repeat (beat_gap[beat]) tick();
      join
      send_beat(beat);
    end

    // Drain, then the closing reads
    repeat (run_after_last) tick();
    apb_upto(beat_count);
    tick();
    finish_test("");
  end

  initial begin
    wait (started);
    repeat (watchdog_cycles) @(posedge clk);
    finish_test($sformatf(
                "watchdog: %0d cycles, beat %0d of %0d, APB transfer %0d of %0d",
                watchdog_cycles,
                beats_accepted,
                beat_count,
                apb_done,
                op_count
                ));
  end

endmodule
