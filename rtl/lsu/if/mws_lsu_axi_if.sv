// =============================================================================
// mws_lsu_axi_if.sv
// Line tracker to AXI manager channel registers
// =============================================================================

interface mws_lsu_axi_if
  import mws_lsu_pkg::*;
();

  // Read address register load. ar_free is high when the AR register is empty
  // or transfers in this cycle.
  logic                 ar_load;
  logic [READ_ID_W-1:0] ar_id;
  logic [   LINE_W-1:0] ar_line;
  logic                 ar_free;

  // Write address and data register load. aw_free is high when the AW and W
  // registers are each empty or transfer in this cycle.
  logic                  aw_load;
  logic [    LINE_W-1:0] aw_line;
  logic [LINE_WORDS-1:0] w_strobe;
  logic [     VEC_W-1:0] w_data;
  logic                  aw_free;

  // AR transfer of this cycle
  logic                 ar_sent;
  logic [READ_ID_W-1:0] ar_sent_id;

  // Entries that are valid and whose AR transferred in an earlier cycle
  logic [READ_ENTRIES-1:0] read_issued;

  // Accepted R and B, from the intake registers, one cycle after the transfer
  logic                 r_valid;
  logic [READ_ID_W-1:0] r_id;
  logic [    VEC_W-1:0] r_data;
  logic                 r_error;
  logic                 b_valid;
  logic                 b_error;

  modport tracker(
      output ar_load, ar_id, ar_line, aw_load, aw_line, w_strobe, w_data, read_issued,
      input ar_free, aw_free, ar_sent, ar_sent_id, r_valid, r_id, r_data, r_error, b_valid, b_error
  );

  modport manager(
      input ar_load, ar_id, ar_line, aw_load, aw_line, w_strobe, w_data, read_issued,
      output ar_free, aw_free, ar_sent, ar_sent_id, r_valid, r_id, r_data, r_error, b_valid, b_error
  );

endinterface
