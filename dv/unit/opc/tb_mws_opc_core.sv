// =============================================================================
// tb_mws_opc_core.sv
// Operand collector unit testbench
// =============================================================================

module tb_mws_opc_core #(
    parameter int unsigned BANKS  = 4,
    parameter int unsigned COLLS  = 4,
    parameter int unsigned SCHEDS = 1,
    parameter int unsigned CYCLES = 20000
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned WARPS = 32;
  localparam int unsigned SLOTS = 3;
  localparam int unsigned REG_W = 6;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned META_W = 8;
  localparam int unsigned WARP_W = $clog2(WARPS);
  localparam int unsigned BANK_W = $clog2(BANKS);
  localparam int unsigned COLL_W = $clog2(COLLS);
  localparam int unsigned ROW_W = WARP_W + REG_W - BANK_W;
  localparam int unsigned PER_SCHED = COLLS / SCHEDS;
  localparam int unsigned TAGS = 1 << TAG_W;
  localparam int unsigned WAIT_BOUND = SLOTS * COLLS - 1;

  typedef logic [DATA_W-1:0] data_t;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------
  logic                                      clk;
  logic                                      rst_n;
  logic  [SCHEDS-1:0]                        alloc_valid;
  logic  [SCHEDS-1:0][COLL_W-1:0]            alloc_coll;
  logic  [SCHEDS-1:0][WARP_W-1:0]            alloc_warp;
  logic  [SCHEDS-1:0][ SLOTS-1:0]            alloc_src_en;
  logic  [SCHEDS-1:0][ SLOTS-1:0][REG_W-1:0] alloc_src;
  logic  [SCHEDS-1:0][ SLOTS-1:0]            alloc_fwd;
  logic  [SCHEDS-1:0][ SLOTS-1:0][TAG_W-1:0] alloc_fwd_tag;
  logic  [SCHEDS-1:0][META_W-1:0]            alloc_meta;
  logic  [SCHEDS-1:0]                        result_valid;
  logic  [SCHEDS-1:0][ TAG_W-1:0]            result_tag;
  data_t [SCHEDS-1:0]                        result_data;
  logic  [ BANKS-1:0]                        rd_en;
  logic  [ BANKS-1:0][ ROW_W-1:0]            rd_row;
  data_t [ BANKS-1:0]                        rd_data;
  logic  [ COLLS-1:0]                        busy;
  logic  [ COLLS-1:0][WARP_W-1:0]            warp;
  logic  [ COLLS-1:0][META_W-1:0]            meta;
  logic  [ COLLS-1:0]                        conflict;
  logic  [ COLLS-1:0]                        ready;
  data_t [ COLLS-1:0][ SLOTS-1:0]            operand;
  logic  [ COLLS-1:0][ COLLS-1:0]            older;
  logic  [ COLLS-1:0]                        take;

  mws_opc_core #(
      .WARPS (WARPS),
      .BANKS (BANKS),
      .COLLS (COLLS),
      .SCHEDS(SCHEDS),
      .SLOTS (SLOTS),
      .REG_W (REG_W),
      .DATA_W(DATA_W),
      .TAG_W (TAG_W),
      .META_W(META_W)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .alloc_valid  (alloc_valid),
      .alloc_coll   (alloc_coll),
      .alloc_warp   (alloc_warp),
      .alloc_src_en (alloc_src_en),
      .alloc_src    (alloc_src),
      .alloc_fwd    (alloc_fwd),
      .alloc_fwd_tag(alloc_fwd_tag),
      .alloc_meta   (alloc_meta),
      .result_valid (result_valid),
      .result_tag   (result_tag),
      .result_data  (result_data),
      .rd_en        (rd_en),
      .rd_row       (rd_row),
      .rd_data      (rd_data),
      .busy         (busy),
      .warp         (warp),
      .meta         (meta),
      .conflict     (conflict),
      .ready        (ready),
      .operand      (operand),
      .older        (older),
      .take         (take)
  );

  // ---------------------------------------------------------------------------
  // Register contents
  // ---------------------------------------------------------------------------
  int unsigned seed_key;

  function automatic data_t reg_value(int unsigned w, int unsigned r);
    data_t value;
    for (int unsigned lane = 0; lane < DATA_W / 32; lane++) begin
      value[lane*32+:32] = (w * 32'h9E37_79B1) ^ (r * 32'h85EB_CA77) ^ (lane * 32'hC2B2_AE3D) ^ seed_key;
    end
    return value;
  endfunction

  // Bank model: the register is recovered from bank and row
  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < BANKS; b++) begin
      if (rd_en[b]) begin
        int unsigned w, r_high, r_low;
        w = int'(rd_row[b]) >> (REG_W - BANK_W);
        r_high = int'(rd_row[b]) & ((1 << (REG_W - BANK_W)) - 1);
        r_low = (b + BANKS - (w % BANKS)) % BANKS;
        rd_data[b] <= reg_value(w, r_high * BANKS + r_low);
      end else begin
        for (int unsigned i = 0; i < DATA_W / 32; i++) rd_data[b][i*32+:32] <= $urandom;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference model of the collectors
  // ---------------------------------------------------------------------------
  typedef struct {
    bit                busy;
    longint            order;
    int unsigned       warp;
    int unsigned       src[SLOTS];
    bit                read[SLOTS];
    bit                fwd[SLOTS];
    int unsigned       tag[SLOTS];
    bit                have[SLOTS];
    bit                inflight[SLOTS];
    data_t             value[SLOTS];
    int unsigned       wait_cycles[SLOTS];
    int unsigned       alloc_cycle;
    logic [META_W-1:0] meta;
    bit                conflict;
  } coll_t;

  coll_t       model      [ COLLS];
  longint      next_order;
  int unsigned cycle;

  // Forward results owed per scheduler and tag
  bit          tag_busy   [SCHEDS] [TAGS];
  int          tag_due    [SCHEDS] [TAGS];
  data_t       tag_data   [SCHEDS] [TAGS];

  // Statistics
  int unsigned issued, taken, max_wait, bank_reads, turnaround_min;
  int unsigned errors;

  function automatic int unsigned bank_of(int unsigned w, int unsigned r);
    return (w + r) % BANKS;
  endfunction

  function automatic int unsigned row_of(int unsigned w, int unsigned r);
    return (w << (REG_W - BANK_W)) | (r >> BANK_W);
  endfunction

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  task automatic model_reset();
    for (int c = 0; c < COLLS; c++) model[c].busy = 0;
    for (int s = 0; s < SCHEDS; s++) for (int t = 0; t < TAGS; t++) tag_busy[s][t] = 0;
    next_order = 0;
  endtask

  // ---------------------------------------------------------------------------
  // One cycle of stimulus and checking
  // ---------------------------------------------------------------------------
  int unsigned issue_pct, take_pct, reg_span;
  bit spread_sources;
  bit hot_bank;

  task automatic step();
    bit expect_en[BANKS];
    int unsigned expect_row[BANKS];
    int winner[BANKS];
    bit arriving[COLLS][SLOTS];
    bit expect_ready[COLLS];
    bit denied[COLLS];
    int alloc_to[SCHEDS];

    // ALU results due this cycle, plus unrelated tags
    for (int s = 0; s < SCHEDS; s++) begin
      result_valid[s] = 1'b0;
      result_tag[s]   = '0;
      for (int i = 0; i < DATA_W / 32; i++) result_data[s][i*32+:32] = $urandom;
      for (int t = 0; t < TAGS; t++) begin
        if (tag_busy[s][t] && tag_due[s][t] <= int'(cycle) && !result_valid[s]) begin
          result_valid[s] = 1'b1;
          result_tag[s]   = TAG_W'(t);
          result_data[s]  = tag_data[s][t];
          tag_busy[s][t]  = 0;
        end
      end
      if (!result_valid[s] && $urandom_range(0, 3) == 0) begin
        int t = $urandom_range(0, TAGS - 1);
        if (!tag_busy[s][t]) begin
          result_valid[s] = 1'b1;
          result_tag[s]   = TAG_W'(t);
        end
      end
    end

    // Allocation into collectors empty at the start of the cycle
    for (int s = 0; s < SCHEDS; s++) begin
      alloc_to[s]     = -1;
      alloc_valid[s]  = 1'b0;
      alloc_coll[s]   = '0;
      alloc_warp[s]   = WARP_W'($urandom_range(0, WARPS / SCHEDS - 1) * SCHEDS + s);
      alloc_meta[s]   = META_W'($urandom);
      alloc_src_en[s] = SLOTS'($urandom);
      alloc_fwd[s]    = '0;
      for (int k = 0; k < SLOTS; k++) begin
        alloc_src[s][k]     = REG_W'($urandom_range(0, reg_span - 1));
        alloc_fwd_tag[s][k] = TAG_W'($urandom);
      end
      // Every source on bank 0
      if (hot_bank) begin
        for (int k = 0; k < SLOTS; k++) begin
          alloc_src[s][k] = REG_W'(BANKS * $urandom_range(0, reg_span - 1) - int'(alloc_warp[s]));
        end
      end
      if (spread_sources) begin
        alloc_warp[s]   = WARP_W'(s * 5);
        alloc_src_en[s] = '1;
        for (int k = 0; k < SLOTS; k++) alloc_src[s][k] = REG_W'(k);
      end
      if ($urandom_range(0, 99) < issue_pct) begin
        int first = spread_sources ? 0 : $urandom_range(0, PER_SCHED - 1);
        for (int i = 0; i < (spread_sources ? 1 : PER_SCHED); i++) begin
          int c = s * PER_SCHED + (first + i) % PER_SCHED;
          if (alloc_to[s] < 0 && !model[c].busy) alloc_to[s] = c;
        end
      end
      if (alloc_to[s] >= 0) begin
        alloc_valid[s] = 1'b1;
        alloc_coll[s]  = COLL_W'(alloc_to[s]);
        for (int k = 0; k < SLOTS; k++) begin
          int t = int'(alloc_fwd_tag[s][k]);
          if (alloc_src_en[s][k] && !spread_sources && !tag_busy[s][t] && $urandom_range(
                  0, 3
              ) == 0) begin
            alloc_fwd[s][k] = 1'b1;
            tag_busy[s][t]  = 1;
            tag_due[s][t]   = int'(cycle) + $urandom_range(1, 6);
            for (int i = 0; i < DATA_W / 32; i++) tag_data[s][t][i*32+:32] = $urandom;
          end
        end
      end
    end

    // Expected bank grants: oldest requesting collector, lowest slot
    for (int b = 0; b < BANKS; b++) begin
      expect_en[b] = 0;
      expect_row[b] = 0;
      winner[b] = -1;
      for (int c = 0; c < COLLS; c++) begin
        if (model[c].busy && (winner[b] < 0 || model[c].order < model[winner[b]].order)) begin
          for (int k = 0; k < SLOTS; k++) begin
            if (model[c].read[k] && !model[c].have[k] && !model[c].inflight[k] && bank_of(
                    model[c].warp, model[c].src[k]
                ) == b) begin
              winner[b] = c;
            end
          end
        end
      end
      if (winner[b] >= 0) begin
        expect_en[b] = 1;
        for (int k = SLOTS - 1; k >= 0; k--) begin
          coll_t m = model[winner[b]];
          if (m.read[k] && !m.have[k] && !m.inflight[k] && bank_of(m.warp, m.src[k]) == b) begin
            expect_row[b] = row_of(m.warp, m.src[k]);
          end
        end
      end
    end

    // A request that lost its bank marks a conflict for this occupancy
    for (int c = 0; c < COLLS; c++) begin
      denied[c] = 0;
      for (int b = 0; b < BANKS; b++) begin
        for (int k = 0; k < SLOTS; k++) begin
          if (model[c].busy && model[c].read[k] && !model[c].have[k] && !model[c].inflight[k]
              && bank_of(
                  model[c].warp, model[c].src[k]
              ) == b && winner[b] != c) begin
            denied[c] = 1;
          end
        end
      end
    end

    // Expected arrivals and readiness
    for (int c = 0; c < COLLS; c++) begin
      bit complete = model[c].busy;
      for (int k = 0; k < SLOTS; k++) begin
        int s = c / PER_SCHED;
        arriving[c][k] = model[c].inflight[k] || (model[c].busy && model[c].fwd[k] && !model[c].have[k]
            && result_valid[s] && int'(result_tag[s]) == model[c].tag[k]);
        if ((model[c].read[k] || model[c].fwd[k]) && !model[c].have[k] && !arriving[c][k])
          complete = 0;
      end
      for (int d = 0; d < COLLS; d++) begin
        if (d != c && model[d].busy && model[d].warp == model[c].warp && model[d].order < model[c].order)
          complete = 0;
      end
      expect_ready[c] = complete;
    end

    // Compare with the design issued_before the edge
    #1;
    for (int b = 0; b < BANKS; b++) begin
      if (rd_en[b] !== expect_en[b])
        fail($sformatf("bank %0d rd_en %b, expected %b", b, rd_en[b], expect_en[b]));
      else if (expect_en[b] && int'(rd_row[b]) != expect_row[b])
        fail($sformatf("bank %0d row %0d, expected %0d", b, rd_row[b], expect_row[b]));
      if (expect_en[b]) bank_reads++;
    end
    for (int c = 0; c < COLLS; c++) begin
      if (busy[c] !== model[c].busy) fail($sformatf("collector %0d busy %b", c, busy[c]));
      if (conflict[c] !== (model[c].busy && (model[c].conflict || denied[c])))
        fail($sformatf("collector %0d conflict %b", c, conflict[c]));
      for (int d = 0; d < COLLS; d++) begin
        if (d != c && model[c].busy && model[d].busy && older[c][d] !== (model[c].order < model[d].order))
          fail($sformatf("collectors %0d and %0d age order wrong", c, d));
      end
      if (ready[c] !== expect_ready[c])
        fail($sformatf("collector %0d ready %b, expected %b", c, ready[c], expect_ready[c]));
    end

    // Dispatch takes a random subset of the ready collectors
    take = '0;
    for (int c = 0; c < COLLS; c++) begin
      if (expect_ready[c] && $urandom_range(0, 99) < take_pct) begin
        take[c] = 1'b1;
        if (meta[c] !== model[c].meta || int'(warp[c]) != model[c].warp)
          fail($sformatf("collector %0d payload wrong", c));
        for (int k = 0; k < SLOTS; k++) begin
          if ((model[c].read[k] || model[c].fwd[k]) && operand[c][k] !== model[c].value[k])
            fail($sformatf("collector %0d slot %0d operand wrong", c, k));
        end
      end
    end

    @(posedge clk);
    cycle++;

    // Advance the model past the edge
    for (int b = 0; b < BANKS; b++) begin
      if (winner[b] >= 0) begin
        int c = winner[b];
        for (int k = 0; k < SLOTS; k++) begin
          if (model[c].read[k] && !model[c].have[k] && !model[c].inflight[k] && bank_of(
                  model[c].warp, model[c].src[k]
              ) == b && row_of(
                  model[c].warp, model[c].src[k]
              ) == expect_row[b]) begin
            model[c].inflight[k] = 1;
          end
        end
      end
    end
    for (int c = 0; c < COLLS; c++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (arriving[c][k]) begin
          model[c].have[k] = 1;
          model[c].inflight[k] = 0;
        end else if (model[c].busy && model[c].read[k] && !model[c].have[k]) begin
          if (!(model[c].inflight[k])) begin
            model[c].wait_cycles[k]++;
            if (model[c].wait_cycles[k] > max_wait) max_wait = model[c].wait_cycles[k];
            if (model[c].wait_cycles[k] > WAIT_BOUND)
              fail($sformatf("collector %0d slot %0d waits too long", c, k));
          end
        end
      end
      if (denied[c]) model[c].conflict = 1;
      if (take[c]) begin
        taken++;
        if (cycle - model[c].alloc_cycle < turnaround_min)
          turnaround_min = cycle - model[c].alloc_cycle;
        model[c].busy = 0;
      end
    end

    // Simultaneous allocations: the lead scheduler alternates from reset
    for (int i = 0; i < SCHEDS; i++) begin
      int s = (i + int'(cycle - 1)) % SCHEDS;
      if (alloc_to[s] >= 0) begin
        int c = alloc_to[s];
        model[c].busy = 1;
        model[c].order = next_order++;
        model[c].warp = int'(alloc_warp[s]);
        model[c].alloc_cycle = cycle;
        model[c].meta = alloc_meta[s];
        model[c].conflict = 0;
        for (int k = 0; k < SLOTS; k++) begin
          model[c].src[k] = int'(alloc_src[s][k]);
          model[c].read[k] = alloc_src_en[s][k] && !alloc_fwd[s][k];
          model[c].fwd[k] = alloc_fwd[s][k];
          model[c].tag[k] = int'(alloc_fwd_tag[s][k]);
          model[c].have[k] = 0;
          model[c].inflight[k] = 0;
          model[c].wait_cycles[k] = 0;
          model[c].value[k] = alloc_fwd[s][k] ? tag_data[s][alloc_fwd_tag[s][k]] :
              reg_value(model[c].warp, model[c].src[k]);
        end
        issued++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clock and sequence
  // ---------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  task automatic apply_reset();
    rst_n        = 1'b0;
    alloc_valid  = '0;
    result_valid = '0;
    take         = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_reset();
    cycle = 0;
  endtask

  initial begin
    if (!$value$plusargs("key=%d", seed_key)) seed_key = 32'h1234_5678;
    errors = 0;
    issued = 0;
    taken = 0;
    max_wait = 0;
    bank_reads = 0;
    turnaround_min = 1000;
    issue_pct = 70;
    take_pct = 60;
    reg_span = 64;
    spread_sources = 0;
    hot_bank = 0;
    apply_reset();

    // Random traffic with dense and sparse register use, one bank taking
    // every read, and a reset in between
    for (int phase = 0; phase < 4; phase++) begin
      reg_span  = (phase % 2 == 0) ? 8 : 64;
      issue_pct = (phase < 2) ? 90 : 40;
      take_pct  = (phase < 2) ? 50 : 95;
      hot_bank  = phase == 2;
      if (hot_bank) begin
        reg_span  = 64 / BANKS;
        issue_pct = 100;
      end
      for (int i = 0; i < int'(CYCLES / 4); i++) begin
        @(negedge clk);
        step();
      end
      if (phase == 1) begin
        @(negedge clk);
        apply_reset();
      end
    end

    // Turnaround: sources on three banks, dispatch always taking, one
    // collector reused as soon as it is free
    issue_pct = 0;
    take_pct  = 100;
    repeat (COLLS * SLOTS + 4) begin
      @(negedge clk);
      step();
    end
    turnaround_min = 1000;
    spread_sources = 1;
    issue_pct = 100;
    begin
      int unsigned issued_before;
      issued_before = issued;
      repeat (12) begin
        @(negedge clk);
        step();
      end
      if (issued - issued_before != 4 * SCHEDS)
        fail($sformatf("%0d issues in 12 cycles", issued - issued_before));
    end
    if (turnaround_min != 2)
      fail($sformatf("take %0d cycles after select, expected 2", turnaround_min));

    $display(
        "opc unit: banks %0d collectors %0d schedulers %0d: issued %0d taken %0d reads %0d max wait %0d (bound %0d)",
        BANKS, COLLS, SCHEDS, issued, taken, bank_reads, max_wait, WAIT_BOUND);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

endmodule

bind mws_opc_core mws_opc_checker #(
    .WARPS (WARPS),
    .BANKS (BANKS),
    .COLLS (COLLS),
    .SCHEDS(SCHEDS),
    .SLOTS (SLOTS),
    .REG_W (REG_W),
    .DATA_W(DATA_W),
    .TAG_W (TAG_W)
) u_opc_checker (.*);
