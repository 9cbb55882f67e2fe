// =============================================================================
// tb_mws_issue.sv
// Random unit test of the issue stage
// =============================================================================

module tb_mws_issue
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned CYCLES    = 40000
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_COLL = NUM_SCHED * COLL_PER_SCHED;
  localparam int unsigned PHASE_LEN = 2000;
  localparam int unsigned RESET_AT = CYCLES / 2;
  localparam int unsigned WAIT_LIMIT = 31;
  localparam int unsigned ISSUE_BOUND = 16;

  // Tag reservation taken in turn on scheduler 1, variant B only
  localparam int unsigned TURN_HOLDERS = 8;
  localparam int unsigned TURN_PRELUDE = 10;
  localparam int unsigned TURN_CYCLES = 2 * TURN_HOLDERS;
  localparam int TURN_LOAD = 0;
  localparam int TURN_TOP = 2;
  localparam int TURN_LOW_TAG = 3;
  localparam int TURN_HIGH_TAG = 29;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic                 clk;
  logic                 rst_n;
  logic                 issue_en;
  logic [NUM_SCHED-1:0] alu_saturated;
  logic                 sfu_saturated;
  logic                 lsu_saturated;
  logic [NUM_WARPS-1:0] ready;
  logic [NUM_WARPS-1:0] dep_ready_any;

  initial begin
    clk      = 1'b0;
    rst_n    = 1'b0;
    issue_en = 1'b1;
    forever #5 clk = ~clk;
  end

  mws_head_if head ();
  mws_sb_if sb ();
  mws_pred_if pred ();
  mws_warp_if warps ();
  mws_pool_if pool ();
  mws_coll_if #(.NUM_COLL(NUM_COLL)) coll ();
  mws_ldtag_if #(.NUM_SCHED(NUM_SCHED)) ldtag ();
  mws_issue_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_COLL (NUM_COLL)
  ) issue ();

  mws_issue #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_COLL (NUM_COLL)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_en     (issue_en),
      .head         (head),
      .sb           (sb),
      .pred         (pred),
      .warps        (warps),
      .pool         (pool),
      .coll         (coll),
      .ldtag        (ldtag),
      .issue        (issue),
      .alu_saturated(alu_saturated),
      .sfu_saturated(sfu_saturated),
      .lsu_saturated(lsu_saturated),
      .ready        (ready),
      .dep_ready_any(dep_ready_any)
  );

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  int   rank         [NUM_WARPS];
  int   next_rank;
  int   relaunch_in  [NUM_WARPS];
  int   release_in   [NUM_WARPS];

  // Knobs of the current phase, in percent
  int   pct_free;
  int   pct_dep;
  int   pct_tag;
  int   pct_disable;
  int   pct_pool;
  int   pct_keep;
  int   pct_sfu_stall;
  int   pct_lsu_stall;

  // Issue of the previous cycle as the reference saw it
  bit   last_valid   [NUM_SCHED];
  int   last_warp    [NUM_SCHED];
  dec_t last_entry   [NUM_SCHED];
  bit   last_ends    [NUM_SCHED];
  int   last_outcome [NUM_SCHED];

  // ---------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------
  int   ref_wait     [NUM_WARPS];
  bit   ref_hold     [NUM_WARPS];
  int   ref_greedy   [NUM_SCHED];
  bit   ref_res      [NUM_SCHED] [             3];
  int   ref_res_warp [NUM_SCHED];
  bit   ref_fsfu     [NUM_SCHED] [COLL_PER_SCHED];
  bit   ref_flsu     [NUM_SCHED] [COLL_PER_SCHED];
  bit   ref_long_sfu [NUM_WARPS];
  int   ref_tag_warp;
  int   ref_full_since[NUM_WARPS];
  int   ref_time;

  int   nxt_wait     [NUM_WARPS];
  bit   nxt_hold     [NUM_WARPS];
  int   nxt_greedy   [NUM_SCHED];
  bit   nxt_res      [NUM_SCHED] [             3];
  int   nxt_res_warp [NUM_SCHED];
  bit   nxt_fsfu     [NUM_SCHED] [COLL_PER_SCHED];
  bit   nxt_flsu     [NUM_SCHED] [COLL_PER_SCHED];
  bit   nxt_long_sfu [NUM_WARPS];
  int   nxt_tag_warp;

  localparam int RES_COLL = 0;
  localparam int RES_SFU = 1;
  localparam int RES_LSU = 2;
  localparam int RES_TAG = 3;

  localparam int OUT_COLL = 0;
  localparam int OUT_ELIDED = 1;
  localparam int OUT_TAKEN = 2;
  localparam int OUT_FAULT = 3;

  // Expected values of one cycle
  bit                     exp_ready      [NUM_WARPS];
  bit                     exp_dep        [NUM_WARPS];
  bit                     exp_valid      [NUM_SCHED];
  int                     exp_warp       [NUM_SCHED];
  int                     exp_outcome    [NUM_SCHED];
  fault_e                 exp_code       [NUM_SCHED];
  logic   [NUM_LANES-1:0] exp_mask       [NUM_SCHED];
  int                     exp_coll       [NUM_SCHED];
  stall_e                 exp_stall      [NUM_SCHED];
  bit                     eff_avail      [NUM_SCHED];
  int                     eff_tag        [NUM_SCHED];
  int                     top_of         [NUM_SCHED];

  // ---------------------------------------------------------------------------
  // Coverage and results
  // ---------------------------------------------------------------------------
  int                     n_checks;
  int                     n_errors;
  int                     n_outcome      [        4];
  int                     n_stall        [        8];
  int                     n_override;
  int                     n_greedy;
  int                     n_res          [        4];
  int                     n_divergent;
  int                     n_hold_block;
  int                     n_follow;
  int                     n_held_out;
  int                     n_follow_quota;
  int                     n_long_cap;
  int                     n_tag_handover;
  int                     n_full_order;
  int                     place_run      [NUM_WARPS];
  int                     n_place_idle;

  function automatic int sched_of(int w);
    return (NUM_SCHED == 1) ? 0 : (w % NUM_SCHED);
  endfunction

  function automatic bit chance(int pct);
    return int'($urandom_range(99)) < pct;
  endfunction

  function automatic bit is_older(int a, int b);
    return rank[a] < rank[b];
  endfunction

  // ---------------------------------------------------------------------------
  // Random head entry
  // ---------------------------------------------------------------------------
  function automatic dec_t random_entry();
    dec_t e;
    int   kind;
    e            = '0;
    e.pc         = PC_W'($urandom);
    e.imm        = IMM_W'($urandom);
    e.guard_en   = 1'($urandom);
    e.guard_neg  = 1'($urandom);
    e.guard_pred = PREG_W'($urandom);
    e.dst        = VREG_W'($urandom);
    e.src        = (NUM_SRCS * VREG_W)'({$urandom, $urandom});
    e.fault      = FAULT_NONE;
    kind         = $urandom_range(99);
    if (kind < 35) begin
      e.opcode = OP_IADD;
      e.iclass = CLASS_ALU;
      e.pipe   = PIPE_ALU;
      e.src_en = 3'b011;
      e.dst_en = 1'b1;
    end else if (kind < 45) begin
      e.opcode   = OP_ISETP;
      e.iclass   = CLASS_CMP;
      e.pipe     = PIPE_ALU;
      e.src_en   = 3'b011;
      e.dst_pred = 1'b1;
    end else if (kind < 57) begin
      e.opcode = OP_RCP;
      e.iclass = CLASS_SFU;
      e.pipe   = PIPE_SFU;
      e.src_en = 3'b001;
      e.dst_en = 1'b1;
    end else if (kind < 69) begin
      e.opcode = OP_LD;
      e.iclass = CLASS_LOAD;
      e.pipe   = PIPE_LSU;
      e.src_en = 3'b001;
      e.dst_en = 1'b1;
    end else if (kind < 77) begin
      e.opcode = OP_ST;
      e.iclass = CLASS_STORE;
      e.pipe   = PIPE_LSU;
      e.src_en = 3'b011;
    end else if (kind < 94) begin
      e.iclass = CLASS_CTRL;
      e.pipe   = PIPE_NONE;
      e.ctrl   = ctrl_e'($urandom_range(3));
      e.opcode = {6'd0, e.ctrl};
    end else begin
      e.opcode = 8'hEE;
      e.iclass = CLASS_ALU;
      e.pipe   = PIPE_NONE;
      e.fault  = chance(50) ? FAULT_ILLEGAL : FAULT_FETCH;
    end
    return e;
  endfunction

  function automatic logic [NUM_LANES-1:0] random_guard(logic [NUM_LANES-1:0] launch);
    int                   kind;
    logic [NUM_LANES-1:0] mask;
    kind = $urandom_range(99);
    if (kind < 15) return '0;
    if (kind < 80) return launch;
    mask = NUM_LANES'($urandom) & launch;
    return (mask == '0) ? launch : mask;
  endfunction

  task automatic new_head(int w);
    head.entry[w]      = random_entry();
    head.valid[w]      = 1'b1;
    pred.guard_mask[w] = random_guard(pred.launch_mask[w]);
    sb.dep_ready[w]    = chance(pct_dep);
    sb.guard_ready[w]  = sb.dep_ready[w] || chance(50);
    sb.long_wait[w]    = !sb.dep_ready[w] && chance(30);
    sb.fwd[w]          = NUM_SRCS'($urandom);
    sb.fwd_tag[w]      = (NUM_SRCS * ALU_TAG_W)'($urandom);
    sb.chain[w]        = 1'($urandom);
    sb.chain_tag[w]    = ALU_TAG_W'($urandom);
    coll.warp_long[w]  = chance(5);
  endtask

  task automatic launch_warp(int w);
    rank[w]             = next_rank;
    next_rank           = next_rank + 1;
    warps.running[w]    = 1'b1;
    warps.barrier[w]    = 1'b0;
    pred.launch_mask[w] = chance(80) ? '1 : NUM_LANES'($urandom | 1);
    new_head(w);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  task automatic start_world();
    int order[NUM_WARPS];
    for (int w = 0; w < NUM_WARPS; w++) order[w] = w;
    order.shuffle();
    next_rank = 0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      pool.active[w] = 1'b0;
      pool.demote[w] = 1'b0;
      relaunch_in[w] = 0;
      release_in[w]  = 0;
    end
    for (int k = 0; k < NUM_WARPS; k++) launch_warp(order[k]);
    for (int s = 0; s < NUM_SCHED; s++) last_valid[s] = 1'b0;
  endtask

  task automatic new_phase();
    pct_free    = $urandom_range(10, 90);
    pct_dep     = $urandom_range(10, 90);
    pct_tag     = $urandom_range(20, 100);
    pct_disable = chance(30) ? 3 : 0;
    pct_pool    = $urandom_range(1, 6);

    // Collectors with SFU or LSU places that stay busy while both ports take
    // their requests, as when every result entry of the pipe is taken
    pct_keep      = chance(25) ? 97 : 0;
    pct_sfu_stall = (pct_keep != 0) ? 0 : 60;
    pct_lsu_stall = (pct_keep != 0) ? 0 : 50;

    // Scarce collectors and tags let several warps reach the top wait count
    if (chance(20)) begin
      pct_free = $urandom_range(2, 6);
      pct_tag  = $urandom_range(2, 10);
    end
  endtask

  function automatic int active_count(int s);
    int n = 0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (sched_of(w) == s && pool.active[w]) n++;
    end
    return n;
  endfunction

  task automatic evolve();
    // Reaction to last cycle's issue
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (last_valid[s]) begin
        automatic int w = last_warp[s];
        automatic bit is_bra = last_outcome[s] == OUT_TAKEN && last_entry[s].ctrl == CTRL_BRA;
        if (last_ends[s] && chance(70)) begin
          if (last_outcome[s] == OUT_TAKEN && last_entry[s].ctrl == CTRL_BAR) begin
            warps.barrier[w] = 1'b1;
            release_in[w]    = $urandom_range(3, 40);
          end else begin
            warps.running[w] = 1'b0;
            relaunch_in[w]   = $urandom_range(3, 60);
          end
        end
        if (is_bra || chance(30)) head.valid[w] = 1'b0;
        else new_head(w);
      end
    end

    for (int w = 0; w < NUM_WARPS; w++) begin
      // Pool membership, with a demote pulse one cycle ahead of leaving
      if (pool.demote[w]) begin
        pool.active[w] = 1'b0;
        pool.demote[w] = 1'b0;
      end else if (pool.active[w] && chance(pct_pool)) begin
        pool.demote[w] = 1'b1;
      end else if (!pool.active[w] && chance(
              pct_pool * 3
          ) && active_count(
              sched_of(w)
          ) < ACTIVE_SLOTS) begin
        pool.active[w] = 1'b1;
      end

      // Lifecycle
      if (!warps.running[w]) begin
        if (relaunch_in[w] > 0) relaunch_in[w]--;
        else launch_warp(w);
      end else if (warps.barrier[w]) begin
        if (release_in[w] > 0) release_in[w]--;
        else warps.barrier[w] = 1'b0;
      end

      // Heads and hazards
      if (!head.valid[w]) begin
        if (chance(40)) new_head(w);
      end else begin
        if (!sb.dep_ready[w] && chance(15)) begin
          sb.dep_ready[w]   = 1'b1;
          sb.guard_ready[w] = 1'b1;
          sb.long_wait[w]   = 1'b0;
        end else if (sb.dep_ready[w] && chance(2)) begin
          sb.dep_ready[w] = 1'b0;
        end
        if (!sb.guard_ready[w] && chance(20)) sb.guard_ready[w] = 1'b1;
        if (coll.warp_long[w] && chance(25)) coll.warp_long[w] = 1'b0;
      end
    end

    // Collectors and tags
    for (int c = 0; c < NUM_COLL; c++) begin
      if ((coll.holds_sfu[c] || coll.holds_lsu[c]) && chance(pct_keep)) continue;
      coll.free[c]      = chance(pct_free);
      coll.holds_sfu[c] = !coll.free[c] && chance(35);
      coll.holds_lsu[c] = !coll.free[c] && !coll.holds_sfu[c] && chance(45);
      coll.conflict[c]  = !coll.free[c] && chance(30);
    end
    for (int s = 0; s < NUM_SCHED; s++) begin
      ldtag.avail[s]   = chance(pct_tag);
      ldtag.tag[s]     = LOAD_TAG_W'($urandom);
      alu_saturated[s] = chance(5);
    end
    sfu_saturated = chance(pct_sfu_stall);
    lsu_saturated = chance(pct_lsu_stall);

    // The cap keeps one collector of each scheduler without an SFU or LSU place
    for (int s = 0; s < NUM_SCHED; s++) begin
      int places;
      places = 0;
      for (int k = 0; k < COLL_PER_SCHED; k++) begin
        automatic int c = s * COLL_PER_SCHED + k;
        if (coll.holds_sfu[c] || coll.holds_lsu[c] ||
            (!coll.free[c] && (ref_fsfu[s][k] || ref_flsu[s][k]))) begin
          places++;
          if (places > COLL_LONG_QUOTA) begin
            coll.free[c]      = 1'b1;
            coll.holds_sfu[c] = 1'b0;
            coll.holds_lsu[c] = 1'b0;
            coll.conflict[c]  = 1'b0;
          end
        end
      end
    end

    if (!issue_en) issue_en = chance(30);
    else issue_en = !chance(pct_disable);

    for (int i = 0; i < NUM_WARPS; i++) begin
      for (int j = 0; j < NUM_WARPS; j++) warps.older[i][j] = (i != j) && is_older(i, j);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  function automatic int lowest_free(int s);
    for (int k = 0; k < COLL_PER_SCHED; k++) begin
      if (coll.free[s*COLL_PER_SCHED+k]) return s * COLL_PER_SCHED + k;
    end
    return -1;
  endfunction

  // Quota places, counting a held follower against the pipe it waits behind
  function automatic int count_places(int s, bit sfu);
    int n = 0;
    for (int k = 0; k < COLL_PER_SCHED; k++) begin
      automatic int c = s * COLL_PER_SCHED + k;
      automatic bit busy = !coll.free[c];
      if (sfu ? (coll.holds_sfu[c] || (busy && ref_fsfu[s][k])) :
                (coll.holds_lsu[c] || (busy && ref_flsu[s][k])))
        n++;
    end
    return n;
  endfunction

  // Collectors taking a place of the SFU or the LSU, a collector with both once
  function automatic int count_long(int s);
    int n = 0;
    for (int k = 0; k < COLL_PER_SCHED; k++) begin
      automatic int c = s * COLL_PER_SCHED + k;
      automatic bit busy = !coll.free[c];
      automatic bit sfu = coll.holds_sfu[c] || (busy && ref_fsfu[s][k]);
      automatic bit lsu = coll.holds_lsu[c] || (busy && ref_flsu[s][k]);
      if (sfu || lsu) n++;
    end
    return n;
  endfunction

  // No place of the pipe: its own quota or the cap on both pipes together
  function automatic bit no_place(int s, bit sfu);
    return count_places(s, sfu) >= (sfu ? COLL_SFU_QUOTA : COLL_LSU_QUOTA) ||
        count_long(s) >= COLL_LONG_QUOTA;
  endfunction

  function automatic bit behind(int w, bit sfu);
    return coll.warp_long[w] && (ref_long_sfu[w] == sfu);
  endfunction

  function automatic bit wants(int w, bit sfu);
    dec_t e = head.entry[w];
    return collector_bound(w) && (e.pipe == (sfu ? PIPE_SFU : PIPE_LSU) || behind(w, sfu));
  endfunction

  function automatic bit tag_blocked(int w);
    return collector_bound(w) && head.entry[w].iclass == CLASS_LOAD && ref_tag_warp >= 0 &&
        ref_tag_warp != w && sched_of(ref_tag_warp) == sched_of(w);
  endfunction

  // Which structural resources the head lacks, as a RES_* bit set
  function automatic int lacking(int w);
    int s = sched_of(w);
    int need = 0;
    if (!collector_bound(w)) return 0;
    if (lowest_free(s) < 0) need |= 1 << RES_COLL;
    if (wants(w, 1) && no_place(s, 1)) need |= 1 << RES_SFU;
    if (wants(w, 0) && no_place(s, 0)) need |= 1 << RES_LSU;
    if (head.entry[w].iclass == CLASS_LOAD && !eff_avail[s]) need |= 1 << RES_TAG;
    return need;
  endfunction

  // Lacking, counting resources reserved for another warp as missing
  function automatic int missing(int w);
    int s = sched_of(w);
    int need = lacking(w);
    if (!collector_bound(w)) return 0;
    if (tag_blocked(w)) need |= 1 << RES_TAG;
    if (ref_res_warp[s] != w) begin
      if (ref_res[s][RES_COLL]) need |= 1 << RES_COLL;
      if (ref_res[s][RES_SFU] && wants(w, 1)) need |= 1 << RES_SFU;
      if (ref_res[s][RES_LSU] && wants(w, 0)) need |= 1 << RES_LSU;
    end
    return need;
  endfunction

  // A load whose scheduler is offered no tag
  function automatic bit tag_exhausted(int w);
    return collector_bound(w) && head.entry[w].iclass == CLASS_LOAD && !eff_avail[sched_of(w)];
  endfunction

  function automatic bit collector_bound(int w);
    dec_t e = head.entry[w];
    return e.fault == FAULT_NONE && e.iclass != CLASS_CTRL && pred.guard_mask[w] != '0;
  endfunction

  function automatic bit uses_reserved(int w);
    int s = sched_of(w);
    if (!collector_bound(w)) return 1'b0;
    if (tag_blocked(w)) return 1'b1;
    if (ref_res_warp[s] == w) return 1'b0;
    if (ref_res[s][RES_COLL]) return 1'b1;
    if (ref_res[s][RES_SFU] && wants(w, 1)) return 1'b1;
    if (ref_res[s][RES_LSU] && wants(w, 0)) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit unblocked(int w);
    return pool.active[w] && head.valid[w] && warps.running[w] && !warps.barrier[w] && !ref_hold[w];
  endfunction

  // A busy collector of the scheduler holds a follower of an SFU or LSU instruction
  function automatic bit follower_held(int s);
    for (int k = 0; k < COLL_PER_SCHED; k++) begin
      if ((ref_fsfu[s][k] || ref_flsu[s][k]) && !coll.free[s*COLL_PER_SCHED+k]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit deps_met(int w);
    dec_t e = head.entry[w];
    if (e.fault != FAULT_NONE) return 1'b1;
    if (e.iclass == CLASS_CTRL || pred.guard_mask[w] == '0) return sb.guard_ready[w];
    return sb.dep_ready[w] && !(coll.warp_long[w] && follower_held(sched_of(w))) &&
        !(behind(w, 1) && no_place(sched_of(w), 1)) && !(behind(w, 0) && no_place(sched_of(w), 0));
  endfunction

  // Longest wait first, at the top count the first to reach it, then launch age
  function automatic bit ranks_before(int a, int b);
    if (ref_wait[a] != ref_wait[b]) return ref_wait[a] > ref_wait[b];
    if (ref_wait[a] == WAIT_LIMIT && ref_full_since[a] != ref_full_since[b])
      return ref_full_since[a] < ref_full_since[b];
    return is_older(a, b);
  endfunction

  // The favoured scheduler takes the offer of a lone free tag
  task automatic offer_tags();
    automatic int favoured = 0;
    if (ref_tag_warp >= 0) favoured = sched_of(ref_tag_warp);
    for (int s = 0; s < NUM_SCHED; s++) begin
      automatic int port = s ^ favoured;
      eff_avail[s] = ldtag.avail[port];
      eff_tag[s]   = int'(ldtag.tag[port]);
    end
  endtask

  task automatic reference();
    offer_tags();
    for (int w = 0; w < NUM_WARPS; w++) begin
      exp_dep[w] = unblocked(w) && deps_met(w);
      exp_ready[w] = issue_en && exp_dep[w] && !(collector_bound(w) && lacking(w) != 0) &&
          !uses_reserved(w);
      nxt_wait[w] = ref_wait[w];
      nxt_hold[w] = 1'b0;
      nxt_long_sfu[w] = ref_long_sfu[w];
    end

    for (int s = 0; s < NUM_SCHED; s++) begin
      automatic int pick = -1;
      automatic int top = -1;
      automatic int starving = -1;
      automatic int oldest = -1;

      for (int w = 0; w < NUM_WARPS; w++) begin
        if (sched_of(w) != s) continue;
        if (exp_ready[w] && ref_wait[w] >= STARVE_CYCLES) begin
          if (starving < 0 || ranks_before(w, starving)) starving = w;
        end
        if (exp_dep[w] && ref_wait[w] >= STARVE_CYCLES) begin
          if (top >= 0 && ref_wait[w] == WAIT_LIMIT && ref_wait[top] == WAIT_LIMIT &&
              ranks_before(w, top) != is_older(w, top))
            n_full_order++;
          if (top < 0 || ranks_before(w, top)) top = w;
        end
        if (exp_ready[w]) begin
          if (oldest < 0 || is_older(w, oldest)) oldest = w;
        end
      end

      if (starving >= 0) begin
        pick = starving;
        n_override++;
      end else if (ref_greedy[s] >= 0 && exp_ready[ref_greedy[s]]) begin
        pick = ref_greedy[s];
        n_greedy++;
      end else begin
        pick = oldest;
      end

      top_of[s] = (top >= 0 && !exp_ready[top]) ? top : -1;

      // Outcome
      for (int k = 0; k < COLL_PER_SCHED; k++) begin
        nxt_fsfu[s][k] = ref_fsfu[s][k];
        nxt_flsu[s][k] = ref_flsu[s][k];
      end
      exp_valid[s] = pick >= 0;
      exp_warp[s]  = pick;
      exp_code[s]  = FAULT_NONE;
      exp_coll[s]  = lowest_free(s);
      if (pick >= 0) begin
        automatic dec_t                 e = head.entry[pick];
        automatic logic [NUM_LANES-1:0] g = pred.guard_mask[pick];
        automatic logic [NUM_LANES-1:0] l = pred.launch_mask[pick];
        exp_mask[s] = g;
        if (e.fault != FAULT_NONE) begin
          exp_outcome[s] = OUT_FAULT;
          exp_code[s]    = e.fault;
          exp_mask[s]    = l;
        end else if (g == '0) begin
          exp_outcome[s] = OUT_ELIDED;
        end else if (e.iclass == CLASS_CTRL) begin
          if (e.ctrl == CTRL_NOP || g == l) begin
            exp_outcome[s] = OUT_TAKEN;
          end else begin
            exp_outcome[s] = OUT_FAULT;
            exp_code[s]    = FAULT_DIVERGENT;
            n_divergent++;
          end
        end else begin
          exp_outcome[s] = OUT_COLL;
          if (coll.warp_long[pick]) n_follow++;
          nxt_fsfu[s][exp_coll[s]-s*COLL_PER_SCHED] = behind(pick, 1);
          nxt_flsu[s][exp_coll[s]-s*COLL_PER_SCHED] = behind(pick, 0);
          if (e.pipe == PIPE_SFU || e.pipe == PIPE_LSU) nxt_long_sfu[pick] = e.pipe == PIPE_SFU;
        end
        nxt_hold[pick] = exp_outcome[s] == OUT_FAULT ||
            (exp_outcome[s] == OUT_TAKEN && (e.ctrl == CTRL_EXIT || e.ctrl == CTRL_BAR));
      end

      // Stall cause
      begin
        automatic bit bank = 1'b0;
        automatic bit short_res = 1'b0;
        automatic bit dep_short = 1'b0;
        automatic bit dep_long = 1'b0;
        automatic bit at_barrier = 1'b0;
        automatic bit empty = 1'b0;
        automatic bit conflict = 1'b0;
        for (int k = 0; k < COLL_PER_SCHED; k++) begin
          if (coll.conflict[s*COLL_PER_SCHED+k]) conflict = 1'b1;
        end
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (sched_of(w) != s) continue;
          if (exp_dep[w] && collector_bound(w)) begin
            if (lacking(w) == (1 << RES_COLL)) bank = 1'b1;
            if (lacking(w) != 0 || uses_reserved(w)) short_res = 1'b1;
          end
          if (unblocked(w) && !deps_met(w)) begin
            if (collector_bound(w) && !sb.dep_ready[w] && sb.long_wait[w]) dep_long = 1'b1;
            else dep_short = 1'b1;
          end
          if (pool.demote[w] && warps.running[w] && !warps.barrier[w]) dep_long = 1'b1;
          if (warps.running[w] && warps.barrier[w]) at_barrier = 1'b1;
          if (pool.active[w] && warps.running[w] && !warps.barrier[w] &&
              (!head.valid[w] || ref_hold[w]))
            empty = 1'b1;
        end
        if (!issue_en) exp_stall[s] = STALL_NO_WARP;
        else if (pick >= 0 && exp_outcome[s] != OUT_FAULT) exp_stall[s] = STALL_NONE;
        else if (bank && conflict) exp_stall[s] = STALL_BANK;
        else if (short_res) exp_stall[s] = STALL_COLLECTOR;
        else if (dep_short) exp_stall[s] = STALL_SHORT;
        else if (dep_long) exp_stall[s] = STALL_LONG;
        else if (at_barrier) exp_stall[s] = STALL_BARRIER;
        else if (empty) exp_stall[s] = STALL_EMPTY;
        else exp_stall[s] = STALL_NO_WARP;
      end

      // Reservations for the longest-waiting starving warp. A collector only
      // when nothing else is missing, quota places whenever they are missing.
      for (int r = 0; r < 3; r++) nxt_res[s][r] = 1'b0;
      nxt_res_warp[s] = -1;
      if (top >= 0 && collector_bound(top)) begin
        automatic int need = missing(top);
        nxt_res[s][RES_COLL] = need == (1 << RES_COLL);
        nxt_res[s][RES_SFU]  = need[RES_SFU];
        nxt_res[s][RES_LSU]  = need[RES_LSU];
        if (nxt_res[s][RES_COLL] || nxt_res[s][RES_SFU] || nxt_res[s][RES_LSU])
          nxt_res_warp[s] = top;
      end

      // Greedy and wait counters
      nxt_greedy[s] = (pick >= 0) ? pick : ref_greedy[s];
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (sched_of(w) != s) continue;
        if (w == pick || !pool.active[w] || pool.demote[w]) nxt_wait[w] = 0;
        else if (exp_dep[w] && ref_wait[w] < WAIT_LIMIT) nxt_wait[w] = ref_wait[w] + 1;
      end
    end

    // Block-wide tag reservation, claimed and kept by the waiting top warp
    // while no tag is offered to it
    nxt_tag_warp = ref_tag_warp;
    if (!(ref_tag_warp >= 0 && top_of[sched_of(ref_tag_warp)] == ref_tag_warp &&
          tag_exhausted(ref_tag_warp))) begin
      automatic int first = (ref_tag_warp >= 0) ? sched_of(ref_tag_warp) : 0;
      nxt_tag_warp = -1;
      for (int k = NUM_SCHED - 1; k >= 0; k--) begin
        automatic int s = k ^ first;
        automatic int t = top_of[s];
        if (t >= 0 && tag_exhausted(t)) nxt_tag_warp = t;
      end
      if (ref_tag_warp >= 0 && nxt_tag_warp >= 0) n_tag_handover++;
    end
  endtask

  task automatic reset_reference();
    for (int w = 0; w < NUM_WARPS; w++) begin
      ref_wait[w]     = 0;
      ref_hold[w]     = 1'b0;
      ref_long_sfu[w] = 1'b0;
      ref_full_since[w] = 0;
      place_run[w]      = 0;
    end
    ref_time = 0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      ref_greedy[s]   = -1;
      ref_res_warp[s] = -1;
      for (int r = 0; r < 3; r++) ref_res[s][r] = 1'b0;
      for (int k = 0; k < COLL_PER_SCHED; k++) begin
        ref_fsfu[s][k] = 1'b0;
        ref_flsu[s][k] = 1'b0;
      end
    end
    ref_tag_warp = -1;
  endtask

  // Dependency-ready warps kept out only by the place limits, with the port of
  // that pipe taking requests, for as long as the issue bound
  task automatic count_place_waits();
    for (int w = 0; w < NUM_WARPS; w++) begin
      automatic int s = sched_of(w);
      automatic bit picked = exp_valid[s] && exp_warp[s] == w;
      automatic bit held_out = (wants(w, 1) && no_place(s, 1) && !sfu_saturated) ||
          (wants(w, 0) && no_place(s, 0) && !lsu_saturated);
      if (exp_dep[w] && held_out && !picked && (lacking(w) & (1 << RES_COLL)) == 0)
        place_run[w]++;
      else place_run[w] = 0;
      if (place_run[w] == ISSUE_BOUND) n_place_idle++;
    end
  endtask

  task automatic commit_reference();
    count_place_waits();
    ref_time++;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (nxt_wait[w] == WAIT_LIMIT && ref_wait[w] != WAIT_LIMIT) ref_full_since[w] = ref_time;
      ref_wait[w]     = nxt_wait[w];
      ref_hold[w]     = nxt_hold[w];
      ref_long_sfu[w] = nxt_long_sfu[w];
    end
    if (nxt_tag_warp >= 0) n_res[RES_TAG]++;
    ref_tag_warp = nxt_tag_warp;
    for (int s = 0; s < NUM_SCHED; s++) begin
      ref_greedy[s]   = nxt_greedy[s];
      ref_res_warp[s] = nxt_res_warp[s];
      for (int k = 0; k < COLL_PER_SCHED; k++) begin
        ref_fsfu[s][k] = nxt_fsfu[s][k];
        ref_flsu[s][k] = nxt_flsu[s][k];
      end
      for (int r = 0; r < 3; r++) begin
        ref_res[s][r] = nxt_res[s][r];
        if (nxt_res[s][r]) n_res[r]++;
      end
      last_valid[s] = exp_valid[s];
      if (exp_valid[s]) begin
        last_warp[s]    = exp_warp[s];
        last_entry[s]   = head.entry[exp_warp[s]];
        last_outcome[s] = exp_outcome[s];
        last_ends[s]    = nxt_hold[exp_warp[s]];
        n_outcome[exp_outcome[s]]++;
      end
      n_stall[int'(exp_stall[s])]++;
    end
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (ref_hold[w] && pool.active[w] && head.valid[w]) n_hold_block++;
      if (coll.warp_long[w] && sb.dep_ready[w] && unblocked(w) && collector_bound(w)) begin
        if (follower_held(sched_of(w))) n_held_out++;
        else if (!deps_met(w)) n_follow_quota++;
      end
      if (unblocked(w) && sb.dep_ready[w] && collector_bound(w) &&
          count_long(sched_of(w)) >= COLL_LONG_QUOTA &&
          ((wants(w, 1) && count_places(sched_of(w), 1) < COLL_SFU_QUOTA) ||
           (wants(w, 0) && count_places(sched_of(w), 0) < COLL_LSU_QUOTA)))
        n_long_cap++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Comparison
  // ---------------------------------------------------------------------------
  task automatic fail(int cycle, string what);
    n_errors++;
    if (n_errors <= 20) $display("cycle %0d: mismatch: %s", cycle, what);
  endtask

  task automatic compare(int cycle);
    n_checks++;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (ready[w] !== exp_ready[w])
        fail(cycle, $sformatf("ready[%0d] %b, expected %b", w, ready[w], exp_ready[w]));
      if (dep_ready_any[w] !== exp_dep[w])
        fail(cycle, $sformatf("dep_ready_any[%0d] %b, expected %b", w, dep_ready_any[w], exp_dep[w]
             ));
    end
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (issue.stall[s] !== exp_stall[s])
        fail(cycle, $sformatf(
             "stall[%0d] %s, expected %s", s, issue.stall[s].name(), exp_stall[s].name()));
      if (issue.valid[s] !== exp_valid[s]) begin
        fail(cycle, $sformatf(
             "valid[%0d] %b, expected %b (warp %0d)", s, issue.valid[s], exp_valid[s], exp_warp[s]
             ));
        continue;
      end
      if (!exp_valid[s]) begin
        if ({issue.to_coll[s], issue.elided[s], issue.taken[s], issue.fault[s]} !== 4'b0)
          fail(cycle, $sformatf("outcome flags set without issue on %0d", s));
        continue;
      end
      if (int'(issue.warp[s]) != exp_warp[s])
        fail(cycle, $sformatf("warp[%0d] %0d, expected %0d", s, issue.warp[s], exp_warp[s]));
      if (issue.entry[s] !== head.entry[exp_warp[s]])
        fail(cycle, $sformatf("entry[%0d] differs from the head of warp %0d", s, exp_warp[s]));
      if (issue.mask[s] !== exp_mask[s])
        fail(cycle, $sformatf("mask[%0d] %h, expected %h", s, issue.mask[s], exp_mask[s]));
      if ({issue.to_coll[s], issue.elided[s], issue.taken[s], issue.fault[s]} !==
          4'(1 << (3 - exp_outcome[s])))
        fail(cycle, $sformatf(
             "outcome[%0d] %b, expected %0d",
             s,
             {
               issue.to_coll[s], issue.elided[s], issue.taken[s], issue.fault[s]
             },
             exp_outcome[s]
             ));
      if (exp_outcome[s] == OUT_FAULT && issue.fault_code[s] !== exp_code[s])
        fail(cycle, $sformatf(
             "fault_code[%0d] %s, expected %s", s, issue.fault_code[s].name(), exp_code[s].name()));
      if (exp_outcome[s] == OUT_COLL) begin
        automatic int w = exp_warp[s];
        if (int'(issue.coll[s]) != exp_coll[s])
          fail(cycle, $sformatf("coll[%0d] %0d, expected %0d", s, issue.coll[s], exp_coll[s]));
        if (issue.fwd[s] !== sb.fwd[w] || issue.fwd_tag[s] !== sb.fwd_tag[w])
          fail(cycle, $sformatf("forwarding of warp %0d", w));
        if (issue.chain[s] !== sb.chain[w] || (sb.chain[w] && issue.chain_tag[s] !== sb.chain_tag[w]))
          fail(cycle, $sformatf("chain of warp %0d", w));
        if (head.entry[w].iclass == CLASS_LOAD && int'(issue.load_tag[s]) != eff_tag[s])
          fail(cycle, $sformatf("load tag of warp %0d", w));
      end else if (issue.chain[s] !== 1'b0) begin
        fail(cycle, $sformatf("chain opened by a non-collector outcome on %0d", s));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Load beside a tag reservation of the other scheduler
  // ---------------------------------------------------------------------------
  // The top warps of scheduler 1 claim the tag reservation in turn. Two tags
  // are free in every second cycle and none in between, so each holder takes
  // the lowest tag and the next top warp claims in the cycle after. A load
  // warp of scheduler 0 must take the highest tag in the first cycle beside a
  // holder. It cannot claim the reservation itself, because an SFU warp short
  // of a place stays the top warp of scheduler 0.
  int turn_issue;
  int turn_tag;
  int turn_holder;
  int turn_claims;

  function automatic dec_t class_entry(bit sfu);
    dec_t e;
    e          = random_entry();
    e.fault    = FAULT_NONE;
    e.ctrl     = CTRL_NOP;
    e.dst_en   = 1'b1;
    e.dst_pred = 1'b0;
    e.src_en   = 3'b001;
    e.opcode   = sfu ? OP_RCP : OP_LD;
    e.iclass   = sfu ? CLASS_SFU : CLASS_LOAD;
    e.pipe     = sfu ? PIPE_SFU : PIPE_LSU;
    return e;
  endfunction

  task automatic place_warp(int w, bit sfu, bit dep);
    pool.active[w]     = 1'b1;
    head.valid[w]      = 1'b1;
    head.entry[w]      = class_entry(sfu);
    pred.guard_mask[w] = pred.launch_mask[w];
    sb.dep_ready[w]    = dep;
    sb.guard_ready[w]  = dep;
  endtask

  task automatic tag_turns();
    automatic int last_holder = -1;
    automatic bit beside;

    // Reset into a fixed world
    @(negedge clk);
    rst_n = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      rank[w]             = w;
      pool.active[w]      = 1'b0;
      pool.demote[w]      = 1'b0;
      warps.running[w]    = 1'b1;
      warps.barrier[w]    = 1'b0;
      head.valid[w]       = 1'b0;
      pred.launch_mask[w] = '1;
      sb.long_wait[w]     = 1'b0;
      coll.warp_long[w]   = 1'b0;
    end
    for (int i = 0; i < NUM_WARPS; i++) begin
      for (int j = 0; j < NUM_WARPS; j++) warps.older[i][j] = (i != j) && is_older(i, j);
    end
    for (int k = 0; k < TURN_HOLDERS; k++) place_warp(2 * k + 1, 1'b0, 1'b1);
    place_warp(TURN_LOAD, 1'b0, 1'b0);
    place_warp(TURN_TOP, 1'b1, 1'b1);

    // Both SFU places of scheduler 0 taken, every other collector free
    for (int c = 0; c < NUM_COLL; c++) begin
      coll.free[c]      = c >= COLL_SFU_QUOTA;
      coll.holds_sfu[c] = c < COLL_SFU_QUOTA;
      coll.holds_lsu[c] = 1'b0;
      coll.conflict[c]  = 1'b0;
    end
    ldtag.avail   = '0;
    ldtag.tag[0]  = LOAD_TAG_W'(TURN_LOW_TAG);
    ldtag.tag[1]  = LOAD_TAG_W'(TURN_HIGH_TAG);
    alu_saturated = '0;
    sfu_saturated = 1'b0;
    lsu_saturated = 1'b0;
    issue_en      = 1'b1;
    reset_reference();
    for (int s = 0; s < NUM_SCHED; s++) last_valid[s] = 1'b0;
    @(posedge clk);

    turn_issue  = -1;
    turn_tag    = -1;
    turn_holder = -1;
    turn_claims = 0;
    for (int step = 0; step < TURN_PRELUDE + TURN_CYCLES; step++) begin
      automatic int turn = step - int'(TURN_PRELUDE);
      @(negedge clk);
      rst_n = 1'b1;

      // No tag in the prelude, then two free tags in every second cycle
      ldtag.avail = {NUM_SCHED{turn >= 0 && turn % 2 == 1}};
      if (turn == 0) begin
        sb.dep_ready[TURN_LOAD]   = 1'b1;
        sb.guard_ready[TURN_LOAD] = 1'b1;
      end
      #1;
      reference();
      compare(CYCLES + step);
      if (issue.valid[0] && int'(issue.warp[0]) == TURN_LOAD && turn_issue < 0) begin
        turn_issue  = turn;
        turn_tag    = int'(issue.load_tag[0]);
        turn_holder = ref_tag_warp;
      end
      @(posedge clk);
      commit_reference();

      // A selected warp leaves the contest
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (exp_valid[s]) head.valid[exp_warp[s]] = 1'b0;
      end
      if (ref_tag_warp >= 0 && ref_tag_warp != last_holder && sched_of(ref_tag_warp) == 1)
        turn_claims++;
      last_holder = ref_tag_warp;
    end

    beside = turn_issue == 1 && turn_tag == TURN_HIGH_TAG && turn_holder >= 0 &&
        sched_of(turn_holder) == 1;
    $display("tag reservation claimed in turn on scheduler 1 %0d times", turn_claims);
    if (turn_issue < 0)
      $display("load of scheduler 0 not selected in %0d cycles of the turns", TURN_CYCLES);
    else
      $display("load of scheduler 0 selected in cycle %0d of the turns with tag %0d", turn_issue,
               turn_tag);
    if (turn_claims != TURN_HOLDERS)
      fail(CYCLES, $sformatf("%0d claims on scheduler 1, expected %0d", turn_claims, TURN_HOLDERS));
    if (!beside)
      fail(CYCLES, "load of scheduler 0 did not take the highest free tag beside the holder");
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  int seed;
  int n_missing;

  initial begin
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    n_checks = 0;
    n_errors = 0;
    new_phase();
    start_world();
    reset_reference();
    evolve();

    repeat (3) @(posedge clk);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % PHASE_LEN == 0) new_phase();
      evolve();
      #1;
      if (cycle == RESET_AT) begin
        rst_n = 1'b0;
        reset_reference();
        for (int s = 0; s < NUM_SCHED; s++) last_valid[s] = 1'b0;
        @(posedge clk);
        continue;
      end
      rst_n = 1'b1;
      reference();
      compare(cycle);
      @(posedge clk);
      commit_reference();
    end

    if (NUM_SCHED == 2) tag_turns();

    // Every feature must have been exercised
    n_missing = 0;
    for (int k = 0; k < 4; k++) if (n_outcome[k] == 0) n_missing++;
    for (int k = 0; k < 8; k++) if (n_stall[k] == 0) n_missing++;
    for (int k = 0; k < 4; k++) if (n_res[k] == 0) n_missing++;
    if (n_override == 0 || n_greedy == 0 || n_divergent == 0 || n_hold_block == 0) n_missing++;
    if (n_follow == 0 || n_held_out == 0 || n_follow_quota == 0) n_missing++;
    if (n_long_cap == 0) n_missing++;
    if (NUM_SCHED == 2 && n_tag_handover == 0) n_missing++;
    if (n_full_order == 0) n_missing++;
    if (n_place_idle == 0) n_missing++;

    $display("outcomes coll %0d elided %0d taken %0d fault %0d (divergent %0d)", n_outcome[0],
             n_outcome[1], n_outcome[2], n_outcome[3], n_divergent);
    $display(
        "stalls none %0d bank %0d coll %0d short %0d long %0d barrier %0d empty %0d nowarp %0d",
        n_stall[0], n_stall[1], n_stall[2], n_stall[3], n_stall[4], n_stall[5], n_stall[6],
        n_stall[7]);
    $display("override %0d greedy %0d hold %0d reserve coll %0d sfu %0d lsu %0d tag %0d",
             n_override, n_greedy, n_hold_block, n_res[0], n_res[1], n_res[2], n_res[3]);
    $display("followers of SFU or LSU %0d, blocked by a held follower %0d, short of a place %0d",
             n_follow, n_held_out, n_follow_quota);
    $display("tag reservation handed over %0d, short of a place by the cap on both pipes %0d",
             n_tag_handover, n_long_cap);
    $display("top warps at the top count ordered against launch age %0d", n_full_order);
    $display("warps held out by the place limits with the port taking requests for %0d cycles %0d",
             ISSUE_BOUND, n_place_idle);
    if (n_missing != 0) begin
      $display("%0d coverage goals not reached", n_missing);
      n_errors++;
    end
    $display("tb_mws_issue: %0d schedulers, %0d cycles checked", NUM_SCHED, n_checks);
    if (n_errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    if (n_errors != 0) $fatal(1, "%0d errors", n_errors);
    $finish;
  end

endmodule

bind mws_issue_sched mws_issue_checker #(
    .NUM_SCHED(NUM_SCHED),
    .NUM_COLL (NUM_COLL),
    .SCHED    (SCHED)
) u_issue_checker (.*);
