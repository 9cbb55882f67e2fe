// =============================================================================
// mws_lsu_assembly.sv
// Load assembly per tag and completion queue
// =============================================================================

module mws_lsu_assembly
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mws_lsu_open_if.assembly  open,
    mws_lsu_sfill_if.assembly sfill,
    mws_lsu_gfill_if.assembly gfill,
    mws_lsu_event_if.assembly events,

    // Core response
    output logic                  lsu_rsp_valid,
    input  logic                  lsu_rsp_ready,
    output logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    output logic [     VEC_W-1:0] lsu_rsp_data,
    output logic                  lsu_rsp_error
);

  localparam int unsigned QUEUE_PTR_W = $clog2(COMPLETION_DEPTH);
  localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1;
  localparam int unsigned PUSH_COUNT_W = 2;

  // ---------------------------------------------------------------------------
  // Tag state
  // ---------------------------------------------------------------------------
  logic       [       LOAD_TAGS-1:0]                   open_q;
  logic       [       LOAD_TAGS-1:0]                   pushed_q;
  logic       [       LOAD_TAGS-1:0]                   last_issued_q;
  logic       [       LOAD_TAGS-1:0]                   shared_done_q;
  logic       [       LOAD_TAGS-1:0]                   error_q;
  logic       [       LOAD_TAGS-1:0][LINE_COUNT_W-1:0] count_q;
  lane_data_t [       LOAD_TAGS-1:0]                   lanes_q;

  // ---------------------------------------------------------------------------
  // Completion queue state
  // ---------------------------------------------------------------------------
  logic       [COMPLETION_DEPTH-1:0][  LOAD_TAG_W-1:0] queue_q;
  logic       [     QUEUE_PTR_W-1:0]                   queue_head_q;
  logic       [     QUEUE_PTR_W-1:0]                   queue_tail_q;
  logic       [   QUEUE_COUNT_W-1:0]                   queue_count_q;

  // ===========================================================================
  // Tag hits
  // ===========================================================================
  logic                                                pop;
  logic       [      LOAD_TAG_W-1:0]                   head_tag;

  logic       [       LOAD_TAGS-1:0]                   open_hit;
  logic       [       LOAD_TAGS-1:0]                   issue_hit;
  logic       [       LOAD_TAGS-1:0]                   fill_hit;
  logic       [       LOAD_TAGS-1:0]                   shared_hit;
  logic       [       LOAD_TAGS-1:0]                   pop_hit;

  always_comb begin
    for (int tag = 0; tag < LOAD_TAGS; tag++) begin
      open_hit[tag]   = open.valid && (open.tag == LOAD_TAG_W'(tag));
      issue_hit[tag]  = gfill.issue_valid && (gfill.issue_tag == LOAD_TAG_W'(tag));
      fill_hit[tag]   = gfill.fill_valid && (gfill.fill_tag == LOAD_TAG_W'(tag));
      shared_hit[tag] = sfill.valid && (sfill.tag == LOAD_TAG_W'(tag));
      pop_hit[tag]    = pop && (head_tag == LOAD_TAG_W'(tag));
    end
  end

  // ===========================================================================
  // Lane writes
  // ===========================================================================
  // The R scatter is formed once and shared by all tags. A shared pass and an
  // R may write one tag in the same cycle, on different lanes.
  lane_data_t fill_words;

  always_comb begin
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      fill_words[lane] = gfill.fill_data[LANE_W*gfill.fill_offset[lane]+:LANE_W];
    end
  end

  for (genvar tag = 0; tag < LOAD_TAGS; tag++) begin : g_tag_lanes
    for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
      logic fill_write;
      logic shared_write;

      assign fill_write   = fill_hit[tag] && gfill.fill_lanes[lane];
      assign shared_write = shared_hit[tag] && sfill.lanes[lane];

      always_ff @(posedge clk) begin
        if (fill_write) begin
          lanes_q[tag][lane] <= fill_words[lane];
        end else if (shared_write) begin
          lanes_q[tag][lane] <= sfill.data[lane];
        end
      end
    end
  end

  // ===========================================================================
  // Count, flags and completion check
  // ===========================================================================
  // Each tag is checked once per cycle on its combined next state, so a mixed
  // load whose shared part and last R end together completes once. Open
  // arrives late from the request stage's address add, so the check is split
  // into a held part and an open part. An open of a tag that is still open is
  // ignored, which keeps a faulty reuse from placing one tag twice in the queue.
  logic                 open_done;
  logic [LOAD_TAGS-1:0] open_take;
  logic [LOAD_TAGS-1:0] held_done;
  logic [LOAD_TAGS-1:0] complete;

  assign open_done = !open.has_shared && !open.has_global;
  assign open_take = open_hit & ~open_q;

  for (genvar tag = 0; tag < LOAD_TAGS; tag++) begin : g_tag_state
    logic [LINE_COUNT_W-1:0] count_step;
    logic                    last_step;
    logic                    shared_step;
    logic                    error_step;

    assign count_step = count_q[tag] + LINE_COUNT_W'(issue_hit[tag]) - LINE_COUNT_W'(fill_hit[tag]);
    assign last_step = last_issued_q[tag] || (issue_hit[tag] && gfill.issue_last);
    assign shared_step = shared_done_q[tag] || (shared_hit[tag] && sfill.last);
    assign error_step = error_q[tag] || (fill_hit[tag] && gfill.fill_error);

    assign held_done[tag] = open_q[tag] && !pushed_q[tag] && (count_step == '0) && last_step
                            && shared_step;
    assign complete[tag] = open_take[tag] ? open_done : held_done[tag];

    // The popped tag has been pushed, so it never completes in its closing cycle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        open_q[tag]        <= 1'b0;
        pushed_q[tag]      <= 1'b0;
        count_q[tag]       <= '0;
        last_issued_q[tag] <= 1'b0;
        shared_done_q[tag] <= 1'b0;
        error_q[tag]       <= 1'b0;
      end else if (open_take[tag]) begin
        open_q[tag]        <= 1'b1;
        pushed_q[tag]      <= complete[tag];
        count_q[tag]       <= '0;
        last_issued_q[tag] <= !open.has_global;
        shared_done_q[tag] <= !open.has_shared;
        error_q[tag]       <= 1'b0;
      end else begin
        open_q[tag]        <= open_q[tag] && !pop_hit[tag];
        pushed_q[tag]      <= pushed_q[tag] || complete[tag];
        count_q[tag]       <= count_step;
        last_issued_q[tag] <= last_step;
        shared_done_q[tag] <= shared_step;
        error_q[tag]       <= error_step;
      end
    end
  end

  // ===========================================================================
  // Completion queue
  // ===========================================================================
  // ---------------------------------------------------------------------------
  // Pushes in the order zero-mask open, shared part, R
  // ---------------------------------------------------------------------------
  // A completing tag always has one of the three events of the cycle. The
  // shared and R pushes are placed first as if there were no open push, and
  // the late open push then picks between the two placements.
  logic                    push_open;
  logic                    push_shared;
  logic                    push_fill;
  logic [PUSH_COUNT_W-1:0] held_count;
  logic [  LOAD_TAG_W-1:0] held_first;

  assign push_open = open.valid && open_done && !open_q[open.tag];
  assign push_shared = sfill.valid && held_done[sfill.tag];
  assign push_fill   = gfill.fill_valid && held_done[gfill.fill_tag]
                       && !(sfill.valid && (sfill.tag == gfill.fill_tag));
  assign held_count = PUSH_COUNT_W'(push_shared) + PUSH_COUNT_W'(push_fill);
  assign held_first = push_shared ? sfill.tag : gfill.fill_tag;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  // Every tag holds at most one place, so the queue never overflows.
  for (genvar entry = 0; entry < COMPLETION_DEPTH; entry++) begin : g_queue_entry
    logic [QUEUE_PTR_W-1:0] place;
    logic                   held_write;
    logic [ LOAD_TAG_W-1:0] held_value;
    logic                   open_write;
    logic [ LOAD_TAG_W-1:0] open_value;

    assign place = QUEUE_PTR_W'(entry) - queue_tail_q;

    always_comb begin
      held_write = 1'b0;
      held_value = gfill.fill_tag;
      open_write = 1'b0;
      open_value = gfill.fill_tag;
      if (place == QUEUE_PTR_W'(0)) begin
        held_write = (held_count != '0);
        held_value = held_first;
        open_write = 1'b1;
        open_value = open.tag;
      end else if (place == QUEUE_PTR_W'(1)) begin
        held_write = (held_count == PUSH_COUNT_W'(2));
        open_write = (held_count != '0);
        open_value = held_first;
      end else if (place == QUEUE_PTR_W'(2)) begin
        open_write = (held_count == PUSH_COUNT_W'(2));
      end
    end

    always_ff @(posedge clk) begin
      if (push_open ? open_write : held_write) begin
        queue_q[entry] <= push_open ? open_value : held_value;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers
  // ---------------------------------------------------------------------------
  logic [  QUEUE_PTR_W-1:0] held_tail;
  logic [QUEUE_COUNT_W-1:0] held_fill;

  assign held_tail = queue_tail_q + QUEUE_PTR_W'(held_count);
  assign held_fill = queue_count_q + QUEUE_COUNT_W'(held_count) - QUEUE_COUNT_W'(pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_head_q  <= '0;
      queue_tail_q  <= '0;
      queue_count_q <= '0;
    end else begin
      queue_head_q  <= queue_head_q + QUEUE_PTR_W'(pop);
      queue_tail_q  <= push_open ? held_tail + 1'b1 : held_tail;
      queue_count_q <= push_open ? held_fill + 1'b1 : held_fill;
    end
  end

  // ===========================================================================
  // Response port
  // ===========================================================================
  // The head tag's entry is closed at the end of the cycle in which its
  // response transfers.
  assign head_tag             = queue_q[queue_head_q];
  assign pop                  = lsu_rsp_valid && lsu_rsp_ready;

  assign lsu_rsp_valid        = rst_n && (queue_count_q != '0);
  assign lsu_rsp_tag          = rst_n ? head_tag : '0;
  assign lsu_rsp_data         = rst_n ? lanes_q[head_tag] : '0;
  assign lsu_rsp_error        = rst_n && error_q[head_tag];

  // ===========================================================================
  // Events
  // ===========================================================================
  assign events.assembly_busy = |open_q;

endmodule
