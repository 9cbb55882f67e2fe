// =============================================================================
// mws_tb_perf.sv
// Issue and ALU activity counts over the measured window
// =============================================================================

module mws_tb_perf
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
           mws_trace_if.monitor                 trace,
    input  logic                [NUM_SCHED-1:0] alu_fire,
    input  logic                                window_open,
    input  logic                                target_window,
    output longint                              cycles,
    output longint                              issued             [NUM_SCHED],
    output longint                              elided             [NUM_SCHED],
    output longint                              alu_busy           [NUM_SCHED],
    output longint                              precise_faults     [NUM_SCHED],
    output longint                              target_cycles,
    output longint                              target_instructions,
    output longint                              target_alu_busy
);

  initial begin
    cycles              = 0;
    target_cycles       = 0;
    target_instructions = 0;
    target_alu_busy     = 0;
    foreach (issued[s]) begin
      issued[s] = 0;
      elided[s] = 0;
      alu_busy[s] = 0;
      precise_faults[s] = 0;
    end
  end

  // The window opens and closes on the edges where the counter clear and
  // freeze writes complete, matching the counters of the block. A precise
  // fault takes an issue cycle that no counter counts.
  always @(posedge trace.clk) begin
    if (!trace.rst_n) begin
      cycles              <= 0;
      target_cycles       <= 0;
      target_instructions <= 0;
      target_alu_busy     <= 0;
      foreach (issued[s]) begin
        issued[s] <= 0;
        elided[s] <= 0;
        alu_busy[s] <= 0;
        precise_faults[s] <= 0;
      end
    end else if (window_open) begin
      longint instructions;
      longint alu_transfers;

      instructions  = 0;
      alu_transfers = 0;
      cycles <= cycles + 1;
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (trace.issue_valid[s] && !trace.issue_elided[s]) issued[s] <= issued[s] + 1;
        if (trace.issue_valid[s] && trace.issue_elided[s]) elided[s] <= elided[s] + 1;
        if (alu_fire[s]) alu_busy[s] <= alu_busy[s] + 1;
        if (trace.fault_push && int'(trace.fault_rec.warp) % NUM_SCHED == s &&
            trace.fault_rec.code inside {FAULT_DIVERGENT, FAULT_ILLEGAL, FAULT_FETCH}) begin
          precise_faults[s] <= precise_faults[s] + 1;
        end
        if (trace.issue_valid[s]) instructions++;
        if (alu_fire[s]) alu_transfers++;
      end
      if (target_window) begin
        target_cycles       <= target_cycles + 1;
        target_instructions <= target_instructions + instructions;
        target_alu_busy     <= target_alu_busy + alu_transfers;
      end
    end
  end

endmodule
