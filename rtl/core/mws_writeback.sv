// =============================================================================
// mws_writeback.sv
// Result buffers, bank writes and pending releases
// =============================================================================

module mws_writeback
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned ROW_W     = 9
) (
    input logic clk,
    input logic rst_n,

    mws_credit_if.writeback credit,
    mws_ldtag_if.writeback  ldtag,
    mws_issue_if.sink       issue,
    mws_rf_if.writer        rf,
    mws_wb_if.writeback     wb,

    // ALU request transfers
    input logic [NUM_SCHED-1:0]                alu_fire,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_fire_tag,

    // ALU results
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

  localparam int unsigned BANK_W = $clog2(NUM_BANKS);
  localparam int unsigned ALU_ENTRIES = ALU_TAGS * NUM_SCHED;
  localparam int unsigned SFU_BASE = ALU_ENTRIES;
  localparam int unsigned LSU_BASE = SFU_BASE + SFU_TAGS;
  localparam int unsigned NUM_ENTRIES = LSU_BASE + LSU_RESULTS;
  localparam logic [NUM_ENTRIES-1:0] SFU_MEMBERS = ((NUM_ENTRIES'(1) << SFU_TAGS) - 1) << SFU_BASE;
  localparam logic [NUM_ENTRIES-1:0] LSU_MEMBERS = ((NUM_ENTRIES'(1) << LSU_RESULTS) - 1) << LSU_BASE;

  if (ROW_W != WARP_W + VREG_W - BANK_W) begin : g_bad_row
    $error("ROW_W must hold the warp and the register bits above the bank");
  end

  if (ALU_LATENCY < 2) begin : g_bad_latency
    $error("the compare merge picks its target one cycle ahead of the ALU result");
  end

  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic [VREG_W-1:0]    dst;
    logic [NUM_LANES-1:0] mask;
    logic [PC_W-1:0]      pc;
    logic [BANK_W-1:0]    bank;
    logic [ROW_W-1:0]     row;
  } target_t;

  function automatic target_t make_target(
      input logic [WARP_W-1:0] warp, input logic [VREG_W-1:0] dst, input logic [NUM_LANES-1:0] mask,
      input logic [PC_W-1:0] pc);
    target_t target;
    target.warp = warp;
    target.dst  = dst;
    target.mask = mask;
    target.pc   = pc;
    target.bank = dst[BANK_W-1:0] + warp[BANK_W-1:0];
    target.row  = {warp, dst[VREG_W-1:BANK_W]};
    return target;
  endfunction

  // ---------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------
  // Entries are numbered ALU port 0, ALU port 1, SFU, then LSU.
  logic    [NUM_ENTRIES-1:0]                  waiting_q;
  target_t [NUM_ENTRIES-1:0]                  target_q;
  logic    [NUM_ENTRIES-1:0][      VEC_W-1:0] data_q;

  logic    [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_reserved_q;
  logic    [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_pred_q;
  logic    [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_full_q;
  logic    [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_superseded_q;
  logic    [   SFU_TAGS-1:0]                  sfu_reserved_q;

  logic    [NUM_ENTRIES-1:0]                  arrive;
  logic    [NUM_ENTRIES-1:0]                  eligible;
  logic    [NUM_ENTRIES-1:0]                  grant;
  logic    [  NUM_BANKS-1:0][NUM_ENTRIES-1:0] bank_grant;

  // ---------------------------------------------------------------------------
  // ALU buffers
  // ---------------------------------------------------------------------------
  logic    [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_hit;
  logic    [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_pred_hit;
  logic    [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_alloc_hit;
  logic    [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_chain_hit;
  logic    [  NUM_SCHED-1:0][   ALU_TAGS-1:0] alu_arrive;

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      credit.alu_free[s]     = ~&alu_reserved_q[s];
      credit.alu_free_tag[s] = '0;
      for (int e = ALU_TAGS - 1; e >= 0; e--) begin
        if (!alu_reserved_q[s][e]) begin
          credit.alu_free_tag[s] = ALU_TAG_W'(e);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ALU arrival shadow
  // ---------------------------------------------------------------------------
  // Every result returns exactly ALU_LATENCY cycles after its request
  // transfer, so its arrival is tracked here from the transfer. Forwarding and
  // the compare merge use this shadow instead of the result valid and tag,
  // which keeps the result port out of the select loop. The checker compares
  // the port with the shadow.
  logic [NUM_SCHED-1:0][ALU_LATENCY-1:0][ALU_TAGS-1:0] due_q;
  logic [NUM_SCHED-1:0][   ALU_TAGS-1:0]               alu_due;
  logic [NUM_SCHED-1:0][   ALU_TAGS-1:0]               alu_due_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SCHED; s++) begin
        due_q[s][0] <= alu_fire[s] ? (ALU_TAGS'(1) << alu_fire_tag[s]) : '0;
        for (int k = 1; k < ALU_LATENCY; k++) begin
          due_q[s][k] <= due_q[s][k-1];
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      alu_due[s]      = due_q[s][ALU_LATENCY-1];
      alu_due_next[s] = due_q[s][ALU_LATENCY-2];
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int e = 0; e < ALU_TAGS; e++) begin
        alu_hit[s][e] = alu_rsp_valid[s] && (alu_rsp_tag[s] == ALU_TAG_W'(e));
        alu_pred_hit[s][e] = alu_due[s][e] && alu_pred_q[s][e];
        alu_alloc_hit[s][e] = credit.alu_alloc[s] && (credit.alu_free_tag[s] == ALU_TAG_W'(e));
        alu_chain_hit[s][e] = issue.valid[s] && issue.to_coll[s] && issue.chain[s] &&
            (issue.chain_tag[s] == ALU_TAG_W'(e));
        alu_arrive[s][e] = alu_hit[s][e] && !alu_pred_q[s][e];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alu_reserved_q   <= '0;
      alu_pred_q       <= '0;
      alu_full_q       <= '0;
      alu_superseded_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SCHED; s++) begin
        for (int e = 0; e < ALU_TAGS; e++) begin
          if (alu_alloc_hit[s][e]) begin
            alu_reserved_q[s][e]   <= 1'b1;
            alu_pred_q[s][e]       <= credit.alu_dst_pred[s];
            alu_full_q[s][e]       <= credit.alu_full[s];
            alu_superseded_q[s][e] <= 1'b0;
          end else begin
            if (grant[s*ALU_TAGS+e] || alu_pred_hit[s][e]) begin
              alu_reserved_q[s][e] <= 1'b0;
            end
            if (alu_chain_hit[s][e]) begin
              alu_superseded_q[s][e] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Predicate merges
  // ---------------------------------------------------------------------------
  // The compare target is picked one cycle before the result arrives, so only
  // the result data runs from the port into the predicate file.
  logic    [NUM_SCHED-1:0][ALU_TAGS-1:0] pred_due;
  target_t [NUM_SCHED-1:0]               pred_target;
  logic    [NUM_SCHED-1:0]               pred_valid_q;
  target_t [NUM_SCHED-1:0]               pred_target_q;

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      pred_due[s]    = alu_due_next[s] & alu_pred_q[s];
      pred_target[s] = '0;
      for (int e = 0; e < ALU_TAGS; e++) begin
        pred_target[s] |= target_q[s*ALU_TAGS+e] & {$bits(target_t) {pred_due[s][e]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pred_valid_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SCHED; s++) begin
        pred_valid_q[s] <= |pred_due[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    pred_target_q <= pred_target;
  end

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      wb.pwr_valid[s] = pred_valid_q[s];
      wb.pwr_warp[s]  = pred_target_q[s].warp;
      wb.pwr_reg[s]   = pred_target_q[s].dst[PREG_W-1:0];
      wb.pwr_mask[s]  = pred_target_q[s].mask;
      wb.pwr_data[s]  = alu_rsp_data[s][NUM_LANES-1:0];
      pwrite_pc[s]    = pred_target_q[s].pc;
    end
  end

  // ---------------------------------------------------------------------------
  // Forwarding shadow
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int e = 0; e < ALU_TAGS; e++) begin
        wb.fwd_ok[s][e] = alu_reserved_q[s][e] && !waiting_q[s*ALU_TAGS+e] &&
            !alu_due[s][e] && !alu_superseded_q[s][e] && alu_full_q[s][e] && !alu_pred_q[s][e];
        wb.fwd_warp[s][e] = target_q[s*ALU_TAGS+e].warp;
        wb.fwd_reg[s][e] = target_q[s*ALU_TAGS+e].dst;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SFU buffer
  // ---------------------------------------------------------------------------
  logic                sfu_accept;
  logic [SFU_TAGS-1:0] sfu_alloc_hit;
  logic [SFU_TAGS-1:0] sfu_arrive;

  always_comb begin
    credit.sfu_free     = ~&sfu_reserved_q;
    credit.sfu_free_tag = '0;
    for (int k = SFU_TAGS - 1; k >= 0; k--) begin
      if (!sfu_reserved_q[k]) begin
        credit.sfu_free_tag = SFU_TAG_W'(k);
      end
    end
  end

  // Every SFU response carries the tag of an entry reserved at dispatch, and
  // that entry stays empty until its result is accepted, so the SFU is never
  // held off outside reset.
  assign sfu_rsp_ready = rst_n;
  assign sfu_accept    = sfu_rsp_valid && sfu_rsp_ready;

  always_comb begin
    for (int k = 0; k < SFU_TAGS; k++) begin
      sfu_alloc_hit[k] = credit.sfu_alloc && (credit.sfu_free_tag == SFU_TAG_W'(k));
      sfu_arrive[k]    = sfu_accept && (sfu_rsp_tag == SFU_TAG_W'(k));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sfu_reserved_q <= '0;
    end else begin
      for (int k = 0; k < SFU_TAGS; k++) begin
        if (sfu_alloc_hit[k]) begin
          sfu_reserved_q[k] <= 1'b1;
        end else if (grant[SFU_BASE+k]) begin
          sfu_reserved_q[k] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // LSU buffer
  // ---------------------------------------------------------------------------
  logic [LSU_RESULTS-1:0] lsu_free;
  logic [LSU_RESULTS-1:0] lsu_slot;
  logic                   lsu_accept;
  logic                   lsu_fill;
  logic [LSU_RESULTS-1:0] lsu_arrive;

  always_comb begin
    lsu_free = ~waiting_q[LSU_BASE+:LSU_RESULTS];
    lsu_slot = '0;
    for (int k = LSU_RESULTS - 1; k >= 0; k--) begin
      if (lsu_free[k]) begin
        lsu_slot    = '0;
        lsu_slot[k] = 1'b1;
      end
    end
  end

  // An error response needs no entry but still waits for a free one, which
  // keeps ready independent of the response payload.
  assign lsu_rsp_ready       = rst_n && (|lsu_free);
  assign lsu_accept          = lsu_rsp_valid && lsu_rsp_ready;
  assign lsu_fill            = lsu_accept && !lsu_rsp_error;

  assign lsu_arrive          = lsu_slot & {LSU_RESULTS{lsu_fill}};

  assign ldtag.lookup_tag    = lsu_rsp_tag;
  assign ldtag.release_valid = lsu_accept;
  assign ldtag.release_tag   = lsu_rsp_tag;

  // ---------------------------------------------------------------------------
  // Load errors
  // ---------------------------------------------------------------------------
  assign wb.lderr_valid      = lsu_accept && lsu_rsp_error;
  assign wb.lderr_warp       = ldtag.lookup_warp;
  assign wb.lderr_pc         = ldtag.lookup_pc;
  assign wb.lderr_mask       = ldtag.lookup_mask;

  // ---------------------------------------------------------------------------
  // Entry updates
  // ---------------------------------------------------------------------------
  assign arrive              = {lsu_arrive, sfu_arrive, alu_arrive};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= (waiting_q & ~grant) | arrive;
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      for (int e = 0; e < ALU_TAGS; e++) begin
        if (alu_alloc_hit[s][e]) begin
          target_q[s*ALU_TAGS+e] <= make_target(credit.alu_warp[s], credit.alu_dst[s],
                                                credit.alu_mask[s], credit.alu_pc[s]);
        end
        if (alu_arrive[s][e]) begin
          data_q[s*ALU_TAGS+e] <= alu_rsp_data[s];
        end
      end
    end

    for (int k = 0; k < SFU_TAGS; k++) begin
      if (sfu_alloc_hit[k]) begin
        target_q[SFU_BASE+k] <=
            make_target(credit.sfu_warp, credit.sfu_dst, credit.sfu_mask, credit.sfu_pc);
      end
      if (sfu_arrive[k]) begin
        data_q[SFU_BASE+k] <= sfu_rsp_data;
      end
    end

    for (int k = 0; k < LSU_RESULTS; k++) begin
      if (lsu_arrive[k]) begin
        target_q[LSU_BASE+k] <= make_target(
            ldtag.lookup_warp, ldtag.lookup_dst, ldtag.lookup_mask, ldtag.lookup_pc
        );
        data_q[LSU_BASE+k] <= lsu_rsp_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank write arbitration
  // ---------------------------------------------------------------------------
  logic [NUM_ENTRIES-1:0][BANK_W-1:0] entry_bank;

  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      entry_bank[i] = target_q[i].bank;
    end
  end

  mws_write_arbiter #(
      .NUM_ENTRIES  (NUM_ENTRIES),
      .NUM_BANKS    (NUM_BANKS),
      .NUM_GROUPS   (2),
      .GROUP_MEMBERS({LSU_MEMBERS, SFU_MEMBERS})
  ) u_arbiter (
      .clk       (clk),
      .rst_n     (rst_n),
      .arrive    (arrive),
      .waiting   (waiting_q),
      .bank      (entry_bank),
      .eligible  (eligible),
      .grant     (grant),
      .bank_grant(bank_grant)
  );

  // ---------------------------------------------------------------------------
  // Bank write ports
  // ---------------------------------------------------------------------------
  // The SFU and LSU buffers each offer one entry per cycle, so their data is
  // narrowed to one candidate before the bank multiplexers.
  logic [VEC_W-1:0] sfu_candidate_data;
  logic [VEC_W-1:0] lsu_candidate_data;

  always_comb begin
    sfu_candidate_data = '0;
    for (int k = 0; k < SFU_TAGS; k++) begin
      sfu_candidate_data |= data_q[SFU_BASE+k] & {VEC_W{eligible[SFU_BASE+k]}};
    end
    lsu_candidate_data = '0;
    for (int k = 0; k < LSU_RESULTS; k++) begin
      lsu_candidate_data |= data_q[LSU_BASE+k] & {VEC_W{eligible[LSU_BASE+k]}};
    end
  end

  target_t [NUM_BANKS-1:0] write_target;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      write_target[b] = '0;
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        write_target[b] |= target_q[i] & {$bits(target_t) {bank_grant[b][i]}};
      end

      rf.wr_data[b] = '0;
      for (int i = 0; i < ALU_ENTRIES; i++) begin
        rf.wr_data[b] |= data_q[i] & {VEC_W{bank_grant[b][i]}};
      end
      rf.wr_data[b] |= sfu_candidate_data & {VEC_W{|bank_grant[b][SFU_BASE+:SFU_TAGS]}};
      rf.wr_data[b] |= lsu_candidate_data & {VEC_W{|bank_grant[b][LSU_BASE+:LSU_RESULTS]}};

      rf.wr_en[b]      = |bank_grant[b];
      rf.wr_row[b]     = write_target[b].row;
      rf.wr_mask[b]    = write_target[b].mask;

      wb.vclr_valid[b] = rf.wr_en[b];
      wb.vclr_warp[b]  = write_target[b].warp;
      wb.vclr_reg[b]   = write_target[b].dst;
      vwrite_pc[b]     = write_target[b].pc;
    end

    // Failed load releases its destination without a write
    wb.vclr_valid[NUM_BANKS] = wb.lderr_valid;
    wb.vclr_warp[NUM_BANKS]  = ldtag.lookup_warp;
    wb.vclr_reg[NUM_BANKS]   = ldtag.lookup_dst;
  end

endmodule
