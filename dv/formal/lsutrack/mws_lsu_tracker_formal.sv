// =============================================================================
// mws_lsu_tracker_formal.sv
// Formal harness for the line tracker and AXI manager
// =============================================================================

module mws_lsu_tracker_formal
  import mws_lsu_pkg::*;
#(
    parameter int unsigned USED_READS  = 4,
    parameter int unsigned USED_WRITES = 4
) (
    input logic clk,

    // Free inputs, new values every cycle
    input logic                  reset_request,
    input logic                  line_valid,
    input logic                  line_store,
    input logic [    LINE_W-1:0] line_line,
    input logic [LOAD_TAG_W-1:0] line_tag,
    input logic                  line_last,
    input logic                  axi_arready,
    input logic                  axi_awready,
    input logic                  axi_wready,
    input logic                  axi_rvalid,
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic [           1:0] axi_rresp,
    input logic                  axi_bvalid,
    input logic [  AXI_ID_W-1:0] axi_bid,
    input logic [           1:0] axi_bresp,
    input logic [    LINE_W-1:0] watch_line
);

  localparam int unsigned WRITE_COUNT_W = WRITE_IDX_W + 1;

  typedef enum logic [1:0] {
    READ_FREE,
    READ_LOADED,
    READ_SENT,
    READ_ANSWERED
  } read_state_e;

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
  // Lane fields, strobes and data take no part in the rules, so they are tied.
  mws_lsu_line_if line ();
  mws_lsu_axi_if axi ();
  mws_lsu_gfill_if gfill ();
  mws_lsu_event_if events ();

  logic                  axi_awvalid;
  logic [  AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [           7:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic [           1:0] axi_awburst;
  logic                  axi_awlock;
  logic [           3:0] axi_awcache;
  logic [           2:0] axi_awprot;
  logic [           3:0] axi_awqos;
  logic                  axi_wvalid;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bready;
  logic                  axi_arvalid;
  logic [  AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [           7:0] axi_arlen;
  logic [           2:0] axi_arsize;
  logic [           1:0] axi_arburst;
  logic                  axi_arlock;
  logic [           3:0] axi_arcache;
  logic [           2:0] axi_arprot;
  logic [           3:0] axi_arqos;
  logic                  axi_rready;

  always_comb begin
    line.valid       = line_valid;
    line.rec         = '0;
    line.rec.store   = line_store;
    line.rec.line    = line_line;
    line.rec.tag     = line_tag;
    line.rec.last    = line_last;
  end

  mws_lsu_tracker u_tracker (
      .clk   (clk),
      .rst_n (rst_n),
      .line  (line),
      .axi   (axi),
      .gfill (gfill),
      .events(events)
  );

  mws_lsu_axi u_axi (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi        (axi),
      .events     (events),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock (axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awqos  (axi_awqos),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock (axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arqos  (axi_arqos),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  ('0),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (1'b1)
  );

  // ---------------------------------------------------------------------------
  // Port transfers
  // ---------------------------------------------------------------------------
  logic                 ar_xfer;
  logic                 aw_xfer;
  logic                 r_xfer;
  logic                 b_xfer;
  logic [READ_ID_W-1:0] ar_xfer_id;
  logic [READ_ID_W-1:0] r_xfer_id;
  logic                 ar_watched;
  logic                 aw_watched;

  assign ar_xfer    = axi_arvalid && axi_arready;
  assign aw_xfer    = axi_awvalid && axi_awready;
  assign r_xfer     = axi_rvalid && axi_rready;
  assign b_xfer     = axi_bvalid && axi_bready;
  assign ar_xfer_id = READ_ID_W'(axi_arid);
  assign r_xfer_id  = READ_ID_W'(axi_rid);
  assign ar_watched = axi_araddr[AXI_ADDR_W-1:6] == watch_line;
  assign aw_watched = axi_awaddr[AXI_ADDR_W-1:6] == watch_line;

  // ---------------------------------------------------------------------------
  // Shadow of the reads
  // ---------------------------------------------------------------------------
  // A read ID is loaded with the AR register, sent on the AR transfer,
  // answered by the first R that names it after that, and free again once
  // the tracker has applied that R. Each ID also keeps whether its line is
  // the watched one.
  read_state_e [READ_ENTRIES-1:0] read_state;
  logic        [READ_ENTRIES-1:0] read_watched;
  logic                           read_answer;
  logic        [READ_ENTRIES-1:0] reads_out;

  assign read_answer = r_xfer && read_state[r_xfer_id] == READ_SENT;

  always_comb begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      reads_out[e] = read_watched[e]
                     && (read_state[e] == READ_LOADED || read_state[e] == READ_SENT);
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < READ_ENTRIES; e++) begin
      if (!rst_n) begin
        read_state[e] <= READ_FREE;
      end else if (axi.ar_load && axi.ar_id == READ_ID_W'(e)) begin
        read_state[e]   <= READ_LOADED;
        read_watched[e] <= axi.ar_line == watch_line;
      end else if (ar_xfer && ar_xfer_id == READ_ID_W'(e)) begin
        read_state[e] <= READ_SENT;
      end else if (read_answer && r_xfer_id == READ_ID_W'(e)) begin
        read_state[e] <= READ_ANSWERED;
      end else if (axi.r_valid && axi.r_id == READ_ID_W'(e)) begin
        read_state[e] <= READ_FREE;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of the writes
  // ---------------------------------------------------------------------------
  // Writes are answered in order. A write is unacknowledged from its AW load
  // to the B that answers it, and a B answers only a write whose AW
  // transferred in an earlier cycle. The shadow keeps, oldest first, whether
  // each unacknowledged write is to the watched line.
  logic [WRITE_ENTRIES-1:0] write_watched;
  logic [WRITE_COUNT_W-1:0] write_count;
  logic [WRITE_COUNT_W-1:0] write_sent;
  logic                     write_answer;
  logic [WRITE_ENTRIES-1:0] writes_out;

  assign write_answer = b_xfer && axi_bid == WRITE_ID && write_sent != '0;

  always_comb begin
    for (int k = 0; k < WRITE_ENTRIES; k++) begin
      writes_out[k] = write_watched[k] && WRITE_COUNT_W'(k) < write_count;
    end
  end

  always_ff @(posedge clk) begin
    logic [WRITE_ENTRIES-1:0] kept;
    logic [WRITE_COUNT_W-1:0] kept_count;
    if (!rst_n) begin
      write_count <= '0;
      write_sent  <= '0;
    end else begin
      kept       = write_answer ? write_watched >> 1 : write_watched;
      kept_count = write_count - WRITE_COUNT_W'(write_answer);
      if (axi.aw_load) begin
        kept[WRITE_IDX_W'(kept_count)] = axi.aw_line == watch_line;
      end
      write_watched <= kept;
      write_count   <= kept_count + WRITE_COUNT_W'(axi.aw_load);
      write_sent    <= write_sent + WRITE_COUNT_W'(aw_xfer) - WRITE_COUNT_W'(write_answer);
    end
  end

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // The subordinate is free: it may send R and B for any ID in any cycle, and
  // the manager must sort out the stray ones. The watched line is fixed. A
  // load line is offered only while one of the lowest USED_READS read IDs is
  // free, and a store line only while fewer than USED_WRITES writes are
  // unacknowledged.
  logic [LINE_W-1:0] watch_q;
  logic              reads_used;

  always_ff @(posedge clk) watch_q <= watch_line;

  always_comb begin
    reads_used = 1'b1;
    for (int e = 0; e < USED_READS; e++) begin
      if (read_state[e] == READ_FREE) reads_used = 1'b0;
    end
  end

  always_comb begin
    if (started) assume (watch_line == watch_q);
    if (rst_n && line_valid) begin
      if (line_store) assume (u_tracker.write_count_q < WRITE_COUNT_W'(USED_WRITES));
      else assume (!reads_used);
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // Hazard rule on the watched line, at the load and at the transfer
      if (axi.ar_load && axi.ar_line == watch_line) assert (writes_out == '0);
      if (ar_xfer && ar_watched) assert (writes_out == '0);
      if (axi.aw_load && axi.aw_line == watch_line) assert (reads_out == '0);
      if (aw_xfer && aw_watched) assert (reads_out == '0);

      // Read ID ownership
      if (axi.ar_load) assert (read_state[axi.ar_id] == READ_FREE);
      if (ar_xfer) assert (read_state[ar_xfer_id] == READ_LOADED);
      assert (events.r_stray == (r_xfer && !read_answer));
      if (axi.r_valid) assert (read_state[axi.r_id] == READ_ANSWERED);
      for (int e = 0; e < READ_ENTRIES; e++) begin
        assert (u_tracker.read_valid_q[e] == (read_state[e] != READ_FREE));
      end

      // B intake agrees with the write shadow
      assert (events.b_stray == (b_xfer && !write_answer));
    end
  end

  // ---------------------------------------------------------------------------
  // Invariants
  // ---------------------------------------------------------------------------
  // The two tables never hold the watched line at once
  logic [WRITE_IDX_W-1:0] oldest;
  logic                   table_read_watched;
  logic                   table_write_watched;

  assign oldest = u_tracker.write_head_q + WRITE_IDX_W'(u_axi.b_valid_q);

  always_comb begin
    table_read_watched  = 1'b0;
    table_write_watched = 1'b0;
    for (int e = 0; e < READ_ENTRIES; e++) begin
      if (u_tracker.read_valid_q[e] && u_tracker.read_line_q[e] == watch_line) begin
        table_read_watched = 1'b1;
      end
    end
    for (int e = 0; e < WRITE_ENTRIES; e++) begin
      if (u_tracker.write_valid_q[e] && u_tracker.write_line_q[e] == watch_line) begin
        table_write_watched = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int e = 0; e < READ_ENTRIES; e++) begin
        if (e >= USED_READS) assert (read_state[e] == READ_FREE);
        assert ((read_state[e] == READ_LOADED)
                == (u_axi.ar_valid_q && u_axi.ar_id_q == READ_ID_W'(e)));
        assert ((read_state[e] == READ_ANSWERED)
                == (u_axi.r_valid_q && u_axi.r_id_q == READ_ID_W'(e)));
        if (read_state[e] != READ_FREE) begin
          assert (u_tracker.read_issued_q[e] == (read_state[e] != READ_LOADED));
          assert (read_watched[e] == (u_tracker.read_line_q[e] == watch_line));
        end
      end
      if (u_axi.ar_valid_q) assert (u_axi.ar_line_q == u_tracker.read_line_q[u_axi.ar_id_q]);

      assert (!(table_read_watched && table_write_watched));
      assert (u_tracker.write_count_q <= WRITE_COUNT_W'(WRITE_ENTRIES));
      assert (int'(u_tracker.write_count_q) == int'(write_count) + int'(u_axi.b_valid_q));
      assert (u_axi.aw_count_q == write_sent);
      assert (int'(write_count) == int'(write_sent) + int'(u_axi.aw_valid_q));
      assert (WRITE_IDX_W'(u_tracker.write_tail_q - u_tracker.write_head_q)
              == u_tracker.write_count_q[WRITE_IDX_W-1:0]);
      for (int k = 0; k < WRITE_ENTRIES; k++) begin
        assert (u_tracker.write_valid_q[WRITE_IDX_W'(u_tracker.write_head_q + k)]
                == (WRITE_COUNT_W'(k) < u_tracker.write_count_q));
        if (WRITE_COUNT_W'(k) < write_count) begin
          assert (write_watched[k]
                  == (u_tracker.write_line_q[WRITE_IDX_W'(oldest + k)] == watch_line));
        end
      end
      if (u_axi.aw_valid_q) begin
        assert (u_axi.aw_line_q == u_tracker.write_line_q[WRITE_IDX_W'(u_tracker.write_tail_q - 1)]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (events.hazard_stall && line_store && line_line == watch_line);
      cover (events.hazard_stall && !line_store && line_line == watch_line);
      cover (events.r_stray && read_state[r_xfer_id] == READ_ANSWERED);
      cover (axi.ar_load && axi.ar_id == READ_ID_W'(1) && axi.ar_line == watch_line
             && u_tracker.read_issued_q[0]);
      cover (events.b_stray && write_count != '0);
    end
  end

endmodule
