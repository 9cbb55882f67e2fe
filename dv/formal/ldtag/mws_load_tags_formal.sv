// =============================================================================
// mws_load_tags_formal.sv
// Formal harness for the load tag table
// =============================================================================

module mws_load_tags_formal
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
    input logic clk,

    // Free inputs, new values every cycle
    input logic                                  reset_request,
    input logic [ NUM_SCHED-1:0]                 issue_valid,
    input logic [ NUM_SCHED-1:0]                 issue_to_coll,
    input logic [ NUM_SCHED-1:0][    WARP_W-1:0] issue_warp,
    input dec_t [ NUM_SCHED-1:0]                 issue_entry,
    input logic [ NUM_SCHED-1:0][ NUM_LANES-1:0] issue_mask,
    input logic [ NUM_SCHED-1:0][LOAD_TAG_W-1:0] issue_load_tag,
    input logic [ NUM_SCHED-1:0]                 issue_pick,
    input logic                                  release_valid,
    input logic [LOAD_TAG_W-1:0]                 release_tag,
    input logic [LOAD_TAG_W-1:0]                 lookup_tag,
    input logic                                  leave_valid,
    input logic [    WARP_W-1:0]                 leave_warp,
    input logic [LOAD_TAG_W-1:0]                 watch_tag
);

  localparam int unsigned COUNT_W = $clog2(LOAD_TAGS + 1);

  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic [VREG_W-1:0]    dst;
    logic [NUM_LANES-1:0] mask;
    logic [PC_W-1:0]      pc;
  } load_info_t;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  mws_issue_if #(.NUM_SCHED(NUM_SCHED)) issue ();
  mws_ldtag_if #(.NUM_SCHED(NUM_SCHED)) ldtag ();

  assign issue.valid         = issue_valid;
  assign issue.to_coll       = issue_to_coll;
  assign issue.warp          = issue_warp;
  assign issue.entry         = issue_entry;
  assign issue.mask          = issue_mask;
  assign issue.load_tag      = issue_load_tag;
  assign ldtag.release_valid = release_valid;
  assign ldtag.release_tag   = release_tag;
  assign ldtag.lookup_tag    = lookup_tag;

  mws_load_tags #(
      .NUM_SCHED(NUM_SCHED)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .issue(issue),
      .ldtag(ldtag)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A load takes one of the tags offered in its cycle, which the issue stage
  // may hand to either scheduler, and two loads never take the same offer.
  // The LSU answers only a load that holds its tag. The watched tag is fixed.
  logic [ LOAD_TAGS-1:0] sh_busy;
  logic [ NUM_SCHED-1:0] load;
  logic [LOAD_TAG_W-1:0] watch_q;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      load[s] = issue_valid[s] && issue_to_coll[s] && issue_entry[s].iclass == CLASS_LOAD;
    end
  end

  always_ff @(posedge clk) watch_q <= watch_tag;

  always_comb begin
    if (started) assume (watch_tag == watch_q);
    if (rst_n) begin
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        if (load[s]) begin
          assume (int'(issue_pick[s]) < NUM_SCHED);
          assume (ldtag.avail[issue_pick[s]]);
          assume (issue_load_tag[s] == ldtag.tag[issue_pick[s]]);
        end
      end
      if (NUM_SCHED == 2 && load == '1) assume (issue_pick[0] != issue_pick[1]);
      if (release_valid) assume (sh_busy[release_tag]);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of the tags
  // ---------------------------------------------------------------------------
  // A tag is held from the cycle after its load is selected to the cycle of
  // its response. The watched tag also keeps its load and whether its warp
  // has exited or faulted since.
  logic       [LOAD_TAGS-1:0] taken;
  logic       [  COUNT_W-1:0] free_count;
  load_info_t                 watch_info;
  logic                       watch_left;
  logic                       watch_left_seen;

  always_comb begin
    taken = '0;
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      if (load[s]) taken[issue_load_tag[s]] = 1'b1;
    end
    free_count = '0;
    for (int unsigned t = 0; t < LOAD_TAGS; t++) begin
      free_count = free_count + COUNT_W'(!sh_busy[t]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sh_busy         <= '0;
      watch_left      <= 1'b0;
      watch_left_seen <= 1'b0;
    end else begin
      sh_busy <= (sh_busy & ~(LOAD_TAGS'(release_valid) << release_tag)) | taken;
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        if (load[s] && issue_load_tag[s] == watch_tag) begin
          watch_info <= '{
              warp: issue_warp[s],
              dst: issue_entry[s].dst,
              mask: issue_mask[s],
              pc: issue_entry[s].pc
          };
          watch_left <= 1'b0;
        end
      end
      if (sh_busy[watch_tag] && leave_valid && leave_warp == watch_info.warp) begin
        watch_left <= 1'b1;
      end
      if (release_valid && release_tag == watch_tag && watch_left) watch_left_seen <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Held exactly from selection to response, none lost
      assert (dut.busy_q == sh_busy);
      assert (ldtag.avail[0] == (free_count != '0));
      if (NUM_SCHED == 2) assert (ldtag.avail[NUM_SCHED-1] == (free_count > COUNT_W'(1)));

      // Offers are free and distinct, so no tag is held by two loads
      for (int unsigned k = 0; k < NUM_SCHED; k++) begin
        if (ldtag.avail[k]) assert (!sh_busy[ldtag.tag[k]]);
      end
      if (NUM_SCHED == 2 && ldtag.avail == '1) assert (ldtag.tag[0] != ldtag.tag[NUM_SCHED-1]);
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        if (load[s]) assert (!sh_busy[issue_load_tag[s]]);
      end
      if (NUM_SCHED == 2 && load == '1) assert (issue_load_tag[0] != issue_load_tag[NUM_SCHED-1]);

      // The response finds its load, also after the warp has left
      if (sh_busy[watch_tag]) begin
        assert (dut.info_q[watch_tag] == watch_info);
        if (lookup_tag == watch_tag) begin
          assert (ldtag.lookup_warp == watch_info.warp);
          assert (ldtag.lookup_dst == watch_info.dst);
          assert (ldtag.lookup_mask == watch_info.mask);
          assert (ldtag.lookup_pc == watch_info.pc);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (free_count == '0);
      cover (free_count == COUNT_W'(1) && load != '0 && release_valid);
      cover (watch_left_seen && !sh_busy[watch_tag] && ldtag.avail[0] && ldtag.tag[0] == watch_tag);
      if (NUM_SCHED == 2) cover (load == '1 && free_count == COUNT_W'(2));
    end
  end

endmodule
