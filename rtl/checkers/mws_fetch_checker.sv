// =============================================================================
// mws_fetch_checker.sv
// Assertions for fetch and the instruction cache port
// =============================================================================

module mws_fetch_checker
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED  = 1,
    parameter int unsigned PARK_SLOTS = 2
) (
    input logic clk,
    input logic rst_n,

    // Instruction cache
    input logic              ic_req_valid,
    input logic              ic_req_ready,
    input logic [  PC_W-1:0] ic_req_addr,
    input logic [WARP_W-1:0] ic_req_warp,
    input logic              ic_rsp_valid,
    input logic [WARP_W-1:0] ic_rsp_warp,

    // Neighbours
    input logic                             launch_start,
    input logic [   WARP_W-1:0]             launch_warp,
    input logic [NUM_SCHED-1:0]             issue_valid,
    input logic [NUM_SCHED-1:0][WARP_W-1:0] issue_warp,
    input logic [NUM_SCHED-1:0]             issue_taken,
    input dec_t [NUM_SCHED-1:0]             issue_entry,
    input logic [NUM_WARPS-1:0]             running,
    input logic [NUM_WARPS-1:0]             active,
    input logic                             push_valid,
    input logic [   WARP_W-1:0]             push_warp,

    // Internal state
    input logic [ NUM_WARPS-1:0]             pending,
    input logic [ NUM_WARPS-1:0]             buffer_empty,
    input logic [ NUM_WARPS-1:0]             buffer_pair,
    input logic [ NUM_WARPS-1:0]             plain_single,
    input logic [ NUM_SCHED-1:0]             late_hit,
    input logic                              use_late,
    input logic                              grant_valid,
    input logic [    WARP_W-1:0]             grant_warp,
    input logic [PARK_SLOTS-1:0]             park_valid,
    input logic [PARK_SLOTS-1:0][WARP_W-1:0] park_warp
);

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0] in_flight;
  logic                 was_stalled;
  logic [     PC_W-1:0] stalled_addr;
  logic [   WARP_W-1:0] stalled_warp;
  logic                 transfer;
  logic [NUM_WARPS-1:0] running_q;

  logic [PARK_SLOTS-1:0]             park_ready;
  logic [PARK_SLOTS-1:0]             park_pushed;
  logic [PARK_SLOTS-1:0]             park_filled;
  logic [PARK_SLOTS-1:0]             park_valid_q;
  logic [PARK_SLOTS-1:0][WARP_W-1:0] park_warp_q;
  logic                              older_slot;
  logic                              older_slot_q;

  assign transfer = ic_req_valid && ic_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight   <= '0;
      was_stalled <= 1'b0;
    end else begin
      was_stalled  <= ic_req_valid && !ic_req_ready;
      running_q    <= running;
      stalled_addr <= ic_req_addr;
      stalled_warp <= ic_req_warp;
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (transfer && ic_req_warp == WARP_W'(w)) begin
          in_flight[w] <= 1'b1;
        end else if (ic_rsp_valid && ic_rsp_warp == WARP_W'(w)) begin
          in_flight[w] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Request port
  // ---------------------------------------------------------------------------
  a_req_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ic_req_valid);

  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    was_stalled |-> ic_req_valid && ic_req_addr == stalled_addr && ic_req_warp == stalled_warp);

  a_req_pair_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) ic_req_valid |-> !ic_req_addr[0]);

  a_req_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) transfer |-> !in_flight[ic_req_warp]);

  // The request is granted one cycle before it reaches the port.
  a_req_from_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid |=> ic_req_valid && !was_stalled && ic_req_warp == $past(
      grant_warp
  ));

  a_req_granted :
  assert property (@(posedge clk) disable iff (!rst_n) ic_req_valid && !was_stalled |-> $past(
      grant_valid
  ));

  a_req_running_warp :
  assert property (@(posedge clk) disable iff (!rst_n)
    ic_req_valid && !was_stalled |-> running_q[ic_req_warp]);

  a_req_pending :
  assert property (@(posedge clk) disable iff (!rst_n) ic_req_valid |-> pending[ic_req_warp]);

  // ---------------------------------------------------------------------------
  // Response port
  // ---------------------------------------------------------------------------
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ic_rsp_valid |-> in_flight[ic_rsp_warp]);

  a_push_running :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> running[push_warp]);

  // With the park idle, a response to a running warp with an empty buffer
  // is pushed at once.
  a_rsp_push_direct :
  assert property (@(posedge clk) disable iff (!rst_n)
    ic_rsp_valid && running[ic_rsp_warp] && buffer_empty[ic_rsp_warp] && park_valid == '0
    |-> push_valid && push_warp == ic_rsp_warp);

  a_rsp_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
    ic_rsp_valid && !running[ic_rsp_warp] |-> !(push_valid && push_warp == ic_rsp_warp));

  // ---------------------------------------------------------------------------
  // Park
  // ---------------------------------------------------------------------------
  // A slot is filled when it turns valid or changes warp. A refill in the
  // cycle a slot leaves always brings another warp, because a parked warp has
  // no fetch in flight (a_park_not_flying).
  always_comb begin
    older_slot = older_slot_q;
    for (int k = 0; k < PARK_SLOTS; k++) begin
      park_ready[k]  = park_valid[k] && running[park_warp[k]] && buffer_empty[park_warp[k]];
      park_pushed[k] = park_valid[k] && push_valid && push_warp == park_warp[k];
      park_filled[k] = park_valid[k] && (!park_valid_q[k] || park_warp[k] != park_warp_q[k]);
      if (park_filled[k]) older_slot = !1'(k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_valid_q <= '0;
      older_slot_q <= 1'b0;
    end else begin
      park_valid_q <= park_valid;
      park_warp_q  <= park_warp;
      older_slot_q <= older_slot;
    end
  end

  for (genvar k = 0; k < PARK_SLOTS; k++) begin : g_park
    a_park_pending :
    assert property (@(posedge clk) disable iff (!rst_n) park_valid[k] |-> pending[park_warp[k]]);

    a_park_not_flying :
    assert property (@(posedge clk) disable iff (!rst_n) park_valid[k] |-> !in_flight[park_warp[k]]);

    // A ready slot pushes unless the other slot is ready and older.
    a_park_leaves :
    assert property (@(posedge clk) disable iff (!rst_n)
      park_ready[k] && !(&park_ready && older_slot != 1'(k)) |-> park_pushed[k]);

    // A ready slot passed over keeps its response, which is pushed in the
    // next cycle unless its warp has left meanwhile.
    a_park_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      park_ready[k] && !park_pushed[k]
      |=> park_valid[k] && park_warp[k] == $past(park_warp[k]) &&
          (park_pushed[k] || !running[park_warp[k]]));

    c_park_push :
    cover property (@(posedge clk) disable iff (!rst_n) park_pushed[k]);

    c_park_older_first :
    cover property (@(posedge clk) disable iff (!rst_n)
      &park_ready && older_slot == 1'(k) && park_pushed[k]);
  end

  if (PARK_SLOTS > 1) begin : g_park_pair
    a_park_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
      park_valid[0] && park_valid[1] |-> park_warp[0] != park_warp[1]);

    c_park_full :
    cover property (@(posedge clk) disable iff (!rst_n) &park_valid);
  end


  a_push_into_empty :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> buffer_empty[push_warp]);

  a_pending_covers_flight :
  assert property (@(posedge clk) disable iff (!rst_n) (in_flight & ~pending) == '0);

  // ---------------------------------------------------------------------------
  // Choice from registers
  // ---------------------------------------------------------------------------
  a_grant_early_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid && !use_late |-> buffer_empty[grant_warp] ||
        (plain_single[grant_warp] && active[grant_warp] && park_valid != '1));

  a_single_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    (plain_single & (buffer_empty | buffer_pair)) == '0);

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_single
    a_single_plain_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[s] && plain_single[issue_warp[s]]
      |-> issue_entry[s].ctrl == CTRL_NOP && issue_entry[s].fault == FAULT_NONE);

    a_single_last_issue :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[s] && plain_single[issue_warp[s]] |=> buffer_empty[$past(
        issue_warp[s]
    )]);
  end

  // Variant A never chooses a warp with an entry left from registers.
  if (NUM_SCHED > 1) begin : g_single_grant
    c_grant_single :
    cover property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !use_late && plain_single[grant_warp]);
  end else begin : g_no_single_grant
    a_no_single_grant :
    assert property (@(posedge clk) disable iff (!rst_n)
      grant_valid && !use_late |-> buffer_empty[grant_warp]);
  end

  c_single_park_full :
  cover property (@(posedge clk) disable iff (!rst_n)
    plain_single != '0 && park_valid == '1 && !grant_valid);

  // ---------------------------------------------------------------------------
  // Launch and redirect
  // ---------------------------------------------------------------------------
  a_launch_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_start |-> !pending[launch_warp] && !running[launch_warp]);

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sched
    logic redirect;

    assign redirect = issue_valid[s] && issue_taken[s] && issue_entry[s].ctrl == CTRL_BRA;

    // The request logic never fetches for a warp whose branch is still
    // undecided, so a taken branch cannot meet a fetch of its warp.
    a_redirect_no_fetch :
    assert property (@(posedge clk) disable iff (!rst_n)
      redirect |-> !pending[issue_warp[s]] && !(ic_rsp_valid && ic_rsp_warp == issue_warp[s]));

    // The refetch is chosen in the cycle after the branch and reaches the
    // port one cycle later.
    c_redirect_refetch :
    cover property (@(posedge clk) disable iff (!rst_n)
      redirect ##2 ic_req_valid && ic_req_warp == $past(
        issue_warp[s], 2
    ));
  end

  // ---------------------------------------------------------------------------
  // Same-cycle requests of two schedulers
  // ---------------------------------------------------------------------------
  if (NUM_SCHED == 2) begin : g_late_pair
    logic contested;
    logic winner;
    logic last_winner;
    logic seen;

    assign contested = grant_valid && use_late && (&late_hit);
    assign winner    = (grant_warp == issue_warp[1]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seen        <= 1'b0;
        last_winner <= 1'b0;
      end else if (contested) begin
        seen        <= 1'b1;
        last_winner <= winner;
      end
    end

    a_late_winner_issued :
    assert property (@(posedge clk) disable iff (!rst_n)
      contested |-> grant_warp == issue_warp[0] || grant_warp == issue_warp[1]);

    a_late_alternates :
    assert property (@(posedge clk) disable iff (!rst_n)
      contested && seen |-> winner != last_winner)
    else $error("fetch: one scheduler won two same-cycle requests in a row");

    c_late_second_wins :
    cover property (@(posedge clk) disable iff (!rst_n) contested && winner);
  end

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------
  c_req_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) ic_req_valid && !ic_req_ready);

  c_rsp_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) ic_rsp_valid && !running[ic_rsp_warp]);

  c_rsp_not_empty :
  cover property (@(posedge clk) disable iff (!rst_n)
    ic_rsp_valid && running[ic_rsp_warp] && !buffer_empty[ic_rsp_warp] && park_valid == '1);

  c_grant_second_left :
  cover property (@(posedge clk) disable iff (!rst_n)
    grant_valid && use_late && buffer_pair[grant_warp]);

  c_rsp_next_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) transfer ##1 ic_rsp_valid);

endmodule
