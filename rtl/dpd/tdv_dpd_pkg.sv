// =============================================================================
// tdv_dpd_pkg.sv : predistorter pipeline types
// =============================================================================
package tdv_dpd_pkg;

  import tdv_pkg::*;

  typedef struct packed {
    csample_t x;
    logic     marker;
    logic     bank;
    logic     bypass;
    logic     bank_switch;
  } side_t;

endpackage
