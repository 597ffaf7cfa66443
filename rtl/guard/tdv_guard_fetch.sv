// =============================================================================
// tdv_guard_fetch.sv : drain buffer prefetch and word queue
// =============================================================================
module tdv_guard_fetch
  import tdv_pkg::*;
#(
    parameter int LANE_W = $clog2(SAMPLES_PER_WORD)
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_start,
    input  logic     [  SAMPLE_IDX_W:0] i_fft_len,
    input  logic     [SAMPLE_IDX_W-1:0] i_guard_len,
    output logic                        o_idle,
    output logic                        o_drain_done,
    output logic                        o_rd_en,
    output logic     [ WORD_ADDR_W-1:0] o_rd_addr,
    input  logic     [      WORD_W-1:0] i_rd_data,
    input  logic                        i_pop,
    input  logic     [      LANE_W-1:0] i_lane,
    output logic                        o_head_valid,
    output csample_t                    o_head_sample
);

  localparam int QUEUE_DEPTH = 2;
  localparam int QUEUE_PTR_W = 1;
  localparam int COUNT_W = 2;
  localparam logic [COUNT_W-1:0] QUEUE_FULL = COUNT_W'(QUEUE_DEPTH);
  localparam int WORD_SHIFT = $clog2(SAMPLES_PER_WORD);

  // ---------------------------------------------------------------------------
  // Word sequence of the symbol
  // ---------------------------------------------------------------------------
  logic [SAMPLE_IDX_W-1:0] prefix_first;
  logic [ WORD_ADDR_W-1:0] start_word;
  logic [ WORD_ADDR_W-1:0] end_word;

  assign prefix_first = SAMPLE_IDX_W'(i_fft_len - (SAMPLE_IDX_W + 1)'(i_guard_len));
  assign start_word   = WORD_ADDR_W'(prefix_first >> WORD_SHIFT);
  assign end_word     = WORD_ADDR_W'((i_fft_len >> WORD_SHIFT) - 1'b1);

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  logic                        busy_r;
  logic                        busy_nxt;
  logic                        issued_r;
  logic                        issued_nxt;
  logic                        prefix_r;
  logic                        prefix_nxt;
  logic [     WORD_ADDR_W-1:0] addr_r;
  logic [     WORD_ADDR_W-1:0] addr_nxt;
  logic [     WORD_ADDR_W-1:0] end_word_r;
  logic [     WORD_ADDR_W-1:0] end_word_nxt;
  logic [STORE_RD_LATENCY-1:0] pend_r;
  logic [STORE_RD_LATENCY-1:0] pend_last_r;
  logic [         COUNT_W-1:0] count_r;
  logic [         COUNT_W-1:0] count_nxt;
  logic [         COUNT_W-1:0] in_flight;
  logic                        credit;
  logic                        rd_en;
  logic                        rd_final;
  logic                        capture;

  always_comb begin
    in_flight = '0;
    for (int stage = 0; stage < STORE_RD_LATENCY; stage++) begin
      in_flight = in_flight + COUNT_W'(pend_r[stage]);
    end
  end

  assign credit   = (count_r + in_flight) < QUEUE_FULL;
  assign rd_en    = busy_r && !issued_r && credit;
  assign rd_final = !prefix_r && (addr_r == end_word_r);
  assign capture  = pend_r[STORE_RD_LATENCY-1];

  always_comb begin
    busy_nxt     = busy_r;
    issued_nxt   = issued_r;
    prefix_nxt   = prefix_r;
    addr_nxt     = addr_r;
    end_word_nxt = end_word_r;

    if (i_start) begin
      busy_nxt     = 1'b1;
      issued_nxt   = 1'b0;
      prefix_nxt   = 1'b1;
      addr_nxt     = start_word;
      end_word_nxt = end_word;
    end else if (rd_en) begin
      if (rd_final) begin
        issued_nxt = 1'b1;
      end else if (addr_r == end_word_r) begin
        prefix_nxt = 1'b0;
        addr_nxt   = '0;
      end else begin
        addr_nxt = addr_r + 1'b1;
      end
    end

    if (o_drain_done) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      issued_r    <= 1'b0;
      prefix_r    <= 1'b0;
      addr_r      <= '0;
      end_word_r  <= '0;
      pend_r      <= '0;
      pend_last_r <= '0;
    end else begin
      busy_r      <= busy_nxt;
      issued_r    <= issued_nxt;
      prefix_r    <= prefix_nxt;
      addr_r      <= addr_nxt;
      end_word_r  <= end_word_nxt;
      pend_r      <= {pend_r[STORE_RD_LATENCY-2:0], rd_en};
      pend_last_r <= {pend_last_r[STORE_RD_LATENCY-2:0], rd_en && rd_final};
    end
  end

  assign o_rd_en      = rd_en;
  assign o_rd_addr    = addr_r;
  assign o_drain_done = capture && pend_last_r[STORE_RD_LATENCY-1];
  assign o_idle       = !busy_r;

  // ---------------------------------------------------------------------------
  // Word queue
  // ---------------------------------------------------------------------------
  sample_word_t                   queue_r   [QUEUE_DEPTH];
  logic         [QUEUE_PTR_W-1:0] wr_ptr_r;
  logic         [QUEUE_PTR_W-1:0] rd_ptr_r;
  sample_word_t                   head_word;

  assign count_nxt = count_r + COUNT_W'(capture) - COUNT_W'(i_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (capture) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (i_pop) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture) begin
      queue_r[wr_ptr_r] <= sample_word_t'(i_rd_data);
    end
  end

  assign head_word     = queue_r[rd_ptr_r];
  assign o_head_sample = head_word[i_lane];
  assign o_head_valid  = count_r != '0;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r);
  a_start_queue_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> count_r == '0);
  a_no_read_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_done |=> !busy_r && !o_rd_en);
  a_read_only_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> busy_r && !i_start);
  a_read_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> o_rd_addr <= end_word_r);
  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture |-> (count_r < QUEUE_FULL) || i_pop);
  a_queue_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0);
  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r + in_flight) <= QUEUE_FULL);
  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_drain_done |-> busy_r && issued_r);
`endif

endmodule
