// =============================================================================
// mws_issue.sv
// Issue stage over all schedulers
// =============================================================================

module mws_issue
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_COLL  = 4
) (
    input logic clk,
    input logic rst_n,
    input logic issue_en,

    mws_head_if.sink   head,
    mws_sb_if.sink     sb,
    mws_pred_if.sink   pred,
    mws_warp_if.sink   warps,
    mws_pool_if.sink   pool,
    mws_coll_if.sink   coll,
    mws_ldtag_if.issue ldtag,
    mws_issue_if.issue issue,

    input logic [NUM_SCHED-1:0] alu_saturated,
    input logic                 sfu_saturated,
    input logic                 lsu_saturated,

    output logic [NUM_WARPS-1:0] ready,
    output logic [NUM_WARPS-1:0] dep_ready_any
);

  localparam int unsigned LOCAL_WARPS = NUM_WARPS / NUM_SCHED;

  // ---------------------------------------------------------------------------
  // Load tag offers and the block-wide tag reservation
  // ---------------------------------------------------------------------------
  // One tag reservation serves the whole block. It stays with its warp while
  // that warp is its scheduler's longest-waiting starving warp and not yet
  // ready, and otherwise passes to a claimant, the favoured scheduler first.
  // It keeps tags only from the other warps of the holder's scheduler. The
  // other scheduler never sees the tag offered to the holder, and blocking it
  // as well would let claims taken in turn on one side starve the other.
  logic [NUM_SCHED-1:0][LOCAL_WARPS-1:0] tag_res_q;
  logic [NUM_SCHED-1:0][LOCAL_WARPS-1:0] tag_res_d;
  logic [NUM_SCHED-1:0]                  tag_held;
  logic [NUM_SCHED-1:0]                  tag_keep;
  logic [NUM_SCHED-1:0]                  tag_claim;
  logic [NUM_SCHED-1:0][LOCAL_WARPS-1:0] tag_claimant;
  logic [NUM_SCHED-1:0]                  tag_avail;
  logic [NUM_SCHED-1:0][ LOAD_TAG_W-1:0] tag_offer;

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) tag_held[s] = |tag_res_q[s];
  end

  if (NUM_SCHED == 2) begin : g_tag_pair

    // Scheduler 0 is favoured unless scheduler 1 holds the reservation. The
    // other scheduler is only offered a tag when two are free, so a holder
    // that is not favoured would never reach a lone free tag.
    logic favoured;

    assign favoured     = |tag_res_q[1];

    assign tag_avail[0] = favoured ? ldtag.avail[1] : ldtag.avail[0];
    assign tag_offer[0] = favoured ? ldtag.tag[1] : ldtag.tag[0];
    assign tag_avail[1] = favoured ? ldtag.avail[0] : ldtag.avail[1];
    assign tag_offer[1] = favoured ? ldtag.tag[0] : ldtag.tag[1];

    always_comb begin
      tag_res_d = tag_res_q;
      if (tag_keep == '0) begin
        tag_res_d = '0;
        if (tag_claim[favoured]) tag_res_d[favoured] = tag_claimant[favoured];
        else if (tag_claim[!favoured]) tag_res_d[!favoured] = tag_claimant[!favoured];
      end
    end

  end else begin : g_tag_single

    assign tag_avail = ldtag.avail;
    assign tag_offer = ldtag.tag;

    always_comb begin
      tag_res_d = tag_res_q;
      if (tag_keep == '0) tag_res_d = tag_claim[0] ? tag_claimant : '0;
    end

  end

  always_ff @(posedge clk) begin
    if (!rst_n) tag_res_q <= '0;
    else tag_res_q <= tag_res_d;
  end

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sched

    // -------------------------------------------------------------------------
    // Warps of this scheduler
    // -------------------------------------------------------------------------
    logic [LOCAL_WARPS-1:0]                                 head_valid;
    dec_t [LOCAL_WARPS-1:0]                                 head_entry;
    logic [LOCAL_WARPS-1:0]                                 dep_ready;
    logic [LOCAL_WARPS-1:0]                                 guard_ready;
    logic [LOCAL_WARPS-1:0]                                 long_wait;
    logic [LOCAL_WARPS-1:0][   NUM_SRCS-1:0]                sb_fwd;
    logic [LOCAL_WARPS-1:0][   NUM_SRCS-1:0][ALU_TAG_W-1:0] sb_fwd_tag;
    logic [LOCAL_WARPS-1:0]                                 sb_chain;
    logic [LOCAL_WARPS-1:0][  ALU_TAG_W-1:0]                sb_chain_tag;
    logic [LOCAL_WARPS-1:0][  NUM_LANES-1:0]                guard_mask;
    logic [LOCAL_WARPS-1:0][  NUM_LANES-1:0]                launch_mask;
    logic [LOCAL_WARPS-1:0]                                 running;
    logic [LOCAL_WARPS-1:0]                                 barrier;
    logic [LOCAL_WARPS-1:0][LOCAL_WARPS-1:0]                older;
    logic [LOCAL_WARPS-1:0]                                 active;
    logic [LOCAL_WARPS-1:0]                                 demote;
    logic [LOCAL_WARPS-1:0]                                 warp_long;
    logic [LOCAL_WARPS-1:0]                                 sched_ready;
    logic [LOCAL_WARPS-1:0]                                 sched_dep_ready;

    for (genvar i = 0; i < LOCAL_WARPS; i++) begin : g_warp
      localparam int unsigned W = i * NUM_SCHED + s;

      assign head_valid[i]   = head.valid[W];
      assign head_entry[i]   = head.entry[W];
      assign dep_ready[i]    = sb.dep_ready[W];
      assign guard_ready[i]  = sb.guard_ready[W];
      assign long_wait[i]    = sb.long_wait[W];
      assign sb_fwd[i]       = sb.fwd[W];
      assign sb_fwd_tag[i]   = sb.fwd_tag[W];
      assign sb_chain[i]     = sb.chain[W];
      assign sb_chain_tag[i] = sb.chain_tag[W];
      assign guard_mask[i]   = pred.guard_mask[W];
      assign launch_mask[i]  = pred.launch_mask[W];
      assign running[i]      = warps.running[W];
      assign barrier[i]      = warps.barrier[W];
      assign active[i]       = pool.active[W];
      assign demote[i]       = pool.demote[W];
      assign warp_long[i]    = coll.warp_long[W];

      for (genvar j = 0; j < LOCAL_WARPS; j++) begin : g_age
        assign older[i][j] = warps.older[W][j*NUM_SCHED+s];
      end

      assign ready[W]         = sched_ready[i];
      assign dep_ready_any[W] = sched_dep_ready[i];
    end

    // -------------------------------------------------------------------------
    // Scheduler
    // -------------------------------------------------------------------------
    dec_t   issue_entry;
    fault_e issue_fault_code;
    stall_e issue_stall;

    mws_issue_sched #(
        .NUM_SCHED(NUM_SCHED),
        .NUM_COLL (NUM_COLL),
        .SCHED    (s)
    ) u_sched (
        .clk             (clk),
        .rst_n           (rst_n),
        .issue_en        (issue_en),
        .head_valid      (head_valid),
        .head_entry      (head_entry),
        .dep_ready       (dep_ready),
        .guard_ready     (guard_ready),
        .long_wait       (long_wait),
        .sb_fwd          (sb_fwd),
        .sb_fwd_tag      (sb_fwd_tag),
        .sb_chain        (sb_chain),
        .sb_chain_tag    (sb_chain_tag),
        .guard_mask      (guard_mask),
        .launch_mask     (launch_mask),
        .running         (running),
        .barrier         (barrier),
        .older           (older),
        .active          (active),
        .demote          (demote),
        .coll_free       (coll.free[s*COLL_PER_SCHED+:COLL_PER_SCHED]),
        .coll_sfu        (coll.holds_sfu[s*COLL_PER_SCHED+:COLL_PER_SCHED]),
        .coll_lsu        (coll.holds_lsu[s*COLL_PER_SCHED+:COLL_PER_SCHED]),
        .coll_conflict   (coll.conflict[s*COLL_PER_SCHED+:COLL_PER_SCHED]),
        .warp_long       (warp_long),
        .tag_avail       (tag_avail[s]),
        .tag             (tag_offer[s]),
        .tag_held        (tag_held[s]),
        .tag_holder      (tag_res_q[s]),
        .alu_saturated   (alu_saturated[s]),
        .sfu_saturated   (sfu_saturated),
        .lsu_saturated   (lsu_saturated),
        .issue_valid     (issue.valid[s]),
        .issue_warp      (issue.warp[s]),
        .issue_entry     (issue_entry),
        .issue_mask      (issue.mask[s]),
        .issue_to_coll   (issue.to_coll[s]),
        .issue_elided    (issue.elided[s]),
        .issue_taken     (issue.taken[s]),
        .issue_fault     (issue.fault[s]),
        .issue_fault_code(issue_fault_code),
        .issue_coll      (issue.coll[s]),
        .issue_fwd       (issue.fwd[s]),
        .issue_fwd_tag   (issue.fwd_tag[s]),
        .issue_load_tag  (issue.load_tag[s]),
        .issue_chain     (issue.chain[s]),
        .issue_chain_tag (issue.chain_tag[s]),
        .issue_stall     (issue_stall),
        .tag_keep        (tag_keep[s]),
        .tag_claim       (tag_claim[s]),
        .tag_claimant    (tag_claimant[s]),
        .ready           (sched_ready),
        .dep_ready_any   (sched_dep_ready)
    );

    assign issue.entry[s]      = issue_entry;
    assign issue.fault_code[s] = issue_fault_code;
    assign issue.stall[s]      = issue_stall;

  end

endmodule
