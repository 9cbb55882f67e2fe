// =============================================================================
// mws_predicate_checker.sv
// Assertions for predicate merges and masks
// =============================================================================

module mws_predicate_checker
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                launch_start,
    input logic [   WARP_W-1:0]                launch_warp,
    input logic [NUM_LANES-1:0]                launch_mask_in,
    input logic [NUM_SCHED-1:0]                pwr_valid,
    input logic [NUM_SCHED-1:0][   WARP_W-1:0] pwr_warp,
    input logic [NUM_SCHED-1:0][   PREG_W-1:0] pwr_reg,
    input logic [NUM_SCHED-1:0][NUM_LANES-1:0] pwr_mask,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] launch_mask,
    input logic [NUM_WARPS-1:0][NUM_LANES-1:0] guard_mask
);

  // ---------------------------------------------------------------------------
  // Launch
  // ---------------------------------------------------------------------------
  a_launch_mask_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) launch_start |-> launch_mask_in != '0);

  // ---------------------------------------------------------------------------
  // Merges
  // ---------------------------------------------------------------------------
  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_port
    a_merge_not_launching :
    assert property (@(posedge clk) disable iff (!rst_n)
      pwr_valid[s] && launch_start |-> pwr_warp[s] != launch_warp);

    a_merge_in_launch_mask :
    assert property (@(posedge clk) disable iff (!rst_n)
      pwr_valid[s] |-> (pwr_mask[s] & ~launch_mask[pwr_warp[s]]) == '0);

    c_merge_last_pred :
    cover property (@(posedge clk) disable iff (!rst_n)
      pwr_valid[s] && pwr_reg[s] == PREG_W'(NUM_PREGS - 1));

    c_merge_partial :
    cover property (@(posedge clk) disable iff (!rst_n)
      pwr_valid[s] && pwr_mask[s] != launch_mask[pwr_warp[s]] && pwr_mask[s] != '0);
  end

  if (NUM_SCHED > 1) begin : g_dual
    a_merge_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
      pwr_valid[0] && pwr_valid[1] |-> pwr_warp[0] != pwr_warp[1] || pwr_reg[0] != pwr_reg[1]);

    // Port s serves only the warps of scheduler s, so two merges in one cycle
    // always belong to different warps.
    a_merge_other_warp :
    assert property (@(posedge clk) disable iff (!rst_n)
      pwr_valid[0] && pwr_valid[1] |-> pwr_warp[0] != pwr_warp[1]);
  end

  // ---------------------------------------------------------------------------
  // Guard masks
  // ---------------------------------------------------------------------------
  for (genvar w = 0; w < NUM_WARPS; w++) begin : g_warp
    a_guard_in_launch_mask :
    assert property (@(posedge clk) disable iff (!rst_n) (guard_mask[w] & ~launch_mask[w]) == '0);
  end

endmodule
