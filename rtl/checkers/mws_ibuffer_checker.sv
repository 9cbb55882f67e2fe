// =============================================================================
// mws_ibuffer_checker.sv
// Assertions for the per-warp instruction buffers
// =============================================================================

module mws_ibuffer_checker
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             launch_start,
    input logic [   WARP_W-1:0]             launch_warp,
    input logic                             push_valid,
    input logic [   WARP_W-1:0]             push_warp,
    input logic [NUM_WARPS-1:0]             empty_next,
    input logic [NUM_SCHED-1:0]             issue_valid,
    input logic [NUM_SCHED-1:0][WARP_W-1:0] issue_warp,
    input dec_t [NUM_SCHED-1:0]             issue_entry,
    input logic [NUM_WARPS-1:0]             head_valid,
    input dec_t [NUM_WARPS-1:0]             head_entry,
    input logic [NUM_WARPS-1:0]             tail_valid
);

  // ---------------------------------------------------------------------------
  // Occupancy reference
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0] expect_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_empty <= '1;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        expect_empty[w] <= empty_next[w] && !(push_valid && push_warp == WARP_W'(w));
      end
    end
  end

  a_empty_next_exact :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid == ~expect_empty);

  a_no_hole :
  assert property (@(posedge clk) disable iff (!rst_n) (tail_valid & ~head_valid) == '0);

  // ---------------------------------------------------------------------------
  // Push and pop
  // ---------------------------------------------------------------------------
  a_push_into_empty :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !head_valid[push_warp]);

  a_push_not_launching :
  assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && launch_start |-> push_warp != launch_warp);

  for (genvar s = 0; s < NUM_SCHED; s++) begin : g_sched
    a_pop_not_empty :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[s] |-> head_valid[issue_warp[s]]);

    a_pop_head :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[s] |-> issue_entry[s] == head_entry[issue_warp[s]]);

    c_pop_last :
    cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid[s] && !tail_valid[issue_warp[s]]);

    c_pop_first :
    cover property (@(posedge clk) disable iff (!rst_n)
      issue_valid[s] && tail_valid[issue_warp[s]]);
  end

  if (NUM_SCHED > 1) begin : g_dual
    a_pop_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[0] && issue_valid[1] |-> issue_warp[0] != issue_warp[1]);
  end

endmodule
