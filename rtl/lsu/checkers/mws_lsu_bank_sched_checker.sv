// =============================================================================
// mws_lsu_bank_sched_checker.sv
// Assertions on the shared-memory pass selection
// =============================================================================

module mws_lsu_bank_sched_checker
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mws_lsu_spart_if.sink  spart,
    mws_lsu_pass_if.sched  pass,
    mws_lsu_event_if.sched events,

    // Internal state
    input logic       started,
    input lane_mask_t pending,
    input lane_mask_t served
);

  localparam int unsigned PASS_COUNT_W = $clog2(NUM_LANES + 1);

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

  // ---------------------------------------------------------------------------
  // Reference views
  // ---------------------------------------------------------------------------
  // Built from the bank and row fields alone, not from the lane matrices.
  lane_mask_t                  remaining;
  logic                        row_clash;
  logic                        lowest_missed;
  logic                        word_missed;
  logic       [SMEM_BANKS-1:0] pass_banks;

  lane_mask_t                  first_of_bank;
  lane_mask_t                  word_served;

  assign remaining = pending & ~served;

  always_comb begin
    row_clash     = 1'b0;
    lowest_missed = 1'b0;
    word_missed   = 1'b0;
    for (int i = 0; i < NUM_LANES; i++) begin
      first_of_bank[i] = pending[i];
      word_served[i]   = 1'b0;
      for (int j = 0; j < NUM_LANES; j++) begin
        if (spart.part.bank[j] == spart.part.bank[i]) begin
          if (served[i] && served[j] && spart.part.row[j] != spart.part.row[i]) begin
            row_clash = 1'b1;
          end
          if (j < i && pending[j]) begin
            first_of_bank[i] = 1'b0;
          end
          if (served[j] && spart.part.row[j] == spart.part.row[i]) begin
            word_served[i] = 1'b1;
          end
        end
      end
      if (first_of_bank[i] && !served[i]) begin
        lowest_missed = 1'b1;
      end
      if (pending[i] && word_served[i] && !served[i]) begin
        word_missed = 1'b1;
      end
    end
  end

  always_comb begin
    pass_banks = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (pass.rec.lanes[lane]) begin
        pass_banks[pass.rec.lane_bank[lane]] = 1'b1;
      end
    end
  end

  // Selection of the previous cycle
  logic                                    selected_q;
  lane_mask_t                              served_q;
  lane_mask_t                              remaining_q;
  logic                                    last_q;
  logic                                    store_q;
  logic       [LOAD_TAG_W-1:0]             tag_q;
  logic       [ NUM_LANES-1:0][BANK_W-1:0] lane_bank_q;

  always_ff @(posedge clk) begin
    selected_q  <= spart.valid;
    served_q    <= served;
    remaining_q <= remaining;
    last_q      <= spart.ready;
    store_q     <= spart.part.store;
    tag_q       <= spart.part.tag;
    lane_bank_q <= spart.part.bank;
  end

  // Passes made for the current head so far
  logic [PASS_COUNT_W-1:0] pass_number;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_number <= '0;
    end else if (spart.valid) begin
      pass_number <= spart.ready ? '0 : pass_number + 1'b1;
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !pass.valid)
  else $error("bank sched: pass valid in reset");

  // ===========================================================================
  // Selection
  // ===========================================================================
  a_pending_in_head :
  assert property (spart.valid |-> (pending & ~spart.part.lanes) == '0)
  else $error("bank sched: pending lane outside the head's lanes");

  a_served_subset :
  assert property (spart.valid |-> served != '0 && (served & ~pending) == '0)
  else $error("bank sched: served lanes empty or not pending");

  a_one_row_per_bank :
  assert property (spart.valid |-> !row_clash)
  else $error("bank sched: two served lanes on one bank with different rows");

  a_lowest_served :
  assert property (spart.valid |-> !lowest_missed)
  else $error("bank sched: lowest pending lane of a bank not served");

  a_word_served :
  assert property (spart.valid |-> !word_missed)
  else $error("bank sched: pending lane on a served word left behind");

  // ===========================================================================
  // Progress
  // ===========================================================================
  a_pop_last :
  assert property (spart.ready |-> spart.valid && remaining == '0)
  else $error("bank sched: pop before the last pass");

  a_last_pops :
  assert property (spart.valid && remaining == '0 |-> spart.ready)
  else $error("bank sched: last pass without a pop");

  a_shrink :
  assert property (spart.valid && !spart.ready |=> spart.valid && started && pending == remaining_q)
  else $error("bank sched: pending lanes did not lose the served ones");

  a_started_head :
  assert property (started |-> spart.valid)
  else $error("bank sched: instruction started without a head");

  a_first_pass :
  assert property (spart.valid && spart.ready |=> !started)
  else $error("bank sched: next instruction does not start afresh");

  a_pass_bound :
  assert property (pass_number < PASS_COUNT_W'(NUM_LANES))
  else $error("bank sched: more than %0d passes for one instruction", NUM_LANES);

  // ===========================================================================
  // Lanes served and pass count
  // ===========================================================================
  // Every head lane is served by exactly one pass, and a head takes no more
  // passes than the distinct rows of its busiest bank. Checked on the pass
  // register against the head as it stood at selection.
  function automatic logic [PASS_COUNT_W-1:0] worst_rows(
      lane_mask_t lanes, logic [NUM_LANES-1:0][BANK_W-1:0] bank,
      logic [NUM_LANES-1:0][ROW_W-1:0] row);
    lane_mask_t              first_of_word;
    logic [PASS_COUNT_W-1:0] rows;
    logic [PASS_COUNT_W-1:0] worst;
    for (int i = 0; i < NUM_LANES; i++) begin
      first_of_word[i] = lanes[i];
      for (int j = 0; j < i; j++) begin
        if (lanes[j] && bank[j] == bank[i] && row[j] == row[i]) begin
          first_of_word[i] = 1'b0;
        end
      end
    end
    worst = '0;
    for (int b = 0; b < SMEM_BANKS; b++) begin
      rows = '0;
      for (int i = 0; i < NUM_LANES; i++) begin
        rows = rows + PASS_COUNT_W'(first_of_word[i] && bank[i] == BANK_W'(b));
      end
      if (rows > worst) begin
        worst = rows;
      end
    end
    return worst;
  endfunction

  lane_mask_t              head_lanes_q;
  logic [PASS_COUNT_W-1:0] head_worst_q;
  lane_mask_t              done_lanes;
  logic [PASS_COUNT_W-1:0] done_passes;

  always_ff @(posedge clk) begin
    head_lanes_q <= spart.part.lanes;
    head_worst_q <= worst_rows(spart.part.lanes, spart.part.bank, spart.part.row);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_lanes  <= '0;
      done_passes <= '0;
    end else if (pass.valid) begin
      done_lanes  <= pass.rec.last ? '0 : done_lanes | pass.rec.lanes;
      done_passes <= pass.rec.last ? '0 : done_passes + 1'b1;
    end
  end

  a_lane_once :
  assert property (pass.valid |-> pass.rec.lanes != '0 && (pass.rec.lanes & ~head_lanes_q) == '0
                   && (pass.rec.lanes & done_lanes) == '0)
  else $error("bank sched: pass serves lanes %h, already served %h", pass.rec.lanes, done_lanes);

  a_lane_all :
  assert property (pass.valid && pass.rec.last |-> (done_lanes | pass.rec.lanes) == head_lanes_q)
  else $error("bank sched: last pass leaves lanes %h unserved",
              head_lanes_q & ~(done_lanes | pass.rec.lanes));

  a_pass_rows :
  assert property (pass.valid |-> done_passes < head_worst_q)
  else $error("bank sched: pass %0d for a head whose busiest bank has %0d rows", done_passes + 1,
              head_worst_q);

  // ===========================================================================
  // Pass register
  // ===========================================================================
  a_pass_valid :
  assert property (##1 pass.valid == selected_q)
  else $error("bank sched: pass valid does not follow the head one cycle later");

  // Banks of lanes outside the pass are don't care and may be unknown
  logic [NUM_LANES-1:0][BANK_W-1:0] pass_bank_care;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      pass_bank_care[lane] = {BANK_W{served_q[lane]}};
    end
  end

  a_pass_fields :
  assert property (selected_q |-> pass.rec.lanes == served_q && pass.rec.last == last_q
                   && pass.rec.tag == tag_q && pass.rec.store == store_q
                   && ((pass.rec.lane_bank ^ lane_bank_q) & pass_bank_care) == '0)
  else $error("bank sched: pass fields disagree with the selection");

  a_bank_en :
  assert property (pass.valid |-> pass.rec.bank_en == pass_banks)
  else $error("bank sched: bank enables disagree with the served lanes");

  // ===========================================================================
  // Events
  // ===========================================================================
  a_events :
  assert property (events.pass == spart.valid && events.conflict_pass == (spart.valid && started)
                   && events.sched_busy == (started || pass.valid))
  else $error("bank sched: events disagree with the passes");

endmodule

bind mws_lsu_bank_sched mws_lsu_bank_sched_checker u_bank_sched_checker (.*);
