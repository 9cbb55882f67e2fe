// =============================================================================
// mws_lsu_tracker_checker.sv
// Assertions on the read table and write queue
// =============================================================================

module mws_lsu_tracker_checker
  import mws_lsu_pkg::*;
  import mws_lsu_checker_pkg::*;
#(
    localparam int unsigned WRITE_COUNT_W = WRITE_IDX_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Line register
    input logic      line_valid,
    input logic      line_ready,
    input line_rec_t line_rec,

    // AXI manager
    input logic                    ar_load,
    input logic [   READ_ID_W-1:0] ar_id,
    input logic [      LINE_W-1:0] ar_line,
    input logic                    ar_free,
    input logic                    aw_load,
    input logic [      LINE_W-1:0] aw_line,
    input logic [  LINE_WORDS-1:0] w_strobe,
    input logic [       VEC_W-1:0] w_data,
    input logic                    aw_free,
    input logic                    ar_sent,
    input logic [   READ_ID_W-1:0] ar_sent_id,
    input logic [READ_ENTRIES-1:0] read_issued,
    input logic                    r_valid,
    input logic [   READ_ID_W-1:0] r_id,
    input logic [       VEC_W-1:0] r_data,
    input logic                    r_error,
    input logic                    b_valid,
    input logic                    b_error,

    // Load assembly
    input logic                                        issue_valid,
    input logic       [LOAD_TAG_W-1:0]                 issue_tag,
    input logic                                        issue_last,
    input logic                                        fill_valid,
    input logic       [LOAD_TAG_W-1:0]                 fill_tag,
    input lane_mask_t                                  fill_lanes,
    input logic       [ NUM_LANES-1:0][WORD_IDX_W-1:0] fill_offset,
    input logic       [     VEC_W-1:0]                 fill_data,
    input logic                                        fill_error,

    // Events
    input logic              hazard_stall,
    input logic              table_stall,
    input logic              tracker_busy,
    input logic              write_done,
    input logic              write_error,
    input logic [LINE_W-1:0] write_line,
    input logic [WARP_W-1:0] write_warp,
    input logic [  PC_W-1:0] write_pc,

    // Internal state
    input logic [ READ_ENTRIES-1:0]                                 read_valid_q,
    input logic [ READ_ENTRIES-1:0]                                 read_issued_q,
    input logic [ READ_ENTRIES-1:0][    LINE_W-1:0]                 read_line_q,
    input logic [ READ_ENTRIES-1:0][LOAD_TAG_W-1:0]                 read_tag_q,
    input logic [ READ_ENTRIES-1:0][ NUM_LANES-1:0]                 read_lanes_q,
    input logic [ READ_ENTRIES-1:0][ NUM_LANES-1:0][WORD_IDX_W-1:0] read_offset_q,
    input logic [WRITE_ENTRIES-1:0]                                 write_valid_q,
    input logic [WRITE_ENTRIES-1:0][    LINE_W-1:0]                 write_line_q,
    input logic [WRITE_ENTRIES-1:0][    WARP_W-1:0]                 write_warp_q,
    input logic [WRITE_ENTRIES-1:0][      PC_W-1:0]                 write_pc_q,
    input logic [  WRITE_IDX_W-1:0]                                 write_head_q,
    input logic [  WRITE_IDX_W-1:0]                                 write_tail_q,
    input logic [WRITE_COUNT_W-1:0]                                 write_count_q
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

  // ---------------------------------------------------------------------------
  // Reference hazard and limits
  // ---------------------------------------------------------------------------
  logic                 ref_read_holds;
  logic                 ref_write_holds;
  logic                 ref_hazard;
  logic                 ref_full;
  logic                 ref_channel;
  logic                 ref_free_found;
  logic [READ_ID_W-1:0] ref_lowest;

  always_comb begin
    ref_read_holds  = 1'b0;
    ref_write_holds = 1'b0;
    for (int entry = 0; entry < READ_ENTRIES; entry++) begin
      if (read_valid_q[entry] && read_line_q[entry] == line_rec.line) begin
        ref_read_holds = 1'b1;
      end
    end
    for (int entry = 0; entry < WRITE_ENTRIES; entry++) begin
      if (write_valid_q[entry] && write_line_q[entry] == line_rec.line) begin
        ref_write_holds = 1'b1;
      end
    end
  end

  always_comb begin
    ref_free_found = 1'b0;
    ref_lowest     = '0;
    for (int entry = READ_ENTRIES - 1; entry >= 0; entry--) begin
      if (!read_valid_q[entry]) begin
        ref_free_found = 1'b1;
        ref_lowest     = READ_ID_W'(entry);
      end
    end
  end

  assign ref_hazard = line_rec.store ? ref_read_holds : ref_write_holds;
  assign ref_full    = line_rec.store ? (write_count_q == WRITE_COUNT_W'(WRITE_ENTRIES))
                                      : !ref_free_found;
  assign ref_channel = line_rec.store ? aw_free : ar_free;

  // ===========================================================================
  // Line advance
  // ===========================================================================
  a_ready :
  assert property (line_ready == (line_valid && !ref_hazard && !ref_full && ref_channel))
  else
    $error(
        "tracker: ready %0b with valid %0b, hazard %0b, full %0b, channel free %0b",
        line_ready,
        line_valid,
        ref_hazard,
        ref_full,
        ref_channel
    );

  a_one_advance :
  assert property (!(ar_load && aw_load) && (line_ready == (ar_load || aw_load)))
  else $error("tracker: AR load %0b and AW load %0b with ready %0b", ar_load, aw_load, line_ready);

  a_ar_kind :
  assert property (ar_load |-> line_valid && !line_rec.store && ar_free)
  else $error("tracker: AR loaded without a load line or a free AR register");

  a_aw_kind :
  assert property (aw_load |-> line_valid && line_rec.store && aw_free)
  else $error("tracker: AW loaded without a store line or free AW and W registers");

  // ===========================================================================
  // Hazard rules
  // ===========================================================================
  a_read_after_write :
  assert property (ar_load |-> !ref_write_holds && ar_line == line_rec.line)
  else $error("tracker: AR load of line %h while the write queue holds it", ar_line);

  a_write_after_read :
  assert property (aw_load |-> !ref_read_holds && aw_line == line_rec.line)
  else $error("tracker: AW load of line %h while the read table holds it", aw_line);

  a_hazard_stall :
  assert property (hazard_stall == (line_valid && ref_hazard))
  else $error("tracker: hazard stall event %0b disagrees with the tables", hazard_stall);

  a_table_stall :
  assert property (table_stall == (line_valid && !ref_hazard && ref_full))
  else $error("tracker: table stall event %0b disagrees with the tables", table_stall);

  // ===========================================================================
  // Read table
  // ===========================================================================
  a_alloc_free :
  assert property (ar_load |-> !read_valid_q[ar_id] && ar_id == ref_lowest)
  else $error("tracker: read entry %0d taken, lowest free entry is %0d", ar_id, ref_lowest);

  a_alloc_written :
  assert property (ar_load |=> read_valid_q[$past(
      ar_id
  )] && !read_issued_q[$past(
      ar_id
  )] && read_line_q[$past(
      ar_id
  )] == $past(
      line_rec.line
  ) && read_tag_q[$past(
      ar_id
  )] == $past(
      line_rec.tag
  ) && read_lanes_q[$past(
      ar_id
  )] == $past(
      line_rec.lanes
  ) && same_offsets(
      read_offset_q[$past(ar_id)], $past(line_rec.offset), $past(line_rec.lanes)
  ))
  else $error("tracker: read entry %0d not written with the line", $past(ar_id));

  a_issue :
  assert property (issue_valid == ar_load && (!issue_valid || (issue_tag == line_rec.tag
                                                               && issue_last == line_rec.last)))
  else $error("tracker: line issue to the assembly disagrees with the AR load");

  a_sent_entry :
  assert property (ar_sent |-> read_valid_q[ar_sent_id] && !read_issued_q[ar_sent_id])
  else $error("tracker: AR sent for entry %0d, which is free or already sent", ar_sent_id);

  a_sent_marks :
  assert property (ar_sent |=> read_valid_q[$past(ar_sent_id)] && read_issued_q[$past(ar_sent_id)])
  else $error("tracker: entry %0d not marked issued after its AR", $past(ar_sent_id));

  a_read_issued :
  assert property (read_issued == (read_valid_q & read_issued_q))
  else $error("tracker: issued vector disagrees with the table");

  a_r_issued :
  assert property (r_valid |-> read_valid_q[r_id] && read_issued_q[r_id])
  else $error("tracker: R for entry %0d, which is not issued", r_id);

  a_r_fill :
  assert property (fill_valid == r_valid && (!r_valid || (fill_tag == read_tag_q[r_id]
                                                          && fill_lanes == read_lanes_q[r_id]
                                                          && same_offsets(
      fill_offset, read_offset_q[r_id], read_lanes_q[r_id]
  ) && fill_data == r_data && fill_error == r_error)))
  else $error("tracker: fill to the assembly differs from entry %0d", r_id);

  a_r_frees :
  assert property (r_valid |=> !read_valid_q[$past(r_id)])
  else $error("tracker: entry %0d still valid after its R", $past(r_id));

  for (genvar entry = 0; entry < READ_ENTRIES; entry++) begin : g_read_entry
    a_entry_kept :
    assert property (read_valid_q[entry] && !(r_valid && r_id == READ_ID_W'(entry)) |=>
                     read_valid_q[entry] && $stable(
        {read_line_q[entry], read_tag_q[entry], read_lanes_q[entry], read_offset_q[entry]}
    ))
    else $error("tracker: read entry %0d changed or freed without an R", entry);

    a_entry_idle :
    assert property (!read_valid_q[entry] && !(ar_load && ar_id == READ_ID_W'(entry)) |=>
                     !read_valid_q[entry])
    else $error("tracker: read entry %0d became valid without an allocation", entry);
  end

  // ===========================================================================
  // Write queue
  // ===========================================================================
  a_count_range :
  assert property (write_count_q <= WRITE_COUNT_W'(WRITE_ENTRIES))
  else $error("tracker: write queue holds %0d entries", write_count_q);

  a_count_step :
  assert property (##1 int'(write_count_q) == int'($past(
      write_count_q
  )) + int'($past(
      aw_load
  )) - int'($past(
      b_valid
  )))
  else $error("tracker: write queue count does not follow pushes and pops");

  a_pointers :
  assert property (WRITE_IDX_W'(write_tail_q - write_head_q) == write_count_q[WRITE_IDX_W-1:0])
  else $error("tracker: write queue pointers disagree with the count");

  a_valid_count :
  assert property ($countones(write_valid_q) == int'(write_count_q))
  else
    $error("tracker: %0d valid write entries, count %0d", $countones(write_valid_q), write_count_q);

  a_no_push_full :
  assert property (aw_load |-> write_count_q != WRITE_COUNT_W'(WRITE_ENTRIES))
  else $error("tracker: store line taken into a full write queue");

  a_no_pop_empty :
  assert property (b_valid |-> write_count_q != '0)
  else $error("tracker: B popped an empty write queue");

  a_push_stored :
  assert property (aw_load |=> write_valid_q[$past(
      write_tail_q
  )] && write_line_q[$past(
      write_tail_q
  )] == $past(
      line_rec.line
  ) && write_warp_q[$past(
      write_tail_q
  )] == $past(
      line_rec.warp
  ) && write_pc_q[$past(
      write_tail_q
  )] == $past(
      line_rec.pc
  ))
  else $error("tracker: write queue tail not written with the line");

  a_aw_payload :
  assert property (aw_load |-> w_strobe == line_rec.strobe && w_data == line_rec.data)
  else $error("tracker: W register loaded with other data than the line's");

  a_write_done :
  assert property (write_done == b_valid)
  else $error("tracker: write done event %0b with B %0b", write_done, b_valid);

  a_write_report :
  assert property (b_valid |-> write_error == b_error && write_line == write_line_q[write_head_q]
                   && write_warp == write_warp_q[write_head_q]
                   && write_pc == write_pc_q[write_head_q])
  else $error("tracker: write done report differs from the queue head");

  // ===========================================================================
  // Busy flag
  // ===========================================================================
  a_busy :
  assert property (tracker_busy == ((read_valid_q != '0) || (write_count_q != '0)))
  else $error("tracker: busy flag %0b disagrees with the tables", tracker_busy);

endmodule

bind mws_lsu_tracker mws_lsu_tracker_checker u_tracker_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .line_valid   (line.valid),
    .line_ready   (line.ready),
    .line_rec     (line.rec),
    .ar_load      (axi.ar_load),
    .ar_id        (axi.ar_id),
    .ar_line      (axi.ar_line),
    .ar_free      (axi.ar_free),
    .aw_load      (axi.aw_load),
    .aw_line      (axi.aw_line),
    .w_strobe     (axi.w_strobe),
    .w_data       (axi.w_data),
    .aw_free      (axi.aw_free),
    .ar_sent      (axi.ar_sent),
    .ar_sent_id   (axi.ar_sent_id),
    .read_issued  (axi.read_issued),
    .r_valid      (axi.r_valid),
    .r_id         (axi.r_id),
    .r_data       (axi.r_data),
    .r_error      (axi.r_error),
    .b_valid      (axi.b_valid),
    .b_error      (axi.b_error),
    .issue_valid  (gfill.issue_valid),
    .issue_tag    (gfill.issue_tag),
    .issue_last   (gfill.issue_last),
    .fill_valid   (gfill.fill_valid),
    .fill_tag     (gfill.fill_tag),
    .fill_lanes   (gfill.fill_lanes),
    .fill_offset  (gfill.fill_offset),
    .fill_data    (gfill.fill_data),
    .fill_error   (gfill.fill_error),
    .hazard_stall (events.hazard_stall),
    .table_stall  (events.table_stall),
    .tracker_busy (events.tracker_busy),
    .write_done   (events.write_done),
    .write_error  (events.write_error),
    .write_line   (events.write_line),
    .write_warp   (events.write_warp),
    .write_pc     (events.write_pc),
    .read_valid_q (read_valid_q),
    .read_issued_q(read_issued_q),
    .read_line_q  (read_line_q),
    .read_tag_q   (read_tag_q),
    .read_lanes_q (read_lanes_q),
    .read_offset_q(read_offset_q),
    .write_valid_q(write_valid_q),
    .write_line_q (write_line_q),
    .write_warp_q (write_warp_q),
    .write_pc_q   (write_pc_q),
    .write_head_q (write_head_q),
    .write_tail_q (write_tail_q),
    .write_count_q(write_count_q)
);
