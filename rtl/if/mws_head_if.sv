// =============================================================================
// mws_head_if.sv
// Head entry of every warp buffer
// =============================================================================

interface mws_head_if
  import mws_pkg::*;
();

  logic [NUM_WARPS-1:0] valid;
  dec_t [NUM_WARPS-1:0] entry;

  modport buffer(output valid, entry);
  modport sink(input valid, entry);

endinterface
