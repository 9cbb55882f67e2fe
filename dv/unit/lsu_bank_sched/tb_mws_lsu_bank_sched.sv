// =============================================================================
// tb_mws_lsu_bank_sched.sv
// Directed and random unit test of the bank scheduler
// =============================================================================

module tb_mws_lsu_bank_sched
  import mws_lsu_pkg::*;
#(
    parameter int unsigned RANDOM_PARTS = 4000
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned RESET_AFTER = 5;
  localparam int unsigned SHOW_ERRORS = 20;

  typedef enum int unsigned {
    SHAPE_SPREAD,
    SHAPE_CLUSTER,
    SHAPE_ONE_BANK,
    SHAPE_BROADCAST,
    SHAPE_PAIRS
  } shape_e;

  localparam int unsigned NUM_SHAPES = 5;

  // ---------------------------------------------------------------------------
  // Clock, reset and interfaces
  // ---------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  mws_lsu_spart_if spart ();
  mws_lsu_pass_if pass ();
  mws_lsu_event_if events ();

  mws_lsu_bank_sched u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .spart (spart.sink),
      .pass  (pass.sched),
      .events(events.sched)
  );

  // ---------------------------------------------------------------------------
  // Random numbers
  // ---------------------------------------------------------------------------
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Parts
  // ---------------------------------------------------------------------------
  // A part is built from a word offset per lane, as the request stage would.
  // Matrix bits on and above the diagonal are random, since the scheduler
  // must only read the lower triangle.
  function automatic shared_part_t make_part(input bit store, input logic [LOAD_TAG_W-1:0] tag,
                                             input lane_mask_t lanes,
                                             input logic [NUM_LANES-1:0][SMEM_OFFSET_W-1:0] offset);
    shared_part_t part;
    part.store = store;
    part.tag   = tag;
    part.warp  = WARP_W'(rand32());
    part.pc    = PC_W'(rand32());
    part.lanes = lanes;
    for (int i = 0; i < NUM_LANES; i++) begin
      part.bank[i] = offset[i][BANK_W-1:0];
      part.row[i]  = offset[i][SMEM_OFFSET_W-1:BANK_W];
      part.data[i] = rand32();
      for (int j = 0; j < NUM_LANES; j++) begin
        if (j < i) begin
          part.same_bank[i][j] = offset[i][BANK_W-1:0] == offset[j][BANK_W-1:0];
          part.same_word[i][j] = offset[i] == offset[j];
        end else begin
          part.same_bank[i][j] = rand32() % 2 == 1;
          part.same_word[i][j] = rand32() % 2 == 1;
        end
      end
    end
    return part;
  endfunction

  function automatic lane_mask_t random_lanes();
    lane_mask_t  lanes;
    int unsigned kind;
    kind = below(4);
    case (kind)
      0:       lanes = '1;
      1:       lanes = lane_mask_t'(1) << below(NUM_LANES);
      default: lanes = lane_mask_t'(rand32());
    endcase
    if (lanes == '0) lanes = lane_mask_t'(1) << below(NUM_LANES);
    return lanes;
  endfunction

  function automatic shared_part_t random_part();
    logic        [    NUM_LANES-1:0][SMEM_OFFSET_W-1:0] offset;
    logic        [SMEM_OFFSET_W-1:0]                    pool       [4];
    int unsigned                                        bank_span;
    int unsigned                                        row_span;
    int unsigned                                        first_bank;
    int unsigned                                        first_row;
    shape_e                                             shape;
    shape      = shape_e'(below(NUM_SHAPES));
    bank_span  = 1 + below(4);
    row_span   = 1 + below(4);
    first_bank = below(SMEM_BANKS);
    first_row  = below(SMEM_ROWS);
    for (int k = 0; k < 4; k++) pool[k] = SMEM_OFFSET_W'(rand32());
    for (int i = 0; i < NUM_LANES; i++) begin
      case (shape)
        SHAPE_SPREAD:    offset[i] = SMEM_OFFSET_W'(rand32());
        SHAPE_CLUSTER: begin
          offset[i][BANK_W-1:0]             = BANK_W'(first_bank + below(bank_span));
          offset[i][SMEM_OFFSET_W-1:BANK_W] = ROW_W'(first_row + below(row_span));
        end
        SHAPE_ONE_BANK: begin
          offset[i][BANK_W-1:0] = BANK_W'(first_bank);
          offset[i][SMEM_OFFSET_W-1:BANK_W] =
              ROW_W'(chance(50) ? rand32() : first_row + below(row_span));
        end
        SHAPE_BROADCAST: offset[i] = chance(80) ? pool[0] : SMEM_OFFSET_W'(rand32());
        default:         offset[i] = pool[below(4)];
      endcase
    end
    return make_part(chance(50), LOAD_TAG_W'(rand32()), random_lanes(), offset);
  endfunction

  // ---------------------------------------------------------------------------
  // Reference passes
  // ---------------------------------------------------------------------------
  // Each pass serves, in every bank, the row of the lowest pending lane of that
  // bank, with all pending lanes on that bank and row. Lanes are visited in
  // rising order, so the highest lane's data stays for a store.
  bank_pass_t   expected[$];
  shared_part_t sent    [$];

  task automatic model(input shared_part_t part, output int unsigned count);
    lane_mask_t pending;
    bank_pass_t one;
    pending = part.lanes;
    count   = 0;
    while (pending != '0) begin
      one           = '0;
      one.store     = part.store;
      one.tag       = part.tag;
      one.lane_bank = part.bank;
      for (int bank = 0; bank < SMEM_BANKS; bank++) begin
        int lowest;
        lowest = -1;
        for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
          if (pending[lane] && part.bank[lane] == bank) lowest = lane;
        end
        if (lowest < 0) continue;
        one.bank_en[bank]  = 1'b1;
        one.bank_row[bank] = part.row[lowest];
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (pending[lane] && part.bank[lane] == bank && part.row[lane] == part.row[lowest]) begin
            one.lanes[lane]     = 1'b1;
            one.bank_data[bank] = part.data[lane];
          end
        end
      end
      pending  = pending & ~one.lanes;
      one.last = (pending == '0);
      expected.push_back(one);
      count++;
    end
  endtask

  // Worst bank's count of distinct rows among the part's lanes
  function automatic int unsigned distinct_rows(input shared_part_t part);
    int unsigned worst;
    worst = 0;
    for (int bank = 0; bank < SMEM_BANKS; bank++) begin
      int unsigned rows;
      rows = 0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        bit repeated;
        if (!part.lanes[lane] || part.bank[lane] != bank) continue;
        repeated = 1'b0;
        for (int other = 0; other < lane; other++) begin
          if (part.lanes[other] && part.bank[other] == bank && part.row[other] == part.row[lane])
            repeated = 1'b1;
        end
        if (!repeated) rows++;
      end
      if (rows > worst) worst = rows;
    end
    return worst;
  endfunction

  // Lane pairs of the part on one word
  function automatic int unsigned word_pairs(input shared_part_t part);
    int unsigned pairs;
    pairs = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int other = 0; other < lane; other++) begin
        if (part.lanes[lane] && part.lanes[other] && part.bank[lane] == part.bank[other]
            && part.row[lane] == part.row[other])
          pairs++;
      end
    end
    return pairs;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  shared_part_t to_send     [$];
  int unsigned  gap_percent;

  task automatic add_directed();
    logic [NUM_LANES-1:0][SMEM_OFFSET_W-1:0] offset;

    // One bank, sixteen rows: sixteen passes
    for (int i = 0; i < NUM_LANES; i++) offset[i] = {ROW_W'(3 * i + 1), BANK_W'(5)};
    to_send.push_back(make_part(1'b0, 5'd1, '1, offset));
    to_send.push_back(make_part(1'b1, 5'd2, '1, offset));

    // One word broadcast: one pass
    for (int i = 0; i < NUM_LANES; i++) offset[i] = {ROW_W'(77), BANK_W'(9)};
    to_send.push_back(make_part(1'b0, 5'd3, '1, offset));

    // Distinct banks: one pass
    for (int i = 0; i < NUM_LANES; i++) offset[i] = {ROW_W'(rand32()), BANK_W'(15 - i)};
    to_send.push_back(make_part(1'b0, 5'd4, '1, offset));
    to_send.push_back(make_part(1'b1, 5'd5, '1, offset));

    // Store with lanes 2, 7 and 11 on one word and lane 4 on another row of it
    for (int i = 0; i < NUM_LANES; i++) offset[i] = {ROW_W'(i), BANK_W'(i)};
    offset[2]  = {ROW_W'(40), BANK_W'(6)};
    offset[7]  = {ROW_W'(40), BANK_W'(6)};
    offset[11] = {ROW_W'(40), BANK_W'(6)};
    offset[4]  = {ROW_W'(41), BANK_W'(6)};
    to_send.push_back(make_part(1'b1, 5'd6, '1, offset));

    // Store, one bank, two words taking turns over the lanes
    for (int i = 0; i < NUM_LANES; i++) offset[i] = {ROW_W'(i % 2), BANK_W'(0)};
    to_send.push_back(make_part(1'b1, 5'd7, '1, offset));

    // Lane 15 alone
    to_send.push_back(make_part(1'b0, 5'd8, 16'h8000, offset));

    // Row 511 and row 0 on one bank
    for (int i = 0; i < NUM_LANES; i++) begin
      offset[i] = {(i % 3 == 0) ? ROW_W'(511) : ROW_W'(0), BANK_W'(i % 2)};
    end
    to_send.push_back(make_part(1'b0, 5'd9, '1, offset));
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  int          n_errors;
  int          n_part_errors;
  int          n_passed;
  int          n_failed;
  int          n_passes;
  int          n_conflict_passes;
  int          n_sixteen;
  int          n_back_to_back;
  int          n_store_merge;
  int unsigned cycle;

  task automatic mismatch(string what);
    n_errors++;
    n_part_errors++;
    if (n_errors <= SHOW_ERRORS) $display("cycle %0d: mismatch: %s", cycle, what);
  endtask

  task automatic check_pass();
    bank_pass_t want;
    bank_pass_t got;
    if (!pass.valid) return;
    if (expected.size() == 0) begin
      mismatch("pass with none expected");
      return;
    end
    want = expected.pop_front();
    got  = pass.rec;
    n_passes++;
    if (got.store !== want.store || got.tag !== want.tag)
      mismatch($sformatf(
               "store/tag %0d/%0d, expected %0d/%0d", got.store, got.tag, want.store, want.tag));
    if (got.last !== want.last) mismatch($sformatf("last %0d, expected %0d", got.last, want.last));
    if (got.lanes !== want.lanes)
      mismatch($sformatf("lanes %h, expected %h", got.lanes, want.lanes));
    if (got.lane_bank !== want.lane_bank) mismatch("lane banks");
    if (got.bank_en !== want.bank_en)
      mismatch($sformatf("bank_en %h, expected %h", got.bank_en, want.bank_en));
    for (int bank = 0; bank < SMEM_BANKS; bank++) begin
      if (!want.bank_en[bank]) continue;
      if (got.bank_row[bank] !== want.bank_row[bank])
        mismatch($sformatf(
                 "bank %0d row %0d, expected %0d", bank, got.bank_row[bank], want.bank_row[bank]));
      if (want.store && got.bank_data[bank] !== want.bank_data[bank])
        mismatch($sformatf(
                 "bank %0d data %h, expected %h", bank, got.bank_data[bank], want.bank_data[bank]));
    end
  endtask

  // A part is done once its last pass has been compared
  task automatic close_part();
    if (pass.valid && pass.rec.last) begin
      if (n_part_errors == 0) n_passed++;
      else n_failed++;
      n_part_errors = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------
  int           seed;
  bit           presenting;
  bit           popped;
  bit           start;
  bit           reset_done;
  int unsigned  shown;
  int unsigned  want_count;
  int unsigned  worst_rows;
  shared_part_t current;

  task automatic drive_idle();
    spart.valid = 1'b0;
    spart.part  = make_part(1'b0, '0, '0, '0);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9E37_79B9 ^ seed;
    if (rng_state == 0) rng_state = 1;
    n_errors          = 0;
    n_part_errors     = 0;
    n_passed          = 0;
    n_failed          = 0;
    n_passes          = 0;
    n_conflict_passes = 0;
    n_sixteen         = 0;
    n_back_to_back    = 0;
    n_store_merge     = 0;
    presenting        = 1'b0;
    popped            = 1'b0;
    reset_done        = 1'b0;
    shown             = 0;
    gap_percent       = 0;
    drive_idle();

    add_directed();
    for (int k = 0; k < RANDOM_PARTS; k++) to_send.push_back(random_part());
    foreach (to_send[k]) begin
      if (distinct_rows(to_send[k]) == NUM_LANES) n_sixteen++;
      if (to_send[k].store) n_store_merge += word_pairs(to_send[k]);
    end

    repeat (3) @(posedge clk);

    for (cycle = 0; cycle < MAX_CYCLES; cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;

      // Registered pass of the previous cycle
      check_pass();
      close_part();

      // Next part after a pop, back to back or after a gap
      start = 1'b0;
      if (popped) begin
        presenting = 1'b0;
        popped     = 1'b0;
        start      = to_send.size() != 0 && !chance(gap_percent);
        if (start) n_back_to_back++;
      end else if (!presenting) begin
        start = to_send.size() != 0 && !chance(gap_percent);
      end
      if (start) begin
        current = to_send.pop_front();
        sent.push_back(current);
        model(current, want_count);
        worst_rows = distinct_rows(current);
        if (want_count != worst_rows)
          mismatch($sformatf(
                   "reference gives %0d passes, worst bank has %0d rows", want_count, worst_rows));
        presenting = 1'b1;
        shown      = 0;
        if (chance(2)) gap_percent = (below(3) == 0) ? 50 : 0;
      end
      if (!presenting) begin
        if (to_send.size() == 0 && expected.size() == 0) break;
        drive_idle();
        continue;
      end

      spart.valid = 1'b1;
      spart.part  = current;
      #1;
      shown++;
      if (events.pass !== 1'b1) mismatch("no pass event with a head");
      if (events.conflict_pass !== (shown > 1)) mismatch("conflict pass event");
      if (shown > 1) n_conflict_passes++;
      if (spart.ready === 1'b1) begin
        if (shown != want_count)
          mismatch($sformatf("popped after %0d passes, expected %0d", shown, want_count));
        popped = 1'b1;
      end else if (shown >= want_count) begin
        mismatch($sformatf("not popped after %0d passes", shown));
      end

      // Reset once in the middle of a sixteen-pass part
      if (!reset_done && want_count == NUM_LANES && shown == RESET_AFTER) begin
        reset_done = 1'b1;
        @(negedge clk);
        check_pass();
        rst_n = 1'b0;
        drive_idle();
        #1;
        if (pass.valid !== 1'b0) mismatch("pass valid in reset");
        repeat (2) @(negedge clk);
        if (pass.valid !== 1'b0 || events.sched_busy !== 1'b0) mismatch("pass state after reset");
        // The part is dropped. Its remaining passes are not expected.
        expected.delete();
        n_part_errors = 0;
        presenting    = 1'b0;
        popped        = 1'b0;
        shown         = 0;
        to_send.push_front(current);
      end
    end

    if (cycle >= MAX_CYCLES) mismatch("run did not finish");
    if (expected.size() != 0) mismatch($sformatf("%0d passes never made", expected.size()));
    if (!reset_done || n_sixteen == 0 || n_back_to_back == 0 || n_store_merge == 0) begin
      mismatch("coverage goal not reached");
    end

    $display("tb_mws_lsu_bank_sched: seed %0d, %0d parts, %0d passes, %0d conflict passes", seed,
             sent.size(), n_passes, n_conflict_passes);
    $display("sixteen-row parts %0d, back-to-back parts %0d, store lane pairs on one word %0d",
             n_sixteen, n_back_to_back, n_store_merge);
    if (n_errors != 0 && n_failed == 0) n_failed = 1;
    $display("%0d passed, %0d failed", n_passed, n_failed);
    if (n_errors != 0) $fatal(1, "%0d errors", n_errors);
    $finish;
  end

endmodule
