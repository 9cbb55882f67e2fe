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
  localparam int unsigned PARK_SLOTS = 2;

  localparam pc_t PAIR_MASK = ~pc_t'(1);
  localparam bit SINGLE_FETCH = NUM_SCHED > 1;

  typedef logic [PARK_SLOTS-1:0] park_vec_t;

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
  warp_vec_t                              pending_q;
  warp_vec_t                              pending;
  warp_vec_t                              buffer_empty;
  warp_vec_t                              buffer_pair;
  warp_vec_t                              last_plain;
  warp_vec_t                              plain_single;
  logic                                   request_valid;
  logic                                   request_fresh;
  logic       [   WARP_W-1:0]             request_warp;
  logic       [   WARP_W-1:0]             rotate_first;
  logic       [   WARP_W-1:0]             rotate_saved;
  logic       [   WARP_W-1:0]             rotate_next;
  logic                                   rotate_move;
  logic                                   prefer_late;
  logic       [  SCHED_W-1:0]             late_favour;
  park_vec_t                              park_valid;

  sched_vec_t                             redirect_valid;
  logic       [NUM_SCHED-1:0][WARP_W-1:0] redirect_warp;
  pc_t        [NUM_SCHED-1:0]             redirect_base;
  pc_t        [NUM_SCHED-1:0]             redirect_offset;
  pc_t        [NUM_SCHED-1:0]             redirect_target;

  // ---------------------------------------------------------------------------
  // Candidates from registered state
  // ---------------------------------------------------------------------------
  warp_vec_t                              first_group;
  warp_vec_t                              park_open;
  warp_vec_t                              early_single;
  warp_vec_t                              early_active;
  warp_vec_t                              early_other;
  warp_vec_t                              early_onehot;
  logic                                   any_early;
  logic                                   any_early_active;
  logic       [   WARP_W-1:0]             early_warp;

  // A warp granted last cycle counts as pending from then on. Its register
  // bit is set one cycle later, which keeps the grant decode off the path.
  always_comb begin
    pending = pending_q;
    if (request_fresh) pending[request_warp] = 1'b1;
  end

  // The pointer moves one cycle after an early grant, from a registered
  // successor, so only one bit of its update follows the select loop.
  assign rotate_first = rotate_move ? rotate_next : rotate_saved;

  // With two schedulers, an active warp left with one plain entry joins the
  // empty ones, so a warp that lost the port in its issue cycle is asked for in
  // the next cycle. Its response will usually park, so these warps wait while
  // both slots are taken.
  assign plain_single = ~buffer_empty & ~buffer_pair & last_plain;

  always_comb begin
    park_open        = {NUM_WARPS{SINGLE_FETCH && !(&park_valid)}};
    first_group      = pool.active | pool.head_wanted;
    early_single     = park_open & warps.running & ~pending & plain_single & pool.active;
    early_active     = early_single | (warps.running & ~pending & buffer_empty & first_group);
    early_other      = warps.running & ~pending & buffer_empty & ~first_group;
    any_early_active = |early_active;
    any_early        = any_early_active || (|early_other);
    early_onehot     = rotate_pick(any_early_active ? early_active : early_other, rotate_first);
    early_warp       = encode(early_onehot);
  end

  // ---------------------------------------------------------------------------
  // Candidates from this cycle's issue
  // ---------------------------------------------------------------------------
  // A warp that issues now is requested for the next cycle when the issue
  // empties its buffer, or when the entry left behind is a plain instruction
  // that it is expected to issue next. A branch or exit that takes effect is
  // not followed by a request, because the target is not known in time and an
  // exiting warp needs nothing. A warp whose second entry is a control
  // instruction waits until that has issued, so a taken branch never meets an
  // outstanding fetch of its warp.
  warp_vec_t                              late_eligible;
  sched_vec_t                             late_hit;
  logic                                   any_late;
  logic                                   late_contested;
  logic       [  SCHED_W-1:0]             late_sched;
  logic       [NUM_SCHED-1:0][WARP_W-1:0] sched_warp;
  logic       [   WARP_W-1:0]             late_warp;

  always_comb begin
    late_eligible = warps.running & ~pending & (last_plain | ~buffer_pair);
    late_sched    = '0;
    for (int s = NUM_SCHED - 1; s >= 0; s--) begin
      late_hit[s] = issue.valid[s] && !issue.fault[s] && late_eligible[issue.warp[s]] &&
          !(issue.taken[s] && (issue.entry[s].ctrl == CTRL_BRA || issue.entry[s].ctrl == CTRL_EXIT));
      sched_warp[s] = issue.warp[s];
      if (late_hit[s]) late_sched = SCHED_W'(s);
    end

    // The favoured scheduler wins when both issue a candidate in this cycle.
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (late_hit[s] && late_favour == SCHED_W'(s)) late_sched = SCHED_W'(s);
    end

    late_warp = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (late_sched == SCHED_W'(s)) late_warp = sched_warp[s];
    end

    any_late       = |late_hit;
    late_contested = !$onehot0(late_hit);
  end

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  // The request is granted one cycle before it reaches the port, which is
  // driven from registers. The address is read from the PC of the granted
  // warp, which holds still while a fetch is pending and already holds the
  // target of a branch taken two cycles before. Active-pool warps come first
  // and a rotating pointer orders warps within each pool. A candidate from
  // this cycle's issue alternates with the other active ones when both wait.
  logic              port_free;
  logic              grant_valid;
  logic              use_late;
  logic [WARP_W-1:0] grant_warp;

  always_comb begin
    port_free   = !request_valid || ic_req_ready;
    use_late    = any_late && (!any_early_active || prefer_late);
    grant_valid = port_free && (any_late || any_early);
    grant_warp  = use_late ? late_warp : early_warp;
  end

  assign ic_req_valid = rst_n && request_valid;
  assign ic_req_warp  = request_warp;
  assign ic_req_addr  = pc[request_warp] & PAIR_MASK;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid <= 1'b0;
      request_fresh <= 1'b0;
      request_warp  <= '0;
      rotate_saved  <= '0;
      rotate_next   <= '0;
      rotate_move   <= 1'b0;
      prefer_late   <= 1'b1;
      late_favour   <= '0;
    end else begin
      if (port_free) begin
        request_valid <= grant_valid;
      end
      request_fresh <= grant_valid;
      if (port_free) begin
        request_warp <= grant_warp;
      end

      rotate_saved <= rotate_first;
      rotate_next  <= early_warp + 1'b1;
      rotate_move  <= grant_valid && !use_late;

      if (grant_valid && any_late && any_early_active) begin
        prefer_late <= !use_late;
      end

      if (grant_valid && use_late && late_contested) begin
        late_favour <= (late_sched == SCHED_W'(NUM_SCHED - 1)) ? '0 : late_sched + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Response and park
  // ---------------------------------------------------------------------------
  // A response whose warp still holds its last entry waits in the park until
  // that entry has issued. The park pushes ahead of a new response, which
  // then takes the park itself, so the push source is known from registers.
  // A response is dropped when its warp exited or halted meanwhile, or when
  // it must wait and the park stays full. The PC then stays, so the pair is
  // requested again once the buffer is empty.
  logic      [PARK_SLOTS-1:0][   WARP_W-1:0] park_warp;
  logic      [PARK_SLOTS-1:0][IC_DATA_W-1:0] park_data;
  park_vec_t                                 park_error;
  park_vec_t                                 park_ready;
  park_vec_t                                 park_kill;
  park_vec_t                                 park_leave;
  park_vec_t                                 park_take;
  logic                                      park_older;
  logic                                      park_push;
  logic      [    WARP_W-1:0]                park_push_warp;
  logic      [ IC_DATA_W-1:0]                park_push_data;
  logic                                      park_push_error;
  logic                                      response_live;
  logic                                      response_push;
  logic                                      response_park;

  // Of two ready slots the older pushes. A response takes the lowest free slot.
  always_comb begin
    park_push       = 1'b0;
    park_push_warp  = '0;
    park_push_data  = '0;
    park_push_error = 1'b0;
    park_leave      = '0;
    for (int k = 0; k < PARK_SLOTS; k++) begin
      park_ready[k] = park_valid[k] && warps.running[park_warp[k]] && buffer_empty[park_warp[k]];
      park_kill[k]  = park_valid[k] && !warps.running[park_warp[k]];
    end

    for (int k = 0; k < PARK_SLOTS; k++) begin
      if (park_ready[k] && (!(&park_ready) || park_older == 1'(k))) begin
        park_push       = 1'b1;
        park_push_warp  = park_warp[k];
        park_push_data  = park_data[k];
        park_push_error = park_error[k];
        park_leave[k]   = 1'b1;
      end
    end
    park_leave    = park_leave | park_kill;

    response_live = ic_rsp_valid && warps.running[ic_rsp_warp];
    response_push = response_live && buffer_empty[ic_rsp_warp] && !park_push;
    response_park = 1'b0;
    park_take     = '0;
    for (int k = 0; k < PARK_SLOTS; k++) begin
      if (response_live && !response_push && !response_park && (!park_valid[k] || park_leave[k])) begin
        response_park = 1'b1;
        park_take[k]  = 1'b1;
      end
    end
  end

  // The slot filled last is the younger. A lowest-first order would let a
  // response arriving in every cycle refill slot 0 and hold slot 1 back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_valid <= '0;
      park_older <= 1'b0;
    end else begin
      park_valid <= park_take | (park_valid & ~park_leave);
      if (response_park) park_older <= park_take[0];
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < PARK_SLOTS; k++) begin
      if (park_take[k]) begin
        park_warp[k]  <= ic_rsp_warp;
        park_data[k]  <= ic_rsp_data;
        park_error[k] <= ic_rsp_error;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic [   WARP_W-1:0] source_warp;
  logic [IC_DATA_W-1:0] source_data;
  logic                 source_error;
  pc_t                  response_pc;
  logic                 response_odd;
  dec_t                 lower_entry;
  dec_t                 upper_entry;
  logic                 upper_plain;

  assign source_warp  = park_push ? park_push_warp : ic_rsp_warp;
  assign source_data  = park_push ? park_push_data : ic_rsp_data;
  assign source_error = park_push ? park_push_error : ic_rsp_error;
  assign response_pc  = pc[source_warp];
  assign response_odd = response_pc[0];

  // Both words are decoded and the entry is picked afterwards, which keeps the
  // PC lookup of the responding warp off the decoder input.
  mws_decode u_decode_lower (
      .word       (source_data[INSTR_W-1:0]),
      .pc         ({response_pc[PC_W-1:1], 1'b0}),
      .fetch_error(source_error),
      .entry      (lower_entry)
  );

  mws_decode u_decode_upper (
      .word       (source_data[IC_DATA_W-1:INSTR_W]),
      .pc         ({response_pc[PC_W-1:1], 1'b1}),
      .fetch_error(source_error),
      .entry      (upper_entry)
  );

  assign upper_plain         = upper_entry.ctrl == CTRL_NOP && upper_entry.fault == FAULT_NONE;

  assign fetch.push_entry[0] = response_odd ? upper_entry : lower_entry;
  assign fetch.push_entry[1] = upper_entry;
  assign fetch.push_valid    = rst_n && (park_push || response_push);
  assign fetch.push_warp     = source_warp;
  assign fetch.push_pair     = !response_odd;

  // ---------------------------------------------------------------------------
  // Per-warp state
  // ---------------------------------------------------------------------------
  // The PC moves past the fetched words when they return. No branch can be
  // taken while a fetch is outstanding, so this matches advancing it at the
  // request. Each warp increments its own PC, which keeps the response warp
  // off the adder.
  warp_vec_t popped;

  always_comb begin
    popped = '0;
    for (int s = 0; s < NUM_SCHED; s++) begin
      if (issue.valid[s]) popped[issue.warp[s]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pc           <= '0;
      pending_q    <= '0;
      buffer_empty <= '1;
      buffer_pair  <= '0;
      last_plain   <= '0;
    end else begin
      for (int w = 0; w < NUM_WARPS; w++) begin
        if (fetch.push_valid && source_warp == WARP_W'(w)) begin
          pc[w] <= {pc[w][PC_W-1:1] + 1'b1, 1'b0};
        end
        for (int s = 0; s < NUM_SCHED; s++) begin
          if (redirect_valid[s] && redirect_warp[s] == WARP_W'(w)) begin
            pc[w] <= redirect_target[s];
          end
        end
        if (launch.start && launch.warp == WARP_W'(w)) begin
          pc[w] <= launch.pc;
        end

        pending_q[w] <= pending[w];
        if (ic_rsp_valid && ic_rsp_warp == WARP_W'(w) && !response_park) begin
          pending_q[w] <= 1'b0;
        end
        for (int k = 0; k < PARK_SLOTS; k++) begin
          if (park_leave[k] && park_warp[k] == WARP_W'(w)) pending_q[w] <= 1'b0;
        end

        buffer_empty[w] <= fetch.empty_next[w] && !(fetch.push_valid && fetch.push_warp == WARP_W'(w));

        // Second entry held, and whether the last entry is a plain instruction
        if (fetch.push_valid && fetch.push_warp == WARP_W'(w)) begin
          buffer_pair[w] <= !response_odd;
          last_plain[w]  <= upper_plain;
        end else if (popped[w] || (launch.start && launch.warp == WARP_W'(w))) begin
          buffer_pair[w] <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Taken branches
  // ---------------------------------------------------------------------------
  // The target add is taken off the issue path and done from registers in
  // the next cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redirect_valid <= '0;
    end else begin
      for (int s = 0; s < NUM_SCHED; s++) begin
        redirect_valid[s] <= issue.valid[s] && issue.taken[s] && issue.entry[s].ctrl == CTRL_BRA;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SCHED; s++) begin
      redirect_target[s] = redirect_base[s] + redirect_offset[s];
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
