// =============================================================================
// mws_pool_checker.sv
// Pool slot, demotion and promotion order rules
// =============================================================================

module mws_pool_checker
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned SCHED     = 0
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                launch_start,
    input logic [   WARP_W-1:0]                launch_warp,
    input logic [NUM_WARPS-1:0]                running,
    input logic [NUM_WARPS-1:0]                barrier,
    input logic [NUM_WARPS-1:0]                halted,
    input logic [NUM_WARPS-1:0][NUM_WARPS-1:0] older,
    input logic [NUM_WARPS-1:0]                head_valid,
    input logic [NUM_WARPS-1:0]                long_wait,
    input logic [NUM_WARPS-1:0]                long_outstanding,
    input logic [NUM_WARPS-1:0]                long_written,
    input logic [NUM_WARPS-1:0]                active,
    input logic [NUM_WARPS-1:0]                demote,
    input logic [NUM_WARPS-1:0]                candidate,
    input logic [NUM_WARPS-1:0]                promote,
    input logic                                launch_direct,
    input logic [NUM_WARPS-1:0]                launch_onehot
);

  localparam int unsigned COUNT_W = $clog2(NUM_WARPS + 1);
  localparam int unsigned WAKE_CYCLES = 4;
  localparam int unsigned TIME_W = 32;

  typedef logic [TIME_W-1:0] time_t;

  function automatic logic [NUM_WARPS-1:0] owned_warps();
    logic [NUM_WARPS-1:0] owned;
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      owned[w] = (NUM_SCHED == 1) || ((w & 1) == SCHED);
    end
    return owned;
  endfunction

  localparam logic [NUM_WARPS-1:0] OWNED = owned_warps();

  // ---------------------------------------------------------------------------
  // Reference order
  // ---------------------------------------------------------------------------
  // Cycles as a candidate and the wake flag are kept here without saturation,
  // apart from the design's own counters and pair bits. A warp is woken when
  // it waited on a long-latency producer outside a barrier in the cycle before
  // its first cycle as a candidate. For a warp without a head since a barrier
  // that means a load or SFU write of it was outstanding and none had landed
  // since the release, and a head fetched in the first cycle that waits on
  // none of them makes a release instead. Each later write of a candidate
  // still without a head starts it again as a wake candidate.
  time_t [NUM_WARPS-1:0] waited;
  logic  [NUM_WARPS-1:0] woken_q;
  logic  [NUM_WARPS-1:0] woken;
  logic  [NUM_WARPS-1:0] staying_q;
  logic  [NUM_WARPS-1:0] long_only_q;
  logic  [NUM_WARPS-1:0] long_waits;
  logic  [NUM_WARPS-1:0] head_valid_prev;
  logic  [NUM_WARPS-1:0] unfetched;
  logic  [NUM_WARPS-1:0] fetched_free;
  logic  [NUM_WARPS-1:0] restarted;

  assign long_waits   = (head_valid & long_wait) | (~head_valid & long_outstanding & unfetched);
  assign fetched_free = head_valid & ~head_valid_prev & long_outstanding & unfetched;
  // A candidate without a head starts again as a wake candidate on each write
  assign restarted    = candidate & ~head_valid & long_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited          <= '0;
      woken_q         <= '0;
      staying_q       <= '0;
      long_only_q     <= '0;
      head_valid_prev <= '0;
      unfetched       <= '0;
    end else begin
      for (int unsigned w = 0; w < NUM_WARPS; w++) begin
        if (!candidate[w] || promote[w] || restarted[w]) waited[w] <= '0;
        else if (waited[w] != '1) waited[w] <= waited[w] + 1'b1;
      end
      woken_q <= woken | restarted;
      staying_q <= candidate & ~promote;
      long_only_q <= long_waits & ~barrier & running & ~halted;
      head_valid_prev <= head_valid;
      unfetched <= ~launch_onehot & ((demote & head_valid & long_wait) |
          (~head_valid & ~active & (barrier | (unfetched & ~long_written))));
    end
  end

  assign woken = candidate & ((staying_q & woken_q) | (~staying_q & long_only_q & ~fetched_free));

  // ---------------------------------------------------------------------------
  // Overdue candidate
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0] aged;
  logic [NUM_WARPS-1:0] overdue;

  always_comb begin
    for (int unsigned i = 0; i < NUM_WARPS; i++) begin
      aged[i] = candidate[i] && waited[i] >= time_t'(PROMOTE_AGE_LIMIT);
    end
    for (int unsigned i = 0; i < NUM_WARPS; i++) begin
      overdue[i] = aged[i];
      for (int unsigned j = 0; j < NUM_WARPS; j++) begin
        if (j != i && aged[j] && (waited[j] > waited[i] || (waited[j] == waited[i] && older[j][i])))
        begin
          overdue[i] = 1'b0;
        end
      end
    end
  end

  // Classes in order: overdue, fresh wake, aged, wake, the rest
  localparam logic [2:0] CLASS_OVERDUE = 3'd0;
  localparam logic [2:0] CLASS_FRESH = 3'd1;
  localparam logic [2:0] CLASS_AGED = 3'd2;
  localparam logic [2:0] CLASS_WAKE = 3'd3;
  localparam logic [2:0] CLASS_OTHER = 3'd4;

  function automatic logic [2:0] class_of(input int unsigned w);
    if (overdue[w]) return CLASS_OVERDUE;
    if (woken[w] && waited[w] < time_t'(WAKE_CYCLES)) return CLASS_FRESH;
    if (waited[w] >= time_t'(PROMOTE_AGE_LIMIT)) return CLASS_AGED;
    if (woken[w]) return CLASS_WAKE;
    return CLASS_OTHER;
  endfunction

  function automatic logic ranks_ahead(input int unsigned j, input int unsigned i);
    logic [2:0] class_j;
    logic [2:0] class_i;
    class_j = class_of(j);
    class_i = class_of(i);
    if (class_j != class_i) return class_j < class_i;
    if (class_j <= CLASS_AGED && waited[j] != waited[i]) return waited[j] > waited[i];
    return older[j][i];
  endfunction

  // ---------------------------------------------------------------------------
  // Auxiliary flags
  // ---------------------------------------------------------------------------
  logic [COUNT_W-1:0] active_count;
  logic [COUNT_W-1:0] promote_count;
  logic [COUNT_W-1:0] candidate_count;
  logic               order_violation;
  logic               age_conflict;
  logic               foreign_warp;
  logic               bad_promotion;
  logic               launch_owned;
  logic               direct_due;
  logic               wake_over_aged;
  logic               aged_by_wait;
  logic               overdue_over_wake;
  logic               wake_missed;

  always_comb begin
    active_count      = '0;
    promote_count     = '0;
    candidate_count   = '0;
    order_violation   = 1'b0;
    age_conflict      = 1'b0;
    foreign_warp      = 1'b0;
    bad_promotion     = 1'b0;
    launch_owned      = 1'b0;
    wake_over_aged    = 1'b0;
    aged_by_wait      = 1'b0;
    overdue_over_wake = 1'b0;
    for (int unsigned i = 0; i < NUM_WARPS; i++) begin
      active_count    = active_count + COUNT_W'(active[i]);
      promote_count   = promote_count + COUNT_W'(promote[i]);
      candidate_count = candidate_count + COUNT_W'(candidate[i]);
      if (!OWNED[i] && (active[i] || candidate[i] || demote[i])) foreign_warp = 1'b1;
      if (launch_warp == WARP_W'(i) && OWNED[i]) launch_owned = 1'b1;
      if (promote[i] && (!running[i] || halted[i] || barrier[i] || active[i] || long_waits[i]))
      begin
        bad_promotion = 1'b1;
      end
      for (int unsigned j = 0; j < NUM_WARPS; j++) begin
        if (i != j && candidate[i] && candidate[j] && (older[i][j] == older[j][i])) begin
          age_conflict = 1'b1;
        end
        if (promote[i] && candidate[j] && !promote[j]) begin
          if (ranks_ahead(j, i)) order_violation = 1'b1;
          if (class_of(j) == CLASS_AGED) begin
            if (class_of(i) == CLASS_FRESH) wake_over_aged = 1'b1;
            if (class_of(i) <= CLASS_AGED && class_of(i) != CLASS_FRESH && older[j][i]) begin
              aged_by_wait = 1'b1;
            end
          end
          if (class_of(j) == CLASS_FRESH && class_of(i) == CLASS_OVERDUE) overdue_over_wake = 1'b1;
        end
      end
    end
  end

  // Wake bound: in its first 3 cycles as a candidate, a wake candidate with
  // more free slots than candidates ahead, and at most one ahead, is promoted
  always_comb begin
    wake_missed = 1'b0;
    for (int unsigned i = 0; i < NUM_WARPS; i++) begin
      logic [COUNT_W-1:0] ahead_count;
      ahead_count = '0;
      for (int unsigned j = 0; j < NUM_WARPS; j++) begin
        if (j != i && candidate[j] && ranks_ahead(j, i)) ahead_count = ahead_count + 1'b1;
      end
      if (woken[i] && waited[i] < time_t'(WAKE_CYCLES - 1) && ahead_count <= COUNT_W'(1) &&
          COUNT_W'(ACTIVE_SLOTS) - active_count > ahead_count && !promote[i]) begin
        wake_missed = 1'b1;
      end
    end
  end

  assign direct_due = launch_start && launch_owned && (candidate_count == 0) &&
      (active_count < COUNT_W'(ACTIVE_SLOTS));

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0] active_prev;
  logic [NUM_WARPS-1:0] entering_prev;
  logic [NUM_WARPS-1:0] demote_prev;
  logic [NUM_WARPS-1:0] gone_prev;
  logic                 valid_prev;
  logic                 direct_prev;
  logic [   WARP_W-1:0] launch_warp_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_prev    <= 1'b0;
      active_prev   <= '0;
      entering_prev <= '0;
      demote_prev   <= '0;
      gone_prev     <= '0;
      direct_prev   <= 1'b0;
    end else begin
      valid_prev    <= 1'b1;
      active_prev   <= active;
      entering_prev <= promote | (launch_direct ? launch_onehot : '0);
      demote_prev   <= demote;
      gone_prev     <= active & (halted | ~running);
      direct_prev   <= direct_due;
    end
  end

  always_ff @(posedge clk) launch_warp_prev <= launch_warp;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_slots :
  assert property (active_count <= COUNT_W'(ACTIVE_SLOTS))
  else $error("more active warps than slots");

  a_promote_rate :
  assert property (promote_count <= COUNT_W'(PROMOTE_PER_CYCLE))
  else $error("too many promotions in one cycle");

  a_promote_used :
  assert property ((active_count < COUNT_W'(ACTIVE_SLOTS) && candidate_count != 0) |->
                   promote_count != 0)
  else $error("free slot left empty while a candidate waits");

  a_promote_pair :
  assert property ((active_count < COUNT_W'(ACTIVE_SLOTS - 1) && candidate_count > 1) |->
                   promote_count == COUNT_W'(PROMOTE_PER_CYCLE))
  else $error("second promotion missed");

  a_promote_order :
  assert property (!order_violation)
  else $error("promotion skipped a candidate of higher priority");

  a_wake_bound :
  assert property (!wake_missed)
  else $error("wake candidate left pending with a slot free for it");

  // A free slot in cycle t goes to the overdue candidate, active from t + 1
  a_overdue_bound :
  assert property (active_count < COUNT_W'(ACTIVE_SLOTS) && aged != '0 |-> (promote & overdue) != '0)
  else $error("overdue candidate left pending with a slot free");

  a_overdue_onehot :
  assert property ($onehot0(overdue))
  else $error("more than one overdue candidate");

  a_promote_legal :
  assert property (!bad_promotion)
  else $error("promotion of a warp that is not a candidate");

  a_age_order :
  assert property (!age_conflict)
  else $error("age matrix not a strict order among candidates");

  a_owned :
  assert property (!foreign_warp)
  else $error("pool holds a warp of the other scheduler");

  a_demote_leaves :
  assert property (valid_prev |-> !(|(demote_prev & active)))
  else $error("demoted warp still active");

  a_leaving_halted :
  assert property (valid_prev |-> !(|(gone_prev & active)))
  else $error("exited or halted warp kept its slot");

  a_enter :
  assert property (valid_prev |-> !(|(active & ~active_prev & ~entering_prev)))
  else $error("warp became active without promotion or launch");

  a_launch_idle :
  assert property (launch_start |-> !active[launch_warp])
  else $error("launch of an active warp");

  a_launch_direct :
  assert property (valid_prev && direct_prev |-> active[launch_warp_prev])
  else $error("launched warp missed a free slot");

  c_wake_over_aged :
  cover property (wake_over_aged);

  c_aged_by_wait :
  cover property (aged_by_wait);

  c_overdue_over_wake :
  cover property (overdue_over_wake);

  a_outputs_known :
  assert property (!$isunknown({active, demote, candidate}))
  else $error("pool output unknown");

endmodule
