// =============================================================================
// mws_tb_trace_monitor.sv
// Forwards architectural trace events to the model
// =============================================================================

module mws_tb_trace_monitor
  import mws_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_BANKS = 4
) (
           mws_trace_if.monitor trace,
    input  int                  cycle,
    input  logic                check_enable,
    input  int                  launch_index,
    output int                  errors,
    output longint              events
);

  initial begin
    errors = 0;
    events = 0;
  end

  // The launch is reported first, so the model knows the slot before any
  // later check of it.
  always @(posedge trace.clk) begin
    if (trace.rst_n && check_enable) begin
      if (trace.launch_fire && launch_index >= 0) begin
        mws_model_launched(launch_index, int'(trace.launch_warp));
      end

      for (int s = 0; s < NUM_SCHED; s++) begin
        if (trace.issue_valid[s]) begin
          errors += mws_check_issue(
              cycle,
              int'(trace.issue_warp[s]),
              int'(trace.issue_pc[s]),
              int'(trace.issue_elided[s]),
              int'(trace.issue_mask[s])
          );
        end
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if (trace.vwrite_valid[b]) begin
          errors += mws_check_vwrite(
              cycle,
              int'(trace.vwrite_warp[b]),
              int'(trace.vwrite_reg[b]),
              int'(trace.vwrite_pc[b]),
              int'(trace.vwrite_mask[b]),
              trace.vwrite_data[b]
          );
        end
      end

      for (int s = 0; s < NUM_SCHED; s++) begin
        if (trace.pwrite_valid[s]) begin
          errors += mws_check_pwrite(
              cycle,
              int'(trace.pwrite_warp[s]),
              int'(trace.pwrite_reg[s]),
              int'(trace.pwrite_pc[s]),
              int'(trace.pwrite_mask[s]),
              int'(trace.pwrite_data[s])
          );
        end
      end

      if (trace.fault_push) begin
        errors += mws_check_fault(
            cycle,
            int'(trace.fault_rec.warp),
            int'(trace.fault_rec.wg),
            int'(trace.fault_rec.code),
            int'(trace.fault_rec.more),
            int'(trace.fault_rec.pc),
            int'(trace.fault_rec.mask)
        );
      end
    end

    if (trace.rst_n && (trace.launch_fire || |trace.issue_valid || |trace.vwrite_valid ||
                        |trace.pwrite_valid || trace.fault_push)) begin
      events++;
    end
  end

endmodule
