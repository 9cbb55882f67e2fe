// =============================================================================
// mws_disp_if.sv
// Complete collectors offered to dispatch
// =============================================================================

interface mws_disp_if
  import mws_pkg::*;
#(
    parameter int unsigned NUM_COLL = 4
) ();

  logic [NUM_COLL-1:0]                            ready;
  logic [NUM_COLL-1:0][    WARP_W-1:0]            warp;
  dec_t [NUM_COLL-1:0]                            entry;
  logic [NUM_COLL-1:0][ NUM_LANES-1:0]            mask;
  logic [NUM_COLL-1:0][LOAD_TAG_W-1:0]            load_tag;
  logic [NUM_COLL-1:0][  NUM_SRCS-1:0][VEC_W-1:0] operand;
  logic [NUM_COLL-1:0][  NUM_COLL-1:0]            older;
  logic [NUM_COLL-1:0]                            take;

  modport collector(output ready, warp, entry, mask, load_tag, operand, older, input take);
  modport dispatch(input ready, warp, entry, mask, load_tag, operand, older, output take);

endinterface
