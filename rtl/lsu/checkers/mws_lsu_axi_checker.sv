// =============================================================================
// mws_lsu_axi_checker.sv
// Assertions on the AXI4 manager port and intake
// =============================================================================

module mws_lsu_axi_checker
  import mws_lsu_pkg::*;
#(
    localparam int unsigned AW_COUNT_W = $clog2(WRITE_ENTRIES) + 1
) (
    input logic clk,
    input logic rst_n,

    // AXI4 write address
    input logic                  axi_awvalid,
    input logic                  axi_awready,
    input logic [  AXI_ID_W-1:0] axi_awid,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic [           7:0] axi_awlen,
    input logic [           2:0] axi_awsize,
    input logic [           1:0] axi_awburst,
    input logic                  axi_awlock,
    input logic [           3:0] axi_awcache,
    input logic [           2:0] axi_awprot,
    input logic [           3:0] axi_awqos,

    // AXI4 write data
    input logic                  axi_wvalid,
    input logic                  axi_wready,
    input logic [AXI_DATA_W-1:0] axi_wdata,
    input logic [AXI_STRB_W-1:0] axi_wstrb,
    input logic                  axi_wlast,

    // AXI4 write response
    input logic                axi_bvalid,
    input logic                axi_bready,
    input logic [AXI_ID_W-1:0] axi_bid,
    input logic [         1:0] axi_bresp,

    // AXI4 read address
    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [  AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic [           7:0] axi_arlen,
    input logic [           2:0] axi_arsize,
    input logic [           1:0] axi_arburst,
    input logic                  axi_arlock,
    input logic [           3:0] axi_arcache,
    input logic [           2:0] axi_arprot,
    input logic [           3:0] axi_arqos,

    // AXI4 read data
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic [AXI_DATA_W-1:0] axi_rdata,
    input logic [           1:0] axi_rresp,

    // Line tracker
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

    // Events
    input logic line_read,
    input logic line_write,
    input logic r_stray,
    input logic b_stray,
    input logic axi_busy,

    // Internal state
    input logic [AW_COUNT_W-1:0] aw_count_q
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

  function automatic logic failed(logic [1:0] resp);
    return (resp == RESP_SLVERR) || (resp == RESP_DECERR);
  endfunction

  logic ar_xfer;
  logic aw_xfer;
  logic r_xfer;
  logic b_xfer;
  logic r_accept;
  logic b_accept;

  assign ar_xfer = axi_arvalid && axi_arready;
  assign aw_xfer = axi_awvalid && axi_awready;
  assign r_xfer = axi_rvalid && axi_rready;
  assign b_xfer = axi_bvalid && axi_bready;

  // An R for the entry whose R sits in the intake register is a repeat
  assign r_accept = r_xfer && read_issued[READ_ID_W'(axi_rid)]
                    && !(r_valid && (r_id == READ_ID_W'(axi_rid)));
  assign b_accept = b_xfer && (axi_bid == WRITE_ID) && (aw_count_q != '0);

  // ===========================================================================
  // Reset
  // ===========================================================================
  // Checked in reset, so not disabled by it
  a_reset_quiet :
  assert property (!rst_n |-> !axi_arvalid && !axi_awvalid && !axi_wvalid && !axi_rready
                   && !axi_bready)
  else $error("axi: valid or ready high in reset");

  a_ready_high :
  assert property (disable iff (!rst_n || !rst_n_q) rst_n |-> axi_rready && axi_bready)
  else $error("axi: RREADY or BREADY low outside reset");

  a_reset_state :
  assert property (disable iff (!rst_n || !rst_n_q) $rose(
      rst_n
  ) |-> !axi_arvalid && !axi_awvalid && !axi_wvalid && !r_valid && !b_valid && aw_count_q == '0)
  else $error("axi: state left over from before reset");

  // ===========================================================================
  // Read address
  // ===========================================================================
  a_ar_hold :
  assert property (disable iff (!rst_n || !rst_n_q) axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      {
        axi_arid,
        axi_araddr,
        axi_arlen,
        axi_arsize,
        axi_arburst,
        axi_arlock,
        axi_arcache,
        axi_arprot,
        axi_arqos
      }
  ))
  else $error("axi: AR dropped or changed before ARREADY");

  a_ar_const :
  assert property (disable iff (!rst_n || !rst_n_q) axi_arvalid |-> axi_arlen == AXI_LEN && axi_arsize == AXI_SIZE
                   && axi_arburst == AXI_BURST && axi_arlock == AXI_LOCK
                   && axi_arcache == AXI_CACHE && axi_arprot == AXI_PROT && axi_arqos == AXI_QOS
                   && axi_araddr[5:0] == '0)
  else $error("axi: AR attributes or alignment wrong");

  a_ar_load_free :
  assert property (disable iff (!rst_n || !rst_n_q) ar_load |-> ar_free)
  else $error("axi: AR register loaded while occupied");

  a_ar_free :
  assert property (disable iff (!rst_n || !rst_n_q) ar_free == (!axi_arvalid || axi_arready))
  else $error("axi: ar_free disagrees with the AR register");

  a_ar_loaded :
  assert property (disable iff (!rst_n || !rst_n_q) ar_load |=> axi_arvalid && axi_arid == AXI_ID_W'($past(
      ar_id
  )) && axi_araddr == line_byte_addr(
      $past(ar_line)
  ))
  else $error("axi: AR not raised with the loaded ID and line");

  a_ar_no_extra :
  assert property (disable iff (!rst_n || !rst_n_q) !ar_load && !(axi_arvalid && !axi_arready) |=> !axi_arvalid)
  else $error("axi: AR raised without a load");

  a_ar_sent :
  assert property (disable iff (!rst_n || !rst_n_q) ar_sent == ar_xfer && line_read == ar_xfer
                   && (!ar_xfer || AXI_ID_W'(ar_sent_id) == axi_arid))
  else $error("axi: AR transfer report wrong");

  // ===========================================================================
  // Write address and data
  // ===========================================================================
  a_aw_hold :
  assert property (disable iff (!rst_n || !rst_n_q) axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      {
        axi_awid,
        axi_awaddr,
        axi_awlen,
        axi_awsize,
        axi_awburst,
        axi_awlock,
        axi_awcache,
        axi_awprot,
        axi_awqos
      }
  ))
  else $error("axi: AW dropped or changed before AWREADY");

  a_w_hold :
  assert property (disable iff (!rst_n || !rst_n_q) axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      {axi_wdata, axi_wstrb, axi_wlast}
  ))
  else $error("axi: W dropped or changed before WREADY");

  a_aw_const :
  assert property (disable iff (!rst_n || !rst_n_q) axi_awvalid |-> axi_awid == WRITE_ID && axi_awlen == AXI_LEN
                   && axi_awsize == AXI_SIZE && axi_awburst == AXI_BURST
                   && axi_awlock == AXI_LOCK && axi_awcache == AXI_CACHE
                   && axi_awprot == AXI_PROT && axi_awqos == AXI_QOS && axi_awaddr[5:0] == '0)
  else $error("axi: AW attributes or alignment wrong");

  a_w_last :
  assert property (disable iff (!rst_n || !rst_n_q) axi_wvalid |-> axi_wlast)
  else $error("axi: WLAST low on a single-beat write");

  a_aw_load_free :
  assert property (disable iff (!rst_n || !rst_n_q) aw_load |-> aw_free)
  else $error("axi: AW and W registers loaded while occupied");

  a_aw_free :
  assert property (disable iff (!rst_n || !rst_n_q) aw_free == ((!axi_awvalid || axi_awready)
                                                    && (!axi_wvalid || axi_wready)))
  else $error("axi: aw_free disagrees with the AW and W registers");

  a_aw_loaded :
  assert property (disable iff (!rst_n || !rst_n_q) aw_load |=> axi_awvalid && axi_wvalid
                   && axi_awaddr == line_byte_addr(
      $past(aw_line)
  ) && axi_wdata == $past(
      w_data
  ) && axi_wstrb == word_to_byte_strobe(
      $past(w_strobe)
  ))
  else $error("axi: AW and W not raised with the loaded line, data and strobe");

  a_aw_no_extra :
  assert property (disable iff (!rst_n || !rst_n_q) !aw_load && !(axi_awvalid && !axi_awready) |=> !axi_awvalid)
  else $error("axi: AW raised without a load");

  a_w_no_extra :
  assert property (disable iff (!rst_n || !rst_n_q) !aw_load && !(axi_wvalid && !axi_wready) |=> !axi_wvalid)
  else $error("axi: W raised without a load");

  a_line_write :
  assert property (disable iff (!rst_n || !rst_n_q) line_write == aw_xfer)
  else $error("axi: line write event disagrees with the AW transfer");

  // ===========================================================================
  // Read data intake
  // ===========================================================================
  a_r_accept :
  assert property (disable iff (!rst_n || !rst_n_q) r_accept |=> r_valid && r_id == READ_ID_W'($past(
      axi_rid
  )) && r_data == $past(
      axi_rdata
  ) && r_error == failed(
      $past(axi_rresp)
  ))
  else $error("axi: accepted R not presented in the next cycle");

  a_r_pulse :
  assert property (disable iff (!rst_n || !rst_n_q) !r_accept |=> !r_valid)
  else $error("axi: R presented without an accepted transfer");

  a_r_stray :
  assert property (disable iff (!rst_n || !rst_n_q) r_stray == (r_xfer && !r_accept))
  else $error("axi: stray R flag wrong for ID %0d", axi_rid);

  // ===========================================================================
  // Write response intake
  // ===========================================================================
  a_count_range :
  assert property (disable iff (!rst_n || !rst_n_q) aw_count_q <= AW_COUNT_W'(WRITE_ENTRIES))
  else $error("axi: %0d writes unanswered, above the write queue", aw_count_q);

  a_count_step :
  assert property (disable iff (!rst_n || !rst_n_q) ##1 int'(aw_count_q) == int'($past(
      aw_count_q
  )) + int'($past(
      aw_xfer
  )) - int'($past(
      b_accept
  )))
  else $error("axi: unanswered write count does not follow AW and B");

  a_b_accept :
  assert property (disable iff (!rst_n || !rst_n_q) b_accept |=> b_valid && b_error == failed($past(axi_bresp)))
  else $error("axi: accepted B not presented in the next cycle");

  a_b_pulse :
  assert property (disable iff (!rst_n || !rst_n_q) !b_accept |=> !b_valid)
  else $error("axi: B presented without an accepted transfer");

  a_b_stray :
  assert property (disable iff (!rst_n || !rst_n_q) b_stray == (b_xfer && !b_accept))
  else $error("axi: stray B flag wrong");

  // ===========================================================================
  // Read ID ownership and line hazards at the port
  // ===========================================================================
  // The reference follows each read ID from its AR load to the R that answers
  // it and the cycle in which the tracker applies that R, and keeps the
  // unacknowledged writes oldest first. A B answers the oldest write whose AW
  // transferred in an earlier cycle.
  typedef enum logic [1:0] {
    READ_FREE,
    READ_LOADED,
    READ_SENT,
    READ_ANSWERED
  } read_state_e;

  read_state_e [ READ_ENTRIES-1:0]              ref_read_state;
  logic        [ READ_ENTRIES-1:0][LINE_W-1:0] ref_read_line;
  logic        [WRITE_ENTRIES-1:0][LINE_W-1:0] ref_write_line;
  int                                           ref_write_count;
  int                                           ref_write_sent;
  logic                                         ref_r_answer;
  logic                                         ref_b_answer;
  logic        [ READ_ENTRIES-1:0]              ref_issued;

  assign ref_r_answer = r_xfer && ref_read_state[READ_ID_W'(axi_rid)] == READ_SENT;
  assign ref_b_answer = b_xfer && axi_bid == WRITE_ID && ref_write_sent != 0;

  always_comb begin
    for (int id = 0; id < READ_ENTRIES; id++) begin
      ref_issued[id] = ref_read_state[id] == READ_SENT || ref_read_state[id] == READ_ANSWERED;
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < READ_ENTRIES; id++) begin
      if (!rst_n) begin
        ref_read_state[id] <= READ_FREE;
      end else if (ar_load && ar_id == READ_ID_W'(id)) begin
        ref_read_state[id] <= READ_LOADED;
        ref_read_line[id]  <= ar_line;
      end else if (ar_xfer && READ_ID_W'(axi_arid) == READ_ID_W'(id)) begin
        ref_read_state[id] <= READ_SENT;
      end else if (ref_r_answer && READ_ID_W'(axi_rid) == READ_ID_W'(id)) begin
        ref_read_state[id] <= READ_ANSWERED;
      end else if (r_valid && r_id == READ_ID_W'(id)) begin
        ref_read_state[id] <= READ_FREE;
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [WRITE_ENTRIES-1:0][LINE_W-1:0] kept;
    int                                   kept_count;
    if (!rst_n) begin
      ref_write_count <= 0;
      ref_write_sent  <= 0;
    end else begin
      kept       = ref_b_answer ? ref_write_line >> LINE_W : ref_write_line;
      kept_count = ref_write_count - int'(ref_b_answer);
      if (aw_load && kept_count < WRITE_ENTRIES) begin
        kept[kept_count] = aw_line;
      end
      ref_write_line  <= kept;
      ref_write_count <= kept_count + int'(aw_load);
      ref_write_sent  <= ref_write_sent + int'(aw_xfer) - int'(ref_b_answer);
    end
  end

  function automatic logic read_holds(logic [LINE_W-1:0] line);
    for (int id = 0; id < READ_ENTRIES; id++) begin
      if ((ref_read_state[id] == READ_LOADED || ref_read_state[id] == READ_SENT)
          && ref_read_line[id] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic write_holds(logic [LINE_W-1:0] line);
    for (int k = 0; k < WRITE_ENTRIES; k++) begin
      if (k < ref_write_count && ref_write_line[k] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  a_id_load_free :
  assert property (disable iff (!rst_n || !rst_n_q) ar_load |-> ref_read_state[ar_id] == READ_FREE)
  else $error("axi: read ID %0d loaded while it is still in use", ar_id);

  a_id_sent_once :
  assert property (disable iff (!rst_n || !rst_n_q) ar_xfer |->
                   ref_read_state[READ_ID_W'(axi_arid)] == READ_LOADED)
  else $error("axi: AR for read ID %0d, which is outstanding or not loaded", axi_arid);

  a_id_r_owned :
  assert property (disable iff (!rst_n || !rst_n_q) r_stray == (r_xfer && !ref_r_answer))
  else $error("axi: R for ID %0d taken %0b, outstanding %0b", axi_rid, !r_stray, ref_r_answer);

  a_id_freed_once :
  assert property (disable iff (!rst_n || !rst_n_q) r_valid |->
                   ref_read_state[r_id] == READ_ANSWERED)
  else $error("axi: read ID %0d freed without one R answering it", r_id);

  a_id_issued :
  assert property (disable iff (!rst_n || !rst_n_q) read_issued == ref_issued)
  else $error("axi: issued read IDs disagree with the transfers");

  a_b_owned :
  assert property (disable iff (!rst_n || !rst_n_q) b_stray == (b_xfer && !ref_b_answer))
  else $error("axi: B taken %0b with %0d writes sent and unanswered", !b_stray, ref_write_sent);

  a_ar_hazard :
  assert property (disable iff (!rst_n || !rst_n_q) ar_load |-> !write_holds(ar_line))
  else $error("axi: AR loaded for line %h with an unacknowledged write", ar_line);

  a_ar_sent_hazard :
  assert property (disable iff (!rst_n || !rst_n_q) ar_xfer |->
                   !write_holds(axi_araddr[AXI_ADDR_W-1:6]))
  else $error("axi: AR sent for line %h with an unacknowledged write", axi_araddr[AXI_ADDR_W-1:6]);

  a_aw_hazard :
  assert property (disable iff (!rst_n || !rst_n_q) aw_load |-> !read_holds(aw_line))
  else $error("axi: AW loaded for line %h with an outstanding read", aw_line);

  a_aw_sent_hazard :
  assert property (disable iff (!rst_n || !rst_n_q) aw_xfer |->
                   !read_holds(axi_awaddr[AXI_ADDR_W-1:6]))
  else $error("axi: AW sent for line %h with an outstanding read", axi_awaddr[AXI_ADDR_W-1:6]);

  // ===========================================================================
  // Events
  // ===========================================================================
  a_busy :
  assert property (disable iff (!rst_n || !rst_n_q) axi_busy == (axi_arvalid || axi_awvalid || axi_wvalid
                                                     || r_valid || b_valid || aw_count_q != '0))
  else $error("axi: busy flag %0b disagrees with the state", axi_busy);

endmodule

bind mws_lsu_axi mws_lsu_axi_checker u_axi_checker (
    .*,
    .ar_load    (axi.ar_load),
    .ar_id      (axi.ar_id),
    .ar_line    (axi.ar_line),
    .ar_free    (axi.ar_free),
    .aw_load    (axi.aw_load),
    .aw_line    (axi.aw_line),
    .w_strobe   (axi.w_strobe),
    .w_data     (axi.w_data),
    .aw_free    (axi.aw_free),
    .ar_sent    (axi.ar_sent),
    .ar_sent_id (axi.ar_sent_id),
    .read_issued(axi.read_issued),
    .r_valid    (axi.r_valid),
    .r_id       (axi.r_id),
    .r_data     (axi.r_data),
    .r_error    (axi.r_error),
    .b_valid    (axi.b_valid),
    .b_error    (axi.b_error),
    .line_read  (events.line_read),
    .line_write (events.line_write),
    .r_stray    (events.r_stray),
    .b_stray    (events.b_stray),
    .axi_busy   (events.axi_busy)
);
