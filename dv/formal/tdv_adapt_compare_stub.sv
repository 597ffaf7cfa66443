// =============================================================================
// tdv_adapt_compare_stub.sv : free E/P verdict for the sequencer proof
// =============================================================================
module tdv_adapt_compare
  import tdv_adapt_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_abort,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic                i_start,
    input logic [    EP_W-1:0] i_err_new,
    input logic [    EP_W-1:0] i_pwr_new,
    input logic [    EP_W-1:0] i_err_prev,
    input logic [    EP_W-1:0] i_pwr_prev,
    input logic [MARGIN_W-1:0] i_margin,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic o_done,
    output logic o_worse
);

  localparam int RESPONSE = 3;
  localparam int AGE_W = 3;

  // Left undriven on purpose: the script turns them into free values
  logic             free_done;
  logic             free_worse;

  logic             busy_r;
  logic [AGE_W-1:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      age_r  <= '0;
    end else if (i_abort) begin
      busy_r <= 1'b0;
    end else if (i_start) begin
      busy_r <= 1'b1;
      age_r  <= '0;
    end else if (o_done) begin
      busy_r <= 1'b0;
    end else if (busy_r) begin
      age_r <= age_r + 1'b1;
    end
  end

  assign o_done  = busy_r && free_done && !i_abort;
  assign o_worse = free_worse;

`ifdef FORMAL_BOUNDED
  always_comb begin
    if (busy_r && age_r == AGE_W'(RESPONSE)) assume (free_done);
  end
`endif

endmodule
