// =============================================================================
// mws_lsu_open_if.sv
// Load assembly entry opened by the request stage
// =============================================================================

interface mws_lsu_open_if
  import mws_lsu_pkg::*;
();

  // A load leaving the input register. A load with neither part (zero mask)
  // completes at once.
  logic                  valid;
  logic [LOAD_TAG_W-1:0] tag;
  logic                  has_shared;
  logic                  has_global;

  modport request(output valid, tag, has_shared, has_global);

  modport assembly(input valid, tag, has_shared, has_global);

endinterface
