// =============================================================================
// mws_rf_checker.sv
// Register file bank assertions
// =============================================================================

module mws_rf_checker #(
    parameter int unsigned NUM_BANKS = 4
) (
    input logic clk,

    mws_rf_if.banks rf
);

  default clocking @(posedge clk);
  endclocking

  // The bank has no reset of its own. An antecedent that is still unknown
  // before the first reset edge does not match, so these stay quiet there.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_no_row_collision :
    assert property (rf.rd_en[b] && rf.wr_en[b] |-> rf.rd_row[b] != rf.wr_row[b]);
    a_write_known :
    assert property (rf.wr_en[b] |-> !$isunknown({rf.wr_row[b], rf.wr_mask[b]}));
    a_read_known :
    assert property (rf.rd_en[b] |-> !$isunknown(rf.rd_row[b]));

    // The bank writes its macros one cycle after the request, so a read of
    // the row written in the previous cycle would return old data.
    a_no_read_after_write :
    assert property (rf.rd_en[b] && $past(rf.wr_en[b]) |-> rf.rd_row[b] != $past(rf.wr_row[b]));
  end

endmodule
