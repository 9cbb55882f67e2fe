// =============================================================================
// mws_warp_if.sv
// Warp lifecycle state and launch age order
// =============================================================================

interface mws_warp_if
  import mws_pkg::*;
();

  logic [NUM_WARPS-1:0]                occupied;
  logic [NUM_WARPS-1:0]                running;
  logic [NUM_WARPS-1:0]                barrier;
  logic [NUM_WARPS-1:0]                halted;
  logic [NUM_WARPS-1:0][     WG_W-1:0] wg;
  logic [NUM_WARPS-1:0][   RANK_W-1:0] rank;
  logic [NUM_WARPS-1:0][NUM_WARPS-1:0] older;

  modport lifecycle(output occupied, running, barrier, halted, wg, rank, older);
  modport sink(input occupied, running, barrier, halted, wg, rank, older);

endinterface
