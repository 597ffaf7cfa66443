// =============================================================================
// tdv_guard_shell.sv : guard netlist behind the RTL ports
// =============================================================================
module tdv_guard
  import tdv_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    output logic       [     TIME_W-1:0] o_timestamp,
    input  buf_state_e                   i_buf_state        [NUM_BUFFERS],
    input  sym_desc_t                    i_buf_desc         [NUM_BUFFERS],
    input  logic       [  BUF_IDX_W-1:0] i_drain_ptr,
    input  logic       [  BUF_IDX_W-1:0] i_reduce_ptr,
    output logic                         o_drain_start,
    output logic                         o_drain_done,
    output logic                         o_drain_rd_en,
    output logic       [WORD_ADDR_W-1:0] o_drain_rd_addr,
    input  logic       [     WORD_W-1:0] i_drain_rd_data,
    output logic       [     TIME_W-1:0] o_tr_deadline,
    output logic                         o_tr_deadline_valid,
    output csample_t                     o_sample,
    output logic                         o_valid,
    output logic                         o_marker,
    output logic                         o_evt_underflow,
    output logic                         o_evt_size_change,
    output logic                         o_evt_symbol_out
);

  localparam int STATE_W = $bits(buf_state_e);
  localparam int DESC_W = $bits(sym_desc_t);

  logic [NUM_BUFFERS*STATE_W-1:0] buf_state_flat;
  logic [ NUM_BUFFERS*DESC_W-1:0] buf_desc_flat;
  logic [     $bits(csample_t)-1:0] sample_flat;

  // ---------------------------------------------------------------------------
  // Array ports
  // ---------------------------------------------------------------------------
  // Synthesis packs an unpacked array port with element 0 in the top bits.
  for (genvar index = 0; index < NUM_BUFFERS; index++) begin : g_flat
    assign buf_state_flat[(NUM_BUFFERS-1-index)*STATE_W+:STATE_W] = i_buf_state[index];
    assign buf_desc_flat[(NUM_BUFFERS-1-index)*DESC_W+:DESC_W]    = i_buf_desc[index];
  end

  assign o_sample = sample_flat;

  tdv_guard_netlist u_netlist (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_enable           (i_enable),
      .o_timestamp        (o_timestamp),
      .i_buf_state        (buf_state_flat),
      .i_buf_desc         (buf_desc_flat),
      .i_drain_ptr        (i_drain_ptr),
      .i_reduce_ptr       (i_reduce_ptr),
      .o_drain_start      (o_drain_start),
      .o_drain_done       (o_drain_done),
      .o_drain_rd_en      (o_drain_rd_en),
      .o_drain_rd_addr    (o_drain_rd_addr),
      .i_drain_rd_data    (i_drain_rd_data),
      .o_tr_deadline      (o_tr_deadline),
      .o_tr_deadline_valid(o_tr_deadline_valid),
      .o_sample           (sample_flat),
      .o_valid            (o_valid),
      .o_marker           (o_marker),
      .o_evt_underflow    (o_evt_underflow),
      .o_evt_size_change  (o_evt_size_change),
      .o_evt_symbol_out   (o_evt_symbol_out)
  );

  // ---------------------------------------------------------------------------
  // Known control outputs
  // ---------------------------------------------------------------------------
  logic [8:0] control;
  int         unknown_cycles;

  assign control = {
    o_drain_start,
    o_drain_done,
    o_drain_rd_en,
    o_tr_deadline_valid,
    o_valid,
    o_marker,
    o_evt_underflow,
    o_evt_size_change,
    o_evt_symbol_out
  };

  initial unknown_cycles = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && ^control === 1'bx) begin
      unknown_cycles = unknown_cycles + 1;
      $display("FAIL: unknown control output %b at %0t", control, $time);
    end
  end

endmodule
