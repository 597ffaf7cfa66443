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

    // Register read port, one request outstanding
    input  logic                     i_kern_rd_en,
    input  logic [KERNEL_ADDR_W-1:0] i_kern_rd_addr,
    output logic                     o_kern_rd_valid,
    output logic [    CSAMPLE_W-1:0] o_kern_rd_data,

    // Sweep read, kernel of banks 0 to 15 four cycles later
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
  localparam int HALVES = BANK_W / CSAMPLE_W;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int BASE_SHIFT = GROUP_W - KERNEL_BASE_W;
  localparam logic [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_COUNT_W'(QUEUE_DEPTH);

  typedef struct packed {
    logic [ROW_W-1:0]      row;
    logic                  half;
    logic [LANE_SEL_W-1:0] bank;
  } kernel_addr_t;

  // ---------------------------------------------------------------------------
  // Write queue
  // ---------------------------------------------------------------------------
  kernel_addr_t                     queue_addr_r    [QUEUE_DEPTH];
  logic         [    CSAMPLE_W-1:0] queue_data_r    [QUEUE_DEPTH];
  logic         [  QUEUE_PTR_W-1:0] queue_head_r;
  logic         [  QUEUE_PTR_W-1:0] queue_tail_r;
  logic         [QUEUE_COUNT_W-1:0] queue_count_r;
  logic         [QUEUE_COUNT_W-1:0] queue_count_nxt;
  logic                             ready_r;
  logic                             queue_push;
  logic                             queue_pop;

  // Reads and queued writes take bank cycles that the sweep leaves free. The
  // choice is made a cycle ahead, so every bank access comes from a register.
  kernel_addr_t                     head_addr;
  kernel_addr_t                     read_addr_r;
  logic         [        LANES-1:0] free_next;
  logic                             read_pending_r;
  logic         [QUEUE_COUNT_W-1:0] read_ahead_r;
  logic                             read_next;
  logic                             read_issue;

  assign o_kern_wr_ready    = ready_r;
  assign o_kern_queue_empty = queue_count_r == '0;
  assign queue_push         = i_kern_wr_en && ready_r;

  assign read_next          = read_pending_r && (read_ahead_r == '0);
  assign read_issue         = read_next && free_next[read_addr_r.bank];
  assign queue_pop          = !read_next && (queue_count_r != '0) && free_next[head_addr.bank];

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
      queue_addr_r[queue_tail_r] <= kernel_addr_t'(i_kern_wr_addr);
      queue_data_r[queue_tail_r] <= i_kern_wr_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Read request
  // ---------------------------------------------------------------------------
  // A request waits for the writes queued before it, counting a write accepted
  // on the same edge, and then for a free cycle of its bank. Later writes wait
  // behind it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_pending_r <= 1'b0;
      read_ahead_r   <= '0;
    end else if (i_kern_rd_en) begin
      read_pending_r <= 1'b1;
      read_ahead_r   <= queue_count_nxt;
    end else begin
      if (read_issue) begin
        read_pending_r <= 1'b0;
      end
      if (queue_pop && read_ahead_r != '0) begin
        read_ahead_r <= read_ahead_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_kern_rd_en) begin
      read_addr_r <= kernel_addr_t'(i_kern_rd_addr);
    end
  end

  // ---------------------------------------------------------------------------
  // Bank access
  // ---------------------------------------------------------------------------
  logic [    ROW_W-1:0] access_row;
  logic                 access_half;
  logic [CSAMPLE_W-1:0] head_data;

  assign head_addr   = queue_addr_r[queue_head_r];
  assign head_data   = queue_data_r[queue_head_r];
  assign access_row  = read_next ? read_addr_r.row : head_addr.row;
  assign access_half = read_next ? read_addr_r.half : head_addr.half;

  // ---------------------------------------------------------------------------
  // Sweep addresses
  // ---------------------------------------------------------------------------
  // Bank j serves lane (j + shift) mod 16. Lanes at or above the shift take the
  // current kernel group and lanes below it take the group before.
  logic [GROUP_W-1:0] slot_offset;
  logic [GROUP_W-1:0] local_low;
  logic [GROUP_W-1:0] local_high;

  assign slot_offset = GROUP_W'(i_rd_base) << BASE_SHIFT;
  assign local_low   = slot_offset + i_rd_group_low;
  assign local_high  = slot_offset + i_rd_group_high;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  logic [    LANES-1:0] bank_en;
  logic [    LANES-1:0] bank_write;
  logic [    LANES-1:0] bank_read;
  logic [    LANES-1:0] bank_sweep;
  logic [    LANES-1:0] bank_repeat;
  logic [    LANES-1:0] row_again;
  logic [    LANES-1:0] sweep_half;
  logic [   BANK_W-1:0] bank_rdata  [LANES];

  // A register read is selected in its own bank, so that only the data of
  // the bank read, not a select from the center, crosses the array.
  logic                 read_half_r;
  logic [    LANES-1:0] read_take;
  logic [CSAMPLE_W-1:0] read_part   [LANES];

  for (genvar j = 0; j < LANES; j++) begin : g_bank
    localparam logic [LANE_SEL_W:0] BANK_ID = (LANE_SEL_W + 1)'(j);
    localparam logic [LANE_SEL_W-1:0] BANK_SEL = LANE_SEL_W'(j);

    // Request registers
    // Each macro's enable, row, mask and data pins have registers of their
    // own. The banks decode the same row, mask and data, and keep stops
    // synthesis from merging the sixteen copies into one register.
    (* keep *)logic                 write_r;
    (* keep *)logic                 read_r;
    (* keep *)logic [    ROW_W-1:0] row_r;
    (* keep *)logic [   HALVES-1:0] half_r;
    (* keep *)logic [CSAMPLE_W-1:0] data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_r <= 1'b0;
        read_r  <= 1'b0;
      end else begin
        write_r <= queue_pop && (head_addr.bank == BANK_SEL);
        read_r  <= read_issue && (read_addr_r.bank == BANK_SEL);
      end
    end

    always_ff @(posedge i_clk) begin
      row_r  <= access_row;
      half_r <= {access_half, !access_half};
      data_r <= head_data;
    end

    // Sweep request registers
    // The kernel index of a bank rises by one a cycle, so a row read for its
    // low half is wanted again in the next cycle. That cycle takes the word
    // held after the macro and leaves the macro to a queued access.
    (* keep *)logic               sweep_r;
    logic               repeat_r;
    logic               sweep_half_r;
    logic [  ROW_W-1:0] sweep_row_r;
    logic               take_high;
    logic [GROUP_W-1:0] local_index;

    assign take_high    = (BANK_ID + {1'b0, i_rd_shift}) >= (LANE_SEL_W + 1)'(LANES);
    assign local_index  = take_high ? local_high : local_low;
    assign row_again[j] = sweep_r && !sweep_half_r;
    assign free_next[j] = !i_rd_en || row_again[j];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sweep_r  <= 1'b0;
        repeat_r <= 1'b0;
      end else begin
        sweep_r  <= i_rd_en && !row_again[j];
        repeat_r <= i_rd_en && row_again[j];
      end
    end

    always_ff @(posedge i_clk) begin
      sweep_row_r  <= local_index[GROUP_W-1:1];
      sweep_half_r <= local_index[0];
    end

    // Macro pins
    logic [ ROW_W-1:0] addr;
    logic [BANK_W-1:0] mask;

    assign sweep_half[j]  = sweep_half_r;
    assign bank_sweep[j]  = sweep_r;
    assign bank_repeat[j] = repeat_r;
    assign bank_write[j]  = write_r;
    assign bank_read[j]   = read_r;
    assign bank_en[j]     = sweep_r || write_r || read_r;
    assign addr           = sweep_r ? sweep_row_r : row_r;
    assign mask           = {{CSAMPLE_W{half_r[1]}}, {CSAMPLE_W{half_r[0]}}};

    // Register read select
    logic read_s1_r;
    logic read_high_r;
    logic read_low_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_s1_r   <= 1'b0;
        read_high_r <= 1'b0;
        read_low_r  <= 1'b0;
      end else begin
        read_s1_r   <= read_r;
        read_high_r <= read_s1_r && read_half_r;
        read_low_r  <= read_s1_r && !read_half_r;
      end
    end

    assign read_take[j] = read_high_r || read_low_r;
    assign read_part[j] = ({CSAMPLE_W{read_high_r}} & bank_rdata[j][CSAMPLE_W+:CSAMPLE_W]) |
        ({CSAMPLE_W{read_low_r}} & bank_rdata[j][0+:CSAMPLE_W]);

    tdv_ram_1p #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(BANK_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (bank_en[j]),
        .i_wr   (write_r),
        .i_addr (addr),
        .i_wdata({HALVES{data_r}}),
        .i_wmask(mask),
        .o_rdata(bank_rdata[j])
    );
  end

  // ---------------------------------------------------------------------------
  // Sweep return, in bank order
  // ---------------------------------------------------------------------------
  // Each lane leaves through a register of its own beside its macro, so the
  // wire to the lane that takes it has the whole cycle. The high half of every
  // word is held for a cycle, because a register read in the repeat cycle
  // replaces the wrapper's read data.
  logic     [LANES-1:0] half_s1_r;
  logic     [LANES-1:0] half_s2_r;
  logic     [LANES-1:0] repeat_s1_r;
  logic     [LANES-1:0] repeat_s2_r;
  csample_t             held_r      [LANES];
  csample_t             kernel_r    [LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      half_s1_r   <= '0;
      half_s2_r   <= '0;
      repeat_s1_r <= '0;
      repeat_s2_r <= '0;
    end else begin
      half_s1_r   <= sweep_half;
      half_s2_r   <= half_s1_r;
      repeat_s1_r <= bank_repeat;
      repeat_s2_r <= repeat_s1_r;
    end
  end

  for (genvar j = 0; j < LANES; j++) begin : g_half
    always_ff @(posedge i_clk) begin
      held_r[j] <= bank_rdata[j][CSAMPLE_W+:CSAMPLE_W];
      if (repeat_s2_r[j]) begin
        kernel_r[j] <= held_r[j];
      end else if (half_s2_r[j]) begin
        kernel_r[j] <= bank_rdata[j][CSAMPLE_W+:CSAMPLE_W];
      end else begin
        kernel_r[j] <= bank_rdata[j][0+:CSAMPLE_W];
      end
    end

    assign o_rd_kernel[j] = kernel_r[j];
  end

  // ---------------------------------------------------------------------------
  // Register read return
  // ---------------------------------------------------------------------------
  localparam int READ_RETURN = 3;  // bank request, macro, output register

  logic [READ_RETURN-1:0] read_stage_r;
  logic                   read_valid_r;
  logic [  CSAMPLE_W-1:0] read_data_r;
  logic [  CSAMPLE_W-1:0] read_merge;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_stage_r <= '0;
      read_valid_r <= 1'b0;
    end else begin
      read_stage_r <= {read_stage_r[READ_RETURN-2:0], read_issue};
      read_valid_r <= read_stage_r[READ_RETURN-1];
    end
  end

  always_comb begin
    read_merge = '0;
    for (int j = 0; j < LANES; j++) begin
      read_merge = read_merge | read_part[j];
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_issue) begin
      read_half_r <= read_addr_r.half;
    end
    if (read_stage_r[READ_RETURN-1]) begin
      read_data_r <= read_merge;
    end
  end

  assign o_kern_rd_valid = read_valid_r;
  assign o_kern_rd_data  = read_data_r;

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
  a_one_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_kern_rd_en |-> !read_pending_r && (read_stage_r == '0) && !read_valid_r);
  a_read_after_writes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_pending_r |-> read_ahead_r <= queue_count_r);
  a_access_free_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(|((bank_write | bank_read) & bank_sweep)));
  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      bank_write | bank_read
  ) && !(|(bank_write & bank_read)));
  a_read_one_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      read_take
  ) && ((|read_take) == read_stage_r[READ_RETURN-1]));
  a_read_all_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |=> &(bank_sweep | bank_repeat));
  a_sweep_copies :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (&(bank_sweep | bank_repeat)) || !(|(bank_sweep | bank_repeat)));
  a_sweep_or_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(|(bank_sweep & bank_repeat)));
  a_no_x_ctrl :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_kern_wr_en, i_kern_rd_en, i_rd_en}
  ));

  // The head of the queue, or a read with no write ahead, finds a free cycle
  // of its bank within three
  localparam int BANK_WAIT_MAX = 2;
  int head_wait_r;
  int read_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_wait_r <= 0;
      read_wait_r <= 0;
    end else begin
      head_wait_r <= (queue_count_r != '0 && !read_next && !queue_pop) ? head_wait_r + 1 : 0;
      read_wait_r <= (read_next && !read_issue) ? read_wait_r + 1 : 0;
    end
  end

  a_write_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_wait_r <= BANK_WAIT_MAX);
  a_read_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_wait_r <= BANK_WAIT_MAX);

  // A repeat cycle serves the high half of the row its bank read a cycle
  // earlier, and no write lands on that row
  for (genvar j = 0; j < LANES; j++) begin : g_repeat_check
    a_repeat_row :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) bank_repeat[j] |-> $past(
        bank_sweep[j]
    ) && !$past(
        sweep_half[j]
    ) && sweep_half[j] && g_bank[j].sweep_row_r == $past(
        g_bank[j].sweep_row_r
    ));
    a_repeat_row_unwritten :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (bank_repeat[j] && bank_write[j]) |-> g_bank[j].row_r != g_bank[j].sweep_row_r);
  end

  // Writes during a sweep against the kernel it reads. A sweep reads the
  // groups from its slot offset on, one a cycle, so its kernel spans as many
  // groups as the sweep has cycles.
  logic               sweep_seen_r;
  logic [GROUP_W-1:0] sweep_offset_r;
  logic [GROUP_W-1:0] sweep_cycles_r;
  logic [  GROUP_W:0] write_distance_r;
  logic [  GROUP_W:0] closest_write;
  logic [GROUP_W-1:0] write_distance;

  assign write_distance = {head_addr.row, head_addr.half} - slot_offset;

  always_comb begin
    closest_write = sweep_seen_r ? write_distance_r : '1;
    if (queue_pop && {1'b0, write_distance} < closest_write) begin
      closest_write = {1'b0, write_distance};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sweep_seen_r     <= 1'b0;
      sweep_offset_r   <= '0;
      sweep_cycles_r   <= '0;
      write_distance_r <= '1;
    end else begin
      sweep_seen_r <= i_rd_en;
      if (i_rd_en) begin
        sweep_offset_r   <= slot_offset;
        sweep_cycles_r   <= sweep_seen_r ? sweep_cycles_r + 1'b1 : GROUP_W'(1);
        write_distance_r <= closest_write;
      end
    end
  end

  a_sweep_offset_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rd_en && sweep_seen_r) |-> slot_offset == sweep_offset_r);
  a_write_outside_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sweep_seen_r && !i_rd_en) |-> write_distance_r >= {1'b0, sweep_cycles_r});
`endif

endmodule
