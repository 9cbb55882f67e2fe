// =============================================================================
// mws_pool_sched.sv
// Active and pending pool of one scheduler
// =============================================================================

module mws_pool_sched
  import mws_pkg::*;
#(
    parameter int unsigned NUM_SCHED = 1,
    parameter int unsigned SCHED     = 0
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                launch_start,
    input  logic [   WARP_W-1:0]                launch_warp,
    input  logic [NUM_WARPS-1:0]                running,
    input  logic [NUM_WARPS-1:0]                barrier,
    input  logic [NUM_WARPS-1:0]                halted,
    input  logic [NUM_WARPS-1:0][NUM_WARPS-1:0] older,
    input  logic [NUM_WARPS-1:0]                head_valid,
    input  logic [NUM_WARPS-1:0]                long_wait,
    output logic [NUM_WARPS-1:0]                active,
    output logic [NUM_WARPS-1:0]                demote,
    output logic [NUM_WARPS-1:0]                candidate
);

  localparam int unsigned WAIT_W = $clog2(PROMOTE_AGE_LIMIT) + 1;
  localparam int unsigned COUNT_W = $clog2(NUM_WARPS + 1);

  function automatic logic [NUM_WARPS-1:0] owned_warps();
    logic [NUM_WARPS-1:0] owned;
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      owned[w] = (NUM_SCHED == 1) || ((w & 1) == SCHED);
    end
    return owned;
  endfunction

  localparam logic [NUM_WARPS-1:0] OWNED = owned_warps();

  // Saturating population count of a warp vector as a balanced tree
  typedef struct packed {
    logic two;
    logic one;
  } presence_t;

  function automatic presence_t presence(input logic [NUM_WARPS-1:0] bits);
    logic      [NUM_WARPS-1:0] one;
    logic      [NUM_WARPS-1:0] two;
    presence_t                 result;
    one = bits;
    two = '0;
    for (int unsigned width = NUM_WARPS >> 1; width >= 1; width = width >> 1) begin
      for (int unsigned j = 0; j < width; j++) begin
        two[j] = two[2*j] | two[2*j+1] | (one[2*j] & one[2*j+1]);
        one[j] = one[2*j] | one[2*j+1];
      end
    end
    result.one = one[0];
    result.two = two[0];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0]             active_q;
  logic [NUM_WARPS-1:0]             wake_q;
  logic [NUM_WARPS-1:0][WAIT_W-1:0] wait_q;

  // ---------------------------------------------------------------------------
  // Free slots
  // ---------------------------------------------------------------------------
  logic [  COUNT_W-1:0]             active_count;
  logic                             free_one;
  logic                             free_two;

  always_comb begin
    active_count = '0;
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      active_count = active_count + COUNT_W'(active_q[w]);
    end
  end

  assign free_one = active_count < COUNT_W'(ACTIVE_SLOTS);
  assign free_two = active_count < COUNT_W'(ACTIVE_SLOTS - 1);

  // ---------------------------------------------------------------------------
  // Demotion and candidates
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0] long_blocked;
  logic [NUM_WARPS-1:0] leaving;
  logic [NUM_WARPS-1:0] aged;
  logic [NUM_WARPS-1:0] class_aged;
  logic [NUM_WARPS-1:0] class_wake;
  logic [NUM_WARPS-1:0] class_other;

  assign long_blocked = head_valid & long_wait;
  assign leaving      = long_blocked | barrier | halted | ~running;
  assign demote       = active_q & leaving;
  assign candidate    = OWNED & running & ~halted & ~barrier & ~active_q & ~long_blocked;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      aged[w] = wait_q[w][WAIT_W-1];
    end
  end

  assign class_aged  = candidate & aged;
  assign class_wake  = candidate & ~aged & wake_q;
  assign class_other = candidate & ~aged & ~wake_q;

  // ---------------------------------------------------------------------------
  // Oldest two per class
  // ---------------------------------------------------------------------------
  // A warp is first in its class when no older warp of the class is a
  // candidate, and second when exactly one is. Both come from the age matrix in
  // parallel to keep the pick to one tree depth.
  localparam int unsigned NUM_CLASSES = 3;
  localparam int unsigned CLASS_AGED = 0;
  localparam int unsigned CLASS_WAKE = 1;
  localparam int unsigned CLASS_OTHER = 2;

  logic      [NUM_CLASSES-1:0][NUM_WARPS-1:0] members;
  logic      [NUM_CLASSES-1:0][NUM_WARPS-1:0] first;
  logic      [NUM_CLASSES-1:0][NUM_WARPS-1:0] second;
  presence_t [NUM_CLASSES-1:0]                fill;

  assign members[CLASS_AGED]  = class_aged;
  assign members[CLASS_WAKE]  = class_wake;
  assign members[CLASS_OTHER] = class_other;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      fill[c] = presence(members[c]);
      for (int unsigned i = 0; i < NUM_WARPS; i++) begin
        logic      [NUM_WARPS-1:0] ahead;
        presence_t                 ahead_count;
        for (int unsigned j = 0; j < NUM_WARPS; j++) begin
          ahead[j] = members[c][j] && older[j][i];
        end
        ahead_count  = presence(ahead);
        first[c][i]  = members[c][i] && !ahead_count.one;
        second[c][i] = members[c][i] && ahead_count.one && !ahead_count.two;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Promotion
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0] pick_first;
  logic [NUM_WARPS-1:0] pick_second;
  logic [NUM_WARPS-1:0] promote;
  logic                 launch_direct;
  logic [NUM_WARPS-1:0] launch_onehot;

  always_comb begin
    if (fill[CLASS_AGED].one) pick_first = first[CLASS_AGED];
    else if (fill[CLASS_WAKE].one) pick_first = first[CLASS_WAKE];
    else pick_first = first[CLASS_OTHER];

    if (fill[CLASS_AGED].two) pick_second = second[CLASS_AGED];
    else if (fill[CLASS_AGED].one && fill[CLASS_WAKE].one) pick_second = first[CLASS_WAKE];
    else if (fill[CLASS_AGED].one) pick_second = first[CLASS_OTHER];
    else if (fill[CLASS_WAKE].two) pick_second = second[CLASS_WAKE];
    else if (fill[CLASS_WAKE].one) pick_second = first[CLASS_OTHER];
    else pick_second = second[CLASS_OTHER];
  end

  assign promote = (free_one ? pick_first : '0) | (free_two ? pick_second : '0);

  // A launched warp skips the pending pool only when nothing waits there.
  assign launch_onehot = launch_start ? (NUM_WARPS'(1) << launch_warp) & OWNED : '0;
  assign launch_direct = free_one && !(|candidate);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= '0;
      wake_q   <= '0;
      wait_q   <= '0;
    end else begin
      active_q <= (active_q & ~demote & ~launch_onehot) | promote |
          (launch_direct ? launch_onehot : '0);
      wake_q <= (wake_q | (OWNED & long_blocked)) & ~promote & ~launch_onehot;
      for (int unsigned w = 0; w < NUM_WARPS; w++) begin
        if (!candidate[w] || promote[w] || launch_onehot[w]) wait_q[w] <= '0;
        else if (!aged[w]) wait_q[w] <= wait_q[w] + 1'b1;
      end
    end
  end

  assign active = active_q;

endmodule
