// =============================================================================
// tb_mws_pool.sv
// Random unit test of the warp pools
// =============================================================================

module tb_mws_pool
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned CYCLES    = 40000
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned PHASE_LEN = 2500;
  localparam int unsigned RESET_AT = CYCLES / 2;
  localparam int unsigned NO_WARP = 32'hFFFF_FFFF;
  localparam int unsigned WAKE_CYCLES = 4;
  localparam int unsigned NUM_CLASSES = 5;

  typedef enum int unsigned {
    SLOT_FREE,
    SLOT_LIVE,
    SLOT_HALTED
  } slot_e;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic                 clk = 1'b0;
  logic                 rst_n = 1'b0;
  logic [NUM_WARPS-1:0] head_valid;
  logic [NUM_WARPS-1:0] candidate;

  always #5 clk = ~clk;

  mws_launch_if launch ();
  mws_sb_if sb ();
  mws_warp_if warps ();
  mws_pool_if pool ();

  mws_pool #(
      .NUM_SCHED(NUM_SCHED)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .launch    (launch),
      .sb        (sb),
      .warps     (warps),
      .pool      (pool),
      .head_valid(head_valid),
      .candidate (candidate)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic bit chance_in(int unsigned per_thousand);
    return below(1000) < per_thousand;
  endfunction

  // ---------------------------------------------------------------------------
  // Environment: lifecycle, heads and long producers
  // ---------------------------------------------------------------------------
  slot_e           slot         [NUM_WARPS];
  longint unsigned launch_order [NUM_WARPS];
  longint unsigned next_order;
  bit              in_barrier   [NUM_WARPS];
  bit              head         [NUM_WARPS];
  bit              long_pending [NUM_WARPS];
  bit              long_other   [NUM_WARPS];
  bit              long_landed  [NUM_WARPS];
  bit              running_now  [NUM_WARPS];

  // Knobs of the current phase, per thousand
  int unsigned     knob_launch;
  int unsigned     knob_long;
  int unsigned     knob_wake;
  int unsigned     knob_barrier;
  int unsigned     knob_release;
  int unsigned     knob_exit;
  int unsigned     knob_fetch;

  function automatic int unsigned sched_of(int unsigned warp);
    return (NUM_SCHED > 1) ? warp % 2 : 0;
  endfunction

  task automatic new_phase();
    knob_launch  = 50 + below(400);
    knob_long    = 2 + below(60);
    knob_wake    = 5 + below(200);
    knob_barrier = below(20);
    knob_release = 5 + below(100);
    knob_exit    = below(15);
    knob_fetch   = 20 + below(280);
  endtask

  // ---------------------------------------------------------------------------
  // Reference pool
  // ---------------------------------------------------------------------------
  bit          ref_active   [NUM_WARPS];
  bit          ref_wake     [NUM_WARPS];
  int unsigned ref_waited   [NUM_WARPS];

  // Previous cycle: still a candidate, head waited on a long producer outside
  // a barrier, and a long wait seen since the last promotion or launch
  bit          ref_stayed   [NUM_WARPS];
  bit          ref_long_only[NUM_WARPS];
  bit          ref_long_seen[NUM_WARPS];
  bit          ref_head_prev[NUM_WARPS];
  bit          ref_unfetched[NUM_WARPS];
  bit          ref_restarted[NUM_WARPS];

  // Values of the current cycle
  bit          exp_demote   [NUM_WARPS];
  bit          exp_candidate[NUM_WARPS];
  bit          exp_promote  [NUM_WARPS];
  bit          exp_direct;
  int unsigned launch_warp;

  function automatic bit blocked_long(int unsigned w);
    return head[w] && long_pending[w];
  endfunction

  // Without a head since a barrier, any outstanding long write holds a warp
  function automatic bit held_long(int unsigned w);
    return head[w] ? long_pending[w] : ref_unfetched[w] && (long_pending[w] || long_other[w]);
  endfunction

  // A head fetched while long writes it does not wait on are outstanding
  function automatic bit fetched_free(int unsigned w);
    return head[w] && !ref_head_prev[w] && ref_unfetched[w] && (long_pending[w] || long_other[w]);
  endfunction

  function automatic bit aged_candidate(int unsigned w);
    return exp_candidate[w] && ref_waited[w] >= PROMOTE_AGE_LIMIT;
  endfunction

  // The aged candidate of its scheduler that has waited longest
  function automatic bit overdue(int unsigned w);
    if (!aged_candidate(w)) return 1'b0;
    for (int unsigned x = 0; x < NUM_WARPS; x++) begin
      if (x == w || sched_of(x) != sched_of(w) || !aged_candidate(x)) continue;
      if (ref_waited[x] > ref_waited[w]) return 1'b0;
      if (ref_waited[x] == ref_waited[w] && launch_order[x] < launch_order[w]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Classes: overdue, woken in the last 4 cycles, aged, woken earlier, the rest
  function automatic int unsigned priority_class(int unsigned w);
    if (overdue(w)) return 0;
    if (ref_wake[w] && ref_waited[w] < WAKE_CYCLES) return 1;
    if (ref_waited[w] >= PROMOTE_AGE_LIMIT) return 2;
    if (ref_wake[w]) return 3;
    return 4;
  endfunction

  // The first three classes go by time as a candidate, then all by launch order
  function automatic bit ranks_ahead(int unsigned w, int unsigned other);
    int unsigned class_w;
    int unsigned class_other;
    class_w     = priority_class(w);
    class_other = priority_class(other);
    if (class_w != class_other) return class_w < class_other;
    if (class_w <= 2 && ref_waited[w] != ref_waited[other])
      return ref_waited[w] > ref_waited[other];
    return launch_order[w] < launch_order[other];
  endfunction

  // Promotions by sorting the candidates on class, then time or launch order.
  // A warp is a wake candidate when it was held by a long producer outside a
  // barrier in the cycle before its first cycle as a candidate, unless the
  // fetch of its head released it.
  task automatic reference();
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      exp_demote[w] = ref_active[w] &&
          (blocked_long(w) || in_barrier[w] || slot[w] == SLOT_HALTED || !running_now[w]);
      exp_candidate[w] = running_now[w] && slot[w] == SLOT_LIVE && !in_barrier[w] &&
          !ref_active[w] && !held_long(w);
      exp_promote[w] = 1'b0;
      if (!ref_stayed[w]) ref_wake[w] = ref_long_only[w] && !fetched_free(w);
    end
    exp_direct = 1'b0;

    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      int unsigned occupied;
      int unsigned waiting;
      occupied = 0;
      waiting  = 0;
      for (int unsigned w = 0; w < NUM_WARPS; w++) begin
        if (sched_of(w) != s) continue;
        if (ref_active[w]) occupied++;
        if (exp_candidate[w]) waiting++;
      end
      for (int unsigned n = 0; n < PROMOTE_PER_CYCLE && occupied + n < ACTIVE_SLOTS; n++) begin
        int unsigned best;
        best = NO_WARP;
        for (int unsigned w = 0; w < NUM_WARPS; w++) begin
          if (sched_of(w) != s || !exp_candidate[w] || exp_promote[w]) continue;
          if (best == NO_WARP || ranks_ahead(w, best)) best = w;
        end
        if (best != NO_WARP) exp_promote[best] = 1'b1;
      end
      if (launch_warp != NO_WARP && sched_of(
              launch_warp
          ) == s && waiting == 0 && occupied < ACTIVE_SLOTS)
        exp_direct = 1'b1;
    end
  endtask

  task automatic commit_reference();
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      bit launched;
      bit restarted;
      launched = (launch_warp == w);
      // A candidate without a head starts again as a wake candidate on a write
      restarted = exp_candidate[w] && !head[w] && long_landed[w];
      if (exp_candidate[w] && !exp_promote[w] && !launched && !restarted) ref_waited[w]++;
      else ref_waited[w] = 0;
      if (restarted) ref_wake[w] = 1'b1;
      ref_restarted[w] = restarted && !exp_promote[w];
      ref_stayed[w]    = exp_candidate[w] && !exp_promote[w] && !launched;
      ref_long_only[w] = held_long(w) && !in_barrier[w] && !launched;
      ref_head_prev[w] = head[w];
      ref_unfetched[w] = !launched && (exp_demote[w] && blocked_long(w) ||
          !head[w] && !ref_active[w] && (in_barrier[w] || ref_unfetched[w] && !long_landed[w]));
      if (blocked_long(w)) ref_long_seen[w] = 1'b1;
      if (exp_promote[w] || launched) ref_long_seen[w] = 1'b0;
      if (exp_demote[w]) ref_active[w] = 1'b0;
      if (exp_promote[w]) ref_active[w] = 1'b1;
      if (launched) ref_active[w] = exp_direct;
    end
  endtask

  task automatic reset_reference();
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      ref_active[w] = 1'b0;
      ref_wake[w]      = 1'b0;
      ref_waited[w]    = 0;
      ref_stayed[w]    = 1'b0;
      ref_long_only[w] = 1'b0;
      ref_long_seen[w] = 1'b0;
      ref_head_prev[w] = 1'b0;
      ref_unfetched[w] = 1'b0;
      ref_restarted[w] = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic choose_launch();
    launch_warp = NO_WARP;
    if (chance_in(knob_launch)) begin
      int unsigned w;
      w = below(NUM_WARPS);
      if (slot[w] == SLOT_FREE) launch_warp = w;
    end
  endtask

  // A landing stands for one of several outstanding long writes, so the
  // outstanding flag may stay set after it. Pending warps without a head see
  // landings more often, so that candidates are restarted by them.
  task automatic choose_landings();
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      long_landed[w] = (long_pending[w] || long_other[w]) &&
          chance_in((!ref_active[w] && !head[w]) ? 4 * knob_wake : knob_wake / 2);
    end
  endtask

  task automatic drive();
    launch.start = launch_warp != NO_WARP;
    launch.warp  = WARP_W'(launch_warp);
    launch.pc    = '0;
    launch.mask  = '1;
    for (int unsigned i = 0; i < NUM_WARPS; i++) begin
      warps.occupied[i] = slot[i] != SLOT_FREE;
      warps.running[i]  = running_now[i];
      warps.barrier[i]  = in_barrier[i];
      warps.halted[i]   = slot[i] == SLOT_HALTED;
      warps.wg[i]       = '0;
      warps.rank[i]     = '0;
      head_valid[i]     = head[i];
      sb.long_wait[i]   = long_pending[i];
      sb.long_outstanding[i] = long_pending[i] || long_other[i];
      sb.long_written[i] = long_landed[i];
      for (int unsigned j = 0; j < NUM_WARPS; j++) begin
        // Rows of free slots are left random: they must not matter
        if (slot[i] != SLOT_FREE && slot[j] != SLOT_FREE)
          warps.older[i][j] = launch_order[i] < launch_order[j];
        else warps.older[i][j] = rand32() % 2 == 1;
      end
    end
    sb.dep_ready   = '0;
    sb.guard_ready = '0;
    sb.fwd         = '0;
    sb.fwd_tag     = '0;
    sb.chain       = '0;
    sb.chain_tag   = '0;
    sb.clear       = '0;
  endtask

  // Lifecycle events become visible in the next cycle
  task automatic evolve();
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      case (slot[w])
        SLOT_LIVE: begin
          running_now[w] = 1'b1;
          if (in_barrier[w] && chance_in(knob_release)) in_barrier[w] = 1'b0;
          if (!head[w] && chance_in(knob_fetch)) head[w] = 1'b1;
          else if (head[w] && ref_active[w] && chance_in(80)) head[w] = 1'b0;
          if (!long_pending[w] && ref_active[w] && chance_in(knob_long)) long_pending[w] = 1'b1;
          else if (long_pending[w] && chance_in(knob_wake)) long_pending[w] = 1'b0;
          if (!long_other[w] && ref_active[w] && chance_in(knob_long)) long_other[w] = 1'b1;
          else if (long_other[w] && chance_in(knob_wake)) long_other[w] = 1'b0;
          if (ref_active[w] && !in_barrier[w] && chance_in(knob_barrier)) in_barrier[w] = 1'b1;
          if (chance_in(ref_active[w] ? knob_exit : knob_exit / 4)) begin
            slot[w]        = SLOT_HALTED;
            running_now[w] = 1'b0;
            in_barrier[w]  = 1'b0;
          end
        end
        SLOT_HALTED: begin
          if (chance_in(60)) begin
            slot[w]         = SLOT_FREE;
            head[w]         = 1'b0;
            long_pending[w] = 1'b0;
            long_other[w]   = 1'b0;
          end
        end
        default: ;
      endcase
    end
  endtask

  task automatic commit_launch();
    if (launch_warp != NO_WARP) begin
      slot[launch_warp]         = SLOT_LIVE;
      running_now[launch_warp]  = 1'b1;
      launch_order[launch_warp] = next_order++;
      in_barrier[launch_warp]   = 1'b0;
      head[launch_warp]         = 1'b0;
      long_pending[launch_warp] = 1'b0;
      long_other[launch_warp]   = 1'b0;
    end
  endtask

  task automatic reset_world();
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      slot[w]         = SLOT_FREE;
      running_now[w]  = 1'b0;
      in_barrier[w]   = 1'b0;
      head[w]         = 1'b0;
      long_pending[w] = 1'b0;
      long_other[w]   = 1'b0;
      launch_order[w] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Compare and coverage
  // ---------------------------------------------------------------------------
  int n_checks;
  int n_errors;
  int n_class          [NUM_CLASSES];
  int n_wake_over_aged;
  int n_aged_by_wait;
  int n_pair;
  int n_direct;
  int n_queued_launch;
  int n_demote_long;
  int n_demote_barrier;
  int n_demote_exit;
  int n_release_after_long;
  int n_held_headless;
  int n_fetch_release;
  int n_landing_release;
  int n_restart;
  int n_restart_promote;
  int n_restart_meet;
  int n_restart_tie;
  int n_restart_aged;

  task automatic mismatch(int cycle, string what);
    n_errors++;
    if (n_errors <= 20) $display("cycle %0d: mismatch: %s", cycle, what);
  endtask

  task automatic compare(int cycle);
    int unsigned promoted[NUM_SCHED];
    n_checks++;
    for (int unsigned s = 0; s < NUM_SCHED; s++) promoted[s] = 0;
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      if (pool.active[w] !== ref_active[w]) mismatch(cycle, $sformatf("warp %0d active", w));
      if (pool.demote[w] !== exp_demote[w]) mismatch(cycle, $sformatf("warp %0d demote", w));
      if (candidate[w] !== exp_candidate[w]) mismatch(cycle, $sformatf("warp %0d candidate", w));
      if (pool.head_wanted[w] !== (slot[w] == SLOT_LIVE && running_now[w] && !ref_active[w] &&
                                   !head[w] && (long_pending[w] || long_other[w]) &&
                                   (in_barrier[w] || ref_unfetched[w])))
        mismatch(cycle, $sformatf("warp %0d head_wanted", w));
      if (exp_candidate[w] && !ref_stayed[w] && fetched_free(w)) n_fetch_release++;
      if (ref_unfetched[w] && !head[w] && !in_barrier[w] && long_landed[w] &&
          (long_pending[w] || long_other[w]))
        n_landing_release++;
      if (exp_candidate[w] && !head[w] && long_landed[w]) n_restart++;
      if (exp_candidate[w] && !head[w] && long_landed[w] && exp_promote[w]) n_restart_promote++;
      if (exp_candidate[w] && ref_restarted[w]) begin
        for (int unsigned x = 0; x < NUM_WARPS; x++) begin
          if (x == w || sched_of(x) != sched_of(w) || !exp_candidate[x]) continue;
          if (exp_promote[x] == exp_promote[w]) continue;
          if (ref_restarted[x] || !ref_stayed[x]) n_restart_meet++;
          if ((ref_restarted[x] || !ref_stayed[x]) && priority_class(x) == 1) n_restart_tie++;
          if (priority_class(x) inside {0, 2} && exp_promote[w]) n_restart_aged++;
        end
      end
      if (exp_promote[w]) begin
        n_class[priority_class(w)]++;
        if (ref_long_seen[w] && !ref_wake[w]) n_release_after_long++;
        promoted[sched_of(w)]++;
        for (int unsigned x = 0; x < NUM_WARPS; x++) begin
          if (!exp_candidate[x] || exp_promote[x] || priority_class(x) != 2) continue;
          if (priority_class(w) == 1) n_wake_over_aged++;
          if (priority_class(w) inside {0, 2} && launch_order[x] < launch_order[w]) n_aged_by_wait++;
        end
      end
      if (!head[w] && !long_pending[w] && long_other[w] && held_long(w) && !ref_active[w] &&
          running_now[w] && slot[w] == SLOT_LIVE && !in_barrier[w]) begin
        n_held_headless++;
      end
      if (exp_demote[w]) begin
        if (slot[w] == SLOT_HALTED || !running_now[w]) n_demote_exit++;
        else if (in_barrier[w]) n_demote_barrier++;
        else n_demote_long++;
      end
    end
    for (int unsigned s = 0; s < NUM_SCHED; s++) if (promoted[s] > 1) n_pair++;
    if (launch_warp != NO_WARP) begin
      if (exp_direct) n_direct++;
      else n_queued_launch++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  int seed;
  int n_missing;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h85EB_CA6B ^ seed;
    if (rng_state == 0) rng_state = 1;
    n_checks         = 0;
    n_wake_over_aged = 0;
    n_aged_by_wait   = 0;
    n_release_after_long = 0;
    n_held_headless  = 0;
    n_fetch_release  = 0;
    n_landing_release = 0;
    n_restart        = 0;
    n_restart_promote = 0;
    n_restart_meet   = 0;
    n_restart_tie    = 0;
    n_restart_aged   = 0;
    n_errors         = 0;
    next_order       = 0;
    launch_warp      = NO_WARP;
    foreach (long_landed[w]) long_landed[w] = 1'b0;
    new_phase();
    reset_world();
    reset_reference();
    drive();

    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % PHASE_LEN == 0) new_phase();
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        reset_world();
        reset_reference();
        launch_warp = NO_WARP;
        drive();
        @(posedge clk);
        continue;
      end
      rst_n = 1'b1;
      choose_launch();
      choose_landings();
      drive();
      #1;
      reference();
      compare(cycle);
      @(posedge clk);
      commit_reference();
      evolve();
      commit_launch();
    end

    // Every feature must have been exercised
    n_missing = 0;
    for (int k = 0; k < NUM_CLASSES; k++) if (n_class[k] == 0) n_missing++;
    if (n_wake_over_aged == 0 || n_aged_by_wait == 0) n_missing++;
    if (n_pair == 0 || n_direct == 0 || n_queued_launch == 0) n_missing++;
    if (n_demote_long == 0 || n_demote_barrier == 0 || n_demote_exit == 0) n_missing++;
    if (n_release_after_long == 0 || n_held_headless == 0 || n_fetch_release == 0) n_missing++;
    if (n_landing_release == 0 || n_restart == 0) n_missing++;
    if (n_restart_promote == 0) n_missing++;

    $display("promotions overdue %0d fresh wake %0d aged %0d wake %0d other %0d, pairs %0d",
             n_class[0], n_class[1], n_class[2], n_class[3], n_class[4], n_pair);
    $display("fresh wake over aged %0d, aged by wait over an older warp %0d", n_wake_over_aged,
             n_aged_by_wait);
    $display("launches direct %0d queued %0d, demotions long %0d barrier %0d exit %0d", n_direct,
             n_queued_launch, n_demote_long, n_demote_barrier, n_demote_exit);
    $display("released after a long wait, promoted outside the wake classes %0d",
             n_release_after_long);
    $display("cycles held without a head by another long write %0d, released by a fetch %0d",
             n_held_headless, n_fetch_release);
    $display("holds ended by a long write landing with others outstanding %0d",
             n_landing_release);
    $display("candidates without a head restarted by a long write %0d", n_restart);
    $display("restarts in the cycle of promotion %0d, promotions deciding a restart against another entry %0d (a wake %0d) or an aged candidate %0d",
             n_restart_promote, n_restart_meet, n_restart_tie, n_restart_aged);
    if (n_missing != 0) begin
      $display("%0d coverage goals not reached", n_missing);
      n_errors++;
    end
    $display("tb_mws_pool: %0d schedulers, %0d cycles checked", NUM_SCHED, n_checks);
    if (n_errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (n_errors != 0) $fatal(1, "%0d errors", n_errors);
    $finish;
  end

endmodule

bind mws_pool_sched mws_pool_checker #(
    .NUM_SCHED(NUM_SCHED),
    .SCHED    (SCHED)
) u_pool_checker (.*);
