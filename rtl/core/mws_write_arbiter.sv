// =============================================================================
// mws_write_arbiter.sv
// Oldest-first bank write arbiter over result entries
// =============================================================================

module mws_write_arbiter #(
    parameter int unsigned NUM_ENTRIES = 16,
    parameter int unsigned NUM_BANKS = 4,
    parameter int unsigned NUM_GROUPS = 2,
    parameter logic [NUM_GROUPS-1:0][NUM_ENTRIES-1:0] GROUP_MEMBERS = '0,
    localparam int unsigned BANK_W = $clog2(NUM_BANKS)
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_ENTRIES-1:0]             arrive,
    input logic [NUM_ENTRIES-1:0]             waiting,
    input logic [NUM_ENTRIES-1:0][BANK_W-1:0] bank,

    output logic [NUM_ENTRIES-1:0]                  eligible,
    output logic [NUM_ENTRIES-1:0]                  grant,
    output logic [  NUM_BANKS-1:0][NUM_ENTRIES-1:0] bank_grant
);

  // ---------------------------------------------------------------------------
  // Arrival order
  // ---------------------------------------------------------------------------
  // older[i][j] is set when entry j received its data before entry i.
  // Entries arriving in the same cycle are ordered by index, lowest first.
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_q;
  logic [NUM_ENTRIES-1:0][NUM_ENTRIES-1:0] older_d;

  always_comb begin
    older_d = older_q;
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (i == j) begin
          older_d[i][j] = 1'b0;
        end else if (arrive[i]) begin
          older_d[i][j] = waiting[j] || (arrive[j] && (j < i));
        end else if (arrive[j]) begin
          older_d[i][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      older_q <= older_d;
    end
  end

  // ---------------------------------------------------------------------------
  // One entry per group
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      eligible[i] = waiting[i];
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int j = 0; j < NUM_ENTRIES; j++) begin
          if (GROUP_MEMBERS[g][i] && GROUP_MEMBERS[g][j] && waiting[j] && older_q[i][j]) begin
            eligible[i] = 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest eligible entry per bank
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int i = 0; i < NUM_ENTRIES; i++) begin
      grant[i] = eligible[i];
      for (int j = 0; j < NUM_ENTRIES; j++) begin
        if (eligible[j] && (bank[j] == bank[i]) && older_q[i][j]) begin
          grant[i] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < NUM_ENTRIES; i++) begin
        bank_grant[b][i] = grant[i] && (bank[i] == BANK_W'(b));
      end
    end
  end

endmodule
