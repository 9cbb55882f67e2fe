// =============================================================================
// mws_predicate.sv
// Predicate registers, launch masks and guard masks
// =============================================================================

module mws_predicate
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
    input logic                 clk,
    input logic                 rst_n,
          mws_launch_if.sink    launch,
          mws_head_if.sink      head,
          mws_wb_if.sink        wb,
          mws_pred_if.predicate pred
);

  typedef logic [NUM_LANES-1:0] lanes_t;

  // ---------------------------------------------------------------------------
  // Launch masks
  // ---------------------------------------------------------------------------
  lanes_t [NUM_WARPS-1:0] launch_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_mask <= '0;
    end else if (launch.start) begin
      launch_mask[launch.warp] <= launch.mask;
    end
  end

  // ---------------------------------------------------------------------------
  // Predicate file
  // ---------------------------------------------------------------------------
  // Contents are data and stay unreset, because every launch clears them.
  lanes_t [NUM_WARPS-1:0][NUM_PREGS-1:0] pred_file;
  lanes_t [NUM_WARPS-1:0][NUM_PREGS-1:0] pred_next;

  always_comb begin
    pred_next = pred_file;
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (wb.pwr_valid[s]) begin
        pred_next[wb.pwr_warp[s]][wb.pwr_reg[s]] =
            (pred_next[wb.pwr_warp[s]][wb.pwr_reg[s]] & ~wb.pwr_mask[s]) |
            (wb.pwr_data[s] & wb.pwr_mask[s]);
      end
    end
    if (launch.start) begin
      pred_next[launch.warp] = '0;
    end
  end

  always_ff @(posedge clk) begin
    pred_file <= pred_next;
  end

  // ---------------------------------------------------------------------------
  // Guard masks
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      lanes_t guard;
      guard = '1;
      if (head.entry[w].guard_en) begin
        guard = pred_file[w][head.entry[w].guard_pred];
        if (head.entry[w].guard_neg) begin
          guard = ~guard;
        end
      end
      pred.guard_mask[w] = guard & launch_mask[w];
    end
  end

  assign pred.launch_mask = launch_mask;

endmodule
