// =============================================================================
// mws_lsu_assembly_checker.sv
// Assertions on load assembly and the completion queue
// =============================================================================

module mws_lsu_assembly_checker
  import mws_lsu_pkg::*;
#(
    localparam int unsigned QUEUE_PTR_W   = $clog2(COMPLETION_DEPTH),
    localparam int unsigned QUEUE_COUNT_W = QUEUE_PTR_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Request stage
    input logic                  open_valid,
    input logic [LOAD_TAG_W-1:0] open_tag,
    input logic                  open_has_shared,
    input logic                  open_has_global,

    // Shared path
    input logic                        sfill_valid,
    input logic       [LOAD_TAG_W-1:0] sfill_tag,
    input lane_mask_t                  sfill_lanes,
    input logic                        sfill_last,

    // Line tracker
    input logic                        issue_valid,
    input logic       [LOAD_TAG_W-1:0] issue_tag,
    input logic                        issue_last,
    input logic                        fill_valid,
    input logic       [LOAD_TAG_W-1:0] fill_tag,
    input lane_mask_t                  fill_lanes,

    // Core response
    input logic                  lsu_rsp_valid,
    input logic                  lsu_rsp_ready,
    input logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    input logic [     VEC_W-1:0] lsu_rsp_data,
    input logic                  lsu_rsp_error,
    input logic                  assembly_busy,

    // Internal state
    input logic [    LOAD_TAGS-1:0]                   open_q,
    input logic [    LOAD_TAGS-1:0]                   pushed_q,
    input logic [    LOAD_TAGS-1:0]                   last_issued_q,
    input logic [    LOAD_TAGS-1:0]                   shared_done_q,
    input logic [    LOAD_TAGS-1:0][LINE_COUNT_W-1:0] count_q,
    input logic [    LOAD_TAGS-1:0]                   complete,
    input logic                                       push_open,
    input logic                                       push_shared,
    input logic                                       push_fill,
    input logic [QUEUE_COUNT_W-1:0]                   queue_count_q
);

  typedef enum logic [1:0] {
    TAG_FREE,
    TAG_OPEN,
    TAG_QUEUED
  } tag_state_e;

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

  logic pop;
  int   push_total;

  assign pop        = lsu_rsp_valid && lsu_rsp_ready;
  assign push_total = int'(push_open) + int'(push_shared) + int'(push_fill);

  // ---------------------------------------------------------------------------
  // Reference tag states
  // ---------------------------------------------------------------------------
  tag_state_e [LOAD_TAGS-1:0] ref_state;
  logic       [LOAD_TAGS-1:0] push_hit;

  always_comb begin
    push_hit = '0;
    if (push_open) begin
      push_hit[open_tag] = 1'b1;
    end
    if (push_shared) begin
      push_hit[sfill_tag] = 1'b1;
    end
    if (push_fill) begin
      push_hit[fill_tag] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < LOAD_TAGS; tag++) begin
      if (!rst_n) begin
        ref_state[tag] <= TAG_FREE;
      end else if (open_valid && open_tag == LOAD_TAG_W'(tag) && ref_state[tag] == TAG_FREE) begin
        ref_state[tag] <= push_hit[tag] ? TAG_QUEUED : TAG_OPEN;
      end else if (push_hit[tag]) begin
        ref_state[tag] <= TAG_QUEUED;
      end else if (pop && lsu_rsp_tag == LOAD_TAG_W'(tag)) begin
        ref_state[tag] <= TAG_FREE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference completion queue, head first
  // ---------------------------------------------------------------------------
  logic [COMPLETION_DEPTH-1:0][LOAD_TAG_W-1:0] ref_queue;
  logic [COMPLETION_DEPTH-1:0][LOAD_TAG_W-1:0] ref_next;
  int                                          ref_count;
  int                                          ref_fill;

  always_comb begin
    ref_next = pop ? (ref_queue >> LOAD_TAG_W) : ref_queue;
    ref_fill = ref_count - int'(pop);
    if (push_open && ref_fill < COMPLETION_DEPTH) begin
      ref_next[ref_fill] = open_tag;
      ref_fill++;
    end
    if (push_shared && ref_fill < COMPLETION_DEPTH) begin
      ref_next[ref_fill] = sfill_tag;
      ref_fill++;
    end
    if (push_fill && ref_fill < COMPLETION_DEPTH) begin
      ref_next[ref_fill] = fill_tag;
      ref_fill++;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_count <= 0;
    end else begin
      ref_count <= ref_fill;
    end
    ref_queue <= ref_next;
  end

  // ===========================================================================
  // Core protocol
  // ===========================================================================
  a_open_free :
  assert property (open_valid |-> !open_q[open_tag] && ref_state[open_tag] == TAG_FREE)
  else $error("assembly: core protocol violation, load opened with outstanding tag %0d", open_tag);

  // ===========================================================================
  // Tag events
  // ===========================================================================
  a_issue_open :
  assert property (issue_valid |-> open_q[issue_tag] && !pushed_q[issue_tag]
                   && count_q[issue_tag] < LINE_COUNT_W'(NUM_LANES))
  else $error("assembly: line issued for tag %0d, which is not open or has 16 lines", issue_tag);

  a_fill_open :
  assert property (fill_valid |-> open_q[fill_tag] && !pushed_q[fill_tag]
                   && count_q[fill_tag] != '0)
  else $error("assembly: R for tag %0d, which has no line outstanding", fill_tag);

  a_shared_open :
  assert property (sfill_valid |-> open_q[sfill_tag] && !pushed_q[sfill_tag]
                   && !shared_done_q[sfill_tag])
  else $error("assembly: shared lanes for tag %0d, whose shared part is not pending", sfill_tag);

  a_shared_last :
  assert property (sfill_valid && open_q[sfill_tag] |=> shared_done_q[$past(
      sfill_tag
  )] == $past(
      sfill_last
  ))
  else
    $error("assembly: shared done flag of tag %0d does not follow the last pass", $past(sfill_tag));

  a_lanes_apart :
  assert property (sfill_valid && fill_valid && sfill_tag == fill_tag |->
                   (sfill_lanes & fill_lanes) == '0)
  else $error("assembly: shared pass and R write one lane of tag %0d", fill_tag);

  for (genvar tag = 0; tag < LOAD_TAGS; tag++) begin : g_tag
    a_count_range :
    assert property (count_q[tag] <= LINE_COUNT_W'(NUM_LANES))
    else $error("assembly: tag %0d counts %0d lines", tag, count_q[tag]);

    a_state :
    assert property (open_q[tag] == (ref_state[tag] != TAG_FREE)
                     && (!open_q[tag] || pushed_q[tag] == (ref_state[tag] == TAG_QUEUED)))
    else
      $error(
          "assembly: tag %0d open %0b pushed %0b, expected state %s",
          tag,
          open_q[tag],
          pushed_q[tag],
          ref_state[tag].name()
      );

    // A finished tag must have been pushed in the cycle it finished
    a_none_missed :
    assert property (open_q[tag] && count_q[tag] == '0 && last_issued_q[tag] && shared_done_q[tag]
                     |-> pushed_q[tag])
    else $error("assembly: tag %0d finished and never pushed", tag);

    a_complete_pushed :
    assert property (complete[tag] |-> push_hit[tag])
    else $error("assembly: tag %0d completed without a queue push", tag);
  end

  // ===========================================================================
  // Pushes
  // ===========================================================================
  a_push_distinct :
  assert property ($countones(push_hit) == push_total)
  else $error("assembly: one tag pushed by two events");

  a_push_open :
  assert property (push_open |-> open_valid && !open_has_shared && !open_has_global)
  else $error("assembly: open of tag %0d pushed with a part outstanding", open_tag);

  // Checked on the registered state after the push
  for (genvar tag = 0; tag < LOAD_TAGS; tag++) begin : g_push
    a_push_once :
    assert property (push_hit[tag] |-> ref_state[tag] == TAG_OPEN
                     || (ref_state[tag] == TAG_FREE && open_valid && open_tag == LOAD_TAG_W'(tag)))
    else $error("assembly: tag %0d pushed while not open or already pushed", tag);

    a_push_done :
    assert property (push_hit[tag] |=> open_q[tag] && pushed_q[tag] && count_q[tag] == '0
                     && last_issued_q[tag] && shared_done_q[tag])
    else $error("assembly: tag %0d pushed with lines or its shared part outstanding", tag);
  end

  a_queue_range :
  assert property (queue_count_q <= QUEUE_COUNT_W'(COMPLETION_DEPTH)
                   && int'(queue_count_q) + push_total - int'(pop) <= COMPLETION_DEPTH)
  else $error("assembly: completion queue above %0d entries", COMPLETION_DEPTH);

  // ===========================================================================
  // Response port
  // ===========================================================================
  a_rsp_count :
  assert property (int'(queue_count_q) == ref_count && lsu_rsp_valid == (ref_count != 0))
  else
    $error(
        "assembly: completion queue holds %0d, %0d pushed and not answered",
        queue_count_q,
        ref_count
    );

  a_rsp_order :
  assert property (lsu_rsp_valid |-> lsu_rsp_tag == ref_queue[0])
  else
    $error(
        "assembly: response for tag %0d, the oldest completion is tag %0d",
        lsu_rsp_tag,
        ref_queue[0]
    );

  a_rsp_pushed :
  assert property (lsu_rsp_valid |-> ref_state[lsu_rsp_tag] == TAG_QUEUED)
  else $error("assembly: response for tag %0d, which is not complete", lsu_rsp_tag);

  a_rsp_stable :
  assert property (lsu_rsp_valid && !lsu_rsp_ready |=> lsu_rsp_valid && $stable(
      {lsu_rsp_tag, lsu_rsp_data, lsu_rsp_error}
  ))
  else $error("assembly: response dropped or changed before it was taken");

  a_rsp_closes :
  assert property (pop |=> !open_q[$past(lsu_rsp_tag)])
  else $error("assembly: tag %0d still open after its response", $past(lsu_rsp_tag));

  // ===========================================================================
  // Parts of each load
  // ===========================================================================
  // Kept from the part events alone: lines issued and not yet answered by an
  // R, the last line issued, and the shared part ended.
  logic [LOAD_TAGS-1:0][LINE_COUNT_W-1:0] ref_lines;
  logic [LOAD_TAGS-1:0]                   ref_last;
  logic [LOAD_TAGS-1:0]                   ref_shared;
  logic [LOAD_TAGS-1:0]                   ref_parts_done;

  always_ff @(posedge clk) begin
    for (int tag = 0; tag < LOAD_TAGS; tag++) begin
      if (open_valid && open_tag == LOAD_TAG_W'(tag) && ref_state[tag] == TAG_FREE) begin
        ref_lines[tag]  <= '0;
        ref_last[tag]   <= !open_has_global;
        ref_shared[tag] <= !open_has_shared;
      end else begin
        ref_lines[tag] <= ref_lines[tag] + LINE_COUNT_W'(issue_valid && issue_tag == LOAD_TAG_W'(tag))
                          - LINE_COUNT_W'(fill_valid && fill_tag == LOAD_TAG_W'(tag));
        if (issue_valid && issue_tag == LOAD_TAG_W'(tag) && issue_last) begin
          ref_last[tag] <= 1'b1;
        end
        if (sfill_valid && sfill_tag == LOAD_TAG_W'(tag) && sfill_last) begin
          ref_shared[tag] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int tag = 0; tag < LOAD_TAGS; tag++) begin
      ref_parts_done[tag] = ref_lines[tag] == '0 && ref_last[tag] && ref_shared[tag];
    end
  end

  a_rsp_parts_done :
  assert property (lsu_rsp_valid |-> ref_parts_done[lsu_rsp_tag])
  else $error("assembly: response for tag %0d with a line or its shared part outstanding",
              lsu_rsp_tag);

  for (genvar tag = 0; tag < LOAD_TAGS; tag++) begin : g_parts
    a_done_queued :
    assert property (ref_state[tag] != TAG_FREE && ref_parts_done[tag] |->
                     ref_state[tag] == TAG_QUEUED)
    else $error("assembly: tag %0d has every part done and is not queued", tag);

    a_queued_done :
    assert property (ref_state[tag] == TAG_QUEUED |-> ref_parts_done[tag])
    else $error("assembly: tag %0d queued with a part outstanding", tag);
  end

  // ===========================================================================
  // Reset and busy flag
  // ===========================================================================
  // Checked in reset, so not disabled by it
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |-> !lsu_rsp_valid)
  else $error("assembly: response valid in reset");

  a_busy :
  assert property (assembly_busy == (open_q != '0))
  else $error("assembly: busy flag %0b disagrees with the open tags", assembly_busy);

endmodule

bind mws_lsu_assembly mws_lsu_assembly_checker u_assembly_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .open_valid     (open.valid),
    .open_tag       (open.tag),
    .open_has_shared(open.has_shared),
    .open_has_global(open.has_global),
    .sfill_valid    (sfill.valid),
    .sfill_tag      (sfill.tag),
    .sfill_lanes    (sfill.lanes),
    .sfill_last     (sfill.last),
    .issue_valid    (gfill.issue_valid),
    .issue_tag      (gfill.issue_tag),
    .issue_last     (gfill.issue_last),
    .fill_valid     (gfill.fill_valid),
    .fill_tag       (gfill.fill_tag),
    .fill_lanes     (gfill.fill_lanes),
    .lsu_rsp_valid  (lsu_rsp_valid),
    .lsu_rsp_ready  (lsu_rsp_ready),
    .lsu_rsp_tag    (lsu_rsp_tag),
    .lsu_rsp_data   (lsu_rsp_data),
    .lsu_rsp_error  (lsu_rsp_error),
    .assembly_busy  (events.assembly_busy),
    .open_q         (open_q),
    .pushed_q       (pushed_q),
    .last_issued_q  (last_issued_q),
    .shared_done_q  (shared_done_q),
    .count_q        (count_q),
    .complete       (complete),
    .push_open      (push_open),
    .push_shared    (push_shared),
    .push_fill      (push_fill),
    .queue_count_q  (queue_count_q)
);
