// =============================================================================
// tdv_top_reset_tb.sv : block netlist leaves reset from unknown state
// =============================================================================
module tdv_top_reset_tb;
  import tdv_pkg::*;

  localparam int RESET_CYCLES = 8;
  localparam int RUN_CYCLES = 400;
  localparam int APB_ADDR_W = 12;
  localparam int APB_DATA_W = 32;
  localparam int APB_STRB_W = 4;
  localparam int APB_PROT_W = 3;

  logic                   clk;
  logic                   rst_n;
  logic                   in_tready;
  logic                   dac_tvalid;
  logic [  CSAMPLE_W-1:0] dac_tdata;
  logic [DAC_TUSER_W-1:0] dac_tuser;
  logic                   obs_tready;
  logic                   apb_psel;
  logic                   apb_penable;
  logic [ APB_ADDR_W-1:0] apb_paddr;
  logic [ APB_DATA_W-1:0] apb_prdata;
  logic                   apb_pready;
  logic                   apb_pslverr;
  logic                   irq;
  logic                   checking;
  int                     unknown_cycles = 0;
  int                     unknown_reads;
  int                     reads;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tdv_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_tvalid  (1'b0),
      .o_in_tready  (in_tready),
      .i_in_tdata   (CSAMPLE_W'(0)),
      .i_in_tlast   (1'b0),
      .i_in_tuser   (IN_TUSER_W'(0)),
      .o_dac_tvalid (dac_tvalid),
      .i_dac_tready (1'b1),
      .o_dac_tdata  (dac_tdata),
      .o_dac_tuser  (dac_tuser),
      .i_obs_tvalid (1'b0),
      .o_obs_tready (obs_tready),
      .i_obs_tdata  (CSAMPLE_W'(0)),
      .i_apb_psel   (apb_psel),
      .i_apb_penable(apb_penable),
      .i_apb_pwrite (1'b0),
      .i_apb_paddr  (apb_paddr),
      .i_apb_pwdata (APB_DATA_W'(0)),
      .i_apb_pstrb  (APB_STRB_W'(0)),
      .i_apb_pprot  (APB_PROT_W'(0)),
      .o_apb_prdata (apb_prdata),
      .o_apb_pready (apb_pready),
      .o_apb_pslverr(apb_pslverr),
      .o_irq        (irq)
  );

  // ---------------------------------------------------------------------------
  // Control outputs known on every cycle after reset
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (checking && ^{in_tready, dac_tvalid, dac_tuser, obs_tready, apb_pready, apb_pslverr,
                      irq} === 1'bx) begin
      if (unknown_cycles == 0) begin
        $display("unknown control output at %0t: in_tready %b dac_tvalid %b dac_tuser %b",
                 $time, in_tready, dac_tvalid, dac_tuser);
        $display("  obs_tready %b pready %b pslverr %b irq %b", obs_tready, apb_pready,
                 apb_pslverr, irq);
      end
      unknown_cycles <= unknown_cycles + 1;
    end
  end

  // ---------------------------------------------------------------------------
  // Reset, idle running and register reads
  // ---------------------------------------------------------------------------
  // The first read comes in the first cycle after reset, and every read must
  // return known data.
  initial begin
    checking = 1'b0;
    unknown_reads = 0;
    reads = 0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_paddr = '0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    checking = 1'b1;
    for (int address = 0; address < 'h40; address += 4) begin
      apb_psel = 1'b1;
      apb_paddr = APB_ADDR_W'(address);
      @(posedge clk);
      #1 apb_penable = 1'b1;
      @(posedge clk);
      while (apb_pready !== 1'b1 && reads < 1000) begin
        reads = reads + 1;
        @(posedge clk);
      end
      if (^apb_prdata === 1'bx && apb_pslverr === 1'b0) begin
        $display("unknown read data %h from address %h", apb_prdata, address);
        unknown_reads = unknown_reads + 1;
      end
      #1 apb_psel = 1'b0;
      apb_penable = 1'b0;
    end
    repeat (RUN_CYCLES) @(posedge clk);
    #1;
    if (unknown_cycles != 0 || unknown_reads != 0 || reads >= 1000) begin
      $display("FAIL: %0d cycles with an unknown control output, %0d unknown reads, %0d waits",
               unknown_cycles, unknown_reads, reads);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
