// =============================================================================
// mws_lsu_coalescer_checker.sv
// Assertions on line selection and the line register
// =============================================================================

module mws_lsu_coalescer_checker
  import mws_lsu_pkg::*;
  import mws_lsu_checker_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Global queue head
    input logic         gpart_valid,
    input logic         gpart_ready,
    input global_part_t head,

    // Line register
    input logic      line_valid,
    input logic      line_ready,
    input line_rec_t line_rec,
    input logic      busy,

    // Internal state
    input logic       started_q,
    input lane_mask_t pending_q,
    input lane_mask_t pending,
    input lane_mask_t served,
    input logic       load
);

  // Reset as seen at the last edge. disable iff reads rst_n unsampled, so a
  // reset that ends at a clock edge would otherwise enable the properties on
  // values sampled in the last reset cycle.
  logic rst_n_q;

  always_ff @(posedge clk) begin
    rst_n_q <= rst_n;
  end

  default clocking cb @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Reference line
  // ---------------------------------------------------------------------------
  // The reference compares whole lines instead of reading the same-line
  // matrix, so a wrong matrix from the request stage is caught here too.
  logic       [    LINE_W-1:0] ref_line;
  lane_mask_t                  ref_served;
  lane_mask_t                  ref_remaining;
  logic       [LINE_WORDS-1:0] ref_strobe;
  lane_data_t                  ref_data;
  logic       [LINE_WORDS-1:0] rec_strobe;

  always_comb begin
    ref_line = '0;
    for (int i = NUM_LANES - 1; i >= 0; i--) begin
      if (pending[i]) begin
        ref_line = head.line[i];
      end
    end
    for (int i = 0; i < NUM_LANES; i++) begin
      ref_served[i] = pending[i] && (head.line[i] == ref_line);
    end
    ref_remaining = pending & ~ref_served;
  end

  // Ascending lane order, so the highest lane naming a word wins
  always_comb begin
    ref_strobe = '0;
    ref_data   = '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      if (ref_served[i]) begin
        ref_strobe[head.word[i]] = 1'b1;
        ref_data[head.word[i]]   = head.data[i];
      end
    end
  end

  always_comb begin
    rec_strobe = '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      if (line_rec.lanes[i]) begin
        rec_strobe[line_rec.offset[i]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Queue head
  // ===========================================================================
  a_head_lanes :
  assert property (disable iff (!rst_n || !rst_n_q) gpart_valid && !started_q |-> head.lanes != '0)
  else $error("coalescer: global part at the head has no lane");

  a_head_kept :
  assert property (disable iff (!rst_n || !rst_n_q) started_q |-> gpart_valid)
  else $error("coalescer: head left before its last line");

  a_head_stable :
  assert property (disable iff (!rst_n || !rst_n_q) gpart_valid && !gpart_ready |=> gpart_valid && $stable(
      head
  ))
  else $error("coalescer: head changed without a pop");

  a_pop_last :
  assert property (disable iff (!rst_n || !rst_n_q) gpart_ready |-> gpart_valid && load && ref_remaining == '0)
  else $error("coalescer: head popped with lanes still pending");

  a_last_pops :
  assert property (disable iff (!rst_n || !rst_n_q) load && ref_remaining == '0 |-> gpart_ready)
  else $error("coalescer: last line loaded without a pop");

  // ===========================================================================
  // Line selection
  // ===========================================================================
  a_served_subset :
  assert property (disable iff (!rst_n || !rst_n_q) gpart_valid |-> served != '0 && (served & ~pending) == '0)
  else $error("coalescer: served lanes %h not a non-empty subset of pending %h", served, pending);

  a_served_line :
  assert property (disable iff (!rst_n || !rst_n_q) gpart_valid |-> served == ref_served)
  else
    $error(
        "coalescer: served lanes %h, expected the pending lanes of line %h: %h",
        served,
        ref_line,
        ref_served
    );

  // ===========================================================================
  // Pending lanes
  // ===========================================================================
  a_pending_subset :
  assert property (disable iff (!rst_n || !rst_n_q) started_q |-> pending_q != '0 && (pending_q & ~head.lanes) == '0)
  else $error("coalescer: pending lanes %h outside the head lanes %h", pending_q, head.lanes);

  a_pending_shrinks :
  assert property (disable iff (!rst_n || !rst_n_q) load && ref_remaining != '0 |=> started_q &&
      pending_q == $past(
      ref_remaining
  ))
  else $error("coalescer: pending lanes did not lose the served lanes");

  a_pending_held :
  assert property (disable iff (!rst_n || !rst_n_q) started_q && !load |=> started_q && $stable(pending_q))
  else $error("coalescer: pending lanes changed without a line");

  a_head_done :
  assert property (disable iff (!rst_n || !rst_n_q) gpart_ready |=> !started_q)
  else $error("coalescer: still started after the pop");

  // ===========================================================================
  // Line register
  // ===========================================================================
  a_load_when_free :
  assert property (disable iff (!rst_n || !rst_n_q) load == (gpart_valid && (!line_valid || line_ready)))
  else
    $error(
        "coalescer: line register load %0b with head %0b, valid %0b, ready %0b",
        load,
        gpart_valid,
        line_valid,
        line_ready
    );

  a_line_held :
  assert property (disable iff (!rst_n || !rst_n_q) line_valid && !line_ready |=> line_valid && $stable(
      line_rec
  ))
  else $error("coalescer: line register changed while not taken");

  a_line_empties :
  assert property (disable iff (!rst_n || !rst_n_q) !gpart_valid && (!line_valid || line_ready) |=> !line_valid)
  else $error("coalescer: line register valid with nothing loaded");

  a_line_fields :
  assert property (disable iff (!rst_n || !rst_n_q) load |=> line_valid && line_rec.store == $past(
      head.store
  ) && line_rec.tag == $past(
      head.tag
  ) && line_rec.warp == $past(
      head.warp
  ) && line_rec.pc == $past(
      head.pc
  ) && same_offsets(
      line_rec.offset, $past(head.word), $past(ref_served)
  ))
  else $error("coalescer: line record fields differ from the head");

  a_line_lanes :
  assert property (disable iff (!rst_n || !rst_n_q) load |=> line_rec.line == $past(
      ref_line
  ) && line_rec.lanes == $past(
      ref_served
  ) && line_rec.last == $past(
      ref_remaining == '0
  ))
  else
    $error(
        "coalescer: line %h lanes %h last %0b, expected line %h lanes %h",
        line_rec.line,
        line_rec.lanes,
        line_rec.last,
        $past(
            ref_line
        ),
        $past(
            ref_served
        )
    );

  a_line_strobe :
  assert property (disable iff (!rst_n || !rst_n_q) line_valid |-> line_rec.lanes != '0 && line_rec.strobe == rec_strobe)
  else $error("coalescer: strobe %h, the lanes name words %h", line_rec.strobe, rec_strobe);

  for (genvar w = 0; w < LINE_WORDS; w++) begin : g_word
    a_line_data :
    assert property (disable iff (!rst_n || !rst_n_q) load && head.store && ref_strobe[w] |=> line_rec.data[w] == $past(
        ref_data[w]
    ))
    else
      $error(
          "coalescer: word %0d data %h, expected the highest lane's %h",
          w,
          line_rec.data[w],
          $past(
              ref_data[w]
          )
      );
  end

  // ===========================================================================
  // Events
  // ===========================================================================
  a_busy :
  assert property (disable iff (!rst_n || !rst_n_q) busy == (started_q || line_valid))
  else $error("coalescer: busy flag %0b disagrees with the state", busy);

endmodule

bind mws_lsu_coalescer mws_lsu_coalescer_checker u_coalescer_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .gpart_valid(gpart.valid),
    .gpart_ready(gpart.ready),
    .head       (gpart.part),
    .line_valid (line.valid),
    .line_ready (line.ready),
    .line_rec   (line.rec),
    .busy       (events.coalescer_busy),
    .started_q  (started_q),
    .pending_q  (pending_q),
    .pending    (pending),
    .served     (served),
    .load       (load)
);
