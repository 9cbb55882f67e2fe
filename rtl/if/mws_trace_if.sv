// =============================================================================
// mws_trace_if.sv
// Architectural event view for testbench monitors
// =============================================================================

interface mws_trace_if
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_BANKS = 4
) (
    input logic clk,
    input logic rst_n
);

  // Accepted launches and the slot each one took
  logic                                      launch_fire;
  logic       [   WARP_W-1:0]                launch_warp;

  // Instructions leaving the buffer, one per scheduler per cycle
  logic       [NUM_SCHED-1:0]                issue_valid;
  logic       [NUM_SCHED-1:0][   WARP_W-1:0] issue_warp;
  logic       [NUM_SCHED-1:0][     PC_W-1:0] issue_pc;
  logic       [NUM_SCHED-1:0]                issue_elided;
  logic       [NUM_SCHED-1:0][NUM_LANES-1:0] issue_mask;

  // Vector register writes, one per bank per cycle
  logic       [NUM_BANKS-1:0]                vwrite_valid;
  logic       [NUM_BANKS-1:0][   WARP_W-1:0] vwrite_warp;
  logic       [NUM_BANKS-1:0][   VREG_W-1:0] vwrite_reg;
  logic       [NUM_BANKS-1:0][     PC_W-1:0] vwrite_pc;
  logic       [NUM_BANKS-1:0][NUM_LANES-1:0] vwrite_mask;
  logic       [NUM_BANKS-1:0][    VEC_W-1:0] vwrite_data;

  // Predicate merges, one per ALU port per cycle
  logic       [NUM_SCHED-1:0]                pwrite_valid;
  logic       [NUM_SCHED-1:0][   WARP_W-1:0] pwrite_warp;
  logic       [NUM_SCHED-1:0][   PREG_W-1:0] pwrite_reg;
  logic       [NUM_SCHED-1:0][     PC_W-1:0] pwrite_pc;
  logic       [NUM_SCHED-1:0][NUM_LANES-1:0] pwrite_mask;
  logic       [NUM_SCHED-1:0][NUM_LANES-1:0] pwrite_data;

  // Fault records entering the queue
  logic                                      fault_push;
  fault_rec_t                                fault_rec;

  // Pool view
  logic       [NUM_WARPS-1:0]                warp_active;
  logic       [NUM_WARPS-1:0]                warp_ready;
  logic       [NUM_WARPS-1:0]                warp_dep_ready;
  logic       [NUM_WARPS-1:0]                warp_candidate;

  modport source(
      output launch_fire, launch_warp,
      output issue_valid, issue_warp, issue_pc, issue_elided, issue_mask,
      output vwrite_valid, vwrite_warp, vwrite_reg, vwrite_pc, vwrite_mask, vwrite_data,
      output pwrite_valid, pwrite_warp, pwrite_reg, pwrite_pc, pwrite_mask, pwrite_data,
      output fault_push, fault_rec,
      output warp_active, warp_ready, warp_dep_ready, warp_candidate
  );

  modport monitor(
      input clk, rst_n,
      input launch_fire, launch_warp,
      input issue_valid, issue_warp, issue_pc, issue_elided, issue_mask,
      input vwrite_valid, vwrite_warp, vwrite_reg, vwrite_pc, vwrite_mask, vwrite_data,
      input pwrite_valid, pwrite_warp, pwrite_reg, pwrite_pc, pwrite_mask, pwrite_data,
      input fault_push, fault_rec,
      input warp_active, warp_ready, warp_dep_ready, warp_candidate
  );

endinterface
