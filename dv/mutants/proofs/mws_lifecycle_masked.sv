// =============================================================================
// mws_lifecycle_masked.sv
// Lifecycle with launch slot and fault record masked
// =============================================================================

module mws_lifecycle_masked
  import mws_pkg::*;
#(
    parameter  variant_e    VARIANT   = VARIANT_A,
    localparam int unsigned NUM_SCHED = variant_schedulers(VARIANT),
    localparam int unsigned NUM_COLL  = COLL_PER_SCHED * NUM_SCHED
) (
    input logic clk,
    input logic rst_n,

    // Workgroup launch
    input  logic                 launch_valid,
    output logic                 launch_ready,
    input  logic [     WG_W-1:0] launch_wg,
    input  logic [WG_SIZE_W-1:0] launch_wg_size,
    input  logic [     PC_W-1:0] launch_pc,
    input  logic [NUM_LANES-1:0] launch_mask,

    // Workgroup completion
    output logic            done_valid,
    input  logic            done_ready,
    output logic [WG_W-1:0] done_wg,
    output logic            done_fault,

    // Issue outcome
    input logic   [NUM_SCHED-1:0]                issue_valid,
    input logic   [NUM_SCHED-1:0][   WARP_W-1:0] issue_warp,
    input dec_t   [NUM_SCHED-1:0]                issue_entry,
    input logic   [NUM_SCHED-1:0][NUM_LANES-1:0] issue_mask,
    input logic   [NUM_SCHED-1:0]                issue_taken,
    input logic   [NUM_SCHED-1:0]                issue_fault,
    input fault_e [NUM_SCHED-1:0]                issue_fault_code,

    // Load errors, drain status and launch masks
    input logic                                lderr_valid,
    input logic [   WARP_W-1:0]                lderr_warp,
    input logic [     PC_W-1:0]                lderr_pc,
    input logic [NUM_LANES-1:0]                lderr_mask,
    input logic [NUM_WARPS-1:0]                sb_clear,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] pred_launch_mask,
    input logic [NUM_WARPS-1:0]                warp_busy,
    input logic [NUM_WARPS-1:0]                fetch_pending,

    // Warp start
    output logic                 start,
    output logic [   WARP_W-1:0] start_warp,
    output logic [     PC_W-1:0] start_pc,
    output logic [NUM_LANES-1:0] start_mask,

    // Warp status
    output logic [NUM_WARPS-1:0]                occupied,
    output logic [NUM_WARPS-1:0]                running,
    output logic [NUM_WARPS-1:0]                barrier,
    output logic [NUM_WARPS-1:0]                halted,
    output logic [NUM_WARPS-1:0][     WG_W-1:0] warp_wg,
    output logic [NUM_WARPS-1:0][   RANK_W-1:0] warp_rank,
    output logic [NUM_WARPS-1:0][NUM_WARPS-1:0] older,

    // Fault record push
    output logic              push_valid,
    input  logic              push_ready,
    output fault_rec_t        push_rec,
    output logic [WARP_W-1:0] launch_slot
);

  // ---------------------------------------------------------------------------
  // Buses
  // ---------------------------------------------------------------------------
  mws_sb_if sb_bus ();
  mws_pred_if pred_bus ();
  mws_launch_if launch_bus ();
  mws_warp_if warp_bus ();
  mws_fault_if fault_bus ();

  mws_issue_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_COLL (NUM_COLL)
  ) issue_bus ();

  mws_wb_if #(.NUM_SCHED(NUM_SCHED)) wb_bus ();

  assign issue_bus.valid      = issue_valid;
  assign issue_bus.warp       = issue_warp;
  assign issue_bus.entry      = issue_entry;
  assign issue_bus.mask       = issue_mask;
  assign issue_bus.taken      = issue_taken;
  assign issue_bus.fault      = issue_fault;
  assign issue_bus.fault_code = issue_fault_code;

  assign wb_bus.lderr_valid   = lderr_valid;
  assign wb_bus.lderr_warp    = lderr_warp;
  assign wb_bus.lderr_pc      = lderr_pc;
  assign wb_bus.lderr_mask    = lderr_mask;

  assign sb_bus.clear         = sb_clear;
  assign pred_bus.launch_mask = pred_launch_mask;
  assign fault_bus.push_ready = push_ready;

  // ---------------------------------------------------------------------------
  // Unit
  // ---------------------------------------------------------------------------
  logic [WARP_W-1:0] slot;

  mws_lifecycle #(
      .NUM_SCHED(NUM_SCHED)
  ) u_lifecycle (
      .clk           (clk),
      .rst_n         (rst_n),
      .launch_valid  (launch_valid),
      .launch_ready  (launch_ready),
      .launch_wg     (launch_wg),
      .launch_wg_size(launch_wg_size),
      .launch_pc     (launch_pc),
      .launch_mask   (launch_mask),
      .done_valid    (done_valid),
      .done_ready    (done_ready),
      .done_wg       (done_wg),
      .done_fault    (done_fault),
      .issue         (issue_bus),
      .wb            (wb_bus),
      .sb            (sb_bus),
      .pred          (pred_bus),
      .warp_busy     (warp_busy),
      .fetch_pending (fetch_pending),
      .launch        (launch_bus),
      .warps         (warp_bus),
      .fault         (fault_bus),
      .launch_slot   (slot)
  );

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign start      = launch_bus.start;
  assign start_pc   = launch_bus.pc;
  assign start_mask = launch_bus.mask;

  assign occupied   = warp_bus.occupied;
  assign running    = warp_bus.running;
  assign barrier    = warp_bus.barrier;
  assign halted     = warp_bus.halted;
  assign warp_wg    = warp_bus.wg;
  assign warp_rank  = warp_bus.rank;
  assign older      = warp_bus.older;

  assign push_valid = fault_bus.push_valid;

  // Launch slot and warp start, masked as their readers use them. The slot
  // goes only to the trace view, which mws_core.sv:440-441 pairs with the
  // launch port transfer. The start warp is read under launch.start alone, in
  // mws_fetch.sv:377 and 396, mws_ibuffer.sv:46-47, mws_pool_sched.sv:109
  // (through mws_pool.sv:32-33), mws_predicate.sv:29-30 and 50-51 and
  // mws_scoreboard.sv:79, all under rtl/core.
  assign launch_slot = (launch_valid && launch_ready) ? slot : '0;
  assign start_warp  = launch_bus.start ? launch_bus.warp : '0;

  // Fault record, masked by push_valid. The fault queue stores it only on a
  // push transfer (mws_fault_queue.sv:30 and 55-57), and the trace view pairs
  // it with the same transfer (mws_core.sv:466-467).
  assign push_rec    = fault_bus.push_valid ? fault_bus.push_rec : '0;

endmodule
