// =============================================================================
// mws_tb_collector_check.sv
// Collectors holding SFU or LSU work, per scheduler
// =============================================================================

module mws_tb_collector_check
  import mws_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
           mws_trace_if.monitor                 trace,
    input  logic                [     PC_W-1:0] launch_pc,
    input  logic                [NUM_SCHED-1:0] alu_req_valid,
    input  logic                [NUM_SCHED-1:0] alu_req_ready,
    input  logic [NUM_SCHED-1:0][   WARP_W-1:0] alu_req_warp,
    input  logic [NUM_SCHED-1:0][     PC_W-1:0] alu_req_pc,
    input  logic                                sfu_req_valid,
    input  logic                                sfu_req_ready,
    input  logic                [   WARP_W-1:0] sfu_req_warp,
    input  logic                [     PC_W-1:0] sfu_req_pc,
    input  logic                                lsu_req_valid,
    input  logic                                lsu_req_ready,
    input  logic                [   WARP_W-1:0] lsu_req_warp,
    input  logic                [     PC_W-1:0] lsu_req_pc,
    output int                                  errors
);

  localparam int unsigned LONG_COLLECTORS = 3;

  typedef struct {
    int unsigned warp;
    int unsigned pc;
    pipe_e       pipe;
    bit          follower;
  } entry_t;

  // ---------------------------------------------------------------------------
  // Shadow state
  // ---------------------------------------------------------------------------
  entry_t      collector[NUM_SCHED][$];
  int unsigned head_pc  [NUM_WARPS];
  longint      cycle;

  logic [NUM_SCHED-1:0] alu_holding;
  logic                 sfu_holding;
  logic                 lsu_holding;

  // Figures read by the test flow
  int unsigned worst         [NUM_SCHED];
  int unsigned at_cap_cycles [NUM_SCHED];
  int unsigned over_cycles   [NUM_SCHED];
  int unsigned over_alu_ready[NUM_SCHED];
  int unsigned over_run      [NUM_SCHED];
  int unsigned longest_over  [NUM_SCHED];
  longint      first_over    [NUM_SCHED];

  function automatic void fail(string message);
    errors++;
    $display("ERROR collectors: %s at cycle %0d", message, cycle);
  endfunction

  function automatic pipe_e pipe_of(int unsigned pc);
    logic [63:0] word;
    logic [ 7:0] op;
    word = mws_imem_read(int'(pc));
    op   = word[63:56];
    if (op <= OP_BRA) return PIPE_NONE;
    if (op >= OP_RCP && op <= OP_LG2) return PIPE_SFU;
    if (op == OP_LD || op == OP_ST) return PIPE_LSU;
    return PIPE_ALU;
  endfunction

  function automatic int unsigned scheduler_of(int unsigned warp);
    return (NUM_SCHED > 1) ? warp % NUM_SCHED : 0;
  endfunction

  function automatic bit long_work(entry_t entry);
    return entry.pipe != PIPE_ALU || entry.follower;
  endfunction

  function automatic int unsigned long_count(int unsigned s);
    int unsigned count;
    count = 0;
    foreach (collector[s][i]) if (long_work(collector[s][i])) count++;
    return count;
  endfunction

  function automatic bit warp_in_long(int unsigned s, int unsigned w);
    foreach (collector[s][i]) begin
      if (collector[s][i].warp == w && collector[s][i].pipe inside {PIPE_SFU, PIPE_LSU}) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Instructions of a warp leave in program order, so the first match goes
  task automatic leave(int unsigned w, int unsigned pc, pipe_e pipe);
    int unsigned s;
    s = scheduler_of(w);
    foreach (collector[s][i]) begin
      if (collector[s][i].warp == w && collector[s][i].pc == pc && collector[s][i].pipe == pipe) begin
        collector[s].delete(i);
        return;
      end
    end
    fail($sformatf("%s request of warp %0d at pc 0x%06h with no collector holding it",
                   pipe.name(), w, pc));
  endtask

  function automatic bit alu_ready_in(int unsigned s);
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (scheduler_of(w) == s && trace.warp_dep_ready[w] && pipe_of(head_pc[w]) == PIPE_ALU)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic string holders(int unsigned s);
    string text;
    text = "";
    foreach (collector[s][i]) begin
      text = {text, $sformatf(" %0d:%s%s@0x%06h", collector[s][i].warp, collector[s][i].pipe.name(),
                              collector[s][i].follower ? "+follower" : "", collector[s][i].pc)};
    end
    return text;
  endfunction

  task automatic clear_all();
    foreach (collector[s]) collector[s].delete();
    foreach (over_run[s]) over_run[s] = 0;
    alu_holding = '0;
    sfu_holding = 1'b0;
    lsu_holding = 1'b0;
  endtask

  initial begin
    errors = 0;
    cycle  = 0;
    foreach (worst[s]) begin
      worst[s]          = 0;
      over_cycles[s]    = 0;
      over_alu_ready[s] = 0;
      longest_over[s]   = 0;
      first_over[s]     = -1;
      at_cap_cycles[s]  = 0;
    end
    foreach (head_pc[w]) head_pc[w] = 0;
    clear_all();
  end

  // ---------------------------------------------------------------------------
  // Per-cycle update and check
  // ---------------------------------------------------------------------------
  always @(posedge trace.clk) begin
    cycle++;
    if (!trace.rst_n) begin
      clear_all();
    end else begin

      // Out: a fresh request means the collector was emptied last cycle
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (alu_req_valid[s] && !alu_holding[s])
          leave(int'(alu_req_warp[s]), int'(alu_req_pc[s]), PIPE_ALU);
      end
      if (sfu_req_valid && !sfu_holding) leave(int'(sfu_req_warp), int'(sfu_req_pc), PIPE_SFU);
      if (lsu_req_valid && !lsu_holding) leave(int'(lsu_req_warp), int'(lsu_req_pc), PIPE_LSU);
      alu_holding = alu_req_valid & ~alu_req_ready;
      sfu_holding = sfu_req_valid && !sfu_req_ready;
      lsu_holding = lsu_req_valid && !lsu_req_ready;

      // Occupancy of this cycle
      for (int s = 0; s < NUM_SCHED; s++) begin
        int unsigned count;
        bit          alu_ready;
        count = long_count(s);
        if (count > worst[s]) worst[s] = count;
        if (count == LONG_COLLECTORS) at_cap_cycles[s]++;
        if (count <= LONG_COLLECTORS) begin
          over_run[s] = 0;
          continue;
        end
        alu_ready = alu_ready_in(s);
        over_cycles[s]++;
        if (alu_ready) over_alu_ready[s]++;
        over_run[s]++;
        if (over_run[s] > longest_over[s]) longest_over[s] = over_run[s];
        if (over_run[s] == 1) begin
          if (first_over[s] < 0) first_over[s] = cycle;
          fail($sformatf("scheduler %0d has %0d collectors with SFU or LSU work%s:%s", s, count,
                         alu_ready ? " while an ALU head is dependency-ready" : "", holders(s)));
        end
      end

      // In: a selection takes a collector from the next cycle
      for (int s = 0; s < NUM_SCHED; s++) begin
        entry_t entry;
        if (!trace.issue_valid[s] || trace.issue_elided[s]) continue;
        entry.warp = int'(trace.issue_warp[s]);
        entry.pc   = int'(trace.issue_pc[s]);
        entry.pipe = pipe_of(entry.pc);
        if (entry.pipe == PIPE_NONE) continue;
        entry.follower = warp_in_long(s, entry.warp);
        collector[s].push_back(entry);
      end

      // Heads, for the ALU-ready note
      for (int s = 0; s < NUM_SCHED; s++) begin
        int unsigned pc;
        longint      word;
        if (!trace.issue_valid[s]) continue;
        pc   = int'(trace.issue_pc[s]);
        word = mws_imem_read(int'(pc));
        head_pc[trace.issue_warp[s]] = (pc + 1) % (1 << PC_W);
        if (!trace.issue_elided[s] && word[63:56] == OP_BRA)
          head_pc[trace.issue_warp[s]] = (pc + int'({{5{word[26]}}, word[26:0]})) % (1 << PC_W);
      end
      if (trace.launch_fire) head_pc[trace.launch_warp] = int'(launch_pc);
    end
  end

  // ---------------------------------------------------------------------------
  // Summary
  // ---------------------------------------------------------------------------
  function automatic string worst_text();
    string text;
    text = "";
    for (int s = 0; s < NUM_SCHED; s++) text = {text, (s > 0) ? "/" : "", $sformatf("%0d", worst[s])};
    return text;
  endfunction

  function automatic void report();
    for (int s = 0; s < NUM_SCHED; s++) begin
      $display("COLLECTORS sched %0d SFU or LSU work: most %0d, at %0d for %0d cycles, over it %0d cycles (%0d with an ALU head ready, longest run %0d, first at cycle %0d)",
               s, worst[s], LONG_COLLECTORS, at_cap_cycles[s], over_cycles[s], over_alu_ready[s],
               longest_over[s], first_over[s]);
    end
  endfunction

endmodule
