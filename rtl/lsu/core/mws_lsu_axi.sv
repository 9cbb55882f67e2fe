// =============================================================================
// mws_lsu_axi.sv
// AXI4 manager channel registers and response intake
// =============================================================================

module mws_lsu_axi
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    mws_lsu_axi_if.manager axi,
    mws_lsu_event_if.axi   events,

    // AXI4 write address
    output logic                  axi_awvalid,
    input  logic                  axi_awready,
    output logic [  AXI_ID_W-1:0] axi_awid,
    output logic [AXI_ADDR_W-1:0] axi_awaddr,
    output logic [           7:0] axi_awlen,
    output logic [           2:0] axi_awsize,
    output logic [           1:0] axi_awburst,
    output logic                  axi_awlock,
    output logic [           3:0] axi_awcache,
    output logic [           2:0] axi_awprot,
    output logic [           3:0] axi_awqos,

    // AXI4 write data
    output logic                  axi_wvalid,
    input  logic                  axi_wready,
    output logic [AXI_DATA_W-1:0] axi_wdata,
    output logic [AXI_STRB_W-1:0] axi_wstrb,
    output logic                  axi_wlast,

    // AXI4 write response
    input  logic                axi_bvalid,
    output logic                axi_bready,
    input  logic [AXI_ID_W-1:0] axi_bid,
    input  logic [         1:0] axi_bresp,

    // AXI4 read address
    output logic                  axi_arvalid,
    input  logic                  axi_arready,
    output logic [  AXI_ID_W-1:0] axi_arid,
    output logic [AXI_ADDR_W-1:0] axi_araddr,
    output logic [           7:0] axi_arlen,
    output logic [           2:0] axi_arsize,
    output logic [           1:0] axi_arburst,
    output logic                  axi_arlock,
    output logic [           3:0] axi_arcache,
    output logic [           2:0] axi_arprot,
    output logic [           3:0] axi_arqos,

    // AXI4 read data
    input  logic                  axi_rvalid,
    output logic                  axi_rready,
    input  logic [  AXI_ID_W-1:0] axi_rid,
    input  logic [AXI_DATA_W-1:0] axi_rdata,
    input  logic [           1:0] axi_rresp,
    // Every read is a single beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  axi_rlast
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned AW_COUNT_W = $clog2(WRITE_ENTRIES) + 1;

  // ---------------------------------------------------------------------------
  // Read address
  // ---------------------------------------------------------------------------
  logic                 ar_valid_q;
  logic [READ_ID_W-1:0] ar_id_q;
  logic [   LINE_W-1:0] ar_line_q;
  logic                 ar_sent;

  assign ar_sent = axi_arvalid && axi_arready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (axi.ar_load) begin
      ar_valid_q <= 1'b1;
    end else if (ar_sent) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.ar_load) begin
      ar_id_q   <= axi.ar_id;
      ar_line_q <= axi.ar_line;
    end
  end

  assign axi_arvalid    = rst_n && ar_valid_q;
  assign axi_arid       = AXI_ID_W'(ar_id_q);
  assign axi_araddr     = line_byte_addr(ar_line_q);
  assign axi_arlen      = AXI_LEN;
  assign axi_arsize     = AXI_SIZE;
  assign axi_arburst    = AXI_BURST;
  assign axi_arlock     = AXI_LOCK;
  assign axi_arcache    = AXI_CACHE;
  assign axi_arprot     = AXI_PROT;
  assign axi_arqos      = AXI_QOS;

  assign axi.ar_free    = !ar_valid_q || axi_arready;
  assign axi.ar_sent    = ar_sent;
  assign axi.ar_sent_id = ar_id_q;

  // ---------------------------------------------------------------------------
  // Write address and data
  // ---------------------------------------------------------------------------
  // AW and W load together and may transfer in either order.
  logic                  aw_valid_q;
  logic                  w_valid_q;
  logic [    LINE_W-1:0] aw_line_q;
  logic [LINE_WORDS-1:0] w_strobe_q;
  logic [     VEC_W-1:0] w_data_q;
  logic                  aw_sent;
  logic                  w_sent;

  assign aw_sent = axi_awvalid && axi_awready;
  assign w_sent  = axi_wvalid && axi_wready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else if (axi.aw_load) begin
      aw_valid_q <= 1'b1;
      w_valid_q  <= 1'b1;
    end else begin
      if (aw_sent) begin
        aw_valid_q <= 1'b0;
      end
      if (w_sent) begin
        w_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axi.aw_load) begin
      aw_line_q  <= axi.aw_line;
      w_strobe_q <= axi.w_strobe;
      w_data_q   <= axi.w_data;
    end
  end

  assign axi_awvalid = rst_n && aw_valid_q;
  assign axi_awid    = WRITE_ID;
  assign axi_awaddr  = line_byte_addr(aw_line_q);
  assign axi_awlen   = AXI_LEN;
  assign axi_awsize  = AXI_SIZE;
  assign axi_awburst = AXI_BURST;
  assign axi_awlock  = AXI_LOCK;
  assign axi_awcache = AXI_CACHE;
  assign axi_awprot  = AXI_PROT;
  assign axi_awqos   = AXI_QOS;

  assign axi_wvalid  = rst_n && w_valid_q;
  assign axi_wdata   = w_data_q;
  assign axi_wstrb   = word_to_byte_strobe(w_strobe_q);
  assign axi_wlast   = 1'b1;

  assign axi.aw_free = (!aw_valid_q || axi_awready) && (!w_valid_q || axi_wready);

  // ---------------------------------------------------------------------------
  // Read data intake
  // ---------------------------------------------------------------------------
  // An R for the ID held in the intake register is refused even though the
  // tracker still shows that entry as issued in this cycle, because the entry
  // has already taken its only beat.
  logic                 r_take;
  logic                 r_accept;
  logic                 r_valid_q;
  logic [READ_ID_W-1:0] r_id_q;
  logic [    VEC_W-1:0] r_data_q;
  logic                 r_error_q;
  logic [READ_ID_W-1:0] rid;

  assign axi_rready = rst_n;
  assign rid        = READ_ID_W'(axi_rid);
  assign r_take     = axi_rvalid && axi_rready;
  assign r_accept   = r_take && axi.read_issued[rid] && !(r_valid_q && (r_id_q == rid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (r_accept) begin
      r_id_q    <= rid;
      r_data_q  <= axi_rdata;
      r_error_q <= (axi_rresp == RESP_SLVERR) || (axi_rresp == RESP_DECERR);
    end
  end

  assign axi.r_valid = r_valid_q;
  assign axi.r_id    = r_id_q;
  assign axi.r_data  = r_data_q;
  assign axi.r_error = r_error_q;

  // ---------------------------------------------------------------------------
  // Write response intake
  // ---------------------------------------------------------------------------
  logic                  b_take;
  logic                  b_accept;
  logic                  b_valid_q;
  logic                  b_error_q;
  logic [AW_COUNT_W-1:0] aw_count_q;

  assign axi_bready = rst_n;
  assign b_take     = axi_bvalid && axi_bready;
  assign b_accept   = b_take && (axi_bid == WRITE_ID) && (aw_count_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count_q <= '0;
    end else begin
      aw_count_q <= aw_count_q + AW_COUNT_W'(aw_sent) - AW_COUNT_W'(b_accept);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= b_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (b_accept) begin
      b_error_q <= (axi_bresp == RESP_SLVERR) || (axi_bresp == RESP_DECERR);
    end
  end

  assign axi.b_valid = b_valid_q;
  assign axi.b_error = b_error_q;

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  assign events.line_read = ar_sent;
  assign events.line_write = aw_sent;
  assign events.r_stray = r_take && !r_accept;
  assign events.b_stray = b_take && !b_accept;
  assign events.axi_busy   = ar_valid_q || aw_valid_q || w_valid_q || r_valid_q || b_valid_q
                             || (aw_count_q != '0);

endmodule
