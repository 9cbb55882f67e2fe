// =============================================================================
// mws_tb_invariant_check.sv
// Scheduling invariants and watchdogs from the trace
// =============================================================================

module mws_tb_invariant_check
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
           mws_trace_if.monitor trace,
    input  logic                launch_valid,
    input  logic                launch_ready,
    input  logic                issue_blocked,
    input  logic                watch,
    input  int                  max_cycles,
    input  int                  idle_limit,
    output int                  errors,
    output logic                expired
);

  // An active warp ready in every respect issues within this many cycles
  localparam int unsigned READY_BOUND = 16;

  int unsigned                 ready_wait      [NUM_WARPS];
  logic        [NUM_WARPS-1:0] late;
  logic        [NUM_WARPS-1:0] issued_now;
  logic                        wrong_scheduler;
  logic                        inactive_issue;
  logic                        pool_overflow;
  logic                        activity;
  int unsigned                 watch_cycles;
  int unsigned                 idle_cycles;

  initial begin
    errors       = 0;
    expired      = 1'b0;
    watch_cycles = 0;
    idle_cycles  = 0;
    foreach (ready_wait[w]) ready_wait[w] = 0;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR invariant: %s at %0t", message, $time);
  endfunction

  // ---------------------------------------------------------------------------
  // Issue decode
  // ---------------------------------------------------------------------------
  always_comb begin
    int unsigned active_count[NUM_SCHED];

    issued_now      = '0;
    wrong_scheduler = 1'b0;
    inactive_issue  = 1'b0;
    pool_overflow   = 1'b0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      active_count[s] = 0;
      if (trace.issue_valid[s]) begin
        issued_now[trace.issue_warp[s]] = 1'b1;
        if (!trace.warp_active[trace.issue_warp[s]]) inactive_issue = 1'b1;
        if (NUM_SCHED > 1 && int'(trace.issue_warp[s]) % NUM_SCHED != s) wrong_scheduler = 1'b1;
      end
    end
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (trace.warp_active[w]) active_count[w%NUM_SCHED]++;
    end
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (active_count[s] > ACTIVE_SLOTS) pool_overflow = 1'b1;
    end
  end

  assign activity = trace.launch_fire || (|trace.issue_valid) || (|trace.vwrite_valid) ||
      (|trace.pwrite_valid) || trace.fault_push;

  // ---------------------------------------------------------------------------
  // Ready bound
  // ---------------------------------------------------------------------------
  // Ready cycles are counted while the warp stays dependency-ready, so cycles
  // in which it lacks a resource pause the count instead of restarting it.
  always @(posedge trace.clk) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (!trace.rst_n || issued_now[w] || !(trace.warp_dep_ready[w] && trace.warp_active[w])) begin
        ready_wait[w] <= 0;
      end else if (trace.warp_ready[w]) begin
        ready_wait[w] <= ready_wait[w] + 1;
      end
    end
  end

  // A selection that faults is not shown as an issue, so the count is judged
  // only while the warp is still dependency-ready in the cycle after.
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++)
      late[w] = ready_wait[w] >= READY_BOUND && trace.warp_dep_ready[w] && trace.warp_active[w];
  end

  a_ready_issues :
  assert property (@(posedge trace.clk) disable iff (!trace.rst_n) late == '0)
  else fail($sformatf("ready active warps 0x%08h passed over in %0d ready cycles", late, READY_BOUND));

  // ---------------------------------------------------------------------------
  // Pool and issue consistency
  // ---------------------------------------------------------------------------
  a_issue_active :
  assert property (@(posedge trace.clk) disable iff (!trace.rst_n) !inactive_issue)
  else fail("issue from a warp outside the active pool");

  a_issue_half :
  assert property (@(posedge trace.clk) disable iff (!trace.rst_n) !wrong_scheduler)
  else fail("scheduler issued a warp of the other half");

  a_pool_size :
  assert property (@(posedge trace.clk) disable iff (!trace.rst_n) !pool_overflow)
  else fail($sformatf("more than %0d active warps in one scheduler", ACTIVE_SLOTS));

  a_launch_trace :
  assert property (@(posedge trace.clk) disable iff (!trace.rst_n)
      trace.launch_fire == (launch_valid && launch_ready))
  else fail("trace launch_fire differs from the launch port transfer");

  a_issue_blocked :
  assert property (@(posedge trace.clk) disable iff (!trace.rst_n)
      issue_blocked |-> trace.issue_valid == '0)
  else fail("issue while CTRL.ISSUE_EN is clear");

  // ---------------------------------------------------------------------------
  // Watchdogs
  // ---------------------------------------------------------------------------
  always @(posedge trace.clk) begin
    if (!watch) begin
      watch_cycles <= 0;
      idle_cycles  <= 0;
    end else if (!expired) begin
      watch_cycles <= watch_cycles + 1;
      idle_cycles  <= (activity || !trace.rst_n) ? 0 : idle_cycles + 1;
      if (watch_cycles >= max_cycles) begin
        fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
        expired <= 1'b1;
      end else if (idle_cycles >= idle_limit) begin
        fail($sformatf("watchdog: no trace event for %0d cycles", idle_limit));
        expired <= 1'b1;
      end
    end
  end

endmodule
