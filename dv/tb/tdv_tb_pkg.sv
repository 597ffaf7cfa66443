// =============================================================================
// tdv_tb_pkg.sv : shared testbench state, logging and error counting
// =============================================================================
package tdv_tb_pkg;

  // ---------------------------------------------------------------------------
  // Register offsets used by the testbench
  // ---------------------------------------------------------------------------
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_FRAME = 12'h008;
  localparam logic [11:0] REG_IRQ_MASK = 12'h024;
  localparam logic [11:0] REG_KDATA = 12'h084;
  localparam logic [11:0] REG_DPD_SWITCH = 12'h018;
  localparam logic [11:0] REG_STATUS = 12'h020;
  localparam logic [11:0] REG_CNT_SWITCH = 12'h058;
  localparam logic [11:0] REG_BANK_FIRST = 12'h400;
  localparam logic [11:0] REG_BANK_LAST = 12'h780;
  localparam logic [11:0] REG_BANK_STRIDE = 12'h200;
  localparam int BANK_WORDS = 97;

  // Adaptation registers
  localparam logic [11:0] REG_ADAPT_STATUS = 12'h204;
  localparam logic [11:0] REG_CAP_LEN = 12'h224;
  localparam logic [11:0] REG_CORR_LEN = 12'h228;
  localparam logic [11:0] REG_COARSE_DELAY = 12'h22C;
  localparam logic [11:0] REG_CLIP_LIMIT = 12'h230;
  localparam logic [11:0] REG_ERR_LO = 12'h244;
  localparam logic [11:0] REG_ERR_HI = 12'h248;
  localparam logic [11:0] REG_PWR_LO = 12'h24C;
  localparam logic [11:0] REG_PWR_HI = 12'h250;
  localparam logic [11:0] REG_ALIGN = 12'h254;
  localparam logic [11:0] REG_GAIN = 12'h258;
  localparam logic [11:0] REG_CAP_STATUS = 12'h25C;
  localparam logic [11:0] REG_CAP_ADDR = 12'h260;
  localparam logic [11:0] REG_CAP_X = 12'h264;
  localparam logic [11:0] REG_CAP_U = 12'h268;
  localparam logic [11:0] REG_CAP_Y = 12'h26C;

  // Capture geometry
  localparam int CAP_MAX = 16384;
  localparam int CAP_Y_EXTRA = 72;
  localparam int CAP_READ_WAITS = 3;

  // Wait-state limits of the kernel port
  localparam int KDATA_WRITE_WAITS = 8;
  localparam int KDATA_READ_WAITS = 15;

  // Reset values of the fields the testbench tracks
  localparam logic [2:0] FRAME_SIZE_RESET = 3'd3;
  localparam logic [2:0] FRAME_GUARD_RESET = 3'd4;

  localparam int CTRL_SB_OVERRIDE_BIT = 3;
  localparam logic [2:0] FFT_SIZE_MAX_CODE = 3'd5;
  localparam logic [2:0] GUARD_INVALID_CODE = 3'd7;

  // Drivers sample the block on a rising edge and change their outputs with
  // blocking writes this long after it. Two nonblocking writes to one signal
  // from a task in the same time step were seen out of order in Verilator.
  localparam realtime DRIVE_SKEW = 1ns;

  // ---------------------------------------------------------------------------
  // Shared state
  // ---------------------------------------------------------------------------
  int events_fd = 0;
  int error_count = 0;
  string first_error = "";

  // ---------------------------------------------------------------------------
  // Logging
  // ---------------------------------------------------------------------------
  function automatic void log_event(input string text);
    if (events_fd != 0) $fdisplay(events_fd, "%s", text);
  endfunction

  localparam int ERRORS_PRINTED = 50;

  function automatic void tb_error(input string text);
    if (error_count == 0) first_error = text;
    if (error_count < ERRORS_PRINTED) $display("TB_ERROR %0t %s", $time, text);
    else if (error_count == ERRORS_PRINTED) $display("TB_ERROR further errors not printed");
    error_count++;
  endfunction

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  // Each model keeps its own xorshift state, so adding draws in one model never
  // shifts the sequence seen by another.
  function automatic int unsigned next_random(ref int unsigned state);
    if (state == 0) state = 32'h2545_F491;
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned seed_state(input int seed, input int stream);
    int unsigned state = 32'(seed) * 32'h9E37_79B9 + 32'(stream) * 32'h85EB_CA6B + 32'h1234_5678;
    repeat (4) void'(next_random(state));
    return state;
  endfunction

  // ---------------------------------------------------------------------------
  // Symbol geometry
  // ---------------------------------------------------------------------------
  function automatic bit codes_valid(input logic [2:0] size, input logic [2:0] guard);
    return (size <= FFT_SIZE_MAX_CODE) && (guard != GUARD_INVALID_CODE);
  endfunction

  function automatic int fft_points(input logic [2:0] size);
    return 1024 << size;
  endfunction

  // Allowed wait states of an APB access in the register interface
  function automatic int apb_max_waits(input bit write, input logic [11:0] addr);
    if (addr == REG_KDATA) return write ? KDATA_WRITE_WAITS : KDATA_READ_WAITS;
    if (!write && (addr == REG_CAP_X || addr == REG_CAP_U || addr == REG_CAP_Y))
      return CAP_READ_WAITS;
    if (!write && addr[1:0] == 2'b00 && addr >= REG_BANK_FIRST && addr <= REG_BANK_LAST) begin
      if ((addr & 12'h1FF) <= 12'h180) return 1;
    end
    return 0;
  endfunction

  function automatic bit apb_exact_waits(input bit write, input logic [11:0] addr);
    return apb_max_waits(write, addr) == 1;
  endfunction

endpackage
