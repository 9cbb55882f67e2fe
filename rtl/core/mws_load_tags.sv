// =============================================================================
// mws_load_tags.sv
// Load tag table for outstanding loads
// =============================================================================

module mws_load_tags
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
    input logic clk,
    input logic rst_n,

    mws_issue_if.sink  issue,
    mws_ldtag_if.owner ldtag
);

  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic [VREG_W-1:0]    dst;
    logic [NUM_LANES-1:0] mask;
    logic [PC_W-1:0]      pc;
  } load_info_t;

  if (NUM_SCHED > 2) begin : g_bad_sched
    $error("mws_load_tags offers distinct tags to at most two schedulers");
  end

  // ---------------------------------------------------------------------------
  // Table state
  // ---------------------------------------------------------------------------
  logic       [LOAD_TAGS-1:0] busy_q;
  load_info_t [LOAD_TAGS-1:0] info_q;

  logic       [NUM_SCHED-1:0] reserve;
  logic       [LOAD_TAGS-1:0] reserve_set;
  logic       [LOAD_TAGS-1:0] release_clear;

  always_comb begin
    reserve_set = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      reserve[s] = issue.valid[s] && issue.to_coll[s] && (issue.entry[s].iclass == CLASS_LOAD);
      if (reserve[s]) begin
        reserve_set[issue.load_tag[s]] = 1'b1;
      end
    end
  end

  always_comb begin
    release_clear = '0;
    if (ldtag.release_valid) begin
      release_clear[ldtag.release_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= (busy_q & ~release_clear) | reserve_set;
    end
  end

  // Loads of the two schedulers never share a tag, so the writes are disjoint
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (reserve[s]) begin
        info_q[issue.load_tag[s]] <= '{
            warp: issue.warp[s],
            dst: issue.entry[s].dst,
            mask: issue.mask[s],
            pc: issue.entry[s].pc
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Free tag offers
  // ---------------------------------------------------------------------------
  logic [ LOAD_TAGS-1:0] free;
  logic [LOAD_TAG_W-1:0] lowest_tag;

  assign free = ~busy_q;

  always_comb begin
    lowest_tag = '0;
    for (int t = LOAD_TAGS - 1; t >= 0; t--) begin
      if (free[t]) begin
        lowest_tag = LOAD_TAG_W'(t);
      end
    end
  end

  // Scheduler 0 takes the lowest free tag and scheduler 1 the highest.
  // Scheduler 1 is offered a tag only when two are free, so the two never collide.
  assign ldtag.avail[0] = |free;
  assign ldtag.tag[0]   = lowest_tag;

  if (NUM_SCHED == 2) begin : g_second
    logic [LOAD_TAG_W-1:0] highest_tag;

    always_comb begin
      highest_tag = '0;
      for (int t = 0; t < LOAD_TAGS; t++) begin
        if (free[t]) begin
          highest_tag = LOAD_TAG_W'(t);
        end
      end
    end

    assign ldtag.avail[1] = (|free) && (highest_tag != lowest_tag);
    assign ldtag.tag[1]   = highest_tag;
  end

  // ---------------------------------------------------------------------------
  // Response lookup
  // ---------------------------------------------------------------------------
  assign ldtag.lookup_warp = info_q[ldtag.lookup_tag].warp;
  assign ldtag.lookup_dst  = info_q[ldtag.lookup_tag].dst;
  assign ldtag.lookup_mask = info_q[ldtag.lookup_tag].mask;
  assign ldtag.lookup_pc   = info_q[ldtag.lookup_tag].pc;

endmodule
