// =============================================================================
// mws_fault_if.sv
// Fault record queue push and pop
// =============================================================================

interface mws_fault_if
  import mws_pkg::*;
();

  logic             push_valid;
  logic             push_ready;
  fault_rec_t       push_rec;

  logic             head_valid;
  fault_rec_t       head_rec;
  logic             pop;
  logic             full;
  logic       [3:0] count;

  modport lifecycle(output push_valid, push_rec, input push_ready);
  modport queue(
      input push_valid, push_rec, pop,
      output push_ready, head_valid, head_rec, full, count
  );
  modport csr(input head_valid, head_rec, full, count, output pop);

endinterface
