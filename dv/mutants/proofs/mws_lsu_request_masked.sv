// =============================================================================
// mws_lsu_request_masked.sv
// Request stage with the unread matrix bits masked
// =============================================================================

module mws_lsu_request_masked
  import mws_lsu_pkg::*;
(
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

    // Shared-memory window
    input logic                   smem_en,
    input logic [SMEM_BASE_W-1:0] smem_base,

    // Part queue heads
    output logic         spart_valid,
    input  logic         spart_ready,
    output shared_part_t spart_part,
    output logic         gpart_valid,
    input  logic         gpart_ready,
    output global_part_t gpart_part,

    // Load assembly entry
    output logic                  open_valid,
    output logic [LOAD_TAG_W-1:0] open_tag,
    output logic                  open_has_shared,
    output logic                  open_has_global,

    // Events
    output logic load_taken,
    output logic store_taken,
    output logic req_stall,
    output logic request_busy
);

  // ---------------------------------------------------------------------------
  // Buses
  // ---------------------------------------------------------------------------
  mws_lsu_cfg_if cfg_bus ();
  mws_lsu_spart_if spart_bus ();
  mws_lsu_gpart_if gpart_bus ();
  mws_lsu_open_if open_bus ();
  mws_lsu_event_if event_bus ();

  assign cfg_bus.smem_en   = smem_en;
  assign cfg_bus.smem_base = smem_base;
  assign spart_bus.ready   = spart_ready;
  assign gpart_bus.ready   = gpart_ready;

  // ---------------------------------------------------------------------------
  // Unit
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
      .cfg          (cfg_bus.request),
      .spart        (spart_bus.source),
      .gpart        (gpart_bus.source),
      .open         (open_bus.request),
      .events       (event_bus.request)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign spart_valid     = spart_bus.valid;
  assign gpart_valid     = gpart_bus.valid;

  assign open_valid      = open_bus.valid;
  assign open_tag        = open_bus.tag;
  assign open_has_shared = open_bus.has_shared;
  assign open_has_global = open_bus.has_global;

  assign load_taken      = event_bus.load_taken;
  assign store_taken     = event_bus.store_taken;
  assign req_stall       = event_bus.req_stall;
  assign request_busy    = event_bus.request_busy;

  // Lane pair matrices, masked to the lower triangle (bit [i][j] with j < i).
  // The diagonal and upper triangle of same_bank, same_word and same_line are
  // never read. The part heads go to the bank scheduler and the coalescer
  // alone (rtl/lsu/top/mws_lsu_top.sv:139 and 158). The bank scheduler reads
  // same_bank[lane] and same_word[lane] through the BELOW mask of the lanes
  // under it (rtl/lsu/core/mws_lsu_bank_sched.sv:44-47) and same_bank[above]
  // [lane] only for above > lane (lines 55-56). The coalescer reads
  // same_line[i][j] only for j < i (rtl/lsu/core/mws_lsu_coalescer.sv:51-52).
  always_comb begin
    spart_part = spart_bus.part;
    gpart_part = gpart_bus.part;
    for (int i = 0; i < NUM_LANES; i++) begin
      for (int j = i; j < NUM_LANES; j++) begin
        spart_part.same_bank[i][j] = 1'b0;
        spart_part.same_word[i][j] = 1'b0;
        gpart_part.same_line[i][j] = 1'b0;
      end
    end
  end

endmodule
