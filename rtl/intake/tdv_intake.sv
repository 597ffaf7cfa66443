// =============================================================================
// tdv_intake.sv : symbol intake from the modulator stream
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

  localparam int LANE_W = $clog2(SAMPLES_PER_WORD);
  localparam int BANK_SEL_W = $clog2(ROW_BANKS);
  localparam int ROW_LSB = LANE_W + BANK_SEL_W;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(SAMPLES_PER_WORD - 1);
  localparam logic [BUF_IDX_W-1:0] LAST_BUF = BUF_IDX_W'(NUM_BUFFERS - 1);

  function automatic logic [BUF_IDX_W-1:0] next_buf(input logic [BUF_IDX_W-1:0] ptr);
    return (ptr == LAST_BUF) ? '0 : ptr + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Reset register
  // ---------------------------------------------------------------------------
  // The control logic, the buffer manager, the peak tracker and every store
  // slice take the port reset through one register each, so they enter and
  // leave reset on the same edges, and the port reset reaches only these.
  (* keep *) logic ctrl_rst_n_r;

  always_ff @(posedge i_clk) begin
    ctrl_rst_n_r <= i_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------
  // Every beat is taken into these registers and handled one cycle later,
  // with the configuration of the cycle in which it was accepted.
  logic                            tready_r;
  logic                            port_fire;
  logic                            beat_valid_r;
  logic        [    CSAMPLE_W-1:0] beat_data_r;
  logic                            beat_last_r;
  logic        [   IN_TUSER_W-1:0] beat_user_r;
  intake_cfg_t                     cfg_r;
  logic        [    NUM_SLOTS-1:0] slot_valid_r;
  logic        [KERNEL_BASE_W-1:0] slot_base_r  [NUM_SLOTS];

  assign port_fire = i_in_tvalid && o_in_tready;

  always_ff @(posedge i_clk) begin
    if (!ctrl_rst_n_r) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= port_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ctrl_rst_n_r) begin
      cfg_r        <= '0;
      slot_valid_r <= '0;
    end else begin
      cfg_r        <= i_cfg;
      slot_valid_r <= i_slot_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_data_r <= i_in_tdata;
    beat_last_r <= i_in_tlast;
    beat_user_r <= i_in_tuser;
    slot_base_r <= i_slot_base;
  end

  // ---------------------------------------------------------------------------
  // First beat decode
  // ---------------------------------------------------------------------------
  in_tuser_t                    sideband;
  logic      [ SIZE_CODE_W-1:0] first_size;
  logic      [GUARD_CODE_W-1:0] first_guard;
  logic                         first_ok;
  logic      [  SLOT_IDX_W-1:0] first_slot;
  logic      [SAMPLE_IDX_W-1:0] first_last_index;
  sym_desc_t                    first_desc;

  assign sideband         = in_tuser_t'(beat_user_r);
  assign first_size       = cfg_r.sb_override ? cfg_r.size : sideband.size;
  assign first_guard      = cfg_r.sb_override ? cfg_r.guard : sideband.guard;
  assign first_ok         = code_valid(first_size, first_guard);
  assign first_slot       = first_ok ? slot_index(sideband.sym_type, first_size) : '0;
  assign first_last_index = SAMPLE_IDX_W'(fft_points(first_size) - 1'b1);

  always_comb begin
    first_desc              = '0;
    first_desc.size         = first_size;
    first_desc.guard        = first_guard;
    first_desc.sym_type     = sideband.sym_type;
    first_desc.tr_en        = sideband.tr_en && cfg_r.tr_en;
    first_desc.kernel_valid = slot_valid_r[first_slot];
    first_desc.slot         = first_slot;
    first_desc.kernel_base  = slot_base_r[first_slot];
    first_desc.passes       = cfg_r.passes;
    first_desc.clip         = cfg_r.clip;
    first_desc.step_gain    = cfg_r.step_gain;
    first_desc.reserve      = cfg_r.reserve;
  end

  // ---------------------------------------------------------------------------
  // Front end
  // ---------------------------------------------------------------------------
  in_state_e                        in_state_r;
  in_state_e                        in_state_nxt;
  logic                             tready_nxt;
  logic      [       BUF_IDX_W-1:0] in_ptr_r;
  logic      [       BUF_IDX_W-1:0] in_ptr_nxt;
  logic      [    SAMPLE_IDX_W-1:0] count_r;
  logic      [    SAMPLE_IDX_W-1:0] count_nxt;
  logic      [    SAMPLE_IDX_W-1:0] last_index_r;
  logic      [    SAMPLE_IDX_W-1:0] last_index_nxt;
  csample_t  [SAMPLES_PER_WORD-1:0] pack_r;
  csample_t  [SAMPLES_PER_WORD-1:0] pack_nxt;
  logic      [     WORD_ADDR_W-1:0] zero_word_r;
  logic      [     WORD_ADDR_W-1:0] zero_word_nxt;

  logic                             wr_en_r;
  logic                             wr_en_nxt;
  logic                             wr_zero_r;
  logic                             wr_zero_nxt;
  logic      [       BUF_IDX_W-1:0] wr_buf_r;
  logic      [       BUF_IDX_W-1:0] wr_buf_nxt;
  logic      [      ROW_ADDR_W-1:0] wr_row_r;
  logic      [      ROW_ADDR_W-1:0] wr_row_nxt;
  logic      [       ROW_BANKS-1:0] wr_banks_r;
  logic      [       ROW_BANKS-1:0] wr_banks_nxt;

  logic                             fire;
  logic                             sample_fire;
  logic                             sample_first;
  logic      [    SAMPLE_IDX_W-1:0] sample_index;
  logic      [    SAMPLE_IDX_W-1:0] sample_last_index;
  logic      [          LANE_W-1:0] sample_lane;
  logic                             at_end;
  logic                             ends_symbol;
  logic                             early;
  logic                             late;
  logic                             needs_zero;

  logic                             start;
  logic                             close;
  logic                             peak_close;
  logic                             late_beat;
  logic                             bad_code;

  logic      [     NUM_BUFFERS-1:0] free_nxt;

  assign fire = beat_valid_r;
  assign sample_fire = fire && (((in_state_r == IN_IDLE) && first_ok) || (in_state_r == IN_DATA));
  assign sample_first = sample_fire && (in_state_r == IN_IDLE);
  assign sample_index = (in_state_r == IN_DATA) ? count_r : '0;
  assign sample_last_index = (in_state_r == IN_DATA) ? last_index_r : first_last_index;
  assign sample_lane = sample_index[LANE_W-1:0];
  assign at_end = sample_index == sample_last_index;
  assign ends_symbol = beat_last_r || at_end;
  assign early = beat_last_r && !at_end;
  assign late = at_end && !beat_last_r;
  assign needs_zero        = early &&
      (sample_index[SAMPLE_IDX_W-1:LANE_W] != sample_last_index[SAMPLE_IDX_W-1:LANE_W]);

  always_comb begin
    in_state_nxt   = in_state_r;
    in_ptr_nxt     = in_ptr_r;
    count_nxt      = count_r;
    last_index_nxt = last_index_r;
    pack_nxt       = pack_r;
    zero_word_nxt  = zero_word_r;
    wr_en_nxt      = 1'b0;
    wr_zero_nxt    = 1'b0;
    wr_buf_nxt     = wr_buf_r;
    wr_row_nxt     = wr_row_r;
    wr_banks_nxt   = wr_banks_r;
    start          = 1'b0;
    close          = 1'b0;
    peak_close     = 1'b0;
    late_beat      = 1'b0;
    bad_code       = 1'b0;

    // Sample into the packing register
    if (sample_fire) begin
      if (sample_lane == '0) begin
        pack_nxt = '0;
      end
      pack_nxt[sample_lane] = csample_t'(beat_data_r);

      if ((sample_lane == LAST_LANE) || ends_symbol) begin
        wr_en_nxt    = 1'b1;
        wr_buf_nxt   = in_ptr_r;
        wr_row_nxt   = sample_index[SAMPLE_IDX_W-1:ROW_LSB];
        wr_banks_nxt = ROW_BANKS'(1'b1) << sample_index[ROW_LSB-1:LANE_W];
      end

      if (in_state_r == IN_IDLE) begin
        start          = 1'b1;
        last_index_nxt = first_last_index;
      end

      if (ends_symbol) begin
        close      = 1'b1;
        peak_close = !needs_zero;
        if (needs_zero) begin
          in_state_nxt  = IN_ZERO;
          zero_word_nxt = sample_index[SAMPLE_IDX_W-1:LANE_W] + 1'b1;
        end else begin
          // The next symbol can start in the following buffer while this one
          // waits for its peak, so two buffers are in FILL for a few cycles.
          in_state_nxt = late ? IN_LATE : IN_IDLE;
          in_ptr_nxt   = next_buf(in_ptr_r);
        end
      end else begin
        in_state_nxt = IN_DATA;
        count_nxt    = sample_index + 1'b1;
      end
    end

    // Dropped beats and zero fill
    case (in_state_r)
      IN_IDLE: begin
        if (fire && !first_ok) begin
          bad_code     = 1'b1;
          in_state_nxt = beat_last_r ? IN_IDLE : IN_BAD;
        end
      end
      IN_ZERO: begin
        // Whole rows from here on, so all four row banks take a zero word at
        // once and a 32K symbol closed after one beat fills in 1024 cycles.
        wr_en_nxt    = 1'b1;
        wr_zero_nxt  = 1'b1;
        wr_buf_nxt   = in_ptr_r;
        wr_row_nxt   = zero_word_r[WORD_ADDR_W-1:BANK_SEL_W];
        wr_banks_nxt = ~((ROW_BANKS'(1'b1) << zero_word_r[BANK_SEL_W-1:0]) - 1'b1);
        if (zero_word_r[WORD_ADDR_W-1:BANK_SEL_W] == last_index_r[SAMPLE_IDX_W-1:ROW_LSB]) begin
          in_state_nxt = IN_IDLE;
          in_ptr_nxt   = next_buf(in_ptr_r);
          peak_close   = 1'b1;
        end else begin
          zero_word_nxt = {zero_word_r[WORD_ADDR_W-1:BANK_SEL_W] + 1'b1, BANK_SEL_W'(0)};
        end
      end
      IN_LATE: begin
        if (fire) begin
          late_beat = 1'b1;
          if (beat_last_r) begin
            in_state_nxt = IN_IDLE;
          end
        end
      end
      IN_BAD: begin
        if (fire && beat_last_r) begin
          in_state_nxt = IN_IDLE;
        end
      end
      IN_DATA: ;
      default: ;
    endcase
  end

  // Ready for the next cycle. A beat accepted on this edge is handled only on
  // the next, so ready drops for one cycle behind any beat that can end a
  // symbol or a dropped run, and otherwise stays high.
  logic next_may_end;

  assign next_may_end = i_in_tlast || ((in_state_nxt == IN_DATA) && (count_nxt == last_index_nxt));

  always_comb begin
    if (port_fire) begin
      tready_nxt = !next_may_end;
    end else begin
      case (in_state_nxt)
        IN_IDLE: tready_nxt = free_nxt[in_ptr_nxt];
        IN_ZERO: tready_nxt = 1'b0;
        IN_DATA, IN_LATE, IN_BAD: tready_nxt = 1'b1;
        default: tready_nxt = 1'b0;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!ctrl_rst_n_r) begin
      in_state_r   <= IN_IDLE;
      tready_r     <= 1'b0;
      in_ptr_r     <= '0;
      count_r      <= '0;
      last_index_r <= '0;
      zero_word_r  <= '0;
      wr_en_r      <= 1'b0;
      wr_zero_r    <= 1'b0;
      wr_buf_r     <= '0;
      wr_row_r     <= '0;
      wr_banks_r   <= '0;
    end else begin
      in_state_r   <= in_state_nxt;
      tready_r     <= tready_nxt;
      in_ptr_r     <= in_ptr_nxt;
      count_r      <= count_nxt;
      last_index_r <= last_index_nxt;
      zero_word_r  <= zero_word_nxt;
      wr_en_r      <= wr_en_nxt;
      wr_zero_r    <= wr_zero_nxt;
      wr_buf_r     <= wr_buf_nxt;
      wr_row_r     <= wr_row_nxt;
      wr_banks_r   <= wr_banks_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pack_r <= pack_nxt;
  end

  logic [WORD_W-1:0] wr_data;

  assign wr_data = wr_zero_r ? '0 : pack_r;

  assign o_in_tready = tready_r && ctrl_rst_n_r;

  // ---------------------------------------------------------------------------
  // Beat events
  // ---------------------------------------------------------------------------
  logic evt_late_beat_r;
  logic evt_bad_code_r;

  always_ff @(posedge i_clk) begin
    if (!ctrl_rst_n_r) begin
      evt_late_beat_r <= 1'b0;
      evt_bad_code_r  <= 1'b0;
    end else begin
      evt_late_beat_r <= late_beat;
      evt_bad_code_r  <= bad_code;
    end
  end

  assign o_evt_late_beat = evt_late_beat_r && ctrl_rst_n_r;
  assign o_evt_bad_code  = evt_bad_code_r && ctrl_rst_n_r;

  // ---------------------------------------------------------------------------
  // First peak
  // ---------------------------------------------------------------------------
  logic                    peak_done;
  logic [PEAK_POWER_W-1:0] peak_power;
  logic [SAMPLE_IDX_W-1:0] peak_index;

  tdv_intake_peak u_peak (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (sample_fire),
      .i_first (sample_first),
      .i_close (peak_close),
      .i_sample(csample_t'(beat_data_r)),
      .i_index (sample_index),
      .o_done  (peak_done),
      .o_power (peak_power),
      .o_index (peak_index)
  );

  // ---------------------------------------------------------------------------
  // Buffer states and descriptors
  // ---------------------------------------------------------------------------
  buf_state_e                   buf_state          [NUM_BUFFERS];
  logic       [  NUM_SLOTS-1:0] stored_slot_busy;
  logic       [  BUF_IDX_W-1:0] fill_ptr;
  logic       [  BUF_IDX_W-1:0] reduce_ptr;
  logic       [  BUF_IDX_W-1:0] drain_ptr;
  logic       [  NUM_SLOTS-1:0] slot_busy;
  logic                         evt_early_last;
  logic                         evt_late_last;
  logic                         evt_symbol_in;
  logic                         evt_kernel_invalid;
  logic       [NUM_BUFFERS-1:0] fill_role_nxt;
  logic       [NUM_BUFFERS-1:0] tr_role_nxt;
  logic       [NUM_BUFFERS-1:0] drain_role_nxt;

  tdv_intake_buffers u_buffers (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (start),
      .i_start_buf         (in_ptr_r),
      .i_start_desc        (first_desc),
      .i_close             (close),
      .i_close_buf         (in_ptr_r),
      .i_close_early       (early),
      .i_close_late        (late),
      .i_leave             (peak_done),
      .i_peak_power        (peak_power),
      .i_peak_index        (peak_index),
      .i_timestamp         (i_timestamp),
      .o_free_nxt          (free_nxt),
      .i_tr_present        (1'b1),
      .i_tr_take           (i_tr_take),
      .i_tr_done           (i_tr_done),
      .i_drain_start       (i_drain_start),
      .i_drain_done        (i_drain_done),
      .o_buf_state         (buf_state),
      .o_buf_desc          (o_buf_desc),
      .o_fill_ptr          (fill_ptr),
      .o_reduce_ptr        (reduce_ptr),
      .o_drain_ptr         (drain_ptr),
      .o_slot_busy         (stored_slot_busy),
      .o_fill_role_nxt     (fill_role_nxt),
      .o_tr_role_nxt       (tr_role_nxt),
      .o_drain_role_nxt    (drain_role_nxt),
      .o_evt_early_last    (evt_early_last),
      .o_evt_late_last     (evt_late_last),
      .o_evt_symbol_in     (evt_symbol_in),
      .o_evt_kernel_invalid(evt_kernel_invalid)
  );

  // A first beat in the input registers holds its slot from the cycle after
  // the edge that accepted it, as the count does from the edge that starts it.
  always_comb begin
    slot_busy = stored_slot_busy;
    if (start) begin
      slot_busy[first_slot] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs held in reset
  // ---------------------------------------------------------------------------
  // In the cycle after the edge that samples i_rst_n low, the state registers
  // still hold the state from before the reset. The other units leave reset
  // one cycle ahead of the intake, and after a single-cycle reset they would
  // otherwise act on it. The descriptors need no mask, because they are read
  // only for a buffer that has left FREE.
  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_out_state
    assign o_buf_state[b] = ctrl_rst_n_r ? buf_state[b] : BUF_FREE;
  end

  assign o_fill_ptr           = fill_ptr & {BUF_IDX_W{ctrl_rst_n_r}};
  assign o_reduce_ptr         = reduce_ptr & {BUF_IDX_W{ctrl_rst_n_r}};
  assign o_drain_ptr          = drain_ptr & {BUF_IDX_W{ctrl_rst_n_r}};
  assign o_slot_busy          = slot_busy & {NUM_SLOTS{ctrl_rst_n_r}};
  assign o_evt_early_last     = evt_early_last && ctrl_rst_n_r;
  assign o_evt_late_last      = evt_late_last && ctrl_rst_n_r;
  assign o_evt_symbol_in      = evt_symbol_in && ctrl_rst_n_r;
  assign o_evt_kernel_invalid = evt_kernel_invalid && ctrl_rst_n_r;

  // ---------------------------------------------------------------------------
  // Symbol store
  // ---------------------------------------------------------------------------
  tdv_intake_store u_store (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_fill_role_nxt (fill_role_nxt),
      .i_tr_role_nxt   (tr_role_nxt),
      .i_drain_role_nxt(drain_role_nxt),
      .i_wr_en         (wr_en_r),
      .i_wr_buf        (wr_buf_r),
      .i_wr_row        (wr_row_r),
      .i_wr_banks      (wr_banks_r),
      .i_wr_data       (wr_data),
      .i_drain_rd_en   (i_drain_rd_en),
      .i_drain_rd_addr (i_drain_rd_addr),
      .o_drain_rd_data (o_drain_rd_data),
      .i_tr_rd_en      (i_tr_rd_en),
      .i_tr_rd_pair    (i_tr_rd_pair),
      .o_tr_rd_data    (o_tr_rd_data),
      .i_tr_wr_en      (i_tr_wr_en),
      .i_tr_wr_pair    (i_tr_wr_pair),
      .i_tr_wr_data    (i_tr_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_reset_not_ready :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_in_tready);
  a_input_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_in_tvalid && !o_in_tready) |=> i_in_tvalid && $stable(
      i_in_tdata
  ) && $stable(
      i_in_tlast
  ) && $stable(
      i_in_tuser
  ));
  a_no_x_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_in_tvalid));
  a_no_x_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_tvalid |-> !$isunknown(
      {i_in_tlast, i_in_tuser}
  ));
  a_zero_not_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r) (in_state_r == IN_ZERO) |-> !tready_r);
  a_ready_needs_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r)
      (tready_r && (in_state_r == IN_IDLE)) |-> (buf_state[in_ptr_r] == BUF_FREE));
  a_in_ptr_near_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r)
      (in_ptr_r == fill_ptr) || (in_ptr_r == next_buf(
      fill_ptr
  )));
  a_in_buffer_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r)
      ((in_state_r == IN_DATA) || (in_state_r == IN_ZERO)) |-> buf_state[in_ptr_r] == BUF_FILL);
  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r)
      (in_state_r == IN_DATA) |-> (count_r <= last_index_r) && (count_r != '0));
  a_zero_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r)
      (in_state_r == IN_ZERO) |-> (zero_word_r <= last_index_r[SAMPLE_IDX_W-1:LANE_W]));
  a_no_beat_into_zero_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r) port_fire |-> in_state_nxt != IN_ZERO);
  a_beat_after_close_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r) (fire && ends_symbol) |-> !tready_r);
  a_peak_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r)
      peak_done |-> buf_state[fill_ptr] == BUF_FILL);
  a_fill_in_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !ctrl_rst_n_r)
      wr_en_r |-> buf_state[wr_buf_r] == BUF_FILL);
  a_reset_outputs_free :
  assert property (@(posedge i_clk) !i_rst_n |=> (o_buf_state[0] == BUF_FREE)
      && (o_buf_state[1] == BUF_FREE) && (o_buf_state[2] == BUF_FREE) && (o_slot_busy == '0));
`endif

endmodule
