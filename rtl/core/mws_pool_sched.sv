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
    input  logic [NUM_WARPS-1:0]                long_outstanding,
    input  logic [NUM_WARPS-1:0]                long_written,
    output logic [NUM_WARPS-1:0]                active,
    output logic [NUM_WARPS-1:0]                demote,
    output logic [NUM_WARPS-1:0]                candidate,
    output logic [NUM_WARPS-1:0]                head_wanted
);

  localparam int unsigned WAIT_W = $clog2(PROMOTE_AGE_LIMIT) + 1;
  localparam int unsigned WAKE_CYCLES = 4;
  localparam int unsigned WAKE_W = $clog2(WAKE_CYCLES);
  localparam int unsigned COUNT_W = $clog2(NUM_WARPS + 1);

  function automatic logic [NUM_WARPS-1:0] owned_warps();
    logic [NUM_WARPS-1:0] owned;
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      owned[w] = (NUM_SCHED == 1) || ((w & 1) == SCHED);
    end
    return owned;
  endfunction

  localparam logic [NUM_WARPS-1:0] OWNED = owned_warps();

  // Promotion classes, highest first. The overdue candidate, the aged
  // candidate that waited longest, ranks ahead of RANK_FRESH_WAKE.
  typedef enum logic [1:0] {
    RANK_FRESH_WAKE = 2'd0,
    RANK_AGED       = 2'd1,
    RANK_WAKE       = 2'd2,
    RANK_OTHER      = 2'd3
  } rank_e;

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
  logic [NUM_WARPS-1:0]                active_q;
  logic [NUM_WARPS-1:0]                wake_q;
  logic [NUM_WARPS-1:0]                head_valid_q;
  logic [NUM_WARPS-1:0]                unfetched_q;
  logic [NUM_WARPS-1:0][   WAIT_W-1:0] wait_q;
  logic [NUM_WARPS-1:0][NUM_WARPS-1:0] waited_longer;

  // ---------------------------------------------------------------------------
  // Free slots
  // ---------------------------------------------------------------------------
  logic [  COUNT_W-1:0]                active_count;
  logic                                free_one;
  logic                                free_two;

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
  logic [NUM_WARPS-1:0] headless_long;
  logic [NUM_WARPS-1:0] long_held;
  logic [NUM_WARPS-1:0] fetch_release;
  logic [NUM_WARPS-1:0] wake;
  logic [NUM_WARPS-1:0] restart;
  logic [NUM_WARPS-1:0] staying;
  logic [NUM_WARPS-1:0] leaving;
  logic [NUM_WARPS-1:0] launch_onehot;

  // A pending warp that has had no head since a barrier, or since it was
  // demoted in the cycle its head issued, is held while a load or SFU write of
  // it is outstanding, until one lands, and its head is fetched ahead of
  // others. When the fetched head waits on none of those writes, the fetch
  // released it, so it ranks with the barrier-release candidates.
  assign long_blocked  = head_valid & long_wait;
  assign headless_long = OWNED & ~head_valid & long_outstanding;
  assign long_held     = long_blocked | (headless_long & unfetched_q);
  assign head_wanted   = headless_long & running & ~halted & ~active_q & (barrier | unfetched_q);
  assign fetch_release = head_valid & ~head_valid_q & long_outstanding & unfetched_q;
  assign wake          = wake_q & ~fetch_release;
  assign leaving       = long_blocked | barrier | halted | ~running;
  assign demote        = active_q & leaving;
  assign candidate     = OWNED & running & ~halted & ~barrier & ~active_q & ~long_held;
  assign launch_onehot = launch_start ? (NUM_WARPS'(1) << launch_warp) & OWNED : '0;

  // A candidate whose head has not arrived cannot tell which write its head
  // needs, so each load or SFU write of it starts it again as a wake
  // candidate in its first cycle. Only candidates that stay candidates
  // without such a restart carry their time waited into the next cycle.
  assign restart       = candidate & ~head_valid & long_written;
  assign staying       = candidate & ~restart;

  // ---------------------------------------------------------------------------
  // Candidate order
  // ---------------------------------------------------------------------------
  // One bit per pair of owned warps records which became a candidate first.
  // A warp that is not a candidate, or is restarted, is put behind every
  // staying candidate, and two warps that enter in the same cycle are put in
  // launch order, so among candidates the bit orders by time waited, then by
  // launch age.
  for (genvar a = 0; a < NUM_WARPS; a++) begin : g_order_row
    for (genvar b = 0; b < NUM_WARPS; b++) begin : g_order_col
      if (a < b && OWNED[a] && OWNED[b]) begin : g_pair
        logic first_q;

        always_ff @(posedge clk) begin
          if (!rst_n) begin
            first_q <= 1'b0;
          end else if (staying[a] != staying[b]) begin
            first_q <= staying[a];
          end else if (!staying[a]) begin
            first_q <= launch_onehot[b] || (!launch_onehot[a] && older[a][b]);
          end
        end

        assign waited_longer[a][b] = first_q;
        assign waited_longer[b][a] = !first_q;
      end else if (a < b) begin : g_foreign
        assign waited_longer[a][b] = 1'b0;
        assign waited_longer[b][a] = 1'b0;
      end else if (a == b) begin : g_self
        assign waited_longer[a][b] = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Ranking
  // ---------------------------------------------------------------------------
  // The ranks and the pairwise order come from registers only, so the late
  // candidate bits enter the pick just before the counting trees. Which aged
  // warp is overdue depends on those bits, so the matrix leaves fresh wake and
  // aged warps unordered and the pick settles the pair from two flags.
  rank_e [NUM_WARPS-1:0]                rank;
  logic  [NUM_WARPS-1:0]                fresh;
  logic  [NUM_WARPS-1:0]                aged;
  logic  [NUM_WARPS-1:0][NUM_WARPS-1:0] ahead;

  always_comb begin
    for (int unsigned w = 0; w < NUM_WARPS; w++) begin
      if (wake[w] && wait_q[w][WAIT_W-1:WAKE_W] == '0) rank[w] = RANK_FRESH_WAKE;
      else if (wait_q[w][WAIT_W-1]) rank[w] = RANK_AGED;
      else if (wake[w]) rank[w] = RANK_WAKE;
      else rank[w] = RANK_OTHER;
      fresh[w] = rank[w] == RANK_FRESH_WAKE;
      aged[w]  = rank[w] == RANK_AGED;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < NUM_WARPS; j++) begin
      for (int unsigned i = 0; i < NUM_WARPS; i++) begin
        if ((fresh[j] && aged[i]) || (aged[j] && fresh[i])) ahead[j][i] = 1'b0;
        else if (rank[j] != rank[i]) ahead[j][i] = rank[j] < rank[i];
        else if (fresh[j] || aged[j]) ahead[j][i] = waited_longer[j][i];
        else ahead[j][i] = older[j][i] && (j != i);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First and second candidate
  // ---------------------------------------------------------------------------
  // A waiting aged candidate means exactly one overdue warp ahead of every
  // fresh wake candidate. An aged candidate with no aged candidate ahead is
  // the overdue one, and any other has every fresh wake candidate ahead.
  logic                 aged_waiting;
  logic                 fresh_waiting;
  logic [NUM_WARPS-1:0] pick_first;
  logic [NUM_WARPS-1:0] pick_second;

  assign aged_waiting  = |(candidate & aged);
  assign fresh_waiting = |(candidate & fresh);

  always_comb begin
    for (int unsigned i = 0; i < NUM_WARPS; i++) begin
      logic      [NUM_WARPS-1:0] above;
      presence_t                 above_count;
      for (int unsigned j = 0; j < NUM_WARPS; j++) begin
        above[j] = candidate[j] && ahead[j][i];
      end
      above_count = presence(above);

      if (fresh[i] && aged_waiting) begin
        pick_first[i]  = 1'b0;
        pick_second[i] = candidate[i] && !above_count.one;
      end else begin
        pick_first[i] = candidate[i] && !above_count.one;
        pick_second[i] = candidate[i] && above_count.one && !above_count.two &&
            !(aged[i] && fresh_waiting);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Promotion
  // ---------------------------------------------------------------------------
  logic [NUM_WARPS-1:0] promote;
  logic                 launch_direct;

  assign promote       = (free_one ? pick_first : '0) | (free_two ? pick_second : '0);

  // A launched warp skips the pending pool only when nothing waits there.
  assign launch_direct = free_one && !(|candidate);

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= '0;
      wake_q       <= '0;
      head_valid_q <= '0;
      unfetched_q  <= '0;
      wait_q       <= '0;
    end else begin
      active_q <= (active_q & ~demote & ~launch_onehot) | promote |
          (launch_direct ? launch_onehot : '0);

      // A candidate keeps its class. For any other warp the bit tells whether
      // a long-latency write, not a barrier release, would make it a candidate.
      wake_q <= (candidate & ~promote & (wake | restart)) |
          (~candidate & OWNED & long_held & ~barrier & ~launch_onehot);
      head_valid_q <= head_valid;
      unfetched_q <= OWNED & ~launch_onehot & ((demote & long_blocked) |
          (~head_valid & ~active_q & (barrier | (unfetched_q & ~long_written))));
      for (int unsigned w = 0; w < NUM_WARPS; w++) begin
        if (!staying[w] || promote[w] || launch_onehot[w]) wait_q[w] <= '0;
        else if (!wait_q[w][WAIT_W-1]) wait_q[w] <= wait_q[w] + 1'b1;
      end
    end
  end

  assign active = active_q;

endmodule
