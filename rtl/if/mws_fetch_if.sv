// =============================================================================
// mws_fetch_if.sv
// Decoded words from fetch into the buffers
// =============================================================================

interface mws_fetch_if
  import mws_pkg::*;
();

  // Push of one response
  logic                  push_valid;
  logic [    WARP_W-1:0] push_warp;
  logic                  push_pair;
  dec_t [IBUF_DEPTH-1:0] push_entry;

  // Buffer occupancy after this cycle's pop and flush
  logic [ NUM_WARPS-1:0] empty_next;

  modport fetch(output push_valid, push_warp, push_pair, push_entry, input empty_next);
  modport buffer(input push_valid, push_warp, push_pair, push_entry, output empty_next);

endinterface
