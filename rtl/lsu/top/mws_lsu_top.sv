// =============================================================================
// mws_lsu_top.sv
// Malvasia-LSU top with flat ports
// =============================================================================

module mws_lsu_top
  import mws_lsu_pkg::*;
(
    // Clock and reset
    input logic clk,
    input logic rst_n,

    // Core request
    input  logic                  lsu_req_valid,
    output logic                  lsu_req_ready,
    input  logic                  lsu_req_store,
    input  logic [LOAD_TAG_W-1:0] lsu_req_tag,
    input  logic [    WARP_W-1:0] lsu_req_warp,
    input  logic [      PC_W-1:0] lsu_req_pc,
    input  logic [ NUM_LANES-1:0] lsu_req_mask,
    input  logic [     IMM_W-1:0] lsu_req_imm,
    input  logic [     VEC_W-1:0] lsu_req_addr,
    input  logic [     VEC_W-1:0] lsu_req_data,

    // Core response
    output logic                  lsu_rsp_valid,
    input  logic                  lsu_rsp_ready,
    output logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    output logic [     VEC_W-1:0] lsu_rsp_data,
    output logic                  lsu_rsp_error,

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
    input  logic                  axi_rlast,

    // APB4 control port
    input  logic                    apb_psel,
    input  logic                    apb_penable,
    input  logic                    apb_pwrite,
    input  logic [  APB_ADDR_W-1:0] apb_paddr,
    input  logic [  APB_DATA_W-1:0] apb_pwdata,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb,
    input  logic [             2:0] apb_pprot,
    output logic [  APB_DATA_W-1:0] apb_prdata,
    output logic                    apb_pready,
    output logic                    apb_pslverr,

    // Status
    output logic irq,
    output logic idle
);

  // ---------------------------------------------------------------------------
  // Unit links
  // ---------------------------------------------------------------------------
  mws_lsu_cfg_if   cfg ();
  mws_lsu_spart_if spart ();
  mws_lsu_gpart_if gpart ();
  mws_lsu_open_if  open ();
  mws_lsu_pass_if  pass ();
  mws_lsu_sfill_if sfill ();
  mws_lsu_line_if  line ();
  mws_lsu_axi_if   axi ();
  mws_lsu_gfill_if gfill ();
  mws_lsu_event_if events ();

  // ---------------------------------------------------------------------------
  // Request stage
  // ---------------------------------------------------------------------------
  mws_lsu_request u_request (
      .clk          (clk),
      .rst_n        (rst_n),
      .lsu_req_valid(lsu_req_valid),
      .lsu_req_ready(lsu_req_ready),
      .lsu_req_store(lsu_req_store),
      .lsu_req_tag  (lsu_req_tag),
      .lsu_req_warp (lsu_req_warp),
      .lsu_req_pc   (lsu_req_pc),
      .lsu_req_mask (lsu_req_mask),
      .lsu_req_imm  (lsu_req_imm),
      .lsu_req_addr (lsu_req_addr),
      .lsu_req_data (lsu_req_data),
      .cfg          (cfg.request),
      .spart        (spart.source),
      .gpart        (gpart.source),
      .open         (open.request),
      .events       (events.request)
  );

  // ---------------------------------------------------------------------------
  // Shared path
  // ---------------------------------------------------------------------------
  mws_lsu_bank_sched u_bank_sched (
      .clk   (clk),
      .rst_n (rst_n),
      .spart (spart.sink),
      .pass  (pass.sched),
      .events(events.sched)
  );

  mws_lsu_smem u_smem (
      .clk   (clk),
      .rst_n (rst_n),
      .pass  (pass.memory),
      .sfill (sfill.memory),
      .events(events.smem)
  );

  // ---------------------------------------------------------------------------
  // Global path
  // ---------------------------------------------------------------------------
  mws_lsu_coalescer u_coalescer (
      .clk   (clk),
      .rst_n (rst_n),
      .gpart (gpart.sink),
      .line  (line.source),
      .events(events.coalescer)
  );

  mws_lsu_tracker u_tracker (
      .clk   (clk),
      .rst_n (rst_n),
      .line  (line.sink),
      .axi   (axi.tracker),
      .gfill (gfill.tracker),
      .events(events.tracker)
  );

  mws_lsu_axi u_axi (
      .clk        (clk),
      .rst_n      (rst_n),
      .axi        (axi.manager),
      .events     (events.axi),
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
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast)
  );

  // ---------------------------------------------------------------------------
  // Load assembly and response
  // ---------------------------------------------------------------------------
  mws_lsu_assembly u_assembly (
      .clk          (clk),
      .rst_n        (rst_n),
      .open         (open.assembly),
      .sfill        (sfill.assembly),
      .gfill        (gfill.assembly),
      .events       (events.assembly),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_ready(lsu_rsp_ready),
      .lsu_rsp_tag  (lsu_rsp_tag),
      .lsu_rsp_data (lsu_rsp_data),
      .lsu_rsp_error(lsu_rsp_error)
  );

  // ---------------------------------------------------------------------------
  // Control and status
  // ---------------------------------------------------------------------------
  mws_lsu_csr u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg.csr),
      .events     (events.csr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_paddr  (apb_paddr),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_prdata (apb_prdata),
      .apb_pready (apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .idle       (idle)
  );

endmodule
