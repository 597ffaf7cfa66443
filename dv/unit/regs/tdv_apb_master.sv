// =============================================================================
// tdv_apb_master.sv : APB4 master bus-functional model
// =============================================================================
module tdv_apb_master #(
    parameter int ADDR_W    = 12,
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

  int transfers = 0;

  initial begin
    release_bus();
  end

  // ---------------------------------------------------------------------------
  // Bus tasks
  // ---------------------------------------------------------------------------
  task automatic release_bus();
    o_psel    = 1'b0;
    o_penable = 1'b0;
    o_pwrite  = 1'b0;
    o_paddr   = '0;
    o_pwdata  = '0;
    o_pstrb   = '0;
    o_pprot   = '0;
  endtask

  // Inputs change at the falling edge and outputs are sampled there, so the
  // completer sees stable values at every rising edge. With hold set the bus
  // is left selected, so the next call makes a back-to-back transfer.
  task automatic transfer(input bit write, input logic [ADDR_W-1:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input bit hold, output logic [31:0] rdata,
                          output bit error, output int waits, output bit aborted);
    @(negedge i_clk);
    o_psel    = 1'b1;
    o_penable = 1'b0;
    o_pwrite  = write;
    o_paddr   = addr;
    o_pwdata  = write ? wdata : 32'hDEAD_BEEF;
    o_pstrb   = write ? strb : 4'h0;
    o_pprot   = 3'b010;
    @(negedge i_clk);
    o_penable = 1'b1;
    waits     = 0;
    aborted   = 1'b0;
    while (!i_pready && i_rst_n && waits < WAIT_LIMIT) begin
      waits++;
      @(negedge i_clk);
    end
    rdata = i_prdata;
    error = i_pslverr;
    transfers++;
    if (!i_rst_n || !i_pready) begin
      aborted = 1'b1;
      release_bus();
    end else if (!hold) begin
      @(negedge i_clk);
      release_bus();
    end
  endtask

endmodule
