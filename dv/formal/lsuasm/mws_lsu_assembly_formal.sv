// =============================================================================
// mws_lsu_assembly_formal.sv
// Formal harness for the load assembly
// =============================================================================

module mws_lsu_assembly_formal
  import mws_lsu_pkg::*;
#(
    parameter int unsigned USED_TAGS = 4
) (
    input logic clk,

    // Free inputs, new values every cycle
    input logic                  reset_request,
    input logic                  open_valid,
    input logic [LOAD_TAG_W-1:0] open_tag,
    input logic                  open_has_shared,
    input logic                  open_has_global,
    input logic                  shared_valid,
    input logic [LOAD_TAG_W-1:0] shared_tag,
    input logic                  shared_last,
    input logic                  issue_valid,
    input logic [LOAD_TAG_W-1:0] issue_tag,
    input logic                  issue_last,
    input logic                  fill_valid,
    input logic [LOAD_TAG_W-1:0] fill_tag,
    input logic                  rsp_ready,
    input logic [LOAD_TAG_W-1:0] watch_tag
);

  localparam int unsigned QUEUE_PTR_W   = $clog2(COMPLETION_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;

  typedef enum logic [1:0] {
    LOAD_FREE,
    LOAD_OPEN,
    LOAD_DONE
  } load_state_e;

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
  // Lane data and error flags take no part in completion, so they are tied.
  mws_lsu_open_if open ();
  mws_lsu_sfill_if sfill ();
  mws_lsu_gfill_if gfill ();
  mws_lsu_event_if events ();

  logic                  lsu_rsp_valid;
  logic [LOAD_TAG_W-1:0] lsu_rsp_tag;
  logic [     VEC_W-1:0] lsu_rsp_data;
  logic                  lsu_rsp_error;

  assign open.valid        = open_valid;
  assign open.tag          = open_tag;
  assign open.has_shared   = open_has_shared;
  assign open.has_global   = open_has_global;
  assign sfill.valid       = shared_valid;
  assign sfill.tag         = shared_tag;
  assign sfill.lanes       = '0;
  assign sfill.data        = '0;
  assign sfill.last        = shared_last;
  assign gfill.issue_valid = issue_valid;
  assign gfill.issue_tag   = issue_tag;
  assign gfill.issue_last  = issue_last;
  assign gfill.fill_valid  = fill_valid;
  assign gfill.fill_tag    = fill_tag;
  assign gfill.fill_lanes  = '0;
  assign gfill.fill_offset = '0;
  assign gfill.fill_data   = '0;
  assign gfill.fill_error  = 1'b0;

  mws_lsu_assembly dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .open         (open),
      .sfill        (sfill),
      .gfill        (gfill),
      .events       (events),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_ready(rsp_ready),
      .lsu_rsp_tag  (lsu_rsp_tag),
      .lsu_rsp_data (lsu_rsp_data),
      .lsu_rsp_error(lsu_rsp_error)
  );

  // ---------------------------------------------------------------------------
  // Shadow of the loads
  // ---------------------------------------------------------------------------
  // Each load keeps its outstanding lines, the lines issued so far, whether
  // its last line has been issued and whether its shared part has ended. A
  // done load keeps the completion queue slot it was given, the slots being
  // handed out in the order zero-mask open, shared part, R. The response
  // properties are stated for one watched tag (any tag, fixed per proof).
  load_state_e [   LOAD_TAGS-1:0]                   state;
  logic        [   LOAD_TAGS-1:0][LINE_COUNT_W-1:0] lines;
  logic        [   LOAD_TAGS-1:0][LINE_COUNT_W-1:0] issued;
  logic        [   LOAD_TAGS-1:0]                   last_issued;
  logic        [   LOAD_TAGS-1:0]                   shared_done;
  logic        [   LOAD_TAGS-1:0][ QUEUE_PTR_W-1:0] slot;
  logic        [  LOAD_TAG_W-1:0]                   watch_q;
  logic        [ QUEUE_PTR_W-1:0]                   tail;
  logic        [QUEUE_COUNT_W-1:0]                  count;

  logic                                             pop;
  logic        [   LOAD_TAGS-1:0]                   finish;
  logic        [   LOAD_TAGS-1:0][ QUEUE_PTR_W-1:0] finish_slot;
  logic        [ QUEUE_PTR_W-1:0]                   place;
  logic        [               1:0]                 pushes;

  assign pop = lsu_rsp_valid && rsp_ready;

  always_comb begin
    logic [LINE_COUNT_W-1:0] lines_next;
    logic                    last_next;
    logic                    shared_next;

    finish      = '0;
    finish_slot = '0;
    place       = tail;
    pushes      = '0;
    if (open_valid && !open_has_shared && !open_has_global) begin
      finish[open_tag] = 1'b1;
      finish_slot[open_tag] = place;
      place  = place + 1'b1;
      pushes = pushes + 1'b1;
    end
    for (int t = 0; t < LOAD_TAGS; t++) begin
      lines_next  = lines[t] + LINE_COUNT_W'(issue_valid && issue_tag == LOAD_TAG_W'(t))
                    - LINE_COUNT_W'(fill_valid && fill_tag == LOAD_TAG_W'(t));
      last_next   = last_issued[t] || (issue_valid && issue_tag == LOAD_TAG_W'(t) && issue_last);
      shared_next = shared_done[t] || (shared_valid && shared_tag == LOAD_TAG_W'(t) && shared_last);
      if (state[t] == LOAD_OPEN && lines_next == '0 && last_next && shared_next) begin
        finish[t] = 1'b1;
      end
    end
    if (shared_valid && finish[shared_tag]) begin
      finish_slot[shared_tag] = place;
      place  = place + 1'b1;
      pushes = pushes + 1'b1;
    end
    if (fill_valid && finish[fill_tag] && !(shared_valid && shared_tag == fill_tag)) begin
      finish_slot[fill_tag] = place;
      place  = place + 1'b1;
      pushes = pushes + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= {LOAD_TAGS{LOAD_FREE}};
      tail  <= '0;
      count <= '0;
    end else begin
      tail  <= place;

      count <= count + QUEUE_COUNT_W'(pushes) - QUEUE_COUNT_W'(pop);
      for (int t = 0; t < LOAD_TAGS; t++) begin
        if (finish[t]) begin
          state[t] <= LOAD_DONE;
          slot[t]  <= finish_slot[t];
        end else if (open_valid && open_tag == LOAD_TAG_W'(t)) begin
          state[t] <= LOAD_OPEN;
        end else if (pop && lsu_rsp_tag == LOAD_TAG_W'(t)) begin
          state[t] <= LOAD_FREE;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int t = 0; t < LOAD_TAGS; t++) begin
      if (open_valid && open_tag == LOAD_TAG_W'(t)) begin
        lines[t]       <= '0;
        issued[t]      <= '0;
        last_issued[t] <= !open_has_global;
        shared_done[t] <= !open_has_shared;
      end else begin
        if (issue_valid && issue_tag == LOAD_TAG_W'(t)) begin
          issued[t] <= issued[t] + 1'b1;
          if (issue_last) last_issued[t] <= 1'b1;
        end
        if (shared_valid && shared_tag == LOAD_TAG_W'(t) && shared_last) shared_done[t] <= 1'b1;
        lines[t] <= lines[t] + LINE_COUNT_W'(issue_valid && issue_tag == LOAD_TAG_W'(t))
                    - LINE_COUNT_W'(fill_valid && fill_tag == LOAD_TAG_W'(t));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The core opens a load only on a free tag, one of the lowest USED_TAGS.
  // Lines are issued, at most 16,
  // and shared passes run only for an open load whose part is pending. An R
  // comes at the earliest in the cycle after its line's issue.
  always_ff @(posedge clk) watch_q <= watch_tag;

  always_comb begin
    if (started) assume (watch_tag == watch_q);
    if (rst_n) begin
      if (open_valid) assume (state[open_tag] == LOAD_FREE && open_tag < LOAD_TAG_W'(USED_TAGS));
      if (issue_valid) begin
        assume (state[issue_tag] == LOAD_OPEN && !last_issued[issue_tag]);
        assume (issued[issue_tag] < LINE_COUNT_W'(LINE_WORDS));
      end
      if (shared_valid) assume (state[shared_tag] == LOAD_OPEN && !shared_done[shared_tag]);
      if (fill_valid) assume (state[fill_tag] == LOAD_OPEN && lines[fill_tag] != '0);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Only a done load is answered, and then its tag is free, so at most once
      assert (lsu_rsp_valid == (count != '0));
      if (lsu_rsp_valid && lsu_rsp_tag == watch_tag) begin
        assert (state[watch_tag] == LOAD_DONE);
        assert (lines[watch_tag] == '0 && last_issued[watch_tag] && shared_done[watch_tag]);
      end

      // A done load holds exactly one slot of the queue between head and tail,
      // so it is answered within as many responses
      assert (count <= QUEUE_COUNT_W'(COMPLETION_DEPTH));
      assert (dut.queue_count_q == count);
      assert (dut.queue_tail_q == tail);
      assert (dut.queue_head_q == QUEUE_PTR_W'(tail - count));
      for (int t = 0; t < LOAD_TAGS; t++) begin
        if (state[t] == LOAD_DONE) begin
          assert (dut.queue_q[slot[t]] == LOAD_TAG_W'(t));
          assert (QUEUE_COUNT_W'(QUEUE_PTR_W'(slot[t] - dut.queue_head_q)) < count);
        end
      end
      for (int k = 0; k < COMPLETION_DEPTH; k++) begin
        if (QUEUE_COUNT_W'(QUEUE_PTR_W'(k - dut.queue_head_q)) < count) begin
          assert (state[dut.queue_q[k]] == LOAD_DONE);
          assert (slot[dut.queue_q[k]] == QUEUE_PTR_W'(k));
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // Invariants
      for (int t = 0; t < LOAD_TAGS; t++) begin
        assert (state[t] inside {LOAD_FREE, LOAD_OPEN, LOAD_DONE});
        if (t >= USED_TAGS) assert (state[t] == LOAD_FREE);
        assert (dut.open_q[t] == (state[t] != LOAD_FREE));
        if (state[t] != LOAD_FREE) begin
          assert (dut.pushed_q[t] == (state[t] == LOAD_DONE));
          assert (dut.count_q[t] == lines[t]);
          assert (dut.last_issued_q[t] == last_issued[t]);
          assert (dut.shared_done_q[t] == shared_done[t]);
          assert (lines[t] <= issued[t]);
          assert (issued[t] <= LINE_COUNT_W'(LINE_WORDS));
        end
        if (state[t] == LOAD_OPEN) begin
          assert (!(lines[t] == '0 && last_issued[t] && shared_done[t]));
        end
        if (state[t] == LOAD_DONE) begin
          assert (lines[t] == '0 && last_issued[t] && shared_done[t]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (pushes == 2'd3);
      cover (shared_valid && fill_valid && shared_tag == fill_tag && finish[fill_tag]);
      cover (count == QUEUE_COUNT_W'(3) && pop && finish != '0);
    end
  end

endmodule
