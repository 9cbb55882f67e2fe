// =============================================================================
// mws_lsu_checker_pkg.sv
// Compare helpers shared by the LSU checkers
// =============================================================================

package mws_lsu_checker_pkg;
  import mws_lsu_pkg::*;

  // Every bit of the lanes in the mask, for masking don't-care lane data
  function automatic lane_data_t lane_bits(lane_mask_t lanes);
    lane_data_t bits;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      bits[lane] = {LANE_W{lanes[lane]}};
    end
    return bits;
  endfunction

  // Word offsets compared on the given lanes only, since the others are don't
  // care and may be unknown
  function automatic logic same_offsets(logic [NUM_LANES-1:0][WORD_IDX_W-1:0] actual,
                                        logic [NUM_LANES-1:0][WORD_IDX_W-1:0] expected,
                                        lane_mask_t lanes);
    logic [NUM_LANES-1:0][WORD_IDX_W-1:0] care;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      care[lane] = {WORD_IDX_W{lanes[lane]}};
    end
    return ((actual ^ expected) & care) == '0;
  endfunction

endpackage
