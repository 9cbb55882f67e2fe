// =============================================================================
// mws_lsu_csr_ports.sv
// Registers with their buses as plain ports
// =============================================================================

module mws_lsu_csr_ports
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shared-memory window
    output logic                   smem_en,
    output logic [SMEM_BASE_W-1:0] smem_base,

    // Events
    input logic              load_taken,
    input logic              store_taken,
    input logic              req_stall,
    input logic              request_busy,
    input logic              pass,
    input logic              conflict_pass,
    input logic              sched_busy,
    input logic              smem_busy,
    input logic              coalescer_busy,
    input logic              hazard_stall,
    input logic              table_stall,
    input logic              tracker_busy,
    input logic              write_done,
    input logic              write_error,
    input logic [LINE_W-1:0] write_line,
    input logic [WARP_W-1:0] write_warp,
    input logic [  PC_W-1:0] write_pc,
    input logic              line_read,
    input logic              line_write,
    input logic              r_stray,
    input logic              b_stray,
    input logic              axi_busy,
    input logic              assembly_busy,

    // APB4 slave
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
  // Buses
  // ---------------------------------------------------------------------------
  mws_lsu_cfg_if cfg_bus ();
  mws_lsu_event_if event_bus ();

  assign event_bus.load_taken     = load_taken;
  assign event_bus.store_taken    = store_taken;
  assign event_bus.req_stall      = req_stall;
  assign event_bus.request_busy   = request_busy;
  assign event_bus.pass           = pass;
  assign event_bus.conflict_pass  = conflict_pass;
  assign event_bus.sched_busy     = sched_busy;
  assign event_bus.smem_busy      = smem_busy;
  assign event_bus.coalescer_busy = coalescer_busy;
  assign event_bus.hazard_stall   = hazard_stall;
  assign event_bus.table_stall    = table_stall;
  assign event_bus.tracker_busy   = tracker_busy;
  assign event_bus.write_done     = write_done;
  assign event_bus.write_error    = write_error;
  assign event_bus.write_line     = write_line;
  assign event_bus.write_warp     = write_warp;
  assign event_bus.write_pc       = write_pc;
  assign event_bus.line_read      = line_read;
  assign event_bus.line_write     = line_write;
  assign event_bus.r_stray        = r_stray;
  assign event_bus.b_stray        = b_stray;
  assign event_bus.axi_busy       = axi_busy;
  assign event_bus.assembly_busy  = assembly_busy;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  mws_lsu_csr u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg_bus.csr),
      .events     (event_bus.csr),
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

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign smem_en   = cfg_bus.smem_en;
  assign smem_base = cfg_bus.smem_base;

endmodule
