// =============================================================================
// mws_lsu_tracker.sv
// Read table, write queue and line hazard checks
// =============================================================================

module mws_lsu_tracker
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mws_lsu_line_if.sink     line,
    mws_lsu_axi_if.tracker   axi,
    mws_lsu_gfill_if.tracker gfill,
    mws_lsu_event_if.tracker events
);

  localparam int unsigned WRITE_COUNT_W = WRITE_IDX_W + 1;

  // ---------------------------------------------------------------------------
  // Read table state
  // ---------------------------------------------------------------------------
  logic [ READ_ENTRIES-1:0]                                 read_valid_q;
  logic [ READ_ENTRIES-1:0]                                 read_issued_q;
  logic [ READ_ENTRIES-1:0][    LINE_W-1:0]                 read_line_q;
  logic [ READ_ENTRIES-1:0][LOAD_TAG_W-1:0]                 read_tag_q;
  logic [ READ_ENTRIES-1:0][ NUM_LANES-1:0]                 read_lanes_q;
  logic [ READ_ENTRIES-1:0][ NUM_LANES-1:0][WORD_IDX_W-1:0] read_offset_q;

  // ---------------------------------------------------------------------------
  // Write queue state
  // ---------------------------------------------------------------------------
  logic [WRITE_ENTRIES-1:0]                                 write_valid_q;
  logic [WRITE_ENTRIES-1:0][    LINE_W-1:0]                 write_line_q;
  logic [WRITE_ENTRIES-1:0][    WARP_W-1:0]                 write_warp_q;
  logic [WRITE_ENTRIES-1:0][      PC_W-1:0]                 write_pc_q;
  logic [  WRITE_IDX_W-1:0]                                 write_head_q;
  logic [  WRITE_IDX_W-1:0]                                 write_tail_q;
  logic [WRITE_COUNT_W-1:0]                                 write_count_q;

  // ===========================================================================
  // Hazard check
  // ===========================================================================
  // Both tables are compared against the head line every cycle, and only the
  // side that the line needs is used. Valid bits are taken from registers, so
  // an entry freed by this cycle's R or B still holds the line.
  logic [ READ_ENTRIES-1:0]                                 read_match;
  logic [WRITE_ENTRIES-1:0]                                 write_match;

  for (genvar entry = 0; entry < READ_ENTRIES; entry++) begin : g_read_match
    assign read_match[entry] = read_valid_q[entry] && (read_line_q[entry] == line.rec.line);
  end

  for (genvar entry = 0; entry < WRITE_ENTRIES; entry++) begin : g_write_match
    assign write_match[entry] = write_valid_q[entry] && (write_line_q[entry] == line.rec.line);
  end

  logic hazard;
  logic full;
  logic channel_free;
  logic advance;
  logic read_take;
  logic write_take;

  assign hazard       = line.rec.store ? |read_match : |write_match;
  assign full         = line.rec.store ? write_count_q[WRITE_IDX_W] : &read_valid_q;
  assign channel_free = line.rec.store ? axi.aw_free : axi.ar_free;
  assign advance      = line.valid && !hazard && !full && channel_free;
  assign read_take    = advance && !line.rec.store;
  assign write_take   = advance && line.rec.store;

  assign line.ready   = advance;

  // ===========================================================================
  // Read table
  // ===========================================================================
  // ---------------------------------------------------------------------------
  // Lowest free entry
  // ---------------------------------------------------------------------------
  logic [READ_ENTRIES-1:0] lowest_free;
  logic [   READ_ID_W-1:0] alloc_id;

  always_comb begin
    logic taken_below;
    taken_below = 1'b1;
    for (int entry = 0; entry < READ_ENTRIES; entry++) begin
      lowest_free[entry] = !read_valid_q[entry] && taken_below;
      taken_below        = taken_below && read_valid_q[entry];
    end
  end

  always_comb begin
    alloc_id = '0;
    for (int entry = 0; entry < READ_ENTRIES; entry++) begin
      alloc_id = alloc_id | ({READ_ID_W{lowest_free[entry]}} & READ_ID_W'(entry));
    end
  end

  // ---------------------------------------------------------------------------
  // Valid and issued bits
  // ---------------------------------------------------------------------------
  // A new entry is always free and a sent or returning entry is always valid,
  // so the set, sent and free vectors never meet on one entry.
  logic [READ_ENTRIES-1:0] read_set;
  logic [READ_ENTRIES-1:0] read_sent;
  logic [READ_ENTRIES-1:0] read_free;

  assign read_set = read_take ? lowest_free : '0;

  always_comb begin
    read_sent = '0;
    read_free = '0;
    if (axi.ar_sent) begin
      read_sent[axi.ar_sent_id] = 1'b1;
    end
    if (axi.r_valid) begin
      read_free[axi.r_id] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q  <= '0;
      read_issued_q <= '0;
    end else begin
      read_valid_q  <= (read_valid_q & ~read_free) | read_set;
      read_issued_q <= (read_issued_q | read_sent) & ~read_free & ~read_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry payload
  // ---------------------------------------------------------------------------
  for (genvar entry = 0; entry < READ_ENTRIES; entry++) begin : g_read_entry
    always_ff @(posedge clk) begin
      if (read_set[entry]) begin
        read_line_q[entry]   <= line.rec.line;
        read_tag_q[entry]    <= line.rec.tag;
        read_lanes_q[entry]  <= line.rec.lanes;
        read_offset_q[entry] <= line.rec.offset;
      end
    end
  end

  assign axi.read_issued   = read_valid_q & read_issued_q;

  // ---------------------------------------------------------------------------
  // Read address and line count
  // ---------------------------------------------------------------------------
  assign axi.ar_load       = read_take;
  assign axi.ar_id         = alloc_id;
  assign axi.ar_line       = line.rec.line;

  assign gfill.issue_valid = read_take;
  assign gfill.issue_tag   = line.rec.tag;
  assign gfill.issue_last  = line.rec.last;

  // ---------------------------------------------------------------------------
  // Read data to the load assembly
  // ---------------------------------------------------------------------------
  assign gfill.fill_valid  = axi.r_valid;
  assign gfill.fill_tag    = read_tag_q[axi.r_id];
  assign gfill.fill_lanes  = read_lanes_q[axi.r_id];
  assign gfill.fill_offset = read_offset_q[axi.r_id];
  assign gfill.fill_data   = axi.r_data;
  assign gfill.fill_error  = axi.r_error;

  // ===========================================================================
  // Write queue
  // ===========================================================================
  logic write_pop;

  assign write_pop = axi.b_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_head_q  <= '0;
      write_tail_q  <= '0;
      write_count_q <= '0;
    end else begin
      if (write_take) begin
        write_tail_q <= write_tail_q + 1'b1;
      end
      if (write_pop) begin
        write_head_q <= write_head_q + 1'b1;
      end
      write_count_q <= write_count_q + WRITE_COUNT_W'(write_take) - WRITE_COUNT_W'(write_pop);
    end
  end

  // The queue is never full while it takes a line, so the tail is free
  for (genvar entry = 0; entry < WRITE_ENTRIES; entry++) begin : g_write_entry
    logic push_here;
    logic pop_here;

    assign push_here = write_take && (write_tail_q == WRITE_IDX_W'(entry));
    assign pop_here  = write_pop && (write_head_q == WRITE_IDX_W'(entry));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        write_valid_q[entry] <= 1'b0;
      end else if (push_here) begin
        write_valid_q[entry] <= 1'b1;
      end else if (pop_here) begin
        write_valid_q[entry] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (push_here) begin
        write_line_q[entry] <= line.rec.line;
        write_warp_q[entry] <= line.rec.warp;
        write_pc_q[entry]   <= line.rec.pc;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Write address and data
  // ---------------------------------------------------------------------------
  assign axi.aw_load         = write_take;
  assign axi.aw_line         = line.rec.line;
  assign axi.w_strobe        = line.rec.strobe;
  assign axi.w_data          = line.rec.data;

  // ===========================================================================
  // Events
  // ===========================================================================
  assign events.hazard_stall = line.valid && hazard;
  assign events.table_stall  = line.valid && !hazard && full;
  assign events.tracker_busy = (|read_valid_q) || (write_count_q != '0);

  assign events.write_done   = write_pop;
  assign events.write_error  = axi.b_error;
  assign events.write_line   = write_line_q[write_head_q];
  assign events.write_warp   = write_warp_q[write_head_q];
  assign events.write_pc     = write_pc_q[write_head_q];

endmodule
