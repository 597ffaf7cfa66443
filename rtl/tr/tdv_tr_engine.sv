// =============================================================================
// tdv_tr_engine.sv : TR pass engine, sixteen-lane kernel sweep
// =============================================================================
module tdv_tr_engine
  import tdv_pkg::*;
#(
    parameter  int STEP_W     = TR_STEP_W,
    localparam int LANES      = 2 * SAMPLES_PER_WORD,
    localparam int LANE_SEL_W = $clog2(LANES),
    localparam int POWER_W    = PEAK_POWER_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Step control
    input  logic                            i_fetch,
    input  logic                            i_pass_start,
    input  logic        [  SIZE_CODE_W-1:0] i_size,
    input  logic        [KERNEL_BASE_W-1:0] i_kernel_base,
    input  logic        [ SAMPLE_IDX_W-1:0] i_peak_index,
    input  logic signed [       STEP_W-1:0] i_step_i,
    input  logic signed [       STEP_W-1:0] i_step_q,
    output logic                            o_fetch_valid,
    output csample_t                        o_fetch_sample,
    output logic                            o_peak_valid,
    output logic        [      POWER_W-1:0] o_peak_power,
    output logic        [ SAMPLE_IDX_W-1:0] o_peak_index,
    output csample_t                        o_peak_sample,
    output logic                            o_busy,

    // Symbol store TR port
    output logic                   o_tr_rd_en,
    output logic [PAIR_ADDR_W-1:0] o_tr_rd_pair,
    input  logic [   2*WORD_W-1:0] i_tr_rd_data,
    output logic                   o_tr_wr_en,
    output logic [PAIR_ADDR_W-1:0] o_tr_wr_pair,
    output logic [   2*WORD_W-1:0] o_tr_wr_data,

    // Kernel write port
    input  logic                     i_kern_wr_en,
    input  logic [KERNEL_ADDR_W-1:0] i_kern_wr_addr,
    input  logic [    CSAMPLE_W-1:0] i_kern_wr_data,
    output logic                     o_kern_wr_ready,
    output logic                     o_kern_queue_empty,

    // Kernel read port
    input  logic                     i_kern_rd_en,
    input  logic [KERNEL_ADDR_W-1:0] i_kern_rd_addr,
    output logic                     o_kern_rd_valid,
    output logic [    CSAMPLE_W-1:0] o_kern_rd_data
);

  localparam int GROUP_W = KERNEL_ADDR_W - LANE_SEL_W;
  localparam int STEP_SUM_W = STEP_W + 1;
  localparam int KERNEL_ISSUE_DELAY = 0;
  localparam int KERNEL_RD_LATENCY = 4;
  localparam int KERNEL_SUM_LATENCY = 1;
  localparam int PRODUCT_LATENCY = 1;
  localparam int GATHER_LATENCY = 1;

  // ---------------------------------------------------------------------------
  // Sweep control, rotations and write back
  // ---------------------------------------------------------------------------
  logic                            kern_rd_en;
  logic        [KERNEL_BASE_W-1:0] kern_rd_base;
  logic        [      GROUP_W-1:0] kern_rd_group_low;
  logic        [      GROUP_W-1:0] kern_rd_group_high;
  logic        [   LANE_SEL_W-1:0] kern_rd_shift;
  logic signed [       STEP_W-1:0] step_i;
  logic signed [   STEP_SUM_W-1:0] step_sum;
  logic signed [   STEP_SUM_W-1:0] step_diff;
  csample_t                        slot_sample        [LANES];
  csample_t                        slot_result        [LANES];
  logic                            peak_valid;
  logic                            peak_first;
  logic                            peak_last;
  logic        [  PAIR_ADDR_W-1:0] peak_pair;
  csample_t                        peak_sample        [LANES];

  tdv_tr_sweep #(
      .STEP_W(STEP_W)
  ) u_sweep (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_fetch             (i_fetch),
      .i_pass_start        (i_pass_start),
      .i_size              (i_size),
      .i_kernel_base       (i_kernel_base),
      .i_peak_index        (i_peak_index),
      .i_step_i            (i_step_i),
      .i_step_q            (i_step_q),
      .o_fetch_valid       (o_fetch_valid),
      .o_fetch_sample      (o_fetch_sample),
      .o_busy              (o_busy),
      .o_tr_rd_en          (o_tr_rd_en),
      .o_tr_rd_pair        (o_tr_rd_pair),
      .i_tr_rd_data        (i_tr_rd_data),
      .o_tr_wr_en          (o_tr_wr_en),
      .o_tr_wr_pair        (o_tr_wr_pair),
      .o_tr_wr_data        (o_tr_wr_data),
      .o_kern_rd_en        (kern_rd_en),
      .o_kern_rd_base      (kern_rd_base),
      .o_kern_rd_group_low (kern_rd_group_low),
      .o_kern_rd_group_high(kern_rd_group_high),
      .o_kern_rd_shift     (kern_rd_shift),
      .o_step_i            (step_i),
      .o_step_sum          (step_sum),
      .o_step_diff         (step_diff),
      .o_slot_sample       (slot_sample),
      .i_slot_result       (slot_result),
      .o_peak_valid        (peak_valid),
      .o_peak_first        (peak_first),
      .o_peak_last         (peak_last),
      .o_peak_pair         (peak_pair),
      .o_peak_sample       (peak_sample)
  );

  // ---------------------------------------------------------------------------
  // Kernel store
  // ---------------------------------------------------------------------------
  // The kernel read of a pair is issued with its buffer read. The kernel
  // reaches the slots two cycles before the samples, which also pass the
  // sweep's gather register, and the slots spend those cycles on the kernel
  // sum and the products.
  csample_t kernel[LANES];

  if (STORE_RD_LATENCY + GATHER_LATENCY != KERNEL_ISSUE_DELAY + KERNEL_RD_LATENCY +
      KERNEL_SUM_LATENCY + PRODUCT_LATENCY)
  begin : g_latency_check
    $error("tdv_tr_engine: kernel and buffer reads of a pair must reach the slots together");
  end

  tdv_tr_kernel_store u_kernel_store (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_kern_wr_en      (i_kern_wr_en),
      .i_kern_wr_addr    (i_kern_wr_addr),
      .i_kern_wr_data    (i_kern_wr_data),
      .o_kern_wr_ready   (o_kern_wr_ready),
      .o_kern_queue_empty(o_kern_queue_empty),
      .i_kern_rd_en      (i_kern_rd_en),
      .i_kern_rd_addr    (i_kern_rd_addr),
      .o_kern_rd_valid   (o_kern_rd_valid),
      .o_kern_rd_data    (o_kern_rd_data),
      .i_rd_en           (kern_rd_en),
      .i_rd_base         (kern_rd_base),
      .i_rd_group_low    (kern_rd_group_low),
      .i_rd_group_high   (kern_rd_group_high),
      .i_rd_shift        (kern_rd_shift),
      .o_rd_kernel       (kernel)
  );

  // ---------------------------------------------------------------------------
  // Slots
  // ---------------------------------------------------------------------------
  for (genvar j = 0; j < LANES; j++) begin : g_slot
    tdv_tr_slot #(
        .STEP_W(STEP_W)
    ) u_slot (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_step_i   (step_i),
        .i_step_sum (step_sum),
        .i_step_diff(step_diff),
        .i_kernel   (kernel[j]),
        .i_sample   (slot_sample[j]),
        .o_result   (slot_result[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Peak search
  // ---------------------------------------------------------------------------
  tdv_tr_peak u_peak (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (peak_valid),
      .i_first (peak_first),
      .i_last  (peak_last),
      .i_pair  (peak_pair),
      .i_sample(peak_sample),
      .o_valid (o_peak_valid),
      .o_power (o_peak_power),
      .o_index (o_peak_index),
      .o_sample(o_peak_sample)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_kernel_with_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) kern_rd_en |-> o_tr_rd_en);
  a_peak_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peak_valid |-> o_busy);
  a_no_x_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {kern_rd_en, peak_valid, o_peak_valid}
  ));
`endif

endmodule
