// =============================================================================
// mws_lsu_gfill_if.sv
// Line issue and read data to the load assembly
// =============================================================================

interface mws_lsu_gfill_if
  import mws_lsu_pkg::*;
();

  // A load line entering the read table
  logic                  issue_valid;
  logic [LOAD_TAG_W-1:0] issue_tag;
  logic                  issue_last;

  // Read data of one line, scattered by the assembly: lane i of fill_lanes
  // takes word fill_offset[i] of fill_data
  logic                                 fill_valid;
  logic [LOAD_TAG_W-1:0]                fill_tag;
  lane_mask_t                           fill_lanes;
  logic [NUM_LANES-1:0][WORD_IDX_W-1:0] fill_offset;
  logic [VEC_W-1:0]                     fill_data;
  logic                                 fill_error;

  modport tracker(
      output issue_valid, issue_tag, issue_last, fill_valid, fill_tag, fill_lanes, fill_offset,
      fill_data, fill_error
  );

  modport assembly(
      input issue_valid, issue_tag, issue_last, fill_valid, fill_tag, fill_lanes, fill_offset,
      fill_data, fill_error
  );

endinterface
