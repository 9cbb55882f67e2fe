// =============================================================================
// mws_fetch.sv
// Per-warp PCs and instruction cache fetch
// =============================================================================

module mws_fetch
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1
) (
    input logic              clk,
    input logic              rst_n,
          mws_launch_if.sink launch,
          mws_issue_if.sink  issue,
          mws_warp_if.sink   warps,
          mws_pool_if.sink   pool,
          mws_fetch_if.fetch fetch,

    // Instruction cache
    output logic                 ic_req_valid,
    input  logic                 ic_req_ready,
    output logic [     PC_W-1:0] ic_req_addr,
    output logic [   WARP_W-1:0] ic_req_warp,
    input  logic                 ic_rsp_valid,
    input  logic [   WARP_W-1:0] ic_rsp_warp,
    input  logic [IC_DATA_W-1:0] ic_rsp_data,
    input  logic                 ic_rsp_error,

    // Drain
    output logic [NUM_WARPS-1:0] fetch_pending
);

  typedef logic [NUM_WARPS-1:0] warp_vec_t;
  typedef logic [PC_W-1:0] pc_t;
  typedef logic [NUM_SCHED-1:0] sched_vec_t;

  localparam int unsigned SCHED_W = (NUM_SCHED > 1) ? $clog2(NUM_SCHED) : 1;

  localparam pc_t PAIR_MASK = ~pc_t'(1);

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Log-depth prefix OR, so the priority pick stays shallow at 32 warps.
  function automatic warp_vec_t lowest_set(warp_vec_t vec);
    warp_vec_t seen;
    seen = vec;
    for (int k = 1; k < NUM_WARPS; k = k * 2) begin
      seen = seen | (seen << k);
    end
    return vec & ~(seen << 1);
  endfunction

  function automatic warp_vec_t rotate_pick(warp_vec_t vec, logic [WARP_W-1:0] first);
    warp_vec_t upper;
    for (int w = 0; w < NUM_WARPS; w++) begin
      upper[w] = vec[w] && (WARP_W'(w) >= first);
    end
    return lowest_set((|upper) ? upper : vec);
  endfunction

  function automatic logic [WARP_W-1:0] encode(warp_vec_t onehot);
    logic [WARP_W-1:0] index;
    index = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      index = index | ({WARP_W{onehot[w]}} & WARP_W'(w));
    end
    return index;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  pc_t        [NUM_WARPS-1:0]             pc;
  warp_vec_t                              pending;
  warp_vec_t                              buffer_empty;
  logic                                   held_valid;
  logic       [   WARP_W-1:0]             held_warp;
  pc_t                                    held_addr;
  logic       [   WARP_W-1:0]             rotate_first;
  logic                                   prefer_late;
  logic       [  SCHED_W-1:0]             late_favour;

  sched_vec_t                             redirect_valid;
  logic       [NUM_SCHED-1:0][WARP_W-1:0] redirect_warp;
  pc_t        [NUM_SCHED-1:0]             redirect_base;
  pc_t        [NUM_SCHED-1:0]             redirect_offset;
  pc_t        [NUM_SCHED-1:0]             redirect_target;

  // ---------------------------------------------------------------------------
  // Candidates from registered state
  // ---------------------------------------------------------------------------
  warp_vec_t                              early_active;
  warp_vec_t                              early_other;
  warp_vec_t                              early_onehot;
  logic                                   any_early;
  logic                                   any_early_active;
  logic       [   WARP_W-1:0]             early_warp;
  pc_t                                    early_pc;

  always_comb begin
    early_active     = warps.running & ~pending & buffer_empty & pool.active;
    early_other      = warps.running & ~pending & buffer_empty & ~pool.active;
    any_early_active = |early_active;
    any_early        = any_early_active || (|early_other);
    early_onehot     = rotate_pick(any_early_active ? early_active : early_other, rotate_first);
    early_warp       = encode(early_onehot);

    early_pc         = '0;
    for (int w = 0; w < NUM_WARPS; w++) begin
      early_pc = early_pc | ({PC_W{early_onehot[w]}} & pc[w]);
    end

    // The target of a branch taken last cycle is not yet in pc.
    for (int s = 0; s < NUM_SCHED; s++) begin
      redirect_target[s] = redirect_base[s] + redirect_offset[s];
      if (redirect_valid[s] && early_onehot[redirect_warp[s]]) begin
        early_pc = redirect_target[s];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Candidates emptied by this cycle's issue
  // ---------------------------------------------------------------------------
  // A branch or exit that takes effect is not followed by a same-cycle fetch:
  // the branch target is not known in time and an exiting warp needs nothing.
  warp_vec_t                              late_eligible;
  sched_vec_t                             late_hit;
  logic                                   any_late;
  logic                                   late_contested;
  logic       [  SCHED_W-1:0]             late_sched;
  pc_t        [NUM_SCHED-1:0]             sched_pc;
  logic       [NUM_SCHED-1:0][WARP_W-1:0] sched_warp;
  logic       [   WARP_W-1:0]             late_warp;
  pc_t                                    late_pc;

  always_comb begin
    late_eligible = fetch.empty_next & ~buffer_empty & warps.running;
    late_sched    = '0;
    for (int s = NUM_SCHED - 1; s >= 0; s--) begin
      late_hit[s] = issue.valid[s] && !issue.fault[s] && late_eligible[issue.warp[s]] &&
          !(issue.taken[s] && (issue.entry[s].ctrl == CTRL_BRA || issue.entry[s].ctrl == CTRL_EXIT));
      sched_warp[s] = issue.warp[s];
      sched_pc[s] = pc[issue.warp[s]];
      if (late_hit[s]) late_sched = SCHED_W'(s);
    end

    // The favoured scheduler wins when both empty a warp in this cycle.
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (late_hit[s] && late_favour == SCHED_W'(s)) late_sched = SCHED_W'(s);
    end

    late_warp = '0;
    late_pc   = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (late_sched == SCHED_W'(s)) begin
        late_warp = sched_warp[s];
        late_pc   = sched_pc[s];
      end
    end

    any_late       = |late_hit;
    late_contested = !$onehot0(late_hit);
  end

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  // Active-pool warps come first and a rotating pointer orders warps within
  // each pool. A warp just emptied by issue alternates with the other active
  // ones when both wait.
  logic              grant_valid;
  logic              use_late;
  logic [WARP_W-1:0] grant_warp;
  pc_t               grant_pc;

  always_comb begin
    use_late    = any_late && (!any_early_active || prefer_late);
    grant_valid = !held_valid && (any_late || any_early);
    grant_warp  = use_late ? late_warp : early_warp;
    grant_pc    = use_late ? late_pc : early_pc;
  end

  assign ic_req_valid = rst_n && (held_valid || grant_valid);
  assign ic_req_warp  = held_valid ? held_warp : grant_warp;
  assign ic_req_addr  = held_valid ? held_addr : grant_pc & PAIR_MASK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid   <= 1'b0;
      held_warp    <= '0;
      held_addr    <= '0;
      rotate_first <= '0;
      prefer_late  <= 1'b1;
      late_favour  <= '0;
    end else begin
      held_valid <= ic_req_valid && !ic_req_ready;
      if (ic_req_valid && !ic_req_ready) begin
        held_warp <= ic_req_warp;
        held_addr <= ic_req_addr;
      end

      if (grant_valid && !use_late) begin
        rotate_first <= early_warp + 1'b1;
      end

      if (grant_valid && any_late && any_early_active) begin
        prefer_late <= !use_late;
      end

      if (grant_valid && use_late && late_contested) begin
        late_favour <= (late_sched == SCHED_W'(NUM_SCHED - 1)) ? '0 : late_sched + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  pc_t  response_pc;
  logic response_odd;
  dec_t lower_entry;
  dec_t upper_entry;

  assign response_pc  = pc[ic_rsp_warp];
  assign response_odd = response_pc[0];

  // Both words are decoded and the entry is picked afterwards, which keeps the
  // PC lookup of the responding warp off the decoder input.
  mws_decode u_decode_lower (
      .word       (ic_rsp_data[INSTR_W-1:0]),
      .pc         ({response_pc[PC_W-1:1], 1'b0}),
      .fetch_error(ic_rsp_error),
      .entry      (lower_entry)
  );

  mws_decode u_decode_upper (
      .word       (ic_rsp_data[IC_DATA_W-1:INSTR_W]),
      .pc         ({response_pc[PC_W-1:1], 1'b1}),
      .fetch_error(ic_rsp_error),
      .entry      (upper_entry)
  );

  assign fetch.push_entry[0] = response_odd ? upper_entry : lower_entry;
  assign fetch.push_entry[1] = upper_entry;

  // A response for a warp that exited or halted meanwhile is dropped.
  assign fetch.push_valid    = rst_n && ic_rsp_valid && warps.running[ic_rsp_warp];
  assign fetch.push_warp     = ic_rsp_warp;
  assign fetch.push_pair     = !response_odd;

  // ---------------------------------------------------------------------------
  // Per-warp state
  // ---------------------------------------------------------------------------
  // The PC moves past the fetched words when they return. No branch can be
  // taken while a fetch is outstanding, so this matches advancing it at the
  // request.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pc           <= '0;
      pending      <= '0;
      buffer_empty <= '1;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (ic_rsp_valid && ic_rsp_warp == WARP_W'(w)) begin
          pc[w] <= {response_pc[PC_W-1:1] + 1'b1, 1'b0};
        end
        for (int s = 0; s < NUM_SCHED; s++) begin
          if (redirect_valid[s] && redirect_warp[s] == WARP_W'(w)) begin
            pc[w] <= redirect_target[s];
          end
        end
        if (launch.start && launch.warp == WARP_W'(w)) begin
          pc[w] <= launch.pc;
        end

        if (grant_valid && grant_warp == WARP_W'(w)) begin
          pending[w] <= 1'b1;
        end else if (ic_rsp_valid && ic_rsp_warp == WARP_W'(w)) begin
          pending[w] <= 1'b0;
        end

        buffer_empty[w] <= fetch.empty_next[w] && !(fetch.push_valid && fetch.push_warp == WARP_W'(w));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Taken branches
  // ---------------------------------------------------------------------------
  // The target add is taken off the issue path and done from registers in
  // the next cycle, where the request logic bypasses it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redirect_valid <= '0;
    end else begin
      for (int s = 0; s < NUM_SCHED; s++) begin
        redirect_valid[s] <= issue.valid[s] && issue.taken[s] && issue.entry[s].ctrl == CTRL_BRA;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      redirect_warp[s]   <= issue.warp[s];
      redirect_base[s]   <= issue.entry[s].pc;
      redirect_offset[s] <= PC_W'(issue.entry[s].imm);
    end
  end

  assign fetch_pending = pending;

endmodule
