// =============================================================================
// tdv_regs_slots.sv : kernel slot table and kernel write guard
// =============================================================================
module tdv_regs_slots
  import tdv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot write, already checked
    input logic                     i_wr_en,
    input logic [   SLOT_IDX_W-1:0] i_wr_index,
    input logic [KERNEL_BASE_W-1:0] i_wr_base,
    input logic                     i_wr_valid,

    input logic [    NUM_SLOTS-1:0] i_slot_busy,
    input logic                     i_kern_queue_empty,
    input logic [KERNEL_ADDR_W-1:0] i_kaddr,

    output logic [    NUM_SLOTS-1:0] o_slot_valid,
    output logic [KERNEL_BASE_W-1:0] o_slot_base    [NUM_SLOTS],
    output logic [    NUM_SLOTS-1:0] o_base_locked,
    output logic                     o_kaddr_blocked
);

  localparam int BASE_SHIFT = 10;  // base counts 1024-sample units
  localparam int NUM_SIZES = 6;

  logic [    NUM_SLOTS-1:0] valid_r;
  logic [    NUM_SLOTS-1:0] valid_nxt;
  logic [    NUM_SLOTS-1:0] armed_r;
  logic [    NUM_SLOTS-1:0] armed_nxt;
  logic [KERNEL_BASE_W-1:0] base_r    [NUM_SLOTS];
  logic [KERNEL_BASE_W-1:0] base_nxt  [NUM_SLOTS];
  logic [    NUM_SLOTS-1:0] in_range;

  // ---------------------------------------------------------------------------
  // Slot state
  // ---------------------------------------------------------------------------
  // A VALID write waits in armed_r until the kernel write queue has drained.
  // An armed slot already guards its range and its base, so that no kernel
  // write can slip in between the VALID write and the moment it takes effect.
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      valid_nxt[s] = valid_r[s];
      armed_nxt[s] = armed_r[s];
      base_nxt[s]  = base_r[s];

      if (armed_r[s] && i_kern_queue_empty) begin
        valid_nxt[s] = 1'b1;
        armed_nxt[s] = 1'b0;
      end

      if (i_wr_en && int'(i_wr_index) == s) begin
        base_nxt[s] = i_wr_base;
        if (!i_wr_valid) begin
          valid_nxt[s] = 1'b0;
          armed_nxt[s] = 1'b0;
        end else if (!valid_r[s]) begin
          valid_nxt[s] = i_kern_queue_empty;
          armed_nxt[s] = !i_kern_queue_empty;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      armed_r <= '0;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        base_r[s] <= '0;
      end
    end else begin
      valid_r <= valid_nxt;
      armed_r <= armed_nxt;
      for (int s = 0; s < NUM_SLOTS; s++) begin
        base_r[s] <= base_nxt[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Kernel address against slot ranges
  // ---------------------------------------------------------------------------
  // The kernel of slot s spans N = 1024 << (s mod 6) samples from its base.
  // The offset is taken modulo the store size, so a range that runs past the
  // last sample wraps to sample 0, as the store addresses do.
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_range
    localparam int SPAN_SHIFT = BASE_SHIFT + (s % NUM_SIZES);
    // The low bits of the offset index inside the kernel and are not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [KERNEL_ADDR_W-1:0] offset;
    /* verilator lint_on UNUSEDSIGNAL */

    assign offset      = i_kaddr - {base_r[s], BASE_SHIFT'(0)};
    assign in_range[s] = offset[KERNEL_ADDR_W-1:SPAN_SHIFT] == '0;
  end

  assign o_base_locked   = valid_r | armed_r | i_slot_busy;
  assign o_kaddr_blocked = |(o_base_locked & in_range);

  assign o_slot_valid    = valid_r;
  assign o_slot_base     = base_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_assert
    a_valid_after_drain :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        valid_r[s]
    ) |-> $past(
        i_kern_queue_empty
    ));
    a_armed_not_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(armed_r[s] && valid_r[s]));
  end
`endif

endmodule
