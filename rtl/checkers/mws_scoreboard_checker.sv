// =============================================================================
// mws_scoreboard_checker.sv
// Scoreboard invariants and release rules
// =============================================================================

module mws_scoreboard_checker
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned NUM_BANKS = 4
) (
    input logic                                               clk,
    input logic                                               rst_n,
          mws_launch_if.sink                                  launch,
          mws_head_if.sink                                    head,
          mws_issue_if.sink                                   issue,
          mws_wb_if.sink                                      wb,
          mws_sb_if.scoreboard                                sb,
    input logic                [NUM_WARPS-1:0][NUM_VREGS-1:0] pending_q,
    input logic                [NUM_WARPS-1:0][NUM_PREGS-1:0] pred_pending_q,
    input logic                [NUM_WARPS-1:0]                chain_open_q,
    input logic                [NUM_WARPS-1:0][   VREG_W-1:0] chain_reg_q
);

  localparam int unsigned NUM_RELEASES = NUM_BANKS + 1;

  // ---------------------------------------------------------------------------
  // Auxiliary flags
  // ---------------------------------------------------------------------------
  logic fwd_duplicate;
  logic release_idle;
  logic release_duplicate;
  logic pred_release_idle;
  logic pred_release_duplicate;
  logic set_meets_release;
  logic pred_set_meets_release;
  logic write_after_write;
  logic bad_chain_issue;
  logic chain_without_pending;
  logic wrong_scheduler;
  logic fwd_unused_source;
  logic output_unknown;

  always_comb begin
    fwd_duplicate          = 1'b0;
    release_idle           = 1'b0;
    release_duplicate      = 1'b0;
    pred_release_idle      = 1'b0;
    pred_release_duplicate = 1'b0;
    set_meets_release      = 1'b0;
    pred_set_meets_release = 1'b0;
    write_after_write      = 1'b0;
    bad_chain_issue        = 1'b0;
    chain_without_pending  = 1'b0;
    wrong_scheduler        = 1'b0;
    fwd_unused_source      = 1'b0;
    output_unknown         = $isunknown(sb.clear);

    // Forwarding shadow
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      for (int unsigned e = 0; e < ALU_TAGS; e++) begin
        for (int unsigned f = e + 1; f < ALU_TAGS; f++) begin
          if (wb.fwd_ok[s][e] && wb.fwd_ok[s][f] && (wb.fwd_warp[s][e] == wb.fwd_warp[s][f]) &&
              (wb.fwd_reg[s][e] == wb.fwd_reg[s][f])) begin
            fwd_duplicate = 1'b1;
          end
        end
      end
    end

    // Releases
    for (int unsigned b = 0; b < NUM_RELEASES; b++) begin
      if (wb.vclr_valid[b]) begin
        if (!pending_q[wb.vclr_warp[b]][wb.vclr_reg[b]]) release_idle = 1'b1;
        for (int unsigned c = b + 1; c < NUM_RELEASES; c++) begin
          if (wb.vclr_valid[c] && (wb.vclr_warp[c] == wb.vclr_warp[b]) &&
              (wb.vclr_reg[c] == wb.vclr_reg[b])) begin
            release_duplicate = 1'b1;
          end
        end
      end
    end
    for (int unsigned p = 0; p < NUM_SCHED; p++) begin
      if (wb.pwr_valid[p]) begin
        if (!pred_pending_q[wb.pwr_warp[p]][wb.pwr_reg[p]]) pred_release_idle = 1'b1;
        for (int unsigned q = p + 1; q < NUM_SCHED; q++) begin
          if (wb.pwr_valid[q] && (wb.pwr_warp[q] == wb.pwr_warp[p]) &&
              (wb.pwr_reg[q] == wb.pwr_reg[p])) begin
            pred_release_duplicate = 1'b1;
          end
        end
      end
    end

    // Sets at issue
    for (int unsigned s = 0; s < NUM_SCHED; s++) begin
      if (issue.valid[s] && (NUM_SCHED > 1) && (issue.warp[s][0] != 1'(s))) wrong_scheduler = 1'b1;
      if (issue.valid[s] && issue.to_coll[s]) begin
        if (issue.entry[s].dst_en) begin
          if (pending_q[issue.warp[s]][issue.entry[s].dst] && !issue.chain[s]) begin
            write_after_write = 1'b1;
          end
          for (int unsigned b = 0; b < NUM_RELEASES; b++) begin
            if (wb.vclr_valid[b] && (wb.vclr_warp[b] == issue.warp[s]) &&
                (wb.vclr_reg[b] == issue.entry[s].dst) && !issue.chain[s]) begin
              set_meets_release = 1'b1;
            end
          end
        end
        if (issue.entry[s].dst_pred) begin
          if (pred_pending_q[issue.warp[s]][issue.entry[s].dst[PREG_W-1:0]]) begin
            write_after_write = 1'b1;
          end
          for (int unsigned p = 0; p < NUM_SCHED; p++) begin
            if (wb.pwr_valid[p] && (wb.pwr_warp[p] == issue.warp[s]) &&
                (wb.pwr_reg[p] == issue.entry[s].dst[PREG_W-1:0])) begin
              pred_set_meets_release = 1'b1;
            end
          end
        end
        if (issue.chain[s]) begin
          if (!sb.chain[issue.warp[s]] || chain_open_q[issue.warp[s]] ||
              (issue.chain_tag[s] != sb.chain_tag[issue.warp[s]])) begin
            bad_chain_issue = 1'b1;
          end
        end
      end
    end

    // State and outputs
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      if (chain_open_q[w] && !pending_q[w][chain_reg_q[w]]) chain_without_pending = 1'b1;
      if (head.valid[w] && $isunknown(
              {sb.dep_ready[w], sb.guard_ready[w], sb.long_wait[w], sb.fwd[w], sb.chain[w]}
          )) begin
        output_unknown = 1'b1;
      end
      for (int unsigned k = 0; k < NUM_SRCS; k++) begin
        if (sb.fwd[w][k] && !head.entry[w].src_en[k]) fwd_unused_source = 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_fwd_unique :
  assert property (!fwd_duplicate)
  else $error("two forwarding entries name one warp and register");

  a_release_pending :
  assert property (!release_idle)
  else $error("vector release of a register that is not pending");

  a_release_unique :
  assert property (!release_duplicate)
  else $error("two releases of one vector register in a cycle");

  a_pred_release_pending :
  assert property (!pred_release_idle)
  else $error("predicate release of a predicate that is not pending");

  a_pred_release_unique :
  assert property (!pred_release_duplicate)
  else $error("two releases of one predicate in a cycle");

  a_set_release :
  assert property (!set_meets_release)
  else $error("unchained issue sets a register released in the same cycle");

  a_pred_set_release :
  assert property (!pred_set_meets_release)
  else $error("issue sets a predicate released in the same cycle");

  a_waw :
  assert property (!write_after_write)
  else $error("issue to a pending destination without a chain");

  a_chain_issue :
  assert property (!bad_chain_issue)
  else $error("chained issue that the scoreboard did not offer");

  a_chain_pending :
  assert property (!chain_without_pending)
  else $error("open chain on a register that is not pending");

  a_issue_scheduler :
  assert property (!wrong_scheduler)
  else $error("issue of a warp owned by the other scheduler");

  a_fwd_source :
  assert property (!fwd_unused_source)
  else $error("forward offered for an unused source");

  a_launch_clear :
  assert property (launch.start |-> sb.clear[launch.warp])
  else $error("launch of a warp with pending writes");

  a_launch_clear_after :
  assert property (launch.start |=> sb.clear[$past(launch.warp)])
  else $error("scoreboard not clear after launch");

  a_outputs_known :
  assert property (!output_unknown)
  else $error("scoreboard output unknown for a valid head");

endmodule
