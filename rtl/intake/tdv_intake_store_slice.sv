// =============================================================================
// tdv_intake_store_slice.sv : one 64-bit slice of the symbol buffers
// =============================================================================
module tdv_intake_store_slice
  import tdv_pkg::*;
#(
    localparam int SLICE_W = MACRO_W
) (
    input logic i_clk,
    input logic i_rst_n,

    // Roles of the next cycle
    input logic [NUM_BUFFERS-1:0] i_fill_role_nxt,
    input logic [NUM_BUFFERS-1:0] i_tr_role_nxt,
    input logic [NUM_BUFFERS-1:0] i_drain_role_nxt,

    // Fill write port
    input logic                  i_wr_en,
    input logic [ BUF_IDX_W-1:0] i_wr_buf,
    input logic [ROW_ADDR_W-1:0] i_wr_row,
    input logic [ ROW_BANKS-1:0] i_wr_banks,
    input logic [   SLICE_W-1:0] i_wr_data,

    // Drain port
    input  logic                   i_drain_rd_en,
    input  logic [WORD_ADDR_W-1:0] i_drain_rd_addr,
    output logic [    SLICE_W-1:0] o_drain_rd_data,

    // TR port
    input  logic                   i_tr_rd_en,
    input  logic [PAIR_ADDR_W-1:0] i_tr_rd_pair,
    output logic [  2*SLICE_W-1:0] o_tr_rd_data,
    input  logic                   i_tr_wr_en,
    input  logic [PAIR_ADDR_W-1:0] i_tr_wr_pair,
    input  logic [  2*SLICE_W-1:0] i_tr_wr_data
);

  localparam int BANK_SEL_W = $clog2(ROW_BANKS);
  localparam int NUM_ROW_BANKS = NUM_BUFFERS * ROW_BANKS;
  localparam int NUM_PAIR_SELS = NUM_BUFFERS * 2;
  localparam int RETURN_STAGE = STORE_RD_LATENCY - 1;  // request to return registers

  // ---------------------------------------------------------------------------
  // Reset register
  // ---------------------------------------------------------------------------
  // The slice takes its reset from a register of its own, as the intake
  // control does, so both leave reset on the same edge and the port reset
  // only has to reach one flip-flop in each block.
  (* keep *) logic rst_n_r;

  always_ff @(posedge i_clk) begin
    rst_n_r <= i_rst_n;
  end

  // ---------------------------------------------------------------------------
  // Row banks
  // ---------------------------------------------------------------------------
  logic [ROW_ADDR_W-1:0] tr_rd_row;
  logic [ROW_ADDR_W-1:0] tr_wr_row;
  logic [ROW_ADDR_W-1:0] drain_row;
  logic [BANK_SEL_W-1:0] drain_bank;
  logic [           1:0] tr_wr_parity;

  assign tr_rd_row       = i_tr_rd_pair[PAIR_ADDR_W-1:1];
  assign tr_wr_row       = i_tr_wr_pair[PAIR_ADDR_W-1:1];
  assign drain_row       = i_drain_rd_addr[WORD_ADDR_W-1:BANK_SEL_W];
  assign drain_bank      = i_drain_rd_addr[BANK_SEL_W-1:0];
  assign tr_wr_parity[0] = i_tr_wr_en && !i_tr_wr_pair[0];
  assign tr_wr_parity[1] = i_tr_wr_en && i_tr_wr_pair[0];

  logic [NUM_ROW_BANKS-1:0] fill_hit;
  logic [NUM_ROW_BANKS-1:0] tr_wr_hit;
  logic [NUM_ROW_BANKS-1:0] tr_rd_hit;
  logic [NUM_ROW_BANKS-1:0] drain_hit;
  logic [NUM_ROW_BANKS-1:0] bank_fill_role;
  logic [NUM_ROW_BANKS-1:0] bank_tr_role;
  logic [NUM_ROW_BANKS-1:0] bank_drain_role;
  logic [NUM_ROW_BANKS-1:0] bank_en;
  logic [NUM_ROW_BANKS-1:0] bank_wr;
  logic [      SLICE_W-1:0] bank_rdata      [NUM_ROW_BANKS];
  logic [NUM_PAIR_SELS-1:0] tr_sel;

  // Row banks 0 and 1 hold even pairs and banks 2 and 3 odd pairs, and the
  // even bank of each pair carries the low half of the pair.
  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_buffer
    for (genvar r = 0; r < ROW_BANKS; r++) begin : g_bank
      localparam int K = b * ROW_BANKS + r;
      localparam logic [BUF_IDX_W-1:0] BUF_ID = BUF_IDX_W'(b);
      localparam logic [BANK_SEL_W-1:0] BANK_ID = BANK_SEL_W'(r);
      localparam int PAIR_ODD = (r >= 2) ? 1 : 0;
      localparam bit UPPER_HALF = (r % 2) == 1;

      logic                  en_nxt;
      logic                  wr_nxt;
      logic [ROW_ADDR_W-1:0] addr_nxt;
      logic [   SLICE_W-1:0] wdata_nxt;

      // Role registers
      // Each bank keeps its own copy of its buffer's role, loaded from the
      // next-state decode of the buffer manager. The copy therefore holds the
      // role of the cycle in which a request is issued, and a client can
      // release its buffer on the edge of its last request.
      (* keep *)logic                  fill_role_r;
      (* keep *)logic                  tr_role_r;
      (* keep *)logic                  drain_role_r;

      always_ff @(posedge i_clk) begin
        if (!rst_n_r) begin
          fill_role_r  <= 1'b0;
          tr_role_r    <= 1'b0;
          drain_role_r <= 1'b0;
        end else begin
          fill_role_r  <= i_fill_role_nxt[b];
          tr_role_r    <= i_tr_role_nxt[b];
          drain_role_r <= i_drain_role_nxt[b];
        end
      end

      assign bank_fill_role[K]  = fill_role_r;
      assign bank_tr_role[K]    = tr_role_r;
      assign bank_drain_role[K] = drain_role_r;

      // Requests
      // The drain side may prefetch from a buffer waiting at the drain
      // pointer, before it takes the buffer with drain_start.
      assign fill_hit[K]        = i_wr_en && fill_role_r && (i_wr_buf == BUF_ID) && i_wr_banks[r];
      assign tr_wr_hit[K]       = tr_wr_parity[PAIR_ODD] && tr_role_r;
      assign tr_rd_hit[K]       = i_tr_rd_en && tr_role_r && (i_tr_rd_pair[0] == 1'(PAIR_ODD));
      assign drain_hit[K]       = i_drain_rd_en && drain_role_r && (drain_bank == BANK_ID);
      assign en_nxt             = fill_hit[K] || tr_wr_hit[K] || tr_rd_hit[K] || drain_hit[K];
      assign wr_nxt             = fill_hit[K] || tr_wr_hit[K];

      // Row and data follow the role register of the bank, and only the TR
      // write or read choice waits for the port. A bank that is not enabled
      // ignores them.
      always_comb begin
        if (fill_role_r) begin
          addr_nxt = i_wr_row;
        end else if (drain_role_r) begin
          addr_nxt = drain_row;
        end else if (tr_wr_parity[PAIR_ODD]) begin
          addr_nxt = tr_wr_row;
        end else begin
          addr_nxt = tr_rd_row;
        end
      end

      if (UPPER_HALF) begin : g_upper
        assign wdata_nxt = fill_role_r ? i_wr_data : i_tr_wr_data[SLICE_W+:SLICE_W];
      end else begin : g_lower
        assign wdata_nxt = fill_role_r ? i_wr_data : i_tr_wr_data[0+:SLICE_W];
      end

      // Request registers
      // Every macro pin is driven by a register of its own bank. Banks of one
      // buffer, and the same bank in the other slices, often decode the same
      // row or data, and keep stops synthesis from merging those copies into
      // one net across the floorplan. Fill writes land one cycle after their
      // decode, which is still ahead of the buffer leaving FILL.
      (* keep *)logic                  en_r;
      (* keep *)logic                  wr_r;
      (* keep *)logic [ROW_ADDR_W-1:0] addr_r;
      (* keep *)logic [   SLICE_W-1:0] wdata_r;

      always_ff @(posedge i_clk) begin
        if (!rst_n_r) begin
          en_r <= 1'b0;
          wr_r <= 1'b0;
        end else begin
          en_r <= en_nxt;
          wr_r <= wr_nxt;
        end
      end

      always_ff @(posedge i_clk) begin
        addr_r  <= addr_nxt;
        wdata_r <= wdata_nxt;
      end

      assign bank_en[K] = en_r;
      assign bank_wr[K] = wr_r;

      // Macro
      tdv_ram_1p #(
          .DEPTH(MACRO_DEPTH),
          .WIDTH(MACRO_W)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(rst_n_r),
          .i_en   (en_r),
          .i_wr   (wr_r),
          .i_addr (addr_r),
          .i_wdata(wdata_r),
          .i_wmask({MACRO_W{1'b1}}),
          .o_rdata(bank_rdata[K])
      );
    end
  end

  // The even bank of each buffer and pair parity stands for its pair in the
  // read return.
  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_tr_sel
    assign tr_sel[2*b]   = tr_rd_hit[b*ROW_BANKS];
    assign tr_sel[2*b+1] = tr_rd_hit[b*ROW_BANKS+2];
  end

  // ---------------------------------------------------------------------------
  // Return registers
  // ---------------------------------------------------------------------------
  // The output register of each macro wrapper loads only this register, so
  // placement can keep it beside its macro and the wire to the read muxes gets
  // a cycle of its own.
  logic [SLICE_W-1:0] bank_rdata_r[NUM_ROW_BANKS];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < NUM_ROW_BANKS; k++) begin
      bank_rdata_r[k] <= bank_rdata[k];
    end
  end

  // ---------------------------------------------------------------------------
  // Drain read return
  // ---------------------------------------------------------------------------
  logic                     drain_valid_r[1:RETURN_STAGE];
  logic [NUM_ROW_BANKS-1:0] drain_sel_r  [1:RETURN_STAGE];
  logic [      SLICE_W-1:0] drain_word;
  logic [      SLICE_W-1:0] drain_data_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int s = 1; s <= RETURN_STAGE; s++) begin
        drain_valid_r[s] <= 1'b0;
        drain_sel_r[s]   <= '0;
      end
    end else begin
      drain_valid_r[1] <= |drain_hit;
      drain_sel_r[1]   <= drain_hit;
      for (int s = 2; s <= RETURN_STAGE; s++) begin
        drain_valid_r[s] <= drain_valid_r[s-1];
        drain_sel_r[s]   <= drain_sel_r[s-1];
      end
    end
  end

  always_comb begin
    drain_word = '0;
    for (int k = 0; k < NUM_ROW_BANKS; k++) begin
      drain_word = drain_word | (bank_rdata_r[k] & {SLICE_W{drain_sel_r[RETURN_STAGE][k]}});
    end
  end

  // Read data registers
  // The port sees only this register, so the read mux does not share a cycle
  // with the output delay. It loads only on a drain return and holds the word
  // until the next one, since a TR read of the same macros changes the
  // return registers.
  always_ff @(posedge i_clk) begin
    if (drain_valid_r[RETURN_STAGE]) begin
      drain_data_r <= drain_word;
    end
  end

  assign o_drain_rd_data = drain_data_r;

  // ---------------------------------------------------------------------------
  // TR read return
  // ---------------------------------------------------------------------------
  logic [NUM_PAIR_SELS-1:0] tr_sel_r[1:RETURN_STAGE];
  logic [2*SLICE_W-1:0] tr_word;
  logic [2*SLICE_W-1:0] tr_data_r;

  always_ff @(posedge i_clk) begin
    if (!rst_n_r) begin
      for (int s = 1; s <= RETURN_STAGE; s++) begin
        tr_sel_r[s] <= '0;
      end
    end else begin
      tr_sel_r[1] <= tr_sel;
      for (int s = 2; s <= RETURN_STAGE; s++) begin
        tr_sel_r[s] <= tr_sel_r[s-1];
      end
    end
  end

  always_comb begin
    tr_word = '0;
    for (int s = 0; s < NUM_PAIR_SELS; s++) begin
      tr_word = tr_word |
          ({bank_rdata_r[2*s+1], bank_rdata_r[2*s]} & {(2 * SLICE_W) {tr_sel_r[RETURN_STAGE][s]}});
    end
  end

  always_ff @(posedge i_clk) begin
    tr_data_r <= tr_word;
  end

  assign o_tr_rd_data = tr_data_r;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [NUM_BUFFERS-1:0] fill_role;
  logic [NUM_BUFFERS-1:0] tr_role;
  logic [NUM_BUFFERS-1:0] drain_role;

  for (genvar b = 0; b < NUM_BUFFERS; b++) begin : g_role_check
    localparam int FIRST = b * ROW_BANKS;

    assign fill_role[b]  = bank_fill_role[FIRST];
    assign tr_role[b]    = bank_tr_role[FIRST];
    assign drain_role[b] = bank_drain_role[FIRST];

    a_one_role :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) $onehot0(
        {fill_role[b], tr_role[b], drain_role[b]}
    ));
    a_role_copies_agree :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
        (bank_fill_role[FIRST+:ROW_BANKS] == {ROW_BANKS{fill_role[b]}})
        && (bank_tr_role[FIRST+:ROW_BANKS] == {ROW_BANKS{tr_role[b]}})
        && (bank_drain_role[FIRST+:ROW_BANKS] == {ROW_BANKS{drain_role[b]}}));
  end

  for (genvar k = 0; k < NUM_ROW_BANKS; k++) begin : g_bank_check
    a_one_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) $onehot0(
        {fill_hit[k], tr_wr_hit[k], tr_rd_hit[k], drain_hit[k]}
    ));
    a_fill_lands_in_fill :
    assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r)
        fill_hit[k] |=> bank_en[k] && bank_wr[k] && bank_fill_role[k]);
  end

  a_tr_rd_in_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) i_tr_rd_en |-> $onehot(
      tr_role
  ));
  a_tr_wr_in_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) i_tr_wr_en |-> $onehot(
      tr_role
  ));
  a_drain_in_role :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) i_drain_rd_en |-> $onehot(
      drain_role
  ));
  a_drain_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) drain_valid_r[RETURN_STAGE] |-> $onehot(
      drain_sel_r[RETURN_STAGE]
  ));
  a_tr_sel_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !rst_n_r) $onehot0(
      tr_sel_r[RETURN_STAGE]
  ));
`endif

endmodule
