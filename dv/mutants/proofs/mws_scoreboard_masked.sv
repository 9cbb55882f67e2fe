// =============================================================================
// mws_scoreboard_masked.sv
// Scoreboard with the chain tag masked by its flag
// =============================================================================

module mws_scoreboard_masked
  import mws_pkg::*;
#(
    parameter  variant_e    VARIANT   = VARIANT_A,
    localparam int unsigned NUM_SCHED = variant_schedulers(VARIANT),
    localparam int unsigned NUM_BANKS = variant_banks(VARIANT),
    localparam int unsigned NUM_COLL  = COLL_PER_SCHED * NUM_SCHED
) (
    input logic clk,
    input logic rst_n,

    // Launch
    input logic              launch_start,
    input logic [WARP_W-1:0] launch_warp,

    // Buffer heads
    input dec_t [NUM_WARPS-1:0] head_entry,

    // Issue
    input logic [NUM_SCHED-1:0]              issue_valid,
    input logic [NUM_SCHED-1:0]              issue_to_coll,
    input logic [NUM_SCHED-1:0][WARP_W-1:0]  issue_warp,
    input dec_t [NUM_SCHED-1:0]              issue_entry,
    input logic [NUM_SCHED-1:0]              issue_chain,

    // Writeback releases and forwarding
    input logic [  NUM_BANKS:0]                            vclr_valid,
    input logic [  NUM_BANKS:0][   WARP_W-1:0]             vclr_warp,
    input logic [  NUM_BANKS:0][   VREG_W-1:0]             vclr_reg,
    input logic [NUM_SCHED-1:0]                            pwr_valid,
    input logic [NUM_SCHED-1:0][   WARP_W-1:0]             pwr_warp,
    input logic [NUM_SCHED-1:0][   PREG_W-1:0]             pwr_reg,
    input logic [NUM_SCHED-1:0][ ALU_TAGS-1:0]             fwd_ok,
    input logic [NUM_SCHED-1:0][ ALU_TAGS-1:0][WARP_W-1:0] fwd_warp,
    input logic [NUM_SCHED-1:0][ ALU_TAGS-1:0][VREG_W-1:0] fwd_reg,

    // Dependency results
    output logic [NUM_WARPS-1:0]                               dep_ready,
    output logic [NUM_WARPS-1:0]                               guard_ready,
    output logic [NUM_WARPS-1:0]                               long_wait,
    output logic [NUM_WARPS-1:0][ NUM_SRCS-1:0]                fwd,
    output logic [NUM_WARPS-1:0][ NUM_SRCS-1:0][ALU_TAG_W-1:0] fwd_tag,
    output logic [NUM_WARPS-1:0]                               chain,
    output logic [NUM_WARPS-1:0][ALU_TAG_W-1:0]                chain_tag,
    output logic [NUM_WARPS-1:0]                               clear
);

  // ---------------------------------------------------------------------------
  // Buses
  // ---------------------------------------------------------------------------
  mws_launch_if launch_bus ();
  mws_head_if head_bus ();
  mws_sb_if sb_bus ();

  mws_issue_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_COLL (NUM_COLL)
  ) issue_bus ();

  mws_wb_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) wb_bus ();

  assign launch_bus.start    = launch_start;
  assign launch_bus.warp     = launch_warp;

  assign head_bus.entry      = head_entry;

  assign issue_bus.valid     = issue_valid;
  assign issue_bus.to_coll   = issue_to_coll;
  assign issue_bus.warp      = issue_warp;
  assign issue_bus.entry     = issue_entry;
  assign issue_bus.chain     = issue_chain;

  assign wb_bus.vclr_valid   = vclr_valid;
  assign wb_bus.vclr_warp    = vclr_warp;
  assign wb_bus.vclr_reg     = vclr_reg;
  assign wb_bus.pwr_valid    = pwr_valid;
  assign wb_bus.pwr_warp     = pwr_warp;
  assign wb_bus.pwr_reg      = pwr_reg;
  assign wb_bus.fwd_ok       = fwd_ok;
  assign wb_bus.fwd_warp     = fwd_warp;
  assign wb_bus.fwd_reg      = fwd_reg;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  mws_scoreboard #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) u_scoreboard (
      .clk   (clk),
      .rst_n (rst_n),
      .launch(launch_bus),
      .head  (head_bus),
      .issue (issue_bus),
      .wb    (wb_bus),
      .sb    (sb_bus)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign dep_ready   = sb_bus.dep_ready;
  assign guard_ready = sb_bus.guard_ready;
  assign long_wait   = sb_bus.long_wait;
  assign fwd         = sb_bus.fwd;
  assign fwd_tag     = sb_bus.fwd_tag;
  assign chain       = sb_bus.chain;
  assign clear       = sb_bus.clear;

  // The chain tag is read only by the supersede check of writeback, through
  // issue, and only under the chain flag, so sb.chain masks it here. The head
  // warp's flag and tag are passed in rtl/core/mws_issue.sv:127-128,
  // issue.chain is driven from sb.chain of the picked warp in
  // rtl/core/mws_issue_sched.sv:350-351, and issue.chain_tag is compared
  // only under issue.chain in rtl/core/mws_writeback.sv:165-166.
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_chain_tag
    assign chain_tag[w] = sb_bus.chain[w] ? sb_bus.chain_tag[w] : '0;
  end

endmodule
