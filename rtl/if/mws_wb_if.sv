// =============================================================================
// mws_wb_if.sv
// Writeback releases, predicate merges and load errors
// =============================================================================

interface mws_wb_if
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_BANKS = 4
) ();

  // Vector pending releases: one per bank write, the last for a failed load
  logic [  NUM_BANKS:0]                            vclr_valid;
  logic [  NUM_BANKS:0][   WARP_W-1:0]             vclr_warp;
  logic [  NUM_BANKS:0][   VREG_W-1:0]             vclr_reg;

  // Compare results merged under the guard
  logic [NUM_SCHED-1:0]                            pwr_valid;
  logic [NUM_SCHED-1:0][   WARP_W-1:0]             pwr_warp;
  logic [NUM_SCHED-1:0][   PREG_W-1:0]             pwr_reg;
  logic [NUM_SCHED-1:0][NUM_LANES-1:0]             pwr_mask;
  logic [NUM_SCHED-1:0][NUM_LANES-1:0]             pwr_data;

  // Load error response
  logic                                            lderr_valid;
  logic [   WARP_W-1:0]                            lderr_warp;
  logic [     PC_W-1:0]                            lderr_pc;
  logic [NUM_LANES-1:0]                            lderr_mask;

  // ALU result buffer shadow for forwarding
  logic [NUM_SCHED-1:0][ ALU_TAGS-1:0]             fwd_ok;
  logic [NUM_SCHED-1:0][ ALU_TAGS-1:0][WARP_W-1:0] fwd_warp;
  logic [NUM_SCHED-1:0][ ALU_TAGS-1:0][VREG_W-1:0] fwd_reg;

  modport writeback(
      output vclr_valid, vclr_warp, vclr_reg,
      output pwr_valid, pwr_warp, pwr_reg, pwr_mask, pwr_data,
      output lderr_valid, lderr_warp, lderr_pc, lderr_mask,
      output fwd_ok, fwd_warp, fwd_reg
  );

  modport sink(
      input vclr_valid, vclr_warp, vclr_reg,
      input pwr_valid, pwr_warp, pwr_reg, pwr_mask, pwr_data,
      input lderr_valid, lderr_warp, lderr_pc, lderr_mask,
      input fwd_ok, fwd_warp, fwd_reg
  );

endinterface
