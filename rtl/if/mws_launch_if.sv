// =============================================================================
// mws_launch_if.sv
// Warp start broadcast from lifecycle
// =============================================================================

interface mws_launch_if
  import mws_pkg::*;
();

  logic                 start;
  logic [   WARP_W-1:0] warp;
  logic [     PC_W-1:0] pc;
  logic [NUM_LANES-1:0] mask;

  modport source(output start, warp, pc, mask);
  modport sink(input start, warp, pc, mask);

endinterface
