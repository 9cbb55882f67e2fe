// =============================================================================
// mws_tb_meet_monitor.sv
// Counts requests that meet in one cycle
// =============================================================================

module mws_tb_meet_monitor
  import mws_pkg::*;
  import mws_dpi_pkg::*;
  import mws_tb_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_BANKS = 4
) (
           mws_trace_if.monitor                  trace,
    input  int                                   cycle,
    input  logic                                 launch_valid,
    input  logic                                 launch_ready,
    input  logic                [      WG_W-1:0] launch_wg,
    input  logic                [ NUM_LANES-1:0] launch_mask,
    input  logic                                 ic_req_valid,
    input  logic                                 ic_req_ready,
    input  logic                [    WARP_W-1:0] ic_req_warp,
    input  logic                                 ic_rsp_valid,
    input  logic                [    WARP_W-1:0] ic_rsp_warp,
    input  logic                                 done_valid,
    input  logic                                 done_ready,
    input  logic                [      WG_W-1:0] done_wg,
    input  logic                [ NUM_SCHED-1:0] alu_req_valid,
    input  logic                [ NUM_SCHED-1:0] alu_req_ready,
    input  logic [NUM_SCHED-1:0][ ALU_TAG_W-1:0] alu_req_tag,
    input  logic [NUM_SCHED-1:0][    WARP_W-1:0] alu_req_warp,
    input  logic [NUM_SCHED-1:0][      PC_W-1:0] alu_req_pc,
    input  logic [NUM_SCHED-1:0]                 alu_rsp_valid,
    input  logic [NUM_SCHED-1:0][ ALU_TAG_W-1:0] alu_rsp_tag,
    input  logic                                 sfu_req_valid,
    input  logic                                 sfu_req_ready,
    input  logic                [ SFU_TAG_W-1:0] sfu_req_tag,
    input  logic                [    WARP_W-1:0] sfu_req_warp,
    input  logic                [      PC_W-1:0] sfu_req_pc,
    input  logic                                 sfu_rsp_valid,
    input  logic                                 sfu_rsp_ready,
    input  logic                [ SFU_TAG_W-1:0] sfu_rsp_tag,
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
    input  logic                                 apb_psel,
    input  logic                                 apb_penable,
    input  logic                                 apb_pwrite,
    input  logic                [APB_ADDR_W-1:0] apb_paddr,
    input  logic                [APB_DATA_W-1:0] apb_pwdata,
    input  logic              [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic                [APB_DATA_W-1:0] apb_prdata,
    input  logic                                 irq,
    output int                                   meet_errors
);

  localparam int unsigned NUM_ALU_TAGS = 1 << ALU_TAG_W;
  localparam int unsigned NUM_SFU_TAGS = 1 << SFU_TAG_W;
  localparam int unsigned NUM_LOAD_TAGS = 1 << LOAD_TAG_W;
  localparam int NO_CYCLE = -8;

  typedef struct packed {
    logic              vector;
    logic [WARP_W-1:0] warp;
    logic [5:0]        number;
  } target_t;

  // Meeting counts
  int unsigned reuse_next;
  int unsigned launch_at_done;
  int unsigned launch_freed_slot;
  int unsigned bar_exit_same;
  int unsigned bar_exit_adjacent;
  int unsigned bar_fault_same;
  int unsigned bar_fault_adjacent;
  int unsigned error_at_bar;
  int unsigned error_at_release;
  int unsigned fault_error_same;
  int unsigned fault_before_error;
  int unsigned load_result_exit;
  int unsigned alu_long_bank;
  int unsigned sfu_lsu_bank;
  int unsigned halt_parked;
  int unsigned halt_outstanding;
  int unsigned active_reads;
  int          slot_errors;
  int          active_errors;
  int          record_errors;

  logic hit_reuse;
  logic hit_freed_slot;
  logic hit_bar_exit;
  logic hit_bar_fault;
  logic hit_error_release;
  logic hit_fault_error;
  logic hit_load_exit;
  logic hit_bank;
  logic hit_halt_parked;

  // Per-warp and per-tag state
  logic    [WG_W-1:0] warp_wg      [NUM_WARPS];
  int                 done_cycle   [NUM_WG];
  int                 last_active  [NUM_WARPS];
  int                 bar_cycle    [NUM_WARPS];
  int                 exit_cycle   [NUM_WARPS];
  int                 error_cycle  [NUM_WARPS];
  bit                 at_barrier   [NUM_WARPS];
  int                 issue_cycle  [NUM_WARPS];
  logic    [PC_W-1:0] issue_pc     [NUM_WARPS];
  int                 fetch_cycle  [NUM_WARPS];
  bit                 halted       [NUM_WARPS];
  target_t            alu_target   [NUM_SCHED][NUM_ALU_TAGS];
  target_t            sfu_target   [NUM_SFU_TAGS];
  target_t            load_target  [NUM_LOAD_TAGS];
  logic    [PC_W-1:0] load_pc      [NUM_LOAD_TAGS];
  logic               pushed_previous;
  logic [WARP_W-1:0]  pushed_warp;

  initial begin
    reuse_next         = 0;
    launch_at_done     = 0;
    launch_freed_slot  = 0;
    bar_exit_same      = 0;
    bar_exit_adjacent  = 0;
    bar_fault_same     = 0;
    bar_fault_adjacent = 0;
    error_at_bar       = 0;
    error_at_release   = 0;
    fault_error_same   = 0;
    fault_before_error = 0;
    load_result_exit   = 0;
    alu_long_bank      = 0;
    sfu_lsu_bank       = 0;
    halt_parked        = 0;
    halt_outstanding   = 0;
    active_reads       = 0;
    slot_errors        = 0;
    active_errors      = 0;
    record_errors      = 0;
  end

  function automatic int unsigned bank_of(target_t target);
    return (int'(target.number) + int'(target.warp)) % NUM_BANKS;
  endfunction

  // Destination of the instruction at a PC, as its pipe writes it
  function automatic target_t target_at(logic [WARP_W-1:0] warp, logic [PC_W-1:0] pc);
    longint  word;
    target_t target;

    word            = mws_imem_read(int'(pc));
    target.warp     = warp;
    target.number = word[50:45];
    target.vector   = !(word[63:56] inside {8'h30, 8'h31});
    return target;
  endfunction

  function automatic logic [7:0] opcode_at(logic [PC_W-1:0] pc);
    longint word;
    word = mws_imem_read(int'(pc));
    return word[63:56];
  endfunction

  function automatic bit same_group(int first, int second);
    return first != second && warp_wg[first] == warp_wg[second];
  endfunction

  // ---------------------------------------------------------------------------
  // Launch, completion and slots
  // ---------------------------------------------------------------------------
  // A record push frees its slot in the push cycle, so a launch of that cycle
  // cannot take it and one of the next cycle can.
  always @(posedge trace.clk) begin
    hit_reuse      <= 1'b0;
    hit_freed_slot <= 1'b0;
    if (!trace.rst_n) begin
      foreach (done_cycle[g]) done_cycle[g] = NO_CYCLE;
      pushed_previous <= 1'b0;
    end else begin
      if (launch_valid && launch_ready) begin
        if (done_cycle[launch_wg] + 1 == cycle) begin
          reuse_next++;
          hit_reuse <= 1'b1;
        end
        if (done_valid && done_ready) launch_at_done++;
      end
      if (done_valid && done_ready) done_cycle[done_wg] = cycle;

      if (trace.launch_fire && trace.fault_push && trace.launch_warp == trace.fault_rec.warp) begin
        slot_errors++;
        $display("ERROR meet: launch into slot %0d in the cycle its record was pushed, cycle %0d",
                 trace.launch_warp, cycle);
      end
      if (trace.launch_fire && pushed_previous && trace.launch_warp == pushed_warp) begin
        launch_freed_slot++;
        hit_freed_slot <= 1'b1;
      end
      pushed_previous <= trace.fault_push;
      pushed_warp     <= trace.fault_rec.warp;
    end
  end

  // ---------------------------------------------------------------------------
  // Barriers, exits, faults and load errors
  // ---------------------------------------------------------------------------
  // A warp that takes a precise fault in cycle t still shows in the active
  // pool in cycle t + 1 and never again, so its fault cycle is one before its
  // last active cycle. It is judged when the record is pushed.
  always @(posedge trace.clk) begin
    int        warp;
    int        fault;
    logic [7:0] opcode;
    target_t   target;

    hit_bar_exit      <= 1'b0;
    hit_bar_fault     <= 1'b0;
    hit_error_release <= 1'b0;
    hit_fault_error   <= 1'b0;
    hit_load_exit     <= 1'b0;
    hit_halt_parked   <= 1'b0;
    if (!trace.rst_n) begin
      foreach (bar_cycle[w]) begin
        last_active[w] = NO_CYCLE;
        bar_cycle[w]   = NO_CYCLE;
        exit_cycle[w]  = NO_CYCLE;
        error_cycle[w] = NO_CYCLE;
        at_barrier[w]  = 1'b0;
        issue_cycle[w] = NO_CYCLE;
        fetch_cycle[w] = NO_CYCLE;
        halted[w]      = 1'b0;
      end
    end else begin
      if (trace.launch_fire) begin
        warp              = int'(trace.launch_warp);
        warp_wg[warp]     = launch_wg;
        last_active[warp] = NO_CYCLE;
        bar_cycle[warp]   = NO_CYCLE;
        exit_cycle[warp]  = NO_CYCLE;
        error_cycle[warp] = NO_CYCLE;
        at_barrier[warp]  = 1'b0;
        issue_cycle[warp] = NO_CYCLE;
        fetch_cycle[warp] = NO_CYCLE;
        halted[warp]      = 1'b0;
      end
      foreach (last_active[w]) if (trace.warp_active[w]) last_active[w] = cycle;

      for (int s = 0; s < NUM_SCHED; s++) begin
        if (trace.issue_valid[s]) begin
          warp             = int'(trace.issue_warp[s]);
          at_barrier[warp]  = 1'b0;
          issue_cycle[warp] = cycle;
          issue_pc[warp]    = trace.issue_pc[s];
          opcode            = opcode_at(trace.issue_pc[s]);
          if (!trace.issue_elided[s] && opcode == OP_BAR) begin
            bar_cycle[warp]  = cycle;
            at_barrier[warp] = 1'b1;
          end
          if (!trace.issue_elided[s] && opcode == OP_EXIT) exit_cycle[warp] = cycle;
        end
      end

      foreach (bar_cycle[w]) begin
        foreach (exit_cycle[v]) begin
          if (same_group(w, v) && bar_cycle[w] == cycle && exit_cycle[v] == cycle) begin
            bar_exit_same++;
            hit_bar_exit <= 1'b1;
          end
          if (same_group(w, v) && ((bar_cycle[w] == cycle && exit_cycle[v] == cycle - 1) ||
                                   (exit_cycle[v] == cycle && bar_cycle[w] == cycle - 1))) begin
            bar_exit_adjacent++;
          end
        end
      end

      // Fetch responses around a halt. A response that arrives after the last
      // issue of a warp whose failed load left its next instruction in the
      // buffer must park, because the buffer still holds that entry.
      if (ic_rsp_valid) begin
        fetch_cycle[ic_rsp_warp] = cycle;
        if (halted[ic_rsp_warp]) halt_outstanding++;
      end

      if (lsu_req_valid && lsu_req_ready && !lsu_req_store)
      begin
        load_target[lsu_req_tag] = target_at(lsu_req_warp, lsu_req_pc);
        load_pc[lsu_req_tag]     = lsu_req_pc;
      end
      if (lsu_rsp_valid && lsu_rsp_ready) begin
        target = load_target[lsu_rsp_tag];
        warp   = int'(target.warp);
        if (lsu_rsp_error) begin
          error_cycle[warp] = cycle;
          if (!halted[warp] && exit_cycle[warp] == NO_CYCLE && issue_pc[warp][0] == 1'b0 &&
              issue_pc[warp] == load_pc[lsu_rsp_tag] && fetch_cycle[warp] > issue_cycle[warp]) begin
            halt_parked++;
            hit_halt_parked <= 1'b1;
          end
          halted[warp] = 1'b1;
          if (at_barrier[warp]) begin
            error_at_bar++;
            foreach (bar_cycle[v]) begin
              if (same_group(warp, v) && bar_cycle[v] >= cycle - 1) begin
                error_at_release++;
                hit_error_release <= 1'b1;
              end
            end
          end
        end else if (exit_cycle[warp] == cycle) begin
          load_result_exit++;
          hit_load_exit <= 1'b1;
        end
      end

      if (trace.fault_push && trace.fault_rec.code inside {FAULT_DIVERGENT, FAULT_ILLEGAL, FAULT_FETCH}) begin
        warp  = int'(trace.fault_rec.warp);
        fault = last_active[warp] - 1;
        foreach (bar_cycle[v]) begin
          if (same_group(warp, v) && bar_cycle[v] == fault) begin
            bar_fault_same++;
            hit_bar_fault <= 1'b1;
          end
          if (same_group(warp, v) && (bar_cycle[v] == fault - 1 || bar_cycle[v] == fault + 1))
            bar_fault_adjacent++;
        end
        if (error_cycle[warp] == fault) begin
          fault_error_same++;
          hit_fault_error <= 1'b1;
          if (!trace.fault_rec.more) begin
            record_errors++;
            $display("ERROR meet: warp %0d met a load error at its fault in cycle %0d, and more is clear",
                     warp, fault);
          end
          $display("MEET warp %0d takes a precise fault and a load error in cycle %0d: record code %0d more %0d pc 0x%06h",
                   warp, fault, trace.fault_rec.code, trace.fault_rec.more, trace.fault_rec.pc);
        end else if (error_cycle[warp] > fault) begin
          fault_before_error++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Results of two pipes for one bank
  // ---------------------------------------------------------------------------
  always @(posedge trace.clk) begin
    target_t alu_arrivals[$];
    target_t long_arrivals[$];

    hit_bank <= 1'b0;
    alu_arrivals.delete();
    long_arrivals.delete();
    if (trace.rst_n) begin
      for (int port = 0; port < NUM_SCHED; port++) begin
        if (alu_req_valid[port] && alu_req_ready[port]) begin
          alu_target[port][alu_req_tag[port]] = target_at(alu_req_warp[port], alu_req_pc[port]);
        end
        if (alu_rsp_valid[port] && alu_target[port][alu_rsp_tag[port]].vector) begin
          alu_arrivals.push_back(alu_target[port][alu_rsp_tag[port]]);
        end
      end
      if (sfu_req_valid && sfu_req_ready) sfu_target[sfu_req_tag] = target_at(sfu_req_warp, sfu_req_pc);
      if (sfu_rsp_valid && sfu_rsp_ready) long_arrivals.push_back(sfu_target[sfu_rsp_tag]);
      if (lsu_rsp_valid && lsu_rsp_ready && !lsu_rsp_error)
        long_arrivals.push_back(load_target[lsu_rsp_tag]);

      foreach (alu_arrivals[i]) begin
        foreach (long_arrivals[j]) begin
          if (bank_of(alu_arrivals[i]) == bank_of(long_arrivals[j])) begin
            alu_long_bank++;
            hit_bank <= 1'b1;
          end
        end
      end
      if (long_arrivals.size() == 2 && bank_of(long_arrivals[0]) == bank_of(long_arrivals[1]))
        sfu_lsu_bank++;
    end
  end

  // ---------------------------------------------------------------------------
  // Register reads against the trace
  // ---------------------------------------------------------------------------
  // A read returns the state at the start of its access cycle, which is the
  // active pool the trace shows in that cycle.
  always @(posedge trace.clk) begin
    if (trace.rst_n && apb_psel && apb_penable && !apb_pwrite && apb_paddr == REG_WARP_ACTIVE) begin
      active_reads++;
      if (apb_prdata !== trace.warp_active) begin
        active_errors++;
        $display("ERROR meet: WARP_ACTIVE reads 0x%08h, the trace shows 0x%08h at cycle %0d",
                 apb_prdata, trace.warp_active, cycle);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Fault queue and interrupt
  // ---------------------------------------------------------------------------
  // irq in cycle t + 1 follows IRQ_EN and the queue of cycle t, so a push into
  // an empty queue shows in t + 2 and a pop of the last record clears it in
  // t + 2. Only events with IRQ_EN set in their cycle and the next are judged.
  logic        pop_write;
  logic        ctrl_write;
  logic        ctrl_read;
  logic        irq_enabled;
  int unsigned queue_count;
  int          last_pop_at;
  int          empty_push_at;
  int unsigned last_pops;
  int unsigned empty_pushes;
  int unsigned clear_writes;
  int unsigned ctrl_reads_after_clear;
  bit          cleared;
  int          irq_errors;
  int          ctrl_errors;
  logic        hit_last_pop;
  logic        hit_empty_push;

  assign pop_write = apb_psel && apb_penable && apb_pwrite && apb_paddr == REG_FAULT_POP &&
      apb_pstrb == 4'hF;
  assign ctrl_write = apb_psel && apb_penable && apb_pwrite && apb_paddr == REG_CTRL &&
      apb_pstrb == 4'hF;
  assign ctrl_read = apb_psel && apb_penable && !apb_pwrite && apb_paddr == REG_CTRL;

  initial begin
    last_pops              = 0;
    empty_pushes           = 0;
    clear_writes           = 0;
    ctrl_reads_after_clear = 0;
    irq_errors             = 0;
    ctrl_errors            = 0;
  end

  always @(posedge trace.clk) begin
    int unsigned start;

    hit_last_pop   <= 1'b0;
    hit_empty_push <= 1'b0;
    if (!trace.rst_n) begin
      irq_enabled   = 1'b0;
      queue_count   = 0;
      last_pop_at   = NO_CYCLE;
      empty_push_at = NO_CYCLE;
      cleared       = 1'b0;
    end else begin
      if (last_pop_at + 1 == cycle && irq !== 1'b1 || last_pop_at + 2 == cycle && irq !== 1'b0) begin
        irq_errors++;
        $display("ERROR meet: irq is %b at cycle %0d after the pop of the last record in cycle %0d",
                 irq, cycle, last_pop_at);
      end
      if (empty_push_at + 1 == cycle && irq !== 1'b0 ||
          empty_push_at + 2 == cycle && irq !== 1'b1) begin
        irq_errors++;
        $display("ERROR meet: irq is %b at cycle %0d after a push into the empty queue in cycle %0d",
                 irq, cycle, empty_push_at);
      end

      start = queue_count;
      if (irq_enabled && !ctrl_write && pop_write && start == 1 && !trace.fault_push) begin
        last_pops++;
        last_pop_at = cycle;
        hit_last_pop <= 1'b1;
      end
      if (irq_enabled && !ctrl_write && trace.fault_push && start == 0) begin
        empty_pushes++;
        empty_push_at = cycle;
        hit_empty_push <= 1'b1;
      end
      if (pop_write && start > 0) queue_count--;
      if (trace.fault_push) queue_count++;

      // CNT_CLEAR is not stored
      if (ctrl_read) begin
        if (cleared) ctrl_reads_after_clear++;
        if (apb_prdata[CTRL_CNT_CLEAR] !== 1'b0) begin
          ctrl_errors++;
          $display("ERROR meet: CTRL reads 0x%08h with CNT_CLEAR set at cycle %0d", apb_prdata, cycle);
        end
      end
      if (ctrl_write) begin
        irq_enabled = apb_pwdata[CTRL_IRQ_EN];
        if (apb_pwdata[CTRL_CNT_CLEAR]) begin
          clear_writes++;
          cleared = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Launches and completions
  // ---------------------------------------------------------------------------
  int unsigned launch_pairs;
  int unsigned launch_at_bar;
  int unsigned zero_launch_at_bar;
  int unsigned done_pairs;
  int unsigned done_waits;
  int          done_errors;
  logic        launch_previous;
  logic        transfer_previous;
  logic [WG_W-1:0] transfer_wg;
  logic        hit_launch_bar;
  logic        hit_done_pair;

  initial begin
    launch_pairs       = 0;
    launch_at_bar      = 0;
    zero_launch_at_bar = 0;
    done_pairs         = 0;
    done_waits         = 0;
    done_errors        = 0;
  end

  // Non-elided BAR or EXIT of a warp in this cycle
  function automatic bit selects_control(int warp, logic [7:0] opcode);
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (trace.issue_valid[s] && !trace.issue_elided[s] && int'(trace.issue_warp[s]) == warp &&
          opcode_at(trace.issue_pc[s]) == opcode)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A launch meets barrier traffic of its workgroup when a warp of the group
  // selects BAR or EXIT in the launch cycle or waits at the barrier. The
  // counting cycle itself is not on the trace.
  always @(posedge trace.clk) begin
    hit_launch_bar <= 1'b0;
    hit_done_pair  <= 1'b0;
    if (!trace.rst_n) begin
      launch_previous   <= 1'b0;
      transfer_previous <= 1'b0;
    end else begin
      if (trace.launch_fire) begin
        if (launch_previous) launch_pairs++;
        for (int w = 0; w < NUM_WARPS; w++) begin
          if (w != int'(trace.launch_warp) && warp_wg[w] == launch_wg && !halted[w] &&
              (at_barrier[w] || selects_control(w, OP_BAR) || selects_control(w, OP_EXIT))) begin
            launch_at_bar++;
            if (launch_mask == '0) zero_launch_at_bar++;
            hit_launch_bar <= 1'b1;
            break;
          end
        end
      end
      launch_previous <= trace.launch_fire;

      if (done_valid && !done_ready) done_waits++;
      if (transfer_previous && done_valid) begin
        done_pairs++;
        hit_done_pair <= 1'b1;
        if (done_wg == transfer_wg) begin
          done_errors++;
          $display("ERROR meet: workgroup %0d offered again in the cycle after its transfer, cycle %0d",
                   done_wg, cycle);
        end
      end
      transfer_previous <= done_valid && done_ready;
      transfer_wg       <= done_wg;
    end
  end

  // ---------------------------------------------------------------------------
  // Fetch against issue, branches and load errors
  // ---------------------------------------------------------------------------
  // A response in a cycle in which its warp issues finds the buffer occupied,
  // so it parks and is written no earlier than the next cycle. Its first
  // instruction is then selected two cycles after the response at the
  // earliest.
  bit          fetch_outstanding[NUM_WARPS];
  int          response_at      [NUM_WARPS];
  bit          response_parked  [NUM_WARPS];
  int          failed_at        [NUM_WARPS];
  bit          exited           [NUM_WARPS];
  bit          record_owed      [NUM_WARPS];
  bit          both_issued;
  logic [WARP_W-1:0] issued_warps[2];
  int unsigned fetch_choices;
  int unsigned tag_meets;
  int unsigned exit_errors;
  int unsigned exit_error_same;
  logic        hit_tag_meet;
  logic        hit_exit_error;
  int unsigned park_meets;
  int unsigned park_gap_least;
  int unsigned direct_gap_least;
  int unsigned taken_branches;
  int unsigned error_selections;
  int unsigned error_responses;
  int          fetch_errors;
  int          halt_errors;
  logic        hit_park;

  initial begin
    park_meets       = 0;
    park_gap_least   = '1;
    direct_gap_least = '1;
    taken_branches   = 0;
    error_selections = 0;
    error_responses  = 0;
    fetch_errors     = 0;
    halt_errors      = 0;
    fetch_choices    = 0;
    tag_meets        = 0;
    exit_errors      = 0;
    exit_error_same  = 0;
  end

  always @(posedge trace.clk) begin
    int          warp;
    int unsigned gap;
    logic [7:0]  opcode;
    bit          issued  [NUM_WARPS];

    hit_park       <= 1'b0;
    hit_tag_meet   <= 1'b0;
    hit_exit_error <= 1'b0;
    if (!trace.rst_n) begin
      both_issued = 1'b0;
      foreach (fetch_outstanding[w]) begin
        fetch_outstanding[w] = 1'b0;
        response_at[w]       = NO_CYCLE;
        response_parked[w]   = 1'b0;
        failed_at[w]         = NO_CYCLE;
        exited[w]            = 1'b0;
        record_owed[w]       = 1'b0;
      end
    end else begin
      if (lsu_rsp_valid && lsu_rsp_ready && lsu_rsp_error &&
          failed_at[load_target[lsu_rsp_tag].warp] == NO_CYCLE)
        failed_at[load_target[lsu_rsp_tag].warp] = cycle;
      foreach (issued[w]) issued[w] = 1'b0;
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (!trace.issue_valid[s]) continue;
        warp         = int'(trace.issue_warp[s]);
        issued[warp] = 1'b1;
        opcode       = opcode_at(trace.issue_pc[s]);

        if (!trace.issue_elided[s] && opcode == OP_BRA) begin
          taken_branches++;
          if (fetch_outstanding[warp]) begin
            fetch_errors++;
            $display("ERROR meet: warp %0d takes a branch with a fetch outstanding at cycle %0d",
                     warp, cycle);
          end
        end

        if (response_at[warp] != NO_CYCLE && response_at[warp] < cycle) begin
          gap = cycle - response_at[warp];
          if (response_parked[warp]) begin
            if (gap < park_gap_least) park_gap_least = gap;
            if (gap < 2) begin
              fetch_errors++;
              $display("ERROR meet: warp %0d selects at cycle %0d from a response parked at cycle %0d",
                       warp, cycle, response_at[warp]);
            end
          end else if (gap < direct_gap_least) begin
            direct_gap_least = gap;
          end
          response_at[warp] = NO_CYCLE;
        end

        // Nothing is selected after the cycle of a load error
        if (failed_at[warp] == cycle) error_selections++;
        if (failed_at[warp] != NO_CYCLE && failed_at[warp] < cycle) begin
          halt_errors++;
          $display("ERROR meet: warp %0d selects at cycle %0d after its load error in cycle %0d",
                   warp, cycle, failed_at[warp]);
        end
      end

      if (trace.launch_fire) begin
        response_at[trace.launch_warp] = NO_CYCLE;
        failed_at[trace.launch_warp]   = NO_CYCLE;
      end
      if (ic_rsp_valid) begin
        fetch_outstanding[ic_rsp_warp] = 1'b0;
        response_at[ic_rsp_warp]       = cycle;
        response_parked[ic_rsp_warp]   = issued[ic_rsp_warp];
        if (issued[ic_rsp_warp]) begin
          park_meets++;
          hit_park <= 1'b1;
        end
        if (failed_at[ic_rsp_warp] == cycle) error_responses++;
      end
      if (ic_req_valid && ic_req_ready) fetch_outstanding[ic_req_warp] = 1'b1;

      // Both schedulers issue, and fetch asks for one of the two next cycle
      if (NUM_SCHED > 1 && both_issued && ic_req_valid &&
          (ic_req_warp == issued_warps[0] || ic_req_warp == issued_warps[1]))
        fetch_choices++;
      both_issued     = NUM_SCHED > 1 && trace.issue_valid[0] && trace.issue_valid[NUM_SCHED-1];
      issued_warps[0] = trace.issue_warp[0];
      issued_warps[1] = trace.issue_warp[NUM_SCHED-1];

      // A tag answered in this cycle is free from the next
      if (lsu_rsp_valid && lsu_rsp_ready && lsu_req_valid && lsu_req_ready && !lsu_req_store) begin
        tag_meets++;
        hit_tag_meet <= 1'b1;
        if (lsu_req_tag == lsu_rsp_tag) begin
          fetch_errors++;
          $display("ERROR meet: load tag %0d taken in the cycle of its response, cycle %0d",
                   lsu_req_tag, cycle);
        end
      end

      // A load error at or after the EXIT of its warp still makes a record
      if (lsu_rsp_valid && lsu_rsp_ready && lsu_rsp_error) begin
        warp = int'(load_target[lsu_rsp_tag].warp);
        if (selects_control(warp, OP_EXIT) || exited[warp]) begin
          exit_errors++;
          if (selects_control(warp, OP_EXIT)) exit_error_same++;
          record_owed[warp] = 1'b1;
          hit_exit_error <= 1'b1;
        end
      end
      for (int s = 0; s < NUM_SCHED; s++)
        if (selects_control(int'(trace.issue_warp[s]), OP_EXIT)) exited[trace.issue_warp[s]] = 1'b1;
      if (trace.fault_push) record_owed[trace.fault_rec.warp] = 1'b0;
      if (trace.launch_fire) begin
        if (record_owed[trace.launch_warp]) begin
          fetch_errors++;
          $display("ERROR meet: slot %0d launched at cycle %0d before the record of a load error after its exit",
                   trace.launch_warp, cycle);
        end
        record_owed[trace.launch_warp] = 1'b0;
        exited[trace.launch_warp]      = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pools
  // ---------------------------------------------------------------------------
  // The trace shows the active pool of each cycle. A slot left in cycle t is
  // free from t + 1, so a scheduler with every slot taken in cycle t admits
  // no warp at t + 1, whatever leaves.
  function automatic int unsigned scheduler_of(int unsigned warp);
    return (NUM_SCHED > 1) ? warp % NUM_SCHED : 0;
  endfunction

  logic [NUM_WARPS-1:0] active_previous;
  logic [NUM_WARPS-1:0] candidate_previous;
  logic                 launch_seen;
  logic [   WARP_W-1:0] launch_slot;
  logic [NUM_SCHED-1:0] select_previous;
  logic [NUM_SCHED-1:0][WARP_W-1:0] select_warp;
  logic [NUM_SCHED-1:0] select_elided;
  int unsigned swaps;
  int unsigned full_swaps;
  int unsigned launch_behind;
  int unsigned launch_direct;
  int unsigned launch_pending;
  int unsigned select_demotions;
  int unsigned both_selections;
  int unsigned both_allocations;
  int unsigned both_merges;
  int          pool_errors;
  logic        hit_swap;
  logic        hit_launch_behind;
  logic        hit_select_demotion;
  logic        hit_both_select;
  logic        hit_both_merge;

  initial begin
    swaps            = 0;
    full_swaps       = 0;
    launch_behind    = 0;
    launch_direct    = 0;
    launch_pending   = 0;
    select_demotions = 0;
    both_selections  = 0;
    both_allocations = 0;
    both_merges      = 0;
    pool_errors      = 0;
  end

  always @(posedge trace.clk) begin
    logic [NUM_WARPS-1:0] entered;
    logic [NUM_WARPS-1:0] left;
    logic [NUM_WARPS-1:0] own;
    int unsigned          scheduler;
    int unsigned          warp;
    bit                   waiting;

    hit_swap            <= 1'b0;
    hit_launch_behind   <= 1'b0;
    hit_select_demotion <= 1'b0;
    hit_both_select     <= 1'b0;
    hit_both_merge      <= 1'b0;
    if (!trace.rst_n) begin
      active_previous <= '0;
      launch_seen     <= 1'b0;
      select_previous <= '0;
    end else begin
      entered = trace.warp_active & ~active_previous;
      left    = active_previous & ~trace.warp_active;
      for (int s = 0; s < NUM_SCHED; s++) begin
        own = '0;
        for (int w = 0; w < NUM_WARPS; w++) own[w] = scheduler_of(w) == s;
        if ((entered & own) != '0 && (left & own) != '0) begin
          swaps++;
          hit_swap <= 1'b1;
        end
        if ($countones(active_previous & own) == ACTIVE_SLOTS && (entered & own) != '0) begin
          full_swaps++;
          pool_errors++;
          $display("ERROR meet: scheduler %0d had every slot taken at cycle %0d and admits warps 0x%08h",
                   s, cycle - 1, entered & own);
        end
      end

      // Launch of the cycle before
      if (launch_seen) begin
        warp      = int'(launch_slot);
        scheduler = scheduler_of(warp);
        waiting   = 1'b0;
        for (int w = 0; w < NUM_WARPS; w++)
          if (w != int'(warp) && scheduler_of(w) == scheduler && candidate_previous[w]) waiting = 1'b1;
        if (waiting) begin
          launch_behind++;
          hit_launch_behind <= 1'b1;
          if (trace.warp_active[warp]) begin
            pool_errors++;
            $display("ERROR meet: warp %0d launched at cycle %0d with a candidate waiting, and is active at once",
                     warp, cycle - 1);
          end
        end else if (trace.warp_active[warp]) begin
          launch_direct++;
        end else begin
          launch_pending++;
        end
      end

      // Selection of the cycle before and the active pool now
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (select_previous[s] && active_previous[select_warp[s]] &&
            !trace.warp_active[select_warp[s]]) begin
          select_demotions++;
          hit_select_demotion <= 1'b1;
          if (!select_elided[s]) begin
            pool_errors++;
            $display("ERROR meet: warp %0d leaves the active pool at cycle %0d after a selection that was not elided",
                     select_warp[s], cycle);
          end
        end
      end

      if (NUM_SCHED > 1 && trace.issue_valid[0] && trace.issue_valid[NUM_SCHED-1]) begin
        both_selections++;
        hit_both_select <= 1'b1;
        if (!trace.issue_elided[0] && !trace.issue_elided[NUM_SCHED-1]) both_allocations++;
        if (trace.issue_warp[0] == trace.issue_warp[NUM_SCHED-1]) begin
          pool_errors++;
          $display("ERROR meet: both schedulers select warp %0d at cycle %0d", trace.issue_warp[0], cycle);
        end
      end
      if (NUM_SCHED > 1 && trace.pwrite_valid[0] && trace.pwrite_valid[NUM_SCHED-1]) begin
        both_merges++;
        hit_both_merge <= 1'b1;
        if (trace.pwrite_warp[0] == trace.pwrite_warp[NUM_SCHED-1]) begin
          pool_errors++;
          $display("ERROR meet: both ALU ports merge a predicate of warp %0d at cycle %0d",
                   trace.pwrite_warp[0], cycle);
        end
      end

      active_previous    <= trace.warp_active;
      candidate_previous <= trace.warp_candidate;
      launch_seen        <= trace.launch_fire;
      launch_slot        <= trace.launch_warp;
      select_previous    <= trace.issue_valid;
      select_warp        <= trace.issue_warp;
      select_elided      <= trace.issue_elided;
    end
  end

  // ---------------------------------------------------------------------------
  // Register writes against selections
  // ---------------------------------------------------------------------------
  // Each register keeps the PCs of its selected writers whose write has not
  // been seen, oldest first. A failed load never writes and leaves its list.
  localparam int unsigned NUM_PREDICATES = 8;

  logic [PC_W-1:0] vector_writers   [NUM_WARPS][NUM_VREGS][$];
  logic [PC_W-1:0] predicate_writers[NUM_WARPS][NUM_PREDICATES][$];
  int              vector_released  [NUM_WARPS][NUM_VREGS];
  int unsigned     reader_next;
  int unsigned     chain_selections;
  int unsigned     double_writes;
  int unsigned     unmatched_writes;
  int unsigned     exit_results;
  int              write_errors;
  logic [PC_W-1:0] exit_result_pc   [NUM_WARPS][$];
  logic            hit_reader_next;
  logic            hit_chain;
  logic            hit_double_write;

  initial begin
    reader_next      = 0;
    chain_selections = 0;
    double_writes    = 0;
    unmatched_writes = 0;
    exit_results     = 0;
    write_errors     = 0;
  end

  function automatic bit writes_vector(logic [7:0] opcode);
    return opcode inside {[OP_IADD : OP_S2R], [OP_RCP : OP_LG2], OP_LD};
  endfunction

  function automatic int unsigned source_count(logic [7:0] opcode);
    if (opcode inside {OP_IMAD, OP_FFMA}) return 3;
    if (opcode inside {OP_MOV, OP_IADDI, OP_I2F, OP_F2I, [OP_RCP : OP_LG2], OP_LD}) return 1;
    if (opcode inside {[OP_IADD : OP_IMAX], [OP_FADD : OP_FMAX], OP_ISETP, OP_FSETP, OP_ST}) return 2;
    return 0;
  endfunction

  function automatic bit reads_register(longint word, int number);
    for (int i = 0; i < int'(source_count(word[63:56])); i++)
      if (int'(word[44-6*i-:6]) == number) return 1'b1;
    return 1'b0;
  endfunction

  function automatic int find_pc(logic [PC_W-1:0] list[$], logic [PC_W-1:0] pc);
    foreach (list[i]) if (list[i] == pc) return i;
    return -1;
  endfunction

  always @(posedge trace.clk) begin
    longint      word;
    logic [7:0]  opcode;
    int          warp;
    int          number;
    int          place;
    target_t     target;
    bit          vector_hit [NUM_WARPS][NUM_VREGS];
    bit          predicate_hit[NUM_WARPS][NUM_PREDICATES];

    hit_reader_next  <= 1'b0;
    hit_chain        <= 1'b0;
    hit_double_write <= 1'b0;
    if (!trace.rst_n) begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        for (int r = 0; r < NUM_VREGS; r++) begin
          vector_writers[w][r].delete();
          vector_released[w][r] = NO_CYCLE;
        end
        for (int p = 0; p < NUM_PREDICATES; p++) predicate_writers[w][p].delete();
        exit_result_pc[w].delete();
      end
    end else begin
      foreach (vector_hit[w, r]) vector_hit[w][r] = 1'b0;
      foreach (predicate_hit[w, p]) predicate_hit[w][p] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++)
        if (trace.vwrite_valid[b]) vector_hit[trace.vwrite_warp[b]][trace.vwrite_reg[b]] = 1'b1;
      for (int s = 0; s < NUM_SCHED; s++)
        if (trace.pwrite_valid[s]) predicate_hit[trace.pwrite_warp[s]][trace.pwrite_reg[s]] = 1'b1;

      // Selections against the writes of the same cycle. A write releases
      // its register for selections from the next cycle, so a writer, or a
      // reader whose only pending write lands now, cannot be selected.
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (!trace.issue_valid[s]) continue;
        warp   = int'(trace.issue_warp[s]);
        word   = mws_imem_read(int'(trace.issue_pc[s]));
        opcode = word[63:56];
        if (word[55] && predicate_hit[warp][word[53:51]] &&
            predicate_writers[warp][word[53:51]].size() == 1) begin
          write_errors++;
          $display("ERROR meet: warp %0d selects pc 0x%06h in the cycle p%0d is merged, cycle %0d",
                   warp, trace.issue_pc[s], word[53:51], cycle);
        end
        if (trace.issue_elided[s]) continue;
        for (int i = 0; i < int'(source_count(opcode)); i++) begin
          number = int'(word[44-6*i-:6]);
          if (vector_hit[warp][number] && vector_writers[warp][number].size() == 1) begin
            write_errors++;
            $display("ERROR meet: warp %0d selects pc 0x%06h in the cycle r%0d is written, cycle %0d",
                     warp, trace.issue_pc[s], number, cycle);
          end
          if (vector_released[warp][number] == cycle - 1) begin
            reader_next++;
            hit_reader_next <= 1'b1;
          end
        end
        number = int'(word[50:45]);
        if (writes_vector(opcode) && vector_hit[warp][number] ||
            is_compare(opcode) && predicate_hit[warp][number%NUM_PREDICATES]) begin
          write_errors++;
          $display("ERROR meet: warp %0d selects writer pc 0x%06h in the cycle its destination is written, cycle %0d",
                   warp, trace.issue_pc[s], cycle);
        end
        // Only an ALU instruction that reads its own destination may open a
        // chain, behind exactly one ALU writer
        if (writes_vector(opcode) && vector_writers[warp][number].size() > 0) begin
          chain_selections++;
          hit_chain <= 1'b1;
          if (!(opcode inside {[OP_IADD : OP_S2R]}) || !reads_register(word, number) ||
              vector_writers[warp][number].size() > 1 ||
              !(opcode_at(vector_writers[warp][number][0]) inside {[OP_IADD : OP_S2R]})) begin
            write_errors++;
            $display("ERROR meet: warp %0d selects pc 0x%06h while r%0d waits for %0d writes, not an accumulate chain, cycle %0d",
                     warp, trace.issue_pc[s], number, vector_writers[warp][number].size(), cycle);
          end
        end
      end

      // Writes of this cycle, in program order per register
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (!trace.vwrite_valid[b]) continue;
        warp   = int'(trace.vwrite_warp[b]);
        number = int'(trace.vwrite_reg[b]);
        place  = find_pc(vector_writers[warp][number], trace.vwrite_pc[b]);
        if (vector_writers[warp][number].size() > 1) begin
          double_writes++;
          hit_double_write <= 1'b1;
        end
        if (place < 0) begin
          unmatched_writes++;
        end else begin
          if (place > 0) begin
            write_errors++;
            $display("ERROR meet: warp %0d writes r%0d of pc 0x%06h ahead of pc 0x%06h at cycle %0d",
                     warp, number, trace.vwrite_pc[b], vector_writers[warp][number][0], cycle);
          end
          vector_writers[warp][number].delete(place);
          if (vector_writers[warp][number].size() == 0) vector_released[warp][number] = cycle;
        end
        place = find_pc(exit_result_pc[warp], trace.vwrite_pc[b]);
        if (place >= 0) exit_result_pc[warp].delete(place);
      end
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (!trace.pwrite_valid[s]) continue;
        warp   = int'(trace.pwrite_warp[s]);
        number = int'(trace.pwrite_reg[s]);
        place  = find_pc(predicate_writers[warp][number], trace.pwrite_pc[s]);
        if (place >= 0) predicate_writers[warp][number].delete(place);
      end

      // A failed load never writes. A load result in the cycle of the EXIT of
      // its warp must still be written before the slot takes a new warp.
      if (lsu_rsp_valid && lsu_rsp_ready) begin
        target = load_target[lsu_rsp_tag];
        warp   = int'(target.warp);
        if (lsu_rsp_error) begin
          place = find_pc(vector_writers[warp][target.number], load_pc[lsu_rsp_tag]);
          if (place >= 0) vector_writers[warp][target.number].delete(place);
        end else if (selects_control(warp, OP_EXIT)) begin
          exit_results++;
          exit_result_pc[warp].push_back(load_pc[lsu_rsp_tag]);
        end
      end

      // Writers selected in this cycle
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (!trace.issue_valid[s] || trace.issue_elided[s]) continue;
        warp   = int'(trace.issue_warp[s]);
        word   = mws_imem_read(int'(trace.issue_pc[s]));
        opcode = word[63:56];
        number = int'(word[50:45]);
        if (writes_vector(opcode)) vector_writers[warp][number].push_back(trace.issue_pc[s]);
        if (is_compare(opcode)) predicate_writers[warp][number%NUM_PREDICATES].push_back(trace.issue_pc[s]);
      end

      if (trace.launch_fire) begin
        warp = int'(trace.launch_warp);
        if (exit_result_pc[warp].size() > 0) begin
          write_errors++;
          $display("ERROR meet: warp %0d launched into slot at cycle %0d before the load result of pc 0x%06h at its exit was written",
                   warp, cycle, exit_result_pc[warp][0]);
        end
        exit_result_pc[warp].delete();
        for (int r = 0; r < NUM_VREGS; r++) vector_writers[warp][r].delete();
        for (int p = 0; p < NUM_PREDICATES; p++) predicate_writers[warp][p].delete();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Collectors and dispatch registers
  // ---------------------------------------------------------------------------
  // An instruction holds a collector from its selection until it shows on the
  // request port of its pipe, whose dispatch register was loaded in the cycle
  // before. A collector freed that way is free in the cycle the request shows,
  // so the allocations of a cycle fit into the collectors free at its start.
  typedef struct {
    int unsigned     warp;
    logic [PC_W-1:0] pc;
    pipe_e           pipe;
  } held_t;

  held_t       held             [NUM_SCHED][$];
  logic [NUM_SCHED-1:0] alu_holding;
  logic        sfu_holding;
  logic        lsu_holding;
  logic [NUM_SCHED-1:0] alu_fired;
  logic        lsu_fired;
  int unsigned busy_previous    [NUM_SCHED];
  int unsigned taken_previous   [NUM_SCHED];
  int unsigned dispatch_allocs;
  int unsigned full_dispatches;
  int unsigned shared_pipe_waits;
  int unsigned back_to_back;
  int unsigned shared_offers;
  int unsigned unmatched_requests;
  int          collector_errors;
  logic        hit_dispatch_alloc;
  logic        hit_back_to_back;
  logic        hit_shared_offer;

  initial begin
    dispatch_allocs    = 0;
    full_dispatches    = 0;
    shared_pipe_waits  = 0;
    back_to_back       = 0;
    shared_offers      = 0;
    unmatched_requests = 0;
    collector_errors   = 0;
  end

  function automatic pipe_e pipe_of(logic [7:0] opcode);
    if (opcode inside {[OP_RCP : OP_LG2]}) return PIPE_SFU;
    if (opcode inside {OP_LD, OP_ST}) return PIPE_LSU;
    return PIPE_ALU;
  endfunction

  function automatic bit takes_collector(logic [7:0] opcode);
    return opcode inside {[OP_IADD : OP_S2R], OP_ISETP, OP_FSETP, [OP_RCP : OP_LG2], OP_LD, OP_ST};
  endfunction

  function automatic bit leaves(held_t entry, held_t requests[$]);
    foreach (requests[i])
      if (requests[i].warp == entry.warp && requests[i].pc == entry.pc && requests[i].pipe == entry.pipe)
        return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge trace.clk) begin
    int unsigned    scheduler;
    int unsigned    leaving [NUM_SCHED];
    int unsigned    taken   [NUM_SCHED];
    int unsigned    same_pipe;
    logic [7:0]     opcode;
    held_t          entry;
    held_t          requests[$];
    int             place;

    hit_dispatch_alloc <= 1'b0;
    hit_back_to_back   <= 1'b0;
    hit_shared_offer   <= 1'b0;
    requests.delete();
    if (!trace.rst_n) begin
      foreach (held[s]) held[s].delete();
      alu_holding    <= '0;
      sfu_holding    <= 1'b0;
      lsu_holding    <= 1'b0;
      alu_fired      <= '0;
      lsu_fired      <= 1'b0;
      foreach (taken_previous[s]) begin
        taken_previous[s] = 0;
        busy_previous[s]  = 0;
      end
    end else begin
      // Requests that show for the first time, so left a collector last cycle
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (alu_req_valid[s] && !alu_holding[s]) begin
          requests.push_back('{int'(alu_req_warp[s]), alu_req_pc[s], PIPE_ALU});
          if (alu_fired[s]) back_to_back++;
        end
      end
      if (sfu_req_valid && !sfu_holding) requests.push_back('{int'(sfu_req_warp), sfu_req_pc, PIPE_SFU});
      if (lsu_req_valid && !lsu_holding) begin
        requests.push_back('{int'(lsu_req_warp), lsu_req_pc, PIPE_LSU});
        if (lsu_fired) back_to_back++;
      end
      if ((alu_req_valid & ~alu_holding & alu_fired) != '0 || lsu_req_valid && !lsu_holding && lsu_fired)
        hit_back_to_back <= 1'b1;

      foreach (leaving[s]) leaving[s] = 0;
      foreach (requests[i]) begin
        scheduler = scheduler_of(requests[i].warp);
        same_pipe = 0;
        foreach (held[scheduler][j]) if (held[scheduler][j].pipe == requests[i].pipe) same_pipe++;
        if (same_pipe > 1) shared_pipe_waits++;
        leaving[scheduler]++;
        if (NUM_SCHED > 1 && requests[i].pipe != PIPE_ALU) begin
          foreach (held[NUM_SCHED-1-scheduler][j]) begin
            if (held[NUM_SCHED-1-scheduler][j].pipe == requests[i].pipe) begin
              shared_offers++;
              hit_shared_offer <= 1'b1;
              break;
            end
          end
        end
      end

      // Each warp leaves the collectors in program order. Requests of one
      // warp that show in one cycle may come in either order.
      foreach (requests[i]) begin
        scheduler = scheduler_of(requests[i].warp);
        place     = -1;
        foreach (held[scheduler][j]) begin
          entry = held[scheduler][j];
          if (entry.warp != requests[i].warp) continue;
          if (entry.pc == requests[i].pc && entry.pipe == requests[i].pipe) begin
            place = j;
            break;
          end
          if (!leaves(entry, requests)) begin
            collector_errors++;
            $display("ERROR meet: warp %0d sends pc 0x%06h to its pipe ahead of pc 0x%06h at cycle %0d",
                     entry.warp, requests[i].pc, entry.pc, cycle);
          end
        end
        if (place < 0) unmatched_requests++;
        else held[scheduler].delete(place);
      end

      // The cycle before, now that its dispatches are known
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (taken_previous[s] > 0 && leaving[s] > 0) begin
          dispatch_allocs++;
          hit_dispatch_alloc <= 1'b1;
        end
        if (busy_previous[s] == COLL_PER_SCHED && leaving[s] > 0) full_dispatches++;
      end

      // Allocations of this cycle against the collectors free at its start
      foreach (taken[s]) taken[s] = 0;
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (!trace.issue_valid[s] || trace.issue_elided[s]) continue;
        opcode = opcode_at(trace.issue_pc[s]);
        if (!takes_collector(opcode)) continue;
        scheduler = scheduler_of(int'(trace.issue_warp[s]));
        taken[scheduler]++;
        held[scheduler].push_back('{int'(trace.issue_warp[s]), trace.issue_pc[s], pipe_of(opcode)});
      end
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (held[s].size() > COLL_PER_SCHED) begin
          collector_errors++;
          $display("ERROR meet: scheduler %0d allocates %0d collectors at cycle %0d with %0d held",
                   s, taken[s], cycle, held[s].size() - taken[s]);
        end
        busy_previous[s]  = held[s].size() - taken[s];
        taken_previous[s] = taken[s];
      end

      alu_holding <= alu_req_valid & ~alu_req_ready;
      sfu_holding <= sfu_req_valid && !sfu_req_ready;
      lsu_holding <= lsu_req_valid && !lsu_req_ready;
      alu_fired   <= alu_req_valid & alu_req_ready;
      lsu_fired   <= lsu_req_valid && lsu_req_ready;
    end
  end

  function automatic void report();
    $display("MEET launches the cycle after their index completed %0d, in a completion cycle %0d, into a slot freed by a push in the cycle before %0d",
             reuse_next, launch_at_done, launch_freed_slot);
    $display("MEET BAR and EXIT of one group in one cycle %0d, a cycle apart %0d, BAR and fault in one cycle %0d, a cycle apart %0d",
             bar_exit_same, bar_exit_adjacent, bar_fault_same, bar_fault_adjacent);
    $display("MEET load errors at a barrier %0d, within a cycle of another BAR of the group %0d",
             error_at_bar, error_at_release);
    $display("MEET fault and load error of one warp in one cycle %0d, fault first %0d",
             fault_error_same, fault_before_error);
    $display("MEET load errors with a fetch response parked %0d, fetch responses after the halt %0d",
             halt_parked, halt_outstanding);
    $display("MEET WARP_ACTIVE reads checked against the trace %0d", active_reads);
    $display("MEET load results in the cycle of an exit %0d, ALU and SFU or LSU results for one bank %0d, SFU and LSU results for one bank %0d",
             load_result_exit, alu_long_bank, sfu_lsu_bank);
    $display("MEET pops of the last record with IRQ_EN %0d, pushes into the empty queue with IRQ_EN %0d, CNT_CLEAR writes %0d, CTRL reads after one %0d",
             last_pops, empty_pushes, clear_writes, ctrl_reads_after_clear);
    $display("MEET launches in consecutive cycles %0d, beside BAR or EXIT of the group %0d with a zero mask %0d, offers after a transfer %0d, cycles an offer waits %0d",
             launch_pairs, launch_at_bar, zero_launch_at_bar, done_pairs, done_waits);
    $display("MEET fetch responses parked by an issue %0d (least gap to selection %0d, %0d otherwise), taken branches %0d, selections in a load error cycle %0d, responses in one %0d",
             park_meets, park_gap_least, direct_gap_least, taken_branches, error_selections,
             error_responses);
    $display("MEET pool swaps %0d, launches behind a candidate %0d (direct %0d, pending %0d), selections that demote %0d, both schedulers select %0d allocate %0d merge %0d",
             swaps, launch_behind, launch_direct, launch_pending, select_demotions, both_selections,
             both_allocations, both_merges);
    $display("MEET readers the cycle after the write %0d, writers with a write pending %0d, writes with another pending %0d, unmatched writes %0d, load results at exit %0d",
             reader_next, chain_selections, double_writes, unmatched_writes, exit_results);
    $display("MEET allocations in a dispatch cycle %0d, dispatches with every collector held %0d, requests behind another for the pipe %0d, back-to-back requests %0d, unmatched requests %0d",
             dispatch_allocs, full_dispatches, shared_pipe_waits, back_to_back, unmatched_requests);
    $display("MEET SFU or LSU requests with work of the other scheduler waiting %0d, fetch choices after both schedulers issue %0d, load requests in a response cycle %0d, load errors after an exit %0d in its cycle %0d",
             shared_offers, fetch_choices, tag_meets, exit_errors, exit_error_same);
  endfunction

  assign meet_errors = slot_errors + record_errors + active_errors + irq_errors + ctrl_errors +
      done_errors + fetch_errors + halt_errors + pool_errors + write_errors + collector_errors;

  // Cover points
  c_reuse_after_done : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_reuse);
  c_bar_meets_exit : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_bar_exit);
  c_bar_meets_fault : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_bar_fault);
  c_error_at_release :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_error_release);
  c_fault_meets_error :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_fault_error);
  c_load_result_at_exit :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_load_exit);
  c_launch_freed_slot :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_freed_slot);
  c_halt_parked_fetch :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_halt_parked);
  c_alu_long_one_bank : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_bank);
  c_pop_last_irq : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_last_pop);
  c_push_empty_irq : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_empty_push);
  c_launch_at_barrier :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_launch_bar);
  c_offer_after_transfer :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_done_pair);
  c_response_parked_by_issue :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_park);
  c_demote_and_promote : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_swap);
  c_launch_behind_candidate :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_launch_behind);
  c_select_and_demote :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_select_demotion);
  c_both_schedulers_select :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_both_select);
  c_both_ports_merge : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_both_merge);
  c_reader_after_write :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_reader_next);
  c_writer_with_write_pending :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_chain);
  c_two_writes_pending :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_double_write);
  c_dispatch_and_allocate :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_dispatch_alloc);
  c_shared_pipe_offer :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_shared_offer);
  c_load_tag_meet : cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_tag_meet);
  c_load_error_after_exit :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_exit_error);
  c_back_to_back_requests :
  cover property (@(posedge trace.clk) disable iff (!trace.rst_n) hit_back_to_back);

endmodule
