// =============================================================================
// mws_coll_if.sv
// Collector occupancy status
// =============================================================================

interface mws_coll_if
  import mws_pkg::*;
#(
    parameter int unsigned NUM_COLL = 4
) ();

  logic [ NUM_COLL-1:0] free;
  logic [ NUM_COLL-1:0] holds_sfu;
  logic [ NUM_COLL-1:0] holds_lsu;
  logic [ NUM_COLL-1:0] conflict;
  logic [NUM_WARPS-1:0] warp_busy;
  logic [NUM_WARPS-1:0] warp_long;

  modport collector(output free, holds_sfu, holds_lsu, conflict, warp_busy, warp_long);
  modport sink(input free, holds_sfu, holds_lsu, conflict, warp_busy, warp_long);

endinterface
