// =============================================================================
// mws_writeback_masked.sv
// Writeback with the free ALU tag masked by its flag
// =============================================================================

module mws_writeback_masked
  import mws_pkg::*;
#(
    parameter  variant_e    VARIANT   = VARIANT_A,
    localparam int unsigned NUM_SCHED = variant_schedulers(VARIANT),
    localparam int unsigned NUM_BANKS = variant_banks(VARIANT),
    localparam int unsigned NUM_COLL  = COLL_PER_SCHED * NUM_SCHED,
    localparam int unsigned ROW_W     = WARP_W + VREG_W - $clog2(NUM_BANKS)
) (
    input logic clk,
    input logic rst_n,

    // ALU entry credits
    output logic [NUM_SCHED-1:0]                alu_free,
    output logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_free_tag,
    input  logic [NUM_SCHED-1:0]                alu_alloc_request,
    input  logic [NUM_SCHED-1:0][   WARP_W-1:0] alu_warp,
    input  logic [NUM_SCHED-1:0][   VREG_W-1:0] alu_dst,
    input  logic [NUM_SCHED-1:0]                alu_dst_pred,
    input  logic [NUM_SCHED-1:0][NUM_LANES-1:0] alu_mask,
    input  logic [NUM_SCHED-1:0]                alu_full,
    input  logic [NUM_SCHED-1:0][     PC_W-1:0] alu_pc,

    // SFU entry credits
    output logic                 sfu_free,
    output logic [SFU_TAG_W-1:0] sfu_free_tag,
    input  logic                 sfu_alloc,
    input  logic [   WARP_W-1:0] sfu_warp,
    input  logic [   VREG_W-1:0] sfu_dst,
    input  logic [NUM_LANES-1:0] sfu_mask,
    input  logic [     PC_W-1:0] sfu_pc,

    // Load tag lookup and release
    output logic [LOAD_TAG_W-1:0] lookup_tag,
    input  logic [    WARP_W-1:0] lookup_warp,
    input  logic [    VREG_W-1:0] lookup_dst,
    input  logic [ NUM_LANES-1:0] lookup_mask,
    input  logic [      PC_W-1:0] lookup_pc,
    output logic                  release_valid,
    output logic [LOAD_TAG_W-1:0] release_tag,

    // Chain supersede from issue
    input logic [NUM_SCHED-1:0]                issue_valid,
    input logic [NUM_SCHED-1:0]                issue_to_coll,
    input logic [NUM_SCHED-1:0]                issue_chain,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] issue_chain_tag,

    // Bank writes
    output logic [NUM_BANKS-1:0]                wr_en,
    output logic [NUM_BANKS-1:0][    ROW_W-1:0] wr_row,
    output logic [NUM_BANKS-1:0][NUM_LANES-1:0] wr_mask,
    output logic [NUM_BANKS-1:0][    VEC_W-1:0] wr_data,

    // Pending releases, merges, load errors and forwarding
    output logic [  NUM_BANKS:0]                            vclr_valid,
    output logic [  NUM_BANKS:0][   WARP_W-1:0]             vclr_warp,
    output logic [  NUM_BANKS:0][   VREG_W-1:0]             vclr_reg,
    output logic [NUM_SCHED-1:0]                            pwr_valid,
    output logic [NUM_SCHED-1:0][   WARP_W-1:0]             pwr_warp,
    output logic [NUM_SCHED-1:0][   PREG_W-1:0]             pwr_reg,
    output logic [NUM_SCHED-1:0][NUM_LANES-1:0]             pwr_mask,
    output logic [NUM_SCHED-1:0][NUM_LANES-1:0]             pwr_data,
    output logic                                            lderr_valid,
    output logic [   WARP_W-1:0]                            lderr_warp,
    output logic [     PC_W-1:0]                            lderr_pc,
    output logic [NUM_LANES-1:0]                            lderr_mask,
    output logic [NUM_SCHED-1:0][ ALU_TAGS-1:0]             fwd_ok,
    output logic [NUM_SCHED-1:0][ ALU_TAGS-1:0][WARP_W-1:0] fwd_warp,
    output logic [NUM_SCHED-1:0][ ALU_TAGS-1:0][VREG_W-1:0] fwd_reg,

    // ALU request transfers and results
    input logic [NUM_SCHED-1:0]                alu_fire,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_fire_tag,
    input logic [NUM_SCHED-1:0]                alu_rsp_valid,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_rsp_tag,
    input logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_rsp_data,

    // SFU results
    input  logic                 sfu_rsp_valid,
    output logic                 sfu_rsp_ready,
    input  logic [SFU_TAG_W-1:0] sfu_rsp_tag,
    input  logic [    VEC_W-1:0] sfu_rsp_data,

    // LSU results
    input  logic                  lsu_rsp_valid,
    output logic                  lsu_rsp_ready,
    input  logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    input  logic [     VEC_W-1:0] lsu_rsp_data,
    input  logic                  lsu_rsp_error,

    // Trace
    output logic [NUM_BANKS-1:0][PC_W-1:0] vwrite_pc,
    output logic [NUM_SCHED-1:0][PC_W-1:0] pwrite_pc
);

  // ---------------------------------------------------------------------------
  // Buses
  // ---------------------------------------------------------------------------
  mws_credit_if #(.NUM_SCHED(NUM_SCHED)) credit_bus ();
  mws_ldtag_if #(.NUM_SCHED(NUM_SCHED)) ldtag_bus ();

  mws_issue_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_COLL (NUM_COLL)
  ) issue_bus ();

  mws_rf_if #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W)
  ) rf_bus ();

  mws_wb_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) wb_bus ();

  // Dispatch allocates an ALU entry only while one is free: alu_load in
  // rtl/core/mws_dispatch.sv:211 holds credit.alu_free, and line 231 drives
  // credit.alu_alloc from it. The request is qualified the same way here.
  assign credit_bus.alu_alloc    = alu_alloc_request & credit_bus.alu_free;
  assign credit_bus.alu_warp     = alu_warp;
  assign credit_bus.alu_dst      = alu_dst;
  assign credit_bus.alu_dst_pred = alu_dst_pred;
  assign credit_bus.alu_mask     = alu_mask;
  assign credit_bus.alu_full     = alu_full;
  assign credit_bus.alu_pc       = alu_pc;
  assign credit_bus.sfu_alloc    = sfu_alloc;
  assign credit_bus.sfu_warp     = sfu_warp;
  assign credit_bus.sfu_dst      = sfu_dst;
  assign credit_bus.sfu_mask     = sfu_mask;
  assign credit_bus.sfu_pc       = sfu_pc;

  assign ldtag_bus.lookup_warp   = lookup_warp;
  assign ldtag_bus.lookup_dst    = lookup_dst;
  assign ldtag_bus.lookup_mask   = lookup_mask;
  assign ldtag_bus.lookup_pc     = lookup_pc;

  assign issue_bus.valid         = issue_valid;
  assign issue_bus.to_coll       = issue_to_coll;
  assign issue_bus.chain         = issue_chain;
  assign issue_bus.chain_tag     = issue_chain_tag;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  mws_writeback #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W)
  ) u_writeback (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit       (credit_bus),
      .ldtag        (ldtag_bus),
      .issue        (issue_bus),
      .rf           (rf_bus),
      .wb           (wb_bus),
      .alu_fire     (alu_fire),
      .alu_fire_tag (alu_fire_tag),
      .alu_rsp_valid(alu_rsp_valid),
      .alu_rsp_tag  (alu_rsp_tag),
      .alu_rsp_data (alu_rsp_data),
      .sfu_rsp_valid(sfu_rsp_valid),
      .sfu_rsp_ready(sfu_rsp_ready),
      .sfu_rsp_tag  (sfu_rsp_tag),
      .sfu_rsp_data (sfu_rsp_data),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_ready(lsu_rsp_ready),
      .lsu_rsp_tag  (lsu_rsp_tag),
      .lsu_rsp_data (lsu_rsp_data),
      .lsu_rsp_error(lsu_rsp_error),
      .vwrite_pc    (vwrite_pc),
      .pwrite_pc    (pwrite_pc)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign alu_free      = credit_bus.alu_free;
  assign sfu_free      = credit_bus.sfu_free;
  assign sfu_free_tag  = credit_bus.sfu_free_tag;

  assign lookup_tag    = ldtag_bus.lookup_tag;
  assign release_valid = ldtag_bus.release_valid;
  assign release_tag   = ldtag_bus.release_tag;

  assign wr_en         = rf_bus.wr_en;
  assign wr_row        = rf_bus.wr_row;
  assign wr_mask       = rf_bus.wr_mask;
  assign wr_data       = rf_bus.wr_data;

  assign vclr_valid    = wb_bus.vclr_valid;
  assign vclr_warp     = wb_bus.vclr_warp;
  assign vclr_reg      = wb_bus.vclr_reg;
  assign pwr_valid     = wb_bus.pwr_valid;
  assign pwr_warp      = wb_bus.pwr_warp;
  assign pwr_reg       = wb_bus.pwr_reg;
  assign pwr_mask      = wb_bus.pwr_mask;
  assign pwr_data      = wb_bus.pwr_data;
  assign lderr_valid   = wb_bus.lderr_valid;
  assign lderr_warp    = wb_bus.lderr_warp;
  assign lderr_pc      = wb_bus.lderr_pc;
  assign lderr_mask    = wb_bus.lderr_mask;
  assign fwd_ok        = wb_bus.fwd_ok;
  assign fwd_warp      = wb_bus.fwd_warp;
  assign fwd_reg       = wb_bus.fwd_reg;

  // The free tag is read by dispatch alone, which captures it into the ALU
  // request under alu_load (rtl/core/mws_dispatch.sv:211 and 282-283), and by
  // the entry allocation above through credit.alu_alloc
  // (rtl/core/mws_writeback.sv:164). Both need credit.alu_free, which masks
  // the tag here.
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_free_tag
    assign alu_free_tag[s] = credit_bus.alu_free[s] ? credit_bus.alu_free_tag[s] : '0;
  end

endmodule
