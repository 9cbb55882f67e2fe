// =============================================================================
// mws_lsu_smem.sv
// Shared memory banks and read crossbar
// =============================================================================

module mws_lsu_smem
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mws_lsu_pass_if.memory  pass,
    mws_lsu_sfill_if.memory sfill,
    mws_lsu_event_if.smem   events
);

  // ===========================================================================
  // Bank access
  // ===========================================================================
  // The pass comes straight from the scheduler's registers. Nothing reaches
  // the macros in reset, so their contents survive it.
  logic [SMEM_BANKS-1:0]             bank_access;
  logic [SMEM_BANKS-1:0][LANE_W-1:0] bank_rdata;

  always_comb begin
    for (int unsigned bank = 0; bank < SMEM_BANKS; bank++) begin
      bank_access[bank] = rst_n && pass.valid && pass.rec.bank_en[bank];
    end
  end

  for (genvar bank = 0; bank < SMEM_BANKS; bank++) begin : g_bank
    mws_lsu_smem_bank u_bank (
        .clk  (clk),
        .en   (bank_access[bank]),
        .we   (pass.rec.store),
        .row  (pass.rec.bank_row[bank]),
        .wdata(pass.rec.bank_data[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  // ===========================================================================
  // Read delay
  // ===========================================================================
  // A store is complete at the macro edge, so only loads go on.
  logic                                    read_valid_q;
  logic       [LOAD_TAG_W-1:0]             read_tag_q;
  logic                                    read_last_q;
  lane_mask_t                              read_lanes_q;
  logic       [ NUM_LANES-1:0][BANK_W-1:0] read_bank_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= pass.valid && !pass.rec.store;
    end
  end

  always_ff @(posedge clk) begin
    if (pass.valid && !pass.rec.store) begin
      read_tag_q   <= pass.rec.tag;
      read_last_q  <= pass.rec.last;
      read_lanes_q <= pass.rec.lanes;
      read_bank_q  <= pass.rec.lane_bank;
    end
  end

  // ===========================================================================
  // Crossbar and fill register
  // ===========================================================================
  lane_data_t lane_rdata;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      lane_rdata[lane] = bank_rdata[read_bank_q[lane]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sfill.valid <= 1'b0;
    end else begin
      sfill.valid <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      sfill.tag   <= read_tag_q;
      sfill.lanes <= read_lanes_q;
      sfill.last  <= read_last_q;
      sfill.data  <= lane_rdata;
    end
  end

  assign events.smem_busy = read_valid_q || sfill.valid;

endmodule
