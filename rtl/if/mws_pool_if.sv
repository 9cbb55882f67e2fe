// =============================================================================
// mws_pool_if.sv
// Active pool membership
// =============================================================================

interface mws_pool_if
  import mws_pkg::*;
();

  logic [NUM_WARPS-1:0] active;
  logic [NUM_WARPS-1:0] demote;

  modport pool(output active, demote);
  modport sink(input active, demote);

endinterface
