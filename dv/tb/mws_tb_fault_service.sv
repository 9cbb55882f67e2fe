// =============================================================================
// mws_tb_fault_service.sv
// Fault queue handler over APB and interrupt check
// =============================================================================

module mws_tb_fault_service
  import mws_pkg::*;
  import mws_tb_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
           mws_trace_if.monitor trace,
           mws_tb_apb_bus       apb,
    input  logic                irq,
    input  logic                irq_enable,
    input  logic                enable,
    input  int                  pop_start,
    input  int                  pop_gap,
    input  int                  cycle,
    output int                  errors,
    output int                  pending,
    output logic                active,
    output logic                idle
);

  // Interrupt follows the queue within this many edges
  localparam int unsigned IRQ_SETTLE = 3;

  fault_rec_t  pushed         [$];
  int          queue_errors;
  int          head_errors;
  int          irq_errors;
  bit          servicing;
  int unsigned irq_on_streak;
  int unsigned irq_off_streak;

  initial begin
    queue_errors   = 0;
    head_errors    = 0;
    irq_errors     = 0;
    servicing      = 1'b0;
    irq_on_streak  = 0;
    irq_off_streak = 0;
  end

  // ---------------------------------------------------------------------------
  // Records entering the queue
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      pushed.delete();
    end else if (trace.fault_push) begin
      pushed.push_back(trace.fault_rec);
      if (pushed.size() > FAULT_DEPTH) begin
        queue_errors++;
        $display("ERROR fault queue: %0d records pushed and not popped, depth is %0d",
                 pushed.size(), FAULT_DEPTH);
      end
    end
  end

  assign errors  = queue_errors + head_errors + irq_errors;
  assign pending = pushed.size();
  assign active  = servicing;
  assign idle    = !servicing && pushed.size() == 0;

  // ---------------------------------------------------------------------------
  // Head check and pop
  // ---------------------------------------------------------------------------
  // The head must be the oldest record seen on the trace.
  task automatic pop_and_check();
    apb_data_t  info;
    apb_data_t  pc;
    apb_data_t  mask;
    fault_rec_t expected;

    apb.read(REG_FAULT_INFO, info);
    apb.read(REG_FAULT_PC, pc);
    apb.read(REG_FAULT_MASK, mask);
    if (pushed.size() == 0) begin
      head_errors++;
      $display("ERROR fault queue: head read with no record pushed");
    end else begin
      expected = pushed[0];
      if (info !== fault_info_value(
              expected.warp, expected.wg, expected.code, expected.more
          ) || pc !== apb_data_t'(expected.pc) || mask !== apb_data_t'(expected.mask)) begin
        head_errors++;
        $display("ERROR fault queue: head %08h/%06h/%04h, trace %08h/%06h/%04h (info/pc/mask)",
                 info, pc, mask, fault_info_value(expected.warp, expected.wg, expected.code,
                                                  expected.more), expected.pc, expected.mask);
      end
    end
    apb.write(REG_FAULT_POP, '0);
    if (pushed.size() > 0) void'(pushed.pop_front());
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n && enable && irq && pushed.size() > 0 && cycle >= pop_start) begin
        servicing = 1'b1;
        pop_and_check();
        servicing = 1'b0;
        repeat (pop_gap) @(posedge clk);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupt level
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n || servicing) begin
      irq_on_streak  <= 0;
      irq_off_streak <= 0;
    end else begin
      irq_on_streak  <= (irq_enable && pushed.size() > 0) ? irq_on_streak + 1 : 0;
      irq_off_streak <= (!irq_enable || pushed.size() == 0) ? irq_off_streak + 1 : 0;
      if (irq_on_streak >= IRQ_SETTLE && irq !== 1'b1) begin
        irq_errors++;
        $display("ERROR irq: low with %0d records queued and IRQ_EN set", pushed.size());
      end
      if (irq_off_streak >= IRQ_SETTLE && irq !== 1'b0) begin
        irq_errors++;
        $display("ERROR irq: high with an empty queue or IRQ_EN clear");
      end
    end
  end

endmodule
