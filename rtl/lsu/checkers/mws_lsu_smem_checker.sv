// =============================================================================
// mws_lsu_smem_checker.sv
// Assertions on shared-memory passes and fills
// =============================================================================

module mws_lsu_smem_checker
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mws_lsu_pass_if.memory  pass,
    mws_lsu_sfill_if.memory sfill,
    mws_lsu_event_if.smem   events,

    // Internal state
    input logic [SMEM_BANKS-1:0] bank_access,
    input logic                  read_valid_q
);

  default clocking cb @(posedge clk);
  endclocking

  // Reset as seen at the last edge. disable iff reads rst_n unsampled, so a
  // reset that ends at a clock edge would otherwise enable the properties on
  // values sampled in the last reset cycle.
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  default disable iff (!rst_n || !rst_n_q);

  logic load_pass;
  logic store_pass;

  assign load_pass  = pass.valid && !pass.rec.store;
  assign store_pass = pass.valid && pass.rec.store;

  // ===========================================================================
  // Passes
  // ===========================================================================
  lane_mask_t                            lane_bank_en;
  logic       [NUM_LANES-1:0][ROW_W-1:0] lane_row;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      lane_bank_en[lane] = pass.rec.bank_en[pass.rec.lane_bank[lane]];
      lane_row[lane]     = pass.rec.bank_row[pass.rec.lane_bank[lane]];
    end
  end

  a_pass_known :
  assert property (!$isunknown(pass.valid))
  else $error("smem: pass valid unknown");

  a_pass_control :
  assert property (pass.valid |-> !$isunknown(
      {pass.rec.store, pass.rec.bank_en, pass.rec.lanes}
  ))
  else $error("smem: pass with unknown control");

  // Every lane of a pass reads a bank that the pass accesses.
  a_lane_bank :
  assert property (pass.valid |-> (pass.rec.lanes & ~lane_bank_en) == '0)
  else $error("smem: lane names a bank outside the pass");

  for (genvar b = 0; b < SMEM_BANKS; b++) begin : g_bank
    a_bank_access :
    assert property (bank_access[b] == (pass.valid && pass.rec.bank_en[b]))
    else $error("smem: bank %0d access does not follow the pass", b);

    a_row_known :
    assert property (bank_access[b] |-> !$isunknown(pass.rec.bank_row[b]))
    else $error("smem: bank %0d accessed at an unknown row", b);
  end

  // ===========================================================================
  // Fills
  // ===========================================================================
  typedef struct packed {
    logic [LOAD_TAG_W-1:0] tag;
    lane_mask_t            lanes;
    logic                  last;
  } fill_info_t;

  fill_info_t pass_info;
  fill_info_t fill_info;

  assign pass_info = '{tag: pass.rec.tag, lanes: pass.rec.lanes, last: pass.rec.last};
  assign fill_info = '{tag: sfill.tag, lanes: sfill.lanes, last: sfill.last};

  a_fill_load :
  assert property (load_pass |-> ##2 sfill.valid && fill_info == $past(pass_info, 2))
  else $error("smem: load pass without its fill two cycles later");

  a_fill_store :
  assert property (store_pass |-> ##2 !sfill.valid)
  else $error("smem: fill for a store pass");

  a_fill_source :
  assert property (sfill.valid |-> $past(rst_n && load_pass, 2))
  else $error("smem: fill without a load pass two cycles before");

  a_busy :
  assert property (events.smem_busy == (read_valid_q || sfill.valid))
  else $error("smem: busy flag does not follow the passes in flight");

  // ===========================================================================
  // Data
  // ===========================================================================
  // Reference copy of the memory. A word counts as known once a store has
  // written it after the last reset.
  logic [    LANE_W-1:0]                ref_mem   [SMEM_BANKS][SMEM_ROWS];
  logic [SMEM_BANKS-1:0][SMEM_ROWS-1:0] ref_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_known <= '0;
    end else if (store_pass) begin
      for (int unsigned bank = 0; bank < SMEM_BANKS; bank++) begin
        if (pass.rec.bank_en[bank]) begin
          ref_known[bank][pass.rec.bank_row[bank]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && store_pass) begin
      for (int unsigned bank = 0; bank < SMEM_BANKS; bank++) begin
        if (pass.rec.bank_en[bank]) begin
          ref_mem[bank][pass.rec.bank_row[bank]] <= pass.rec.bank_data[bank];
        end
      end
    end
  end

  // Expected words of a load pass, two cycles deep
  lane_data_t expect_data;
  lane_mask_t expect_known;
  lane_data_t expect_data_q;
  lane_mask_t expect_known_q;
  lane_data_t expect_data_q2;
  lane_mask_t expect_known_q2;
  lane_mask_t fill_wrong;

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      expect_data[lane] = ref_mem[pass.rec.lane_bank[lane]][lane_row[lane]];
      expect_known[lane] = pass.rec.lanes[lane]
                           && ref_known[pass.rec.lane_bank[lane]][lane_row[lane]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_known_q  <= '0;
      expect_known_q2 <= '0;
    end else begin
      expect_known_q  <= load_pass ? expect_known : '0;
      expect_known_q2 <= expect_known_q;
    end
    expect_data_q  <= expect_data;
    expect_data_q2 <= expect_data_q;
  end

  always_comb begin
    for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
      fill_wrong[lane] = expect_known_q2[lane] && (sfill.data[lane] !== expect_data_q2[lane]);
    end
  end

  a_fill_data :
  assert property (sfill.valid |-> fill_wrong == '0)
  else $error("smem: fill lanes %h differ from the words last stored", $sampled(fill_wrong));

endmodule

bind mws_lsu_smem mws_lsu_smem_checker u_smem_checker (.*);
