// =============================================================================
// mws_lsu_spart_if.sv
// Shared part queue head to the bank scheduler
// =============================================================================

interface mws_lsu_spart_if
  import mws_lsu_pkg::*;
();

  // Head of the queue, popped in a cycle with valid and ready high
  logic         valid;
  logic         ready;
  shared_part_t part;

  modport source(output valid, part, input ready);

  modport sink(input valid, part, output ready);

endinterface
