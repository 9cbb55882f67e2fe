// =============================================================================
// mws_fault_queue_checker.sv
// Assertions on the fault record queue
// =============================================================================

module mws_fault_queue_checker
  import mws_pkg::*;
#(
    localparam int unsigned PTR_W   = $clog2(FAULT_DEPTH),
    localparam int unsigned COUNT_W = PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    mws_fault_if.queue fault,

    // Internal state
    input fault_rec_t [FAULT_DEPTH-1:0] records,
    input logic       [      PTR_W-1:0] read_ptr,
    input logic       [      PTR_W-1:0] write_ptr,
    input logic       [    COUNT_W-1:0] count,
    input logic                         push,
    input logic                         pop
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Occupancy
  // ===========================================================================
  a_count_range :
  assert property (count <= COUNT_W'(FAULT_DEPTH))
  else $error("fault queue: count %0d above depth", count);

  a_status :
  assert property (fault.count == count && fault.full == (count == COUNT_W'(FAULT_DEPTH))
                   && fault.head_valid == (count != '0) && fault.push_ready == !fault.full)
  else $error("fault queue: status outputs disagree with the count");

  a_count_step :
  assert property (##1 count == $past(count) + COUNT_W'($past(push)) - COUNT_W'($past(pop)))
  else $error("fault queue: count does not follow push and pop");

  a_pointers :
  assert property (PTR_W'(write_ptr - read_ptr) == count[PTR_W-1:0])
  else $error("fault queue: pointers disagree with the count");

  // ===========================================================================
  // Push and pop
  // ===========================================================================
  a_no_push_full :
  assert property (fault.full |-> !push)
  else $error("fault queue: push into a full queue");

  a_no_pop_empty :
  assert property (count == '0 |-> !pop)
  else $error("fault queue: pop of an empty queue");

  a_push_stored :
  assert property (push |=> records[$past(write_ptr)] == $past(fault.push_rec))
  else $error("fault queue: pushed record not stored");

  a_head_first :
  assert property (push && count == '0 |=> fault.head_rec == $past(fault.push_rec))
  else $error("fault queue: record pushed into an empty queue is not the head");

  a_head_stable :
  assert property (fault.head_valid && !pop |=> $stable(fault.head_rec))
  else $error("fault queue: head record changed without a pop");

  // ===========================================================================
  // Push order
  // ===========================================================================
  // Reference queue, head first. Push and pop both follow the count at the
  // start of the cycle, so a pop never makes room for a push.
  fault_rec_t [FAULT_DEPTH-1:0] ref_records;
  fault_rec_t [FAULT_DEPTH-1:0] ref_next;
  logic       [    COUNT_W-1:0] ref_count;
  logic                         ref_push;
  logic                         ref_pop;

  assign ref_push = fault.push_valid && (ref_count != COUNT_W'(FAULT_DEPTH));
  assign ref_pop  = fault.pop && (ref_count != '0);

  always_comb begin
    ref_next = ref_pop ? (ref_records >> $bits(fault_rec_t)) : ref_records;
    if (ref_push) begin
      ref_next[PTR_W'(ref_count-COUNT_W'(ref_pop))] = fault.push_rec;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count <= '0;
    end else begin
      ref_count <= ref_count + COUNT_W'(ref_push) - COUNT_W'(ref_pop);
    end
    ref_records <= ref_next;
  end

  a_order_count :
  assert property (count == ref_count && fault.push_ready == (ref_count != COUNT_W'(FAULT_DEPTH)))
  else $error("fault queue: holds %0d records, %0d pushed and not popped", count, ref_count);

  a_order_head :
  assert property (ref_count != '0 |-> fault.head_rec == ref_records[0])
  else $error("fault queue: head record is not the oldest record pushed");
endmodule
