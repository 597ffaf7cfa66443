// =============================================================================
// tdv_tb_apb_master.sv : APB4 requester with PREADY and PSLVERR checks
// =============================================================================
module tdv_tb_apb_master
  import tdv_tb_pkg::*;
#(
    parameter int ADDR_W = 12,
    parameter int MAX_WAITS = 64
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
  // Idle drive
  // ---------------------------------------------------------------------------
  int unsigned junk_state = 3;
  longint      transfers = 0;

  initial begin
    o_psel = 1'b0;
    o_penable = 1'b0;
    o_pwrite = 1'b0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  task automatic set_seed(input int seed);
    junk_state = seed_state(seed, 3);
  endtask

  task automatic drive_idle();
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'(next_random(junk_state));
    o_paddr   = ADDR_W'(next_random(junk_state));
    o_pwdata  = next_random(junk_state);
    o_pstrb   = 4'(next_random(junk_state));
    o_pprot   = 3'(next_random(junk_state));
  endtask

  // ---------------------------------------------------------------------------
  // One transfer
  // ---------------------------------------------------------------------------
  // Returns just after the edge that completes the access
  task automatic access (input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int     waits;
    bit     ready;
    longint done_cycle;

    // Setup phase
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : next_random(junk_state);
    o_pstrb   = write ? strb : 4'b0000;
    o_pprot   = 3'b000;
    @(posedge i_clk);
    #(DRIVE_SKEW);

    // Access phase
    o_penable = 1'b1;
    waits = -1;
    do begin
      @(posedge i_clk);
      ready = i_pready;
      rdata = write ? wdata : i_prdata;
      slverr = i_pslverr;
      done_cycle = tdv_tb_top.cycle;
      waits++;
      #(DRIVE_SKEW);
    end while (!ready && waits < MAX_WAITS);
    transfers++;
    drive_idle();

    if (!ready) begin
      tb_error($sformatf(
               "APB %s 0x%03h: no PREADY after %0d wait states", write ? "W" : "R", addr, waits));
      slverr = 1'b1;
    end else if (!slverr && apb_exact_waits(write, addr) && waits != 1) begin
      tb_error(
          $sformatf(
          "APB %s 0x%03h: %0d wait states, expected exactly one", write ? "W" : "R", addr, waits));
    end else if (waits > apb_max_waits(write, addr)) begin
      tb_error($sformatf(
               "APB %s 0x%03h: %0d wait states, at most %0d allowed",
               write ? "W" : "R",
               addr,
               waits,
               apb_max_waits(
                   write, addr
               )
               ));
    end
    if ($isunknown(slverr) || (!write && !slverr && $isunknown(rdata)))
      tb_error($sformatf("APB %s 0x%03h: unknown PSLVERR or PRDATA", write ? "W" : "R", addr));

    log_event($sformatf(
              "apb %0d %s %03h %08h %0d", done_cycle, write ? "W" : "R", addr, rdata, slverr));
  endtask

  // Transfer with a PSLVERR expectation
  task automatic checked(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, input bit expect_err, output logic [31:0] rdata,
                         output bit slverr);
    access (write, addr, wdata, strb, rdata, slverr);
    if (slverr != expect_err)
      tb_error($sformatf(
               "APB %s 0x%03h data %08h: PSLVERR %0d, expected %0d",
               write ? "W" : "R",
               addr,
               rdata,
               slverr,
               expect_err
               ));
  endtask

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic rst_sampled_r;

  always_ff @(posedge i_clk) rst_sampled_r <= i_rst_n;

  apb_ready_low_in_reset :
  assert property (@(posedge i_clk) tdv_tb_top.cycle > 0 && !rst_sampled_r |-> !i_pready)
  else tb_error("o_apb_pready high in reset");

  apb_setup_then_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_psel && !o_penable |=> o_psel
      && o_penable)
  else tb_error("APB access phase missing");

endmodule
