// =============================================================================
// mws_lsu_coalescer.sv
// Global lanes merged into one line per cycle
// =============================================================================

module mws_lsu_coalescer
  import mws_lsu_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
          mws_lsu_gpart_if.sink      gpart,
          mws_lsu_line_if.source     line,
          mws_lsu_event_if.coalescer events
);

  typedef logic [LINE_WORDS-1:0][NUM_LANES-1:0] word_lane_t;

  // ---------------------------------------------------------------------------
  // Pending lanes of the head
  // ---------------------------------------------------------------------------
  logic       started_q;
  lane_mask_t pending_q;
  lane_mask_t pending;

  assign pending = started_q ? pending_q : gpart.part.lanes;

  // ---------------------------------------------------------------------------
  // Line selection
  // ---------------------------------------------------------------------------
  // The same-line matrix comes from the request stage, so no line compare
  // is made here.
  lane_mask_t              lowest;
  lane_mask_t              served;
  lane_mask_t              remaining;
  logic                    last;
  logic       [LINE_W-1:0] line_sel;

  always_comb begin
    logic lower;
    lower = 1'b0;
    for (int i = 0; i < NUM_LANES; i++) begin
      lowest[i] = pending[i] && !lower;
      lower     = lower || pending[i];
    end
  end

  always_comb begin
    for (int i = 0; i < NUM_LANES; i++) begin
      logic match;
      match = lowest[i];
      for (int j = 0; j < i; j++) begin
        match = match || (lowest[j] && gpart.part.same_line[i][j]);
      end
      served[i] = pending[i] && match;
    end
  end

  assign remaining = pending & ~served;
  assign last      = (remaining == '0);

  always_comb begin
    line_sel = '0;
    for (int i = 0; i < NUM_LANES; i++) begin
      line_sel = line_sel | ({LINE_W{lowest[i]}} & gpart.part.line[i]);
    end
  end

  // ---------------------------------------------------------------------------
  // Word strobe and store data merge
  // ---------------------------------------------------------------------------
  // names[w][i]: served lane i names word w. pick[w][i]: lane i is the highest
  // such lane, whose data the word takes.
  word_lane_t                  names;
  word_lane_t                  pick;
  logic       [LINE_WORDS-1:0] strobe;
  lane_data_t                  merged;

  always_comb begin
    for (int w = 0; w < LINE_WORDS; w++) begin
      for (int i = 0; i < NUM_LANES; i++) begin
        names[w][i] = served[i] && (gpart.part.word[i] == WORD_IDX_W'(w));
      end
      strobe[w] = |names[w];
    end
  end

  always_comb begin
    for (int w = 0; w < LINE_WORDS; w++) begin
      logic higher;
      higher = 1'b0;
      for (int i = NUM_LANES - 1; i >= 0; i--) begin
        pick[w][i] = names[w][i] && !higher;
        higher     = higher || names[w][i];
      end
    end
  end

  always_comb begin
    for (int w = 0; w < LINE_WORDS; w++) begin
      merged[w] = '0;
      for (int i = 0; i < NUM_LANES; i++) begin
        merged[w] = merged[w] | ({LANE_W{pick[w][i]}} & gpart.part.data[i]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line register
  // ---------------------------------------------------------------------------
  logic      line_valid_q;
  line_rec_t line_rec_q;
  logic      advance;
  logic      load;

  assign advance = !line_valid_q || line.ready;
  assign load    = gpart.valid && advance;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid_q <= 1'b0;
    end else if (advance) begin
      line_valid_q <= gpart.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      line_rec_q <= '{
          store: gpart.part.store,
          tag: gpart.part.tag,
          warp: gpart.part.warp,
          pc: gpart.part.pc,
          last: last,
          line: line_sel,
          lanes: served,
          offset: gpart.part.word,
          strobe: strobe,
          data: merged
      };
    end
  end

  assign line.valid = line_valid_q;
  assign line.rec   = line_rec_q;

  // ---------------------------------------------------------------------------
  // Head progress
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
      pending_q <= '0;
    end else if (load) begin
      started_q <= !last;
      pending_q <= remaining;
    end
  end

  assign gpart.ready           = load && last;

  assign events.coalescer_busy = started_q || line_valid_q;

endmodule
