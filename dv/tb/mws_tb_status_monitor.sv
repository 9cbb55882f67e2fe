// =============================================================================
// mws_tb_status_monitor.sv
// Warp status register reads against port and trace events
// =============================================================================

module mws_tb_status_monitor
  import mws_pkg::*;
  import mws_dpi_pkg::*;
  import mws_tb_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
           mws_trace_if.monitor                  trace,
    input  int                                   cycle,
    input  logic                                 enable,
    input  logic                [      WG_W-1:0] launch_wg,
    input  logic                [ WG_SIZE_W-1:0] launch_wg_size,
    input  logic                [ NUM_LANES-1:0] launch_mask,
    input  logic                                 done_valid,
    input  logic                                 done_ready,
    input  logic                [      WG_W-1:0] done_wg,
    input  logic                [ NUM_SCHED-1:0] alu_req_valid,
    input  logic                [ NUM_SCHED-1:0] alu_req_ready,
    input  logic [NUM_SCHED-1:0][    WARP_W-1:0] alu_req_warp,
    input  logic                                 sfu_req_valid,
    input  logic                                 sfu_req_ready,
    input  logic                [    WARP_W-1:0] sfu_req_warp,
    input  logic                                 lsu_req_valid,
    input  logic                                 lsu_req_ready,
    input  logic                                 lsu_req_store,
    input  logic                [LOAD_TAG_W-1:0] lsu_req_tag,
    input  logic                [    WARP_W-1:0] lsu_req_warp,
    input  logic                                 lsu_rsp_valid,
    input  logic                                 lsu_rsp_ready,
    input  logic                [LOAD_TAG_W-1:0] lsu_rsp_tag,
    input  logic                                 lsu_rsp_error,
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic                [APB_ADDR_W-1:0] apb_paddr,
    input  logic                [APB_DATA_W-1:0] apb_prdata,
    output int                                   errors
);

  localparam int NO_CYCLE = -1_000_000;

  // Registers and events judged
  typedef enum int {
    STATE_OCCUPIED,
    STATE_BARRIER,
    STATE_HALTED
  } state_reg_e;

  typedef enum int {
    EVENT_LAUNCH,
    EVENT_BAR,
    EVENT_EXIT,
    EVENT_LOAD_ERROR,
    EVENT_PUSH
  } event_e;

  localparam int NUM_STATE_REGS = 3;
  localparam int NUM_EVENTS = 5;

  // A bit is known to be 0 or 1, or may be either while an update that the
  // ports do not show (a drain without a record, a barrier release) may have
  // happened.
  typedef enum int {
    KNOWN_0,
    KNOWN_1,
    EITHER
  } known_e;

  known_e          known          [NUM_STATE_REGS][NUM_WARPS];
  int              event_cycle    [NUM_EVENTS][NUM_WARPS];
  int              read_cycle     [NUM_STATE_REGS];
  bit              read_judged    [NUM_STATE_REGS][NUM_WARPS];
  int unsigned     hits           [NUM_EVENTS][3];
  int unsigned     reads          [NUM_STATE_REGS];
  int              read_errors;

  // Warp and workgroup state
  bit              member         [NUM_WARPS];
  logic [WG_W-1:0] warp_wg        [NUM_WARPS];
  bit              exited         [NUM_WARPS];
  bit              has_record     [NUM_WARPS];
  int              loads          [NUM_WARPS];
  int              writes         [NUM_WARPS];
  bit              waiting        [NUM_WARPS];
  bit              done_in_round  [NUM_WARPS];
  logic [WARP_W-1:0] tag_warp     [1 << LOAD_TAG_W];
  bit              wg_open        [NUM_WG];
  int              wg_expected    [NUM_WG];
  int              wg_launched    [NUM_WG];
  int              last_arrival   [NUM_WG];
  int              held           [NUM_WARPS];
  int              counted_event  [NUM_WARPS];
  bit              lo_known       [NUM_WARPS];
  bit              hi_known       [NUM_WARPS];
  bit              released_bound [NUM_WARPS];
  int              group_lo       [NUM_WG];
  int              group_hi       [NUM_WG];
  int              pending_lo     [NUM_WG];
  int              pending_hi     [NUM_WG];
  int unsigned     release_one_reads;
  int unsigned     release_zero_reads;
  int unsigned     early_releases;
  int              widest_window;
  int              last_one_seen  [NUM_WG];
  int              first_zero_seen[NUM_WG];
  int unsigned     releases;
  int              longest_one;
  logic            hit_push_read;
  logic            hit_error_read;
  logic            hit_release_read;
  int              earliest_zero;

  initial begin
    read_errors = 0;
    releases    = 0;
    release_one_reads  = 0;
    release_zero_reads = 0;
    early_releases     = 0;
    widest_window      = 0;
    longest_one   = NO_CYCLE;
    earliest_zero = -NO_CYCLE;
    foreach (hits[e, k]) hits[e][k] = 0;
    foreach (reads[r]) reads[r] = 0;
  end

  // A record push clears both the occupied and the halted bit
  function automatic bit shows(event_e kind, state_reg_e target);
    case (kind)
      EVENT_LAUNCH:     return target == STATE_OCCUPIED;
      EVENT_BAR:        return target == STATE_BARRIER;
      EVENT_PUSH:       return target != STATE_BARRIER;
      default:          return target == STATE_HALTED;
    endcase
  endfunction

  function automatic void set_all(int warp, known_e value);
    for (int r = 0; r < NUM_STATE_REGS; r++) known[r][warp] = value;
  endfunction

  // An event of cycle t for a warp whose register bit was judged in a read
  // of cycle t - 1 counts that read as one cycle ahead of the event.
  function automatic void note_event(event_e kind, int warp);
    bit seen;
    event_cycle[kind][warp] = cycle;
    seen = 1'b0;
    for (int r = 0; r < NUM_STATE_REGS; r++) begin
      if (shows(kind, state_reg_e'(r)) && read_cycle[r] == cycle - 1 && read_judged[r][warp])
        seen = 1'b1;
    end
    if (seen) hits[kind][0]++;
  endfunction

  // Records that a push will free, for the testbench's choice of reads
  function automatic int records_waiting();
    int count;
    count = 0;
    foreach (member[w]) if (member[w] && has_record[w]) count++;
    return count;
  endfunction

  // Groups near a barrier release, for the testbench's choice of reads
  function automatic bit release_near();
    int left;
    bit any_waiting;

    foreach (wg_open[g]) begin
      if (last_arrival[g] != NO_CYCLE) begin
        if (!release_possible(g)) return 1'b1;
        continue;
      end
      if (!wg_open[g] || wg_launched[g] < wg_expected[g]) continue;
      left        = 0;
      any_waiting = 1'b0;
      foreach (warp_wg[w]) begin
        if (int'(warp_wg[w]) != g || !member[w]) continue;
        if (waiting[w]) any_waiting = 1'b1;
        else if (!done_in_round[w]) left++;
      end
      if (any_waiting && left == 1) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Arrival and finish counts
  // ---------------------------------------------------------------------------
  // A warp's arrival or finish is counted in the first cycle in which no
  // collector or dispatch register holds an instruction of it, which the
  // monitor follows from the selections and the pipe transfers. Whether that
  // can be the cycle of the BAR or EXIT itself is left open, so each count has
  // an earliest and a latest cycle. A barrier releases no earlier than the
  // earliest cycle of the last count and no later than the cycle after its
  // latest one.
  function automatic void start_count(int warp);
    int group;
    group = int'(warp_wg[warp]);
    if (!lo_known[warp]) pending_lo[group]--;
    if (!hi_known[warp]) pending_hi[group]--;
    counted_event[warp] = cycle;
    lo_known[warp]      = held[warp] == 0;
    hi_known[warp]      = 1'b0;
    if (lo_known[warp] && cycle > group_lo[group]) group_lo[group] = cycle;
    if (!lo_known[warp]) pending_lo[group]++;
    pending_hi[group]++;
  endfunction

  // Called at the start of a cycle, before its selections and transfers
  function automatic void settle_count(int warp, bit forced);
    int group;
    group = int'(warp_wg[warp]);
    if (held[warp] != 0 && !forced) return;
    if (!lo_known[warp]) begin
      lo_known[warp] = 1'b1;
      pending_lo[group]--;
      if (forced) begin
        if (counted_event[warp] > group_lo[group]) group_lo[group] = counted_event[warp];
      end else if (cycle > group_lo[group]) begin
        group_lo[group] = cycle;
      end
    end
    if (!hi_known[warp] && (forced || cycle > counted_event[warp])) begin
      hi_known[warp] = 1'b1;
      pending_hi[group]--;
      if (cycle > group_hi[group]) group_hi[group] = cycle;
    end
  endfunction

  function automatic bit release_possible(int group);
    return pending_lo[group] == 0 && group_lo[group] < cycle;
  endfunction

  function automatic void bound_release(int group);
    known_e value;
    if (last_arrival[group] == NO_CYCLE) return;
    if (!release_possible(group)) begin
      value = KNOWN_1;
    end else if (pending_hi[group] == 0 && cycle >= group_hi[group] + 2) begin
      if (group_hi[group] + 1 - group_lo[group] > widest_window)
        widest_window = group_hi[group] + 1 - group_lo[group];
      close_round(group, "bound");
      return;
    end else begin
      value = EITHER;
    end
    foreach (member[w]) begin
      if (member[w] && int'(warp_wg[w]) == group && waiting[w]) known[STATE_BARRIER][w] = value;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Barrier rounds
  // ---------------------------------------------------------------------------
  // Release needs every warp of the group launched and arrived or finished, so
  // it falls no earlier than the last such event. The first selection of a
  // released warp proves that the release lies before it.
  function automatic void check_round(int group);
    int left;
    bit any_waiting;

    if (!wg_open[group] || wg_launched[group] < wg_expected[group]) return;
    left        = 0;
    any_waiting = 1'b0;
    foreach (warp_wg[w]) begin
      if (int'(warp_wg[w]) != group || !member[w]) continue;
      if (waiting[w]) any_waiting = 1'b1;
      else if (!done_in_round[w]) left++;
    end
    if (any_waiting && left == 0 && last_arrival[group] == NO_CYCLE) begin
      last_arrival[group]    = cycle;
      last_one_seen[group]   = NO_CYCLE;
      first_zero_seen[group] = NO_CYCLE;
    end
  endfunction

  function automatic void close_round(int group, string how);
    if (last_arrival[group] == NO_CYCLE) return;
    releases++;
    if (last_one_seen[group] != NO_CYCLE && last_one_seen[group] - last_arrival[group] > longest_one)
      longest_one = last_one_seen[group] - last_arrival[group];
    if (first_zero_seen[group] != NO_CYCLE &&
        first_zero_seen[group] - last_arrival[group] < earliest_zero)
      earliest_zero = first_zero_seen[group] - last_arrival[group];
    $display("STATUS release of workgroup %0d: last arrival or finish at %0d, BARRIER last read 1 at %0d, first 0 at %0d (%s)",
             group, last_arrival[group], last_one_seen[group], first_zero_seen[group], how);
    foreach (warp_wg[w]) begin
      if (member[w] && int'(warp_wg[w]) == group && waiting[w]) begin
        waiting[w]              = 1'b0;
        known[STATE_BARRIER][w] = KNOWN_0;
        released_bound[w]       = how == "bound";
      end
      if (member[w] && int'(warp_wg[w]) == group) done_in_round[w] = exited[w];
    end
    last_arrival[group] = NO_CYCLE;
  endfunction

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------
  function automatic void judge_read(state_reg_e target, logic [APB_DATA_W-1:0] value);
    string name;
    bit    group_value [NUM_WG];
    bit    group_seen  [NUM_WG];

    name = (target == STATE_OCCUPIED) ? "WARP_OCCUPIED" :
        (target == STATE_BARRIER) ? "WARP_BARRIER" : "WARP_HALTED";
    reads[target]++;
    read_cycle[target] = cycle;
    foreach (group_seen[g]) group_seen[g] = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      read_judged[target][w] = known[target][w] != EITHER;
      if (known[target][w] == KNOWN_0 && value[w] !== 1'b0 ||
          known[target][w] == KNOWN_1 && value[w] !== 1'b1) begin
        read_errors++;
        $display("ERROR status: %s bit %0d reads %b at cycle %0d, expected %0d", name, w, value[w],
                 cycle, (known[target][w] == KNOWN_1) ? 1 : 0);
      end
      if (read_judged[target][w]) begin
        for (int e = 0; e < NUM_EVENTS; e++) begin
          if (!shows(event_e'(e), target)) continue;
          if (event_cycle[e][w] == cycle) hits[e][1]++;
          if (event_cycle[e][w] == cycle - 1) hits[e][2]++;
        end
      end

      // Waiting warps of one group leave the barrier together
      if (target == STATE_BARRIER && waiting[w] && member[w]) begin
        if (group_seen[warp_wg[w]] && group_value[warp_wg[w]] != value[w]) begin
          read_errors++;
          $display("ERROR status: WARP_BARRIER 0x%08h at cycle %0d splits the waiting warps of workgroup %0d",
                   value, cycle, warp_wg[w]);
        end
        group_seen[warp_wg[w]]  = 1'b1;
        group_value[warp_wg[w]] = value[w];
      end

      // A bit that may be either settles once it reads 0
      if (known[target][w] == EITHER && value[w] === 1'b0) begin
        if (target == STATE_BARRIER) begin
          if (first_zero_seen[warp_wg[w]] == NO_CYCLE) first_zero_seen[warp_wg[w]] = cycle;
        end else begin
          set_all(w, KNOWN_0);
        end
      end
      if (target == STATE_BARRIER && waiting[w] && value[w] === 1'b1)
        last_one_seen[warp_wg[w]] = cycle;
      if (target == STATE_BARRIER && waiting[w] && known[target][w] == KNOWN_1 &&
          last_arrival[warp_wg[w]] != NO_CYCLE && cycle > last_arrival[warp_wg[w]])
        release_one_reads++;
      if (target == STATE_BARRIER && released_bound[w] && known[target][w] == KNOWN_0)
        release_zero_reads++;
    end
    if (target == STATE_BARRIER) begin
      foreach (group_seen[g]) if (group_seen[g] && !group_value[g]) close_round(g, "read");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle update
  // ---------------------------------------------------------------------------
  // The events of a cycle are noted first, then the reads of that cycle are
  // judged on the state at its start, and the events then update the state.
  always @(posedge trace.clk) begin
    int         warp;
    int         error_warp;
    longint     word;
    int         push_reads;
    int         error_reads;
    int         released;
    logic [7:0] issue_opcode [2];

    push_reads  = hits[EVENT_PUSH][1];
    error_reads = hits[EVENT_LOAD_ERROR][1];
    released    = int'(release_zero_reads);
    if (!trace.rst_n) begin
      foreach (member[w]) begin
        set_all(w, KNOWN_0);
        member[w]        = 1'b0;
        exited[w]        = 1'b0;
        has_record[w]    = 1'b0;
        loads[w]         = 0;
        writes[w]        = 0;
        waiting[w]       = 1'b0;
        done_in_round[w] = 1'b0;
        held[w]          = 0;
        lo_known[w]      = 1'b1;
        hi_known[w]      = 1'b1;
        released_bound[w] = 1'b0;
        foreach (event_cycle[e]) event_cycle[e][w] = NO_CYCLE;
      end
      foreach (wg_open[g]) begin
        wg_open[g]      = 1'b0;
        last_arrival[g] = NO_CYCLE;
        group_lo[g]     = NO_CYCLE;
        group_hi[g]     = NO_CYCLE;
        pending_lo[g]   = 0;
        pending_hi[g]   = 0;
      end
      foreach (read_cycle[r]) read_cycle[r] = NO_CYCLE;
    end else begin
      // Events of this cycle
      error_warp = -1;
      if (trace.launch_fire) note_event(EVENT_LAUNCH, int'(trace.launch_warp));
      for (int s = 0; s < $bits(trace.issue_valid); s++) begin
        issue_opcode[s] = OP_NOP;
        if (!trace.issue_valid[s] || trace.issue_elided[s]) continue;
        word            = mws_imem_read(int'(trace.issue_pc[s]));
        issue_opcode[s] = word[63:56];
        if (issue_opcode[s] == OP_BAR) note_event(EVENT_BAR, int'(trace.issue_warp[s]));
        if (issue_opcode[s] == OP_EXIT) note_event(EVENT_EXIT, int'(trace.issue_warp[s]));
      end
      if (lsu_rsp_valid && lsu_rsp_ready && lsu_rsp_error && !exited[tag_warp[lsu_rsp_tag]]) begin
        error_warp = int'(tag_warp[lsu_rsp_tag]);
        note_event(EVENT_LOAD_ERROR, error_warp);
      end
      if (trace.fault_push) note_event(EVENT_PUSH, int'(trace.fault_rec.warp));

      // Counts settled by the start of this cycle
      foreach (member[w]) begin
        if (member[w] && (!lo_known[w] || !hi_known[w])) settle_count(w, 1'b0);
      end

      // What the events prove about the start of the cycle. A launch finds
      // its slot free, and a selection after a barrier follows the release,
      // which must not come before the last count of its group.
      if (trace.launch_fire) set_all(int'(trace.launch_warp), KNOWN_0);
      for (int s = 0; s < $bits(trace.issue_valid); s++) begin
        warp = int'(trace.issue_warp[s]);
        if (trace.issue_valid[s] && waiting[warp] && member[warp]) begin
          if (!release_possible(int'(warp_wg[warp]))) begin
            early_releases++;
            $display("ERROR status: warp %0d of workgroup %0d selected at cycle %0d before the last arrival or finish of its group was counted",
                     warp, warp_wg[warp], cycle);
          end
          close_round(int'(warp_wg[warp]), "selection");
        end
      end
      foreach (last_arrival[g]) bound_release(g);

      // Reads of this cycle
      if (enable && apb_psel && apb_penable && !apb_pwrite) begin
        case (apb_paddr)
          REG_WARP_OCCUPIED: judge_read(STATE_OCCUPIED, apb_prdata);
          REG_WARP_BARRIER:  judge_read(STATE_BARRIER, apb_prdata);
          REG_WARP_HALTED:   judge_read(STATE_HALTED, apb_prdata);
          default: ;
        endcase
      end

      // Launch
      if (trace.launch_fire) begin
        warp = int'(trace.launch_warp);
        known[STATE_OCCUPIED][warp] = KNOWN_1;
        member[warp]        = 1'b1;
        warp_wg[warp]       = launch_wg;
        exited[warp]        = launch_mask == '0;
        has_record[warp]    = launch_mask == '0;
        loads[warp]         = 0;
        writes[warp]        = 0;
        held[warp]          = 0;
        lo_known[warp]      = 1'b1;
        hi_known[warp]      = 1'b1;
        released_bound[warp] = 1'b0;
        waiting[warp]       = 1'b0;
        done_in_round[warp] = exited[warp];
        if (exited[warp]) known[STATE_HALTED][warp] = EITHER;
        if (!wg_open[launch_wg]) begin
          wg_open[launch_wg]      = 1'b1;
          wg_expected[launch_wg]  = int'(launch_wg_size);
          wg_launched[launch_wg]  = 0;
          last_arrival[launch_wg] = NO_CYCLE;
          group_lo[launch_wg]     = NO_CYCLE;
          group_hi[launch_wg]     = NO_CYCLE;
          pending_lo[launch_wg]   = 0;
          pending_hi[launch_wg]   = 0;
        end
        wg_launched[launch_wg]++;
        check_round(int'(launch_wg));
      end

      // Results still to be written keep a warp from draining
      for (int s = 0; s < $bits(trace.issue_valid); s++) begin
        if (trace.issue_valid[s] && !trace.issue_elided[s] &&
            !(issue_opcode[s] inside {OP_NOP, OP_EXIT, OP_BAR, OP_BRA, OP_ST}))
          writes[trace.issue_warp[s]]++;
      end
      foreach (trace.vwrite_valid[b]) if (trace.vwrite_valid[b]) writes[trace.vwrite_warp[b]]--;
      foreach (trace.pwrite_valid[s]) if (trace.pwrite_valid[s]) writes[trace.pwrite_warp[s]]--;

      // BAR and EXIT
      for (int s = 0; s < $bits(trace.issue_valid); s++) begin
        if (!trace.issue_valid[s] || trace.issue_elided[s]) continue;
        warp = int'(trace.issue_warp[s]);
        if (issue_opcode[s] == OP_BAR) begin
          known[STATE_BARRIER][warp] = KNOWN_1;
          waiting[warp]       = 1'b1;
          done_in_round[warp] = 1'b1;
          start_count(warp);
          check_round(int'(warp_wg[warp]));
        end else if (issue_opcode[s] == OP_EXIT) begin
          known[STATE_HALTED][warp] = KNOWN_1;
          exited[warp]        = 1'b1;
          done_in_round[warp] = 1'b1;
          start_count(warp);
          check_round(int'(warp_wg[warp]));
        end
      end

      // Loads and load errors. A warp with a load outstanding has not drained.
      if (lsu_rsp_valid && lsu_rsp_ready) begin
        warp = int'(tag_warp[lsu_rsp_tag]);
        loads[warp]--;
        if (lsu_rsp_error) writes[warp]--;
        if (lsu_rsp_error) begin
          if (warp == error_warp) begin
            exited[warp] = 1'b1;
            if (waiting[warp]) begin
              waiting[warp] = 1'b0;
              known[STATE_BARRIER][warp] = EITHER;
            end
            done_in_round[warp] = 1'b1;
            start_count(warp);
            check_round(int'(warp_wg[warp]));
          end
          has_record[warp] = 1'b1;
          known[STATE_OCCUPIED][warp] = KNOWN_1;
          known[STATE_HALTED][warp]   = KNOWN_1;
        end
      end
      if (lsu_req_valid && lsu_req_ready && !lsu_req_store) begin
        tag_warp[lsu_req_tag] = lsu_req_warp;
        loads[lsu_req_warp]++;
      end

      // Instructions in collectors and dispatch registers
      for (int s = 0; s < $bits(trace.issue_valid); s++) begin
        if (!trace.issue_valid[s]) continue;
        released_bound[trace.issue_warp[s]] = 1'b0;
        if (!trace.issue_elided[s] && !(issue_opcode[s] inside {OP_NOP, OP_EXIT, OP_BAR, OP_BRA}))
          held[trace.issue_warp[s]]++;
      end
      for (int port = 0; port < NUM_SCHED; port++) begin
        if (alu_req_valid[port] && alu_req_ready[port]) held[alu_req_warp[port]]--;
      end
      if (sfu_req_valid && sfu_req_ready) held[sfu_req_warp]--;
      if (lsu_req_valid && lsu_req_ready) held[lsu_req_warp]--;

      // A record push frees its slot from the next cycle
      if (trace.fault_push) begin
        warp = int'(trace.fault_rec.warp);
        if (member[warp]) settle_count(warp, 1'b1);
        set_all(warp, KNOWN_0);
        member[warp]     = 1'b0;
        has_record[warp] = 1'b0;
        waiting[warp]    = 1'b0;
      end

      // A warp that left without a record may drain and free its slot in any
      // cycle once its results are written
      foreach (member[w]) begin
        if (member[w] && exited[w] && !has_record[w] && loads[w] == 0 && writes[w] <= 0) begin
          if (known[STATE_OCCUPIED][w] == KNOWN_1) known[STATE_OCCUPIED][w] = EITHER;
          if (known[STATE_HALTED][w] == KNOWN_1) known[STATE_HALTED][w] = EITHER;
          if (known[STATE_BARRIER][w] == KNOWN_1) known[STATE_BARRIER][w] = EITHER;
        end
      end

      hit_push_read    <= hits[EVENT_PUSH][1] != push_reads;
      hit_error_read   <= hits[EVENT_LOAD_ERROR][1] != error_reads;
      hit_release_read <= int'(release_zero_reads) != released;

      // Every slot of a completed workgroup has been freed
      if (done_valid && done_ready) begin
        wg_open[done_wg] = 1'b0;
        foreach (member[w]) begin
          if (member[w] && warp_wg[w] == done_wg) begin
            set_all(w, KNOWN_0);
            member[w] = 1'b0;
          end
        end
      end
    end
  end

  function automatic void report();
    string names [NUM_EVENTS];
    names = '{"launch", "BAR", "EXIT", "load error", "record push"};
    $display("STATUS reads WARP_OCCUPIED %0d, WARP_BARRIER %0d, WARP_HALTED %0d, barrier releases %0d",
             reads[STATE_OCCUPIED], reads[STATE_BARRIER], reads[STATE_HALTED], releases);
    $display("STATUS BARRIER bits after the last BAR or EXIT of their group: read 1 up to %0d cycles after it%s",
             longest_one, (earliest_zero == -NO_CYCLE) ? "" :
             $sformatf(", read 0 from %0d cycles after it while the release was open", earliest_zero));
    $display("STATUS release: judged bits 1 after the last BAR or EXIT %0d, judged bits 0 after the release bound %0d, selections before the last count %0d, widest open window %0d cycles",
             release_one_reads, release_zero_reads, early_releases, widest_window);
    for (int e = 0; e < NUM_EVENTS; e++) begin
      $display("STATUS %s: judged reads one cycle before %0d, in the cycle %0d, one cycle after %0d",
               names[e], hits[e][0], hits[e][1], hits[e][2]);
    end
  endfunction

  // Events whose reads around them were not all reached
  function automatic int missing();
    int count;
    count = 0;
    for (int e = 0; e < NUM_EVENTS; e++) begin
      for (int k = 0; k < 3; k++) if (hits[e][k] == 0) count++;
    end
    if (release_one_reads == 0) count++;
    if (release_zero_reads == 0) count++;
    return count;
  endfunction

  assign errors = read_errors + int'(early_releases);

  // Cover points
  c_read_at_push : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_push_read);
  c_read_at_load_error :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_error_read);
  c_release_read :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_release_read);

endmodule
