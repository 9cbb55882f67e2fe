// =============================================================================
// mws_rf_if.sv
// Register file bank read and write ports
// =============================================================================

interface mws_rf_if
  import mws_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned ROW_W     = 9
) ();

  // Read, data one cycle after the request
  logic [NUM_BANKS-1:0]                rd_en;
  logic [NUM_BANKS-1:0][    ROW_W-1:0] rd_row;
  logic [NUM_BANKS-1:0][    VEC_W-1:0] rd_data;

  // Lane-masked write
  logic [NUM_BANKS-1:0]                wr_en;
  logic [NUM_BANKS-1:0][    ROW_W-1:0] wr_row;
  logic [NUM_BANKS-1:0][NUM_LANES-1:0] wr_mask;
  logic [NUM_BANKS-1:0][    VEC_W-1:0] wr_data;

  modport reader(output rd_en, rd_row, input rd_data);
  modport writer(output wr_en, wr_row, wr_mask, wr_data);
  modport banks(input rd_en, rd_row, wr_en, wr_row, wr_mask, wr_data, output rd_data);

endinterface
