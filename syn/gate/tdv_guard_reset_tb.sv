// =============================================================================
// tdv_guard_reset_tb.sv : guard netlist leaves reset from unknown state
// =============================================================================
module tdv_guard_reset_tb;
  import tdv_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int RUN_CYCLES = 2000;

  logic                   clk;
  logic                   rst_n;
  buf_state_e             buf_state   [NUM_BUFFERS];
  sym_desc_t              buf_desc    [NUM_BUFFERS];
  logic [     TIME_W-1:0] timestamp;
  logic                   drain_start;
  logic                   drain_done;
  logic                   drain_rd_en;
  logic [WORD_ADDR_W-1:0] drain_rd_addr;
  logic [     TIME_W-1:0] tr_deadline;
  logic                   tr_deadline_valid;
  csample_t               sample;
  logic                   valid;
  logic                   marker;
  logic                   evt_underflow;
  logic                   evt_size_change;
  logic                   evt_symbol_out;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Idle buffers
  // ---------------------------------------------------------------------------
  for (genvar index = 0; index < NUM_BUFFERS; index++) begin : g_buffer
    assign buf_state[index] = BUF_FREE;
    assign buf_desc[index]  = '0;
  end

  tdv_guard u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_enable           (1'b1),
      .o_timestamp        (timestamp),
      .i_buf_state        (buf_state),
      .i_buf_desc         (buf_desc),
      .i_drain_ptr        (BUF_IDX_W'(0)),
      .i_reduce_ptr       (BUF_IDX_W'(0)),
      .o_drain_start      (drain_start),
      .o_drain_done       (drain_done),
      .o_drain_rd_en      (drain_rd_en),
      .o_drain_rd_addr    (drain_rd_addr),
      .i_drain_rd_data    (WORD_W'(0)),
      .o_tr_deadline      (tr_deadline),
      .o_tr_deadline_valid(tr_deadline_valid),
      .o_sample           (sample),
      .o_valid            (valid),
      .o_marker           (marker),
      .o_evt_underflow    (evt_underflow),
      .o_evt_size_change  (evt_size_change),
      .o_evt_symbol_out   (evt_symbol_out)
  );

  // ---------------------------------------------------------------------------
  // Reset, then idle running
  // ---------------------------------------------------------------------------
  initial begin
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (RUN_CYCLES) @(posedge clk);
    #1;
    if (u_dut.unknown_cycles != 0 || ^timestamp === 1'bx) begin
      $display("FAIL: %0d cycles with an unknown control output, timestamp %h",
               u_dut.unknown_cycles, timestamp);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
