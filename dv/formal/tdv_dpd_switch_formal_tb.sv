// =============================================================================
// tdv_dpd_switch_formal_tb.sv : random driver for the bank switch assertions
// =============================================================================
module tdv_dpd_switch_formal_tb;

  import tdv_pkg::*;

  localparam int CYCLES = 200000;
  localparam int TIMEOUT_W = 4;

  logic                         clk;
  logic                         rst_n;
  logic                         enable;
  logic                         marker;
  dpd_mode_e                    mode;
  logic                         switch_req;
  logic      [   TIMEOUT_W-1:0] switch_timeout;
  logic                         wr_en;
  logic                         wr_bank;
  logic      [BANK_INDEX_W-1:0] wr_index;
  logic      [            31:0] wr_data;

  tdv_dpd_switch_formal #(
      .TIMEOUT_W (TIMEOUT_W),
      .PIPE_DEPTH(4)
  ) u_formal (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_enable        (enable),
      .i_marker        (marker),
      .i_mode          (mode),
      .i_switch_req    (switch_req),
      .i_switch_timeout(switch_timeout),
      .i_wr_en         (wr_en),
      .i_wr_bank       (wr_bank),
      .i_wr_index      (wr_index),
      .i_wr_data       (wr_data),
      .i_watch_index   ('0)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  // The timeout changes only inside a reset, and writes go only to a bank
  // that is unlocked in the cycle of the write.
  initial begin
    rst_n          = 1'b0;
    enable         = 1'b0;
    marker         = 1'b0;
    mode           = DPD_BYPASS;
    switch_req     = 1'b0;
    switch_timeout = 4'd6;
    wr_en          = 1'b0;
    wr_bank        = 1'b0;
    wr_index       = '0;
    wr_data        = '0;
    void'($urandom(23));
    repeat (3) @(negedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      rst_n = ($urandom_range(1999) != 0);
      if (!rst_n) begin
        switch_timeout = TIMEOUT_W'($urandom);
      end
      enable     = 1'($urandom_range(3) != 0);
      marker     = 1'($urandom_range(9) == 0);
      mode       = dpd_mode_e'($urandom_range(3));
      switch_req = 1'($urandom_range(15) == 0);
      wr_bank    = 1'($urandom_range(1));
      wr_en      = !u_formal.bank_locked[wr_bank] && ($urandom_range(1) == 0);
      wr_index   = BANK_INDEX_W'($urandom_range(BANK_SCALE_IDX));
      wr_data    = $urandom;
      @(negedge clk);
    end

    $display("PASS");
    $finish;
  end

endmodule
