// =============================================================================
// tdv_tb_apb_master.sv : APB4 requester for the top and register benches
// =============================================================================
module tdv_tb_apb_master
  import tdv_tb_pkg::*;
#(
    parameter int ADDR_W     = 12,
    parameter int MAX_WAITS  = 4096,
    parameter int WAIT_LIMIT = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic              o_psel,
    output logic              o_penable,
    output logic              o_pwrite,
    output logic [ADDR_W-1:0] o_paddr,
    output logic [      31:0] o_pwdata,
    output logic [       3:0] o_pstrb,
    output logic [       2:0] o_pprot,
    input  logic [      31:0] i_prdata,
    input  logic              i_pready,
    input  logic              i_pslverr
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  int unsigned junk_state = 3;
  longint      transfers = 0;
  longint      aborted_transfers = 0;
  int          protocol_errors = 0;

  // Same count as the top bench's cycle, so logged cycles line up with the
  // other models' events
  longint      cycle = 0;

  always @(posedge i_clk) cycle <= cycle + 1;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  function automatic void bus_error(input string text);
    protocol_errors++;
    tb_error(text);
  endfunction

  function automatic string kind(input bit write);
    return write ? "W" : "R";
  endfunction

  // ---------------------------------------------------------------------------
  // Bus drive
  // ---------------------------------------------------------------------------
  task automatic set_seed(input int seed);
    junk_state = seed_state(seed, 3);
  endtask

  // Idle cycles carry junk on every signal but PSEL and PENABLE, so the
  // completer is seen to ignore them
  task automatic drive_idle();
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'(next_random(junk_state));
    o_paddr   = ADDR_W'(next_random(junk_state));
    o_pwdata  = next_random(junk_state);
    o_pstrb   = 4'(next_random(junk_state));
    o_pprot   = 3'(next_random(junk_state));
  endtask

  task automatic release_bus();
    drive_idle();
  endtask

  task automatic drive_setup(input bit write, input logic [ADDR_W-1:0] addr,
                             input logic [31:0] wdata, input logic [3:0] strb);
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : next_random(junk_state);
    o_pstrb   = write ? strb : 4'b0000;
    o_pprot   = 3'(next_random(junk_state));
  endtask

  // ---------------------------------------------------------------------------
  // Rising-edge transfer (top bench)
  // ---------------------------------------------------------------------------
  // Starts at once, samples on the rising edge and returns just after the edge
  // that completes the access. A reset during the access ends it without a
  // log line, with PSLVERR reported set. Wait states past the register rule
  // are reported but still waited out up to MAX_WAITS, well above the longest
  // legal wait, so that one slow completer does not desynchronize the rest of
  // the run.
  bit last_aborted = 1'b0;

  task automatic access (input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int     waits;
    bit     ready;
    bit     in_reset;
    longint done_cycle;

    // Setup phase
    drive_setup(write, addr, wdata, strb);
    @(posedge i_clk);
    in_reset = !i_rst_n;
    #(DRIVE_SKEW);

    // Access phase
    o_penable = 1'b1;
    waits = -1;
    ready = 1'b0;
    rdata = '0;
    slverr = 1'b1;
    while (!in_reset && !ready && waits < MAX_WAITS) begin
      @(posedge i_clk);
      ready = i_pready;
      rdata = write ? wdata : i_prdata;
      slverr = i_pslverr;
      in_reset = !i_rst_n;
      done_cycle = cycle;
      waits++;
      #(DRIVE_SKEW);
    end
    drive_idle();
    last_aborted = in_reset;
    if (in_reset) begin
      aborted_transfers++;
      slverr = 1'b1;
      return;
    end
    transfers++;

    if (!ready) begin
      bus_error($sformatf("APB %s 0x%03h: no PREADY after %0d wait states", kind(write), addr, waits
                ));
      slverr = 1'b1;
    end else if (!slverr && apb_exact_waits(write, addr) && waits != 1) begin
      bus_error($sformatf("APB %s 0x%03h: %0d wait states, expected exactly one", kind(write), addr,
                          waits));
    end else if (waits > apb_max_waits(write, addr)) begin
      bus_error($sformatf("APB %s 0x%03h: %0d wait states, at most %0d allowed", kind(write), addr,
                          waits, apb_max_waits(write, addr)));
    end
    if ($isunknown(slverr) || (!write && !slverr && $isunknown(rdata)))
      bus_error($sformatf("APB %s 0x%03h: unknown PSLVERR or PRDATA", kind(write), addr));

    log_event($sformatf("apb %0d %s %03h %08h %0d", done_cycle, kind(write), addr, rdata, slverr));
  endtask

  // Transfer with a PSLVERR expectation
  task automatic checked(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, input bit expect_err, output logic [31:0] rdata,
                         output bit slverr);
    access (write, addr, wdata, strb, rdata, slverr);
    if (!last_aborted && slverr != expect_err)
      bus_error($sformatf("APB %s 0x%03h data %08h: PSLVERR %0d, expected %0d", kind(write), addr,
                          rdata, slverr, expect_err));
  endtask

  // ---------------------------------------------------------------------------
  // Falling-edge transfer (register unit bench)
  // ---------------------------------------------------------------------------
  // Drives on the next falling edge and samples on falling edges, so the
  // response is read half a cycle before the edge that completes it. With
  // hold set the access phase is left on the bus and the next call makes a
  // back-to-back transfer. A reset, or WAIT_LIMIT cycles without PREADY, ends
  // the transfer with aborted set and the bus released.
  task automatic transfer(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input bit hold, output logic [31:0] rdata,
                          output bit error, output int waits, output bit aborted);
    @(negedge i_clk);
    drive_setup(write, addr, wdata, strb);
    @(negedge i_clk);
    o_penable = 1'b1;
    waits     = 0;
    while (!i_pready && i_rst_n && waits < WAIT_LIMIT) begin
      waits++;
      @(negedge i_clk);
    end
    rdata   = i_prdata;
    error   = i_pslverr;
    aborted = !i_rst_n || !i_pready;
    if (aborted) begin
      aborted_transfers++;
      drive_idle();
      return;
    end
    transfers++;
    if ($isunknown(error) || (!write && !error && $isunknown(rdata)))
      bus_error($sformatf("APB %s 0x%03h: unknown PSLVERR or PRDATA", kind(write), addr));
    if (!hold) begin
      @(negedge i_clk);
      drive_idle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic rst_sampled_r;

  always_ff @(posedge i_clk) rst_sampled_r <= i_rst_n;

  apb_ready_low_in_reset :
  assert property (@(posedge i_clk) cycle > 0 && !rst_sampled_r |-> !i_pready)
  else bus_error("o_apb_pready high in reset");

  apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && !o_penable |=> o_psel
      && o_penable)
  else bus_error("APB access phase missing");

  // A waiting access holds its request, or is withdrawn whole by an abort
  apb_access_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && o_penable && !i_pready |=>
      !o_psel || (o_penable && $stable(
      o_pwrite
  ) && $stable(
      o_paddr
  ) && $stable(
      o_pwdata
  ) && $stable(
      o_pstrb
  )))
  else bus_error("APB request changed while waiting for PREADY");

  // The register bench has no result line of its own for the master
  final begin
    if (protocol_errors != 0) $display("FAIL apb_master: %0d protocol errors", protocol_errors);
  end

endmodule
