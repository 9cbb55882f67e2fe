// =============================================================================
// mws_fault_queue_formal.sv
// Formal harness for the fault record queue
// =============================================================================

module mws_fault_queue_formal
  import mws_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(FAULT_DEPTH) + 1
) (
    input logic clk,

    // Free inputs, new values every cycle
    input logic       reset_request,
    input logic       push_valid,
    input fault_rec_t push_rec,
    input logic       pop
);

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  mws_fault_if fault ();

  assign fault.push_valid = push_valid;
  assign fault.push_rec   = push_rec;
  assign fault.pop        = pop;

  mws_fault_queue dut (
      .clk  (clk),
      .rst_n(rst_n),
      .fault(fault)
  );

  // ---------------------------------------------------------------------------
  // Shadow queue
  // ---------------------------------------------------------------------------
  // The push and the pop are both decided on the occupancy at the start of
  // the cycle. The shadow keeps the records in push order, head first.
  localparam int unsigned PTR_W = $clog2(FAULT_DEPTH);

  fault_rec_t [FAULT_DEPTH-1:0] sh_rec;
  fault_rec_t [FAULT_DEPTH-1:0] sh_next;
  logic       [    COUNT_W-1:0] sh_count;
  logic                         sh_push;
  logic                         sh_pop;
  logic       [    COUNT_W-1:0] sh_slot;
  logic                         was_full_q;

  assign sh_push = push_valid && (sh_count != COUNT_W'(FAULT_DEPTH));
  assign sh_pop  = pop && (sh_count != '0);
  assign sh_slot = sh_count - COUNT_W'(sh_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sh_count   <= '0;
      was_full_q <= 1'b0;
    end else begin
      sh_count <= sh_count + COUNT_W'(sh_push) - COUNT_W'(sh_pop);
      if (sh_count == COUNT_W'(FAULT_DEPTH)) was_full_q <= 1'b1;
    end
  end

  always_comb begin
    sh_next = sh_pop ? (sh_rec >> $bits(fault_rec_t)) : sh_rec;
    if (sh_push) sh_next[PTR_W'(sh_slot)] = push_rec;
  end

  always_ff @(posedge clk) sh_rec <= sh_next;

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Occupancy and status
      assert (sh_count <= COUNT_W'(FAULT_DEPTH));
      assert (fault.count == sh_count);
      assert (fault.push_ready == (sh_count != COUNT_W'(FAULT_DEPTH)));
      assert (fault.full == (sh_count == COUNT_W'(FAULT_DEPTH)));
      assert (fault.head_valid == (sh_count != '0));

      // Records leave in push order
      if (sh_count != '0) assert (fault.head_rec == sh_rec[0]);

      // Storage holds every queued record once, in order behind the head
      assert (PTR_W'(dut.write_ptr - dut.read_ptr) == sh_count[PTR_W-1:0]);
      for (int unsigned p = 0; p < FAULT_DEPTH; p++) begin
        if (COUNT_W'(p) < sh_count) assert (dut.records[PTR_W'(dut.read_ptr+p)] == sh_rec[p]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (fault.full && push_valid && pop);
      cover (sh_count == '0 && push_valid && pop);
      cover (was_full_q && sh_count == COUNT_W'(1) && pop);
    end
  end

endmodule
