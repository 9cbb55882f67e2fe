// =============================================================================
// mws_tb_pool_check.sv
// Pool, promotion and launch-slot checks from the trace
// =============================================================================

module mws_tb_pool_check
  import mws_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
           mws_trace_if.monitor                  trace,
    input  logic                [      WG_W-1:0] launch_wg,
    input  logic                [      PC_W-1:0] launch_pc,
    input  logic                [ NUM_LANES-1:0] launch_mask,
    input  logic                                 done_valid,
    input  logic                                 done_ready,
    input  logic                [      WG_W-1:0] done_wg,
    input  logic                                 ic_req_valid,
    input  logic                                 ic_req_ready,
    input  logic                [      PC_W-1:0] ic_req_addr,
    input  logic                [    WARP_W-1:0] ic_req_warp,
    input  logic                                 ic_rsp_valid,
    input  logic                [    WARP_W-1:0] ic_rsp_warp,
    input  logic                [ NUM_SCHED-1:0] alu_req_valid,
    input  logic                [ NUM_SCHED-1:0] alu_req_ready,
    input  logic [NUM_SCHED-1:0][    WARP_W-1:0] alu_req_warp,
    input  logic [NUM_SCHED-1:0][      PC_W-1:0] alu_req_pc,
    input  logic                                 sfu_req_valid,
    input  logic                                 sfu_req_ready,
    input  logic                [    WARP_W-1:0] sfu_req_warp,
    input  logic                [      PC_W-1:0] sfu_req_pc,
    input  logic                                 lsu_req_valid,
    input  logic                                 lsu_req_ready,
    input  logic                                 lsu_req_store,
    input  logic                [LOAD_TAG_W-1:0] lsu_req_tag,
    input  logic                [    WARP_W-1:0] lsu_req_warp,
    input  logic                [      PC_W-1:0] lsu_req_pc,
    input  logic                                 lsu_rsp_valid,
    input  logic                                 lsu_rsp_ready,
    input  logic                [LOAD_TAG_W-1:0] lsu_rsp_tag,
    input  logic                                 lsu_rsp_error,
    input  logic                                 issue_enable,
    input  logic                                 queue_full,
    output int                                   errors
);

  localparam int unsigned WAKE_BOUND = 4;
  localparam int unsigned DEP_READY_BOUND = 16;
  localparam int unsigned WAIT_COUNT_MAX = 31;
  localparam int unsigned LSU_STALL_RUN = 8;
  localparam int unsigned PIPE_PLACES = 2;
  localparam int unsigned LONG_PLACES = 3;

  // The counts below judge wake and aged classes with a margin, because they
  // rank other warps in the wake bound. The overdue bound uses AGED_RUN with
  // no margin: a candidate is aged in its 65th consecutive candidate cycle.
  localparam int unsigned AGE_MARGIN = 2;
  localparam int unsigned AGED_RUN   = PROMOTE_AGE_LIMIT + 1;

  localparam int unsigned PARK_SLOTS = 2;
  localparam longint      NEVER      = 64'h7FFF_FFFF_FFFF_FFFF;
  localparam int unsigned NO_REQUEST = 1;
  localparam int unsigned MAX_VIEWS  = 32;

  // A record is ready to push once its warp has drained. Zero-mask launches
  // and failed loads with nothing else outstanding drain well inside this.
  localparam int unsigned RECORD_SLACK = 16;

  typedef enum int {
    PIPE_ALU,
    PIPE_SFU,
    PIPE_LSU
  } pipe_t;

  typedef struct {
    int unsigned pc;
    pipe_t       pipe;
    bit          follower;
    pipe_t       behind;
  } held_t;

  // ---------------------------------------------------------------------------
  // Instruction decode
  // ---------------------------------------------------------------------------
  typedef struct {
    bit         legal;
    bit         control;
    bit         alu;
    bit         compare;
    bit         sfu;
    bit         load;
    bit         store;
    bit         guarded;
    bit         guard_negated;
    bit         writes_vector;
    bit [2:0]   reads;
    bit [5:0]   dst;
    bit [5:0]   src[3];
    bit [7:0]   opcode;
    bit [2:0]   guard_pred;
    int         imm;
  } decoded_t;

  function automatic decoded_t decode(longint word);
    decoded_t   d;
    logic [7:0] op;

    op            = word[63:56];
    d             = '{default: '0};
    d.opcode      = op;
    d.guarded     = word[55];
    d.guard_negated = word[54];
    d.guard_pred  = word[53:51];
    d.dst         = word[50:45];
    d.src[0]      = word[44:39];
    d.src[1]      = word[38:33];
    d.src[2]      = word[32:27];
    d.imm         = int'({{5{word[26]}}, word[26:0]});
    d.legal       = 1'b1;
    if (op <= OP_BRA) begin
      d.control = 1'b1;
    end else if (op >= OP_IADD && op <= OP_IADDI || op >= OP_FADD && op <= OP_S2R) begin
      d.alu = 1'b1;
      d.writes_vector = 1'b1;
      case (op)
        OP_IMAD, OP_FFMA:                  d.reads = 3'b111;
        OP_MOV, OP_IADDI, OP_I2F, OP_F2I:  d.reads = 3'b001;
        OP_MOVI, OP_S2R:                   d.reads = 3'b000;
        default:                           d.reads = 3'b011;
      endcase
    end else if (op == OP_ISETP || op == OP_FSETP) begin
      d.compare = 1'b1;
      d.reads   = 3'b011;
    end else if (op >= OP_RCP && op <= OP_LG2) begin
      d.sfu = 1'b1;
      d.writes_vector = 1'b1;
      d.reads = 3'b001;
    end else if (op == OP_LD) begin
      d.load = 1'b1;
      d.writes_vector = 1'b1;
      d.reads = 3'b001;
    end else if (op == OP_ST) begin
      d.store = 1'b1;
      d.reads = 3'b011;
    end else begin
      d.legal = 1'b0;
    end
    return d;
  endfunction

  function automatic decoded_t decode_at(int unsigned pc);
    return decode(mws_imem_read(int'(pc)));
  endfunction

  function automatic int unsigned scheduler_of(int unsigned warp);
    return (NUM_SCHED > 1) ? warp % NUM_SCHED : 0;
  endfunction

  function automatic int unsigned next_pc(int unsigned pc, int unsigned step);
    return (pc + step) % (1 << PC_W);
  endfunction

  // The PC register after a response is written: both words of the pair from
  // an even PC, the upper one only from an odd PC
  function automatic int unsigned pair_end(int unsigned pc);
    return next_pc(pc | 1, 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Per-warp shadow
  // ---------------------------------------------------------------------------
  bit          launched        [NUM_WARPS];
  int unsigned launch_order    [NUM_WARPS];
  int unsigned slot_wg         [NUM_WARPS];
  int unsigned head_pc         [NUM_WARPS];
  bit          live            [NUM_WARPS];
  bit          record_due      [NUM_WARPS];
  bit          at_barrier      [NUM_WARPS];
  bit          from_launch     [NUM_WARPS];
  int unsigned loads_out       [NUM_WARPS];
  int unsigned alu_out         [NUM_WARPS];
  int unsigned sfu_out         [NUM_WARPS];
  bit [63:0]   long_pending    [NUM_WARPS];
  int unsigned long_pc         [NUM_WARPS][NUM_VREGS];
  int unsigned writes_pending  [NUM_WARPS][NUM_VREGS];
  int unsigned candidate_age   [NUM_WARPS];
  int unsigned dep_wait        [NUM_WARPS];
  int unsigned pipe_wait       [NUM_WARPS];
  int unsigned place_wait      [NUM_WARPS];
  bit          quota_starved   [NUM_WARPS];
  bit          last_was_compare[NUM_WARPS];
  bit [2:0]    last_compare_reg[NUM_WARPS];

  // Candidate class, head waits of the last two cycles and seen releases
  bit          wake_class      [NUM_WARPS];
  bit [1:0]    head_waited     [NUM_WARPS];
  bit          barrier_left    [NUM_WARPS];
  longint      last_release    [NUM_SCHED];
  int unsigned release_size    [NUM_SCHED];

  // Fetch shadow: the PC register moves only when a response is written into
  // the buffer, so the buffer is empty while it equals the head PC. The
  // shadow keeps the park slots as a set without their fill order, and the
  // ports do not show when a stopped warp's parked response is discarded, so
  // it keeps every view of the park slots that the ports allow. A view also
  // holds the responses it has written that not all views have, with the
  // cycles of the write. The order monitor judges the park order.
  int unsigned        fetch_pc     [NUM_WARPS];
  int unsigned        request_addr [NUM_WARPS];
  bit                 response_due [NUM_WARPS];
  int unsigned        view_count;
  bit [NUM_WARPS-1:0] view_parked  [MAX_VIEWS];
  bit [NUM_WARPS-1:0] view_written [MAX_VIEWS];
  longint             view_first   [MAX_VIEWS][NUM_WARPS];
  longint             view_last    [MAX_VIEWS][NUM_WARPS];
  int unsigned        next_count;
  bit [NUM_WARPS-1:0] next_parked  [MAX_VIEWS];
  bit [NUM_WARPS-1:0] next_written [MAX_VIEWS];
  longint             next_first   [MAX_VIEWS][NUM_WARPS];
  longint             next_last    [MAX_VIEWS][NUM_WARPS];
  longint             work_first   [NUM_WARPS];
  longint             work_last    [NUM_WARPS];
  longint             settled_first[NUM_WARPS];

  // Past the view limit the shadow keeps only, per warp, the first cycle in
  // which a response that came may have been written, until each such
  // response is settled by a request or an issue of its warp
  bit                 views_lost;
  bit                 view_overflow;
  longint             due_from     [NUM_WARPS];

  // Predicates and launch mask, for the guard mask of a head
  bit [NUM_LANES-1:0] predicate[NUM_WARPS][NUM_PREGS];
  bit [NUM_LANES-1:0] warp_mask[NUM_WARPS];

  // Candidate age if the restart of a candidate without a head did happen,
  // where the testbench cannot tell whether the head had arrived
  int unsigned least_age       [NUM_WARPS];

  // Armed wake bounds
  bit          wake_armed      [NUM_WARPS];
  bit          wake_applies    [NUM_WARPS];
  int unsigned wake_start      [NUM_WARPS];
  bit          wake_restarted  [NUM_WARPS];
  bit          wake_launch_aged[NUM_WARPS];

  // Instructions selected and not yet in a dispatch register, so in a
  // collector, as seen from the issue trace and the pipe request ports
  held_t       held            [NUM_WARPS][$];
  int unsigned wait_count      [NUM_WARPS];
  longint      full_since      [NUM_WARPS];
  bit          previous_dep_ready[NUM_WARPS];

  // Aged candidates passed by later promotions
  bit          aged_tracked    [NUM_WARPS];
  int unsigned aged_ahead      [NUM_WARPS];
  int unsigned aged_passes     [NUM_WARPS];

  bit          wake_aged_seen  [NUM_WARPS];
  bit          wake_two_free   [NUM_WARPS];

  // Ranking ages of the cycle before, ahead of any restart by a write in it,
  // the unbroken run of the trace candidate bit and the cycle of a load error
  int unsigned rank_age        [NUM_WARPS];
  int unsigned rank_least      [NUM_WARPS];
  int unsigned candidate_run   [NUM_WARPS];
  longint      halted_at       [NUM_WARPS];

  // Records with a known making cycle
  bit          record_known    [NUM_WARPS];
  longint      record_born     [NUM_WARPS];
  int unsigned records_passed  [NUM_WARPS];
  int unsigned last_pushed;

  int unsigned tag_warp        [LOAD_TAGS];
  int unsigned tags_in_use;
  int          tag_holder;
  int          collector_holder[NUM_SCHED];
  int unsigned launch_count;
  longint      cycle;

  logic [NUM_SCHED-1:0] alu_holding;
  logic                 sfu_holding;
  logic                 lsu_holding;

  logic [NUM_WARPS-1:0] previous_active;
  logic [NUM_WARPS-1:0] previous_candidate;

  // Cover counts, read by the test flow at the end
  int unsigned wake_events;
  int unsigned wake_checked;
  int unsigned double_wakes;
  int unsigned double_wakes_barrier;
  int unsigned aged_promotions;
  int unsigned aged_late_class;
  int unsigned aged_barrier;
  int unsigned sfu_starved_issues;
  int unsigned dep_windows;
  int unsigned half_forced;
  int unsigned all_demoted;
  int unsigned compare_then_guard;
  int unsigned divergent_three_pipes;
  int unsigned elided_pending_source;
  int unsigned follower_stalls;
  int unsigned tag_starved_both;
  int unsigned tag_starved_full;
  int unsigned alu_issue_no_tag;
  int unsigned reserve_halts;
  int unsigned wake_aged_checked;
  int unsigned wake_overdue_checked;
  int unsigned aged_tracked_count;
  int unsigned longest_candidate;
  int unsigned longest_wait;
  int          longest_wait_warp;
  int unsigned overdue_checks;
  int unsigned overdue_unsure;
  int unsigned overdue_halted;
  int unsigned record_bypasses;
  int unsigned records_pushed;
  int unsigned cap_meetings;
  int unsigned longest_alu_wait;
  int unsigned collector_exempt_windows;
  int unsigned longest_collector_exempt;
  int unsigned collector_full_windows;
  int unsigned cap_refusals;
  int unsigned sfu_place_windows;
  int unsigned lsu_place_windows;
  int unsigned longest_place_exempt;
  int unsigned lsu_heads_full;
  int unsigned lsu_heads_places;
  int unsigned reserved_tag_takes;
  int unsigned full_takes[NUM_WARPS];
  int unsigned most_full_takes;
  int unsigned full_load_waits;
  int unsigned starve_tag_losses   [NUM_SCHED];
  int unsigned longest_tag_loss;
  int          last_top            [NUM_SCHED];
  int unsigned release_wakes;
  int unsigned barrier_releases;
  int unsigned lsu_saturated_cycles;
  int unsigned sfu_saturated_cycles;
  int unsigned tags_exhausted_cycles;
  int unsigned tags_exhausted_run;
  int unsigned longest_exhausted_run;
  int unsigned stall_launches;
  int unsigned lsu_low_run;
  int unsigned restarts;
  int unsigned restarts_unsure;
  int unsigned views_most;
  int unsigned lost_cycles;
  int unsigned restart_wakes_aged;

  // Single-cycle cover strobes
  logic cover_double_wake_barrier;
  logic cover_aged_promotion;
  logic cover_sfu_starved_issue;
  logic cover_half_forced;
  logic cover_all_demoted;
  logic cover_compare_then_guard;
  logic cover_divergent_three_pipes;
  logic cover_elided_pending_source;
  logic cover_collectors_full;
  logic cover_cap_refused;

  function automatic void fail(string message);
    errors++;
    $display("ERROR pool: %s at cycle %0d", message, cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Fetch shadow views
  // ---------------------------------------------------------------------------
  task automatic forget_fetch(int unsigned w);
    request_addr[w] = NO_REQUEST;
    response_due[w] = 1'b0;
    for (int v = 0; v < view_count; v++) begin
      view_parked[v][w]  = 1'b0;
      view_written[v][w] = 1'b0;
    end
  endtask

  // Views with the same slots and writes merge, and their write cycles widen
  task automatic add_view(bit [NUM_WARPS-1:0] parked, bit [NUM_WARPS-1:0] written);
    for (int v = 0; v < next_count; v++) begin
      if (next_parked[v] != parked || next_written[v] != written) continue;
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (!written[w]) continue;
        if (work_first[w] < next_first[v][w]) next_first[v][w] = work_first[w];
        if (work_last[w] > next_last[v][w]) next_last[v][w] = work_last[w];
      end
      return;
    end
    if (next_count == MAX_VIEWS) begin
      view_overflow = 1'b1;
      return;
    end
    next_parked[next_count]  = parked;
    next_written[next_count] = written;
    foreach (work_first[w]) begin
      next_first[next_count][w] = work_first[w];
      next_last[next_count][w]  = work_last[w];
    end
    next_count++;
  endtask

  task automatic take_next_views();
    view_count = next_count;
    for (int v = 0; v < next_count; v++) begin
      view_parked[v]  = next_parked[v];
      view_written[v] = next_written[v];
      for (int w = 0; w < NUM_WARPS; w++) begin
        view_first[v][w] = next_first[v][w];
        view_last[v][w]  = next_last[v][w];
      end
    end
    if (view_count > views_most) views_most = view_count;
  endtask

  // Keep the views in which warp w's response was written (written = 1) or
  // neither written nor parked (written = 0). Found is 0 when none is left.
  task automatic keep_views(int unsigned w, bit written, output bit found);
    found      = 1'b0;
    next_count = 0;
    for (int v = 0; v < view_count; v++) begin
      if (written ? !view_written[v][w] : view_written[v][w] || view_parked[v][w]) continue;
      foreach (work_first[x]) begin
        work_first[x] = view_first[v][x];
        work_last[x]  = view_last[v][x];
      end
      add_view(view_parked[v], view_written[v]);
    end
    if (next_count == 0) return;
    take_next_views();
    found = 1'b1;
  endtask

  // A response written in every view moves the PC register, and one neither
  // written nor parked in any view was dropped
  task automatic settle_fetch(int unsigned w);
    bit all_written;
    bit any_held;
    if (!response_due[w]) return;
    all_written = 1'b1;
    any_held    = 1'b0;
    for (int v = 0; v < view_count; v++) begin
      if (!view_written[v][w]) all_written = 1'b0;
      if (view_written[v][w] || view_parked[v][w]) any_held = 1'b1;
    end
    if (all_written) begin
      settled_first[w] = NEVER;
      for (int v = 0; v < view_count; v++) begin
        if (view_first[v][w] < settled_first[w]) settled_first[w] = view_first[v][w];
      end
      fetch_pc[w]     = pair_end(fetch_pc[w]);
      response_due[w] = 1'b0;
      for (int v = 0; v < view_count; v++) view_written[v][w] = 1'b0;
    end else if (!any_held) begin
      response_due[w] = 1'b0;
    end
  endtask

  task automatic clear_warp(int unsigned w);
    launched[w]         = 1'b0;
    live[w]             = 1'b0;
    record_due[w]       = 1'b0;
    at_barrier[w]       = 1'b0;
    from_launch[w]      = 1'b0;
    loads_out[w]        = 0;
    alu_out[w]          = 0;
    sfu_out[w]          = 0;
    long_pending[w]     = '0;
    candidate_age[w]    = 0;
    dep_wait[w]         = 0;
    pipe_wait[w]        = 0;
    quota_starved[w]    = 1'b0;
    wake_armed[w]       = 1'b0;
    last_was_compare[w] = 1'b0;
    wait_count[w]       = 0;
    full_since[w]       = 0;
    full_takes[w]       = 0;
    aged_tracked[w]     = 1'b0;
    record_known[w]     = 1'b0;
    records_passed[w]   = 0;
    wake_class[w]       = 1'b0;
    head_waited[w]      = '0;
    barrier_left[w]     = 1'b0;
    forget_fetch(w);
    least_age[w]        = 0;
    rank_age[w]         = 0;
    rank_least[w]       = 0;
    candidate_run[w]    = 0;
    halted_at[w]        = -1;
    warp_mask[w]        = '0;
    for (int p = 0; p < NUM_PREGS; p++) predicate[w][p] = '0;
    held[w].delete();
    foreach (writes_pending[w][r]) writes_pending[w][r] = 0;
  endtask

  task automatic clear_all();
    views_lost      = 1'b0;
    view_count      = 1;
    view_parked[0]  = '0;
    view_written[0] = '0;
    for (int w = 0; w < NUM_WARPS; w++) clear_warp(w);
    tags_in_use  = 0;
    tag_holder   = -1;
    foreach (collector_holder[s]) collector_holder[s] = -1;
    launch_count = 0;
    last_pushed  = NUM_WARPS - 1;
    tags_exhausted_run = 0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      last_release[s] = -8;
      release_size[s] = 0;
    end
  endtask

  initial begin
    errors                = 0;
    cycle                 = 0;
    wake_events           = 0;
    wake_checked          = 0;
    double_wakes          = 0;
    double_wakes_barrier  = 0;
    aged_promotions       = 0;
    aged_late_class       = 0;
    aged_barrier          = 0;
    sfu_starved_issues    = 0;
    dep_windows           = 0;
    half_forced           = 0;
    all_demoted           = 0;
    compare_then_guard    = 0;
    divergent_three_pipes = 0;
    elided_pending_source = 0;
    follower_stalls       = 0;
    tag_starved_both      = 0;
    tag_starved_full      = 0;
    alu_issue_no_tag      = 0;
    reserve_halts         = 0;
    wake_aged_checked     = 0;
    wake_overdue_checked  = 0;
    aged_tracked_count    = 0;
    longest_candidate     = 0;
    longest_wait          = 0;
    longest_wait_warp     = -1;
    overdue_checks        = 0;
    overdue_unsure        = 0;
    overdue_halted        = 0;
    record_bypasses       = 0;
    records_pushed        = 0;
    cap_meetings          = 0;
    longest_alu_wait      = 0;
    collector_exempt_windows = 0;
    longest_collector_exempt = 0;
    collector_full_windows   = 0;
    cap_refusals             = 0;
    sfu_place_windows        = 0;
    lsu_place_windows        = 0;
    longest_place_exempt     = 0;
    lsu_heads_full           = 0;
    lsu_heads_places         = 0;
    reserved_tag_takes       = 0;
    most_full_takes          = 0;
    full_load_waits          = 0;
    longest_tag_loss         = 0;
    foreach (starve_tag_losses[s]) starve_tag_losses[s] = 0;
    foreach (last_top[s]) last_top[s] = -1;
    release_wakes         = 0;
    barrier_releases      = 0;
    lsu_saturated_cycles  = 0;
    sfu_saturated_cycles  = 0;
    tags_exhausted_cycles = 0;
    longest_exhausted_run = 0;
    stall_launches        = 0;
    lsu_low_run           = 0;
    foreach (previous_dep_ready[w]) previous_dep_ready[w] = 1'b0;
    previous_active       = '0;
    previous_candidate    = '0;
    alu_holding           = '0;
    sfu_holding           = 1'b0;
    lsu_holding           = 1'b0;
    restarts              = 0;
    restarts_unsure       = 0;
    views_most            = 1;
    lost_cycles           = 0;
    restart_wakes_aged    = 0;
    clear_all();
  end

  // ---------------------------------------------------------------------------
  // Views of the current cycle
  // ---------------------------------------------------------------------------
  function automatic bit uses_long(int unsigned w, decoded_t d);
    for (int k = 0; k < 3; k++) begin
      if (d.reads[k] && long_pending[w][d.src[k]]) return 1'b1;
    end
    return d.writes_vector && long_pending[w][d.dst];
  endfunction

  // A pending warp whose buffer emptied when an elided head demoted it has no
  // head to judge, and waits while any load or SFU result of it is
  // outstanding. Warps at a barrier are classed by their release instead.
  function automatic bit headless_wait(int unsigned w, bit empty);
    return empty && !trace.warp_active[w] && !at_barrier[w] && long_pending[w] != '0;
  endfunction

  function automatic bit uses_register(decoded_t d, int unsigned r);
    for (int k = 0; k < 3; k++) begin
      if (d.reads[k] && int'(d.src[k]) == r) return 1'b1;
    end
    return d.writes_vector && int'(d.dst) == r;
  endfunction

  function automatic bit [NUM_LANES-1:0] guard_mask(int unsigned w, decoded_t d);
    bit [NUM_LANES-1:0] mask;
    mask = d.guarded ? predicate[w][d.guard_pred] : '1;
    if (d.guarded && d.guard_negated) mask = ~mask;
    return mask & warp_mask[w];
  endfunction

  // A non-control head with a zero guard mask is elided. Its guard predicate
  // has no pending write once the warp is dependency-ready, so the mask is
  // final then.
  function automatic bit head_elided(int unsigned w);
    decoded_t head;
    head = decode_at(head_pc[w]);
    return head.legal && !head.control && guard_mask(w, head) == '0;
  endfunction

  // A head that faults when selected, after which the block discards the
  // warp's fetch responses at a time the ports do not show
  function automatic bit head_may_fault(int unsigned w);
    decoded_t           head;
    bit [NUM_LANES-1:0] mask;
    head = decode_at(head_pc[w]);
    if (!head.legal || mws_imem_error(int'(head_pc[w] & ~32'd1)) != 0) return 1'b1;
    if (!head.control || head.opcode == OP_NOP) return 1'b0;
    mask = guard_mask(w, head);
    return mask != '0 && mask != warp_mask[w];
  endfunction

  function automatic int unsigned free_slots(int unsigned s);
    int unsigned active;
    active = 0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (scheduler_of(w) == s && trace.warp_active[w]) active++;
    end
    return ACTIVE_SLOTS - active;
  endfunction

  function automatic bit is_candidate(int unsigned w);
    return trace.warp_candidate[w] && !trace.warp_active[w];
  endfunction

  // Candidates that may be promoted before a fresh wake: wake candidates woken
  // up to three cycles earlier, and older ones woken in the same cycle. The
  // trace candidate bit may lag by a cycle, so ties within it count as ahead.
  function automatic bit fresh_wake(int unsigned x, int unsigned age);
    return wake_class[x] && age <= WAKE_BOUND + AGE_MARGIN;
  endfunction

  // The overdue candidate ranks ahead of every wake candidate. Any candidate
  // that may be aged in this cycle stands for it, counted once.
  function automatic int unsigned ranked_ahead(int unsigned w);
    int unsigned count;
    bit          overdue;
    count   = 0;
    overdue = 1'b0;
    for (int x = 0; x < NUM_WARPS; x++) begin
      if (x == w || scheduler_of(x) != scheduler_of(w) || !is_candidate(x)) continue;
      if (fresh_wake(x, least_age[x]) && least_age[x] + 1 >= least_age[w] ||
          fresh_wake(x, candidate_age[x]) && candidate_age[x] + 1 >= least_age[w])
        count++;
      else if (candidate_age[x] + 1 >= AGED_RUN) overdue = 1'b1;
    end
    return count + int'(overdue);
  endfunction

  // The overdue candidate that ranked_ahead counts for a fresh wake
  function automatic bit overdue_ahead(int unsigned w);
    for (int x = 0; x < NUM_WARPS; x++) begin
      if (x == w || scheduler_of(x) != scheduler_of(w) || !is_candidate(x)) continue;
      if (fresh_wake(x, least_age[x]) && least_age[x] + 1 >= least_age[w] ||
          fresh_wake(x, candidate_age[x]) && candidate_age[x] + 1 >= least_age[w])
        continue;
      if (candidate_age[x] + 1 >= AGED_RUN) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit barrier_candidate_in(int unsigned s);
    for (int x = 0; x < NUM_WARPS; x++) begin
      if (scheduler_of(x) == s && is_candidate(x) && at_barrier[x]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Scheduler 1 is favoured while one of its warps holds the load tag
  // reservation. Tags freed by a response count from the next cycle.
  function automatic int unsigned favoured_scheduler();
    return (tag_holder >= 0 && scheduler_of(tag_holder) == 1) ? 1 : 0;
  endfunction

  function automatic bit tag_offered(int unsigned s);
    int unsigned tags_free;
    tags_free = LOAD_TAGS - tags_in_use;
    if (tags_free == 0) return 1'b0;
    return NUM_SCHED == 1 || tags_free >= 2 || s == favoured_scheduler();
  endfunction

  // The head's own port is stalled. A load is also saturated when no tag is
  // offered to its scheduler, and free tags held by the reservation do not
  // count.
  function automatic bit port_saturated(int unsigned w, decoded_t d);
    int unsigned s;
    bit          lsu_stalled;
    s           = scheduler_of(w);
    lsu_stalled = lsu_req_valid && !lsu_req_ready;
    if (!d.legal || d.control) return 1'b0;
    if (d.sfu) return sfu_req_valid && !sfu_req_ready;
    if (d.store) return lsu_stalled;
    if (d.load) return lsu_stalled || !tag_offered(s);
    return alu_req_valid[s] && !alu_req_ready[s];
  endfunction

  // An SFU or LSU place, for the instruction itself or as a follower
  function automatic bit needs_place(int unsigned w, decoded_t d, pipe_t pipe);
    pipe_t behind;
    if (!d.legal || d.control) return 1'b0;
    behind = follows(w);
    if (pipe == PIPE_SFU) return d.sfu || behind == PIPE_SFU;
    return d.load || d.store || behind == PIPE_LSU;
  endfunction

  // No place of a pipe that the head needs is left by the place limits. A
  // free place reserved for another warp does not count.
  function automatic bit places_saturated(int unsigned w, decoded_t d);
    int unsigned s;
    s = scheduler_of(w);
    return needs_place(w, d, PIPE_SFU) && !place_available(s, PIPE_SFU) ||
        needs_place(w, d, PIPE_LSU) && !place_available(s, PIPE_LSU);
  endfunction

  function automatic bit pipe_saturated(int unsigned w, decoded_t d);
    return port_saturated(w, d) || places_saturated(w, d);
  endfunction

  function automatic int unsigned collectors_held(int unsigned s);
    int unsigned count;
    count = 0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (scheduler_of(w) == s) count += held[w].size();
    end
    return count;
  endfunction

  function automatic bit holds_pipe(int unsigned w, pipe_t pipe);
    foreach (held[w][i]) if (held[w][i].pipe == pipe) return 1'b1;
    return 1'b0;
  endfunction

  // Places taken by the collectors of a scheduler. A held follower takes a
  // place of the pipe it waits behind and one of its own pipe.
  function automatic bit takes_place(held_t entry, pipe_t pipe);
    return entry.pipe == pipe || entry.follower && entry.behind == pipe;
  endfunction

  function automatic int unsigned places(int unsigned s, pipe_t pipe);
    int unsigned count;
    count = 0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (scheduler_of(w) != s) continue;
      for (int i = 0; i < held[w].size(); i++) if (takes_place(held[w][i], pipe)) count++;
    end
    return count;
  endfunction

  function automatic int unsigned long_places(int unsigned s);
    int unsigned count;
    count = 0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (scheduler_of(w) != s) continue;
      for (int i = 0; i < held[w].size(); i++) begin
        if (takes_place(held[w][i], PIPE_SFU) || takes_place(held[w][i], PIPE_LSU)) count++;
      end
    end
    return count;
  endfunction

  function automatic bit place_available(int unsigned s, pipe_t pipe);
    return places(s, pipe) < PIPE_PLACES && long_places(s) < LONG_PLACES;
  endfunction

  // No collector is free, or each free one is reserved for another warp
  function automatic bit collectors_saturated(int unsigned w);
    int unsigned s;
    s = scheduler_of(w);
    if (collectors_held(s) >= COLL_PER_SCHED) return 1'b1;
    return collector_holder[s] >= 0 && collector_holder[s] != int'(w);
  endfunction

  // The pipe of the older SFU or LSU instruction a warp's next selection
  // would follow, or the ALU when there is none
  function automatic pipe_t follows(int unsigned w);
    for (int i = 0; i < held[w].size(); i++) if (held[w][i].pipe != PIPE_ALU) return held[w][i].pipe;
    return PIPE_ALU;
  endfunction

  // The dependency-ready starving warp with the largest wait count at the
  // start of the cycle, the oldest on a tie
  // Longest wait first, at the top count the first to reach it, then launch age
  function automatic bit waited_before(int w, int other);
    if (wait_count[w] != wait_count[other]) return wait_count[w] > wait_count[other];
    if (wait_count[w] == WAIT_COUNT_MAX && full_since[w] != full_since[other])
      return full_since[w] < full_since[other];
    return launch_order[w] < launch_order[other];
  endfunction

  function automatic int top_warp(int unsigned s);
    int best;
    best = -1;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (scheduler_of(w) != s || !trace.warp_active[w] || !trace.warp_dep_ready[w]) continue;
      if (wait_count[w] < STARVE_CYCLES) continue;
      if (best < 0 || waited_before(w, best)) best = w;
    end
    return best;
  endfunction

  // Everything but a collector is there for the warp's head
  function automatic bit lacks_only_collector(int w);
    int unsigned s;
    decoded_t    head;
    if (w < 0 || trace.warp_ready[w]) return 1'b0;
    s    = scheduler_of(w);
    head = decode_at(head_pc[w]);
    if (!head.legal || head.control || collectors_held(s) < COLL_PER_SCHED) return 1'b0;
    if (places_saturated(w, head)) return 1'b0;
    return !head.load || tag_offered(s) &&
        (tag_holder < 0 || tag_holder == w || scheduler_of(tag_holder) != s);
  endfunction

  function automatic bit holds_alu_follower(int unsigned w);
    foreach (held[w][i]) if (held[w][i].follower && held[w][i].pipe == PIPE_ALU) return 1'b1;
    return 1'b0;
  endfunction

  // Dependency-ready, not ready, with a load at the head and no tag for it
  function automatic bit starved_on_tag(int unsigned w);
    if (!trace.warp_active[w] || !trace.warp_dep_ready[w] || trace.warp_ready[w]) return 1'b0;
    if (wait_count[w] < STARVE_CYCLES || tag_offered(scheduler_of(w))) return 1'b0;
    return decode_at(head_pc[w]).load;
  endfunction

  // The starving warp a reservation would be made for
  function automatic int longest_starving(int unsigned s);
    int best;
    best = -1;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (scheduler_of(w) != s || !trace.warp_active[w] || wait_count[w] < STARVE_CYCLES) continue;
      if (!(trace.warp_dep_ready[w] || previous_dep_ready[w])) continue;
      if (best < 0 || waited_before(w, best)) best = w;
    end
    return best;
  endfunction

  function automatic bit aged_launch_waiting(int unsigned s);
    for (int x = 0; x < NUM_WARPS; x++) begin
      if (scheduler_of(x) == s && is_candidate(x) && from_launch[x] &&
          least_age[x] + AGE_MARGIN >= PROMOTE_AGE_LIMIT)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit aged_waiting(int unsigned s);
    for (int x = 0; x < NUM_WARPS; x++) begin
      if (scheduler_of(x) == s && is_candidate(x) && candidate_age[x] + AGE_MARGIN >= PROMOTE_AGE_LIMIT)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Another candidate surely ranks ahead of x among the aged ones of the cycle
  // before: it waited longer in every view of the restarts, or as long and is
  // older
  function automatic bit surely_ahead(int unsigned y, int unsigned x);
    return rank_least[y] > rank_age[x] ||
        rank_least[y] == rank_age[x] && launch_order[y] < launch_order[x];
  endfunction

  function automatic bit may_be_overdue(int unsigned x);
    if (!previous_candidate[x] || rank_age[x] < AGED_RUN) return 1'b0;
    for (int y = 0; y < NUM_WARPS; y++) begin
      if (y != x && scheduler_of(y) == scheduler_of(x) && previous_candidate[y] &&
          surely_ahead(y, x))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int surely_overdue(int unsigned s);
    for (int x = 0; x < NUM_WARPS; x++) begin
      if (scheduler_of(x) == s && previous_candidate[x] && rank_least[x] >= AGED_RUN &&
          may_be_overdue(x))
        return x;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Checks and shadow update, once per cycle
  // ---------------------------------------------------------------------------
  always @(posedge trace.clk) begin
    bit          woken_sfu  [NUM_WARPS];
    bit          released   [NUM_WARPS];
    int unsigned wakes_sfu  [NUM_SCHED];
    int unsigned wakes_load [NUM_SCHED];
    bit          issued_now [NUM_WARPS];
    bit          [NUM_VREGS-1:0] long_written [NUM_WARPS];
    bit          head_waits   [NUM_WARPS];
    bit          buffer_empty [NUM_WARPS];
    bit          headless_sure [NUM_WARPS];
    bit          headless_maybe[NUM_WARPS];
    bit          long_landed  [NUM_WARPS];
    int          top        [NUM_SCHED];
    int          claimant   [NUM_SCHED];
    int          holder_now;
    bit          holder_ends;

    cycle++;
    cover_double_wake_barrier   = 1'b0;
    cover_aged_promotion        = 1'b0;
    cover_sfu_starved_issue     = 1'b0;
    cover_half_forced           = 1'b0;
    cover_all_demoted           = 1'b0;
    cover_compare_then_guard    = 1'b0;
    cover_divergent_three_pipes = 1'b0;
    cover_elided_pending_source = 1'b0;
    cover_collectors_full       = 1'b0;
    cover_cap_refused           = 1'b0;

    if (!trace.rst_n) begin
      clear_all();
      alu_holding        = '0;
      sfu_holding        = 1'b0;
      lsu_holding        = 1'b0;
      previous_active    = '0;
      previous_candidate = '0;
    end else begin
      foreach (issued_now[w]) begin
        issued_now[w]   = 1'b0;
        woken_sfu[w]    = 1'b0;
        released[w]     = 1'b0;
        long_written[w] = '0;
        buffer_empty[w] = fetch_pc[w] == head_pc[w];
        head_waits[w]   = live[w] && (uses_long(w, decode_at(head_pc[w])) || headless_wait(w, buffer_empty[w]));
        headless_sure[w]  = 1'b0;
        headless_maybe[w] = 1'b0;
        long_landed[w]  = 1'b0;
      end
      for (int s = 0; s < NUM_SCHED; s++) begin
        wakes_sfu[s]  = 0;
        wakes_load[s] = 0;
        if (trace.issue_valid[s]) issued_now[trace.issue_warp[s]] = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Fetch shadow
      // -----------------------------------------------------------------------
      // One response is written into the buffers per cycle. A parked response
      // is written in the first cycle its buffer is empty and goes ahead of a
      // new one, which then parks in the slot it leaves. A response that has
      // to wait with both slots taken is dropped. The parked response of a
      // warp that stopped, or whose head may have faulted, may be discarded
      // in any cycle, and so may a new response of such a warp.
      begin
        bit [NUM_WARPS-1:0] alive;
        bit [NUM_WARPS-1:0] doubtful;
        bit [NUM_WARPS-1:0] empty;
        int                 arriving;

        alive    = '0;
        doubtful = '0;
        empty    = '0;
        for (int w = 0; w < NUM_WARPS; w++) begin
          alive[w]    = live[w];
          doubtful[w] = !live[w] || head_may_fault(w);
          empty[w]    = buffer_empty[w];
        end
        arriving = -1;
        if (ic_rsp_valid && live[ic_rsp_warp] &&
            request_addr[ic_rsp_warp] == (fetch_pc[ic_rsp_warp] & ~32'd1)) begin
          arriving = int'(ic_rsp_warp);
          response_due[arriving] = 1'b1;
          due_from[arriving]     = buffer_empty[arriving] ? cycle : cycle + 1;
        end

        next_count    = 0;
        view_overflow = 1'b0;
        for (int v = 0; v < view_count && !views_lost; v++) begin
          int                 dead[$];
          dead.delete();
          for (int w = 0; w < NUM_WARPS; w++) if (view_parked[v][w] && doubtful[w]) dead.push_back(w);
          if (arriving >= 0 && (view_parked[v][arriving] || view_written[v][arriving])) continue;

          for (int subset = 0; subset < (1 << dead.size()); subset++) begin
            bit [NUM_WARPS-1:0] parked;
            bit [NUM_WARPS-1:0] writable;
            int                 choices[$];
            parked = view_parked[v];
            foreach (dead[i]) if (subset[i]) parked[dead[i]] = 1'b0;
            writable = parked & alive & empty & ~view_written[v];
            choices.delete();
            for (int w = 0; w < NUM_WARPS; w++) if (writable[w]) choices.push_back(w);
            if (choices.size() == 0) choices.push_back(-1);

            foreach (choices[c]) begin
              for (int discard = 0; discard < ((arriving >= 0 && doubtful[arriving]) ? 2 : 1); discard++) begin
                bit [NUM_WARPS-1:0] slots;
                bit [NUM_WARPS-1:0] written;
                slots   = parked;
                written = view_written[v];
                foreach (work_first[w]) begin
                  work_first[w] = view_first[v][w];
                  work_last[w]  = view_last[v][w];
                end
                if (choices[c] >= 0) begin
                  slots[choices[c]]      = 1'b0;
                  written[choices[c]]    = 1'b1;
                  work_first[choices[c]] = cycle;
                  work_last[choices[c]]  = cycle;
                end
                if (arriving >= 0 && discard == 0) begin
                  if (empty[arriving] && choices[c] < 0) begin
                    written[arriving]    = 1'b1;
                    work_first[arriving] = cycle;
                    work_last[arriving]  = cycle;
                  end else if ($countones(slots) < PARK_SLOTS) begin
                    slots[arriving] = 1'b1;
                  end
                end
                add_view(slots, written);
              end
            end
          end
        end
        if (views_lost) begin
          lost_cycles++;
        end else if (view_overflow) begin
          views_lost = 1'b1;
        end else if (next_count == 0) begin
          fail($sformatf("fetch response of warp %0d meets a response of it still held in the fetch shadow",
                         arriving));
          forget_fetch(arriving);
        end else begin
          take_next_views();
        end

        // A warp without a head restarts on a write only when no view has
        // written its head before or in this cycle
        for (int w = 0; w < NUM_WARPS; w++) begin
          bit head_before;
          bit head_now;
          bit headless;
          if (!buffer_empty[w]) continue;
          if (views_lost) begin
            headless_maybe[w] = response_due[w] && due_from[w] <= cycle;
            headless_sure[w]  = !headless_maybe[w];
            continue;
          end
          head_before = 1'b0;
          head_now    = 1'b0;
          headless    = 1'b0;
          for (int v = 0; v < view_count; v++) begin
            if (!view_written[v][w]) headless = 1'b1;
            else if (view_last[v][w] >= cycle) head_now = 1'b1;
            else head_before = 1'b1;
          end
          headless_sure[w]  = headless && !head_now && !head_before;
          headless_maybe[w] = headless || head_now;
        end
        if (!views_lost) for (int w = 0; w < NUM_WARPS; w++) settle_fetch(w);

        // A request shows the PC register, which settles the response before it
        if (ic_req_valid && ic_req_ready && live[ic_req_warp]) begin
          int unsigned q;
          int unsigned address;
          bit          found;
          q       = int'(ic_req_warp);
          address = int'(ic_req_addr);
          found   = 1'b0;
          if (views_lost) begin
            found = address == (fetch_pc[q] & ~32'd1);
            if (!found && response_due[q] && address == (pair_end(fetch_pc[q]) & ~32'd1)) begin
              fetch_pc[q]      = pair_end(fetch_pc[q]);
              settled_first[q] = due_from[q];
              found            = 1'b1;
            end
          end else if (address == (fetch_pc[q] & ~32'd1)) begin
            keep_views(q, 1'b0, found);
          end else if (response_due[q] && address == (pair_end(fetch_pc[q]) & ~32'd1)) begin
            keep_views(q, 1'b1, found);
          end
          if (!found) begin
            fail($sformatf("fetch of warp %0d at 0x%06h, fetch shadow at 0x%06h%s", q, address,
                           fetch_pc[q], response_due[q] ? " with a response held" : ""));
            forget_fetch(q);
            fetch_pc[q] = address;
          end
          if (!views_lost) settle_fetch(q);
          response_due[q] = 1'b0;
          request_addr[q] = address;
        end

        // The slots are known empty again once every response is settled
        if (views_lost) begin
          bit due;
          due = 1'b0;
          foreach (response_due[w]) if (response_due[w]) due = 1'b1;
          if (!due) begin
            views_lost      = 1'b0;
            view_count      = 1;
            view_parked[0]  = '0;
            view_written[0] = '0;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Launch slot choice, against occupancy at the start of the cycle
      // -----------------------------------------------------------------------
      if (trace.launch_fire) check_launch_slot(int'(trace.launch_warp));

      // -----------------------------------------------------------------------
      // Collector shadow: out at the dispatch register, so the shadow holds
      // the collectors of the cycle start
      // -----------------------------------------------------------------------
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (alu_req_valid[s] && !alu_holding[s])
          leave_collector(int'(alu_req_warp[s]), int'(alu_req_pc[s]), PIPE_ALU);
      end
      if (sfu_req_valid && !sfu_holding) leave_collector(int'(sfu_req_warp), int'(sfu_req_pc), PIPE_SFU);
      if (lsu_req_valid && !lsu_holding) leave_collector(int'(lsu_req_warp), int'(lsu_req_pc), PIPE_LSU);
      alu_holding = alu_req_valid & ~alu_req_ready;
      sfu_holding = sfu_req_valid && !sfu_req_ready;
      lsu_holding = lsu_req_valid && !lsu_req_ready;

      // -----------------------------------------------------------------------
      // Promotion order and the overdue bound, judged on the cycle before
      // -----------------------------------------------------------------------
      // A candidate promoted in that cycle holds its slot now. A warp halted
      // by a load error in that cycle leaves the pools then, so a cycle in
      // which it could be the overdue candidate is not judged.
      for (int s = 0; s < NUM_SCHED; s++) begin
        int unsigned active_before;
        int          overdue;
        int          promoted[$];
        bit          served;
        bit          halted;

        active_before = 0;
        served        = 1'b0;
        halted        = 1'b0;
        promoted.delete();
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (scheduler_of(w) != s) continue;
          if (previous_active[w]) active_before++;
          if (previous_candidate[w] && trace.warp_active[w]) begin
            promoted.push_back(w);
            if (may_be_overdue(w)) served = 1'b1;
            if (candidate_run[w] > longest_wait) begin
              longest_wait      = candidate_run[w];
              longest_wait_warp = w;
            end
          end
          if (previous_candidate[w] && halted_at[w] == cycle - 1 && may_be_overdue(w))
            halted = 1'b1;
        end

        if (promoted.size() > ACTIVE_SLOTS - active_before) begin
          fail($sformatf("%0d candidates promoted in cycle %0d with %0d slots free, warp %0d first",
                         promoted.size(), cycle - 1, ACTIVE_SLOTS - active_before, promoted[0]));
        end

        overdue = surely_overdue(s);
        if (active_before < ACTIVE_SLOTS && overdue >= 0) begin
          if (halted) begin
            overdue_halted++;
          end else if (!served) begin
            fail($sformatf("overdue candidate %0d, a candidate for %0d cycles, not promoted in cycle %0d with %0d slots free, %s",
                           overdue, rank_least[overdue], cycle - 1, ACTIVE_SLOTS - active_before,
                           promoted.size() == 0 ? "none promoted" :
                           $sformatf("warp %0d promoted", promoted[0])));
            report_candidates(s);
          end else begin
            overdue_checks++;
          end
        end else if (active_before < ACTIVE_SLOTS) begin
          for (int w = 0; w < NUM_WARPS; w++) begin
            if (scheduler_of(w) == s && may_be_overdue(w)) begin
              overdue_unsure++;
              break;
            end
          end
        end

        foreach (promoted[i]) begin
          int unsigned x;
          x = promoted[i];
          if (rank_age[x] >= AGED_RUN) begin
            aged_promotions++;
            if (from_launch[x] || at_barrier[x]) aged_late_class++;
            if (at_barrier[x]) begin
              aged_barrier++;
              cover_aged_promotion = 1'b1;
            end
          end else if (!fresh_wake(x, rank_least[x])) begin
            for (int y = 0; y < NUM_WARPS; y++) begin
              if (scheduler_of(y) == s && previous_candidate[y] && !trace.warp_active[y] &&
                  rank_least[y] >= AGED_RUN && halted_at[y] != cycle - 1) begin
                fail($sformatf("%s candidate %0d promoted after %0d cycles while warp %0d waited %0d cycles as a candidate",
                               wake_class[x] ? "wake" : from_launch[x] ? "launch" : "barrier-release",
                               x, rank_age[x], y, rank_least[y]));
                break;
              end
            end
          end
        end

        // Promotions that pass a waiting aged candidate
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (scheduler_of(w) != s || !aged_tracked[w] || trace.warp_active[w]) continue;
          for (int x = 0; x < NUM_WARPS; x++) begin
            if (x == w || scheduler_of(x) != s) continue;
            if (!(trace.warp_active[x] && !previous_active[x] && previous_candidate[x])) continue;
            if (fresh_wake(x, rank_least[x])) continue;
            aged_passes[w]++;
            if (aged_passes[w] == aged_ahead[w] + 1) begin
              fail($sformatf("aged candidate %0d passed by %0d promotions, %0d candidates waited longer",
                             w, aged_passes[w], aged_ahead[w]));
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      // Wait counts and resource meetings
      // -----------------------------------------------------------------------
      for (int s = 0; s < NUM_SCHED; s++) begin
        top[s] = top_warp(s);
        if (top[s] < 0 || top[s] != last_top[s] || !decode_at(head_pc[top[s]]).load)
          starve_tag_losses[s] = 0;
        last_top[s] = top[s];
      end
      holder_now = tag_holder;

      // Tags taken by other warps of the scheduler while a load warp waits at
      // the top count, before its own take
      for (int s = 0; s < NUM_SCHED; s++) begin
        int unsigned x;
        if (!trace.issue_valid[s] || trace.issue_elided[s]) continue;
        if (!decode_at(int'(trace.issue_pc[s])).load) continue;
        x = int'(trace.issue_warp[s]);
        if (wait_count[x] == WAIT_COUNT_MAX) begin
          if (full_takes[x] > most_full_takes) most_full_takes = full_takes[x];
          if (full_takes[x] > 0) full_load_waits++;
        end
        for (int y = 0; y < NUM_WARPS; y++) begin
          if (y == x || scheduler_of(y) != s || !trace.warp_active[y]) continue;
          if (wait_count[y] == WAIT_COUNT_MAX && decode_at(head_pc[y]).load) full_takes[y]++;
        end
      end

      for (int w = 0; w < NUM_WARPS; w++) begin
        if (!trace.warp_active[w] || issued_now[w]) begin
          wait_count[w] = 0;
          full_takes[w] = 0;
        end else if (trace.warp_dep_ready[w] && issue_enable && wait_count[w] < WAIT_COUNT_MAX) begin
          wait_count[w]++;
          if (wait_count[w] == WAIT_COUNT_MAX) full_since[w] = cycle;
        end
      end

      // A follower held behind a stalled LSU while another warp of the
      // scheduler has a load or store waiting, selected or not
      for (int s = 0; s < NUM_SCHED; s++) begin
        int follower;
        bit other;
        follower = -1;
        other    = 1'b0;
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (scheduler_of(w) == s && holds_alu_follower(w) && holds_pipe(w, PIPE_LSU)) follower = w;
        end
        for (int w = 0; w < NUM_WARPS; w++) begin
          decoded_t head;
          if (scheduler_of(w) != s || w == follower || !live[w]) continue;
          head = decode_at(head_pc[w]);
          if (holds_pipe(w, PIPE_LSU) || trace.warp_active[w] && (head.load || head.store)) other = 1'b1;
        end
        if (lsu_req_valid && !lsu_req_ready && follower >= 0 && other) follower_stalls++;
      end

      begin
        bit starved[NUM_SCHED];
        bit alu_waits;
        foreach (starved[s]) starved[s] = 1'b0;
        alu_waits = 1'b0;
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (starved_on_tag(w)) begin
            starved[scheduler_of(w)] = 1'b1;
            if (collectors_held(scheduler_of(w)) >= COLL_PER_SCHED) tag_starved_full++;
          end
        end
        if (NUM_SCHED > 1 && starved[0] && starved[NUM_SCHED-1]) tag_starved_both++;
        for (int s = 0; s < NUM_SCHED; s++) begin
          if (starved[s] && trace.issue_valid[s] && !trace.issue_elided[s] &&
              decode_at(int'(trace.issue_pc[s])).alu) begin
            alu_issue_no_tag++;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Dependency-ready bound
      // -----------------------------------------------------------------------
      // The same window without the collector clause, and one without the
      // place clause, are kept beside it, so the waits that only full
      // collectors or only full places exempt are counted.
      for (int w = 0; w < NUM_WARPS; w++) begin
        decoded_t head;
        bit       over;
        bit       pipe_full;
        bit       colls_full;
        if (!trace.warp_active[w] || !trace.warp_dep_ready[w] || !issue_enable) begin
          dep_wait[w]    = 0;
          pipe_wait[w]   = 0;
          place_wait[w]  = 0;
          quota_starved[w] = 1'b0;
          continue;
        end
        head       = decode_at(head_pc[w]);
        over       = 1'b0;
        pipe_full  = pipe_saturated(w, head);
        colls_full = head.legal && !head.control && collectors_saturated(w);
        if (!issued_now[w] && long_places(scheduler_of(w)) >= LONG_PLACES &&
            (needs_place(w, head, PIPE_SFU) && places(scheduler_of(w), PIPE_SFU) < PIPE_PLACES ||
             needs_place(w, head, PIPE_LSU) && places(scheduler_of(w), PIPE_LSU) < PIPE_PLACES))
        begin
          cap_refusals++;
          cover_cap_refused = 1'b1;
        end
        if (issued_now[w] || pipe_full) begin
          pipe_wait[w] = 0;
        end else begin
          pipe_wait[w]++;
          if ((head.alu || head.compare) && pipe_wait[w] > longest_alu_wait)
            longest_alu_wait = pipe_wait[w];
          if (pipe_wait[w] > DEP_READY_BOUND && pipe_wait[w] > longest_collector_exempt)
            longest_collector_exempt = pipe_wait[w];
          if (pipe_wait[w] == DEP_READY_BOUND + 1 && dep_wait[w] < DEP_READY_BOUND)
            collector_exempt_windows++;
        end
        // The place limits restart the window, so a starving SFU head held
        // back by them is found from the wait count, already counted up for
        // this cycle
        if (!issued_now[w] && head.sfu && wait_count[w] > STARVE_CYCLES &&
            !place_available(scheduler_of(w), PIPE_SFU))
          quota_starved[w] = 1'b1;
        if (issued_now[w]) begin
          if (dep_wait[w] >= STARVE_CYCLES) dep_windows++;
          if (head.sfu && quota_starved[w]) begin
            sfu_starved_issues++;
            cover_sfu_starved_issue = 1'b1;
          end
          dep_wait[w]      = 0;
          quota_starved[w] = 1'b0;
        end else if (pipe_full || colls_full) begin
          if (!pipe_full && dep_wait[w] >= STARVE_CYCLES) begin
            collector_full_windows++;
            cover_collectors_full = 1'b1;
          end
          dep_wait[w]    = 0;
        end else begin
          dep_wait[w]++;
          if (dep_wait[w] > DEP_READY_BOUND) begin
            fail($sformatf("warp %0d dependency-ready for %0d cycles without selection at pc 0x%06h",
                           w, dep_wait[w], head_pc[w]));
            dep_wait[w]   = 0;
            place_wait[w] = 0;
            over          = 1'b1;
          end
        end

        // Waits over the bound that the place clause alone exempts
        if (issued_now[w] || port_saturated(w, head) || colls_full) begin
          place_wait[w] = 0;
        end else begin
          place_wait[w]++;
          if (place_wait[w] > DEP_READY_BOUND && !over) begin
            if (place_wait[w] == DEP_READY_BOUND + 1) begin
              if (needs_place(w, head, PIPE_SFU)) sfu_place_windows++;
              if (needs_place(w, head, PIPE_LSU)) lsu_place_windows++;
            end
            if (place_wait[w] > longest_place_exempt) longest_place_exempt = place_wait[w];
          end
        end
      end

      // Every active warp of a full pool at a load or store
      for (int s = 0; s < NUM_SCHED; s++) begin
        int unsigned active;
        bit          all_lsu;
        active  = 0;
        all_lsu = 1'b1;
        for (int w = 0; w < NUM_WARPS; w++) begin
          decoded_t head;
          if (scheduler_of(w) != s || !trace.warp_active[w]) continue;
          active++;
          head = decode_at(head_pc[w]);
          if (!(head.load || head.store)) all_lsu = 1'b0;
        end
        if (active == ACTIVE_SLOTS && all_lsu) begin
          lsu_heads_full++;
          if (places(s, PIPE_LSU) >= PIPE_PLACES) lsu_heads_places++;
        end
      end

      // -----------------------------------------------------------------------
      // Wake bound progress
      // -----------------------------------------------------------------------
      for (int w = 0; w < NUM_WARPS; w++) begin
        longint elapsed;
        int unsigned ahead;
        if (!wake_armed[w]) continue;
        elapsed = cycle - longint'(wake_start[w]);
        if (wake_applies[w] && release_size[scheduler_of(w)] >= 2 &&
            last_release[scheduler_of(w)] + 1 >= longint'(wake_start[w]) &&
            last_release[scheduler_of(w)] <= longint'(wake_start[w]) + 1 &&
            (trace.warp_active[w] || elapsed >= longint'(WAKE_BOUND))) begin
          release_wakes++;
        end
        if (wake_applies[w] && wake_restarted[w] && wake_launch_aged[w] &&
            (trace.warp_active[w] || elapsed >= longint'(WAKE_BOUND))) begin
          restart_wakes_aged++;
        end
        if (trace.warp_active[w]) begin
          if (wake_applies[w]) wake_checked++;
          if (wake_applies[w] && wake_aged_seen[w]) wake_aged_checked++;
          if (wake_applies[w] && wake_two_free[w]) wake_overdue_checked++;
          wake_armed[w] = 1'b0;
        end else if (!live[w]) begin
          wake_armed[w] = 1'b0;
        end else if (elapsed >= longint'(WAKE_BOUND)) begin
          if (wake_applies[w]) begin
            fail($sformatf("warp %0d not active %0d cycles after its long-latency operand with a slot free%s",
                           w, WAKE_BOUND, wake_aged_seen[w] ? " and an aged candidate waiting" : ""));
            report_candidates(scheduler_of(w));
            wake_checked++;
            if (wake_aged_seen[w]) wake_aged_checked++;
            if (wake_two_free[w]) wake_overdue_checked++;
          end
          wake_armed[w] = 1'b0;
        end else begin
          ahead = ranked_ahead(w);
          if (free_slots(scheduler_of(w)) > ahead && ahead <= 1) begin
            wake_applies[w] = 1'b1;
            if (ahead == 1 && overdue_ahead(w)) wake_two_free[w] = 1'b1;
          end
          if (aged_waiting(scheduler_of(w))) wake_aged_seen[w] = 1'b1;
          if (aged_launch_waiting(scheduler_of(w))) wake_launch_aged[w] = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Corner cases seen on the trace
      // -----------------------------------------------------------------------
      begin
        bit every_warp_waits;
        every_warp_waits = trace.warp_active == '0;
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (!live[w] || loads_out[w] == 0) every_warp_waits = 1'b0;
        end
        if (every_warp_waits) begin
          all_demoted++;
          cover_all_demoted = 1'b1;
        end
      end

      for (int w = 0; w < NUM_WARPS; w++) begin
        decoded_t head;
        if (!(previous_active[w] && !trace.warp_active[w] && live[w] && !issued_now[w])) continue;
        head = decode_at(head_pc[w]);
        if (head.control && head.guarded && alu_out[w] > 0 && sfu_out[w] > 0 && loads_out[w] > 0)
        begin
          divergent_three_pipes++;
          cover_divergent_three_pipes = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Collector shadow: in at selection
      // -----------------------------------------------------------------------

      // Reservations for the next cycle, judged on the collectors of the
      // cycle start. The load tag reservation decides which scheduler is
      // offered the last free tag in variant B.
      for (int s = 0; s < NUM_SCHED; s++) begin
        collector_holder[s] = lacks_only_collector(top[s]) ? top[s] : -1;
      end
      holder_ends = 1'b0;
      if (tag_holder >= 0) begin
        int unsigned hs;
        hs = scheduler_of(tag_holder);
        holder_ends = issued_now[tag_holder] || !trace.warp_active[tag_holder] ||
            top[hs] != tag_holder || tag_offered(hs);
      end
      for (int s = 0; s < NUM_SCHED; s++) begin
        claimant[s] = -1;
        if (top[s] >= 0 && top[s] != tag_holder && decode_at(head_pc[top[s]]).load &&
            !head_elided(top[s]) && !tag_offered(s)) begin
          claimant[s] = top[s];
        end
      end
      if (tag_holder < 0 || holder_ends) begin
        int first;
        first = favoured_scheduler();
        if (claimant[first] >= 0) tag_holder = claimant[first];
        else if (NUM_SCHED > 1 && claimant[1-first] >= 0) tag_holder = claimant[1-first];
        else tag_holder = -1;
      end

      for (int s = 0; s < NUM_SCHED; s++) begin
        int unsigned w;
        decoded_t    d;
        held_t       entry;
        if (!trace.issue_valid[s] || trace.issue_elided[s]) continue;
        w = int'(trace.issue_warp[s]);
        d = decode_at(int'(trace.issue_pc[s]));
        if (!d.legal || d.control) continue;
        entry.pc       = int'(trace.issue_pc[s]);
        entry.pipe     = d.sfu ? PIPE_SFU : (d.load || d.store) ? PIPE_LSU : PIPE_ALU;
        entry.behind   = follows(w);
        entry.follower = entry.behind != PIPE_ALU;
        if ((takes_place(entry, PIPE_SFU) && !place_available(s, PIPE_SFU)) ||
            (takes_place(entry, PIPE_LSU) && !place_available(s, PIPE_LSU))) begin
          fail($sformatf("warp %0d selected at pc 0x%06h into a place beside %0d SFU, %0d LSU places in %0d collectors",
                         w, entry.pc, places(s, PIPE_SFU), places(s, PIPE_LSU), long_places(s)));
        end
        held[w].push_back(entry);
      end

      // The cap met while the LSU is stalled and an ALU warp waits
      for (int s = 0; s < NUM_SCHED; s++) begin
        bit alu_waits;
        alu_waits = 1'b0;
        for (int w = 0; w < NUM_WARPS; w++) begin
          decoded_t head;
          if (scheduler_of(w) != s || !trace.warp_active[w] || !trace.warp_dep_ready[w]) continue;
          head = decode_at(head_pc[w]);
          if (head.alu || head.compare) alu_waits = 1'b1;
        end
        if (long_places(s) >= LONG_PLACES && lsu_holding && alu_waits) cap_meetings++;
      end

      // -----------------------------------------------------------------------
      // Issue events
      // -----------------------------------------------------------------------
      for (int s = 0; s < NUM_SCHED; s++) begin
        int unsigned w;
        decoded_t    d;
        if (!trace.issue_valid[s]) continue;
        w = int'(trace.issue_warp[s]);
        d = decode_at(int'(trace.issue_pc[s]));

        if (d.guarded && last_was_compare[w] && last_compare_reg[w] == d.guard_pred) begin
          compare_then_guard++;
          cover_compare_then_guard = 1'b1;
        end
        if (trace.issue_elided[s]) begin
          for (int k = 0; k < 3; k++) begin
            if (d.reads[k] && writes_pending[w][d.src[k]] > 0) begin
              elided_pending_source++;
              cover_elided_pending_source = 1'b1;
              break;
            end
          end
        end

        // An issue from a buffer that was empty at the start of the cycle
        // in the shadow settles its response as written before the cycle
        if (buffer_empty[w]) begin
          bit found;
          found = 1'b0;
          if (response_due[w] && views_lost) begin
            found = due_from[w] < cycle;
          end else if (response_due[w]) begin
            keep_views(w, 1'b1, found);
            if (found) begin
              found = 1'b0;
              for (int v = 0; v < view_count; v++) if (view_first[v][w] < cycle) found = 1'b1;
            end
          end else begin
            found = fetch_pc[w] != head_pc[w] && settled_first[w] < cycle;
          end
          if (!found) begin
            fail($sformatf("warp %0d issued pc 0x%06h with its buffer empty in the fetch shadow", w,
                           trace.issue_pc[s]));
          end
          if (response_due[w] && views_lost) begin
            fetch_pc[w]     = pair_end(fetch_pc[w]);
            response_due[w] = 1'b0;
          end else if (response_due[w]) begin
            for (int v = 0; v < view_count; v++) view_written[v][w] = 1'b1;
            settle_fetch(w);
          end else if (fetch_pc[w] == head_pc[w]) begin
            fetch_pc[w] = pair_end(fetch_pc[w]);
          end
          buffer_empty[w] = 1'b0;
        end

        last_was_compare[w] = d.compare && !trace.issue_elided[s];
        last_compare_reg[w] = d.dst[2:0];
        from_launch[w]      = 1'b0;
        at_barrier[w]       = 1'b0;
        barrier_left[w]     = 1'b0;
        head_pc[w]          = (int'(trace.issue_pc[s]) + 1) % (1 << PC_W);

        if (!trace.issue_elided[s]) begin
          if (d.opcode == OP_BRA) begin
            head_pc[w]     = (int'(trace.issue_pc[s]) + d.imm) % (1 << PC_W);
            fetch_pc[w]    = head_pc[w];
            forget_fetch(w);
          end
          if (d.opcode == OP_BAR) at_barrier[w] = 1'b1;
          if (d.opcode == OP_EXIT) begin
            live[w] = 1'b0;
          end
          if (d.writes_vector) writes_pending[w][d.dst]++;
          if (d.alu || d.compare) alu_out[w]++;
          if (d.sfu) sfu_out[w]++;
          if (d.sfu || d.load) begin
            long_pending[w][d.dst] = 1'b1;
            long_pc[w][d.dst]      = int'(trace.issue_pc[s]);
          end
          if (d.load) begin
            loads_out[w]++;
            tags_in_use++;
            // The reservation keeps tags only from its own scheduler
            if (holder_now >= 0 && holder_now != int'(w) && scheduler_of(holder_now) == s) begin
              reserved_tag_takes++;
              fail($sformatf("warp %0d took a load tag while the reservation held for warp %0d",
                             w, holder_now));
            end
            if (NUM_SCHED > 1 && top[1-s] >= 0 && decode_at(head_pc[top[1-s]]).load) begin
              starve_tag_losses[1-s]++;
              if (starve_tag_losses[1-s] > longest_tag_loss) longest_tag_loss = starve_tag_losses[1-s];
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      // Register writes and long-latency releases
      // -----------------------------------------------------------------------
      for (int b = 0; b < $bits(trace.vwrite_valid); b++) begin
        int unsigned w;
        int unsigned r;
        decoded_t    producer;
        if (!trace.vwrite_valid[b]) continue;
        w        = int'(trace.vwrite_warp[b]);
        r        = int'(trace.vwrite_reg[b]);
        producer = decode_at(int'(trace.vwrite_pc[b]));
        if (writes_pending[w][r] > 0) writes_pending[w][r]--;
        if (producer.sfu || producer.load) long_landed[w] = 1'b1;
        if (producer.alu && alu_out[w] > 0) alu_out[w]--;
        if (producer.sfu && sfu_out[w] > 0) sfu_out[w]--;
        if ((producer.sfu || producer.load) && long_pending[w][r] &&
            long_pc[w][r] == int'(trace.vwrite_pc[b])) begin
          long_pending[w][r] = 1'b0;
          long_written[w][r] = 1'b1;
          released[w]        = 1'b1;
          if (producer.sfu) woken_sfu[w] = 1'b1;
        end
      end
      for (int s = 0; s < NUM_SCHED; s++) begin
        int unsigned w;
        int unsigned p;
        if (!trace.pwrite_valid[s]) continue;
        w = int'(trace.pwrite_warp[s]);
        p = int'(trace.pwrite_reg[s]);
        predicate[w][p] = predicate[w][p] & ~trace.pwrite_mask[s] |
            trace.pwrite_data[s] & trace.pwrite_mask[s];
        if (alu_out[w] > 0) alu_out[w]--;
      end

      // A write that clears the last long-latency operand of a pending warp's
      // head arms the wake bound. Heads the shadow cannot judge are left out:
      // guarded ones, control, illegal and fetch-error words, warps at a barrier.
      // Only the long-latency write itself counts. A load result for another
      // register can land beside an ALU write to a head source of a warp that
      // has been a candidate for several cycles.
      for (int w = 0; w < NUM_WARPS; w++) begin
        decoded_t head;
        bit       touched;
        if (!released[w] || !live[w] || trace.warp_active[w] || at_barrier[w] && !barrier_left[w])
          continue;
        head = decode_at(head_pc[w]);
        if (!head.legal || head.control || head.guarded) continue;
        if (mws_imem_error(int'(head_pc[w] & ~32'd1)) != 0) continue;
        if (uses_long(w, head)) continue;
        touched = 1'b0;
        for (int b = 0; b < $bits(trace.vwrite_valid); b++) begin
          if (trace.vwrite_valid[b] && int'(trace.vwrite_warp[b]) == w &&
              long_written[w][trace.vwrite_reg[b]] &&
              uses_register(head, int'(trace.vwrite_reg[b]))) begin
            touched = 1'b1;
          end
        end
        if (!touched) continue;

        wake_events++;
        wake_armed[w]     = 1'b1;
        wake_applies[w]   = 1'b0;
        wake_aged_seen[w] = aged_waiting(scheduler_of(w));
        wake_two_free[w]  = 1'b0;
        wake_restarted[w]   = 1'b0;
        wake_launch_aged[w] = aged_launch_waiting(scheduler_of(w));
        wake_start[w]     = int'(cycle);
        if (woken_sfu[w]) wakes_sfu[scheduler_of(w)]++;
        else wakes_load[scheduler_of(w)]++;
      end

      for (int s = 0; s < NUM_SCHED; s++) begin
        if (wakes_sfu[s] > 0 && wakes_load[s] > 0) begin
          double_wakes++;
          if (barrier_candidate_in(s)) begin
            double_wakes_barrier++;
            cover_double_wake_barrier = 1'b1;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Load tags, load responses and records
      // -----------------------------------------------------------------------
      if (lsu_req_valid && lsu_req_ready && !lsu_req_store) tag_warp[lsu_req_tag] = int'(lsu_req_warp);
      if (lsu_rsp_valid && lsu_rsp_ready) begin
        int unsigned w;
        w = tag_warp[lsu_rsp_tag];
        if (lsu_rsp_error && live[w] && longest_starving(scheduler_of(w)) == int'(w) &&
            !trace.warp_ready[w]) begin
          reserve_halts++;
        end
        if (tags_in_use > 0) tags_in_use--;
        if (loads_out[w] > 0) loads_out[w]--;
        if (lsu_rsp_error) begin
          halted_at[w] = cycle;
          if (!record_due[w] && !record_known[w]) begin
            record_known[w] = 1'b1;
            record_born[w]  = cycle;
          end
          live[w]       = 1'b0;
          record_due[w] = 1'b1;
          for (int r = 0; r < NUM_VREGS; r++) begin
            if (long_pending[w][r] && decode_at(long_pc[w][r]).load) begin
              // Only the failed load's register is released, but the warp is
              // halted, so nothing else of it is judged any more.
              long_pending[w][r] = 1'b0;
            end
          end
        end
      end
      if (trace.fault_push) begin
        check_record_order(int'(trace.fault_rec.warp));
        records_pushed++;
        live[trace.fault_rec.warp]         = 1'b0;
        record_due[trace.fault_rec.warp]   = 1'b0;
        record_known[trace.fault_rec.warp] = 1'b0;
      end

      // -----------------------------------------------------------------------
      // Launches and completions
      // -----------------------------------------------------------------------
      if (done_valid && done_ready) begin
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (launched[w] && slot_wg[w] == int'(done_wg)) clear_warp(w);
        end
      end
      if (trace.launch_fire) begin
        int unsigned w;
        w = int'(trace.launch_warp);
        if (queue_full && launch_mask == '0) begin
          for (int y = 0; y < NUM_WARPS; y++) begin
            if (y > w && record_ready(y)) begin
              record_bypasses++;
              break;
            end
          end
        end
        clear_warp(w);
        launched[w]     = 1'b1;
        launch_order[w] = launch_count++;
        slot_wg[w]      = int'(launch_wg);
        head_pc[w]      = int'(launch_pc);
        fetch_pc[w]     = int'(launch_pc);
        warp_mask[w]    = launch_mask;
        live[w]         = launch_mask != '0;
        record_due[w]   = launch_mask == '0;
        record_known[w] = launch_mask == '0;
        record_born[w]  = cycle;
        from_launch[w]  = 1'b1;
      end

      // -----------------------------------------------------------------------
      // Candidate class and barrier releases
      // -----------------------------------------------------------------------
      // A warp is a wake candidate when its head waited on a load or SFU
      // result in the cycle before its first candidate cycle. That head may
      // have been elided in that cycle. The trace bit can rise with the write
      // or a cycle late, so those cycles count too, and a warp counts as a
      // wake candidate until its class is known. A warp at a barrier whose release the trace has
      // not shown yet may have been released before that write or with it, so
      // it counts as a wake candidate, which only ranks it ahead of others.
      // Other candidates that were at a barrier show its release.
      begin
        int unsigned rising     [NUM_SCHED];
        bit          from_barrier[NUM_WARPS];
        foreach (rising[s]) rising[s] = 0;
        for (int w = 0; w < NUM_WARPS; w++) begin
          from_barrier[w] = 1'b0;
          if (!is_candidate(w)) wake_class[w] = 1'b1;
          if (!is_candidate(w) || previous_candidate[w]) continue;
          wake_class[w] = head_waited[w] != '0 || head_waits[w];
          if (!wake_class[w] && at_barrier[w] && !barrier_left[w]) begin
            from_barrier[w] = 1'b1;
            rising[scheduler_of(w)]++;
          end
        end
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (!from_barrier[w]) continue;
          for (int y = 0; y < NUM_WARPS; y++) begin
            if (launched[y] && slot_wg[y] == slot_wg[w] && at_barrier[y]) barrier_left[y] = 1'b1;
          end
        end
        for (int s = 0; s < NUM_SCHED; s++) begin
          if (rising[s] == 0) continue;
          barrier_releases++;
          last_release[s] = cycle - 1;
          release_size[s] = rising[s];
        end
      end

      for (int w = 0; w < NUM_WARPS; w++) head_waited[w] = {head_waited[w][0], head_waits[w]};

      // Situations of the stress scenario
      if (lsu_req_valid && !lsu_req_ready) lsu_saturated_cycles++;
      if (sfu_req_valid && !sfu_req_ready) sfu_saturated_cycles++;
      // A launch inside a stretch of 8 or more cycles with the LSU refusing
      lsu_low_run = lsu_req_ready ? 0 : lsu_low_run + 1;
      if (trace.launch_fire && lsu_low_run >= LSU_STALL_RUN) stall_launches++;
      if (tags_in_use >= LOAD_TAGS) begin
        tags_exhausted_cycles++;
        tags_exhausted_run++;
        if (tags_exhausted_run > longest_exhausted_run) longest_exhausted_run = tags_exhausted_run;
      end else begin
        tags_exhausted_run = 0;
      end

      for (int w = 0; w < NUM_WARPS; w++) begin
        candidate_age[w]  = is_candidate(w) ? candidate_age[w] + 1 : 0;
        least_age[w]      = is_candidate(w) ? least_age[w] + 1 : 0;
        rank_age[w]       = candidate_age[w];
        rank_least[w]     = least_age[w];
        candidate_run[w]  = is_candidate(w) ? candidate_run[w] + 1 : 0;
        if (candidate_age[w] > longest_candidate) longest_candidate = candidate_age[w];
      end

      // A wake candidate without a head starts again as a fresh wake on each
      // load or SFU write of it that lands before its head arrives. The
      // specification does not order such a write against a head written in
      // the same cycle, and the ports do not show which of two parked
      // responses is written first or when a stopped warp's response is
      // discarded. Where the views of the fetch shadow disagree, both outcomes
      // are accepted, so only the least age takes the restart.
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (!long_landed[w] || !live[w] || !is_candidate(w) || !wake_class[w]) continue;
        if (headless_sure[w]) begin
          candidate_age[w] = 0;
          least_age[w]     = 0;
          if (previous_candidate[w]) restarts++;
          if (previous_candidate[w] && wake_armed[w] && longint'(wake_start[w]) == cycle)
            wake_restarted[w] = 1'b1;
        end else if (headless_maybe[w]) begin
          least_age[w] = 0;
          if (previous_candidate[w]) restarts_unsure++;
        end
      end
      for (int w = 0; w < NUM_WARPS; w++) if (least_age[w] == 0) aged_tracked[w] = 1'b0;

      // Candidates that waited longer when a candidate turns aged
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (least_age[w] != PROMOTE_AGE_LIMIT + AGE_MARGIN) continue;
        aged_tracked[w] = 1'b1;
        aged_passes[w]  = 0;
        aged_ahead[w]   = 0;
        aged_tracked_count++;
        for (int x = 0; x < NUM_WARPS; x++) begin
          if (x != w && scheduler_of(x) == scheduler_of(w) && is_candidate(x) &&
              candidate_age[x] + AGE_MARGIN >= least_age[w]) begin
            aged_ahead[w]++;
          end
        end
      end
      foreach (previous_dep_ready[w]) previous_dep_ready[w] = trace.warp_dep_ready[w];
      previous_active    = trace.warp_active;
      previous_candidate = trace.warp_candidate & ~trace.warp_active;
    end
  end

  // ---------------------------------------------------------------------------
  // Collector shadow and fault records
  // ---------------------------------------------------------------------------
  task automatic leave_collector(int unsigned w, int unsigned pc, pipe_t pipe);
    foreach (held[w][i]) begin
      if (held[w][i].pc == pc && held[w][i].pipe == pipe) begin
        held[w].delete(i);
        return;
      end
    end
  endtask

  // Pool view of one scheduler after a failed wake bound
  function automatic void report_candidates(int unsigned s);
    for (int x = 0; x < NUM_WARPS; x++) begin
      if (scheduler_of(x) != s || !live[x]) continue;
      if (!trace.warp_active[x] && !is_candidate(x) && !wake_armed[x]) continue;
      $display("NOTE pool: warp %0d active %0b candidate %0b for %0d cycles, %s class, launch %0d%s",
               x, trace.warp_active[x], is_candidate(x), candidate_age[x],
               wake_class[x] ? "wake" : "release or launch", launch_order[x],
               at_barrier[x] && !barrier_left[x] ? ", at a barrier" : "");
    end
  endfunction

  function automatic bit record_ready(int unsigned w);
    return record_due[w] && record_known[w] && loads_out[w] == 0 &&
        record_born[w] + longint'(RECORD_SLACK) < cycle;
  endfunction

  // The first ready slot above the slot pushed last goes next. Records whose
  // making cycle the trace does not show (precise faults) are not judged as
  // skipped ones.
  task automatic check_record_order(int unsigned x);
    for (int step = 1; step < NUM_WARPS; step++) begin
      int unsigned y;
      y = (last_pushed + step) % NUM_WARPS;
      if (y == x) break;
      if (record_ready(y)) begin
        fail($sformatf("record of warp %0d pushed after slot %0d while slot %0d held a ready record from cycle %0d",
                       x, last_pushed, y, record_born[y]));
        break;
      end
    end
    for (int y = 0; y < NUM_WARPS; y++) begin
      if (y == x || !record_ready(y)) continue;
      records_passed[y]++;
      if (records_passed[y] == NUM_WARPS) begin
        fail($sformatf("ready record of warp %0d from cycle %0d passed by %0d pushes", y,
                       record_born[y], NUM_WARPS - 1));
      end
    end
    last_pushed = x;
  endtask

  // ---------------------------------------------------------------------------
  // Launch slot rules
  // ---------------------------------------------------------------------------
  // Occupancy is known within bounds: a slot is surely occupied while its warp
  // runs, has loads outstanding or owes a record, and may be occupied until
  // the completion of its workgroup.
  function automatic bit surely_occupied(int unsigned w);
    return launched[w] && (live[w] || loads_out[w] > 0 || record_due[w]);
  endfunction

  task automatic check_launch_slot(int unsigned slot);
    int unsigned half;
    int unsigned other;
    int unsigned low  [2];
    int unsigned high [2];
    bit          other_draining;

    if (surely_occupied(slot)) fail($sformatf("launch into occupied slot %0d", slot));

    if (NUM_SCHED == 1) begin
      for (int w = 0; w < slot; w++) begin
        if (!launched[w]) fail($sformatf("launch took slot %0d with slot %0d free", slot, w));
      end
      return;
    end

    half  = slot % 2;
    other = 1 - half;
    low   = '{0, 0};
    high  = '{0, 0};
    other_draining = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (surely_occupied(w)) low[w%2]++;
      if (launched[w]) high[w%2]++;
      if (w % 2 == other && launched[w] && !live[w] && loads_out[w] > 0) other_draining = 1'b1;
      if (w % 2 == half && w < slot && !launched[w]) begin
        fail($sformatf("launch took slot %0d with slot %0d of its half free", slot, w));
      end
    end

    if (low[half] > high[other]) begin
      fail($sformatf("launch went to the %s half with %0d slots occupied against %0d",
                     (half != 0) ? "odd" : "even", low[half], high[other]));
    end else if (half == 1 && low[0] == high[0] && low[1] == high[1] && low[0] == low[1]) begin
      fail("launch went to the odd half on a tie");
    end
    if (low[other] > high[half] && other_draining) begin
      half_forced++;
      cover_half_forced = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_double_wake_barrier :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_double_wake_barrier);

  c_aged_promotion :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_aged_promotion);

  c_sfu_starved_issue :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_sfu_starved_issue);

  c_launch_half_forced :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_half_forced);

  c_all_warps_demoted :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_all_demoted);

  c_compare_then_guard :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_compare_then_guard);

  c_divergent_three_pipes :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_divergent_three_pipes);

  c_elided_pending_source :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_elided_pending_source);

  c_collectors_full_window :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_collectors_full);

  c_cap_refused :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) cover_cap_refused);

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  function automatic void report();
    $display("POOL wake events %0d checked %0d, double wakes %0d (%0d with barrier candidates)",
             wake_events, wake_checked, double_wakes, double_wakes_barrier);
    $display("POOL aged promotions %0d (%0d launch or barrier, %0d barrier), SFU issues starved by the place limits %0d, issues after 8 unexempted cycles %0d",
             aged_promotions, aged_late_class, aged_barrier, sfu_starved_issues, dep_windows);
    $display("POOL forced half %0d, all demoted %0d, compare-guard %0d, divergent 3 pipes %0d, elided pending %0d",
             half_forced, all_demoted, compare_then_guard, divergent_three_pipes,
             elided_pending_source);
    $display("POOL follower stalls %0d, tag starved both %0d with collectors full %0d, ALU issues %0d, reserve halts %0d",
             follower_stalls, tag_starved_both, tag_starved_full, alu_issue_no_tag, reserve_halts);
    $display("POOL wakes with aged candidates %0d, aged tracked %0d, longest candidate %0d cycles",
             wake_aged_checked, aged_tracked_count, longest_candidate);
    $display("POOL wakes judged beside the overdue candidate with two slots free %0d", wake_overdue_checked);
    $display("POOL overdue candidates judged with a free slot %0d, beside a halt %0d, not surely aged %0d",
             overdue_checks, overdue_halted, overdue_unsure);
    $display("POOL longest candidate wait to promotion %0d cycles (warp %0d)", longest_wait,
             longest_wait_warp);
    $display("POOL records pushed %0d, bypassed by low-slot launches %0d", records_pushed,
             record_bypasses);
    $display("POOL place cap met with the LSU stalled and an ALU warp waiting %0d, longest ALU wait %0d cycles",
             cap_meetings, longest_alu_wait);
    $display("POOL waits over the bound exempted by full collectors alone %0d, longest %0d cycles",
             collector_exempt_windows, longest_collector_exempt);
    $display("POOL windows ended by full collectors %0d, places refused by the cap %0d",
             collector_full_windows, cap_refusals);
    $display("POOL waits over the bound exempted by full places alone: SFU %0d, LSU %0d, longest %0d cycles",
             sfu_place_windows, lsu_place_windows, longest_place_exempt);
    $display("POOL cycles with every active warp of a full pool at a load or store %0d, %0d of them with both LSU places taken",
             lsu_heads_full, lsu_heads_places);
    $display("POOL tags taken past the reservation %0d, most taken by the other scheduler in one starving wait %0d",
             reserved_tag_takes, longest_tag_loss);
    $display("POOL barrier releases %0d, judged wakes beside a release %0d", barrier_releases,
             release_wakes);
    $display("POOL load warps at the top count passed by tag takes %0d, most takes in one wait %0d",
             full_load_waits, most_full_takes);
    $display("POOL headless wake restarts %0d, with the head's arrival unknown %0d, most fetch shadow views %0d, cycles past them %0d",
             restarts, restarts_unsure, views_most, lost_cycles);
    $display("POOL wake bounds judged from a restarting write with an aged launch candidate waiting %0d",
             restart_wakes_aged);
    $display("POOL saturated LSU %0d SFU %0d, tags exhausted %0d (longest %0d), launches in LSU stalls %0d",
             lsu_saturated_cycles, sfu_saturated_cycles, tags_exhausted_cycles,
             longest_exhausted_run, stall_launches);
  endfunction

endmodule
