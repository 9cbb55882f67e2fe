// =============================================================================
// mws_lsu_sfill_if.sv
// Shared-memory read lanes to the load assembly
// =============================================================================

interface mws_lsu_sfill_if
  import mws_lsu_pkg::*;
();

  // Driven from registers, one pass of a load per cycle. last marks the
  // final pass of the load's shared part.
  logic                  valid;
  logic [LOAD_TAG_W-1:0] tag;
  lane_mask_t            lanes;
  lane_data_t            data;
  logic                  last;

  modport memory(output valid, tag, lanes, data, last);

  modport assembly(input valid, tag, lanes, data, last);

endinterface
