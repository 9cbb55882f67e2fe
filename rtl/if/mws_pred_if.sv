// =============================================================================
// mws_pred_if.sv
// Guard and launch masks per warp
// =============================================================================

interface mws_pred_if
  import mws_pkg::*;
();

  logic [NUM_WARPS-1:0][NUM_LANES-1:0] guard_mask;
  logic [NUM_WARPS-1:0][NUM_LANES-1:0] launch_mask;

  modport predicate(output guard_mask, launch_mask);
  modport sink(input guard_mask, launch_mask);

endinterface
