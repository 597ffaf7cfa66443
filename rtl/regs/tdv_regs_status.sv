// =============================================================================
// tdv_regs_status.sv : sticky status, interrupt mask and interrupt
// =============================================================================
module tdv_regs_status
  import tdv_pkg::*;
#(
    parameter logic [STATUS_W-1:0] DEFINED = '1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [STATUS_W-1:0] i_event,
    input logic                i_clear_en,
    input logic [STATUS_W-1:0] i_clear_mask,
    input logic                i_mask_wr_en,
    input logic [STATUS_W-1:0] i_mask_wr_data,

    output logic [STATUS_W-1:0] o_status,
    output logic [STATUS_W-1:0] o_mask,
    output logic                o_irq
);

  logic [STATUS_W-1:0] status_r;
  logic [STATUS_W-1:0] status_nxt;
  logic [STATUS_W-1:0] mask_r;
  logic [STATUS_W-1:0] mask_nxt;
  logic                irq_r;
  logic                irq_nxt;

  // ---------------------------------------------------------------------------
  // Sticky bits
  // ---------------------------------------------------------------------------
  // The event term is applied after the clear, so an event on the clearing
  // edge leaves its bit set.
  always_comb begin
    status_nxt = status_r;
    if (i_clear_en) begin
      status_nxt = status_nxt & ~i_clear_mask;
    end
    status_nxt = (status_nxt | i_event) & DEFINED;

    mask_nxt = i_mask_wr_en ? i_mask_wr_data : mask_r;
    irq_nxt = |(status_r & mask_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
      mask_r   <= '0;
      irq_r    <= 1'b0;
    end else begin
      status_r <= status_nxt;
      mask_r   <= mask_nxt;
      irq_r    <= irq_nxt;
    end
  end

  assign o_status = status_r;
  assign o_mask   = mask_r;
  assign o_irq    = irq_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_event_sets :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |(i_event & DEFINED) |=> ((status_r & $past(
      i_event & DEFINED
  )) == $past(
      i_event & DEFINED
  )));
  a_irq_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> o_irq == $past(
      |(status_r & mask_r)
  ));
  a_undefined_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (status_r & ~DEFINED) == '0);
`endif

endmodule
