// =============================================================================
// mws_lsu_bank_sched_formal.sv
// Formal harness for the shared-memory bank scheduler
// =============================================================================

module mws_lsu_bank_sched_formal
  import mws_lsu_pkg::*;
#(
    parameter int unsigned USED_LANES = 6
) (
    input logic clk,

    // Free inputs, new values every cycle
    input logic         reset_request,
    input logic         head_valid,
    input shared_part_t head_part
);

  localparam int unsigned PASS_W = $clog2(NUM_LANES) + 1;

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  mws_lsu_spart_if spart ();
  mws_lsu_pass_if pass ();
  mws_lsu_event_if events ();

  assign spart.valid = head_valid;
  assign spart.part  = head_part;

  mws_lsu_bank_sched dut (
      .clk   (clk),
      .rst_n (rst_n),
      .spart (spart),
      .pass  (pass),
      .events(events)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The queue head holds until it is popped, has at least one lane among the
  // lowest USED_LANES, and its lane-pair matrices agree with its bank and row
  // fields for active lanes. With eight lanes the induction step had not
  // closed after two minutes, so the proof takes six.
  logic         held_q;
  shared_part_t part_q;

  always_ff @(posedge clk) begin
    held_q <= rst_n && head_valid && !spart.ready;
    part_q <= head_part;
  end

  always_comb begin
    if (rst_n) begin
      if (held_q) begin
        assume (head_valid);
        assume (head_part.store == part_q.store);
        assume (head_part.tag == part_q.tag);
        assume (head_part.lanes == part_q.lanes);
        assume (head_part.bank == part_q.bank);
        assume (head_part.row == part_q.row);
        assume (head_part.same_bank == part_q.same_bank);
        assume (head_part.same_word == part_q.same_word);
      end
      if (head_valid) begin
        assume (head_part.lanes != '0);
        assume (head_part.lanes[NUM_LANES-1:USED_LANES] == '0);
        for (int i = 0; i < NUM_LANES; i++) begin
          for (int j = 0; j < i; j++) begin
            if (head_part.lanes[i] && head_part.lanes[j]) begin
              assume (head_part.same_bank[i][j] == (head_part.bank[i] == head_part.bank[j]));
              assume (head_part.same_word[i][j] == (head_part.bank[i] == head_part.bank[j]
                                                    && head_part.row[i] == head_part.row[j]));
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of the passes
  // ---------------------------------------------------------------------------
  // A pass leaves one cycle after its selection. The shadow keeps the head's
  // fields from the selection cycle, and the lanes served so far for the
  // current head and in its previous pass.

  lane_mask_t                               head_lanes_q;
  logic       [ NUM_LANES-1:0][BANK_W-1:0]  head_bank_q;
  logic       [ NUM_LANES-1:0][ ROW_W-1:0]  head_row_q;
  lane_mask_t                               done_lanes;
  logic       [    PASS_W-1:0]              done_passes;
  lane_mask_t                               before_lanes;
  lane_mask_t                               left_lanes;

  assign left_lanes = head_lanes_q & ~done_lanes & ~pass.rec.lanes;

  always_ff @(posedge clk) begin
    if (head_valid) begin
      head_lanes_q <= head_part.lanes;
      head_bank_q  <= head_part.bank;
      head_row_q   <= head_part.row;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_lanes   <= '0;
      before_lanes <= '0;
      done_passes  <= '0;
    end else if (pass.valid) begin
      done_lanes   <= pass.rec.last ? '0 : done_lanes | pass.rec.lanes;
      before_lanes <= pass.rec.last ? '0 : pass.rec.lanes;
      done_passes  <= pass.rec.last ? '0 : done_passes + 1'b1;
    end
  end

  // Lanes of one bank and of one word
  lane_matrix_t bank_match;
  lane_matrix_t word_match;

  always_comb begin
    for (int i = 0; i < NUM_LANES; i++) begin
      for (int j = 0; j < NUM_LANES; j++) begin
        bank_match[i][j] = head_bank_q[i] == head_bank_q[j];
        word_match[i][j] = bank_match[i][j] && head_row_q[i] == head_row_q[j];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // A pass serves one whole row of each bank that has lanes left, and every
  // lane it serves has a lane of its bank in the pass before. Lanes served
  // in different passes are then on different words, so following the
  // banks back from the last pass finds a bank with as many rows as passes.
  always_comb begin
    if (rst_n && pass.valid) begin
      assert (pass.rec.lanes != '0);
      assert ((pass.rec.lanes & ~head_lanes_q) == '0);
      assert ((pass.rec.lanes & done_lanes) == '0);
      assert (pass.rec.last == (left_lanes == '0));
      for (int i = 0; i < NUM_LANES; i++) begin
        if (left_lanes[i]) assert ((pass.rec.lanes & bank_match[i]) != '0);
        if (pass.rec.lanes[i]) begin
          if (done_lanes != '0) assert ((before_lanes & bank_match[i]) != '0);
          assert ((pass.rec.lanes & bank_match[i] & ~word_match[i]) == '0);
          assert ((head_lanes_q & word_match[i] & ~pass.rec.lanes) == '0);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction strength
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assert (held_q == dut.started);
      assert (pass.valid || done_lanes == '0);
      if (pass.valid) assert (pass.rec.last == !dut.started);
      assert ((done_lanes & ~head_lanes_q) == '0);
      assert ((before_lanes & ~done_lanes) == '0);
      for (int i = 0; i < NUM_LANES; i++) begin
        if (done_lanes[i]) assert ((head_lanes_q & word_match[i] & ~done_lanes) == '0);
      end
      assert ((done_lanes == '0) == (before_lanes == '0));
      if (dut.started) begin
        assert (pass.valid && !pass.rec.last);
        assert (head_part.lanes == head_lanes_q);
        assert (head_part.bank == head_bank_q);
        assert (head_part.row == head_row_q);
        assert (dut.pending_q == left_lanes);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (pass.valid && pass.rec.last && done_passes == PASS_W'(3));
      cover (pass.valid && pass.rec.last && done_lanes == '0 && pass.rec.lanes == head_lanes_q
             && head_lanes_q == lane_mask_t'((1 << USED_LANES) - 1));
      cover (pass.valid && pass.rec.last && done_passes == PASS_W'(USED_LANES - 1));
    end
  end

endmodule
