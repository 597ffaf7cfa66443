// =============================================================================
// tdv_skid_fifo_shell.sv : DAC output buffer netlist behind the RTL ports
// =============================================================================
module tdv_skid_fifo #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 2
) (
    input logic i_clk,
    input logic i_rst_n,

    // Write side
    output logic             o_accept,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,

    // Stream side
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  // The netlist holds the DAC output buffer of the top alone, so any other
  // instance of the FIFO stops the build.
  localparam int NETLIST_WIDTH = 66;
  localparam int NETLIST_DEPTH = 2;

  if (WIDTH != NETLIST_WIDTH || DEPTH != NETLIST_DEPTH) begin : g_parameter_error
    $error("tdv_skid_fifo netlist has WIDTH %0d and DEPTH %0d", NETLIST_WIDTH, NETLIST_DEPTH);
  end

  tdv_skid_fifo_netlist u_netlist (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .o_accept(o_accept),
      .i_push  (i_push),
      .i_data  (i_data),
      .o_valid (o_valid),
      .i_ready (i_ready),
      .o_data  (o_data)
  );

endmodule
