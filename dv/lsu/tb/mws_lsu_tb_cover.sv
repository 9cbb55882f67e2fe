// =============================================================================
// mws_lsu_tb_cover.sv
// Meeting, table and error cover points at the ports
// =============================================================================

module mws_lsu_tb_cover
  import mws_lsu_pkg::*;
  import mws_lsu_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CTRL and SMEM_BASE as they read in the current cycle
    input logic [ 3:0] ctrl,
    input logic [18:0] base,

    input logic                  lsu_req_valid,
    input logic                  lsu_req_ready,
    input logic                  lsu_req_store,
    input logic [LOAD_TAG_W-1:0] lsu_req_tag,
    input logic [ NUM_LANES-1:0] lsu_req_mask,
    input logic [     IMM_W-1:0] lsu_req_imm,
    input logic [     VEC_W-1:0] lsu_req_addr,
    input logic                  lsu_rsp_valid,
    input logic                  lsu_rsp_ready,
    input logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    input logic                  lsu_rsp_error,

    input logic                  axi_awvalid,
    input logic                  axi_awready,
    input logic [AXI_ADDR_W-1:0] axi_awaddr,
    input logic                  axi_bvalid,
    input logic                  axi_bready,
    input logic [  AXI_ID_W-1:0] axi_bid,
    input logic [           1:0] axi_bresp,
    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [  AXI_ID_W-1:0] axi_arid,
    input logic [AXI_ADDR_W-1:0] axi_araddr,
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic [  AXI_ID_W-1:0] axi_rid,
    input logic [           1:0] axi_rresp,

    input logic                  apb_psel,
    input logic                  apb_penable,
    input logic                  apb_pwrite,
    input logic [APB_ADDR_W-1:0] apb_paddr,
    input logic [APB_DATA_W-1:0] apb_pwdata,
    input logic [           3:0] apb_pstrb,

    input logic irq,
    input logic idle,

    // Stray flags of the AXI subordinate, to cross-check the classification
    input logic r_stray,
    input logic b_stray
);

  timeunit 1ns / 1ps;

  // ---------------------------------------------------------------------------
  // Timing of the specification
  // ---------------------------------------------------------------------------
  // The first pass of a shared part is selected two cycles after its take
  // at the earliest, its memory access follows a cycle later, and the load
  // completes SHARED_DONE cycles after its last pass. An R completes its load
  // in the cycle after it.
  localparam longint SHARED_ACCESS = 3;
  localparam longint SHARED_DONE = 3;
  localparam longint R_DONE = 1;
  localparam longint ENTRY_REUSE = 3;

  // A zero-mask load completes in the cycle after its take. The specification
  // does not give this figure, so the first isolated zero-mask load of a run
  // checks it before any meeting is judged on it.
  localparam longint ZERO_DONE = 1;

  localparam int KIND_ZERO = 1;
  localparam int KIND_SHARED = 2;
  localparam int KIND_R = 4;

  localparam longint NEVER = -1000;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          active;
    longint      take;
    int unsigned waiting[$];
    int          lines_left;
    int          passes;
    bit          shared_exact;
    longint      shared_done;
    longint      done;
  } load_t;

  load_t                load                [LOAD_TAGS];
  longint               answered            [LOAD_TAGS];

  // Read table entries by ID, from AR valid to R taken
  bit                   entry_busy          [READ_ENTRIES];
  bit                   entry_issued        [READ_ENTRIES];
  int unsigned          entry_line          [READ_ENTRIES];
  int                   entry_owner         [READ_ENTRIES];
  longint               entry_order         [READ_ENTRIES];
  longint               entry_answered      [READ_ENTRIES];
  longint               read_sequence;
  int                   entries_busy;
  bit                   ar_raised;

  // Writes from AW valid to B, in AW order, and store lines not yet answered
  int unsigned          write_lines         [$];
  int                   writes_raised;
  int                   writes_transferred;
  bit                   aw_raised;
  int                   store_line_count    [int unsigned];
  int                   load_line_count     [int unsigned];
  longint               line_freed          [int unsigned];

  // Shared store words and the take of the last store to each
  longint               shared_store_take   [int unsigned];
  longint               shared_busy_until;
  bit                   takes_shared;
  bit                   takes_global;
  bit                   ready_was_low;

  // Completions predicted per cycle
  int                   completions_at      [longint];
  int                   completion_kinds_at [longint];

  // R and B of the previous and the current cycle
  int                   r_answer_id;
  bit                   b_failing_taken;
  bit                   b_failing_applied;
  bit                   stray_taken;
  logic                 write_error;
  logic                 proto_error;
  logic                 irq_write_source;
  logic                 irq_proto_source;
  bit                   zero_checked;
  longint               zero_take;

  longint               now;
  int                   errors;

  // ---------------------------------------------------------------------------
  // Hits of the current cycle
  // ---------------------------------------------------------------------------
  typedef enum int {
    HIT_STORE_WORD_SHARED,
    HIT_STORE_WORD_GLOBAL,
    HIT_LOAD_WORD_SHARED,
    HIT_LOAD_WORD_GLOBAL,
    HIT_BANK_ROWS,
    HIT_SHARED_LOAD_AFTER_STORE,
    HIT_LOAD_AFTER_STORE_LINE,
    HIT_STORE_AFTER_LOAD_LINE,
    HIT_TWO_READS_ONE_LINE,
    HIT_READS_REORDERED,
    HIT_TWO_WRITES_ONE_LINE,
    HIT_MIXED_PARTS_ONE_CYCLE,
    HIT_COMPLETIONS_ONE_CYCLE,
    HIT_THREE_COMPLETIONS,
    HIT_COMPLETION_AT_RESPONSE,
    HIT_ENTRY_REUSED_AT_FREE,
    HIT_HELD_LOAD_AFTER_B,
    HIT_TAG_REUSED_NEXT_CYCLE,
    HIT_WINDOW_WRITE_AT_TAKE,
    HIT_W1C_MEETS_FIRST_ERROR,
    HIT_W1C_MEETS_LATER_ERROR,
    HIT_READ_TABLE_FULL,
    HIT_WRITE_QUEUE_FULL,
    HIT_TAGS_FULL,
    HIT_COMPLETION_QUEUE_FULL,
    HIT_SHARED_QUEUE_FULL,
    HIT_GLOBAL_QUEUE_FULL,
    HIT_READ_SLVERR,
    HIT_READ_DECERR,
    HIT_WRITE_SLVERR,
    HIT_WRITE_DECERR,
    HIT_ERROR_RESPONSE,
    HIT_STRAY_R_UNISSUED,
    HIT_STRAY_R_WITH_AR,
    HIT_STRAY_R_REPEAT,
    HIT_STRAY_B_ID,
    HIT_STRAY_B_NONE,
    HIT_STRAY_B_WITH_AW,
    HIT_STRAY_FAILING_CODE,
    HIT_ZERO_MASK_LOAD,
    HIT_ZERO_MASK_STORE,
    HIT_APB_UNMAPPED,
    HIT_APB_READ_ONLY,
    HIT_APB_PARTIAL_STROBE,
    HIT_IRQ_WRITE_ERROR,
    HIT_IRQ_PROTO_ERROR,
    HIT_COUNT
  } hit_t;

  bit hits[HIT_COUNT];

  function automatic void clear_state();
    foreach (load[t]) begin
      load[t].active = 1'b0;
      load[t].waiting.delete();
    end
    foreach (answered[t]) answered[t] = NEVER;
    foreach (entry_busy[i]) begin
      entry_busy[i]     = 1'b0;
      entry_issued[i]   = 1'b0;
      entry_owner[i]    = -1;
      entry_answered[i] = NEVER;
    end
    read_sequence       = 0;
    entries_busy        = 0;
    ar_raised           = 1'b0;
    write_lines.delete();
    writes_raised       = 0;
    writes_transferred  = 0;
    aw_raised           = 1'b0;
    store_line_count.delete();
    load_line_count.delete();
    line_freed.delete();
    shared_store_take.delete();
    shared_busy_until   = NEVER;
    takes_shared        = 1'b0;
    takes_global        = 1'b0;
    ready_was_low       = 1'b0;
    completions_at.delete();
    completion_kinds_at.delete();
    r_answer_id         = -1;
    b_failing_taken     = 1'b0;
    b_failing_applied   = 1'b0;
    stray_taken         = 1'b0;
    write_error         = 1'b0;
    proto_error         = 1'b0;
    irq_write_source    = 1'b0;
    irq_proto_source    = 1'b0;
    zero_take           = NEVER;
  endfunction

  initial begin
    now          = 0;
    errors       = 0;
    zero_checked = 1'b0;
    clear_state();
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cover: %s at cycle %0d", message, now);
  endfunction

  function automatic void hit(hit_t kind);
    hits[kind] = 1'b1;
  endfunction

  function automatic void predict(longint at, int kind);
    if (!completions_at.exists(at)) begin
      completions_at[at]      = 0;
      completion_kinds_at[at] = 0;
    end
    completions_at[at]++;
    completion_kinds_at[at] |= kind;
  endfunction

  // ---------------------------------------------------------------------------
  // Take
  // ---------------------------------------------------------------------------
  function automatic void note_take();
    request_t      request;
    split_window_t window;
    int unsigned   lines          [$];
    int unsigned   shared;
    int unsigned   global_mask;
    int unsigned   address        [NUM_LANES];
    int            tag;
    int            passes;
    longint        first_pass;

    request.store  = lsu_req_store;
    request.tag    = int'(lsu_req_tag);
    request.mask   = int'(lsu_req_mask);
    request.imm    = int'(lsu_req_imm);
    request.addr   = lsu_req_addr;
    window.enable  = ctrl[CTRL_BIT_SMEM_EN];
    window.base    = int'(base);
    shared         = shared_lanes(request, window);
    global_mask    = global_lanes(request, window);
    global_lines(request, window, lines);
    foreach (address[lane]) address[lane] = lane_address(request, lane);

    // Lanes on one word and rows of one bank
    for (int first = 0; first < NUM_LANES; first++) begin
      for (int second = first + 1; second < NUM_LANES; second++) begin
        if (request.mask[first] && request.mask[second] && address[first] == address[second]) begin
          if (shared[first]) hit(request.store ? HIT_STORE_WORD_SHARED : HIT_LOAD_WORD_SHARED);
          else hit(request.store ? HIT_STORE_WORD_GLOBAL : HIT_LOAD_WORD_GLOBAL);
        end
      end
    end
    if (shared_passes(request, window) > 1) hit(HIT_BANK_ROWS);
    if (request.mask == 0) hit(request.store ? HIT_ZERO_MASK_STORE : HIT_ZERO_MASK_LOAD);

    // Shared words of a store not yet performed
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (shared[lane]) begin
        if (!request.store && shared_store_take.exists(address[lane]) &&
            now - shared_store_take[address[lane]] < SHARED_ACCESS)
          hit(HIT_SHARED_LOAD_AFTER_STORE);
        if (request.store) shared_store_take[address[lane]] = now;
      end
    end

    // Global lines met by the other kind of access
    foreach (lines[k]) begin
      if (request.store) begin
        if (load_line_count.exists(lines[k])) hit(HIT_STORE_AFTER_LOAD_LINE);
        store_line_count[lines[k]] = store_line_count.exists(lines[k]) ?
            store_line_count[lines[k]] + 1 : 1;
        write_lines.push_back(lines[k]);
      end else begin
        if (store_line_count.exists(lines[k])) hit(HIT_LOAD_AFTER_STORE_LINE);
        load_line_count[lines[k]] = load_line_count.exists(lines[k]) ?
            load_line_count[lines[k]] + 1 : 1;
      end
    end

    // Paths in use since the block was last idle
    if (shared != 0) takes_shared = 1'b1;
    if (global_mask != 0) takes_global = 1'b1;

    // Passes of the shared path, in take order
    passes = shared_passes(request, window);
    if (passes > 0) begin
      first_pass        = (shared_busy_until < now + 2) ? now + 2 : shared_busy_until + 1;
      shared_busy_until = first_pass + longint'(passes) - 1;
    end

    tag = request.tag;
    if (!request.store) begin
      if (answered[tag] == now - 1) hit(HIT_TAG_REUSED_NEXT_CYCLE);
      load[tag].active       = 1'b1;
      load[tag].take         = now;
      load[tag].waiting      = lines;
      load[tag].lines_left   = lines.size();
      load[tag].passes       = passes;
      load[tag].shared_exact = !ready_was_low;
      load[tag].shared_done  = shared_busy_until + SHARED_DONE;
      load[tag].done         = NEVER;
      if (request.mask == 0) begin
        load[tag].done = now + ZERO_DONE;
        predict(load[tag].done, KIND_ZERO);
        if (!zero_checked && loads_active() == 1 && !lsu_rsp_valid) zero_take = now;
      end else if (lines.size() == 0 && load[tag].shared_exact) begin
        load[tag].done = load[tag].shared_done;
        predict(load[tag].done, KIND_SHARED);
      end
    end
  endfunction

  function automatic int loads_active();
    int count;
    count = 0;
    foreach (load[t]) count += int'(load[t].active);
    return count;
  endfunction

  // Oldest load waiting for this line, which then no longer waits for it
  function automatic int claim_line(int unsigned line);
    int owner;
    owner = -1;
    foreach (load[t]) begin
      if (load[t].active && (owner < 0 || load[t].take < load[owner].take)) begin
        foreach (load[t].waiting[k]) if (load[t].waiting[k] == line) owner = t;
      end
    end
    if (owner >= 0) begin
      foreach (load[owner].waiting[k]) begin
        if (load[owner].waiting[k] == line) begin
          load[owner].waiting.delete(k);
          break;
        end
      end
    end
    return owner;
  endfunction

  function automatic void drop_count(ref int counts[int unsigned], input int unsigned line);
    if (!counts.exists(line)) return;
    if (counts[line] <= 1) counts.delete(line);
    else counts[line]--;
  endfunction

  // ---------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------
  function automatic void note_ar_raise();
    int unsigned line;
    int          id;
    line = int'(axi_araddr[AXI_ADDR_W-1:6]);
    id   = int'(axi_arid);
    foreach (entry_busy[i]) if (entry_busy[i] && entry_line[i] == line) hit(HIT_TWO_READS_ONE_LINE);
    if (entry_answered[id] == now - ENTRY_REUSE) hit(HIT_ENTRY_REUSED_AT_FREE);
    entry_busy[id]  = 1'b1;
    entry_line[id]  = line;
    entry_owner[id] = claim_line(line);
    entry_order[id] = read_sequence++;
    entries_busy++;
    if (line_freed.exists(line) && line_freed[line] == now - ENTRY_REUSE &&
        entry_owner[id] >= 0 && load[entry_owner[id]].take < now - ENTRY_REUSE)
      hit(HIT_HELD_LOAD_AFTER_B);
  endfunction

  function automatic void note_aw_raise();
    int unsigned line;
    line = int'(axi_awaddr[AXI_ADDR_W-1:6]);
    foreach (write_lines[k]) begin
      if (k >= writes_raised) break;
      if (write_lines[k] == line) hit(HIT_TWO_WRITES_ONE_LINE);
    end
    writes_raised++;
  endfunction

  // R and B of this cycle, judged against AR and AW of earlier cycles
  function automatic void note_r(bit ar_now);
    int id;
    int owner;
    bit stray;
    id    = int'(axi_rid);
    stray = !entry_issued[id];
    if (r_answer_id == id) begin
      hit(HIT_STRAY_R_REPEAT);
    end else if (stray && ar_now && int'(axi_arid) == id) begin
      hit(HIT_STRAY_R_WITH_AR);
    end else if (stray) begin
      hit(HIT_STRAY_R_UNISSUED);
    end
    if (stray !== r_stray)
      fail($sformatf("R of ID %0d judged %s, the subordinate sent it as %s", id,
                     stray ? "stray" : "an answer", r_stray ? "stray" : "an answer"));
    r_answer_id = stray ? -1 : id;
    if (stray) begin
      if (axi_rresp[1]) hit(HIT_STRAY_FAILING_CODE);
      stray_taken = 1'b1;
      return;
    end

    if (axi_rresp == AXI_RESP_SLVERR) hit(HIT_READ_SLVERR);
    if (axi_rresp == AXI_RESP_DECERR) hit(HIT_READ_DECERR);
    foreach (entry_busy[i]) begin
      if (i != id && entry_busy[i] && entry_line[i] == entry_line[id] &&
          entry_order[i] < entry_order[id])
        hit(HIT_READS_REORDERED);
    end
    drop_count(load_line_count, entry_line[id]);
    entry_busy[id]     = 1'b0;
    entry_issued[id]   = 1'b0;
    entry_answered[id] = now;
    entries_busy--;

    owner = entry_owner[id];
    if (owner < 0 || !load[owner].active) return;
    load[owner].lines_left--;
    if (load[owner].lines_left != 0) return;
    if (load[owner].passes == 0) begin
      load[owner].done = now + R_DONE;
      predict(load[owner].done, KIND_R);
    end else if (load[owner].shared_exact) begin
      if (load[owner].shared_done == now + R_DONE) hit(HIT_MIXED_PARTS_ONE_CYCLE);
      if (load[owner].shared_done > now + R_DONE) begin
        load[owner].done = load[owner].shared_done;
        predict(load[owner].done, KIND_SHARED);
      end else begin
        load[owner].done = now + R_DONE;
        predict(load[owner].done, KIND_R);
      end
    end
  endfunction

  function automatic void note_b(bit aw_now);
    bit stray;
    stray = 1'b1;
    if (axi_bid != 0) hit(HIT_STRAY_B_ID);
    else if (writes_transferred == 0 && aw_now) hit(HIT_STRAY_B_WITH_AW);
    else if (writes_transferred == 0) hit(HIT_STRAY_B_NONE);
    else stray = 1'b0;
    if (stray !== b_stray)
      fail($sformatf("B of ID %0d judged %s, the subordinate sent it as %s", axi_bid,
                     stray ? "stray" : "an answer", b_stray ? "stray" : "an answer"));
    if (stray) begin
      if (axi_bresp[1]) hit(HIT_STRAY_FAILING_CODE);
      stray_taken = 1'b1;
      return;
    end

    if (axi_bresp == AXI_RESP_SLVERR) hit(HIT_WRITE_SLVERR);
    if (axi_bresp == AXI_RESP_DECERR) hit(HIT_WRITE_DECERR);
    b_failing_taken = axi_bresp[1];
    writes_raised--;
    writes_transferred--;
    if (write_lines.size() == 0) begin
      fail("B for a write the cover monitor does not hold");
      return;
    end
    drop_count(store_line_count, write_lines[0]);
    if (!store_line_count.exists(write_lines[0])) line_freed[write_lines[0]] = now;
    void'(write_lines.pop_front());
  endfunction

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------
  function automatic void note_apb(input bit take, output bit status_write);
    apb_addr_t word;
    bit        writable;
    word     = apb_paddr & 12'hFFC;
    writable = is_writable(word);
    if (!is_mapped(word)) hit(HIT_APB_UNMAPPED);
    else if (apb_pwrite && !writable) hit(HIT_APB_READ_ONLY);
    else if (apb_pwrite && apb_pstrb != 4'hF) hit(HIT_APB_PARTIAL_STROBE);
    status_write = 1'b0;
    if (!apb_pwrite || !writable || apb_pstrb != 4'hF) return;

    // The failing B taken in the previous cycle is applied in this one
    status_write = word == ADDR_STATUS;
    if (take && (word == ADDR_CTRL || word == ADDR_SMEM_BASE)) hit(HIT_WINDOW_WRITE_AT_TAKE);
    if (status_write && apb_pwdata[STATUS_BIT_WRITE_ERR] && b_failing_applied)
      hit(write_error ? HIT_W1C_MEETS_LATER_ERROR : HIT_W1C_MEETS_FIRST_ERROR);
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    bit take;
    bit answer;
    bit ar_now;
    bit aw_now;
    bit status_write;
    int complete_waiting;

    now++;
    foreach (hits[k]) hits[k] = 1'b0;
    if (!rst_n) begin
      clear_state();
    end else begin
      take   = lsu_req_valid && lsu_req_ready;
      answer = lsu_rsp_valid && lsu_rsp_ready;
      ar_now = axi_arvalid && axi_arready;
      aw_now = axi_awvalid && axi_awready;

      // Completions predicted for this cycle
      if (completions_at.exists(now)) begin
        if (completions_at[now] > 1) hit(HIT_COMPLETIONS_ONE_CYCLE);
        if (completion_kinds_at[now] == (KIND_ZERO | KIND_SHARED | KIND_R))
          hit(HIT_THREE_COMPLETIONS);
        if (answer) hit(HIT_COMPLETION_AT_RESPONSE);
        completions_at.delete(now);
        completion_kinds_at.delete(now);
      end

      // Tables and queues
      complete_waiting = 0;
      foreach (load[t])
      complete_waiting += int'(load[t].active && load[t].done != NEVER && load[t].done < now);
      if (complete_waiting == COMPLETION_DEPTH) hit(HIT_COMPLETION_QUEUE_FULL);
      if (loads_active() == LOAD_TAGS) hit(HIT_TAGS_FULL);
      if (entries_busy == READ_ENTRIES) hit(HIT_READ_TABLE_FULL);
      if (writes_raised == WRITE_ENTRIES) hit(HIT_WRITE_QUEUE_FULL);

      // With one path in use since idle, a low ready means that its queue is
      // full. Without any low ready, every request left the input register
      // in the cycle after its take, which the shared timing relies on.
      if (idle) begin
        takes_shared    = 1'b0;
        takes_global    = 1'b0;
        ready_was_low   = 1'b0;
      end
      if (!lsu_req_ready) begin
        ready_was_low = 1'b1;
        if (takes_shared && !takes_global) hit(HIT_SHARED_QUEUE_FULL);
        if (takes_global && !takes_shared) hit(HIT_GLOBAL_QUEUE_FULL);
      end

      // Response
      if (lsu_rsp_valid && zero_take != NEVER) begin
        if (now != zero_take + ZERO_DONE + 1)
          fail($sformatf("zero-mask load alone presented %0d cycles after its take, expected %0d",
                         now - zero_take, ZERO_DONE + 1));
        zero_checked = 1'b1;
        zero_take    = NEVER;
      end
      if (answer) begin
        if (lsu_rsp_error) hit(HIT_ERROR_RESPONSE);
        load[lsu_rsp_tag].active = 1'b0;
        answered[lsu_rsp_tag]    = now;
      end

      // R and B against addresses of earlier cycles, then this cycle's
      b_failing_applied = b_failing_taken;
      b_failing_taken   = 1'b0;
      stray_taken       = 1'b0;
      if (axi_rvalid && axi_rready) note_r(ar_now);
      else r_answer_id = -1;
      if (axi_bvalid && axi_bready) note_b(aw_now);
      if (axi_arvalid && !ar_raised) note_ar_raise();
      if (axi_awvalid && !aw_raised) note_aw_raise();
      if (ar_now) entry_issued[axi_arid] = 1'b1;
      if (aw_now) writes_transferred++;
      ar_raised = axi_arvalid && !axi_arready;
      aw_raised = axi_awvalid && !axi_awready;

      // Registers and requests
      status_write = 1'b0;
      if (apb_psel && apb_penable) note_apb(take, status_write);
      if (take) note_take();

      // Sticky bits after this cycle, and irq one cycle behind them
      if (irq && irq_write_source) hit(HIT_IRQ_WRITE_ERROR);
      if (irq && irq_proto_source) hit(HIT_IRQ_PROTO_ERROR);
      irq_write_source = write_error && ctrl[CTRL_BIT_IRQ_WRITE];
      irq_proto_source = proto_error && ctrl[CTRL_BIT_IRQ_PROTO];
      if (b_failing_applied) write_error = 1'b1;
      else if (status_write && apb_pwdata[STATUS_BIT_WRITE_ERR]) write_error = 1'b0;
      if (stray_taken) proto_error = 1'b1;
      else if (status_write && apb_pwdata[STATUS_BIT_PROTO_ERR]) proto_error = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
`define MWS_LSU_COVER(name, kind) \
  name : cover property (@(posedge clk) disable iff (!rst_n) hits[kind]);

  // Meetings
  `MWS_LSU_COVER(c_store_lanes_one_word_shared, HIT_STORE_WORD_SHARED)
  `MWS_LSU_COVER(c_store_lanes_one_word_global, HIT_STORE_WORD_GLOBAL)
  `MWS_LSU_COVER(c_load_lanes_one_word_shared, HIT_LOAD_WORD_SHARED)
  `MWS_LSU_COVER(c_load_lanes_one_word_global, HIT_LOAD_WORD_GLOBAL)
  `MWS_LSU_COVER(c_bank_rows, HIT_BANK_ROWS)
  `MWS_LSU_COVER(c_shared_load_after_store, HIT_SHARED_LOAD_AFTER_STORE)
  `MWS_LSU_COVER(c_load_after_store_line, HIT_LOAD_AFTER_STORE_LINE)
  `MWS_LSU_COVER(c_store_after_load_line, HIT_STORE_AFTER_LOAD_LINE)
  `MWS_LSU_COVER(c_two_reads_one_line, HIT_TWO_READS_ONE_LINE)
  `MWS_LSU_COVER(c_reads_reordered, HIT_READS_REORDERED)
  `MWS_LSU_COVER(c_two_writes_one_line, HIT_TWO_WRITES_ONE_LINE)
  `MWS_LSU_COVER(c_mixed_parts_one_cycle, HIT_MIXED_PARTS_ONE_CYCLE)
  `MWS_LSU_COVER(c_completions_one_cycle, HIT_COMPLETIONS_ONE_CYCLE)
  `MWS_LSU_COVER(c_three_completions, HIT_THREE_COMPLETIONS)
  `MWS_LSU_COVER(c_completion_at_response, HIT_COMPLETION_AT_RESPONSE)
  `MWS_LSU_COVER(c_entry_reused_at_free, HIT_ENTRY_REUSED_AT_FREE)
  `MWS_LSU_COVER(c_held_load_after_b, HIT_HELD_LOAD_AFTER_B)
  `MWS_LSU_COVER(c_tag_reused_next_cycle, HIT_TAG_REUSED_NEXT_CYCLE)
  `MWS_LSU_COVER(c_window_write_at_take, HIT_WINDOW_WRITE_AT_TAKE)
  `MWS_LSU_COVER(c_w1c_meets_first_error, HIT_W1C_MEETS_FIRST_ERROR)
  `MWS_LSU_COVER(c_w1c_meets_later_error, HIT_W1C_MEETS_LATER_ERROR)

  // Tables and queues full
  `MWS_LSU_COVER(c_read_table_full, HIT_READ_TABLE_FULL)
  `MWS_LSU_COVER(c_write_queue_full, HIT_WRITE_QUEUE_FULL)
  `MWS_LSU_COVER(c_tags_full, HIT_TAGS_FULL)
  `MWS_LSU_COVER(c_completion_queue_full, HIT_COMPLETION_QUEUE_FULL)
  `MWS_LSU_COVER(c_shared_queue_full, HIT_SHARED_QUEUE_FULL)
  `MWS_LSU_COVER(c_global_queue_full, HIT_GLOBAL_QUEUE_FULL)

  // Errors
  `MWS_LSU_COVER(c_read_slverr, HIT_READ_SLVERR)
  `MWS_LSU_COVER(c_read_decerr, HIT_READ_DECERR)
  `MWS_LSU_COVER(c_write_slverr, HIT_WRITE_SLVERR)
  `MWS_LSU_COVER(c_write_decerr, HIT_WRITE_DECERR)
  `MWS_LSU_COVER(c_error_response, HIT_ERROR_RESPONSE)
  `MWS_LSU_COVER(c_stray_r_unissued, HIT_STRAY_R_UNISSUED)
  `MWS_LSU_COVER(c_stray_r_with_ar, HIT_STRAY_R_WITH_AR)
  `MWS_LSU_COVER(c_stray_r_repeat, HIT_STRAY_R_REPEAT)
  `MWS_LSU_COVER(c_stray_b_id, HIT_STRAY_B_ID)
  `MWS_LSU_COVER(c_stray_b_none, HIT_STRAY_B_NONE)
  `MWS_LSU_COVER(c_stray_b_with_aw, HIT_STRAY_B_WITH_AW)
  `MWS_LSU_COVER(c_stray_failing_code, HIT_STRAY_FAILING_CODE)
  `MWS_LSU_COVER(c_zero_mask_load, HIT_ZERO_MASK_LOAD)
  `MWS_LSU_COVER(c_zero_mask_store, HIT_ZERO_MASK_STORE)
  `MWS_LSU_COVER(c_apb_unmapped, HIT_APB_UNMAPPED)
  `MWS_LSU_COVER(c_apb_read_only, HIT_APB_READ_ONLY)
  `MWS_LSU_COVER(c_apb_partial_strobe, HIT_APB_PARTIAL_STROBE)
  `MWS_LSU_COVER(c_irq_write_error, HIT_IRQ_WRITE_ERROR)
  `MWS_LSU_COVER(c_irq_proto_error, HIT_IRQ_PROTO_ERROR)

`undef MWS_LSU_COVER

endmodule
