// =============================================================================
// mws_rf.sv
// Banked vector register file
// =============================================================================

module mws_rf
  import mws_pkg::*;
#(
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned ROW_W     = 9
) (
    input logic clk,
    input logic rst_n,

    mws_rf_if.banks rf
);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    mws_rf_bank #(
        .ROW_W(ROW_W)
    ) u_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rf.rd_en[bank]),
        .rd_row (rf.rd_row[bank]),
        .rd_data(rf.rd_data[bank]),
        .wr_en  (rf.wr_en[bank]),
        .wr_row (rf.wr_row[bank]),
        .wr_mask(rf.wr_mask[bank]),
        .wr_data(rf.wr_data[bank])
    );
  end

endmodule
