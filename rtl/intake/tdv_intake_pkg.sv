// =============================================================================
// tdv_intake_pkg.sv : symbol intake types
// =============================================================================
package tdv_intake_pkg;

  localparam int IN_STATE_W = 3;

  typedef enum logic [IN_STATE_W-1:0] {
    IN_IDLE = 3'd0,  // waiting for the first beat of a symbol
    IN_DATA = 3'd1,  // storing beats
    IN_ZERO = 3'd2,  // zero-filling after an early tlast
    IN_LATE = 3'd3,  // dropping beats after beat N
    IN_BAD  = 3'd4   // dropping a symbol with an invalid code
  } in_state_e;

endpackage
