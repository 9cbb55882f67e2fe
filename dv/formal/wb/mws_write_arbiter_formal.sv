// =============================================================================
// mws_write_arbiter_formal.sv
// Formal harness for the bank write arbiter
// =============================================================================

module mws_write_arbiter_formal #(
    parameter  int unsigned ALU_ENTRIES = 2,
    parameter  int unsigned SFU_ENTRIES = 2,
    parameter  int unsigned LSU_ENTRIES = 2,
    parameter  int unsigned NUM_BANKS   = 2,
    localparam int unsigned SFU_BASE    = ALU_ENTRIES,
    localparam int unsigned LSU_BASE    = SFU_BASE + SFU_ENTRIES,
    localparam int unsigned NUM_ENTRIES = LSU_BASE + LSU_ENTRIES,
    localparam int unsigned BANK_W      = $clog2(NUM_BANKS)
) (
    input logic clk,

    // Free inputs, new values every cycle
    input logic                               reset_request,
    input logic [NUM_ENTRIES-1:0]             arrive,
    input logic [NUM_ENTRIES-1:0][BANK_W-1:0] arrive_bank
);

  // Every cycle an entry waits, an older entry is written, and at most
  // NUM_ENTRIES - 1 entries are older when it starts to wait.
  localparam int unsigned WRITE_BOUND = NUM_ENTRIES;
  localparam int unsigned AGE_W = $clog2(WRITE_BOUND + 1);
  localparam logic [NUM_ENTRIES-1:0] SFU_MEMBERS =
      ((NUM_ENTRIES'(1) << SFU_ENTRIES) - 1) << SFU_BASE;
  localparam logic [NUM_ENTRIES-1:0] LSU_MEMBERS =
      ((NUM_ENTRIES'(1) << LSU_ENTRIES) - 1) << LSU_BASE;

  function automatic int unsigned group_of(int unsigned i);
    return (i >= LSU_BASE) ? 2 : (i >= SFU_BASE) ? 1 : 0;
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
  // Result buffer model
  // ---------------------------------------------------------------------------
  // A result enters only an entry that waits for no write, and its bank is
  // fixed from the cycle after its arrival until its write, as in the result
  // buffers.
  logic [NUM_ENTRIES-1:0]                  waiting_q;
  logic [NUM_ENTRIES-1:0][     BANK_W-1:0] bank_q;
  logic [NUM_ENTRIES-1:0]                  eligible;
  logic [NUM_ENTRIES-1:0]                  grant;
  logic [  NUM_BANKS-1:0][NUM_ENTRIES-1:0] bank_grant;

  always_comb begin
    if (rst_n) assume ((arrive & waiting_q) == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= (waiting_q & ~grant) | arrive;
    end
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      if (arrive[i]) bank_q[i] <= arrive_bank[i];
    end
  end

  mws_write_arbiter #(
      .NUM_ENTRIES  (NUM_ENTRIES),
      .NUM_BANKS    (NUM_BANKS),
      .NUM_GROUPS   (2),
      .GROUP_MEMBERS({LSU_MEMBERS, SFU_MEMBERS})
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .arrive    (arrive),
      .waiting   (waiting_q),
      .bank      (bank_q),
      .eligible  (eligible),
      .grant     (grant),
      .bank_grant(bank_grant)
  );

  // ---------------------------------------------------------------------------
  // Shadow of the arrival order
  // ---------------------------------------------------------------------------
  // sh_older[i][j] is set when entry j arrived before entry i, or in the same
  // cycle with a lower index.
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] sh_older;
  logic [NUM_ENTRIES-1:0][      AGE_W-1:0] sh_age;
  logic [NUM_ENTRIES-1:0]                  offered;
  logic [NUM_ENTRIES-1:0][      AGE_W-1:0] ahead;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sh_older <= '0;
      sh_age   <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
        if (arrive[i]) begin
          sh_age[i] <= '0;
          for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
            sh_older[i][j] <= (j != i) && ((waiting_q[j] && !grant[j]) || (arrive[j] && j < i));
            if (!arrive[j]) sh_older[j][i] <= 1'b0;
          end
        end else if (waiting_q[i] && !grant[i]) begin
          sh_age[i] <= sh_age[i] + 1'b1;
        end
      end
    end
  end

  // ALU entries are always offered. An SFU or LSU buffer offers only its
  // oldest waiting entry.
  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      offered[i] = waiting_q[i];
      ahead[i]   = '0;
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && waiting_q[j] && sh_older[i][j]) begin
          ahead[i] = ahead[i] + 1'b1;
          if (group_of(i) != 0 && group_of(j) == group_of(i)) offered[i] = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  // Each rule is gathered over all banks and entries into one flag, which
  // keeps the number of proof obligations small.
  logic one_per_bank;
  logic one_per_buffer;
  logic oldest_first;
  logic never_idle;
  logic within_bound;
  logic order_total;

  always_comb begin
    one_per_bank = (grant & ~waiting_q) == '0;
    one_per_buffer = ((grant & SFU_MEMBERS) & ((grant & SFU_MEMBERS) - 1'b1)) == '0 &&
        ((grant & LSU_MEMBERS) & ((grant & LSU_MEMBERS) - 1'b1)) == '0;
    oldest_first = 1'b1;
    never_idle = 1'b1;
    within_bound = 1'b1;
    order_total = 1'b1;

    // One write per bank, from a waiting entry of that bank
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      if ((bank_grant[b] & (bank_grant[b] - 1'b1)) != '0) one_per_bank = 1'b0;
      for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
        if (bank_grant[b][i] != (grant[i] && bank_q[i] == BANK_W'(b))) one_per_bank = 1'b0;
      end
    end

    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      // The oldest offered entry of each bank is written
      if (eligible[i] != offered[i] || (grant[i] && !offered[i])) oldest_first = 1'b0;
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && grant[i] && offered[j] && bank_q[j] == bank_q[i] && sh_older[i][j]) begin
          oldest_first = 1'b0;
        end
      end
      if (offered[i] && bank_grant[bank_q[i]] == '0) never_idle = 1'b0;
      if (waiting_q[i] && ahead[i] == '0 && !grant[i]) never_idle = 1'b0;

      // Every waiting entry is written within the bound
      if (waiting_q[i] && int'(sh_age[i]) + int'(ahead[i]) >= WRITE_BOUND) within_bound = 1'b0;

      // Arrival order is total and transitive among waiting entries
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && waiting_q[i] && waiting_q[j]) begin
          if (dut.older_q[i][j] != sh_older[i][j]) order_total = 1'b0;
          if (sh_older[i][j] == sh_older[j][i]) order_total = 1'b0;
          for (int unsigned k = 0; k < NUM_ENTRIES; k++) begin
            if (k != i && k != j && waiting_q[k] && sh_older[i][j] && sh_older[j][k] &&
                !sh_older[i][k]) begin
              order_total = 1'b0;
            end
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (one_per_bank);
      assert (one_per_buffer);
      assert (oldest_first);
      assert (never_idle);
      assert (within_bound);
      assert (order_total);
    end
  end

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
  logic [NUM_ENTRIES-1:0] passed;
  logic                   bound_reached;

  always_comb begin
    bound_reached = 1'b0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      passed[i] = 1'b0;
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j != i && waiting_q[i] && grant[j] && bank_q[j] == bank_q[i] && sh_older[j][i]) begin
          passed[i] = 1'b1;
        end
      end
      if (waiting_q[i] && int'(sh_age[i]) == WRITE_BOUND - 1) bound_reached = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (bank_grant[0] != '0 && bank_grant[NUM_BANKS-1] != '0);
      cover (passed[SFU_BASE] && !offered[SFU_BASE]);
      cover (passed[LSU_BASE] && !offered[LSU_BASE]);
      cover (bound_reached);
    end
  end

endmodule
