// =============================================================================
// tdv_intake_shell.sv : intake netlist behind the RTL ports
// =============================================================================
module tdv_intake
  import tdv_pkg::*;
  import tdv_intake_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Modulator stream
    input  logic                  i_in_tvalid,
    output logic                  o_in_tready,
    input  logic [ CSAMPLE_W-1:0] i_in_tdata,
    input  logic                  i_in_tlast,
    input  logic [IN_TUSER_W-1:0] i_in_tuser,

    // Configuration and kernel slots
    input  intake_cfg_t                     i_cfg,
    input  logic        [    NUM_SLOTS-1:0] i_slot_valid,
    input  logic        [KERNEL_BASE_W-1:0] i_slot_base [NUM_SLOTS],
    output logic        [    NUM_SLOTS-1:0] o_slot_busy,
    input  logic        [       TIME_W-1:0] i_timestamp,

    // Buffer states and descriptors
    output buf_state_e                 o_buf_state [NUM_BUFFERS],
    output sym_desc_t                  o_buf_desc  [NUM_BUFFERS],
    output logic       [BUF_IDX_W-1:0] o_fill_ptr,
    output logic       [BUF_IDX_W-1:0] o_reduce_ptr,
    output logic       [BUF_IDX_W-1:0] o_drain_ptr,

    // Drain port
    input  logic                   i_drain_start,
    input  logic                   i_drain_done,
    input  logic                   i_drain_rd_en,
    input  logic [WORD_ADDR_W-1:0] i_drain_rd_addr,
    output logic [     WORD_W-1:0] o_drain_rd_data,

    // TR port
    input  logic                   i_tr_take,
    input  logic                   i_tr_done,
    input  logic                   i_tr_rd_en,
    input  logic [PAIR_ADDR_W-1:0] i_tr_rd_pair,
    output logic [   2*WORD_W-1:0] o_tr_rd_data,
    input  logic                   i_tr_wr_en,
    input  logic [PAIR_ADDR_W-1:0] i_tr_wr_pair,
    input  logic [   2*WORD_W-1:0] i_tr_wr_data,

    // Events
    output logic o_evt_early_last,
    output logic o_evt_late_last,
    output logic o_evt_late_beat,
    output logic o_evt_bad_code,
    output logic o_evt_symbol_in,
    output logic o_evt_kernel_invalid
);

  localparam int STATE_W = $bits(buf_state_e);
  localparam int DESC_W = $bits(sym_desc_t);

  logic [NUM_SLOTS*KERNEL_BASE_W-1:0] slot_base_flat;
  logic [NUM_BUFFERS*STATE_W-1:0] buf_state_flat;
  logic [NUM_BUFFERS*DESC_W-1:0] buf_desc_flat;

  // ---------------------------------------------------------------------------
  // Array ports
  // ---------------------------------------------------------------------------
  // Synthesis packs an unpacked array port with element 0 in the top bits.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assign slot_base_flat[(NUM_SLOTS-1-slot)*KERNEL_BASE_W+:KERNEL_BASE_W] = i_slot_base[slot];
  end

  for (genvar index = 0; index < NUM_BUFFERS; index++) begin : g_buffer
    assign o_buf_state[index] = buf_state_e'(buf_state_flat[(NUM_BUFFERS-1-index)*STATE_W+:STATE_W]);
    assign o_buf_desc[index] = buf_desc_flat[(NUM_BUFFERS-1-index)*DESC_W+:DESC_W];
  end

  tdv_intake_netlist u_netlist (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_in_tvalid         (i_in_tvalid),
      .o_in_tready         (o_in_tready),
      .i_in_tdata          (i_in_tdata),
      .i_in_tlast          (i_in_tlast),
      .i_in_tuser          (i_in_tuser),
      .i_cfg               (i_cfg),
      .i_slot_valid        (i_slot_valid),
      .i_slot_base         (slot_base_flat),
      .o_slot_busy         (o_slot_busy),
      .i_timestamp         (i_timestamp),
      .o_buf_state         (buf_state_flat),
      .o_buf_desc          (buf_desc_flat),
      .o_fill_ptr          (o_fill_ptr),
      .o_reduce_ptr        (o_reduce_ptr),
      .o_drain_ptr         (o_drain_ptr),
      .i_drain_start       (i_drain_start),
      .i_drain_done        (i_drain_done),
      .i_drain_rd_en       (i_drain_rd_en),
      .i_drain_rd_addr     (i_drain_rd_addr),
      .o_drain_rd_data     (o_drain_rd_data),
      .i_tr_take           (i_tr_take),
      .i_tr_done           (i_tr_done),
      .i_tr_rd_en          (i_tr_rd_en),
      .i_tr_rd_pair        (i_tr_rd_pair),
      .o_tr_rd_data        (o_tr_rd_data),
      .i_tr_wr_en          (i_tr_wr_en),
      .i_tr_wr_pair        (i_tr_wr_pair),
      .i_tr_wr_data        (i_tr_wr_data),
      .o_evt_early_last    (o_evt_early_last),
      .o_evt_late_last     (o_evt_late_last),
      .o_evt_late_beat     (o_evt_late_beat),
      .o_evt_bad_code      (o_evt_bad_code),
      .o_evt_symbol_in     (o_evt_symbol_in),
      .o_evt_kernel_invalid(o_evt_kernel_invalid)
  );

endmodule
