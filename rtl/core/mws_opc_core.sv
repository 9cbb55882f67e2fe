// =============================================================================
// mws_opc_core.sv
// Operand collectors, bank arbiter and crossbar
// =============================================================================

module mws_opc_core #(
    parameter  int unsigned WARPS  = 32,
    parameter  int unsigned BANKS  = 4,
    parameter  int unsigned COLLS  = 4,
    parameter  int unsigned SCHEDS = 1,
    parameter  int unsigned SLOTS  = 3,
    parameter  int unsigned REG_W  = 6,
    parameter  int unsigned DATA_W = 512,
    parameter  int unsigned TAG_W  = 3,
    parameter  int unsigned META_W = 1,
    localparam int unsigned WARP_W = $clog2(WARPS),
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned COLL_W = $clog2(COLLS),
    localparam int unsigned ROW_W  = WARP_W + REG_W - BANK_W
) (
    input logic clk,
    input logic rst_n,

    // Allocation, one per scheduler
    input logic [SCHEDS-1:0]                        alloc_valid,
    input logic [SCHEDS-1:0][COLL_W-1:0]            alloc_coll,
    input logic [SCHEDS-1:0][WARP_W-1:0]            alloc_warp,
    input logic [SCHEDS-1:0][ SLOTS-1:0]            alloc_src_en,
    input logic [SCHEDS-1:0][ SLOTS-1:0][REG_W-1:0] alloc_src,
    input logic [SCHEDS-1:0][ SLOTS-1:0]            alloc_fwd,
    input logic [SCHEDS-1:0][ SLOTS-1:0][TAG_W-1:0] alloc_fwd_tag,
    input logic [SCHEDS-1:0][META_W-1:0]            alloc_meta,

    // ALU results for forwarding
    input logic [SCHEDS-1:0]             result_valid,
    input logic [SCHEDS-1:0][ TAG_W-1:0] result_tag,
    input logic [SCHEDS-1:0][DATA_W-1:0] result_data,

    // Bank reads
    output logic [BANKS-1:0]             rd_en,
    output logic [BANKS-1:0][ ROW_W-1:0] rd_row,
    input  logic [BANKS-1:0][DATA_W-1:0] rd_data,

    // Occupancy
    output logic [COLLS-1:0]             busy,
    output logic [COLLS-1:0][WARP_W-1:0] warp,
    output logic [COLLS-1:0][META_W-1:0] meta,
    output logic [COLLS-1:0]             conflict,

    // Dispatch
    output logic [COLLS-1:0]                        ready,
    output logic [COLLS-1:0][SLOTS-1:0][DATA_W-1:0] operand,
    output logic [COLLS-1:0][COLLS-1:0]             older,
    input  logic [COLLS-1:0]                        take
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned PER_SCHED = COLLS / SCHEDS;
  localparam int unsigned SCHED_W = (SCHEDS > 1) ? $clog2(SCHEDS) : 1;
  localparam int unsigned PER_SCHED_W = (SCHEDS > 1) ? $clog2(PER_SCHED) : 0;

  if (BANKS < 2 || (1 << BANK_W) != BANKS) begin : g_bad_banks
    $error("BANKS must be a power of two, at least 2");
  end
  if (WARPS < 2 || (1 << WARP_W) != WARPS) begin : g_bad_warps
    $error("WARPS must be a power of two, at least 2");
  end
  if (SCHEDS > 1 && ((1 << SCHED_W) != SCHEDS || (1 << PER_SCHED_W) * SCHEDS != COLLS)) begin : g_bad_split
    $error("collectors must split into equal power-of-two groups per scheduler");
  end

  function automatic int unsigned sched_of(int unsigned coll);
    return (SCHEDS > 1) ? (coll >> PER_SCHED_W) : 0;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic [COLLS-1:0]                         busy_q;
  logic [COLLS-1:0]                         conflict_q;
  logic [COLLS-1:0][ COLLS-1:0]             older_q;
  logic [COLLS-1:0][ SLOTS-1:0]             wait_read_q;
  logic [COLLS-1:0][ SLOTS-1:0]             wait_fwd_q;
  logic [COLLS-1:0][ SLOTS-1:0]             inflight_q;

  logic [COLLS-1:0][WARP_W-1:0]             warp_q;
  logic [COLLS-1:0][META_W-1:0]             meta_q;
  logic [COLLS-1:0][ SLOTS-1:0][ REG_W-1:0] src_q;
  logic [COLLS-1:0][ SLOTS-1:0][ TAG_W-1:0] tag_q;
  logic [COLLS-1:0][ SLOTS-1:0][DATA_W-1:0] data_q;

  // ---------------------------------------------------------------------------
  // Allocation decode
  // ---------------------------------------------------------------------------
  logic [COLLS-1:0]                         alloc;

  always_comb begin
    for (int unsigned c = 0; c < COLLS; c++) begin
      alloc[c] = alloc_valid[sched_of(c)] && alloc_coll[sched_of(c)] == COLL_W'(c);
    end
  end

  // ---------------------------------------------------------------------------
  // Slot bank and row
  // ---------------------------------------------------------------------------
  logic [COLLS-1:0][SLOTS-1:0][BANK_W-1:0] slot_bank;
  logic [COLLS-1:0][SLOTS-1:0][ ROW_W-1:0] slot_row;

  always_comb begin
    for (int unsigned c = 0; c < COLLS; c++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        slot_bank[c][k] = src_q[c][k][BANK_W-1:0] + BANK_W'(warp_q[c]);
        slot_row[c][k]  = {warp_q[c], src_q[c][k][REG_W-1:BANK_W]};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Bank requests
  // ---------------------------------------------------------------------------
  logic [COLLS-1:0][BANKS-1:0][SLOTS-1:0] pick;
  logic [BANKS-1:0][COLLS-1:0]            req;

  always_comb begin
    for (int unsigned c = 0; c < COLLS; c++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        logic [SLOTS-1:0] on_bank;
        for (int unsigned k = 0; k < SLOTS; k++) begin
          on_bank[k] = wait_read_q[c][k] && slot_bank[c][k] == BANK_W'(b);
        end
        pick[c][b] = on_bank & (~on_bank + SLOTS'(1));
        req[b][c]  = |on_bank;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest-first grant
  // ---------------------------------------------------------------------------
  logic [BANKS-1:0][COLLS-1:0] grant;
  logic [COLLS-1:0]            denied;

  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned c = 0; c < COLLS; c++) begin
        logic beaten;
        beaten = 1'b0;
        for (int unsigned d = 0; d < COLLS; d++) begin
          if (d != c) beaten |= req[b][d] && older_q[d][c];
        end
        grant[b][c] = req[b][c] && !beaten;
      end
    end

    for (int unsigned c = 0; c < COLLS; c++) begin
      denied[c] = 1'b0;
      for (int unsigned b = 0; b < BANKS; b++) begin
        denied[c] |= req[b][c] && !grant[b][c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Macro address
  // ---------------------------------------------------------------------------
  always_comb begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      rd_en[b]  = |req[b];
      rd_row[b] = '0;
      for (int unsigned c = 0; c < COLLS; c++) begin
        for (int unsigned k = 0; k < SLOTS; k++) begin
          if (grant[b][c] && pick[c][b][k]) rd_row[b] |= slot_row[c][k];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read start
  // ---------------------------------------------------------------------------
  // One read serves every waiting slot of the collector that names the same
  // register, so a repeated source costs no extra bank cycle.
  logic [COLLS-1:0][SLOTS-1:0] start;

  always_comb begin
    for (int unsigned c = 0; c < COLLS; c++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        start[c][k] = 1'b0;
        for (int unsigned j = 0; j < SLOTS; j++) begin
          if (src_q[c][j] == src_q[c][k]) begin
            start[c][k] |= grant[slot_bank[c][k]][c] && pick[c][slot_bank[c][k]][j];
          end
        end
        start[c][k] &= wait_read_q[c][k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Crossbar and forward capture
  // ---------------------------------------------------------------------------
  logic [COLLS-1:0][SLOTS-1:0]             hit;
  logic [COLLS-1:0][SLOTS-1:0]             arrive;
  logic [COLLS-1:0][SLOTS-1:0][DATA_W-1:0] arrive_data;

  always_comb begin
    for (int unsigned c = 0; c < COLLS; c++) begin
      for (int unsigned k = 0; k < SLOTS; k++) begin
        hit[c][k] = wait_fwd_q[c][k] && result_valid[sched_of(c)] &&
            result_tag[sched_of(c)] == tag_q[c][k];
        arrive[c][k] = inflight_q[c][k] || hit[c][k];
        arrive_data[c][k] = inflight_q[c][k] ? rd_data[slot_bank[c][k]] : result_data[sched_of(c)];
        operand[c][k] = arrive[c][k] ? arrive_data[c][k] : data_q[c][k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Dispatch readiness
  // ---------------------------------------------------------------------------
  logic [COLLS-1:0] complete;

  always_comb begin
    for (int unsigned c = 0; c < COLLS; c++) begin
      logic blocked;
      complete[c] = busy_q[c] && !(|(wait_read_q[c] | (wait_fwd_q[c] & ~hit[c])));
      blocked = 1'b0;
      for (int unsigned d = 0; d < COLLS; d++) begin
        if (d != c) blocked |= busy_q[d] && older_q[d][c] && warp_q[d] == warp_q[c];
      end
      ready[c] = complete[c] && !blocked;
    end
  end

  // ---------------------------------------------------------------------------
  // Collector control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q      <= '0;
      conflict_q  <= '0;
      wait_read_q <= '0;
      wait_fwd_q  <= '0;
      inflight_q  <= '0;
    end else begin
      for (int unsigned c = 0; c < COLLS; c++) begin
        if (alloc[c]) begin
          busy_q[c]      <= 1'b1;
          conflict_q[c]  <= 1'b0;
          wait_read_q[c] <= alloc_src_en[sched_of(c)] & ~alloc_fwd[sched_of(c)];
          wait_fwd_q[c]  <= alloc_src_en[sched_of(c)] & alloc_fwd[sched_of(c)];
          inflight_q[c]  <= '0;
        end else if (take[c]) begin
          busy_q[c]      <= 1'b0;
          conflict_q[c]  <= 1'b0;
          wait_read_q[c] <= '0;
          wait_fwd_q[c]  <= '0;
          inflight_q[c]  <= '0;
        end else begin
          conflict_q[c]  <= conflict_q[c] || denied[c];
          wait_read_q[c] <= wait_read_q[c] & ~start[c];
          wait_fwd_q[c]  <= wait_fwd_q[c] & ~hit[c];
          inflight_q[c]  <= start[c];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Collector payload
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    for (int unsigned c = 0; c < COLLS; c++) begin
      if (alloc[c]) begin
        warp_q[c] <= alloc_warp[sched_of(c)];
        meta_q[c] <= alloc_meta[sched_of(c)];
        src_q[c]  <= alloc_src[sched_of(c)];
        tag_q[c]  <= alloc_fwd_tag[sched_of(c)];
      end
      for (int unsigned k = 0; k < SLOTS; k++) begin
        if (arrive[c][k]) data_q[c][k] <= arrive_data[c][k];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Age matrix
  // ---------------------------------------------------------------------------
  // Allocations from two schedulers in one cycle are ordered by a rotating
  // lead, so neither scheduler always loses a shared bank.
  logic [COLLS-1:0][COLLS-1:0] tie_first;

  if (SCHEDS > 1) begin : g_lead
    logic [SCHED_W-1:0] lead_q;

    always_ff @(posedge clk) begin
      if (!rst_n) lead_q <= '0;
      else lead_q <= lead_q + SCHED_W'(1);
    end

    always_comb begin
      for (int unsigned i = 0; i < COLLS; i++) begin
        for (int unsigned j = 0; j < COLLS; j++) begin
          tie_first[i][j] = (SCHED_W'(sched_of(i)) - lead_q) < (SCHED_W'(sched_of(j)) - lead_q);
        end
      end
    end
  end else begin : g_no_lead
    assign tie_first = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < COLLS; i++) begin
        for (int unsigned j = 0; j < COLLS; j++) begin
          older_q[i][j] <= i < j;
        end
      end
    end else begin
      for (int unsigned i = 0; i < COLLS; i++) begin
        for (int unsigned j = 0; j < COLLS; j++) begin
          if (i != j) begin
            if (alloc[i] && alloc[j]) older_q[i][j] <= tie_first[i][j];
            else if (alloc[i]) older_q[i][j] <= 1'b0;
            else if (alloc[j]) older_q[i][j] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign busy     = busy_q;
  assign warp     = warp_q;
  assign meta     = meta_q;
  assign conflict = busy_q & (conflict_q | denied);
  assign older    = older_q;

endmodule
