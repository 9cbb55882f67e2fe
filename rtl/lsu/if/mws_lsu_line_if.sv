// =============================================================================
// mws_lsu_line_if.sv
// Coalesced line register to the line tracker
// =============================================================================

interface mws_lsu_line_if
  import mws_lsu_pkg::*;
();

  // valid and rec from the coalescer's line register. ready is high in a
  // cycle in which the tracker takes the line.
  logic      valid;
  logic      ready;
  line_rec_t rec;

  modport source(output valid, rec, input ready);

  modport sink(input valid, rec, output ready);

endinterface
