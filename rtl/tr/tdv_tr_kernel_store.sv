// =============================================================================
// tdv_tr_kernel_store.sv : sixteen-bank TR kernel store and write queue
// =============================================================================
module tdv_tr_kernel_store
  import tdv_pkg::*;
#(
    parameter  int QUEUE_DEPTH = 4,
    localparam int LANES       = 2 * SAMPLES_PER_WORD,
    localparam int LANE_SEL_W  = $clog2(LANES),
    localparam int GROUP_W     = KERNEL_ADDR_W - LANE_SEL_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Register write port
    input  logic                     i_kern_wr_en,
    input  logic [KERNEL_ADDR_W-1:0] i_kern_wr_addr,
    input  logic [    CSAMPLE_W-1:0] i_kern_wr_data,
    output logic                     o_kern_wr_ready,
    output logic                     o_kern_queue_empty,

    // Sweep read, kernel of banks 0 to 15 two cycles later
    input  logic                         i_rd_en,
    input  logic     [KERNEL_BASE_W-1:0] i_rd_base,
    input  logic     [      GROUP_W-1:0] i_rd_group_low,
    input  logic     [      GROUP_W-1:0] i_rd_group_high,
    input  logic     [   LANE_SEL_W-1:0] i_rd_shift,
    output csample_t                     o_rd_kernel    [LANES]
);

  localparam int BANK_DEPTH = 2048;
  localparam int BANK_W = 2 * CSAMPLE_W;
  localparam int ROW_W = $clog2(BANK_DEPTH);
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int BASE_SHIFT = GROUP_W - KERNEL_BASE_W;
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);

  // ---------------------------------------------------------------------------
  // Write queue
  // ---------------------------------------------------------------------------
  logic [KERNEL_ADDR_W-1:0] queue_addr_r    [QUEUE_DEPTH];
  logic [    CSAMPLE_W-1:0] queue_data_r    [QUEUE_DEPTH];
  logic [  QUEUE_PTR_W-1:0] queue_head_r;
  logic [  QUEUE_PTR_W-1:0] queue_tail_r;
  logic [QUEUE_COUNT_W-1:0] queue_count_r;
  logic [QUEUE_COUNT_W-1:0] queue_count_nxt;
  logic                     ready_r;
  logic                     queue_push;
  logic                     queue_pop;

  assign o_kern_wr_ready    = ready_r;
  assign o_kern_queue_empty = queue_count_r == '0;
  assign queue_push         = i_kern_wr_en && ready_r;

  // Queued writes take only cycles in which no sweep reads the banks.
  assign queue_pop          = !i_rd_en && (queue_count_r != '0);

  always_comb begin
    queue_count_nxt = queue_count_r;
    if (queue_push && !queue_pop) begin
      queue_count_nxt = queue_count_r + 1'b1;
    end else if (!queue_push && queue_pop) begin
      queue_count_nxt = queue_count_r - 1'b1;
    end
  end

  // Ready is a register so that the port refuses writes throughout reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_head_r  <= '0;
      queue_tail_r  <= '0;
      queue_count_r <= '0;
      ready_r       <= 1'b0;
    end else begin
      if (queue_push) begin
        queue_tail_r <= queue_tail_r + 1'b1;
      end
      if (queue_pop) begin
        queue_head_r <= queue_head_r + 1'b1;
      end
      queue_count_r <= queue_count_nxt;
      ready_r       <= queue_count_nxt != QUEUE_FULL;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push) begin
      queue_addr_r[queue_tail_r] <= i_kern_wr_addr;
      queue_data_r[queue_tail_r] <= i_kern_wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Write decode
  // ---------------------------------------------------------------------------
  logic [KERNEL_ADDR_W-1:0] pop_addr;
  logic [   LANE_SEL_W-1:0] pop_bank;
  logic [        ROW_W-1:0] pop_row;
  logic [       BANK_W-1:0] pop_mask;
  logic [       BANK_W-1:0] pop_data;

  assign pop_addr = queue_addr_r[queue_head_r];
  assign pop_bank = pop_addr[LANE_SEL_W-1:0];
  assign pop_row  = pop_addr[KERNEL_ADDR_W-1-:ROW_W];
  assign pop_data = {2{queue_data_r[queue_head_r]}};

  // Bit 4 of the address picks the half row
  always_comb begin
    if (pop_addr[LANE_SEL_W]) begin
      pop_mask = {{CSAMPLE_W{1'b1}}, {CSAMPLE_W{1'b0}}};
    end else begin
      pop_mask = {{CSAMPLE_W{1'b0}}, {CSAMPLE_W{1'b1}}};
    end
  end

  // ---------------------------------------------------------------------------
  // Read addresses
  // ---------------------------------------------------------------------------
  // Bank j serves lane (j + shift) mod 16. Lanes at or above the shift take the
  // current kernel group and lanes below it take the group before.
  logic [GROUP_W-1:0] slot_offset;
  logic [GROUP_W-1:0] local_low;
  logic [GROUP_W-1:0] local_high;

  assign slot_offset = GROUP_W'(i_rd_base) << BASE_SHIFT;
  assign local_low   = slot_offset + i_rd_group_low;
  assign local_high  = slot_offset + i_rd_group_high;

  logic [ LANES-1:0] bank_en;
  logic [ LANES-1:0] bank_wr;
  logic [ ROW_W-1:0] bank_addr [LANES];
  logic [ LANES-1:0] bank_half;
  logic [BANK_W-1:0] bank_rdata[LANES];

  for (genvar j = 0; j < LANES; j++) begin : g_bank
    localparam logic [LANE_SEL_W:0] BANK_ID = (LANE_SEL_W + 1)'(j);
    localparam logic [LANE_SEL_W-1:0] BANK_SEL = LANE_SEL_W'(j);

    logic               take_high;
    logic [GROUP_W-1:0] local_index;

    assign take_high    = (BANK_ID + {1'b0, i_rd_shift}) >= (LANE_SEL_W + 1)'(LANES);
    assign local_index  = take_high ? local_high : local_low;
    assign bank_half[j] = local_index[0];
    assign bank_en[j]   = i_rd_en || (queue_pop && (pop_bank == BANK_SEL));
    assign bank_wr[j]   = !i_rd_en;
    assign bank_addr[j] = i_rd_en ? local_index[GROUP_W-1:1] : pop_row;

    tdv_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(BANK_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bank_en[j]),
        .i_wr   (bank_wr[j]),
        .i_addr (bank_addr[j]),
        .i_wdata(pop_data),
        .i_wmask(pop_mask),
        .o_rdata(bank_rdata[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Read return, in bank order
  // ---------------------------------------------------------------------------
  logic [LANES-1:0] half_s1_r;
  logic [LANES-1:0] half_s2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_s1_r <= '0;
      half_s2_r <= '0;
    end else begin
      half_s1_r <= bank_half;
      half_s2_r <= half_s1_r;
    end
  end

  for (genvar j = 0; j < LANES; j++) begin : g_half
    assign o_rd_kernel[j] = half_s2_r[j] ? bank_rdata[j][CSAMPLE_W+:CSAMPLE_W] :
        bank_rdata[j][0+:CSAMPLE_W];
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (QUEUE_DEPTH >= 2 && (1 << QUEUE_PTR_W) == QUEUE_DEPTH)
    else $error("tdv_tr_kernel_store: QUEUE_DEPTH must be a power of two");
  end

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_count_r <= QUEUE_FULL);
  a_queue_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push |-> queue_count_r != QUEUE_FULL);
  a_ready_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_kern_wr_ready);
  a_queue_pop_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> queue_count_r != '0);
  a_pop_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop |-> $onehot(bank_en));
  a_read_all_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> &bank_en);
  a_no_x_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_kern_wr_en, i_rd_en}));
`endif

endmodule
