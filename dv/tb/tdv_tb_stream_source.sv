// =============================================================================
// tdv_tb_stream_source.sv : modulator stream source with sideband and gaps
// =============================================================================
module tdv_tb_stream_source
  import tdv_tb_pkg::*;
#(
    parameter int DATA_W = 32,
    parameter int USER_W = 9
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [DATA_W-1:0] o_tdata,
    output logic              o_tlast,
    output logic [USER_W-1:0] o_tuser,

    output logic o_closed_since_reset
);

  // ---------------------------------------------------------------------------
  // Driver state
  // ---------------------------------------------------------------------------
  logic              frame_override;
  logic        [2:0] frame_size;
  logic        [2:0] frame_guard;
  longint            beats_accepted;
  bit                beat_closing;
  longint            symbols_closed;
  int unsigned       junk_state;

  initial begin
    o_tvalid = 1'b0;
    o_tdata = '0;
    o_tlast = 1'b0;
    o_tuser = '0;
    frame_override = 1'b0;
    frame_size = FRAME_SIZE_RESET;
    frame_guard = FRAME_GUARD_RESET;
    beats_accepted = 0;
    symbols_closed = 0;
    beat_closing = 1'b0;
    junk_state = 1;
  end

  // ---------------------------------------------------------------------------
  // Tasks
  // ---------------------------------------------------------------------------
  task automatic set_seed(input int seed);
    junk_state = seed_state(seed, 2);
  endtask

  // Size and guard the block will use when the sideband is overridden
  task automatic set_frame(input bit override_en, input logic [2:0] size, input logic [2:0] guard);
    frame_override = override_en;
    frame_size = size;
    frame_guard = guard;
  endtask

  task automatic drive_idle();
    o_tvalid = 1'b0;
    o_tdata  = DATA_W'(next_random(junk_state));
    o_tlast  = 1'b0;
    o_tuser  = USER_W'(next_random(junk_state));
  endtask

  task automatic tick();
    @(posedge i_clk);
    #(DRIVE_SKEW);
  endtask

  task automatic idle(input int cycles);
    drive_idle();
    repeat (cycles) tick();
  endtask

  // Present one beat and hold it until accepted. The vectors mark the beat
  // that closes a symbol, and the tracker below must agree with them.
  task automatic send(input logic [DATA_W-1:0] data, input logic last,
                      input logic [USER_W-1:0] user, input bit closing);
    bit accepted;
    o_tvalid = 1'b1;
    o_tdata = data;
    o_tlast = last;
    o_tuser = user;
    beat_closing = closing;
    do begin
      @(posedge i_clk);
      accepted = i_tready;
      #(DRIVE_SKEW);
    end while (!accepted);
    drive_idle();
  endtask

  // ---------------------------------------------------------------------------
  // Symbol tracker
  // ---------------------------------------------------------------------------
  // Reproduces the closing rules of the input stream. A symbol closes at
  // tlast, or at beat N if that comes first. A symbol with an invalid code
  // closes at its tlast, which ends the discard.
  logic       in_symbol_r;
  logic [2:0] symbol_size_r;
  logic [2:0] symbol_guard_r;
  logic       symbol_valid_r;
  logic       discard_late_r;
  int         symbol_points_r;
  int         beat_count_r;
  logic [2:0] size_code;
  logic [2:0] guard_code;

  always_comb begin
    size_code  = frame_override ? frame_size : o_tuser[2:0];
    guard_code = frame_override ? frame_guard : o_tuser[5:3];
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_symbol_r <= 1'b0;
      symbol_valid_r <= 1'b0;
      discard_late_r <= 1'b0;
      symbol_points_r <= 0;
      beat_count_r <= 0;
      o_closed_since_reset <= 1'b0;
    end else if (o_tvalid && i_tready) begin
      automatic bit first = !in_symbol_r;
      automatic bit valid = first ? codes_valid(size_code, guard_code) : symbol_valid_r;
      automatic int points = first ? (valid ? fft_points(size_code) : 0) : symbol_points_r;
      automatic int count = (first ? 0 : beat_count_r) + 1;
      automatic bit late = first ? 1'b0 : discard_late_r;
      automatic bit closes = !late && (o_tlast || (valid && count == points));
      automatic logic [2:0] size = first ? size_code : symbol_size_r;
      automatic logic [2:0] guard = first ? guard_code : symbol_guard_r;

      beats_accepted++;
      if (closes != beat_closing)
        tb_error($sformatf(
                 "beat %0d: vectors mark closing %0d, size %0d guard %0d give %0d",
                 beats_accepted - 1,
                 beat_closing,
                 size,
                 guard,
                 closes
                 ));
      if (beat_closing) begin
        log_event($sformatf("inlast %0d %0d", tdv_tb_top.cycle, tdv_tb_top.dac_time));
        symbols_closed++;
        o_closed_since_reset <= 1'b1;
      end

      in_symbol_r <= !o_tlast;
      symbol_valid_r <= valid;
      symbol_size_r <= size;
      symbol_guard_r <= guard;
      symbol_points_r <= points;
      beat_count_r <= count;
      discard_late_r <= late || (closes && !o_tlast);
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic rst_sampled_r;

  always_ff @(posedge i_clk) rst_sampled_r <= i_rst_n;

  // No acceptance while the block is in reset
  in_ready_low_in_reset :
  assert property (@(posedge i_clk) tdv_tb_top.cycle > 0 && !rst_sampled_r |-> !i_tready)
  else tb_error("o_in_tready high in reset");

  // Beat stays stable until accepted
  in_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tvalid && !i_tready |=> o_tvalid
      && $stable(
      o_tdata
  ) && $stable(
      o_tlast
  ) && $stable(
      o_tuser
  ))
  else tb_error("source changed an unaccepted beat");

endmodule
