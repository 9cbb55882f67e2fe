// =============================================================================
// mws_ibuffer.sv
// Two-entry decoded instruction buffer per warp
// =============================================================================

module mws_ibuffer
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
    input logic               clk,
    input logic               rst_n,
          mws_launch_if.sink  launch,
          mws_fetch_if.buffer fetch,
          mws_issue_if.sink   issue,
          mws_head_if.buffer  head
);

  // ---------------------------------------------------------------------------
  // Per-warp events
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0] push;
  logic [NUM_WARPS-1:0] pop;
  logic [NUM_WARPS-1:0] flush;
  logic [NUM_WARPS-1:0] clear;

  always_comb begin
    pop   = '0;
    flush = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (issue.valid[s]) begin
        pop[issue.warp[s]] = 1'b1;
        if (issue.taken[s] && issue.entry[s].ctrl == CTRL_BRA) begin
          flush[issue.warp[s]] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    push  = '0;
    clear = '0;
    if (fetch.push_valid) begin
      push[fetch.push_warp] = 1'b1;
    end
    if (launch.start) begin
      clear[launch.warp] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0] head_valid;
  logic [NUM_WARPS-1:0] tail_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= '0;
      tail_valid <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (clear[w] || flush[w]) begin
          head_valid[w] <= 1'b0;
          tail_valid[w] <= 1'b0;
        end else if (push[w]) begin
          head_valid[w] <= 1'b1;
          tail_valid[w] <= fetch.push_pair;
        end else if (pop[w]) begin
          head_valid[w] <= tail_valid[w];
          tail_valid[w] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      fetch.empty_next[w] = clear[w] || flush[w] || !head_valid[w] || (pop[w] && !tail_valid[w]);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  dec_t [NUM_WARPS-1:0] head_entry;
  dec_t [NUM_WARPS-1:0] tail_entry;

  always_ff @(posedge clk) begin
    for (int w = 0; w < NUM_WARPS; w++) begin
      if (push[w]) begin
        head_entry[w] <= fetch.push_entry[0];
        tail_entry[w] <= fetch.push_entry[1];
      end else if (pop[w] && tail_valid[w]) begin
        head_entry[w] <= tail_entry[w];
      end
    end
  end

  assign head.valid = head_valid;
  assign head.entry = head_entry;

endmodule
