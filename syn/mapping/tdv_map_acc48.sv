// =============================================================================
// tdv_map_acc48.sv : 48-bit accumulator with registered addend
// =============================================================================
module tdv_map_acc48 #(
    parameter int ACC_W = 48
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_clear,
    input  logic signed [ACC_W-1:0] i_addend,
    output logic signed [ACC_W-1:0] o_sum
);

  logic                    clear_r;
  logic signed [ACC_W-1:0] addend_r;
  logic signed [ACC_W-1:0] sum_nxt;
  logic signed [ACC_W-1:0] sum_r;

  always_ff @(posedge i_clk) begin
    addend_r <= i_addend;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b1;
    end else begin
      clear_r <= i_clear;
    end
  end

  assign sum_nxt = clear_r ? addend_r : sum_r + addend_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r <= '0;
    end else begin
      sum_r <= sum_nxt;
    end
  end

  assign o_sum = sum_r;

endmodule
