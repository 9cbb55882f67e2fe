// =============================================================================
// mws_issue_checker.sv
// Assertions on one issue scheduler
// =============================================================================

module mws_issue_checker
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

    input logic [   LOCAL_WARPS-1:0] head_valid,
    input logic [   LOCAL_WARPS-1:0] active,
    input logic [   LOCAL_WARPS-1:0] ready,
    input logic [   LOCAL_WARPS-1:0] dep_ready_any,
    input logic [   LOCAL_WARPS-1:0] pick,
    input logic [   LOCAL_WARPS-1:0] starving,
    input logic [   LOCAL_WARPS-1:0] last_q,
    input logic [COLL_PER_SCHED-1:0] coll_free,
    input logic [   LOCAL_WARPS-1:0] warp_long,
    input logic [   LOCAL_WARPS-1:0] behind_sfu,
    input logic [   LOCAL_WARPS-1:0] behind_lsu,
    input logic [COLL_PER_SCHED-1:0] follow_sfu_q,
    input logic [COLL_PER_SCHED-1:0] follow_lsu_q,
    input logic [COLL_PER_SCHED-1:0] sfu_place,
    input logic [COLL_PER_SCHED-1:0] lsu_place,
    input logic                      tag_avail,
    input logic                      tag_held,
    input logic [   LOCAL_WARPS-1:0] tag_holder,
    input logic [   LOCAL_WARPS-1:0] live,
    input logic [   LOCAL_WARPS-1:0] dep_ready,
    input logic [   LOCAL_WARPS-1:0] coll_bound,
    input logic [   LOCAL_WARPS-1:0] follow_wait,
    input logic [   LOCAL_WARPS-1:0] top,
    input logic [   LOCAL_WARPS-1:0] needs_sfu,
    input logic [   LOCAL_WARPS-1:0] needs_lsu,
    input logic [   LOCAL_WARPS-1:0] needs_tag,
    input logic [   LOCAL_WARPS-1:0] lack_tag,
    input logic [   LOCAL_WARPS-1:0] miss_coll,
    input logic                      alu_saturated,
    input logic                      sfu_saturated,
    input logic                      lsu_saturated,

    input logic                   issue_valid,
    input logic   [   WARP_W-1:0] issue_warp,
    // Only the class fields of the entry are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input dec_t                   issue_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic   [NUM_LANES-1:0] issue_mask,
    input logic                   issue_to_coll,
    input logic                   issue_elided,
    input logic                   issue_taken,
    input logic                   issue_fault,
    input fault_e                 issue_fault_code,
    input logic   [   COLL_W-1:0] issue_coll,
    input stall_e                 issue_stall
);

  localparam int unsigned COLL_BASE = SCHED * COLL_PER_SCHED;
  localparam int unsigned LOCAL_COLL_W = $clog2(COLL_PER_SCHED);
  localparam int unsigned ISSUE_BOUND = 16;
  localparam int unsigned AGE_W = $clog2(ISSUE_BOUND + 1);
  localparam int unsigned READY_BOUND = 16;
  localparam int unsigned READY_W = $clog2(READY_BOUND);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  a_pick_onehot :
  assert property ($onehot0(pick))
  else $error("issue %0d: more than one warp selected", SCHED);

  a_issue_is_pick :
  assert property (issue_valid == (pick != '0))
  else $error("issue %0d: valid does not match the selection", SCHED);

  a_issued_ready :
  assert property (issue_valid |-> (pick & ready) == pick)
  else $error("issue %0d: warp %0d issued while not ready", SCHED, issue_warp);

  a_ready_active :
  assert property ((ready & ~(active & head_valid & dep_ready_any)) == '0)
  else $error("issue %0d: ready warp without an active head", SCHED);

  a_issue_disabled :
  assert property (!issue_en |-> !issue_valid && issue_stall == STALL_NO_WARP)
  else $error("issue %0d: issue while disabled", SCHED);

  a_warp_owned :
  assert property (issue_valid && NUM_SCHED > 1 |-> issue_warp[0] == SCHED[0])
  else $error("issue %0d: warp %0d belongs to the other scheduler", SCHED, issue_warp);

  // Greedy warp keeps the slot unless a starving warp is ready
  a_greedy :
  assert property ((last_q & ready) != '0 && (starving & ready) == '0 |-> pick == (last_q & ready))
  else $error("issue %0d: greedy warp lost without a starving warp", SCHED);

  a_starving_first :
  assert property ((starving & ready) != '0 |-> (pick & starving) != '0)
  else $error("issue %0d: starving warp overridden", SCHED);

  // ---------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------
  a_outcome_onehot :
  assert property (issue_valid |-> $onehot({issue_to_coll, issue_elided, issue_taken, issue_fault}))
  else $error("issue %0d: outcome flags not one-hot", SCHED);

  a_outcome_idle :
  assert property (!issue_valid |-> !(issue_to_coll || issue_elided || issue_taken || issue_fault))
  else $error("issue %0d: outcome without issue", SCHED);

  a_fault_code :
  assert property (issue_valid |-> issue_fault == (issue_fault_code != FAULT_NONE))
  else $error("issue %0d: fault flag and code disagree", SCHED);

  a_elided_mask :
  assert property (issue_elided |-> issue_mask == '0)
  else $error("issue %0d: elided with a nonzero guard mask", SCHED);

  a_taken_ctrl :
  assert property (issue_taken |-> issue_entry.iclass == CLASS_CTRL)
  else $error("issue %0d: taken outcome for a non-control entry", SCHED);

  a_stall_none :
  assert property (issue_en |-> (issue_stall == STALL_NONE) == (issue_valid && !issue_fault))
  else $error("issue %0d: stall cause in an issue cycle", SCHED);

  // ---------------------------------------------------------------------------
  // Resources
  // ---------------------------------------------------------------------------
  a_coll_owned :
  assert property (issue_to_coll |-> (int'(issue_coll) >> LOCAL_COLL_W) == int'(SCHED))
  else $error("issue %0d: collector %0d of another scheduler", SCHED, issue_coll);

  a_coll_free :
  assert property (issue_to_coll |-> coll_free[LOCAL_COLL_W'(issue_coll-COLL_W'(COLL_BASE))])
  else $error("issue %0d: collector %0d not free", SCHED, issue_coll);

  // A held follower takes a place of the pipe its older instruction waits for
  a_sfu_quota :
  assert property (issue_to_coll && (issue_entry.pipe == PIPE_SFU || (pick & behind_sfu) != '0)
                   |-> $countones(
      sfu_place
  ) < COLL_SFU_QUOTA)
  else $error("issue %0d: SFU quota exceeded", SCHED);

  a_lsu_quota :
  assert property (issue_to_coll && (issue_entry.pipe == PIPE_LSU || (pick & behind_lsu) != '0)
                   |-> $countones(
      lsu_place
  ) < COLL_LSU_QUOTA)
  else $error("issue %0d: LSU quota exceeded", SCHED);

  // A collector holding both places counts once
  a_long_cap :
  assert property (issue_to_coll && (issue_entry.pipe == PIPE_SFU || issue_entry.pipe == PIPE_LSU ||
                                     (pick & warp_long) != '0)
                   |-> $countones(
      sfu_place | lsu_place
  ) < COLL_LONG_QUOTA)
  else $error("issue %0d: SFU and LSU places exceed the cap", SCHED);

  a_long_places :
  assert property ($countones(sfu_place | lsu_place) <= COLL_LONG_QUOTA)
  else $error("issue %0d: every collector takes an SFU or LSU place", SCHED);

  a_load_tag :
  assert property (issue_to_coll && issue_entry.iclass == CLASS_LOAD |-> tag_avail)
  else $error("issue %0d: load issued without a tag", SCHED);

  a_tag_reserved :
  assert property (issue_to_coll && issue_entry.iclass == CLASS_LOAD && tag_held |->
                   (pick & tag_holder) != '0)
  else $error("issue %0d: load took a tag reserved for another warp", SCHED);

  // A reservation is claimed only while no tag is offered to the scheduler
  a_tag_claim_exhausted :
  assert property ((tag_holder & ~$past(tag_holder)) != '0 |-> !$past(tag_avail))
  else $error("issue %0d: tag reservation claimed while a tag was offered", SCHED);

  // A top holder that is offered no tag keeps the reservation
  a_tag_kept :
  assert property ((tag_holder & top & needs_tag & ~pick) != '0 && !tag_avail |=>
                   tag_holder == $past(
      tag_holder
  ))
  else $error("issue %0d: tag reservation ended while no tag was offered", SCHED);

  // A holder offered a tag takes it or lets the reservation go
  a_tag_hold_brief :
  assert property (issue_en && tag_avail && (tag_holder & ~pick) != '0 |=> (tag_holder & $past(
      tag_holder
  )) == '0)
  else $error("issue %0d: reservation kept a free tag for a warp that did not take it", SCHED);

  a_tag_holder_onehot :
  assert property ($onehot0(tag_holder))
  else $error("issue %0d: tag reserved for more than one warp", SCHED);

  // One follower of an SFU or LSU instruction at a time
  a_follower_alone :
  assert property (issue_to_coll && (pick & warp_long) != '0 |->
                   ((follow_sfu_q | follow_lsu_q) & ~coll_free) == '0)
  else $error("issue %0d: second follower of an SFU or LSU instruction", SCHED);

  // ---------------------------------------------------------------------------
  // Control outcome hold
  // ---------------------------------------------------------------------------
  logic ends_warp;

  assign ends_warp = issue_fault ||
      (issue_taken && (issue_entry.ctrl == CTRL_EXIT || issue_entry.ctrl == CTRL_BAR));

  a_hold_after_end :
  assert property (ends_warp |=> !(issue_valid && issue_warp == $past(issue_warp)))
  else $error("issue %0d: warp %0d issued right after exit, barrier or fault", SCHED, issue_warp);

  // ---------------------------------------------------------------------------
  // Issue bound
  // ---------------------------------------------------------------------------
  // The window counts the cycles a warp stays dependency-ready and unselected.
  // It restarts on a saturated resource of the head: its pipe port refusing a
  // request, no tag offered for a load, no collector free for it, or no place
  // left by the quota or the cap for a pipe it needs, itself or as a follower.
  // A free place or tag reserved for another warp does not restart it. A wait
  // behind the follower rule restarts it too, as the bound exempts it.
  logic                              sfu_limit;
  logic                              lsu_limit;
  logic [LOCAL_WARPS-1:0]            place_sfu;
  logic [LOCAL_WARPS-1:0]            place_lsu;
  logic [LOCAL_WARPS-1:0]            behind_wait;
  logic [LOCAL_WARPS-1:0]            saturated;
  logic [LOCAL_WARPS-1:0]            exempt;
  logic [LOCAL_WARPS-1:0][AGE_W-1:0] bound_age;

  assign sfu_limit = $countones(sfu_place) >= COLL_SFU_QUOTA ||
      $countones(sfu_place | lsu_place) >= COLL_LONG_QUOTA;
  assign lsu_limit = $countones(lsu_place) >= COLL_LSU_QUOTA ||
      $countones(sfu_place | lsu_place) >= COLL_LONG_QUOTA;
  assign place_sfu = needs_sfu | (coll_bound & behind_sfu);
  assign place_lsu = needs_lsu | (coll_bound & behind_lsu);

  always_comb begin
    for (int i = 0; i < LOCAL_WARPS; i++) begin
      saturated[i] = (needs_sfu[i] && sfu_saturated) || (needs_lsu[i] && lsu_saturated) ||
          (needs_tag[i] && lack_tag[i]) || miss_coll[i] || (place_sfu[i] && sfu_limit) ||
          (place_lsu[i] && lsu_limit) ||
          (coll_bound[i] && !needs_sfu[i] && !needs_lsu[i] && alu_saturated);
    end
  end

  assign behind_wait = live & dep_ready & coll_bound & follow_wait;
  assign exempt      = {LOCAL_WARPS{!issue_en}} | saturated | behind_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_age <= '0;
    end else begin
      for (int i = 0; i < LOCAL_WARPS; i++) begin
        if (pick[i] || !dep_ready_any[i] || exempt[i]) bound_age[i] <= '0;
        else if (bound_age[i] < AGE_W'(ISSUE_BOUND)) bound_age[i] <= bound_age[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < LOCAL_WARPS; i++) begin : g_bound
    a_issue_bound :
    assert property (dep_ready_any[i] && !exempt[i] && bound_age[i] == AGE_W'(ISSUE_BOUND) |->
                     pick[i])
    else $error("issue %0d: local warp %0d waited %0d cycles", SCHED, i, ISSUE_BOUND);
  end

  // ---------------------------------------------------------------------------
  // Ready-cycle bound
  // ---------------------------------------------------------------------------
  // Cycles in which the warp lacks a resource, or ISSUE_EN is 0 and clears
  // ready, neither count nor restart the count. The wait count of the
  // scheduler runs through them, so this bound needs no exemption.
  logic [LOCAL_WARPS-1:0][READY_W-1:0] ready_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_age <= '0;
    end else begin
      for (int i = 0; i < LOCAL_WARPS; i++) begin
        if (pick[i] || !dep_ready_any[i]) ready_age[i] <= '0;
        else if (ready[i] && ready_age[i] < READY_W'(READY_BOUND - 1))
          ready_age[i] <= ready_age[i] + 1'b1;
      end
    end
  end

  for (genvar i = 0; i < LOCAL_WARPS; i++) begin : g_ready
    a_ready_bound :
    assert property (ready[i] && ready_age[i] == READY_W'(READY_BOUND - 1) |-> pick[i])
    else
      $error("issue %0d: local warp %0d not selected in %0d ready cycles", SCHED, i, READY_BOUND);
  end

endmodule
