// =============================================================================
// tdv_tr_step_shell.sv : TR step control netlist behind the RTL ports
// =============================================================================
module tdv_tr_step
  import tdv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Intake buffers
    input  buf_state_e                 i_buf_state [NUM_BUFFERS],
    input  sym_desc_t                  i_buf_desc  [NUM_BUFFERS],
    input  logic       [BUF_IDX_W-1:0] i_reduce_ptr,
    output logic                       o_tr_take,
    output logic                       o_tr_done,

    // Drain schedule
    input logic [TIME_W-1:0] i_timestamp,
    input logic [TIME_W-1:0] i_tr_deadline,
    input logic              i_tr_deadline_valid,

    // Pass engine
    output logic                            o_fetch,
    output logic                            o_pass_start,
    output logic        [  SIZE_CODE_W-1:0] o_size,
    output logic        [KERNEL_BASE_W-1:0] o_kernel_base,
    output logic        [ SAMPLE_IDX_W-1:0] o_peak_index,
    output logic signed [    TR_STEP_W-1:0] o_step_i,
    output logic signed [    TR_STEP_W-1:0] o_step_q,
    input  logic                            i_fetch_valid,
    input  csample_t                        i_fetch_sample,
    input  logic                            i_peak_valid,
    input  logic        [ PEAK_POWER_W-1:0] i_peak_power,
    input  logic        [ SAMPLE_IDX_W-1:0] i_peak_index,
    input  csample_t                        i_peak_sample,

    // Statistics and events
    output logic                 o_stat_valid,
    output logic [   PASS_W-1:0] o_stat_passes,
    output logic [TR_EXIT_W-1:0] o_stat_exit,
    output logic [ SAMPLE_W-1:0] o_stat_peak_before,
    output logic [ SAMPLE_W-1:0] o_stat_peak_after,
    output logic                 o_evt_deadline
);

  localparam int STATE_W = $bits(buf_state_e);
  localparam int DESC_W = $bits(sym_desc_t);

  logic [NUM_BUFFERS*STATE_W-1:0] buf_state_flat;
  logic [ NUM_BUFFERS*DESC_W-1:0] buf_desc_flat;

  // ---------------------------------------------------------------------------
  // Array ports
  // ---------------------------------------------------------------------------
  // Synthesis packs an unpacked array port with element 0 in the top bits.
  for (genvar index = 0; index < NUM_BUFFERS; index++) begin : g_buffer
    assign buf_state_flat[(NUM_BUFFERS-1-index)*STATE_W+:STATE_W] = i_buf_state[index];
    assign buf_desc_flat[(NUM_BUFFERS-1-index)*DESC_W+:DESC_W] = i_buf_desc[index];
  end

  tdv_tr_step_netlist u_netlist (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_buf_state        (buf_state_flat),
      .i_buf_desc         (buf_desc_flat),
      .i_reduce_ptr       (i_reduce_ptr),
      .o_tr_take          (o_tr_take),
      .o_tr_done          (o_tr_done),
      .i_timestamp        (i_timestamp),
      .i_tr_deadline      (i_tr_deadline),
      .i_tr_deadline_valid(i_tr_deadline_valid),
      .o_fetch            (o_fetch),
      .o_pass_start       (o_pass_start),
      .o_size             (o_size),
      .o_kernel_base      (o_kernel_base),
      .o_peak_index       (o_peak_index),
      .o_step_i           (o_step_i),
      .o_step_q           (o_step_q),
      .i_fetch_valid      (i_fetch_valid),
      .i_fetch_sample     (i_fetch_sample),
      .i_peak_valid       (i_peak_valid),
      .i_peak_power       (i_peak_power),
      .i_peak_index       (i_peak_index),
      .i_peak_sample      (i_peak_sample),
      .o_stat_valid       (o_stat_valid),
      .o_stat_passes      (o_stat_passes),
      .o_stat_exit        (o_stat_exit),
      .o_stat_peak_before (o_stat_peak_before),
      .o_stat_peak_after  (o_stat_peak_after),
      .o_evt_deadline     (o_evt_deadline)
  );

endmodule
