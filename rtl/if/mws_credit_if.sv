// =============================================================================
// mws_credit_if.sv
// Result buffer entries reserved at dispatch
// =============================================================================

interface mws_credit_if
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) ();

  // ALU entries, one buffer per ALU port
  logic [NUM_SCHED-1:0]                alu_free;
  logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_free_tag;
  logic [NUM_SCHED-1:0]                alu_alloc;
  logic [NUM_SCHED-1:0][   WARP_W-1:0] alu_warp;
  logic [NUM_SCHED-1:0][   VREG_W-1:0] alu_dst;
  logic [NUM_SCHED-1:0]                alu_dst_pred;
  logic [NUM_SCHED-1:0][NUM_LANES-1:0] alu_mask;
  logic [NUM_SCHED-1:0]                alu_full;
  logic [NUM_SCHED-1:0][     PC_W-1:0] alu_pc;

  // SFU entries
  logic                                sfu_free;
  logic [SFU_TAG_W-1:0]                sfu_free_tag;
  logic                                sfu_alloc;
  logic [   WARP_W-1:0]                sfu_warp;
  logic [   VREG_W-1:0]                sfu_dst;
  logic [NUM_LANES-1:0]                sfu_mask;
  logic [     PC_W-1:0]                sfu_pc;

  modport writeback(
      output alu_free, alu_free_tag, sfu_free, sfu_free_tag,
      input alu_alloc, alu_warp, alu_dst, alu_dst_pred, alu_mask, alu_full, alu_pc,
      input sfu_alloc, sfu_warp, sfu_dst, sfu_mask, sfu_pc
  );

  modport dispatch(
      input alu_free, alu_free_tag, sfu_free, sfu_free_tag,
      output alu_alloc, alu_warp, alu_dst, alu_dst_pred, alu_mask, alu_full, alu_pc,
      output sfu_alloc, sfu_warp, sfu_dst, sfu_mask, sfu_pc
  );

endinterface
