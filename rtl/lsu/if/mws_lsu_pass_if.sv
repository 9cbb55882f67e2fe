// =============================================================================
// mws_lsu_pass_if.sv
// Bank scheduler passes to the shared memory
// =============================================================================

interface mws_lsu_pass_if
  import mws_lsu_pkg::*;
();

  // Driven from registers. The memory takes every pass.
  logic       valid;
  bank_pass_t rec;

  modport sched(output valid, rec);

  modport memory(input valid, rec);

endinterface
