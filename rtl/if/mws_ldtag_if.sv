// =============================================================================
// mws_ldtag_if.sv
// Load tag availability and response lookup
// =============================================================================

interface mws_ldtag_if
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) ();

  // Free tags offered to each scheduler, distinct in one cycle
  logic [ NUM_SCHED-1:0]                 avail;
  logic [ NUM_SCHED-1:0][LOAD_TAG_W-1:0] tag;

  // Response lookup and release
  logic [LOAD_TAG_W-1:0]                 lookup_tag;
  logic [    WARP_W-1:0]                 lookup_warp;
  logic [    VREG_W-1:0]                 lookup_dst;
  logic [ NUM_LANES-1:0]                 lookup_mask;
  logic [      PC_W-1:0]                 lookup_pc;
  logic                                  release_valid;
  logic [LOAD_TAG_W-1:0]                 release_tag;

  modport owner(
      output avail, tag, lookup_warp, lookup_dst, lookup_mask, lookup_pc,
      input lookup_tag, release_valid, release_tag
  );

  modport issue(input avail, tag);

  modport writeback(
      output lookup_tag, release_valid, release_tag,
      input lookup_warp, lookup_dst, lookup_mask, lookup_pc
  );

endinterface
