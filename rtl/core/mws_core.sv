// =============================================================================
// mws_core.sv
// Warp scheduler and operand collection core
// =============================================================================

module mws_core
  import mws_pkg::*;
#(
    parameter  variant_e    VARIANT   = VARIANT_A,
    localparam int unsigned NUM_SCHED = variant_schedulers(VARIANT),
    localparam int unsigned NUM_BANKS = variant_banks(VARIANT),
    localparam int unsigned NUM_COLL  = COLL_PER_SCHED * NUM_SCHED,
    localparam int unsigned ROW_W     = WARP_W + VREG_W - $clog2(NUM_BANKS)
) (
    // Clock and reset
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

    // Instruction cache
    output logic                 ic_req_valid,
    input  logic                 ic_req_ready,
    output logic [     PC_W-1:0] ic_req_addr,
    output logic [   WARP_W-1:0] ic_req_warp,
    input  logic                 ic_rsp_valid,
    input  logic [   WARP_W-1:0] ic_rsp_warp,
    input  logic [IC_DATA_W-1:0] ic_rsp_data,
    input  logic                 ic_rsp_error,

    // ALU
    output logic [NUM_SCHED-1:0]                alu_req_valid,
    input  logic [NUM_SCHED-1:0]                alu_req_ready,
    output logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_req_tag,
    output logic [NUM_SCHED-1:0][          7:0] alu_req_op,
    output logic [NUM_SCHED-1:0][   WARP_W-1:0] alu_req_warp,
    output logic [NUM_SCHED-1:0][     WG_W-1:0] alu_req_wg,
    output logic [NUM_SCHED-1:0][   RANK_W-1:0] alu_req_rank,
    output logic [NUM_SCHED-1:0][     PC_W-1:0] alu_req_pc,
    output logic [NUM_SCHED-1:0][NUM_LANES-1:0] alu_req_mask,
    output logic [NUM_SCHED-1:0][    IMM_W-1:0] alu_req_imm,
    output logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_req_a,
    output logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_req_b,
    output logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_req_c,
    input  logic [NUM_SCHED-1:0]                alu_rsp_valid,
    input  logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_rsp_tag,
    input  logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_rsp_data,

    // SFU
    output logic                 sfu_req_valid,
    input  logic                 sfu_req_ready,
    output logic [SFU_TAG_W-1:0] sfu_req_tag,
    output logic [          7:0] sfu_req_op,
    output logic [   WARP_W-1:0] sfu_req_warp,
    output logic [     PC_W-1:0] sfu_req_pc,
    output logic [NUM_LANES-1:0] sfu_req_mask,
    output logic [    VEC_W-1:0] sfu_req_a,
    input  logic                 sfu_rsp_valid,
    output logic                 sfu_rsp_ready,
    input  logic [SFU_TAG_W-1:0] sfu_rsp_tag,
    input  logic [    VEC_W-1:0] sfu_rsp_data,

    // LSU
    output logic                  lsu_req_valid,
    input  logic                  lsu_req_ready,
    output logic                  lsu_req_store,
    output logic [LOAD_TAG_W-1:0] lsu_req_tag,
    output logic [    WARP_W-1:0] lsu_req_warp,
    output logic [      PC_W-1:0] lsu_req_pc,
    output logic [ NUM_LANES-1:0] lsu_req_mask,
    output logic [     IMM_W-1:0] lsu_req_imm,
    output logic [     VEC_W-1:0] lsu_req_addr,
    output logic [     VEC_W-1:0] lsu_req_data,
    input  logic                  lsu_rsp_valid,
    output logic                  lsu_rsp_ready,
    input  logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    input  logic [     VEC_W-1:0] lsu_rsp_data,
    input  logic                  lsu_rsp_error,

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

    // Interrupt
    output logic irq
);

  // ===========================================================================
  // Unit buses
  // ===========================================================================
  mws_launch_if launch_bus ();
  mws_fetch_if fetch_bus ();
  mws_head_if head_bus ();
  mws_sb_if sb_bus ();
  mws_pred_if pred_bus ();
  mws_warp_if warp_bus ();
  mws_pool_if pool_bus ();
  mws_fault_if fault_bus ();

  mws_issue_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_COLL (NUM_COLL)
  ) issue_bus ();

  mws_coll_if #(.NUM_COLL(NUM_COLL)) coll_bus ();

  mws_disp_if #(.NUM_COLL(NUM_COLL)) disp_bus ();

  mws_rf_if #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W)
  ) rf_bus ();

  mws_wb_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) wb_bus ();

  mws_credit_if #(.NUM_SCHED(NUM_SCHED)) credit_bus ();

  mws_ldtag_if #(.NUM_SCHED(NUM_SCHED)) ldtag_bus ();

  mws_trace_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) trace (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ===========================================================================
  // Point-to-point signals
  // ===========================================================================
  logic                           issue_en;
  logic [NUM_WARPS-1:0]           fetch_pending;
  logic [NUM_WARPS-1:0]           dispatch_busy;
  logic [NUM_WARPS-1:0]           warp_busy;
  logic [NUM_WARPS-1:0]           warp_ready;
  logic [NUM_WARPS-1:0]           warp_dep_ready;
  logic [NUM_WARPS-1:0]           pool_candidate;
  logic [NUM_SCHED-1:0]           alu_fire;
  logic [   WARP_W-1:0]           launch_slot;
  logic [NUM_BANKS-1:0][PC_W-1:0] vwrite_pc;
  logic [NUM_SCHED-1:0][PC_W-1:0] pwrite_pc;

  assign warp_busy = coll_bus.warp_busy | dispatch_busy;

  // ===========================================================================
  // Front end
  // ===========================================================================
  mws_fetch #(
      .NUM_SCHED(NUM_SCHED)
  ) u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .launch       (launch_bus),
      .issue        (issue_bus),
      .warps        (warp_bus),
      .pool         (pool_bus),
      .fetch        (fetch_bus),
      .ic_req_valid (ic_req_valid),
      .ic_req_ready (ic_req_ready),
      .ic_req_addr  (ic_req_addr),
      .ic_req_warp  (ic_req_warp),
      .ic_rsp_valid (ic_rsp_valid),
      .ic_rsp_warp  (ic_rsp_warp),
      .ic_rsp_data  (ic_rsp_data),
      .ic_rsp_error (ic_rsp_error),
      .fetch_pending(fetch_pending)
  );

  mws_ibuffer #(
      .NUM_SCHED(NUM_SCHED)
  ) u_ibuffer (
      .clk   (clk),
      .rst_n (rst_n),
      .launch(launch_bus),
      .fetch (fetch_bus),
      .issue (issue_bus),
      .head  (head_bus)
  );

  mws_predicate #(
      .NUM_SCHED(NUM_SCHED)
  ) u_predicate (
      .clk   (clk),
      .rst_n (rst_n),
      .launch(launch_bus),
      .head  (head_bus),
      .wb    (wb_bus),
      .pred  (pred_bus)
  );

  // ===========================================================================
  // Hazards, pools and issue
  // ===========================================================================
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

  mws_pool #(
      .NUM_SCHED(NUM_SCHED)
  ) u_pool (
      .clk       (clk),
      .rst_n     (rst_n),
      .launch    (launch_bus),
      .sb        (sb_bus),
      .warps     (warp_bus),
      .pool      (pool_bus),
      .head_valid(head_bus.valid),
      .candidate (pool_candidate)
  );

  mws_issue #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_COLL (NUM_COLL)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue_en     (issue_en),
      .head         (head_bus),
      .sb           (sb_bus),
      .pred         (pred_bus),
      .warps        (warp_bus),
      .pool         (pool_bus),
      .coll         (coll_bus),
      .ldtag        (ldtag_bus),
      .issue        (issue_bus),
      .alu_saturated(alu_req_valid & ~alu_req_ready),
      .sfu_saturated(sfu_req_valid && !sfu_req_ready),
      .lsu_saturated(lsu_req_valid && !lsu_req_ready),
      .ready        (warp_ready),
      .dep_ready_any(warp_dep_ready)
  );

  // ===========================================================================
  // Operand path
  // ===========================================================================
  mws_opc #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .NUM_COLL (NUM_COLL),
      .ROW_W    (ROW_W)
  ) u_opc (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue_bus),
      .rf           (rf_bus),
      .coll         (coll_bus),
      .disp         (disp_bus),
      .alu_rsp_valid(alu_rsp_valid),
      .alu_rsp_tag  (alu_rsp_tag),
      .alu_rsp_data (alu_rsp_data)
  );

  mws_rf #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W)
  ) u_rf (
      .clk  (clk),
      .rst_n(rst_n),
      .rf   (rf_bus)
  );

  // ===========================================================================
  // Dispatch and writeback
  // ===========================================================================
  mws_dispatch #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_COLL (NUM_COLL)
  ) u_dispatch (
      .clk          (clk),
      .rst_n        (rst_n),
      .disp         (disp_bus),
      .issue        (issue_bus),
      .credit       (credit_bus),
      .ldtag        (ldtag_bus),
      .warps        (warp_bus),
      .pred         (pred_bus),
      .alu_req_valid(alu_req_valid),
      .alu_req_ready(alu_req_ready),
      .alu_req_tag  (alu_req_tag),
      .alu_req_op   (alu_req_op),
      .alu_req_warp (alu_req_warp),
      .alu_req_wg   (alu_req_wg),
      .alu_req_rank (alu_req_rank),
      .alu_req_pc   (alu_req_pc),
      .alu_req_mask (alu_req_mask),
      .alu_req_imm  (alu_req_imm),
      .alu_req_a    (alu_req_a),
      .alu_req_b    (alu_req_b),
      .alu_req_c    (alu_req_c),
      .sfu_req_valid(sfu_req_valid),
      .sfu_req_ready(sfu_req_ready),
      .sfu_req_tag  (sfu_req_tag),
      .sfu_req_op   (sfu_req_op),
      .sfu_req_warp (sfu_req_warp),
      .sfu_req_pc   (sfu_req_pc),
      .sfu_req_mask (sfu_req_mask),
      .sfu_req_a    (sfu_req_a),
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
      .warp_busy    (dispatch_busy),
      .alu_fire     (alu_fire)
  );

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
      .alu_fire_tag (alu_req_tag),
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

  // ===========================================================================
  // Lifecycle, faults and control
  // ===========================================================================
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
      .launch_slot   (launch_slot)
  );

  mws_fault_queue u_fault_queue (
      .clk  (clk),
      .rst_n(rst_n),
      .fault(fault_bus)
  );

  mws_csr #(
      .VARIANT  (VARIANT),
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .NUM_COLL (NUM_COLL)
  ) u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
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
      .fault      (fault_bus),
      .warps      (warp_bus),
      .pool       (pool_bus),
      .issue      (issue_bus),
      .alu_fire   (alu_fire),
      .issue_en   (issue_en)
  );

  // ===========================================================================
  // Verification view
  // ===========================================================================
  assign trace.launch_fire = launch_valid && launch_ready;
  assign trace.launch_warp = launch_slot;

  for (genvar sched = 0; sched < NUM_SCHED; sched++) begin : g_trace_sched
    assign trace.issue_valid[sched]  = issue_bus.valid[sched] && !issue_bus.fault[sched];
    assign trace.issue_warp[sched]   = issue_bus.warp[sched];
    assign trace.issue_pc[sched]     = issue_bus.entry[sched].pc;
    assign trace.issue_elided[sched] = issue_bus.elided[sched];
    assign trace.issue_mask[sched]   = issue_bus.mask[sched];
    assign trace.pwrite_valid[sched] = wb_bus.pwr_valid[sched];
    assign trace.pwrite_warp[sched]  = wb_bus.pwr_warp[sched];
    assign trace.pwrite_reg[sched]   = wb_bus.pwr_reg[sched];
    assign trace.pwrite_pc[sched]    = pwrite_pc[sched];
    assign trace.pwrite_mask[sched]  = wb_bus.pwr_mask[sched];
    assign trace.pwrite_data[sched]  = wb_bus.pwr_data[sched];
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_trace_bank
    assign trace.vwrite_valid[bank] = rf_bus.wr_en[bank];
    assign trace.vwrite_warp[bank]  = wb_bus.vclr_warp[bank];
    assign trace.vwrite_reg[bank]   = wb_bus.vclr_reg[bank];
    assign trace.vwrite_pc[bank]    = vwrite_pc[bank];
    assign trace.vwrite_mask[bank]  = rf_bus.wr_mask[bank];
    assign trace.vwrite_data[bank]  = rf_bus.wr_data[bank];
  end

  assign trace.fault_push     = fault_bus.push_valid && fault_bus.push_ready;
  assign trace.fault_rec      = fault_bus.push_rec;
  assign trace.warp_active    = pool_bus.active;
  assign trace.warp_ready     = warp_ready;
  assign trace.warp_dep_ready = warp_dep_ready;
  assign trace.warp_candidate = pool_candidate;
endmodule
