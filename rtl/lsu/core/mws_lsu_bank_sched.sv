// =============================================================================
// mws_lsu_bank_sched.sv
// Shared-memory pass selection, one pass per cycle
// =============================================================================

module mws_lsu_bank_sched
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mws_lsu_spart_if.sink  spart,
    mws_lsu_pass_if.sched  pass,
    mws_lsu_event_if.sched events
);

  // ---------------------------------------------------------------------------
  // Pending lanes
  // ---------------------------------------------------------------------------
  // Warp and PC ride along with the part, and no pass field carries them
  /* verilator lint_off UNUSEDSIGNAL */
  shared_part_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_mask_t   pending_q;
  logic         started;
  lane_mask_t   pending;

  assign head    = spart.part;
  assign pending = started ? pending_q : head.lanes;

  // ---------------------------------------------------------------------------
  // Selection
  // ---------------------------------------------------------------------------
  // The lowest pending lane of each bank picks the row, and every pending lane
  // on the same word (bank and row) goes with it.
  lane_mask_t lowest;
  lane_mask_t joins_lowest;
  lane_mask_t served;
  lane_mask_t highest;
  lane_mask_t remaining;
  logic       last;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_select
    localparam lane_mask_t BELOW = lane_mask_t'((32'd1 << lane) - 1);

    assign lowest[lane]       = pending[lane] && !(|(pending & head.same_bank[lane] & BELOW));
    assign joins_lowest[lane] = |(lowest & head.same_word[lane] & BELOW);
    assign served[lane]       = pending[lane] && (lowest[lane] || joins_lowest[lane]);
  end

  // Highest served lane of each bank, whose data a store writes
  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      highest[lane] = served[lane];
      for (int above = lane + 1; above < NUM_LANES; above++) begin
        if (served[above] && head.same_bank[above][lane]) begin
          highest[lane] = 1'b0;
        end
      end
    end
  end

  assign remaining = pending & ~served;
  assign last      = (remaining == '0);

  // ---------------------------------------------------------------------------
  // Bank fields
  // ---------------------------------------------------------------------------
  // Served lanes of one bank share their row, so the row and data muxes are
  // plain AND-OR trees without priority.
  logic [SMEM_BANKS-1:0]             bank_en;
  logic [SMEM_BANKS-1:0][ ROW_W-1:0] bank_row;
  logic [SMEM_BANKS-1:0][LANE_W-1:0] bank_data;

  always_comb begin
    bank_en   = '0;
    bank_row  = '0;
    bank_data = '0;
    for (int bank = 0; bank < SMEM_BANKS; bank++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (head.bank[lane] == BANK_W'(bank)) begin
          bank_en[bank]   = bank_en[bank] | served[lane];
          bank_row[bank]  = bank_row[bank] | ({ROW_W{served[lane]}} & head.row[lane]);
          bank_data[bank] = bank_data[bank] | ({LANE_W{highest[lane]}} & head.data[lane]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pass state
  // ---------------------------------------------------------------------------
  logic       pass_valid_q;
  bank_pass_t pass_q;

  assign spart.ready = spart.valid && last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started      <= 1'b0;
      pending_q    <= '0;
      pass_valid_q <= 1'b0;
    end else begin
      pass_valid_q <= spart.valid;
      if (spart.valid) begin
        started   <= !last;
        pending_q <= remaining;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (spart.valid) begin
      pass_q.store     <= head.store;
      pass_q.tag       <= head.tag;
      pass_q.last      <= last;
      pass_q.bank_en   <= bank_en;
      pass_q.bank_row  <= bank_row;
      pass_q.bank_data <= bank_data;
      pass_q.lanes     <= served;
      pass_q.lane_bank <= head.bank;
    end
  end

  assign pass.valid           = rst_n && pass_valid_q;
  assign pass.rec            = pass_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  assign events.pass          = spart.valid;
  assign events.conflict_pass = spart.valid && started;
  assign events.sched_busy    = started || pass_valid_q;

endmodule
