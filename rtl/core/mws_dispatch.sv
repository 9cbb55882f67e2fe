// =============================================================================
// mws_dispatch.sv
// Dispatch registers and pipe arbitration
// =============================================================================

module mws_dispatch
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_COLL  = 4
) (
    input logic clk,
    input logic rst_n,

    mws_disp_if.dispatch   disp,
    mws_issue_if.sink      issue,
    mws_credit_if.dispatch credit,
    mws_ldtag_if.owner     ldtag,
    mws_warp_if.sink       warps,
    mws_pred_if.sink       pred,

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

    // SFU
    output logic                 sfu_req_valid,
    input  logic                 sfu_req_ready,
    output logic [SFU_TAG_W-1:0] sfu_req_tag,
    output logic [          7:0] sfu_req_op,
    output logic [   WARP_W-1:0] sfu_req_warp,
    output logic [     PC_W-1:0] sfu_req_pc,
    output logic [NUM_LANES-1:0] sfu_req_mask,
    output logic [    VEC_W-1:0] sfu_req_a,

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

    // Status
    output logic [NUM_WARPS-1:0] warp_busy,
    output logic [NUM_SCHED-1:0] alu_fire
);

  typedef struct packed {
    logic [7:0]                     op;
    logic [WARP_W-1:0]              warp;
    logic [WG_W-1:0]                wg;
    logic [RANK_W-1:0]              rank;
    logic [PC_W-1:0]                pc;
    logic [NUM_LANES-1:0]           mask;
    logic [IMM_W-1:0]               imm;
    logic [NUM_SRCS-1:0][VEC_W-1:0] operand;
    logic [VREG_W-1:0]              dst;
    logic                           dst_pred;
    logic                           full;
    logic                           store;
    logic [LOAD_TAG_W-1:0]          load_tag;
  } offer_t;

  typedef struct packed {
    logic [ALU_TAG_W-1:0]           tag;
    logic [7:0]                     op;
    logic [WARP_W-1:0]              warp;
    logic [WG_W-1:0]                wg;
    logic [RANK_W-1:0]              rank;
    logic [PC_W-1:0]                pc;
    logic [NUM_LANES-1:0]           mask;
    logic [IMM_W-1:0]               imm;
    logic [NUM_SRCS-1:0][VEC_W-1:0] operand;
  } alu_slot_t;

  typedef struct packed {
    logic [SFU_TAG_W-1:0] tag;
    logic [7:0]           op;
    logic [WARP_W-1:0]    warp;
    logic [PC_W-1:0]      pc;
    logic [NUM_LANES-1:0] mask;
    logic [VEC_W-1:0]     a;
  } sfu_slot_t;

  typedef struct packed {
    logic                  store;
    logic [LOAD_TAG_W-1:0] tag;
    logic [WARP_W-1:0]     warp;
    logic [PC_W-1:0]       pc;
    logic [NUM_LANES-1:0]  mask;
    logic [IMM_W-1:0]      imm;
    logic [VEC_W-1:0]      addr;
    logic [VEC_W-1:0]      data;
  } lsu_slot_t;

  // ---------------------------------------------------------------------------
  // Collector offers
  // ---------------------------------------------------------------------------
  offer_t [NUM_COLL-1:0] offer;

  always_comb begin
    for (int c = 0; c < NUM_COLL; c++) begin
      offer[c].op       = disp.entry[c].opcode;
      offer[c].warp     = disp.warp[c];
      offer[c].wg       = warps.wg[disp.warp[c]];
      offer[c].rank     = warps.rank[disp.warp[c]];
      offer[c].pc       = disp.entry[c].pc;
      offer[c].mask     = disp.mask[c];
      offer[c].imm      = disp.entry[c].imm;
      offer[c].operand  = disp.operand[c];
      offer[c].dst      = disp.entry[c].dst;
      offer[c].dst_pred = disp.entry[c].dst_pred;
      offer[c].full     = (disp.mask[c] == pred.launch_mask[disp.warp[c]]);
      offer[c].store    = (disp.entry[c].iclass == CLASS_STORE);
      offer[c].load_tag = disp.load_tag[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest ready collector per pipe
  // ---------------------------------------------------------------------------
  function automatic logic [NUM_COLL-1:0] oldest(input logic [NUM_COLL-1:0] candidate,
                                                 input logic [NUM_COLL-1:0][NUM_COLL-1:0] older);
    logic [NUM_COLL-1:0] pick;
    for (int c = 0; c < NUM_COLL; c++) begin
      pick[c] = candidate[c];
      for (int d = 0; d < NUM_COLL; d++) begin
        if (d != c && candidate[d] && older[d][c]) begin
          pick[c] = 1'b0;
        end
      end
    end
    return pick;
  endfunction

  function automatic offer_t select(input logic [NUM_COLL-1:0] pick,
                                    input offer_t [NUM_COLL-1:0] from);
    offer_t result;
    result = '0;
    for (int c = 0; c < NUM_COLL; c++) begin
      result |= from[c] & {$bits(offer_t) {pick[c]}};
    end
    return result;
  endfunction

  logic   [NUM_SCHED-1:0][NUM_COLL-1:0] alu_candidate;
  logic   [NUM_SCHED-1:0][NUM_COLL-1:0] alu_pick;
  logic   [ NUM_COLL-1:0]               sfu_candidate;
  logic   [ NUM_COLL-1:0]               sfu_pick;
  logic   [ NUM_COLL-1:0]               lsu_candidate;
  logic   [ NUM_COLL-1:0]               lsu_pick;
  offer_t [NUM_SCHED-1:0]               alu_offer;
  // The SFU and LSU carry a subset of the offer, the rest is left unloaded
  /* verilator lint_off UNUSEDSIGNAL */
  offer_t                               sfu_offer;
  offer_t                               lsu_offer;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int c = 0; c < NUM_COLL; c++) begin
      sfu_candidate[c] = disp.ready[c] && (disp.entry[c].pipe == PIPE_SFU);
      lsu_candidate[c] = disp.ready[c] && (disp.entry[c].pipe == PIPE_LSU);
      for (int s = 0; s < NUM_SCHED; s++) begin
        alu_candidate[s][c] = disp.ready[c] && (disp.entry[c].pipe == PIPE_ALU) &&
            (c >= s * COLL_PER_SCHED) && (c < (s + 1) * COLL_PER_SCHED);
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      alu_pick[s]  = oldest(alu_candidate[s], disp.older);
      alu_offer[s] = select(alu_pick[s], offer);
    end
    sfu_pick  = oldest(sfu_candidate, disp.older);
    sfu_offer = select(sfu_pick, offer);
    lsu_pick  = oldest(lsu_candidate, disp.older);
    lsu_offer = select(lsu_pick, offer);
  end

  // ---------------------------------------------------------------------------
  // Register loads
  // ---------------------------------------------------------------------------
  logic [NUM_SCHED-1:0] alu_valid_q;
  logic                 sfu_valid_q;
  logic                 lsu_valid_q;
  logic                 sfu_fire;
  logic                 lsu_fire;
  logic [NUM_SCHED-1:0] alu_load;
  logic                 sfu_load;
  logic                 lsu_load;

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      alu_load[s] = (|alu_pick[s]) && credit.alu_free[s] && (!alu_valid_q[s] || alu_req_ready[s]);
    end
    sfu_load = (|sfu_pick) && credit.sfu_free && (!sfu_valid_q || sfu_req_ready);
    lsu_load = (|lsu_pick) && (!lsu_valid_q || lsu_req_ready);
  end

  always_comb begin
    disp.take = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      disp.take |= alu_pick[s] & {NUM_COLL{alu_load[s]}};
    end
    disp.take |= sfu_pick & {NUM_COLL{sfu_load}};
    disp.take |= lsu_pick & {NUM_COLL{lsu_load}};
  end

  // ---------------------------------------------------------------------------
  // Result credits
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      credit.alu_alloc[s]    = alu_load[s];
      credit.alu_warp[s]     = alu_offer[s].warp;
      credit.alu_dst[s]      = alu_offer[s].dst;
      credit.alu_dst_pred[s] = alu_offer[s].dst_pred;
      credit.alu_mask[s]     = alu_offer[s].mask;
      credit.alu_full[s]     = alu_offer[s].full;
      credit.alu_pc[s]       = alu_offer[s].pc;
    end
    credit.sfu_alloc = sfu_load;
    credit.sfu_warp  = sfu_offer.warp;
    credit.sfu_dst   = sfu_offer.dst;
    credit.sfu_mask  = sfu_offer.mask;
    credit.sfu_pc    = sfu_offer.pc;
  end

  // ---------------------------------------------------------------------------
  // Dispatch registers
  // ---------------------------------------------------------------------------
  alu_slot_t [NUM_SCHED-1:0] alu_q;
  sfu_slot_t                 sfu_q;
  lsu_slot_t                 lsu_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alu_valid_q <= '0;
      sfu_valid_q <= 1'b0;
      lsu_valid_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SCHED; s++) begin
        if (alu_load[s]) begin
          alu_valid_q[s] <= 1'b1;
        end else if (alu_fire[s]) begin
          alu_valid_q[s] <= 1'b0;
        end
      end
      if (sfu_load) begin
        sfu_valid_q <= 1'b1;
      end else if (sfu_fire) begin
        sfu_valid_q <= 1'b0;
      end
      if (lsu_load) begin
        lsu_valid_q <= 1'b1;
      end else if (lsu_fire) begin
        lsu_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (alu_load[s]) begin
        alu_q[s] <= '{
            tag: credit.alu_free_tag[s],
            op: alu_offer[s].op,
            warp: alu_offer[s].warp,
            wg: alu_offer[s].wg,
            rank: alu_offer[s].rank,
            pc: alu_offer[s].pc,
            mask: alu_offer[s].mask,
            imm: alu_offer[s].imm,
            operand: alu_offer[s].operand
        };
      end
    end
    if (sfu_load) begin
      sfu_q <= '{
          tag: credit.sfu_free_tag,
          op: sfu_offer.op,
          warp: sfu_offer.warp,
          pc: sfu_offer.pc,
          mask: sfu_offer.mask,
          a: sfu_offer.operand[0]
      };
    end
    if (lsu_load) begin
      lsu_q <= '{
          store: lsu_offer.store,
          tag: lsu_offer.load_tag,
          warp: lsu_offer.warp,
          pc: lsu_offer.pc,
          mask: lsu_offer.mask,
          imm: lsu_offer.imm,
          addr: lsu_offer.operand[0],
          data: lsu_offer.operand[1]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Pipe ports
  // ---------------------------------------------------------------------------
  // Valid outputs are gated with rst_n so that they are low from the first
  // reset cycle, before the synchronous clear has taken effect.
  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      alu_req_valid[s] = alu_valid_q[s] && rst_n;
      alu_req_tag[s]   = alu_q[s].tag;
      alu_req_op[s]    = alu_q[s].op;
      alu_req_warp[s]  = alu_q[s].warp;
      alu_req_wg[s]    = alu_q[s].wg;
      alu_req_rank[s]  = alu_q[s].rank;
      alu_req_pc[s]    = alu_q[s].pc;
      alu_req_mask[s]  = alu_q[s].mask;
      alu_req_imm[s]   = alu_q[s].imm;
      alu_req_a[s]     = alu_q[s].operand[0];
      alu_req_b[s]     = alu_q[s].operand[1];
      alu_req_c[s]     = alu_q[s].operand[2];
      alu_fire[s]      = alu_req_valid[s] && alu_req_ready[s];
    end
  end

  assign sfu_req_valid = sfu_valid_q && rst_n;
  assign sfu_req_tag   = sfu_q.tag;
  assign sfu_req_op    = sfu_q.op;
  assign sfu_req_warp  = sfu_q.warp;
  assign sfu_req_pc    = sfu_q.pc;
  assign sfu_req_mask  = sfu_q.mask;
  assign sfu_req_a     = sfu_q.a;
  assign sfu_fire      = sfu_req_valid && sfu_req_ready;

  assign lsu_req_valid = lsu_valid_q && rst_n;
  assign lsu_req_store = lsu_q.store;
  assign lsu_req_tag   = lsu_q.tag;
  assign lsu_req_warp  = lsu_q.warp;
  assign lsu_req_pc    = lsu_q.pc;
  assign lsu_req_mask  = lsu_q.mask;
  assign lsu_req_imm   = lsu_q.imm;
  assign lsu_req_addr  = lsu_q.addr;
  assign lsu_req_data  = lsu_q.data;
  assign lsu_fire      = lsu_req_valid && lsu_req_ready;

  // ---------------------------------------------------------------------------
  // Warps held in dispatch registers
  // ---------------------------------------------------------------------------
  always_comb begin
    warp_busy = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (alu_valid_q[s]) begin
        warp_busy[alu_q[s].warp] = 1'b1;
      end
    end
    if (sfu_valid_q) begin
      warp_busy[sfu_q.warp] = 1'b1;
    end
    if (lsu_valid_q) begin
      warp_busy[lsu_q.warp] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Load tag table
  // ---------------------------------------------------------------------------
  mws_load_tags #(
      .NUM_SCHED(NUM_SCHED)
  ) u_load_tags (
      .clk  (clk),
      .rst_n(rst_n),
      .issue(issue),
      .ldtag(ldtag)
  );

endmodule
