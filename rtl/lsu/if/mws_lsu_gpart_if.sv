// =============================================================================
// mws_lsu_gpart_if.sv
// Global part queue head to the coalescer
// =============================================================================

interface mws_lsu_gpart_if
  import mws_lsu_pkg::*;
();

  // Head of the queue, popped in a cycle with valid and ready high
  logic         valid;
  logic         ready;
  global_part_t part;

  modport source(output valid, part, input ready);

  modport sink(input valid, part, output ready);

endinterface
