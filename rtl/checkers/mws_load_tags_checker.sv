// =============================================================================
// mws_load_tags_checker.sv
// Assertions on the load tag table
// =============================================================================

module mws_load_tags_checker
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
    input logic clk,
    input logic rst_n,

    mws_issue_if.sink  issue,
    mws_ldtag_if.owner ldtag,

    // Internal state
    input logic [LOAD_TAGS-1:0] busy_q,
    input logic [NUM_SCHED-1:0] reserve
);

  localparam int unsigned COUNT_W = $clog2(LOAD_TAGS + 1);

  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic [VREG_W-1:0]    dst;
    logic [NUM_LANES-1:0] mask;
    logic [PC_W-1:0]      pc;
  } load_info_t;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Shadow of the tags
  // ===========================================================================
  // A tag is held from the cycle after its load is selected to the cycle of
  // its response, whatever its warp does meanwhile.
  logic       [LOAD_TAGS-1:0] held_q;
  load_info_t [LOAD_TAGS-1:0] load_q;
  logic       [LOAD_TAGS-1:0] taken;
  logic       [LOAD_TAGS-1:0] released;
  logic       [NUM_SCHED-1:0] load;
  logic       [  COUNT_W-1:0] free_count;

  always_comb begin
    taken = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      load[s] = issue.valid[s] && issue.to_coll[s] && (issue.entry[s].iclass == CLASS_LOAD);
      if (load[s]) begin
        taken[issue.load_tag[s]] = 1'b1;
      end
    end

    // Index by the release tag only while release is valid, because the tag is
    // don't care otherwise
    released = '0;
    if (ldtag.release_valid) begin
      released[ldtag.release_tag] = 1'b1;
    end

    free_count = '0;
    for (int t = 0; t < LOAD_TAGS; t++) begin
      free_count = free_count + COUNT_W'(!held_q[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= (held_q & ~released) | taken;
    end
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (load[s]) begin
        load_q[issue.load_tag[s]] <= '{
            warp: issue.warp[s],
            dst: issue.entry[s].dst,
            mask: issue.mask[s],
            pc: issue.entry[s].pc
        };
      end
    end
  end

  // ===========================================================================
  // Environment
  // ===========================================================================
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_take
    a_take_offered :
    assert property (load[s] |-> (ldtag.avail[0] && issue.load_tag[s] == ldtag.tag[0]) ||
                                 (ldtag.avail[NUM_SCHED-1] &&
                                  issue.load_tag[s] == ldtag.tag[NUM_SCHED-1]))
    else $error("load of scheduler %0d took tag %0d, which was not offered", s, issue.load_tag[s]);
  end

  a_release_held :
  assert property (ldtag.release_valid |-> held_q[ldtag.release_tag])
  else $error("load response for tag %0d, which no load holds", ldtag.release_tag);

  // The shadow skips a release whose valid is unknown, so that case fails here
  a_release_known :
  assert property (!$isunknown(
      ldtag.release_valid
  ) && (!ldtag.release_valid || !$isunknown(
      ldtag.release_tag
  )))
  else $error("load release valid %b with tag %b", ldtag.release_valid, ldtag.release_tag);

  // ===========================================================================
  // Tags
  // ===========================================================================
  a_held_shadow :
  assert property (busy_q == held_q && reserve == load)
  else $error("load tags busy %h, held by loads %h", busy_q, held_q);

  a_offer_first :
  assert property (ldtag.avail[0] == (free_count != '0))
  else $error("first load tag offer %0b with %0d tags free", ldtag.avail[0], free_count);

  for (genvar k = 0; k < NUM_SCHED; k++) begin : g_offer
    a_offer_held :
    assert property (ldtag.avail[k] |-> !held_q[ldtag.tag[k]])
    else $error("load tag %0d offered while a load holds it", ldtag.tag[k]);

    a_take_free :
    assert property (load[k] |-> !held_q[issue.load_tag[k]])
    else $error("load of scheduler %0d took tag %0d, which a load holds", k, issue.load_tag[k]);
  end

  if (NUM_SCHED == 2) begin : g_pair
    a_offer_second :
    assert property (ldtag.avail[1] == (free_count > COUNT_W'(1)))
    else $error("second load tag offer %0b with %0d tags free", ldtag.avail[1], free_count);

    a_offer_two :
    assert property (ldtag.avail == 2'b11 |-> ldtag.tag[0] != ldtag.tag[1])
    else $error("load tag %0d offered twice", ldtag.tag[0]);

    a_take_two :
    assert property (load == 2'b11 |-> issue.load_tag[0] != issue.load_tag[1])
    else $error("both loads took tag %0d", issue.load_tag[0]);
  end

  a_lookup :
  assert property (held_q[ldtag.lookup_tag] |->
                   ldtag.lookup_warp == load_q[ldtag.lookup_tag].warp &&
                   ldtag.lookup_dst == load_q[ldtag.lookup_tag].dst &&
                   ldtag.lookup_mask == load_q[ldtag.lookup_tag].mask &&
                   ldtag.lookup_pc == load_q[ldtag.lookup_tag].pc)
  else $error("lookup of load tag %0d does not return the load that holds it", ldtag.lookup_tag);

endmodule
