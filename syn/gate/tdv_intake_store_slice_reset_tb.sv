// =============================================================================
// tdv_intake_store_slice_reset_tb.sv : store slice netlist from unknown state
// =============================================================================
module tdv_intake_store_slice_reset_tb;
  import tdv_pkg::*;

  localparam int SLICE_W = MACRO_W;
  localparam int BANK_SEL_W = $clog2(ROW_BANKS);
  localparam int RESET_CYCLES = 4;
  localparam int IDLE_CYCLES = 200;
  localparam int ROWS = 3;
  localparam int RETURN_CYCLES = STORE_RD_LATENCY - 1;
  localparam logic [ROW_ADDR_W-1:0] FIRST_ROW = ROW_ADDR_W'(11);
  localparam logic [ROW_ADDR_W-1:0] ROW_STRIDE = ROW_ADDR_W'(331);

  logic                   clk;
  logic                   rst_n;
  logic [NUM_BUFFERS-1:0] fill_role;
  logic [NUM_BUFFERS-1:0] tr_role;
  logic [NUM_BUFFERS-1:0] drain_role;
  logic                   wr_en;
  logic [  BUF_IDX_W-1:0] wr_buf;
  logic [ ROW_ADDR_W-1:0] wr_row;
  logic [  ROW_BANKS-1:0] wr_banks;
  logic [    SLICE_W-1:0] wr_data;
  logic                   drain_rd_en;
  logic [WORD_ADDR_W-1:0] drain_rd_addr;
  logic [    SLICE_W-1:0] drain_rd_data;
  logic                   tr_rd_en;
  logic [PAIR_ADDR_W-1:0] tr_rd_pair;
  logic [  2*SLICE_W-1:0] tr_rd_data;
  logic                   tr_wr_en;
  logic [PAIR_ADDR_W-1:0] tr_wr_pair;
  logic [  2*SLICE_W-1:0] tr_wr_data;
  int                     errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tdv_intake_store_slice u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_fill_role_nxt (fill_role),
      .i_tr_role_nxt   (tr_role),
      .i_drain_role_nxt(drain_role),
      .i_wr_en         (wr_en),
      .i_wr_buf        (wr_buf),
      .i_wr_row        (wr_row),
      .i_wr_banks      (wr_banks),
      .i_wr_data       (wr_data),
      .i_drain_rd_en   (drain_rd_en),
      .i_drain_rd_addr (drain_rd_addr),
      .o_drain_rd_data (drain_rd_data),
      .i_tr_rd_en      (tr_rd_en),
      .i_tr_rd_pair    (tr_rd_pair),
      .o_tr_rd_data    (tr_rd_data),
      .i_tr_wr_en      (tr_wr_en),
      .i_tr_wr_pair    (tr_wr_pair),
      .i_tr_wr_data    (tr_wr_data)
  );

  // ---------------------------------------------------------------------------
  // Test values
  // ---------------------------------------------------------------------------
  function automatic logic [ROW_ADDR_W-1:0] row_index(input int row);
    return FIRST_ROW + ROW_ADDR_W'(row) * ROW_STRIDE;
  endfunction

  function automatic logic [SLICE_W-1:0] word_value(input int buffer, input int row,
                                                    input int bank);
    logic [SLICE_W/2-1:0] high_word;
    logic [SLICE_W/2-1:0] low_word;
    high_word = buffer * 7919 + row * 131 + bank;
    low_word  = 32'hA5C3_0000 ^ (bank * 977 + row);
    return {high_word, low_word};
  endfunction

  function automatic logic [SLICE_W-1:0] tr_value(input int row, input int bank);
    return ~word_value(1, row, bank);
  endfunction

  task automatic check(input string what, input logic [2*SLICE_W-1:0] got,
                       input logic [2*SLICE_W-1:0] want);
    if (got !== want) begin
      errors++;
      $display("FAIL: %s read %h, expected %h", what, got, want);
    end
  endtask

  task automatic idle_inputs();
    wr_en       = 1'b0;
    drain_rd_en = 1'b0;
    tr_rd_en    = 1'b0;
    tr_wr_en    = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reset from unknown state, then idle
  // ---------------------------------------------------------------------------
  initial begin
    errors        = 0;
    rst_n         = 1'b0;
    fill_role     = '0;
    tr_role       = '0;
    drain_role    = '0;
    wr_buf        = '0;
    wr_row        = '0;
    wr_banks      = '0;
    wr_data       = '0;
    drain_rd_addr = '0;
    tr_rd_pair    = '0;
    tr_wr_pair    = '0;
    tr_wr_data    = '0;
    idle_inputs();
    repeat (RESET_CYCLES) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (IDLE_CYCLES) @(posedge clk);

    // -------------------------------------------------------------------------
    // Fill writes to every bank of every buffer
    // -------------------------------------------------------------------------
    // The slice registers the roles, so they are given one cycle ahead
    #1 fill_role = '1;
    @(posedge clk);
    #1;
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer++) begin
      for (int row = 0; row < ROWS; row++) begin
        for (int bank = 0; bank < ROW_BANKS; bank++) begin
          wr_en    = 1'b1;
          wr_buf   = BUF_IDX_W'(buffer);
          wr_row   = row_index(row);
          wr_banks = ROW_BANKS'(1) << bank;
          wr_data  = word_value(buffer, row, bank);
          @(posedge clk);
          #1;
        end
      end
    end
    idle_inputs();
    repeat (2) @(posedge clk);

    // -------------------------------------------------------------------------
    // Drain reads of buffers 0 and 2, TR reads and writes of buffer 1
    // -------------------------------------------------------------------------
    #1;
    fill_role = '0;
    tr_role   = NUM_BUFFERS'(1) << 1;
    for (int buffer = 0; buffer < NUM_BUFFERS; buffer += 2) begin
      drain_role = NUM_BUFFERS'(1) << buffer;
      @(posedge clk);
      #1;
      for (int row = 0; row < ROWS; row++) begin
        for (int bank = 0; bank < ROW_BANKS; bank++) begin
          drain_rd_en   = 1'b1;
          drain_rd_addr = {row_index(row), BANK_SEL_W'(bank)};
          @(posedge clk);
          #1 drain_rd_en = 1'b0;
          repeat (RETURN_CYCLES) @(posedge clk);
          #1;
          check($sformatf("drain, buffer %0d row %0d bank %0d", buffer, row, bank),
                (2 * SLICE_W)'(drain_rd_data), (2 * SLICE_W)'(word_value(buffer, row, bank)));
        end
      end
    end

    for (int row = 0; row < ROWS; row++) begin
      for (int parity = 0; parity < 2; parity++) begin
        tr_rd_en   = 1'b1;
        tr_rd_pair = {row_index(row), 1'(parity)};
        @(posedge clk);
        #1 tr_rd_en = 1'b0;
        repeat (RETURN_CYCLES) @(posedge clk);
        #1;
        check($sformatf("TR, row %0d pair %0d", row, parity), tr_rd_data, {
              word_value(1, row, 2 * parity + 1), word_value(1, row, 2 * parity)});

        tr_wr_en   = 1'b1;
        tr_wr_pair = {row_index(row), 1'(parity)};
        tr_wr_data = {tr_value(row, 2 * parity + 1), tr_value(row, 2 * parity)};
        @(posedge clk);
        #1 tr_wr_en = 1'b0;
      end
    end

    for (int row = 0; row < ROWS; row++) begin
      for (int parity = 0; parity < 2; parity++) begin
        tr_rd_en   = 1'b1;
        tr_rd_pair = {row_index(row), 1'(parity)};
        @(posedge clk);
        #1 tr_rd_en = 1'b0;
        repeat (RETURN_CYCLES) @(posedge clk);
        #1;
        check($sformatf("TR after write, row %0d pair %0d", row, parity), tr_rd_data, {
              tr_value(row, 2 * parity + 1), tr_value(row, 2 * parity)});
      end
    end

    repeat (IDLE_CYCLES) @(posedge clk);
    if (errors != 0) begin
      $display("FAIL: %0d read errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
