// =============================================================================
// tdv_intake_buffers_formal_tb.sv : random driver for the rotation assertions
// =============================================================================
module tdv_intake_buffers_formal_tb;

  import tdv_pkg::*;

  localparam int CYCLES = 200000;
  localparam logic [BUF_IDX_W-1:0] LAST_BUF = BUF_IDX_W'(NUM_BUFFERS - 1);

  logic                      clk;
  logic                      rst_n;
  logic                      start;
  sym_desc_t                 start_desc;
  logic                      close;
  logic                      zero_fill;
  logic                      zero_end;
  logic                      leave;
  logic                      tr_present;
  logic                      tr_take;
  logic                      tr_done;
  logic                      drain_start;
  logic                      drain_done;
  logic      [BUF_IDX_W-1:0] near_ptr;

  tdv_intake_buffers_formal u_formal (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_start_desc (start_desc),
      .i_close      (close),
      .i_close_early(1'b0),
      .i_close_late (1'b0),
      .i_zero_fill  (zero_fill),
      .i_zero_end   (zero_end),
      .i_leave      (leave),
      .i_peak_power ('0),
      .i_peak_index ('0),
      .i_timestamp  ('0),
      .i_tr_present (tr_present),
      .i_tr_take    (tr_take),
      .i_tr_done    (tr_done),
      .i_drain_start(drain_start),
      .i_drain_done (drain_done)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // Inputs change on the falling edge from the harness state, so every
  // environment rule of the proof holds at the next rising edge.
  initial begin
    rst_n       = 1'b0;
    start       = 1'b0;
    start_desc  = '0;
    close       = 1'b0;
    zero_fill   = 1'b0;
    zero_end    = 1'b0;
    leave       = 1'b0;
    tr_present  = 1'b0;
    tr_take     = 1'b0;
    tr_done     = 1'b0;
    drain_start = 1'b0;
    drain_done  = 1'b0;
    void'($urandom(11));
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom_range(999) != 0);
      near_ptr = (u_formal.fill_ptr == LAST_BUF) ? '0 : u_formal.fill_ptr + 1'b1;

      start = (u_formal.front_r == 2'd0) && (u_formal.buf_state[u_formal.in_ptr_r] == BUF_FREE)
          && ((u_formal.in_ptr_r == u_formal.fill_ptr) || (u_formal.in_ptr_r == near_ptr))
          && u_formal.run_r && ($urandom_range(3) == 0);
      start_desc = '0;
      start_desc.slot = SLOT_IDX_W'($urandom_range(NUM_SLOTS - 1));
      start_desc.tr_en = 1'($urandom_range(1));
      start_desc.kernel_valid = 1'($urandom_range(3) != 0);

      close = ((u_formal.front_r == 2'd1) || start) && ($urandom_range(3) == 0);
      zero_fill = 1'($urandom_range(1));
      zero_end = (u_formal.front_r == 2'd2) && ($urandom_range(3) == 0);
      leave = u_formal.peak_wait_r[u_formal.fill_ptr] && ($urandom_range(2) == 0);
      tr_present = 1'($urandom_range(7) != 0);
      tr_take = (u_formal.buf_state[u_formal.reduce_ptr] == BUF_WAIT_TR)
          && u_formal.buf_desc[u_formal.reduce_ptr].tr_en
          && u_formal.buf_desc[u_formal.reduce_ptr].kernel_valid && tr_present
          && ($urandom_range(2) == 0);
      tr_done = (u_formal.buf_state[u_formal.reduce_ptr] == BUF_TR) && ($urandom_range(5) == 0);
      drain_start = (u_formal.buf_state[u_formal.drain_ptr] == BUF_WAIT_OUT) &&
          ($urandom_range(4) == 0);
      drain_done = (u_formal.buf_state[u_formal.drain_ptr] == BUF_DRAIN) &&
          ($urandom_range(6) == 0);
      @(negedge clk);
    end

    $display("PASS");
    $finish;
  end

endmodule
