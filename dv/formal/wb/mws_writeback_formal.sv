// =============================================================================
// mws_writeback_formal.sv
// Formal harness for the result buffers and bank writes
// =============================================================================

module mws_writeback_formal
  import mws_pkg::*;
#(
    parameter  int unsigned NUM_SCHED   = 1,
    parameter  int unsigned NUM_BANKS   = 4,
    localparam int unsigned BANK_W      = $clog2(NUM_BANKS),
    localparam int unsigned ROW_W       = WARP_W + VREG_W - BANK_W,
    localparam int unsigned SFU_BASE    = ALU_TAGS * NUM_SCHED,
    localparam int unsigned LSU_BASE    = SFU_BASE + SFU_TAGS,
    localparam int unsigned NUM_ENTRIES = LSU_BASE + LSU_RESULTS
) (
    input logic clk,

    // Free inputs, new values every cycle
    input logic reset_request,

    input logic [NUM_SCHED-1:0]                alu_alloc,
    input logic [NUM_SCHED-1:0][   WARP_W-1:0] alu_warp,
    input logic [NUM_SCHED-1:0][   VREG_W-1:0] alu_dst,
    input logic [NUM_SCHED-1:0]                alu_dst_pred,
    input logic [NUM_SCHED-1:0][NUM_LANES-1:0] alu_mask,
    input logic [NUM_SCHED-1:0]                alu_full,
    input logic [NUM_SCHED-1:0][     PC_W-1:0] alu_pc,
    input logic [NUM_SCHED-1:0]                alu_fire,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_fire_tag,
    input logic [NUM_SCHED-1:0][    VEC_W-1:0] alu_rsp_data,

    input logic                 sfu_alloc,
    input logic [   WARP_W-1:0] sfu_warp,
    input logic [   VREG_W-1:0] sfu_dst,
    input logic [NUM_LANES-1:0] sfu_mask,
    input logic [     PC_W-1:0] sfu_pc,
    input logic                 sfu_rsp_valid,
    input logic [SFU_TAG_W-1:0] sfu_rsp_tag,
    input logic [    VEC_W-1:0] sfu_rsp_data,

    input logic                  lsu_rsp_valid,
    input logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    input logic [     VEC_W-1:0] lsu_rsp_data,
    input logic                  lsu_rsp_error,
    input logic [    WARP_W-1:0] lookup_warp,
    input logic [    VREG_W-1:0] lookup_dst,
    input logic [ NUM_LANES-1:0] lookup_mask,
    input logic [      PC_W-1:0] lookup_pc,

    input logic [NUM_SCHED-1:0]                issue_valid,
    input logic [NUM_SCHED-1:0]                issue_to_coll,
    input logic [NUM_SCHED-1:0]                issue_chain,
    input logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] issue_chain_tag
);

  // A write is followed by the low data bits only. Every data bit takes the
  // same path, and the other bits are then dropped from the model.
  localparam int unsigned TOKEN_W = 2;

  function automatic logic [BANK_W-1:0] bank_of(logic [WARP_W-1:0] warp, logic [VREG_W-1:0] dst);
    return BANK_W'(dst + VREG_W'(warp));
  endfunction

  function automatic logic [ROW_W-1:0] row_of(logic [WARP_W-1:0] warp, logic [VREG_W-1:0] dst);
    return {warp, dst[VREG_W-1:BANK_W]};
  endfunction

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic rst_n;

  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started && !reset_request;

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  mws_credit_if #(.NUM_SCHED(NUM_SCHED)) credit ();
  mws_ldtag_if #(.NUM_SCHED(NUM_SCHED)) ldtag ();
  mws_issue_if #(.NUM_SCHED(NUM_SCHED)) issue ();
  mws_rf_if #(
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W)
  ) rf ();
  mws_wb_if #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS)
  ) wb ();

  logic [NUM_SCHED-1:0]                alu_rsp_valid;
  logic [NUM_SCHED-1:0][ALU_TAG_W-1:0] alu_rsp_tag;
  logic                                sfu_rsp_ready;
  logic                                lsu_rsp_ready;
  logic [NUM_BANKS-1:0][     PC_W-1:0] vwrite_pc;
  logic [NUM_SCHED-1:0][     PC_W-1:0] pwrite_pc;

  assign credit.alu_alloc    = alu_alloc;
  assign credit.alu_warp     = alu_warp;
  assign credit.alu_dst      = alu_dst;
  assign credit.alu_dst_pred = alu_dst_pred;
  assign credit.alu_mask     = alu_mask;
  assign credit.alu_full     = alu_full;
  assign credit.alu_pc       = alu_pc;
  assign credit.sfu_alloc    = sfu_alloc;
  assign credit.sfu_warp     = sfu_warp;
  assign credit.sfu_dst      = sfu_dst;
  assign credit.sfu_mask     = sfu_mask;
  assign credit.sfu_pc       = sfu_pc;
  assign ldtag.lookup_warp   = lookup_warp;
  assign ldtag.lookup_dst    = lookup_dst;
  assign ldtag.lookup_mask   = lookup_mask;
  assign ldtag.lookup_pc     = lookup_pc;
  assign issue.valid         = issue_valid;
  assign issue.to_coll       = issue_to_coll;
  assign issue.chain         = issue_chain;
  assign issue.chain_tag     = issue_chain_tag;

  mws_writeback #(
      .NUM_SCHED(NUM_SCHED),
      .NUM_BANKS(NUM_BANKS),
      .ROW_W    (ROW_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .credit       (credit),
      .ldtag        (ldtag),
      .issue        (issue),
      .rf           (rf),
      .wb           (wb),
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
  // Environment
  // ---------------------------------------------------------------------------
  // Dispatch takes an offered entry and sends each ALU request once. The ALU
  // returns it exactly ALU_LATENCY cycles after the transfer, and the SFU
  // answers only a request that holds its entry. LSU responses are free.
  logic [NUM_SCHED-1:0][   ALU_TAGS-1:0]                alu_res;
  logic [NUM_SCHED-1:0][   ALU_TAGS-1:0]                alu_pred;
  logic [NUM_SCHED-1:0][   ALU_TAGS-1:0]                alu_owed;
  logic [NUM_SCHED-1:0][ALU_LATENCY-1:0]                pipe_valid;
  logic [NUM_SCHED-1:0][ALU_LATENCY-1:0][ALU_TAG_W-1:0] pipe_tag;
  logic [ SFU_TAGS-1:0]                                 sfu_res;
  logic [ SFU_TAGS-1:0]                                 sfu_owed;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      alu_rsp_valid[s] = pipe_valid[s][ALU_LATENCY-1];
      alu_rsp_tag[s]   = pipe_tag[s][ALU_LATENCY-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_valid <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        pipe_valid[s][0] <= alu_fire[s];
        pipe_tag[s][0]   <= alu_fire_tag[s];
        for (int unsigned k = 1; k < ALU_LATENCY; k++) begin
          pipe_valid[s][k] <= pipe_valid[s][k-1];
          pipe_tag[s][k]   <= pipe_tag[s][k-1];
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        if (alu_alloc[s]) assume (credit.alu_free[s]);
        if (alu_fire[s]) assume (alu_owed[s][alu_fire_tag[s]]);
      end
      if (sfu_alloc) assume (credit.sfu_free);
      if (sfu_rsp_valid) assume (sfu_owed[sfu_rsp_tag]);
    end
  end

  // ---------------------------------------------------------------------------
  // Shadow of the entries
  // ---------------------------------------------------------------------------
  // An entry waits from the cycle after its result is taken until its write.
  logic [NUM_ENTRIES-1:0]                sh_wait;
  logic [NUM_ENTRIES-1:0][   WARP_W-1:0] sh_warp;
  logic [NUM_ENTRIES-1:0][   VREG_W-1:0] sh_dst;
  logic [NUM_ENTRIES-1:0][NUM_LANES-1:0] sh_mask;
  logic [NUM_ENTRIES-1:0][     PC_W-1:0] sh_pc;
  logic [NUM_ENTRIES-1:0][  TOKEN_W-1:0] sh_token;

  logic [NUM_ENTRIES-1:0]                arrive;
  logic [NUM_ENTRIES-1:0][  TOKEN_W-1:0] arrive_token;
  logic [NUM_ENTRIES-1:0]                written;
  logic [NUM_ENTRIES-1:0][   BANK_W-1:0] sh_bank;
  logic                                  sfu_take;
  logic                                  lsu_take;
  logic                                  lsu_fill;
  logic [LSU_RESULTS-1:0]                lsu_slot;

  assign sfu_take = sfu_rsp_valid && sfu_rsp_ready;
  assign lsu_take = lsu_rsp_valid && lsu_rsp_ready;
  assign lsu_fill = lsu_take && !lsu_rsp_error;
  assign lsu_slot = dut.lsu_arrive;

  always_comb begin
    arrive       = '0;
    arrive_token = '0;
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      if (alu_rsp_valid[s] && !alu_pred[s][alu_rsp_tag[s]]) begin
        arrive[s*ALU_TAGS+alu_rsp_tag[s]]       = 1'b1;
        arrive_token[s*ALU_TAGS+alu_rsp_tag[s]] = alu_rsp_data[s][TOKEN_W-1:0];
      end
    end
    if (sfu_take) begin
      arrive[SFU_BASE+sfu_rsp_tag]       = 1'b1;
      arrive_token[SFU_BASE+sfu_rsp_tag] = sfu_rsp_data[TOKEN_W-1:0];
    end
    for (int unsigned k = 0; k < LSU_RESULTS; k++) begin
      if (lsu_slot[k]) begin
        arrive[LSU_BASE+k]       = 1'b1;
        arrive_token[LSU_BASE+k] = lsu_rsp_data[TOKEN_W-1:0];
      end
    end

    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      sh_bank[i] = bank_of(sh_warp[i], sh_dst[i]);
      written[i] = 1'b0;
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        if (dut.bank_grant[b][i]) written[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alu_res  <= '0;
      alu_owed <= '0;
      sfu_res  <= '0;
      sfu_owed <= '0;
      sh_wait  <= '0;
    end else begin
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        for (int unsigned e = 0; e < ALU_TAGS; e++) begin
          if (alu_alloc[s] && credit.alu_free_tag[s] == ALU_TAG_W'(e)) begin
            alu_res[s][e]  <= 1'b1;
            alu_owed[s][e] <= 1'b1;
            alu_pred[s][e] <= alu_dst_pred[s];
          end else begin
            if (written[s*ALU_TAGS+e]) alu_res[s][e] <= 1'b0;
            if (alu_rsp_valid[s] && alu_rsp_tag[s] == ALU_TAG_W'(e) && alu_pred[s][e]) begin
              alu_res[s][e] <= 1'b0;
            end
            if (alu_fire[s] && alu_fire_tag[s] == ALU_TAG_W'(e)) alu_owed[s][e] <= 1'b0;
          end
        end
      end

      for (int unsigned k = 0; k < SFU_TAGS; k++) begin
        if (sfu_alloc && credit.sfu_free_tag == SFU_TAG_W'(k)) begin
          sfu_res[k]  <= 1'b1;
          sfu_owed[k] <= 1'b1;
        end else begin
          if (written[SFU_BASE+k]) sfu_res[k] <= 1'b0;
          if (sfu_take && sfu_rsp_tag == SFU_TAG_W'(k)) sfu_owed[k] <= 1'b0;
        end
      end

      sh_wait <= (sh_wait & ~written) | arrive;
    end
  end

  // Targets are recorded when the entry is reserved, or for a load when its
  // result arrives
  always_ff @(posedge clk) begin
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      for (int unsigned e = 0; e < ALU_TAGS; e++) begin
        if (alu_alloc[s] && credit.alu_free_tag[s] == ALU_TAG_W'(e)) begin
          sh_warp[s*ALU_TAGS+e] <= alu_warp[s];
          sh_dst[s*ALU_TAGS+e]  <= alu_dst[s];
          sh_mask[s*ALU_TAGS+e] <= alu_mask[s];
          sh_pc[s*ALU_TAGS+e]   <= alu_pc[s];
        end
      end
    end
    for (int unsigned k = 0; k < SFU_TAGS; k++) begin
      if (sfu_alloc && credit.sfu_free_tag == SFU_TAG_W'(k)) begin
        sh_warp[SFU_BASE+k] <= sfu_warp;
        sh_dst[SFU_BASE+k]  <= sfu_dst;
        sh_mask[SFU_BASE+k] <= sfu_mask;
        sh_pc[SFU_BASE+k]   <= sfu_pc;
      end
    end
    for (int unsigned k = 0; k < LSU_RESULTS; k++) begin
      if (lsu_slot[k]) begin
        sh_warp[LSU_BASE+k] <= lookup_warp;
        sh_dst[LSU_BASE+k]  <= lookup_dst;
        sh_mask[LSU_BASE+k] <= lookup_mask;
        sh_pc[LSU_BASE+k]   <= lookup_pc;
      end
    end
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (arrive[i]) sh_token[i] <= arrive_token[i];
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      // An ALU result always finds its entry reserved and empty, and is taken
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        assert (credit.alu_free[s] == !(&alu_res[s]));
        if (credit.alu_free[s]) assert (!alu_res[s][credit.alu_free_tag[s]]);
        if (alu_rsp_valid[s]) begin
          assert (alu_res[s][alu_rsp_tag[s]]);
          assert (!sh_wait[s*ALU_TAGS+alu_rsp_tag[s]]);
          assert (dut.arrive[s*ALU_TAGS+alu_rsp_tag[s]] == !alu_pred[s][alu_rsp_tag[s]]);
        end
      end

      // SFU results are always taken, LSU results while an entry is free
      assert (credit.sfu_free == !(&sfu_res));
      if (credit.sfu_free) assert (!sfu_res[credit.sfu_free_tag]);
      assert (sfu_rsp_ready);
      if (sfu_rsp_valid) assert (!sh_wait[SFU_BASE+sfu_rsp_tag]);
      assert (lsu_rsp_ready == !(&sh_wait[LSU_BASE+:LSU_RESULTS]));
      assert ((lsu_slot & (lsu_slot - 1'b1)) == '0);
      if (lsu_slot != '0) assert (lsu_fill);
      assert ((lsu_slot & sh_wait[LSU_BASE+:LSU_RESULTS]) == '0);
      if (lsu_fill) assert (lsu_slot != '0);
      assert (wb.lderr_valid == (lsu_take && lsu_rsp_error));
      assert (wb.vclr_valid[NUM_BANKS] == wb.lderr_valid);
      if (wb.lderr_valid) begin
        assert (wb.vclr_warp[NUM_BANKS] == lookup_warp);
        assert (wb.vclr_reg[NUM_BANKS] == lookup_dst);
      end

      // Each write carries one waiting result to its own register, once
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        assert (rf.wr_en[b] == |dut.bank_grant[b]);
        assert ((dut.bank_grant[b] & (dut.bank_grant[b] - 1'b1)) == '0);
        assert (wb.vclr_valid[b] == rf.wr_en[b]);
        for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
          if (dut.bank_grant[b][i]) begin
            assert (sh_wait[i]);
            assert (sh_bank[i] == BANK_W'(b));
            assert (rf.wr_row[b] == row_of(sh_warp[i], sh_dst[i]));
            assert (rf.wr_mask[b] == sh_mask[i]);
            assert (rf.wr_data[b][TOKEN_W-1:0] == sh_token[i]);
            assert (wb.vclr_warp[b] == sh_warp[i]);
            assert (wb.vclr_reg[b] == sh_dst[i]);
            assert (vwrite_pc[b] == sh_pc[i]);
          end
        end
      end

      // Agreement with the unit's state, which makes the properties inductive
      assert (dut.waiting_q == sh_wait);
      assert (dut.alu_reserved_q == alu_res);
      assert (dut.sfu_reserved_q == sfu_res);
      for (int unsigned s = 0; s < NUM_SCHED; s++) begin
        for (int unsigned e = 0; e < ALU_TAGS; e++) begin
          logic in_pipe;
          in_pipe = 1'b0;
          for (int unsigned k = 0; k < ALU_LATENCY; k++) begin
            if (pipe_valid[s][k] && pipe_tag[s][k] == ALU_TAG_W'(e)) begin
              assert (!in_pipe);
              in_pipe = 1'b1;
            end
            assert (dut.due_q[s][k][e] == (pipe_valid[s][k] && pipe_tag[s][k] == ALU_TAG_W'(e)));
          end
          assert (alu_res[s][e] == (alu_owed[s][e] || in_pipe || sh_wait[s*ALU_TAGS+e]));
          assert (!(alu_owed[s][e] && in_pipe));
          assert (!(alu_owed[s][e] && sh_wait[s*ALU_TAGS+e]));
          assert (!(in_pipe && sh_wait[s*ALU_TAGS+e]));
          if (alu_res[s][e]) assert (dut.alu_pred_q[s][e] == alu_pred[s][e]);
          if (sh_wait[s*ALU_TAGS+e]) assert (!alu_pred[s][e]);
        end
      end
      for (int unsigned k = 0; k < SFU_TAGS; k++) begin
        assert (sfu_res[k] == (sfu_owed[k] || sh_wait[SFU_BASE+k]));
        assert (!(sfu_owed[k] && sh_wait[SFU_BASE+k]));
      end
      for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
        if (sh_wait[i] || (i < LSU_BASE && (i < SFU_BASE ? alu_res[i/ALU_TAGS][i%ALU_TAGS]
                                                          : sfu_res[i-SFU_BASE]))) begin
          assert (dut.target_q[i].warp == sh_warp[i]);
          assert (dut.target_q[i].dst == sh_dst[i]);
          assert (dut.target_q[i].mask == sh_mask[i]);
          assert (dut.target_q[i].pc == sh_pc[i]);
          assert (dut.target_q[i].bank == sh_bank[i]);
          assert (dut.target_q[i].row == row_of(sh_warp[i], sh_dst[i]));
        end
        if (sh_wait[i]) assert (dut.data_q[i][TOKEN_W-1:0] == sh_token[i]);
        for (int unsigned j = i + 1; j < NUM_ENTRIES; j++) begin
          if (sh_wait[i] && sh_wait[j]) begin
            assert (dut.u_arbiter.older_q[i][j] != dut.u_arbiter.older_q[j][i]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      cover (rf.wr_en == '1);
      cover (!lsu_rsp_ready && lsu_rsp_valid);
      cover (alu_rsp_valid != '0 && sfu_take && lsu_fill);
      cover (sh_wait[NUM_ENTRIES-1:SFU_BASE] == '1);
    end
  end

endmodule
