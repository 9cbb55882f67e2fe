// =============================================================================
// mws_tb_order_monitor.sv
// Fetch and shared dispatch order between the schedulers
// =============================================================================

module mws_tb_order_monitor
  import mws_pkg::*;
  import mws_dpi_pkg::*;
  import mws_tb_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
           mws_trace_if.monitor                  trace,
    input  int                                   cycle,
    input  logic                                 fetch_enable,
    input  logic                                 dispatch_enable,
    input  logic                [      PC_W-1:0] launch_pc,
    input  logic                                 ic_req_valid,
    input  logic                                 ic_req_ready,
    input  logic                [    WARP_W-1:0] ic_req_warp,
    input  logic                                 ic_rsp_valid,
    input  logic                [    WARP_W-1:0] ic_rsp_warp,
    input  logic                                 ic_rsp_error,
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
    input  logic                [    WARP_W-1:0] lsu_req_warp,
    input  logic                [      PC_W-1:0] lsu_req_pc,
    input  logic                                 lsu_rsp_valid,
    input  logic                                 lsu_rsp_error,
    output int                                   errors
);

  // A collector whose sources were not pending at selection holds its
  // operands 2 cycles after selection plus the bank wait, at most 23 cycles
  // in variant B (Malvasia-WS Architecture, section 7). A follower is free to
  // move a few cycles after the older instruction of its warp left.
  localparam int COMPLETE_BOUND = 26;
  localparam int FOLLOW_MARGIN = 4;
  localparam int NO_CYCLE = -1_000_000;

  typedef struct {
    logic [PC_W-1:0] pc;
    pipe_e           pipe;
    int              sched;
    int              issued;
    bit              judged;
  } held_t;

  function automatic logic [7:0] opcode_at(logic [PC_W-1:0] pc);
    longint word;
    word = mws_imem_read(int'(pc));
    return word[63:56];
  endfunction

  function automatic bit is_control(logic [7:0] opcode);
    return opcode inside {OP_NOP, OP_EXIT, OP_BAR, OP_BRA};
  endfunction

  function automatic pipe_e pipe_of(logic [7:0] opcode);
    if (opcode inside {OP_LD, OP_ST}) return PIPE_LSU;
    if (opcode >= OP_RCP && opcode <= OP_LG2) return PIPE_SFU;
    return PIPE_ALU;
  endfunction

  // ---------------------------------------------------------------------------
  // Fetch state per warp
  // ---------------------------------------------------------------------------
  bit              live        [NUM_WARPS];
  bit              outstanding [NUM_WARPS];
  bit              parked      [NUM_WARPS];
  int              entries     [NUM_WARPS];
  logic [PC_W-1:0] fetch_pc    [NUM_WARPS];
  int              park_order  [$];

  // The buffer model holds while nothing outside it happens: no branch and
  // no fault. Otherwise choices are no longer known exactly, and judging
  // stops. A dropped response leaves the PC, so the warp waits again.
  bit              fetch_known;
  bit              issue_turn;
  int              favoured;
  int unsigned     meetings;
  int unsigned     meetings_judged;
  int unsigned     meetings_waiting;
  int unsigned     pointer_meetings;
  int unsigned     self_meetings;
  int unsigned     turns_judged;
  int unsigned     parks_both;
  int unsigned     parks_ahead;
  int unsigned     drops;
  logic            hit_meeting;
  logic            hit_parks_both;
  int unsigned     meeting_wins           [NUM_SCHED];
  int              fetch_errors;
  string           fetch_stop;

  // Choice of the cycle before, judged on the request of this cycle
  bit                 expect_choice;
  bit                 expect_bit;
  bit [NUM_WARPS-1:0] expect_warps;
  string              expect_rule;

  // ---------------------------------------------------------------------------
  // Dispatch state per warp
  // ---------------------------------------------------------------------------
  held_t           held        [NUM_WARPS][$];
  int              head_since  [NUM_WARPS];
  int              pending     [NUM_WARPS][NUM_VREGS];
  logic            sfu_busy;
  logic            lsu_busy;
  logic [NUM_SCHED-1:0] alu_busy;
  int              tie_phase;
  int unsigned     sfu_decisions;
  int unsigned     lsu_decisions;
  int unsigned     sfu_both;
  int unsigned     lsu_both;
  int unsigned     ties_judged;
  int unsigned     unmatched;
  int              dispatch_errors;
  logic            hit_sfu_move;
  logic            hit_lsu_move;

  initial begin
    fetch_known      = 1'b1;
    meetings         = 0;
    meetings_judged  = 0;
    meetings_waiting = 0;
    pointer_meetings = 0;
    self_meetings    = 0;
    turns_judged     = 0;
    parks_both       = 0;
    parks_ahead      = 0;
    drops            = 0;
    foreach (meeting_wins[s]) meeting_wins[s] = 0;
    issue_turn       = 1'b1;
    favoured         = 0;
    expect_choice    = 1'b0;
    fetch_errors     = 0;
    fetch_stop       = "";
    tie_phase        = -1;
    sfu_decisions    = 0;
    lsu_decisions    = 0;
    sfu_both         = 0;
    lsu_both         = 0;
    ties_judged      = 0;
    unmatched        = 0;
    dispatch_errors  = 0;
  end

  function automatic int parks_taken();
    int taken;
    taken = 0;
    foreach (parked[w]) if (parked[w]) taken++;
    return taken;
  endfunction

  // In variant B an active warp left with one entry without control effect
  // waits for the port like an empty one while a park slot is free
  function automatic bit plain_single(int unsigned w);
    logic [7:0] opcode;
    if (NUM_SCHED == 1 || entries[w] != 1 || !trace.warp_active[w] || parks_taken() >= 2) return 1'b0;
    opcode = opcode_at(fetch_pc[w] - 1'b1);
    return !is_control(opcode) || opcode == OP_NOP;
  endfunction

  function automatic void stop_fetch(string reason);
    if (fetch_known) fetch_stop = $sformatf("%s at cycle %0d", reason, cycle);
    fetch_known = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Fetch choice
  // ---------------------------------------------------------------------------
  // A warp that issues can be chosen for the port when it is live, has no
  // request outstanding and the issue empties its buffer or leaves an entry
  // without control effect. A waiting active warp has an empty buffer or, in
  // variant B, one plain entry with a park slot free, and a warp that issues
  // that entry is on both sides. Issuing and waiting warps take turns when
  // both are present, and the issuing side goes first after reset. On the
  // issuing side the bit picks between two schedulers and changes, and on
  // the waiting side the pointer picks and the bit keeps its value. The port
  // is held ready in these tests, so a choice is made in every such cycle
  // and shows as the request of the next cycle.
  always @(posedge trace.clk) begin
    bit                 choosable [NUM_SCHED];
    logic [WARP_W-1:0]  warp;
    logic [7:0]         opcode;
    logic [7:0]         left_behind;
    bit                 issuing   [NUM_WARPS];
    bit [NUM_WARPS-1:0] issue_side;
    bit [NUM_WARPS-1:0] wait_side;
    bit                 written;
    int                 winner;
    int                 writable [$];
    int                 found    [$];

    hit_meeting    <= 1'b0;
    hit_parks_both <= 1'b0;
    if (!trace.rst_n) begin
      foreach (live[w]) begin
        live[w]        = 1'b0;
        outstanding[w] = 1'b0;
        parked[w]      = 1'b0;
        entries[w]     = 0;
      end
      park_order.delete();
      expect_choice = 1'b0;
      issue_turn    = 1'b1;
      favoured      = 0;
    end else begin
      // Request that follows the choice of the cycle before
      if (expect_choice) begin
        expect_choice = 1'b0;
        if (!ic_req_valid || !expect_warps[ic_req_warp]) begin
          fetch_errors++;
          $display("ERROR order: fetch choice at cycle %0d by %s allows warps 0x%08h, next request valid %b warp %0d",
                   cycle - 1, expect_rule, expect_warps, ic_req_valid, ic_req_warp);
        end else if (expect_bit) begin
          winner = int'(ic_req_warp) % NUM_SCHED;
          meeting_wins[winner]++;
          meetings_judged++;
          hit_meeting <= 1'b1;
        end else begin
          turns_judged++;
        end
      end

      // A warp is outstanding from the cycle its request shows on the port,
      // the cycle after it was chosen
      if (ic_req_valid) outstanding[ic_req_warp] = 1'b1;

      // Issuing side
      foreach (issuing[w]) issuing[w] = 1'b0;
      issue_side = '0;
      for (int s = 0; s < NUM_SCHED; s++) begin
        choosable[s] = 1'b0;
        if (trace.issue_valid[s]) begin
          warp          = trace.issue_warp[s];
          issuing[warp] = 1'b1;
          opcode        = opcode_at(trace.issue_pc[s]);
          left_behind   = opcode_at(trace.issue_pc[s] + 1'b1);
          if (entries[warp] == 0) begin
            if (fetch_known && fetch_enable) begin
              fetch_errors++;
              $display("ERROR order: warp %0d issues pc 0x%06h at cycle %0d before its fetch response can have been written",
                       warp, trace.issue_pc[s], cycle);
            end
            stop_fetch($sformatf("issue of warp %0d with no entry in the model", warp));
          end
          if (!trace.issue_elided[s] && opcode == OP_BRA) stop_fetch("taken branch");
          choosable[s] = live[warp] && !outstanding[warp] &&
              !(!trace.issue_elided[s] && opcode inside {OP_EXIT, OP_BRA}) &&
              (entries[warp] == 1 || !is_control(left_behind) || left_behind == OP_NOP);
          if (choosable[s]) issue_side[warp] = 1'b1;
        end
      end

      // Waiting side
      wait_side = '0;
      foreach (live[w]) begin
        if (!live[w] || outstanding[w] || !trace.warp_active[w]) continue;
        if (entries[w] == 0 && !issuing[w] || plain_single(w)) wait_side[w] = 1'b1;
      end

      if (issue_side != '0) begin
        bit meeting;
        meeting = NUM_SCHED > 1 && choosable[0] && choosable[NUM_SCHED-1];
        if (ic_req_valid && !ic_req_ready) stop_fetch("fetch choice while the port is stalled");
        if (meeting) begin
          meetings++;
          if (wait_side != '0) meetings_waiting++;
          if ((issue_side & wait_side) != '0) self_meetings++;
        end
        if (fetch_known && fetch_enable) begin
          expect_choice = 1'b1;
          expect_bit    = 1'b0;
          if (wait_side != '0 && !issue_turn) begin
            expect_warps = wait_side;
            expect_rule  = "the pointer";
            if (meeting) pointer_meetings++;
          end else if (meeting) begin
            expect_warps = '0;
            expect_warps[trace.issue_warp[favoured]] = 1'b1;
            expect_bit  = 1'b1;
            expect_rule = $sformatf("the bit for scheduler %0d", favoured);
            favoured    = (favoured + 1) % NUM_SCHED;
          end else begin
            expect_warps = issue_side;
            expect_rule  = "the issuing side";
          end
        end
        if (wait_side != '0) issue_turn = !issue_turn;
      end

      // Buffer model. One response is written per cycle, into a buffer empty
      // at the start of the cycle. A parked response goes first, the one
      // parked earlier when both can be written, and a response of that
      // cycle parks.
      written  = 1'b0;
      writable = park_order.find_index with (entries[item] == 0);
      if (writable.size() > 1 && fetch_known) begin
        parks_both++;
        hit_parks_both <= fetch_enable;
      end
      if (writable.size() > 0) begin
        warp = WARP_W'(park_order[writable[0]]);
        park_order.delete(writable[0]);
        parked[warp]      = 1'b0;
        outstanding[warp] = 1'b0;
        entries[warp]     = fetch_pc[warp][0] ? 1 : 2;
        fetch_pc[warp]    = fetch_pc[warp] + PC_W'(entries[warp]);
        written           = 1'b1;
      end
      if (ic_rsp_valid) begin
        warp = ic_rsp_warp;
        if (ic_rsp_error) stop_fetch("fetch error");
        if (written && fetch_known) parks_ahead++;
        if (!live[warp]) begin
          outstanding[warp] = 1'b0;
        end else if (entries[warp] == 0 && !written) begin
          outstanding[warp] = 1'b0;
          entries[warp]     = fetch_pc[warp][0] ? 1 : 2;
          fetch_pc[warp]    = fetch_pc[warp] + PC_W'(entries[warp]);
        end else if (parks_taken() >= 2) begin
          outstanding[warp] = 1'b0;
          if (fetch_known) drops++;
        end else begin
          parked[warp] = 1'b1;
          park_order.push_back(int'(warp));
        end
      end
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (trace.issue_valid[s]) begin
          warp = trace.issue_warp[s];
          if (entries[warp] > 0) entries[warp]--;
          if (!trace.issue_elided[s] && opcode_at(trace.issue_pc[s]) == OP_EXIT) live[warp] = 1'b0;
        end
      end
      if (trace.launch_fire) begin
        found = park_order.find_first_index with (item == int'(trace.launch_warp));
        if (found.size() > 0) park_order.delete(found[0]);
        live[trace.launch_warp]        = 1'b1;
        outstanding[trace.launch_warp] = 1'b0;
        parked[trace.launch_warp]      = 1'b0;
        entries[trace.launch_warp]     = 0;
        fetch_pc[trace.launch_warp]    = launch_pc;
      end
      if (trace.fault_push) stop_fetch("fault record");
      if (lsu_rsp_valid && lsu_rsp_error) stop_fetch("load error");
    end
  end

  // ---------------------------------------------------------------------------
  // Shared SFU and LSU dispatch registers
  // ---------------------------------------------------------------------------
  // An instruction counts as complete from COMPLETE_BOUND cycles after its
  // selection once it heads its warp, and from FOLLOW_MARGIN cycles after the
  // older one left. Only instructions whose sources had no write pending at
  // selection are judged, because a forwarded operand arrives at no known
  // cycle. When one moves into the dispatch register of its pipe, no older
  // complete instruction of that pipe may still wait. Two collectors
  // allocated in one cycle are ordered by a bit that alternates every cycle,
  // so the winner of every such tie must follow one parity.
  function automatic int ready_cycle(held_t entry, int since);
    int earliest;
    earliest = entry.issued + COMPLETE_BOUND;
    if (since + FOLLOW_MARGIN > earliest) earliest = since + FOLLOW_MARGIN;
    return earliest;
  endfunction

  function automatic void judge_move(pipe_e pipe, logic [WARP_W-1:0] warp, logic [PC_W-1:0] pc);
    held_t chosen;
    held_t other;
    bit    found;
    bit    other_sched;
    int    decided;
    int    favoured;

    decided = cycle - 1;
    found   = 1'b0;
    if (held[warp].size() > 0 && held[warp][0].pc == pc) begin
      chosen = held[warp][0];
      found  = 1'b1;
    end
    if (!found) return;

    other_sched = 1'b0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (w == int'(warp) || held[w].size() == 0) continue;
      other = held[w][0];
      if (other.pipe != pipe || !other.judged || ready_cycle(other, head_since[w]) > decided) continue;
      if (other.sched != chosen.sched) other_sched = 1'b1;
      if (other.issued < chosen.issued) begin
        dispatch_errors++;
        $display("ERROR order: %s dispatch at cycle %0d took warp %0d pc 0x%06h selected at %0d ahead of warp %0d pc 0x%06h selected at %0d",
                 pipe.name(), decided, warp, pc, chosen.issued, w, other.pc, other.issued);
      end else if (other.issued == chosen.issued && other.sched != chosen.sched) begin
        ties_judged++;
        if (tie_phase < 0) tie_phase = (chosen.sched + chosen.issued) % 2;
        favoured = (tie_phase + chosen.issued) % 2;
        if (chosen.sched != favoured) begin
          dispatch_errors++;
          $display("ERROR order: %s dispatch at cycle %0d, collectors of cycle %0d, scheduler %0d taken where the alternating bit favours %0d",
                   pipe.name(), decided, chosen.issued, chosen.sched, favoured);
        end
      end
    end

    if (pipe == PIPE_SFU) sfu_decisions++;
    else lsu_decisions++;
    if (other_sched && pipe == PIPE_SFU) sfu_both++;
    if (other_sched && pipe == PIPE_LSU) lsu_both++;
  endfunction

  // A request that is not the oldest held instruction of its warp is left to
  // the model's program order check, and is only counted here.
  function automatic void leave(logic [WARP_W-1:0] warp, logic [PC_W-1:0] pc);
    foreach (held[warp][i]) begin
      if (held[warp][i].pc == pc) begin
        if (i != 0) unmatched++;
        held[warp].delete(i);
        if (i == 0) head_since[warp] = cycle;
        return;
      end
    end
    unmatched++;
  endfunction

  always @(posedge trace.clk) begin
    logic [WARP_W-1:0] warp;
    logic [7:0]        opcode;
    longint            word;
    held_t             entry;
    int                sources [$];
    int unsigned       both;

    hit_sfu_move <= 1'b0;
    hit_lsu_move <= 1'b0;
    if (!trace.rst_n) begin
      foreach (held[w]) begin
        held[w].delete();
        head_since[w] = NO_CYCLE;
        foreach (pending[w][r]) pending[w][r] = 0;
      end
      sfu_busy = 1'b0;
      lsu_busy = 1'b0;
      alu_busy = '0;
    end else begin
      // New requests: the dispatch register took a collector in the cycle before
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (alu_req_valid[s] && !alu_busy[s]) leave(alu_req_warp[s], alu_req_pc[s]);
        alu_busy[s] = alu_req_valid[s] && !alu_req_ready[s];
      end
      if (sfu_req_valid && !sfu_busy) begin
        both = sfu_both;
        if (dispatch_enable) judge_move(PIPE_SFU, sfu_req_warp, sfu_req_pc);
        hit_sfu_move <= sfu_both != both;
        leave(sfu_req_warp, sfu_req_pc);
      end
      sfu_busy = sfu_req_valid && !sfu_req_ready;
      if (lsu_req_valid && !lsu_busy) begin
        both = lsu_both;
        if (dispatch_enable) judge_move(PIPE_LSU, lsu_req_warp, lsu_req_pc);
        hit_lsu_move <= lsu_both != both;
        leave(lsu_req_warp, lsu_req_pc);
      end
      lsu_busy = lsu_req_valid && !lsu_req_ready;

      // Register writes release the shadow pending counts
      foreach (trace.vwrite_valid[b]) begin
        if (trace.vwrite_valid[b] && pending[trace.vwrite_warp[b]][trace.vwrite_reg[b]] > 0)
          pending[trace.vwrite_warp[b]][trace.vwrite_reg[b]]--;
      end

      // Selections that take a collector
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (trace.issue_valid[s] && !trace.issue_elided[s]) begin
          warp   = trace.issue_warp[s];
          word   = mws_imem_read(int'(trace.issue_pc[s]));
          opcode = word[63:56];
          if (is_control(opcode)) continue;
          sources.delete();
          sources.push_back(int'(word[44:39]));
          if (opcode == OP_ST) sources.push_back(int'(word[38:33]));
          entry.pc     = trace.issue_pc[s];
          entry.pipe   = pipe_of(opcode);
          entry.sched  = s;
          entry.issued = cycle;
          entry.judged = 1'b1;
          foreach (sources[i]) if (pending[warp][sources[i]] > 0) entry.judged = 1'b0;
          if (held[warp].size() == 0) head_since[warp] = cycle;
          held[warp].push_back(entry);
          if (opcode != OP_ST && !is_compare(opcode)) pending[warp][word[50:45]]++;
        end
      end
      if (trace.launch_fire) begin
        held[trace.launch_warp].delete();
        foreach (pending[trace.launch_warp][r]) pending[trace.launch_warp][r] = 0;
      end
    end
  end

  function automatic void report();
    $display("ORDER fetch meetings %0d, decided by the bit %0d, with a waiting warp %0d (its own %0d, taken by the pointer %0d), won by scheduler 0 %0d and 1 %0d, other turns judged %0d%s",
             meetings, meetings_judged, meetings_waiting, self_meetings, pointer_meetings, meeting_wins[0],
             (NUM_SCHED > 1) ? meeting_wins[NUM_SCHED-1] : 0, turns_judged,
             fetch_known ? "" : $sformatf(", judging stopped by %s", fetch_stop));
    $display("ORDER fetch responses written with both park slots writable %0d, parked responses written ahead of a new response %0d, responses dropped %0d",
             parks_both, parks_ahead, drops);
    $display("ORDER shared dispatch moves SFU %0d (%0d against the other scheduler), LSU %0d (%0d), same-cycle ties %0d, requests out of the held order %0d",
             sfu_decisions, sfu_both, lsu_decisions, lsu_both, ties_judged, unmatched);
  endfunction

  assign errors = fetch_errors + dispatch_errors;

  // Cover points
  c_fetch_meeting_judged :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_meeting);
  c_parks_both_writable :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_parks_both);
  c_sfu_move_judged : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_sfu_move);
  c_lsu_move_judged : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_lsu_move);

endmodule
