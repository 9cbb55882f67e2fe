// =============================================================================
// mws_lifecycle_checker.sv
// Assertions on warp slots, barriers and completion
// =============================================================================

module mws_lifecycle_checker
  import mws_pkg::*;
#(
    parameter  int unsigned NUM_SCHED = 1,
    localparam int unsigned COUNT_W   = WG_SIZE_W
) (
    input logic clk,
    input logic rst_n,

    // Ports of the unit
    input logic                 launch_valid,
    input logic                 launch_ready,
    input logic [     WG_W-1:0] launch_wg,
    input logic [WG_SIZE_W-1:0] launch_wg_size,
    input logic [     PC_W-1:0] launch_pc,
    input logic [NUM_LANES-1:0] launch_mask,
    input logic                 done_valid,
    input logic                 done_ready,
    input logic [     WG_W-1:0] done_wg,
    input logic                 done_fault,
    input logic [NUM_WARPS-1:0] warp_busy,
    input logic [NUM_WARPS-1:0] fetch_pending,
    input logic [   WARP_W-1:0] launch_slot,

    mws_issue_if.sink      issue,
    mws_wb_if.sink         wb,
    mws_sb_if.sink         sb,
    mws_launch_if.source   launch,
    mws_warp_if.lifecycle  warps,
    mws_fault_if.lifecycle fault,

    // Internal state
    input logic [NUM_WARPS-1:0][        1:0] state,
    input logic [NUM_WARPS-1:0]              arrived,
    input logic [NUM_WARPS-1:0]              finished,
    input logic [NUM_WARPS-1:0][   WG_W-1:0] warp_wg,
    input logic [NUM_WARPS-1:0]              record_valid,
    input logic [NUM_WARPS-1:0]              free_now,
    input logic [NUM_WARPS-1:0]              push_want,
    input logic [NUM_WARPS-1:0]              push_grant,
    input logic [   NUM_WG-1:0]              group_open,
    input logic [   NUM_WG-1:0][COUNT_W-1:0] group_expected,
    input logic [   NUM_WG-1:0][COUNT_W-1:0] group_launched,
    input logic [   NUM_WG-1:0][COUNT_W-1:0] group_arrived,
    input logic [   NUM_WG-1:0][COUNT_W-1:0] group_finished,
    input logic [   NUM_WG-1:0][COUNT_W-1:0] group_drained,
    input logic [   NUM_WG-1:0]              group_release
);

  localparam logic [1:0] WARP_FREE = 2'd0;
  localparam logic [1:0] WARP_RUNNING = 2'd1;
  localparam logic [1:0] WARP_WAITING = 2'd2;
  localparam logic [1:0] WARP_DRAINING = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic [COUNT_W-1:0] count_ones(input logic [NUM_WARPS-1:0] bits);
    logic [COUNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < NUM_WARPS; i++) begin
      total = total + COUNT_W'(bits[i]);
    end
    return total;
  endfunction

  logic launch_fire;

  assign launch_fire = launch_valid && launch_ready;

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !launch_ready && !done_valid && !launch.start)
  else $error("lifecycle: ready or valid high in reset");

  a_ready_after_reset :
  assert property (disable iff (1'b0) !rst_n ##1 rst_n |-> launch_ready)
  else $error("lifecycle: launch_ready low in the first cycle after reset");

  // ===========================================================================
  // Launch port
  // ===========================================================================
  a_launch_hold :
  assert property (launch_valid && !launch_ready |=> launch_valid && $stable(
      {launch_wg, launch_wg_size, launch_pc, launch_mask}
  ))
  else $error("lifecycle: launch request dropped or changed before the transfer");

  // Only the launch that opens a workgroup carries its size
  a_launch_size :
  assert property (launch_valid && !group_open[launch_wg]
                   |-> launch_wg_size >= 1 && launch_wg_size <= WG_SIZE_W'(NUM_WARPS))
  else $error("lifecycle: launch_wg_size %0d out of range", launch_wg_size);

  a_launch_count :
  assert property (launch_fire && group_open[launch_wg]
                   |-> group_launched[launch_wg] < group_expected[launch_wg])
  else $error("lifecycle: workgroup %0d launched more warps than expected", launch_wg);

  a_launch_idle_index :
  assert property (launch_fire |-> !(done_valid && done_ready && done_wg == launch_wg))
  else $error("lifecycle: workgroup %0d reused in its completion cycle", launch_wg);

  a_ready_free_slot :
  assert property (rst_n |-> launch_ready == !(&warps.occupied))
  else $error("lifecycle: launch_ready does not follow the free slots");

  a_slot_free :
  assert property (launch_fire |-> !warps.occupied[launch_slot])
  else $error("lifecycle: launch into occupied slot %0d", launch_slot);

  a_start_match :
  assert property (launch.start == (launch_fire && launch_mask != '0)
                   && (!launch.start || launch.warp == launch_slot))
  else $error("lifecycle: start pulse does not match the launch");

  a_slot_taken :
  assert property (launch_fire |=> warps.occupied[$past(launch_slot)])
  else $error("lifecycle: launched slot not occupied");

  // ===========================================================================
  // Completion port
  // ===========================================================================
  a_done_hold :
  assert property (done_valid && !done_ready |=> done_valid && $stable({done_wg, done_fault}))
  else $error("lifecycle: completion offer dropped or changed before the transfer");

  a_done_complete :
  assert property (done_valid |-> group_open[done_wg]
                   && group_drained[done_wg] == group_expected[done_wg])
  else $error("lifecycle: workgroup %0d offered before it completed", done_wg);

  // ===========================================================================
  // Events
  // ===========================================================================
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sched
    a_issue_running :
    assert property (issue.valid[s] |-> state[issue.warp[s]] == WARP_RUNNING)
    else $error("lifecycle: scheduler %0d issued for warp %0d, not running", s, issue.warp[s]);

    a_issue_owner :
    assert property (issue.valid[s] && NUM_SCHED > 1 |-> issue.warp[s][0] == s[0])
    else $error("lifecycle: scheduler %0d issued for warp %0d of the other half", s, issue.warp[s]);
  end

  a_load_error_occupied :
  assert property (wb.lderr_valid |-> warps.occupied[wb.lderr_warp])
  else $error("lifecycle: load error for free slot %0d", wb.lderr_warp);

  // The drain rule leans on this: a warp never frees its slot in the cycle of
  // its own load error.
  a_load_error_pending :
  assert property (wb.lderr_valid |-> !sb.clear[wb.lderr_warp])
  else $error("lifecycle: load error for warp %0d with a clear scoreboard", wb.lderr_warp);

  // ===========================================================================
  // Per-warp state
  // ===========================================================================
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    a_flags :
    assert property (
        warps.occupied[w] == (state[w] != WARP_FREE)
        && warps.running[w] == (state[w] == WARP_RUNNING || state[w] == WARP_WAITING)
        && warps.barrier[w] == (state[w] == WARP_WAITING)
        && warps.halted[w] == (state[w] == WARP_DRAINING))
    else $error("lifecycle: warp %0d status flags disagree with its state", w);

    a_release_all :
    assert property (group_release[warp_wg[w]] && state[w] == WARP_WAITING |-> arrived[w])
    else $error("lifecycle: barrier released while warp %0d had not arrived", w);

    a_arrived_waiting :
    assert property (arrived[w] |-> state[w] == WARP_WAITING || state[w] == WARP_DRAINING)
    else $error("lifecycle: warp %0d arrived outside a barrier", w);

    a_free_drained :
    assert property (free_now[w] |-> state[w] == WARP_DRAINING && !warp_busy[w] && sb.clear[w]
                     && !fetch_pending[w])
    else $error("lifecycle: warp %0d freed before it drained", w);

    a_free_record :
    assert property (free_now[w] && record_valid[w] |-> push_grant[w])
    else $error("lifecycle: warp %0d freed with its record held", w);

    a_free_next :
    assert property (free_now[w] |=> state[w] == WARP_FREE)
    else $error("lifecycle: warp %0d not freed", w);

    a_record_kept :
    assert property (record_valid[w] && !push_grant[w] |=> record_valid[w])
    else $error("lifecycle: record of warp %0d lost", w);
  end

  // ===========================================================================
  // Launch order
  // ===========================================================================
  logic age_error;

  always_comb begin
    age_error = 1'b0;
    for (int i = 0; i < NUM_WARPS; i++) begin
      for (int j = 0; j < NUM_WARPS; j++) begin
        if (warps.occupied[i] && warps.occupied[j]) begin
          if (i == j && warps.older[i][j]) begin
            age_error = 1'b1;
          end
          if (i != j && (warps.older[i][j] == warps.older[j][i])) begin
            age_error = 1'b1;
          end
        end
      end
    end
  end

  a_age_order :
  assert property (!age_error)
  else $error("lifecycle: launch age matrix is not a strict order");

  a_youngest :
  assert property (launch_fire |=> (warps.older[$past(launch_slot)] == '0))
  else $error("lifecycle: new warp is older than another");

  // ===========================================================================
  // Workgroup counts
  // ===========================================================================
  for (genvar g = 0; g < NUM_WG; g++) begin : g_group
    logic [NUM_WARPS-1:0] member;

    for (genvar w = 0; w < NUM_WARPS; w++) begin : g_member
      assign member[w] = warps.occupied[w] && (warp_wg[w] == WG_W'(g));
    end

    a_idle_empty :
    assert property (!group_open[g] |-> member == '0)
    else $error("lifecycle: idle workgroup %0d holds warps", g);

    a_launched :
    assert property (group_open[g] |-> group_launched[g] == group_drained[g] + count_ones(
        member
    ) && group_launched[g] <= group_expected[g])
    else $error("lifecycle: workgroup %0d launch count wrong", g);

    a_arrived :
    assert property (group_open[g] |-> group_arrived[g] == count_ones(member & arrived))
    else $error("lifecycle: workgroup %0d arrived count wrong", g);

    a_finished :
    assert property (group_open[g] |-> group_finished[g] == group_drained[g] + count_ones(
        member & finished
    ))
    else $error("lifecycle: workgroup %0d finished count wrong", g);
  end

  // ===========================================================================
  // Fault push
  // ===========================================================================
  a_push_held :
  assert property (fault.push_valid && !fault.push_ready |=> fault.push_valid)
  else $error("lifecycle: fault push withdrawn");

  a_push_code :
  assert property (fault.push_valid |-> fault.push_rec.code != FAULT_NONE
                   && record_valid[fault.push_rec.warp])
  else $error("lifecycle: push of an empty record");

  a_push_one :
  assert property ($onehot0(push_grant))
  else $error("lifecycle: more than one record pushed");

  a_push_grant_ready :
  assert property ((push_grant & ~push_want) == '0)
  else $error("lifecycle: record pushed before its warp drained");

  // Pushes of other records while one is ready, at most one per other slot
  logic [NUM_WARPS-1:0][WARP_W:0] passed_over;
  logic                           lower_waits;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (!push_want[w] || push_grant[w]) passed_over[w] <= '0;
        else if (|push_grant) passed_over[w] <= passed_over[w] + 1'b1;
      end
    end
  end

  always_comb begin
    lower_waits = 1'b0;
    for (int w = 1; w < NUM_WARPS; w++) begin
      if (push_grant[w] && (|(push_want & ((NUM_WARPS'(1) << w) - 1'b1)))) lower_waits = 1'b1;
    end
  end

  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_push_fair
    a_push_fair :
    assert property (passed_over[w] < (WARP_W + 1)'(NUM_WARPS))
    else $error("lifecycle: record of warp %0d passed over by every other slot", w);
  end

  c_push_past_lower :
  cover property (lower_waits);

endmodule
