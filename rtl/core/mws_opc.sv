// =============================================================================
// mws_opc.sv
// Operand collector unit
// =============================================================================

module mws_opc
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned NUM_COLL  = 4,
    parameter int unsigned ROW_W     = 9
) (
    input logic clk,
    input logic rst_n,

    mws_issue_if.sink     issue,
    mws_rf_if.reader      rf,
    mws_coll_if.collector coll,
    mws_disp_if.collector disp,

    input logic [NUM_SCHED-1:0]                alu_rsp_valid,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_rsp_tag,
    input logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_rsp_data
);

  if (ROW_W != WARP_W + VREG_W - $clog2(NUM_BANKS)) begin : g_bad_row
    $error("ROW_W does not match the bank mapping");
  end

  // ---------------------------------------------------------------------------
  // Collector payload
  // ---------------------------------------------------------------------------
  typedef struct packed {
    dec_t                  entry;
    logic [NUM_LANES-1:0]  mask;
    logic [LOAD_TAG_W-1:0] load_tag;
  } meta_t;

  localparam int unsigned META_W = $bits(meta_t);

  logic  [NUM_SCHED-1:0]                           alloc_valid;
  logic  [NUM_SCHED-1:0][NUM_SRCS-1:0]             alloc_src_en;
  logic  [NUM_SCHED-1:0][NUM_SRCS-1:0][VREG_W-1:0] alloc_src;
  meta_t [NUM_SCHED-1:0]                           alloc_meta;

  logic  [ NUM_COLL-1:0]                           busy;
  logic  [ NUM_COLL-1:0][  WARP_W-1:0]             warp;
  meta_t [ NUM_COLL-1:0]                           meta;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      alloc_valid[s]         = issue.valid[s] && issue.to_coll[s];
      alloc_src_en[s]        = issue.entry[s].src_en;
      alloc_src[s]           = issue.entry[s].src;
      alloc_meta[s].entry    = issue.entry[s];
      alloc_meta[s].mask     = issue.mask[s];
      alloc_meta[s].load_tag = issue.load_tag[s];
    end
  end

  // ---------------------------------------------------------------------------
  // Collectors
  // ---------------------------------------------------------------------------
  mws_opc_core #(
      .WARPS (NUM_WARPS),
      .BANKS (NUM_BANKS),
      .COLLS (NUM_COLL),
      .SCHEDS(NUM_SCHED),
      .SLOTS (NUM_SRCS),
      .REG_W (VREG_W),
      .DATA_W(VEC_W),
      .TAG_W (ALU_TAG_W),
      .META_W(META_W)
  ) u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_coll   (issue.coll),
      .alloc_warp   (issue.warp),
      .alloc_src_en (alloc_src_en),
      .alloc_src    (alloc_src),
      .alloc_fwd    (issue.fwd),
      .alloc_fwd_tag(issue.fwd_tag),
      .alloc_meta   (alloc_meta),
      .result_valid (alu_rsp_valid),
      .result_tag   (alu_rsp_tag),
      .result_data  (alu_rsp_data),
      .rd_en        (rf.rd_en),
      .rd_row       (rf.rd_row),
      .rd_data      (rf.rd_data),
      .busy         (busy),
      .warp         (warp),
      .meta         (meta),
      .conflict     (coll.conflict),
      .ready        (disp.ready),
      .operand      (disp.operand),
      .older        (disp.older),
      .take         (disp.take)
  );

  // ---------------------------------------------------------------------------
  // Occupancy status
  // ---------------------------------------------------------------------------
  // A collector is offered as free only when it is empty at the start of the
  // cycle. One taken by dispatch this cycle is free from the next cycle, which
  // still gives the three-cycle turnaround.
  always_comb begin
    coll.warp_busy = '0;
    coll.warp_long = '0;
    for (int unsigned c = 0; c < NUM_COLL; c++) begin
      coll.free[c]      = !busy[c];
      coll.holds_sfu[c] = busy[c] && meta[c].entry.pipe == PIPE_SFU;
      coll.holds_lsu[c] = busy[c] && meta[c].entry.pipe == PIPE_LSU;
      if (busy[c]) begin
        coll.warp_busy[warp[c]] = 1'b1;
        if (coll.holds_sfu[c] || coll.holds_lsu[c]) coll.warp_long[warp[c]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch payload
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned c = 0; c < NUM_COLL; c++) begin
      disp.warp[c]     = warp[c];
      disp.entry[c]    = meta[c].entry;
      disp.mask[c]     = meta[c].mask;
      disp.load_tag[c] = meta[c].load_tag;
    end
  end

endmodule
