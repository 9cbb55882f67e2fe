// =============================================================================
// mws_issue_sched.sv
// One scheduler: warp readiness, selection and issue outcome
// =============================================================================

module mws_issue_sched
  import mws_pkg::*;
#(
    parameter  int unsigned NUM_SCHED   = 1,
    parameter  int unsigned NUM_COLL    = 4,
    parameter  int unsigned SCHED       = 0,
    localparam int unsigned LOCAL_WARPS = NUM_WARPS / NUM_SCHED,
    localparam int unsigned COLL_W      = $clog2(NUM_COLL)
) (
    input logic clk,
    input logic rst_n,
    input logic issue_en,

    // Heads and hazards
    input logic [LOCAL_WARPS-1:0]                               head_valid,
    input dec_t [LOCAL_WARPS-1:0]                               head_entry,
    input logic [LOCAL_WARPS-1:0]                               dep_ready,
    input logic [LOCAL_WARPS-1:0]                               guard_ready,
    input logic [LOCAL_WARPS-1:0]                               long_wait,
    input logic [LOCAL_WARPS-1:0][ NUM_SRCS-1:0]                sb_fwd,
    input logic [LOCAL_WARPS-1:0][ NUM_SRCS-1:0][ALU_TAG_W-1:0] sb_fwd_tag,
    input logic [LOCAL_WARPS-1:0]                               sb_chain,
    input logic [LOCAL_WARPS-1:0][ALU_TAG_W-1:0]                sb_chain_tag,
    input logic [LOCAL_WARPS-1:0][NUM_LANES-1:0]                guard_mask,
    input logic [LOCAL_WARPS-1:0][NUM_LANES-1:0]                launch_mask,

    // Lifecycle and pool
    input logic [LOCAL_WARPS-1:0]                  running,
    input logic [LOCAL_WARPS-1:0]                  barrier,
    input logic [LOCAL_WARPS-1:0][LOCAL_WARPS-1:0] older,
    input logic [LOCAL_WARPS-1:0]                  active,
    input logic [LOCAL_WARPS-1:0]                  demote,

    // Collectors of this scheduler and load tags
    input logic [COLL_PER_SCHED-1:0] coll_free,
    input logic [COLL_PER_SCHED-1:0] coll_sfu,
    input logic [COLL_PER_SCHED-1:0] coll_lsu,
    input logic [COLL_PER_SCHED-1:0] coll_conflict,
    input logic [   LOCAL_WARPS-1:0] warp_long,
    input logic                      tag_avail,
    input logic [    LOAD_TAG_W-1:0] tag,
    input logic                      tag_held,
    input logic [   LOCAL_WARPS-1:0] tag_holder,

    // Pipe request ports showing valid high and ready low
    // Read only by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input logic alu_saturated,
    input logic sfu_saturated,
    input logic lsu_saturated,
    /* verilator lint_on UNUSEDSIGNAL */

    // Issue
    output logic                                   issue_valid,
    output logic   [    WARP_W-1:0]                issue_warp,
    output dec_t                                   issue_entry,
    output logic   [ NUM_LANES-1:0]                issue_mask,
    output logic                                   issue_to_coll,
    output logic                                   issue_elided,
    output logic                                   issue_taken,
    output logic                                   issue_fault,
    output fault_e                                 issue_fault_code,
    output logic   [    COLL_W-1:0]                issue_coll,
    output logic   [  NUM_SRCS-1:0]                issue_fwd,
    output logic   [  NUM_SRCS-1:0][ALU_TAG_W-1:0] issue_fwd_tag,
    output logic   [LOAD_TAG_W-1:0]                issue_load_tag,
    output logic                                   issue_chain,
    output logic   [ ALU_TAG_W-1:0]                issue_chain_tag,
    output stall_e                                 issue_stall,

    // Load tag reservation claim
    output logic                   tag_keep,
    output logic                   tag_claim,
    output logic [LOCAL_WARPS-1:0] tag_claimant,

    // Status
    output logic [LOCAL_WARPS-1:0] ready,
    output logic [LOCAL_WARPS-1:0] dep_ready_any
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned WAIT_W = 5;
  localparam int unsigned COUNT_W = $clog2(COLL_PER_SCHED + 1);
  localparam int unsigned COLL_BASE = SCHED * COLL_PER_SCHED;

  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;
  localparam logic [WAIT_W-1:0] WAIT_STARVE = WAIT_W'(STARVE_CYCLES);

  typedef struct packed {
    logic coll;
    logic sfu;
    logic lsu;
  } reserve_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic     [   LOCAL_WARPS-1:0]             last_q;
  logic     [   LOCAL_WARPS-1:0]             hold_q;
  logic     [   LOCAL_WARPS-1:0][WAIT_W-1:0] wait_q;
  reserve_t                                  reserve_q;
  logic     [   LOCAL_WARPS-1:0]             reserve_warp_q;
  logic     [   LOCAL_WARPS-1:0]             long_sfu_q;
  logic     [COLL_PER_SCHED-1:0]             follow_sfu_q;
  logic     [COLL_PER_SCHED-1:0]             follow_lsu_q;

  // ---------------------------------------------------------------------------
  // Shared resources
  // ---------------------------------------------------------------------------
  logic                                      coll_any;
  logic     [        COLL_W-1:0]             coll_pick;
  logic     [COLL_PER_SCHED-1:0]             coll_onehot;
  logic     [COLL_PER_SCHED-1:0]             sfu_place;
  logic     [COLL_PER_SCHED-1:0]             lsu_place;
  logic     [       COUNT_W-1:0]             sfu_count;
  logic     [       COUNT_W-1:0]             lsu_count;
  logic     [       COUNT_W-1:0]             long_count;
  logic                                      sfu_full;
  logic                                      lsu_full;
  logic                                      follower_held;

  always_comb begin
    coll_any    = |coll_free;
    coll_pick   = COLL_W'(COLL_BASE);
    coll_onehot = '0;
    for (int k = COLL_PER_SCHED - 1; k >= 0; k--) begin
      if (coll_free[k]) begin
        coll_pick   = COLL_W'(COLL_BASE + k);
        coll_onehot = COLL_PER_SCHED'(1) << k;
      end
    end
  end

  // A held follower takes a quota place of the pipe its older instruction waits for
  assign sfu_place = coll_sfu | (follow_sfu_q & ~coll_free);
  assign lsu_place = coll_lsu | (follow_lsu_q & ~coll_free);

  // SFU and LSU together always leave one collector to other work. A collector
  // that holds both places counts once against the cap.
  always_comb begin
    sfu_count  = '0;
    lsu_count  = '0;
    long_count = '0;
    for (int k = 0; k < COLL_PER_SCHED; k++) begin
      sfu_count  = sfu_count + COUNT_W'(sfu_place[k]);
      lsu_count  = lsu_count + COUNT_W'(lsu_place[k]);
      long_count = long_count + COUNT_W'(sfu_place[k] || lsu_place[k]);
    end
    sfu_full = sfu_count >= COUNT_W'(COLL_SFU_QUOTA) || long_count >= COUNT_W'(COLL_LONG_QUOTA);
    lsu_full = lsu_count >= COUNT_W'(COLL_LSU_QUOTA) || long_count >= COUNT_W'(COLL_LONG_QUOTA);
  end

  assign follower_held = |((follow_sfu_q | follow_lsu_q) & ~coll_free);

  // ---------------------------------------------------------------------------
  // Head classification
  // ---------------------------------------------------------------------------
  logic   [LOCAL_WARPS-1:0]                is_fault;
  logic   [LOCAL_WARPS-1:0]                is_ctrl;
  logic   [LOCAL_WARPS-1:0]                guard_zero;
  logic   [LOCAL_WARPS-1:0]                guard_only;
  logic   [LOCAL_WARPS-1:0]                coll_bound;
  logic   [LOCAL_WARPS-1:0]                needs_sfu;
  logic   [LOCAL_WARPS-1:0]                needs_lsu;
  logic   [LOCAL_WARPS-1:0]                needs_tag;
  logic   [LOCAL_WARPS-1:0]                behind_sfu;
  logic   [LOCAL_WARPS-1:0]                behind_lsu;
  logic   [LOCAL_WARPS-1:0]                wants_sfu;
  logic   [LOCAL_WARPS-1:0]                wants_lsu;
  logic   [LOCAL_WARPS-1:0]                ends_warp;
  fault_e [LOCAL_WARPS-1:0]                fault_code;
  logic   [LOCAL_WARPS-1:0][NUM_LANES-1:0] out_mask;

  always_comb begin
    for (int i = 0; i < LOCAL_WARPS; i++) begin
      is_fault[i]   = head_entry[i].fault != FAULT_NONE;
      is_ctrl[i]    = head_entry[i].iclass == CLASS_CTRL;
      guard_zero[i] = guard_mask[i] == '0;
      guard_only[i] = !is_fault[i] && (is_ctrl[i] || guard_zero[i]);
      coll_bound[i] = !is_fault[i] && !is_ctrl[i] && !guard_zero[i];
      needs_sfu[i]  = coll_bound[i] && head_entry[i].pipe == PIPE_SFU;
      needs_lsu[i]  = coll_bound[i] && head_entry[i].pipe == PIPE_LSU;
      needs_tag[i]  = coll_bound[i] && head_entry[i].iclass == CLASS_LOAD;

      // A selectable warp has at most one SFU or LSU instruction in a
      // collector, and it is the last one selected, so one bit names its pipe.
      behind_sfu[i] = warp_long[i] && long_sfu_q[i];
      behind_lsu[i] = warp_long[i] && !long_sfu_q[i];
      wants_sfu[i]  = needs_sfu[i] || (coll_bound[i] && behind_sfu[i]);
      wants_lsu[i]  = needs_lsu[i] || (coll_bound[i] && behind_lsu[i]);

      // NOP takes effect under any nonzero guard, other control needs all launch lanes
      if (is_fault[i]) begin
        fault_code[i] = head_entry[i].fault;
      end else if (is_ctrl[i] && head_entry[i].ctrl != CTRL_NOP && !guard_zero[i] &&
                   guard_mask[i] != launch_mask[i]) begin
        fault_code[i] = FAULT_DIVERGENT;
      end else begin
        fault_code[i] = FAULT_NONE;
      end

      ends_warp[i] = fault_code[i] != FAULT_NONE ||
          (is_ctrl[i] && !guard_zero[i] &&
           (head_entry[i].ctrl == CTRL_EXIT || head_entry[i].ctrl == CTRL_BAR));

      out_mask[i] = is_fault[i] ? launch_mask[i] : guard_mask[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Readiness
  // ---------------------------------------------------------------------------
  logic [LOCAL_WARPS-1:0] live;
  logic [LOCAL_WARPS-1:0] follow_wait;
  logic [LOCAL_WARPS-1:0] dep_ok;
  logic [LOCAL_WARPS-1:0] lack_coll;
  logic [LOCAL_WARPS-1:0] lack_sfu;
  logic [LOCAL_WARPS-1:0] lack_lsu;
  logic [LOCAL_WARPS-1:0] lack_tag;
  logic [LOCAL_WARPS-1:0] short_res;
  logic [LOCAL_WARPS-1:0] tag_out;
  logic [LOCAL_WARPS-1:0] coll_out;
  logic [LOCAL_WARPS-1:0] sfu_out;
  logic [LOCAL_WARPS-1:0] lsu_out;
  logic [LOCAL_WARPS-1:0] reserved_out;

  always_comb begin
    for (int i = 0; i < LOCAL_WARPS; i++) begin
      live[i] = active[i] && head_valid[i] && running[i] && !barrier[i] && !hold_q[i];

      // Waiting behind an older SFU or LSU instruction counts as a dependency
      follow_wait[i] = (warp_long[i] && follower_held) || (behind_sfu[i] && sfu_full) ||
          (behind_lsu[i] && lsu_full);

      if (is_fault[i]) dep_ok[i] = 1'b1;
      else if (guard_only[i]) dep_ok[i] = guard_ready[i];
      else dep_ok[i] = dep_ready[i] && !follow_wait[i];

      lack_coll[i] = coll_bound[i] && !coll_any;
      lack_sfu[i] = wants_sfu[i] && sfu_full;
      lack_lsu[i] = wants_lsu[i] && lsu_full;
      lack_tag[i] = needs_tag[i] && !tag_avail;
      short_res[i] = lack_coll[i] || lack_sfu[i] || lack_lsu[i] || lack_tag[i];

      // Resources reserved for another warp
      tag_out[i] = needs_tag[i] && tag_held && !tag_holder[i];
      coll_out[i] = coll_bound[i] && reserve_q.coll && !reserve_warp_q[i];
      sfu_out[i] = wants_sfu[i] && reserve_q.sfu && !reserve_warp_q[i];
      lsu_out[i] = wants_lsu[i] && reserve_q.lsu && !reserve_warp_q[i];
      reserved_out[i] = tag_out[i] || coll_out[i] || sfu_out[i] || lsu_out[i];
    end
  end

  assign dep_ready_any = live & dep_ok;
  assign ready         = issue_en ? (dep_ready_any & ~short_res & ~reserved_out) : '0;
  // ---------------------------------------------------------------------------
  // Priority relations
  // ---------------------------------------------------------------------------
  // Both matrices come from registers only, so they settle while the
  // scoreboard is still resolving dependencies.
  logic [LOCAL_WARPS-1:0]                  starving;
  logic [LOCAL_WARPS-1:0]                  saturated;
  logic [LOCAL_WARPS-1:0][LOCAL_WARPS-1:0] older_than;
  logic [LOCAL_WARPS-1:0][LOCAL_WARPS-1:0] saturated_first;
  logic [LOCAL_WARPS-1:0][LOCAL_WARPS-1:0] waited_longer;

  always_comb begin
    for (int i = 0; i < LOCAL_WARPS; i++) begin
      starving[i]  = wait_q[i] >= WAIT_STARVE;
      saturated[i] = wait_q[i] == WAIT_MAX;
    end
  end

  // One bit per pair of warps records which reached the top count first, so
  // a warp that waits there is not passed by warps that reach it later. Two
  // warps that reach it in the same cycle keep launch order.
  for (genvar a = 0; a < LOCAL_WARPS; a++) begin : g_saturated_row
    for (genvar b = 0; b < LOCAL_WARPS; b++) begin : g_saturated_col
      if (a < b) begin : g_pair
        logic first_q;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            first_q <= 1'b0;
          end else if (saturated[a] != saturated[b]) begin
            first_q <= saturated[a];
          end else if (!saturated[a]) begin
            first_q <= older[a][b];
          end
        end

        assign saturated_first[a][b] = first_q;
        assign saturated_first[b][a] = !first_q;
      end else if (a == b) begin : g_self
        assign saturated_first[a][b] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < LOCAL_WARPS; i++) begin
      for (int j = 0; j < LOCAL_WARPS; j++) begin
        older_than[i][j] = (i != j) && older[j][i];
        if (i == j) waited_longer[i][j] = 1'b0;
        else if (wait_q[j] != wait_q[i]) waited_longer[i][j] = wait_q[j] > wait_q[i];
        else if (saturated[i]) waited_longer[i][j] = saturated_first[j][i];
        else waited_longer[i][j] = older[j][i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  logic [LOCAL_WARPS-1:0] starve_ready;
  logic [LOCAL_WARPS-1:0] contender;
  logic [LOCAL_WARPS-1:0] override_pick;
  logic [LOCAL_WARPS-1:0] oldest_pick;
  logic [LOCAL_WARPS-1:0] greedy_pick;
  logic [LOCAL_WARPS-1:0] top;
  logic [LOCAL_WARPS-1:0] pick;

  assign starve_ready = starving & ready;
  assign contender    = starving & dep_ready_any;
  assign greedy_pick  = last_q & ready;

  always_comb begin
    for (int i = 0; i < LOCAL_WARPS; i++) begin
      override_pick[i] = starve_ready[i] && !(|(starve_ready & waited_longer[i]));
      oldest_pick[i]   = ready[i] && !(|(ready & older_than[i]));
      top[i]           = contender[i] && !(|(contender & waited_longer[i]));
    end
  end

  always_comb begin
    if (|starve_ready) pick = override_pick;
    else if (|greedy_pick) pick = greedy_pick;
    else pick = oldest_pick;
  end

  // ---------------------------------------------------------------------------
  // Issue outcome
  // ---------------------------------------------------------------------------
  fault_e sel_fault_code;
  logic   sel_coll_bound;
  logic   sel_elided;
  logic   sel_ends;

  always_comb begin
    issue_warp      = '0;
    issue_entry     = '0;
    issue_mask      = '0;
    issue_fwd       = '0;
    issue_fwd_tag   = '0;
    issue_chain     = 1'b0;
    issue_chain_tag = '0;
    sel_fault_code  = FAULT_NONE;
    sel_coll_bound  = 1'b0;
    sel_elided      = 1'b0;
    sel_ends        = 1'b0;
    for (int i = 0; i < LOCAL_WARPS; i++) begin
      if (pick[i]) begin
        issue_warp      = issue_warp | WARP_W'(i * NUM_SCHED + SCHED);
        issue_entry     = issue_entry | head_entry[i];
        issue_mask      = issue_mask | out_mask[i];
        issue_fwd       = issue_fwd | (sb_fwd[i] & {NUM_SRCS{coll_bound[i]}});
        issue_fwd_tag   = issue_fwd_tag | sb_fwd_tag[i];
        issue_chain     = issue_chain | (sb_chain[i] && coll_bound[i]);
        issue_chain_tag = issue_chain_tag | sb_chain_tag[i];
        sel_fault_code  = fault_e'(sel_fault_code | fault_code[i]);
        sel_coll_bound  = sel_coll_bound | coll_bound[i];
        sel_elided      = sel_elided | (!is_fault[i] && guard_zero[i]);
        sel_ends        = sel_ends | ends_warp[i];
      end
    end
  end

  assign issue_valid      = |pick;
  assign issue_fault      = issue_valid && sel_fault_code != FAULT_NONE;
  assign issue_fault_code = sel_fault_code;
  assign issue_to_coll    = issue_valid && sel_coll_bound;
  assign issue_elided     = issue_valid && sel_elided;
  assign issue_taken      = issue_valid && !issue_fault && !sel_coll_bound && !sel_elided;
  assign issue_coll       = coll_pick;
  assign issue_load_tag   = tag;

  // ---------------------------------------------------------------------------
  // Stall cause
  // ---------------------------------------------------------------------------
  logic [LOCAL_WARPS-1:0] bank_wait;
  logic [LOCAL_WARPS-1:0] coll_wait;
  logic [LOCAL_WARPS-1:0] short_wait;
  logic [LOCAL_WARPS-1:0] long_wait_any;
  logic [LOCAL_WARPS-1:0] barrier_wait;
  logic [LOCAL_WARPS-1:0] empty_wait;

  always_comb begin
    for (int i = 0; i < LOCAL_WARPS; i++) begin
      bank_wait[i] = dep_ready_any[i] && lack_coll[i] && !lack_sfu[i] && !lack_lsu[i] &&
          !lack_tag[i];
      coll_wait[i] = dep_ready_any[i] && coll_bound[i] && (short_res[i] || reserved_out[i]);
      short_wait[i] = live[i] && !dep_ok[i] && (guard_only[i] || !long_wait[i] || dep_ready[i]);
      long_wait_any[i] = (live[i] && coll_bound[i] && !dep_ready[i] && long_wait[i]) ||
          (demote[i] && running[i] && !barrier[i]);
      barrier_wait[i] = running[i] && barrier[i];
      empty_wait[i] = active[i] && running[i] && !barrier[i] && (!head_valid[i] || hold_q[i]);
    end
  end

  always_comb begin
    if (!issue_en) issue_stall = STALL_NO_WARP;
    else if (issue_valid && !issue_fault) issue_stall = STALL_NONE;
    else if (|bank_wait && |coll_conflict) issue_stall = STALL_BANK;
    else if (|coll_wait) issue_stall = STALL_COLLECTOR;
    else if (|short_wait) issue_stall = STALL_SHORT;
    else if (|long_wait_any) issue_stall = STALL_LONG;
    else if (|barrier_wait) issue_stall = STALL_BARRIER;
    else if (|empty_wait) issue_stall = STALL_EMPTY;
    else issue_stall = STALL_NO_WARP;
  end

  // ---------------------------------------------------------------------------
  // Reservations for the longest-waiting starving warp
  // ---------------------------------------------------------------------------
  // Reservations are registered and apply from the next cycle. A collector is
  // reserved only when it is the one thing the warp lacks, because a collector
  // kept for a warp that still waits for a tag or a quota place idles the pipes.
  reserve_t                   reserve_d;
  logic     [LOCAL_WARPS-1:0] top_waiting;
  logic     [LOCAL_WARPS-1:0] miss_coll;
  logic     [LOCAL_WARPS-1:0] miss_sfu;
  logic     [LOCAL_WARPS-1:0] miss_lsu;
  logic     [LOCAL_WARPS-1:0] miss_tag;

  assign top_waiting = top & ~ready;

  // Missing resources, counting those reserved for another warp
  always_comb begin
    for (int i = 0; i < LOCAL_WARPS; i++) begin
      miss_coll[i] = lack_coll[i] || coll_out[i];
      miss_sfu[i]  = lack_sfu[i] || sfu_out[i];
      miss_lsu[i]  = lack_lsu[i] || lsu_out[i];
      miss_tag[i]  = lack_tag[i] || tag_out[i];
    end
  end

  always_comb begin
    reserve_d.coll = |(top & miss_coll & ~miss_sfu & ~miss_lsu & ~miss_tag);
    reserve_d.sfu  = |(top & miss_sfu);
    reserve_d.lsu  = |(top & miss_lsu);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserve_q      <= '0;
      reserve_warp_q <= '0;
    end else begin
      reserve_q      <= reserve_d;
      reserve_warp_q <= (reserve_d != '0) ? top : '0;
    end
  end

  // The tag reservation is kept block-wide by the issue stage. It is claimed
  // and kept only while no tag is offered to the top warp, so a free tag is
  // held at most one cycle for a warp that waits for a collector or a place.
  assign tag_keep     = |(top_waiting & needs_tag & lack_tag & tag_holder);
  assign tag_claim    = |(top_waiting & needs_tag & lack_tag);
  assign tag_claimant = top_waiting;

  // ---------------------------------------------------------------------------
  // Followers of SFU and LSU instructions
  // ---------------------------------------------------------------------------
  // A follower is an instruction selected while an older SFU or LSU instruction
  // of its warp was still in a collector. Only one may be held at a time, and
  // it counts against the quota of that older instruction's pipe.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      follow_sfu_q <= '0;
      follow_lsu_q <= '0;
    end else begin
      for (int k = 0; k < COLL_PER_SCHED; k++) begin
        if (issue_to_coll && coll_onehot[k]) begin
          follow_sfu_q[k] <= |(pick & behind_sfu);
          follow_lsu_q[k] <= |(pick & behind_lsu);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      long_sfu_q <= '0;
    end else begin
      for (int i = 0; i < LOCAL_WARPS; i++) begin
        if (pick[i] && (needs_sfu[i] || needs_lsu[i])) long_sfu_q[i] <= needs_sfu[i];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Greedy warp, control hold and wait counters
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= '0;
      hold_q <= '0;
    end else begin
      if (issue_valid) last_q <= pick;
      hold_q <= sel_ends ? pick : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int i = 0; i < LOCAL_WARPS; i++) begin
        if (pick[i] || !active[i]) wait_q[i] <= '0;
        else if (dep_ready_any[i] && wait_q[i] != WAIT_MAX) wait_q[i] <= wait_q[i] + 1'b1;
      end
    end
  end

endmodule
