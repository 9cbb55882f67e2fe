// =============================================================================
// lsu_tb.sv
// Malvasia-LSU top-level testbench
// =============================================================================

module lsu_tb;

  timeunit 1ns / 1ps;

  import mws_lsu_pkg::*;
  import mws_lsu_tb_pkg::*;
  import mws_lsu_dpi_pkg::*;

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  localparam realtime CLOCK_PERIOD = 3.0ns;
  localparam int RESET_CYCLES = 4;

  // Shared window and global regions of the directed tests
  localparam int unsigned WINDOW_A = 32'h0004_0000;
  localparam int unsigned WINDOW_B = 32'h0008_6000;
  localparam int unsigned GLOBAL_A = 32'h0010_0000;
  localparam int unsigned GLOBAL_B = 32'h7FF0_0000;

  // Pipeline figures of the specification
  localparam int SHARED_LOAD_LATENCY = 6;
  localparam int ADDRESS_LATENCY = 4;
  localparam int R_TO_RESPONSE = 2;
  localparam int SHARED_WRITE_STAGE = 4;

  // Idle must be high this long after the last take once every load is
  // answered and every store line has its B.
  localparam int IDLE_SETTLE = 80;

  // ---------------------------------------------------------------------------
  // Clock, reset and cycle count
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;
  logic reset_last;
  int   cycle;

  initial begin
    clk        = 1'b0;
    rst_n      = 1'b0;
    reset_last = 1'b0;
    cycle      = 0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // ---------------------------------------------------------------------------
  // Block ports
  // ---------------------------------------------------------------------------
  logic                    lsu_req_valid;
  logic                    lsu_req_ready;
  logic                    lsu_req_store;
  logic [  LOAD_TAG_W-1:0] lsu_req_tag;
  logic [      WARP_W-1:0] lsu_req_warp;
  logic [        PC_W-1:0] lsu_req_pc;
  logic [   NUM_LANES-1:0] lsu_req_mask;
  logic [       IMM_W-1:0] lsu_req_imm;
  logic [       VEC_W-1:0] lsu_req_addr;
  logic [       VEC_W-1:0] lsu_req_data;
  logic                    lsu_rsp_valid;
  logic                    lsu_rsp_ready;
  logic [  LOAD_TAG_W-1:0] lsu_rsp_tag;
  logic [       VEC_W-1:0] lsu_rsp_data;
  logic                    lsu_rsp_error;

  logic                    axi_awvalid;
  logic                    axi_awready;
  logic [    AXI_ID_W-1:0] axi_awid;
  logic [  AXI_ADDR_W-1:0] axi_awaddr;
  logic [             7:0] axi_awlen;
  logic [             2:0] axi_awsize;
  logic [             1:0] axi_awburst;
  logic                    axi_awlock;
  logic [             3:0] axi_awcache;
  logic [             2:0] axi_awprot;
  logic [             3:0] axi_awqos;
  logic                    axi_wvalid;
  logic                    axi_wready;
  logic [  AXI_DATA_W-1:0] axi_wdata;
  logic [  AXI_STRB_W-1:0] axi_wstrb;
  logic                    axi_wlast;
  logic                    axi_bvalid;
  logic                    axi_bready;
  logic [    AXI_ID_W-1:0] axi_bid;
  logic [             1:0] axi_bresp;
  logic                    axi_arvalid;
  logic                    axi_arready;
  logic [    AXI_ID_W-1:0] axi_arid;
  logic [  AXI_ADDR_W-1:0] axi_araddr;
  logic [             7:0] axi_arlen;
  logic [             2:0] axi_arsize;
  logic [             1:0] axi_arburst;
  logic                    axi_arlock;
  logic [             3:0] axi_arcache;
  logic [             2:0] axi_arprot;
  logic [             3:0] axi_arqos;
  logic                    axi_rvalid;
  logic                    axi_rready;
  logic [    AXI_ID_W-1:0] axi_rid;
  logic [  AXI_DATA_W-1:0] axi_rdata;
  logic [             1:0] axi_rresp;
  logic                    axi_rlast;

  logic                    apb_psel;
  logic                    apb_penable;
  logic                    apb_pwrite;
  logic [  APB_ADDR_W-1:0] apb_paddr;
  logic [  APB_DATA_W-1:0] apb_pwdata;
  logic [APB_DATA_W/8-1:0] apb_pstrb;
  logic [             2:0] apb_pprot;
  logic [  APB_DATA_W-1:0] apb_prdata;
  logic                    apb_pready;
  logic                    apb_pslverr;

  logic                    irq;
  logic                    idle;

  // ---------------------------------------------------------------------------
  // Block under test
  // ---------------------------------------------------------------------------
  mws_lsu_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lsu_req_valid(lsu_req_valid),
      .lsu_req_ready(lsu_req_ready),
      .lsu_req_store(lsu_req_store),
      .lsu_req_tag  (lsu_req_tag),
      .lsu_req_warp (lsu_req_warp),
      .lsu_req_pc   (lsu_req_pc),
      .lsu_req_mask (lsu_req_mask),
      .lsu_req_imm  (lsu_req_imm),
      .lsu_req_addr (lsu_req_addr),
      .lsu_req_data (lsu_req_data),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_ready(lsu_rsp_ready),
      .lsu_rsp_tag  (lsu_rsp_tag),
      .lsu_rsp_data (lsu_rsp_data),
      .lsu_rsp_error(lsu_rsp_error),
      .axi_awvalid  (axi_awvalid),
      .axi_awready  (axi_awready),
      .axi_awid     (axi_awid),
      .axi_awaddr   (axi_awaddr),
      .axi_awlen    (axi_awlen),
      .axi_awsize   (axi_awsize),
      .axi_awburst  (axi_awburst),
      .axi_awlock   (axi_awlock),
      .axi_awcache  (axi_awcache),
      .axi_awprot   (axi_awprot),
      .axi_awqos    (axi_awqos),
      .axi_wvalid   (axi_wvalid),
      .axi_wready   (axi_wready),
      .axi_wdata    (axi_wdata),
      .axi_wstrb    (axi_wstrb),
      .axi_wlast    (axi_wlast),
      .axi_bvalid   (axi_bvalid),
      .axi_bready   (axi_bready),
      .axi_bid      (axi_bid),
      .axi_bresp    (axi_bresp),
      .axi_arvalid  (axi_arvalid),
      .axi_arready  (axi_arready),
      .axi_arid     (axi_arid),
      .axi_araddr   (axi_araddr),
      .axi_arlen    (axi_arlen),
      .axi_arsize   (axi_arsize),
      .axi_arburst  (axi_arburst),
      .axi_arlock   (axi_arlock),
      .axi_arcache  (axi_arcache),
      .axi_arprot   (axi_arprot),
      .axi_arqos    (axi_arqos),
      .axi_rvalid   (axi_rvalid),
      .axi_rready   (axi_rready),
      .axi_rid      (axi_rid),
      .axi_rdata    (axi_rdata),
      .axi_rresp    (axi_rresp),
      .axi_rlast    (axi_rlast),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .apb_pprot    (apb_pprot),
      .apb_prdata   (apb_prdata),
      .apb_pready   (apb_pready),
      .apb_pslverr  (apb_pslverr),
      .irq          (irq),
      .idle         (idle)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  mws_lsu_tb_apb_bus apb (
      .clk  (clk),
      .cycle(cycle)
  );

  assign apb_psel    = apb.psel;
  assign apb_penable = apb.penable;
  assign apb_pwrite  = apb.pwrite;
  assign apb_paddr   = apb.paddr;
  assign apb_pwdata  = apb.pwdata;
  assign apb_pstrb   = apb.pstrb;
  assign apb_pprot   = apb.pprot;
  assign apb.prdata  = apb_prdata;
  assign apb.pready  = apb_pready;
  assign apb.pslverr = apb_pslverr;

  mws_lsu_tb_core u_core (
      .clk          (clk),
      .rst_n        (rst_n),
      .reset_last   (reset_last),
      .cycle        (cycle),
      .lsu_req_valid(lsu_req_valid),
      .lsu_req_ready(lsu_req_ready),
      .lsu_req_store(lsu_req_store),
      .lsu_req_tag  (lsu_req_tag),
      .lsu_req_warp (lsu_req_warp),
      .lsu_req_pc   (lsu_req_pc),
      .lsu_req_mask (lsu_req_mask),
      .lsu_req_imm  (lsu_req_imm),
      .lsu_req_addr (lsu_req_addr),
      .lsu_req_data (lsu_req_data),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_ready(lsu_rsp_ready),
      .lsu_rsp_tag  (lsu_rsp_tag)
  );

  logic axi_r_stray;
  logic axi_b_stray;

  mws_lsu_tb_axi u_axi (
      .clk        (clk),
      .rst_n      (rst_n),
      .reset_last (reset_last),
      .cycle      (cycle),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
      .axi_awburst(axi_awburst),
      .axi_awlock (axi_awlock),
      .axi_awcache(axi_awcache),
      .axi_awprot (axi_awprot),
      .axi_awqos  (axi_awqos),
      .axi_wvalid (axi_wvalid),
      .axi_wready (axi_wready),
      .axi_wdata  (axi_wdata),
      .axi_wstrb  (axi_wstrb),
      .axi_wlast  (axi_wlast),
      .axi_bvalid (axi_bvalid),
      .axi_bready (axi_bready),
      .axi_bid    (axi_bid),
      .axi_bresp  (axi_bresp),
      .axi_arvalid(axi_arvalid),
      .axi_arready(axi_arready),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arlock (axi_arlock),
      .axi_arcache(axi_arcache),
      .axi_arprot (axi_arprot),
      .axi_arqos  (axi_arqos),
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast),
      .r_stray    (axi_r_stray),
      .b_stray    (axi_b_stray)
  );

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------
  string       test_name;
  int          seed;
  int          tb_errors;
  bit          ending;
  int          max_cycles;
  int          stall_limit;
  longint      last_activity;

  int unsigned ctrl_value;

  // What the end of the test expects
  bit          errors_expected;
  bit          hazards_expected;
  bit          hazards_excluded;
  bit          table_stalls_expected;

  initial begin
    tb_errors             = 0;
    ending                = 1'b0;
    max_cycles            = 400_000;
    stall_limit           = 20_000;
    last_activity         = 0;
    ctrl_value            = 0;
    errors_expected       = 1'b0;
    hazards_expected      = 1'b0;
    hazards_excluded      = 1'b0;
    table_stalls_expected = 1'b0;
  end

  function automatic void tb_fail(string message);
    tb_errors++;
    $display("ERROR tb: %s at cycle %0d", message, cycle);
  endfunction

  // ---------------------------------------------------------------------------
  // Register shadow
  // ---------------------------------------------------------------------------
  // CTRL and SMEM_BASE as they read in the current cycle. A write takes effect
  // at the end of its access cycle, so the shadows change by non-blocking
  // writes at that edge and a take in the same cycle still sees the old window.
  logic            [ 3:0] ctrl_shadow;
  logic            [18:0] base_shadow;

  // Counters that the ports show exactly, as they read in the current cycle
  longint unsigned        counter_shadow     [COUNTER_COUNT];
  bit                     counter_exact      [COUNTER_COUNT];
  longint unsigned        hold_shadow;
  longint unsigned        counter_read       [COUNTER_COUNT];

  // Passes and conflicts of the requests taken since the counters were last
  // cleared, valid while no freeze has intervened
  longint unsigned        passes_expected;
  longint unsigned        conflicts_expected;
  bit                     passes_valid;

  // irq in a cycle after a STATUS read
  bit                     irq_check;
  logic                   irq_expected;
  apb_data_t              status_read;

  initial begin
    foreach (counter_exact[k]) counter_exact[k] = 1'b0;
    counter_exact[COUNTER_LOADS]       = 1'b1;
    counter_exact[COUNTER_STORES]      = 1'b1;
    counter_exact[COUNTER_LINE_READS]  = 1'b1;
    counter_exact[COUNTER_LINE_WRITES] = 1'b1;
    counter_exact[COUNTER_REQ_STALL]   = 1'b1;
  end

  function automatic split_window_t window_now();
    split_window_t window;
    window.enable = ctrl_shadow[CTRL_BIT_SMEM_EN];
    window.base   = base_shadow;
    return window;
  endfunction

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  mws_lsu_tb_cover u_cover (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctrl         (ctrl_shadow),
      .base         (base_shadow),
      .lsu_req_valid(lsu_req_valid),
      .lsu_req_ready(lsu_req_ready),
      .lsu_req_store(lsu_req_store),
      .lsu_req_tag  (lsu_req_tag),
      .lsu_req_mask (lsu_req_mask),
      .lsu_req_imm  (lsu_req_imm),
      .lsu_req_addr (lsu_req_addr),
      .lsu_rsp_valid(lsu_rsp_valid),
      .lsu_rsp_ready(lsu_rsp_ready),
      .lsu_rsp_tag  (lsu_rsp_tag),
      .lsu_rsp_error(lsu_rsp_error),
      .axi_awvalid  (axi_awvalid),
      .axi_awready  (axi_awready),
      .axi_awaddr   (axi_awaddr),
      .axi_bvalid   (axi_bvalid),
      .axi_bready   (axi_bready),
      .axi_bid      (axi_bid),
      .axi_bresp    (axi_bresp),
      .axi_arvalid  (axi_arvalid),
      .axi_arready  (axi_arready),
      .axi_arid     (axi_arid),
      .axi_araddr   (axi_araddr),
      .axi_rvalid   (axi_rvalid),
      .axi_rready   (axi_rready),
      .axi_rid      (axi_rid),
      .axi_rresp    (axi_rresp),
      .apb_psel     (apb_psel),
      .apb_penable  (apb_penable),
      .apb_pwrite   (apb_pwrite),
      .apb_paddr    (apb_paddr),
      .apb_pwdata   (apb_pwdata),
      .apb_pstrb    (apb_pstrb),
      .irq          (irq),
      .idle         (idle),
      .r_stray      (axi_r_stray),
      .b_stray      (axi_b_stray)
  );

  // ---------------------------------------------------------------------------
  // Take, response and B bookkeeping
  // ---------------------------------------------------------------------------
  typedef struct {
    bit          active;
    longint      take_cycle;
    int unsigned lines_waiting[$];
    int          lines_total;
    int          passes;
    longint      first_address;
    int          r_done;
    longint      last_r;
    longint      response_valid;
  } load_track_t;

  typedef struct {
    longint      take_cycle;
    int unsigned lines_waiting[$];
    int          lines_left;
    longint      first_address;
  } store_track_t;

  load_track_t                       loads                 [LOAD_TAGS];
  store_track_t                      stores                [        $];
  int                                read_owner            [       64];
  longint                            answered_at           [LOAD_TAGS];

  longint                            takes;
  longint                            load_takes;
  longint                            store_takes;
  longint                            responses;
  longint                            error_responses;
  longint                            tag_reuses;
  longint                            last_take;
  longint                            low_through;
  longint                            first_after_reset;
  longint                            last_ready_high;
  longint                            last_done;
  longint                            idle_rose_at;
  bit                                idle_at_take;
  bit                                taken_first_cycle;
  logic         [LOAD_TAG_W+VEC_W:0] rsp_held;
  logic                              ar_pending;
  logic                              aw_pending;

  // Perf records of the last answered load, for the directed tests
  longint                            perf_take_to_response;
  longint                            perf_take_to_ar;
  longint                            perf_r_to_response;
  longint                            perf_shared_done;
  longint                            perf_r_applied;
  longint                            perf_store_to_aw;
  int                                perf_last_tag;

  typedef struct {
    int     tag;
    longint cycle;
  } answer_t;

  answer_t                      response_log[$];

  // Directed capture of the last W and of the AR lines in order
  logic        [AXI_STRB_W-1:0] last_wstrb;
  logic        [AXI_DATA_W-1:0] last_wdata;
  int unsigned                  ar_lines    [$];
  int unsigned                  aw_lines    [$];

  initial begin
    takes             = 0;
    load_takes        = 0;
    store_takes       = 0;
    responses         = 0;
    error_responses   = 0;
    tag_reuses        = 0;
    last_take         = -1000;
    low_through       = -1;
    first_after_reset = -1;
    perf_last_tag     = -1;
    foreach (loads[t]) loads[t].active = 1'b0;
    foreach (answered_at[t]) answered_at[t] = -1000;
  end

  function automatic request_t taken_request();
    request_t request;
    request.store    = lsu_req_store;
    request.tag      = int'(lsu_req_tag);
    request.warp     = int'(lsu_req_warp);
    request.pc       = int'(lsu_req_pc);
    request.mask     = int'(lsu_req_mask);
    request.imm      = int'(lsu_req_imm);
    request.addr     = lsu_req_addr;
    request.data     = lsu_req_data;
    request.at_cycle = 0;
    return request;
  endfunction

  function automatic int loads_outstanding();
    int count;
    count = 0;
    foreach (loads[t]) count += int'(loads[t].active);
    return count;
  endfunction

  // Oldest load whose line list holds this line; the line is taken off it
  function automatic int claim_read(int unsigned line);
    int     owner;
    longint oldest;
    owner  = -1;
    oldest = 0;
    foreach (loads[t]) begin
      if (loads[t].active && (owner < 0 || loads[t].take_cycle < oldest)) begin
        for (int k = 0; k < loads[t].lines_waiting.size(); k++) begin
          if (loads[t].lines_waiting[k] == line) begin
            owner  = t;
            oldest = loads[t].take_cycle;
          end
        end
      end
    end
    if (owner >= 0) begin
      for (int k = 0; k < loads[owner].lines_waiting.size(); k++) begin
        if (loads[owner].lines_waiting[k] == line) begin
          loads[owner].lines_waiting.delete(k);
          break;
        end
      end
    end
    return owner;
  endfunction

  function automatic int claim_write(int unsigned line);
    foreach (stores[s]) begin
      for (int k = 0; k < stores[s].lines_waiting.size(); k++) begin
        if (stores[s].lines_waiting[k] == line) begin
          stores[s].lines_waiting.delete(k);
          return s;
        end
      end
    end
    return -1;
  endfunction

  function automatic void note_take(longint now);
    request_t      request;
    split_window_t window;
    int unsigned   lines   [$];
    int            passes;
    int            code;

    request = taken_request();
    window  = window_now();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int unsigned address;
      address = lane_address(request, lane);
      if (request.mask[lane] && u_axi.touch(address))
        lsu_global_set(address, u_axi.word_value(address));
    end
    code = lsu_model_request(
        int'(request.store),
        request.tag,
        int'(request.warp),
        int'(request.pc),
        int'(request.mask),
        int'(request.imm),
        request.addr,
        request.data,
        int'(window.enable),
        int'(window.base)
    );
    if (code != 0)
      tb_fail($sformatf("model refused the take of tag %0d (code %0d)", request.tag, code));

    global_lines(request, window, lines);
    passes = shared_passes(request, window);
    passes_expected += longint'(passes);
    if (passes > 1) conflicts_expected += longint'(passes - 1);

    takes++;
    last_take = now;
    last_done = now;
    if (now + 1 > low_through) low_through = now + 1;
    if (request.store) begin
      store_track_t store;
      store_takes++;
      if (passes > 0 && now + 2 + passes > low_through) low_through = now + 2 + passes;
      if (lines.size() > 0) begin
        store.take_cycle    = now;
        store.lines_waiting = lines;
        store.lines_left    = lines.size();
        store.first_address = -1;
        stores.push_back(store);
      end
    end else begin
      load_takes++;
      if (answered_at[request.tag] == now - 1) tag_reuses++;
      loads[request.tag].active         = 1'b1;
      loads[request.tag].take_cycle     = now;
      loads[request.tag].lines_waiting  = lines;
      loads[request.tag].lines_total    = lines.size();
      loads[request.tag].passes         = passes;
      loads[request.tag].first_address  = -1;
      loads[request.tag].r_done         = 0;
      loads[request.tag].last_r         = -1;
      loads[request.tag].response_valid = -1;
    end
  endfunction

  function automatic void note_response(longint now);
    int tag;
    int code;

    tag  = int'(lsu_rsp_tag);
    code = lsu_model_response(tag, lsu_rsp_data, int'(lsu_rsp_error));
    if (code != 0)
      tb_fail($sformatf("response of tag %0d differs from the model (code %0d)", tag, code));
    responses++;
    if (lsu_rsp_error) error_responses++;
    response_log.push_back('{tag: tag, cycle: now});
    if (response_log.size() > 64) void'(response_log.pop_front());
    answered_at[tag] = now;
    last_done        = now;
    if (!loads[tag].active) return;

    perf_last_tag = tag;
    perf_take_to_response = loads[tag].response_valid - loads[tag].take_cycle;
    perf_take_to_ar       = (loads[tag].first_address >= 0) ?
        loads[tag].first_address - loads[tag].take_cycle : -1;
    perf_r_to_response    = (loads[tag].lines_total > 0 && loads[tag].r_done == loads[tag].lines_total) ?
        loads[tag].response_valid - loads[tag].last_r : -1;
    perf_shared_done      = (loads[tag].passes > 0) ?
        loads[tag].take_cycle + SHARED_WRITE_STAGE + loads[tag].passes : -1;
    perf_r_applied = (loads[tag].lines_total > 0) ? loads[tag].last_r + 1 : -1;
    loads[tag].active = 1'b0;
    note_latency(tag);
  endfunction

  // ---------------------------------------------------------------------------
  // Monitor
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    longint now;
    bit     take;
    bit     answer;

    now = longint'(cycle);
    if (!rst_n) begin
      // Every valid and ready output is low in reset, and the APB outputs too
      if (lsu_req_ready !== 1'b0 || lsu_rsp_valid !== 1'b0)
        tb_fail($sformatf(
                "core port in reset: req_ready %b rsp_valid %b", lsu_req_ready, lsu_rsp_valid));
      if (apb_pready !== 1'b0 || apb_pslverr !== 1'b0 || apb_prdata !== '0)
        tb_fail($sformatf(
                "APB outputs in reset: pready %b pslverr %b prdata 0x%08h",
                apb_pready,
                apb_pslverr,
                apb_prdata
                ));
      if (reset_last) begin
        lsu_model_reset();
        u_axi.resynchronise();
        foreach (loads[t]) loads[t].active = 1'b0;
        stores.delete();
        foreach (answered_at[t]) answered_at[t] = -1000;
        foreach (counter_shadow[k]) counter_shadow[k] = 0;
        foreach (counter_read[k]) counter_read[k] = 0;
        hold_shadow        = 0;
        passes_expected    = 0;
        conflicts_expected = 0;
        passes_valid       = 1'b1;
        irq_check          = 1'b0;
        low_through        = -1;
        last_take          = now;
        last_done          = now;
        first_after_reset  = now + 1;
        ar_lines.delete();
        aw_lines.delete();
      end
      ctrl_shadow <= '0;
      base_shadow <= '0;
      ar_pending = 1'b0;
      aw_pending = 1'b0;
      rsp_held   = '0;
    end else begin
      // -----------------------------------------------------------------------
      // First cycle after reset
      // -----------------------------------------------------------------------
      if (now == first_after_reset) begin
        if (lsu_req_ready !== 1'b1) tb_fail("lsu_req_ready low in the first cycle after reset");
        if (lsu_rsp_valid !== 1'b0) tb_fail("lsu_rsp_valid high in the first cycle after reset");
        if (axi_arvalid !== 1'b0 || axi_awvalid !== 1'b0 || axi_wvalid !== 1'b0)
          tb_fail("AXI valid high in the first cycle after reset");
        if (idle !== 1'b1) tb_fail("idle low in the first cycle after reset");
      end

      if ($isunknown({lsu_req_ready, lsu_rsp_valid, idle, irq}))
        tb_fail($sformatf(
                "unknown output: req_ready %b rsp_valid %b idle %b irq %b",
                lsu_req_ready,
                lsu_rsp_valid,
                idle,
                irq
                ));

      // -----------------------------------------------------------------------
      // Idle
      // -----------------------------------------------------------------------
      if (idle === 1'b1 && idle_rose_at < 0 && now > last_take) idle_rose_at = now;
      if (idle === 1'b1) begin
        if (loads_outstanding() > 0)
          tb_fail($sformatf("idle high with %0d loads outstanding", loads_outstanding()));
        else if (stores.size() > 0) tb_fail("idle high with a store line unanswered");
        else if (now <= low_through) tb_fail("idle high before the last take was performed");
        lsu_model_idle();
      end else if (loads_outstanding() == 0 && stores.size() == 0 &&
                   now > last_done + IDLE_SETTLE) begin
        tb_fail($sformatf("idle low %0d cycles after the last take, response or B", now - last_done
                ));
        last_done = now;
      end

      // -----------------------------------------------------------------------
      // Response port
      // -----------------------------------------------------------------------
      if (lsu_rsp_valid === 1'b1) begin
        if ($isunknown({lsu_rsp_tag, lsu_rsp_error})) tb_fail("response tag or error unknown");
        else if (loads[lsu_rsp_tag].active && loads[lsu_rsp_tag].response_valid < 0)
          loads[lsu_rsp_tag].response_valid = now;
      end
      if (rsp_held[LOAD_TAG_W+VEC_W] &&
          (lsu_rsp_valid !== 1'b1 || rsp_held[LOAD_TAG_W+VEC_W-1:0] !== {lsu_rsp_tag, lsu_rsp_data}))
        tb_fail("response valid or payload changed before its transfer");
      answer   = lsu_rsp_valid === 1'b1 && lsu_rsp_ready;
      rsp_held = {lsu_rsp_valid === 1'b1 && !lsu_rsp_ready, lsu_rsp_tag, lsu_rsp_data};
      if (answer) begin
        note_response(now);
        last_activity = now;
      end

      // -----------------------------------------------------------------------
      // Request port
      // -----------------------------------------------------------------------
      if (lsu_req_ready === 1'b1) last_ready_high = now;
      take = lsu_req_valid && lsu_req_ready === 1'b1;
      if (take) begin
        if (now == first_after_reset) taken_first_cycle = 1'b1;
        idle_at_take = idle === 1'b1;
        idle_rose_at = -1;
        note_take(now);
        last_activity = now;
      end

      // -----------------------------------------------------------------------
      // AXI attribution
      // -----------------------------------------------------------------------
      if (axi_arvalid === 1'b1 && !ar_pending) begin
        int owner;
        owner                = claim_read(int'(axi_araddr[AXI_ADDR_W-1:6]));
        read_owner[axi_arid] = owner;
        if (owner >= 0 && loads[owner].first_address < 0) loads[owner].first_address = now;
        ar_lines.push_back(int'(axi_araddr[AXI_ADDR_W-1:6]));
      end
      if (axi_awvalid === 1'b1 && !aw_pending) begin
        int owner;
        owner = claim_write(int'(axi_awaddr[AXI_ADDR_W-1:6]));
        if (owner >= 0 && stores[owner].first_address < 0) begin
          stores[owner].first_address = now;
          perf_store_to_aw            = now - stores[owner].take_cycle;
        end
        aw_lines.push_back(int'(axi_awaddr[AXI_ADDR_W-1:6]));
      end
      ar_pending = axi_arvalid === 1'b1 && !axi_arready;
      aw_pending = axi_awvalid === 1'b1 && !axi_awready;

      if (axi_rvalid && axi_rready === 1'b1) begin
        last_activity = now;
        if (!axi_r_stray && read_owner[axi_rid] >= 0) begin
          loads[read_owner[axi_rid]].r_done++;
          loads[read_owner[axi_rid]].last_r = now;
        end
      end
      if (axi_bvalid && axi_bready === 1'b1) begin
        last_activity = now;
        if (!axi_b_stray) begin
          last_done = now;
          if (stores.size() == 0) begin
            tb_fail("B for no store line of the testbench");
          end else begin
            stores[0].lines_left--;
            if (stores[0].lines_left == 0) void'(stores.pop_front());
          end
        end
      end
      if ((axi_arvalid && axi_arready) || (axi_awvalid && axi_awready) || (axi_wvalid && axi_wready))
        last_activity = now;
      if (axi_wvalid === 1'b1 && axi_wready) begin
        last_wstrb = axi_wstrb;
        last_wdata = axi_wdata;
      end

      // -----------------------------------------------------------------------
      // APB
      // -----------------------------------------------------------------------
      if (apb_psel === 1'b1 && apb_pready !== 1'b1) tb_fail("apb_pready low with apb_psel high");
      if (irq_check && irq !== irq_expected)
        tb_fail($sformatf(
                "irq %b after STATUS read 0x%08h with CTRL 0x%0h", irq, status_read, ctrl_shadow));
      irq_check = 1'b0;
      if (apb_psel === 1'b1 && apb_penable === 1'b1) begin
        check_apb_access(now);
        last_activity = now;
      end
      count_events(now);
    end
  end

  // ---------------------------------------------------------------------------
  // APB access check
  // ---------------------------------------------------------------------------
  bit apb_clear_now;

  function automatic void check_apb_access(longint now);
    apb_addr_t word;
    bit        error;
    apb_data_t expected;
    apb_data_t used;
    int        index;
    bit        known;

    word  = apb_paddr & 12'hFFC;
    error = !is_mapped(word) || (apb_pwrite && (!is_writable(word) || apb_pstrb !== 4'hF));
    if (apb_pslverr !== error) begin
      tb_fail($sformatf(
              "APB %s 0x%03h strobe %h: pslverr %b, expected %b",
              apb_pwrite ? "write" : "read",
              apb_paddr,
              apb_pstrb,
              apb_pslverr,
              error
              ));
      return;
    end

    if (!apb_pwrite) begin
      known    = 1'b1;
      used     = '1;
      expected = '0;
      index    = int'(word - ADDR_COUNTERS) / 4;
      if (error) begin
        expected = '0;
      end else if (word == ADDR_ID) begin
        expected = ID_EXPECTED;
      end else if (word == ADDR_CTRL) begin
        expected = {28'h0, ctrl_shadow};
      end else if (word == ADDR_SMEM_BASE) begin
        expected = {base_shadow, 13'h0};
      end else if (word == ADDR_STATUS) begin
        used = ~(STATUS_USED & ~32'h1);
        expected = {31'h0, idle};
        status_read = apb_prdata;
        irq_check = 1'b1;
        irq_expected = (apb_prdata[STATUS_BIT_WRITE_ERR] && ctrl_shadow[CTRL_BIT_IRQ_WRITE]) ||
            (apb_prdata[STATUS_BIT_PROTO_ERR] && ctrl_shadow[CTRL_BIT_IRQ_PROTO]);
      end else if (word == ADDR_ERR_LINE) begin
        used = ~ERR_LINE_USED;
      end else if (word == ADDR_ERR_INFO) begin
        used = ~ERR_INFO_USED;
      end else if (word == ADDR_ERR_COUNT) begin
        known = 1'b0;
      end else if (index % 2 == 0) begin
        index /= 2;
        if (counter_exact[index]) expected = apb_data_t'(counter_shadow[index]);
        else used = '0;
        counter_read[index] = apb_prdata;
        hold_shadow         = counter_exact[index] ? counter_shadow[index] >> 32 : 0;
      end else begin
        expected = apb_data_t'(hold_shadow & 16'hFFFF);
      end
      if (known && (apb_prdata & used) !== (expected & used))
        tb_fail($sformatf(
                "APB read 0x%03h returned 0x%08h, expected 0x%08h (bits 0x%08h)",
                apb_paddr,
                apb_prdata,
                expected,
                used
                ));
      return;
    end

    if (error) return;
    if (word == ADDR_CTRL) begin
      ctrl_shadow <= apb_pwdata[3:0];
      if (apb_pwdata[CTRL_BIT_CLEAR]) apb_clear_now = 1'b1;
    end else if (word == ADDR_SMEM_BASE) begin
      base_shadow <= apb_pwdata[31:13];
    end
  endfunction

  // Counter events of this cycle, counted unless the freeze reads 1 or a
  // clear is written in the cycle
  function automatic void count_events(longint now);
    longint unsigned events[COUNTER_COUNT];
    foreach (events[k]) events[k] = 0;
    if (lsu_req_valid && lsu_req_ready) begin
      if (lsu_req_store) events[COUNTER_STORES] = 1;
      else events[COUNTER_LOADS] = 1;
    end
    if (lsu_req_valid && !lsu_req_ready) events[COUNTER_REQ_STALL] = 1;
    if (axi_arvalid && axi_arready) events[COUNTER_LINE_READS] = 1;
    if (axi_awvalid && axi_awready) events[COUNTER_LINE_WRITES] = 1;

    if (apb_clear_now) begin
      foreach (counter_shadow[k]) counter_shadow[k] = 0;
      passes_expected    = 0;
      conflicts_expected = 0;
      passes_valid       = idle === 1'b1 && !(lsu_req_valid && lsu_req_ready);
      apb_clear_now      = 1'b0;
      if (ctrl_shadow[CTRL_BIT_FREEZE]) passes_valid = 1'b0;
      return;
    end
    if (ctrl_shadow[CTRL_BIT_FREEZE]) begin
      passes_valid = 1'b0;
    end else begin
      foreach (counter_shadow[k])
      counter_shadow[k] = (counter_shadow[k] + events[k]) & 48'hFFFF_FFFF_FFFF;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Latency records
  // ---------------------------------------------------------------------------
  longint worst_shared_latency;
  longint worst_global_after_r;
  longint worst_take_to_ar;
  longint worst_latency;
  longint latency_sum;
  longint latency_count;
  int     meetings;
  int     meetings_judged;
  bit     isolated_loads;

  initial begin
    worst_shared_latency = 0;
    worst_global_after_r = 0;
    worst_take_to_ar     = 0;
    worst_latency        = 0;
    latency_sum          = 0;
    latency_count        = 0;
    meetings             = 0;
    meetings_judged      = 0;
    isolated_loads       = 1'b0;
    apb_clear_now        = 1'b0;
    rsp_held             = '0;
    ar_pending           = 1'b0;
    aw_pending           = 1'b0;
    irq_check            = 1'b0;
    passes_valid         = 1'b0;
    passes_expected      = 0;
    conflicts_expected   = 0;
    hold_shadow          = 0;
    foreach (counter_shadow[k]) counter_shadow[k] = 0;
    foreach (read_owner[i]) read_owner[i] = -1;
  end

  function automatic void note_latency(int tag);
    latency_sum += perf_take_to_response;
    latency_count++;
    if (perf_take_to_response > worst_latency) worst_latency = perf_take_to_response;
    if (loads[tag].passes > 0 && loads[tag].lines_total == 0) begin
      if (perf_take_to_response > worst_shared_latency)
        worst_shared_latency = perf_take_to_response;
    end
    if (loads[tag].lines_total > 0) begin
      if (perf_r_to_response > worst_global_after_r) worst_global_after_r = perf_r_to_response;
      if (perf_take_to_ar > worst_take_to_ar) worst_take_to_ar = perf_take_to_ar;
    end
    // A mixed load whose shared write and last R land in one cycle
    if (isolated_loads && loads[tag].passes > 0 && loads[tag].lines_total > 0) begin
      meetings_judged++;
      if (perf_shared_done == perf_r_applied) meetings++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Watchdog
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!ending && rst_n && cycle > max_cycles) begin
      tb_fail($sformatf("cycle limit %0d reached", max_cycles));
      end_test();
    end
    if (!ending && rst_n && longint'(cycle) > last_activity + stall_limit &&
        (loads_outstanding() > 0 || stores.size() > 0 || !u_core.drained())) begin
      tb_fail($sformatf(
              "no transfer for %0d cycles with %0d loads and %0d store lines outstanding",
              stall_limit,
              loads_outstanding(),
              stores.size()
              ));
      end_test();
    end
  end

  // ---------------------------------------------------------------------------
  // Reset and end of test
  // ---------------------------------------------------------------------------
  // Called just after a clock edge. rst_n is low for the given number of cycles.
  task automatic reset_block(int cycles);
    rst_n      <= 1'b0;
    reset_last <= cycles <= 1;
    for (int k = 1; k < cycles; k++) begin
      @(posedge clk);
      reset_last <= k == cycles - 1;
    end
    @(posedge clk);
    rst_n      <= 1'b1;
    reset_last <= 1'b0;
    ctrl_value = 0;
  endtask

  task automatic end_test();
    int total;
    if (ending) return;
    ending = 1'b1;
    total  = tb_errors + apb.errors + u_axi.errors + u_cover.errors;
    $display("ERRORS tb=%0d apb=%0d axi=%0d cover=%0d", tb_errors, apb.errors, u_axi.errors,
             u_cover.errors);
    $display(
        "STATS takes=%0d loads=%0d stores=%0d responses=%0d errors=%0d ar=%0d aw=%0d r=%0d b=%0d stray_r=%0d stray_b=%0d cycles=%0d",
        takes, load_takes, store_takes, responses, error_responses, u_axi.ar_count, u_axi.aw_count,
        u_axi.r_count, u_axi.b_count, u_axi.stray_r_sent, u_axi.stray_b_sent, cycle);
    if (latency_count > 0) begin
      $display("PERF take_rate %0.3f", real'(takes) / (cycle + 1));
      $display("PERF mean_take_to_response %0.1f", real'(latency_sum) / latency_count);
      $display("PERF worst_take_to_response %0d", worst_latency);
      $display("PERF worst_take_to_ar %0d", worst_take_to_ar);
      $display("PERF worst_last_r_to_response %0d", worst_global_after_r);
    end
    if (total == 0) begin
      $display("TEST %s seed %0d: PASS", test_name, seed);
    end else begin
      $display("TEST %s seed %0d: FAIL (%0d errors)", test_name, seed, total);
      $error("test %s seed %0d failed", test_name, seed);
    end
    $finish;
  endtask

  // ---------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------
  bit reading;

  initial reading = 1'b0;

  task automatic write_ctrl(int unsigned value);
    ctrl_value = value & CTRL_STORED;
    apb.write(ADDR_CTRL, value);
  endtask

  task automatic open_window(int unsigned base);
    apb.write(ADDR_SMEM_BASE, base);
    write_ctrl(ctrl_value | (1 << CTRL_BIT_SMEM_EN));
  endtask

  task automatic clear_counters();
    apb.write(ADDR_CTRL, ctrl_value | (1 << CTRL_BIT_CLEAR));
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit block_drained();
    return u_core.drained() && loads_outstanding() == 0 && stores.size() == 0 && u_axi.quiet() &&
        lsu_model_outstanding() == 0;
  endfunction

  task automatic wait_drained(int limit = 60_000);
    int waited;
    waited = 0;
    @(posedge clk);
    while (!(block_drained() && idle === 1'b1)) begin
      @(posedge clk);
      if (++waited > limit) begin
        tb_fail($sformatf(
                "not drained after %0d cycles: %0d loads, %0d store lines, idle %b",
                limit,
                loads_outstanding(),
                stores.size(),
                idle
                ));
        end_test();
      end
    end
    @(posedge clk);
  endtask

  task automatic send(request_t request);
    u_core.push(request);
  endtask

  task automatic send_alone(request_t request);
    u_core.push(request);
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  task automatic knobs_calm();
    u_core.gap_pct         = 0;
    u_core.rsp_ready_pct   = 100;
    u_core.rsp_stretch_max = 0;
    u_axi.ar_ready_pct     = 100;
    u_axi.aw_ready_pct     = 100;
    u_axi.w_ready_pct      = 100;
    u_axi.stretch_max      = 0;
    u_axi.latency_min      = 1;
    u_axi.latency_max      = 8;
    u_axi.fixed_latency    = 0;
  endtask

  task automatic knobs_pressure();
    u_core.gap_pct         = 15;
    u_core.rsp_ready_pct   = 70;
    u_core.rsp_stretch_max = 80;
    u_core.rsp_run_max     = 200;
    u_axi.ar_ready_pct     = 70;
    u_axi.aw_ready_pct     = 65;
    u_axi.w_ready_pct      = 75;
    u_axi.stretch_max      = 40;
    u_axi.run_max          = 150;
    u_axi.latency_min      = 1;
    u_axi.latency_max      = 60;
    u_axi.fixed_latency    = 0;
    u_axi.reorder          = 1'b1;
  endtask

  task automatic knobs_fixed(int latency);
    u_core.gap_pct         = 0;
    u_core.rsp_ready_pct   = 100;
    u_core.rsp_stretch_max = 0;
    u_axi.fixed_latency    = latency;
    u_axi.stretch_max      = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Request shapes
  // ---------------------------------------------------------------------------
  function automatic int unsigned random_word();
    return random_below(32'hFFFF_FFFF);
  endfunction

  function automatic int unsigned shared_address(int unsigned base, int unsigned row,
                                                 int unsigned bank);
    return (base & 32'hFFFF_E000) | ((row & 32'h1FF) << 4) | (bank & 32'hF);
  endfunction

  // A request of the given lane addresses with random data, warp and PC, and a
  // random immediate taken back out of the addresses
  function automatic request_t shaped(bit store, int unsigned mask,
                                      int unsigned addresses[NUM_LANES]);
    int unsigned values  [NUM_LANES];
    request_t    request;
    int unsigned imm;
    foreach (values[lane]) values[lane] = random_word();
    request = make_request(store, mask & 32'hFFFF, addresses, values, random_below(32),
                           random_below(32'h100_0000));
    if (chance(60)) begin
      imm = random_below(32'h800_0000);
      if (chance(30)) imm = random_below(64) | (chance(50) ? 32'h7FF_FFC0 : 0);
      request.imm = imm;
      for (int lane = 0; lane < NUM_LANES; lane++)
      request.addr = set_lane(request.addr, lane, addresses[lane] - signed_imm(imm));
    end
    return request;
  endfunction

  function automatic int unsigned random_mask();
    if (chance(60)) return 32'hFFFF;
    return random_below(32'hFFFF) + 1;
  endfunction

  // Every shared word written once, 16 consecutive words a store
  task automatic fill_shared(int unsigned base, int rows = 512);
    int unsigned addresses[NUM_LANES];
    for (int row = 0; row < rows; row++) begin
      foreach (addresses[lane]) addresses[lane] = shared_address(base, row, lane);
      send(shaped(1'b1, 32'hFFFF, addresses));
    end
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Background register reads
  // ---------------------------------------------------------------------------
  task automatic register_reader();
    apb_data_t value;
    while (reading) begin
      case (random_below(
          4
      ))
        0:       apb.read(ADDR_STATUS, value);
        1:       apb.read(counter_address(random_below(COUNTER_COUNT)), value);
        2:       apb.read(counter_address(random_below(COUNTER_COUNT)) + 4, value);
        default: apb.read(ADDR_ERR_COUNT, value);
      endcase
      wait_cycles(random_below(24));
    end
  endtask

  task automatic start_reader();
    reading = 1'b1;
    fork
      register_reader();
    join_none
  endtask

  task automatic stop_reader();
    reading = 1'b0;
    while (apb.busy) @(posedge clk);
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------------
  // End-of-test checks
  // ---------------------------------------------------------------------------
  task automatic final_checks();
    longint unsigned value;
    apb_data_t       status;

    wait_drained();
    if (lsu_model_outstanding() != 0)
      tb_fail($sformatf("%0d loads never answered", lsu_model_outstanding()));

    for (int k = 0; k < COUNTER_COUNT; k++) apb.read_counter(k, value);
    $display(
        "COUNTERS loads=%0d stores=%0d reads=%0d writes=%0d passes=%0d conflicts=%0d hazard=%0d table=%0d req_stall=%0d",
        counter_read[0], counter_read[1], counter_read[2], counter_read[3], counter_read[4],
        counter_read[5], counter_read[6], counter_read[7], counter_read[8]);
    if (passes_valid) begin
      if (counter_read[COUNTER_PASSES] != passes_expected)
        tb_fail($sformatf(
                "CNT_PASSES %0d, expected %0d", counter_read[COUNTER_PASSES], passes_expected));
      if (counter_read[COUNTER_CONFLICTS] != conflicts_expected)
        tb_fail(
            $sformatf(
            "CNT_CONFLICTS %0d, expected %0d", counter_read[COUNTER_CONFLICTS], conflicts_expected
            ));
    end
    if (hazards_expected && counter_read[COUNTER_HAZARD_STALL] == 0)
      tb_fail("no hazard stall counted");
    if (hazards_excluded && counter_read[COUNTER_HAZARD_STALL] != 0)
      tb_fail($sformatf(
              "%0d hazard stall cycles with no line shared by a load and a store",
              counter_read[COUNTER_HAZARD_STALL]
              ));
    if (table_stalls_expected && counter_read[COUNTER_TABLE_STALL] == 0)
      tb_fail("no table-full stall counted");
    if (counter_read[COUNTER_HAZARD_STALL] + counter_read[COUNTER_TABLE_STALL] > longint'(cycle))
      tb_fail("stall counters exceed the cycles run");

    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_IDLE] !== 1'b1) tb_fail("STATUS.IDLE low at the end");
    if (!errors_expected && status[2:1] !== 2'b00)
      tb_fail($sformatf("STATUS 0x%08h with no error injected", status));
    @(posedge clk);
    if (!errors_expected && irq !== 1'b0) tb_fail("irq high with no error injected");
  endtask

  // ---------------------------------------------------------------------------
  // Test: smoke
  // ---------------------------------------------------------------------------
  task automatic test_smoke();
    int unsigned addresses[NUM_LANES];

    knobs_calm();
    open_window(WINDOW_A);
    clear_counters();
    hazards_excluded = 1'b1;
    for (int row = 0; row < 4; row++) begin
      foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, row, lane);
      send(shaped(1'b1, 32'hFFFF, addresses));
    end
    for (int row = 0; row < 4; row++) begin
      foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, row, 15 - lane);
      send(shaped(1'b0, 32'hFFFF, addresses));
    end
    wait_drained();

    for (int line = 0; line < 2; line++) begin
      foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 16 * line + lane;
      send_alone(shaped(1'b1, 32'hFFFF, addresses));
      send_alone(shaped(1'b0, 32'hFFFF, addresses));
    end
    foreach (addresses[lane])
      addresses[lane] = (lane < 8) ? shared_address(WINDOW_A, 1, lane) : GLOBAL_A + lane;
    send_alone(shaped(1'b0, 32'hFFFF, addresses));
    send_alone(shaped(1'b0, 32'h0, addresses));
  endtask

  // ---------------------------------------------------------------------------
  // Tests: random traffic
  // ---------------------------------------------------------------------------
  // The middle third runs with a few lines of the traffic answering SLVERR or
  // DECERR. Lines are poisoned and cleared only with the block drained, so
  // the model and the AXI memory agree on every access.
  task automatic test_random(int profile, int count);
    int unsigned poisoned [$];
    int unsigned line;
    int          failures;
    apb_data_t   status;

    knobs_pressure();
    write_ctrl(1 << CTRL_BIT_IRQ_WRITE);
    open_window(WINDOW_A);
    fill_shared(WINDOW_A);
    clear_counters();
    lsu_gen_config(profile, 1, int'(WINDOW_A >> WINDOW_SHIFT));
    start_reader();
    for (int phase = 0; phase < 3; phase++) begin
      if (phase == 1) begin
        aw_lines.delete();
        ar_lines.delete();
      end
      u_core.generate_left = count / 3;
      wait_drained(400_000);
      if (phase == 0) begin
        for (int k = 0; k < 3 && ar_lines.size() > 0; k++) begin
          line = ar_lines[random_below(ar_lines.size())];
          u_axi.poison_line(line, (k == 1) ? POISON_DECERR : POISON_SLVERR);
          poisoned.push_back(line);
        end
        if (aw_lines.size() > 0) begin
          line = aw_lines[random_below(aw_lines.size())];
          u_axi.poison_line(line, POISON_SLVERR);
          poisoned.push_back(line);
        end
      end else if (phase == 1) begin
        foreach (poisoned[k]) u_axi.poison_line(poisoned[k], POISON_NONE);
      end
    end
    stop_reader();

    failures = lsu_model_write_errors();
    $display("NOTE %0d failing store lines", failures);
    apb.read_check(ADDR_ERR_COUNT, failures, '1, "ERR_COUNT after random traffic");
    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_WRITE_ERR] !== (failures > 0))
      tb_fail($sformatf("STATUS.WRITE_ERR %b with %0d failing store lines", status[1], failures));
    if (failures > 0) begin
      check_error_log("random traffic");
      @(posedge clk);
      if (irq !== 1'b1) tb_fail("irq low with STATUS.WRITE_ERR set and enabled");
      apb.write(ADDR_STATUS, 1 << STATUS_BIT_WRITE_ERR);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: one_line_all_lanes
  // ---------------------------------------------------------------------------
  // Merged line of a store: strobe and the highest lane's data per word
  function automatic void merged_line(request_t request, output bit [63:0] strobe,
                                      output bit [511:0] data);
    strobe = '0;
    data   = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (request.mask[lane]) begin
        int unsigned word;
        word              = lane_address(request, lane) & 32'hF;
        strobe[4*word+:4] = 4'hF;
        data[32*word+:32] = lane_word(request.data, lane);
      end
    end
  endfunction

  task automatic test_one_line();
    int unsigned         addresses[NUM_LANES];
    request_t            request;
    longint              earlier;
    bit          [ 63:0] strobe;
    bit          [511:0] data;

    knobs_calm();
    u_axi.ar_ready_pct   = 60;
    u_axi.aw_ready_pct   = 60;
    u_axi.w_ready_pct    = 60;
    u_axi.latency_max    = 30;
    u_core.rsp_ready_pct = 60;
    open_window(WINDOW_A);
    clear_counters();
    hazards_excluded = 1'b0;
    for (int round = 0; round < 48; round++) begin
      int unsigned line;
      line = (GLOBAL_A >> 4) + random_below(64);
      foreach (addresses[lane])
      addresses[lane] = 16 * line + ((round % 3 == 0) ? lane : random_below(16));
      request = shaped(1'b1, random_mask(), addresses);
      earlier = u_axi.aw_count;
      send_alone(request);
      merged_line(request, strobe, data);
      if (u_axi.aw_count - earlier != 1)
        tb_fail($sformatf("one-line store sent %0d lines", u_axi.aw_count - earlier));
      if (last_wstrb !== strobe)
        tb_fail($sformatf("WSTRB 0x%016h, expected 0x%016h", last_wstrb, strobe));
      for (int word = 0; word < 16; word++) begin
        if (strobe[4*word] && last_wdata[32*word+:32] !== data[32*word+:32])
          tb_fail(
              $sformatf(
              "W word %0d 0x%08h, expected 0x%08h", word, last_wdata[32*word+:32], data[32*word+:32]
              ));
      end

      foreach (addresses[lane]) addresses[lane] = 16 * line + random_below(16);
      request = shaped(1'b0, random_mask(), addresses);
      earlier = u_axi.ar_count;
      send_alone(request);
      if (u_axi.ar_count - earlier != 1)
        tb_fail($sformatf("one-line load sent %0d lines", u_axi.ar_count - earlier));
    end

    // Back to back, one line each, loads and stores mixed
    for (int round = 0; round < 64; round++) begin
      int unsigned line;
      line = (GLOBAL_A >> 4) + random_below(16);
      foreach (addresses[lane]) addresses[lane] = 16 * line + random_below(16);
      send(shaped(chance(40), random_mask(), addresses));
    end
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Test: distinct_lines_16
  // ---------------------------------------------------------------------------
  task automatic check_line_order(string kind, int unsigned expected[$], int unsigned seen[$]);
    if (seen.size() != expected.size()) begin
      tb_fail($sformatf("%s sent %0d lines, expected %0d", kind, seen.size(), expected.size()));
      return;
    end
    foreach (expected[k]) begin
      if (seen[k] != expected[k])
        tb_fail($sformatf("%s line %0d is 0x%07h, expected 0x%07h", kind, k, seen[k], expected[k]));
    end
  endtask

  task automatic test_distinct_lines();
    int unsigned addresses[NUM_LANES];
    int unsigned lines    [        $];
    request_t    request;

    knobs_calm();
    u_axi.ar_ready_pct = 70;
    u_axi.aw_ready_pct = 70;
    u_axi.w_ready_pct  = 70;
    u_axi.latency_max  = 40;
    open_window(WINDOW_A);
    clear_counters();
    hazards_excluded = 1'b1;
    for (int round = 0; round < 24; round++) begin
      int unsigned first;
      first = (((round % 2) ? GLOBAL_B : GLOBAL_A) >> 4) + 64 * round;
      foreach (addresses[lane])
      addresses[lane] = 16 * (first + 3 * ((lane * 7) % 16)) + random_below(16);
      request = shaped(1'b1, (round < 12) ? 32'hFFFF : random_mask(), addresses);
      global_lines(request, window_now(), lines);
      aw_lines.delete();
      send_alone(request);
      check_line_order("store", lines, aw_lines);

      request.store = 1'b0;
      request.tag   = -1;
      ar_lines.delete();
      send_alone(request);
      check_line_order("load", lines, ar_lines);
    end

    // Back to back
    for (int round = 0; round < 16; round++) begin
      foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 256 * (round + 64) + 16 * lane + lane;
      send(shaped(round % 4 == 0, 32'hFFFF, addresses));
    end
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Test: broadcast
  // ---------------------------------------------------------------------------
  task automatic test_broadcast();
    int unsigned addresses[NUM_LANES];
    request_t    request;
    longint      earlier;

    knobs_calm();
    open_window(WINDOW_A);
    clear_counters();
    hazards_excluded = 1'b1;
    for (int round = 0; round < 24; round++) begin
      int unsigned word;
      int unsigned other;
      word  = shared_address(WINDOW_A, random_below(512), random_below(16));
      other = shared_address(WINDOW_A, random_below(512), (word + 1 + random_below(15)) & 15);
      foreach (addresses[lane]) addresses[lane] = word;
      send_alone(shaped(1'b1, random_mask(), addresses));
      send_alone(shaped(1'b0, random_mask(), addresses));

      // Two words in two banks, each read by half of the lanes
      foreach (addresses[lane]) addresses[lane] = (lane % 2) ? other : word;
      send(shaped(1'b1, random_mask(), addresses));
      send(shaped(1'b0, 32'hFFFF, addresses));
    end
    wait_drained();

    for (int round = 0; round < 16; round++) begin
      int unsigned word;
      word = GLOBAL_A + 16 * random_below(4096) + random_below(16);
      foreach (addresses[lane]) addresses[lane] = word;
      request = shaped(1'b1, random_mask(), addresses);
      earlier = u_axi.aw_count;
      send_alone(request);
      if (u_axi.aw_count - earlier != 1) tb_fail("broadcast store sent more than one line");
      if (last_wstrb !== 64'hF << (4 * (word & 15)))
        tb_fail($sformatf("broadcast WSTRB 0x%016h", last_wstrb));
      for (int lane = 15; lane >= 0; lane--) begin
        if (request.mask[lane]) begin
          if (last_wdata[32*(word&15)+:32] !== lane_word(request.data, lane))
            tb_fail("broadcast store did not carry the highest lane's data");
          break;
        end
      end
      earlier = u_axi.ar_count;
      send_alone(shaped(1'b0, 32'hFFFF, addresses));
      if (u_axi.ar_count - earlier != 1) tb_fail("broadcast load sent more than one line");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: bank_conflict_16
  // ---------------------------------------------------------------------------
  task automatic test_bank_conflict();
    int unsigned addresses[NUM_LANES];
    int unsigned rows     [       16];

    knobs_calm();
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 64);
    clear_counters();
    hazards_excluded = 1'b1;

    // Sixteen rows of one bank, one lane each
    for (int round = 0; round < 8; round++) begin
      int unsigned bank;
      bank = random_below(16);
      foreach (rows[k]) rows[k] = 32 * k + random_below(32);
      foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, rows[lane], bank);
      send(shaped(1'b1, 32'hFFFF, addresses));
      foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, rows[15-lane], bank);
      send(shaped(1'b0, 32'hFFFF, addresses));
    end
    wait_drained();

    // k rows over a few banks, lanes on one word now and then
    for (int round = 0; round < 64; round++) begin
      int k;
      k = 2 + random_below(15);
      foreach (rows[r]) rows[r] = 32 * r + random_below(32);
      foreach (addresses[lane]) begin
        addresses[lane] =
            shared_address(WINDOW_A, rows[random_below(k)], (round % 2) ? 7 : random_below(3));
      end
      send(shaped(chance(50), random_mask(), addresses));
      if (round % 8 == 7) wait_drained();
    end
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Test: mixed_shared_global
  // ---------------------------------------------------------------------------
  task automatic test_mixed();
    int unsigned addresses[NUM_LANES];

    knobs_pressure();
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 64);
    clear_counters();
    for (int round = 0; round < 160; round++) begin
      int unsigned lines;
      int unsigned shared_pct;
      lines      = 1 + random_below(16);
      shared_pct = random_between(10, 90);
      foreach (addresses[lane]) begin
        if (chance(shared_pct))
          addresses[lane] = shared_address(WINDOW_A, random_below(64), random_below(16));
        else addresses[lane] = GLOBAL_A + 16 * random_below(lines) + random_below(16);
      end
      send(shaped(chance(45), random_mask(), addresses));
      if (random_below(6) == 0) wait_drained();
    end
    wait_drained();
    lsu_gen_config(0, 1, int'(WINDOW_A >> WINDOW_SHIFT));
    u_core.generate_left = 2000;
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: store_load_two_warps and write_after_read
  // ---------------------------------------------------------------------------
  task automatic test_store_load();
    int unsigned addresses[NUM_LANES];
    request_t    request;

    knobs_pressure();
    u_core.gap_pct    = 0;
    u_axi.latency_min = 4;
    u_axi.latency_max = 90;
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 32);
    clear_counters();
    hazards_expected = 1'b1;
    for (int round = 0; round < 48; round++) begin
      int unsigned line;
      int unsigned row;
      line = (GLOBAL_A >> 4) + random_below(8);
      row  = random_below(32);
      foreach (addresses[lane])
      addresses[lane] = (round % 4 == 3) ? shared_address(WINDOW_A, row, random_below(16)) :
          16 * line + random_below(16);
      request      = shaped(1'b1, random_mask(), addresses);
      request.warp = 3;
      send(request);
      foreach (addresses[lane])
      addresses[lane] = (round % 4 == 3) ? shared_address(WINDOW_A, row, lane) : 16 * line + lane;
      request      = shaped(1'b0, 32'hFFFF, addresses);
      request.warp = 7;
      send(request);
      if (round % 6 == 5) wait_drained();
    end
    wait_drained();
  endtask

  task automatic test_write_after_read();
    int unsigned addresses[NUM_LANES];

    knobs_pressure();
    u_core.gap_pct    = 0;
    u_axi.latency_min = 10;
    u_axi.latency_max = 120;
    open_window(WINDOW_A);
    clear_counters();
    hazards_expected = 1'b1;
    for (int round = 0; round < 48; round++) begin
      int unsigned line;
      line = (GLOBAL_B >> 4) + random_below(6);
      foreach (addresses[lane]) addresses[lane] = 16 * line + lane;
      send(shaped(1'b0, 32'hFFFF, addresses));
      foreach (addresses[lane]) addresses[lane] = 16 * line + random_below(16);
      send(shaped(1'b1, random_mask(), addresses));
      foreach (addresses[lane]) addresses[lane] = 16 * line + random_below(16);
      send(shaped(1'b0, 32'hFFFF, addresses));
      if (round % 8 == 7) wait_drained();
    end
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Test: read_tables_full
  // ---------------------------------------------------------------------------
  task automatic test_tables_full();
    int unsigned addresses[NUM_LANES];

    knobs_calm();
    u_axi.latency_min = 300;
    u_axi.latency_max = 340;
    open_window(WINDOW_A);
    clear_counters();
    table_stalls_expected = 1'b1;
    hazards_excluded      = 1'b1;

    // 32 loads of 16 lines each against 64 entries
    for (int load = 0; load < 32; load++) begin
      foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 16 * (16 * load + lane) + lane;
      send(shaped(1'b0, 32'hFFFF, addresses));
    end
    wait_drained();
    if (u_axi.most_reads != READ_ENTRIES)
      tb_fail($sformatf(
              "at most %0d reads outstanding, expected %0d", u_axi.most_reads, READ_ENTRIES));

    // 24 stores of 4 lines each against 16 write entries
    for (int store = 0; store < 24; store++) begin
      foreach (addresses[lane]) addresses[lane] = GLOBAL_B + 16 * (4 * store + lane % 4) + lane;
      send(shaped(1'b1, 32'hFFFF, addresses));
    end
    wait_drained();
    if (u_axi.most_writes != WRITE_ENTRIES)
      tb_fail($sformatf(
              "at most %0d writes outstanding, expected %0d", u_axi.most_writes, WRITE_ENTRIES));

    // Reads held off at AR, then released, with the tables refilling
    u_axi.hold_ar = 1'b1;
    for (int load = 0; load < 32; load++) begin
      foreach (addresses[lane]) addresses[lane] = GLOBAL_B + 16 * (16 * load + lane) + 15 - lane;
      send(shaped(1'b0, 32'hFFFF, addresses));
    end
    wait_cycles(400);
    u_axi.hold_ar     = 1'b0;
    u_axi.latency_min = 1;
    u_axi.latency_max = 400;
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Test: tag_reuse
  // ---------------------------------------------------------------------------
  localparam int TAG_REUSES_NEEDED = 60;

  task automatic test_tag_reuse();
    int unsigned addresses[NUM_LANES];
    longint      earlier;

    knobs_fixed(3);
    u_core.tag_policy = TAG_POLICY_RECENT;
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 16);
    earlier = tag_reuses;
    for (int limit = 1; limit <= 3; limit++) begin
      u_core.tag_limit = limit;
      for (int round = 0; round < 60; round++) begin
        foreach (addresses[lane]) begin
          addresses[lane] = (round % 3 == 0) ? GLOBAL_A + 16 * random_below(8) + lane :
              shared_address(WINDOW_A, random_below(16), lane);
        end
        send(shaped(1'b0, (round % 7 == 6) ? 0 : 32'hFFFF, addresses));
      end
      wait_drained();
    end
    u_core.tag_limit = LOAD_TAGS;
    $display("PERF tag_reuse_next_cycle %0d", tag_reuses - earlier);
    if (tag_reuses - earlier < TAG_REUSES_NEEDED)
      tb_fail($sformatf(
              "tag sent again in the cycle after its response only %0d times", tag_reuses - earlier
              ));
  endtask

  // ---------------------------------------------------------------------------
  // Test: window_change
  // ---------------------------------------------------------------------------
  // A request taken in the cycle of an APB write of CTRL or SMEM_BASE uses the
  // old window, and a request waiting in the input register keeps the window
  // it was taken with.
  task automatic wait_for_takes(longint count);
    while (takes < count) @(posedge clk);
  endtask

  task automatic window_waiting_round(bit store);
    int unsigned addresses [NUM_LANES];
    longint      taken;
    longint      held_from;

    apb.write(ADDR_SMEM_BASE, WINDOW_A);
    u_core.hold = 1'b1;
    for (int k = 0; k < 4; k++) begin
      foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, 16 * lane + k, 5);
      send(shaped(k % 2 == 0, 32'hFFFF, addresses));
    end
    foreach (addresses[lane]) begin
      addresses[lane] = (lane < 8) ? shared_address(WINDOW_A, 100 + lane, lane) :
          GLOBAL_A + 16 * 40 + lane;
    end
    send(shaped(store, 32'hFFFF, addresses));
    taken = takes + 5;
    @(posedge clk);
    u_core.hold = 1'b0;
    wait_for_takes(taken);
    held_from = last_take;

    // The mixed request waits behind the conflicts while the window moves
    apb.write(ADDR_SMEM_BASE, WINDOW_B);
    if (last_ready_high > held_from)
      tb_fail($sformatf(
              "the mixed request taken in cycle %0d left the input register in %0d, earlier the window moved in %0d",
              held_from,
              last_ready_high,
              apb.last_access_cycle
              ));

    // The same offsets through the new window, and the old addresses as global
    foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_B, 100 + lane, lane);
    send(shaped(1'b0, 32'hFFFF, addresses));
    foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, 100 + lane, lane);
    send(shaped(1'b0, 32'hFFFF, addresses));
    wait_drained();
  endtask

  task automatic test_window_change();
    int unsigned addresses [NUM_LANES];
    request_t    request;
    int          access_at;

    knobs_calm();
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 128);

    // Both window addresses of these words hold known global values too
    write_ctrl(ctrl_value & ~(1 << CTRL_BIT_SMEM_EN));
    foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, 100 + lane, lane);
    send_alone(shaped(1'b0, 32'hFFFF, addresses));
    foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_B, 100 + lane, lane);
    send_alone(shaped(1'b0, 32'hFFFF, addresses));
    write_ctrl(ctrl_value | (1 << CTRL_BIT_SMEM_EN));

    window_waiting_round(1'b0);
    window_waiting_round(1'b1);

    // APB write and take in one cycle
    for (int round = 0; round < 24; round++) begin
      int unsigned new_base;
      int unsigned new_ctrl;
      bit          base_write;
      wait_drained();
      foreach (addresses[lane]) begin
        addresses[lane] = (lane % 2) ? shared_address(WINDOW_A, 100 + lane, lane) :
            shared_address(WINDOW_B, 100 + lane, lane);
      end
      request          = shaped(round % 3 == 2, 32'hFFFF, addresses);
      access_at        = cycle + 6;
      request.at_cycle = access_at;
      base_write       = round % 2 == 0;
      new_base         = (base_shadow == (WINDOW_A >> WINDOW_SHIFT)) ? WINDOW_B : WINDOW_A;
      new_ctrl         = ctrl_value ^ (1 << CTRL_BIT_SMEM_EN);
      send(request);
      if (base_write) begin
        apb.write(ADDR_SMEM_BASE, new_base, 4'hF, access_at);
      end else begin
        ctrl_value = new_ctrl;
        apb.write(ADDR_CTRL, new_ctrl, 4'hF, access_at);
      end
      if (last_take != access_at)
        tb_fail($sformatf("request taken in cycle %0d, APB write in %0d", last_take, access_at));
      // The next request sees the new window
      send(shaped(1'b0, 32'hFFFF, addresses));
    end
    wait_drained();
    if (!(ctrl_value & 1)) write_ctrl(ctrl_value | 1);
  endtask

  // ---------------------------------------------------------------------------
  // Test: mixed_complete_meet
  // ---------------------------------------------------------------------------
  // Mixed loads whose shared part takes k passes and whose global part is one
  // or two lines. The shared write lands in T+4+k and an R taken in cycle R
  // lands in R+1, so a latency of k-1 (one line) makes them meet.
  function automatic request_t meet_load(int passes, int lines);
    int unsigned addresses[NUM_LANES];
    int unsigned bank;
    bank = random_below(16);
    foreach (addresses[lane]) begin
      if (lane < passes) addresses[lane] = shared_address(WINDOW_A, 3 * lane + 1, bank);
      else addresses[lane] = GLOBAL_A + 16 * (1000 + (lane % lines)) + lane;
    end
    return shaped(1'b0, 32'hFFFF, addresses);
  endfunction

  task automatic check_meet_response(string where);
    longint done;
    done = (perf_shared_done > perf_r_applied) ? perf_shared_done : perf_r_applied;
    if (perf_take_to_response + loads[perf_last_tag].take_cycle > done + 1)
      tb_fail($sformatf(
              "%s: response valid %0d cycles after the take, parts done at +%0d",
              where,
              perf_take_to_response,
              done - loads[perf_last_tag].take_cycle
              ));
  endtask

  task automatic test_mixed_meet();
    int directed_meetings;

    knobs_calm();
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 64);
    isolated_loads = 1'b1;
    for (int latency = 1; latency <= 9; latency++) begin
      knobs_fixed(latency);
      for (int passes = 1; passes <= 12; passes++) begin
        for (int lines = 1; lines <= 2; lines++) begin
          send_alone(meet_load(passes, lines));
          check_meet_response("fixed latency");
        end
      end
    end
    directed_meetings = meetings;
    $display("PERF meetings_fixed_latency %0d", meetings);
    $display("NOTE %0d mixed loads judged for a meeting at fixed latency", meetings_judged);
    if (directed_meetings == 0) tb_fail("no mixed load met its last R at fixed latency");

    knobs_calm();
    u_axi.latency_min = 1;
    u_axi.latency_max = 14;
    for (int round = 0; round < 200; round++) begin
      send_alone(meet_load(2 + random_below(10), 1 + random_below(2)));
      check_meet_response("random latency");
    end
    $display("PERF meetings_random_latency %0d", meetings - directed_meetings);
    if (meetings == directed_meetings) tb_fail("no mixed load met its last R at random latency");
    isolated_loads = 1'b0;

    // The same shapes back to back with backpressure
    knobs_pressure();
    u_axi.latency_max = 12;
    for (int round = 0; round < 120; round++)
      send(meet_load(1 + random_below(12), 1 + random_below(3)));
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Test: stray_responses
  // ---------------------------------------------------------------------------
  task automatic expect_proto_error(string what);
    apb_data_t status;
    wait_cycles(6);
    apb.read(ADDR_STATUS, status);
    if (!status[STATUS_BIT_PROTO_ERR]) tb_fail($sformatf("%s: STATUS.PROTO_ERR not set", what));
    @(posedge clk);
    if (irq !== 1'b1) tb_fail($sformatf("%s: irq not raised", what));
    apb.write(ADDR_STATUS, 32'h1 << STATUS_BIT_PROTO_ERR);
    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_PROTO_ERR]) tb_fail($sformatf("%s: STATUS.PROTO_ERR not cleared", what));
    wait_cycles(2);
    if (irq !== 1'b0) tb_fail($sformatf("%s: irq still high after the clear", what));
  endtask

  task automatic expect_no_proto_error(string what);
    apb_data_t status;
    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_PROTO_ERR]) tb_fail($sformatf("%s: STATUS.PROTO_ERR set", what));
  endtask

  task automatic wait_address(bit write);
    int waited;
    waited = 0;
    while ((write ? axi_awvalid : axi_arvalid) !== 1'b1 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100) tb_fail("no address raised for the held request");
  endtask

  task automatic test_stray();
    int unsigned addresses [NUM_LANES];
    int unsigned line;
    longint      ar_before;

    knobs_calm();
    u_axi.latency_min = 20;
    u_axi.latency_max = 40;
    write_ctrl((1 << CTRL_BIT_IRQ_PROTO) | (1 << CTRL_BIT_IRQ_WRITE));
    open_window(WINDOW_A);
    errors_expected = 1'b1;

    for (int round = 0; round < 4; round++) begin
      // R with the ID of an AR held off
      u_axi.hold_ar = 1'b1;
      foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 16 * (200 + round) + lane;
      send(shaped(1'b0, 32'hFFFF, addresses));
      wait_address(1'b0);
      wait_cycles(3);
      u_axi.inject_r(int'(axi_arid));
      expect_proto_error("R for a held AR");
      u_axi.hold_ar = 1'b0;
      wait_drained();
      expect_no_proto_error("held AR answered");

      // R in the cycle its AR transfers
      u_axi.hold_ar = 1'b1;
      foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 16 * (300 + round) + 15 - lane;
      send(shaped(1'b0, 32'hFFFF, addresses));
      wait_address(1'b0);
      wait_cycles(2);
      u_axi.inject_r_with_ar();
      while (u_axi.stray_r_with_ar > 0) @(posedge clk);
      u_axi.hold_ar = 1'b0;
      expect_proto_error("R in the cycle of its AR");
      wait_drained();

      // R with an ID that no read holds
      u_axi.inject_r(63 - round);
      expect_proto_error("R for an unused ID");

      // B while the only write waits at AW, with a read of its line behind it
      u_axi.hold_aw = 1'b1;
      u_axi.hold_w  = round % 2 == 0;
      line          = (GLOBAL_A >> 4) + 500 + round;
      foreach (addresses[lane]) addresses[lane] = 16 * line + random_below(16);
      send(shaped(1'b1, 32'hFFFF, addresses));
      foreach (addresses[lane]) addresses[lane] = 16 * line + lane;
      send(shaped(1'b0, 32'hFFFF, addresses));
      wait_address(1'b1);
      ar_lines.delete();
      u_axi.inject_b(0);
      expect_proto_error("B with no write address sent");
      wait_cycles(20);
      foreach (ar_lines[k]) begin
        if (ar_lines[k] == line) tb_fail("read of a line raised while its write waited at AW");
      end
      u_axi.hold_aw = 1'b0;
      u_axi.hold_w  = 1'b0;
      wait_drained();

      // B with a nonzero ID while a write is outstanding
      u_axi.latency_min = 60;
      u_axi.latency_max = 60;
      foreach (addresses[lane]) addresses[lane] = 16 * line + lane;
      send(shaped(1'b1, 32'hFFFF, addresses));
      send(shaped(1'b0, 32'hFFFF, addresses));
      wait_address(1'b1);
      wait_cycles(4);
      u_axi.inject_b(1 + round);
      expect_proto_error("B with a nonzero ID");
      wait_drained();
      u_axi.latency_min = 20;
      u_axi.latency_max = 40;

      // B with nothing outstanding
      u_axi.inject_b(0);
      expect_proto_error("B with the block idle");
    end
    write_ctrl(ctrl_value & ~32'h6);
    errors_expected = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: read_error
  // ---------------------------------------------------------------------------
  task automatic test_read_error();
    int unsigned addresses[NUM_LANES];
    int unsigned poisoned [        4];
    apb_data_t   status;

    knobs_pressure();
    write_ctrl((1 << CTRL_BIT_IRQ_PROTO) | (1 << CTRL_BIT_IRQ_WRITE));
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 32);
    foreach (poisoned[k]) begin
      poisoned[k] = (GLOBAL_A >> 4) + 7 * k + 3;
      u_axi.poison_line(poisoned[k], (k % 2) ? POISON_DECERR : POISON_SLVERR);
    end
    for (int round = 0; round < 200; round++) begin
      foreach (addresses[lane]) begin
        case (random_below(
            4
        ))
          0:       addresses[lane] = 16 * poisoned[random_below(4)] + random_below(16);
          1:       addresses[lane] = shared_address(WINDOW_A, random_below(32), random_below(16));
          default: addresses[lane] = GLOBAL_A + 16 * random_below(32) + random_below(16);
        endcase
      end
      if (round % 5 == 0) begin
        foreach (addresses[lane])
        if (addresses[lane] >> 4 == poisoned[0] || addresses[lane] >> 4 == poisoned[1] ||
              addresses[lane] >> 4 == poisoned[2] || addresses[lane] >> 4 == poisoned[3])
          addresses[lane] = GLOBAL_A + 16 * 40 + lane;
      end
      send(shaped(1'b0, random_mask(), addresses));
    end
    wait_drained();
    apb.read(ADDR_STATUS, status);
    if (status[2:1] !== 2'b00) tb_fail($sformatf("read errors changed STATUS to 0x%08h", status));
    apb.read_check(ADDR_ERR_COUNT, 0, '1, "ERR_COUNT after read errors");
    apb.read_check(ADDR_ERR_INFO, 0, '1, "ERR_INFO after read errors");
    foreach (poisoned[k]) u_axi.poison_line(poisoned[k], POISON_NONE);
  endtask

  // ---------------------------------------------------------------------------
  // Test: write_error
  // ---------------------------------------------------------------------------
  task automatic check_error_log(string where);
    int unsigned line;
    int          warp;
    int          pc;
    int          logged;
    logged = lsu_model_first_error(line, warp, pc);
    if (logged == 0) begin
      tb_fail($sformatf("%s: the model logged no write error", where));
      return;
    end
    apb.read_check(ADDR_ERR_LINE, line, '1, {where, ": ERR_LINE"});
    apb.read_check(ADDR_ERR_INFO, (1 << 31) | ((warp & 31) << 24) | (pc & 32'hFF_FFFF), '1, {
                   where, ": ERR_INFO"});
    apb.read_check(ADDR_ERR_COUNT, lsu_model_write_errors(), '1, {where, ": ERR_COUNT"});
  endtask

  task automatic write_error_store(int unsigned line, int unsigned warp, int unsigned pc,
                                   int lines = 1);
    int unsigned addresses[NUM_LANES];
    request_t    request;
    foreach (addresses[lane]) addresses[lane] = 16 * (line + lane % lines) + random_below(16);
    request      = shaped(1'b1, 32'hFFFF, addresses);
    request.warp = warp;
    request.pc   = pc;
    send_alone(request);
  endtask

  // Outcome of a W1C of WRITE_ERR near the set by a failing B
  typedef struct {
    longint offset;
    bit     set;
    bit     new_log;
  } meeting_t;

  task automatic test_write_error();
    int unsigned addresses     [NUM_LANES];
    int unsigned good;
    int unsigned bad_a;
    int unsigned bad_b;
    apb_data_t   status;
    apb_data_t   value;
    meeting_t    outcomes      [        $];
    int          held_meetings;

    knobs_calm();
    write_ctrl(1 << CTRL_BIT_IRQ_WRITE);
    open_window(WINDOW_A);
    errors_expected = 1'b1;
    good            = (GLOBAL_A >> 4) + 900;
    bad_a           = (GLOBAL_A >> 4) + 901;
    bad_b           = (GLOBAL_A >> 4) + 905;
    u_axi.poison_line(bad_a, POISON_SLVERR);
    u_axi.poison_line(bad_b, POISON_DECERR);

    apb.read_check(ADDR_ERR_INFO, 0, '1, "ERR_INFO earlier any error");
    write_error_store(bad_a, 3, 32'h12_3456);
    apb.read(ADDR_STATUS, status);
    if (!status[STATUS_BIT_WRITE_ERR]) tb_fail("STATUS.WRITE_ERR not set by a failing B");
    @(posedge clk);
    if (irq !== 1'b1) tb_fail("irq not raised by a write error");
    check_error_log("first failing store");

    write_error_store(bad_b, 9, 32'hAB_CDEF);
    check_error_log("second failing store");
    write_error_store(bad_a - 2, 17, 32'h00_0042, 6);
    check_error_log("store over good and failing lines");

    // Clear: the log stays until the next failing B
    apb.write(ADDR_STATUS, 1 << STATUS_BIT_WRITE_ERR);
    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_WRITE_ERR]) tb_fail("STATUS.WRITE_ERR not cleared");
    wait_cycles(2);
    if (irq !== 1'b0) tb_fail("irq high after STATUS.WRITE_ERR was cleared");
    check_error_log("after the clear");
    lsu_model_clear_error_log();
    write_error_store(bad_b, 30, 32'h55_0000);
    check_error_log("failing store after the clear");

    // Good line written between failing ones, then read back
    foreach (addresses[lane]) addresses[lane] = 16 * good + lane;
    send(shaped(1'b1, 32'hFFFF, addresses));
    foreach (addresses[lane]) addresses[lane] = 16 * bad_a + lane;
    send(shaped(1'b1, 32'hFFFF, addresses));
    foreach (addresses[lane]) addresses[lane] = 16 * good + 15 - lane;
    send(shaped(1'b0, 32'hFFFF, addresses));
    wait_drained();
    u_axi.poison_line(bad_a, POISON_NONE);
    foreach (addresses[lane]) addresses[lane] = 16 * bad_a + lane;
    send_alone(shaped(1'b0, 32'hFFFF, addresses));
    u_axi.poison_line(bad_a, POISON_SLVERR);

    // W1C of WRITE_ERR swept across the cycle of a failing B. With the bit set
    // and line bad_a logged, a later failing store to bad_b leaves set and
    // logged bad_b (clear earlier the set), set and bad_a (clear in the set
    // cycle) or clear and bad_a (clear after it).
    knobs_fixed(12);
    for (int offset = -3; offset <= 5; offset++) begin
      request_t request;
      longint   take_at;
      meeting_t outcome;
      apb.write(ADDR_STATUS, 1 << STATUS_BIT_WRITE_ERR);
      write_error_store(bad_a, 1, 32'h11_1111);
      wait_drained();
      foreach (addresses[lane]) addresses[lane] = 16 * bad_b + lane;
      request          = shaped(1'b1, 32'hFFFF, addresses);
      request.warp     = 2;
      request.pc       = 32'h22_2222;
      take_at          = cycle + 4;
      request.at_cycle = take_at;
      send(request);
      apb.write(ADDR_STATUS, 1 << STATUS_BIT_WRITE_ERR, 4'hF,
                int'(take_at + ADDRESS_LATENCY + 12 + offset));
      wait_drained();
      apb.read(ADDR_STATUS, status);
      apb.read(ADDR_ERR_LINE, value);
      outcome.offset  = take_at + ADDRESS_LATENCY + 12 + offset - u_axi.last_b_cycle;
      outcome.set     = status[STATUS_BIT_WRITE_ERR];
      outcome.new_log = value == bad_b;
      if (value != bad_a && value != bad_b) tb_fail($sformatf("ERR_LINE 0x%07h", value));
      if (!outcome.set && outcome.new_log)
        tb_fail($sformatf(
                "W1C %0d cycles after the B cleared the bit and logged the new line", outcome.offset
                ));
      outcomes.push_back(outcome);
      $display("NOTE W1C at B plus %0d: WRITE_ERR %0d, log %s", outcome.offset, outcome.set,
               outcome.new_log ? "new" : "old");
    end
    held_meetings = 0;
    foreach (outcomes[k]) begin
      if (outcomes[k].set && !outcomes[k].new_log) held_meetings++;
      if (k > 0 && outcomes[k].offset > outcomes[k-1].offset &&
          ((outcomes[k-1].set == 0 && outcomes[k].set == 1) ||
           (!outcomes[k-1].new_log && outcomes[k].new_log)))
        tb_fail($sformatf("W1C outcome went back at B plus %0d", outcomes[k].offset));
    end
    if (held_meetings != 1)
      tb_fail($sformatf(
              "%0d W1C offsets met the set of WRITE_ERR, expected exactly one", held_meetings));
    apb.read_check(ADDR_ERR_COUNT, lsu_model_write_errors(), '1, "ERR_COUNT after the sweep");
    u_axi.poison_line(bad_a, POISON_NONE);
    u_axi.poison_line(bad_b, POISON_NONE);
    apb.write(ADDR_STATUS, 1 << STATUS_BIT_WRITE_ERR);
    errors_expected = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: zero_mask
  // ---------------------------------------------------------------------------
  task automatic test_zero_mask();
    int unsigned addresses     [NUM_LANES];
    longint      reads_before;
    longint      writes_before;

    knobs_pressure();
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 16);
    clear_counters();
    reads_before  = u_axi.ar_count;
    writes_before = u_axi.aw_count;
    for (int round = 0; round < 100; round++) begin
      foreach (addresses[lane])
      addresses[lane] = chance(50) ? GLOBAL_A + lane : shared_address(WINDOW_A, 3, lane);
      send(shaped(chance(40), 0, addresses));
    end
    wait_drained();
    if (u_axi.ar_count != reads_before || u_axi.aw_count != writes_before)
      tb_fail("zero-mask requests reached AXI");

    for (int round = 0; round < 200; round++) begin
      foreach (addresses[lane]) begin
        addresses[lane] = chance(50) ? GLOBAL_A + 16 * random_below(8) + random_below(16) :
            shared_address(WINDOW_A, random_below(16), random_below(16));
      end
      send(shaped(chance(40), chance(50) ? 0 : random_mask(), addresses));
    end
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Test: apb_regs
  // ---------------------------------------------------------------------------
  task automatic check_reset_values();
    longint unsigned value;
    apb.read_check(ADDR_ID, ID_EXPECTED, '1, "ID");
    apb.read_check(ADDR_CTRL, 0, '1, "CTRL after reset");
    apb.read_check(ADDR_SMEM_BASE, 0, '1, "SMEM_BASE after reset");
    apb.read_check(ADDR_STATUS, 32'h1, '1, "STATUS after reset");
    apb.read_check(ADDR_ERR_LINE, 0, '1, "ERR_LINE after reset");
    apb.read_check(ADDR_ERR_INFO, 0, '1, "ERR_INFO after reset");
    apb.read_check(ADDR_ERR_COUNT, 0, '1, "ERR_COUNT after reset");
    for (int k = 0; k < COUNTER_COUNT; k++) begin
      apb.read_counter(k, value);
      if (value != 0) tb_fail($sformatf("CNT_%s %0d after reset", COUNTER_NAMES[k], value));
    end
  endtask

  task automatic read_counters(output longint unsigned values[COUNTER_COUNT]);
    for (int k = 0; k < COUNTER_COUNT; k++) apb.read_counter(k, values[k]);
  endtask

  task automatic test_apb_regs();
    apb_addr_t       unmapped [            $];
    apb_addr_t       read_only[            $];
    apb_data_t       value;
    apb_data_t       rdata;
    bit              slverr;
    longint unsigned frozen   [COUNTER_COUNT];
    longint unsigned again    [COUNTER_COUNT];

    check_reset_values();

    // Stored bits
    write_ctrl(32'hFFFF_FFEF);
    apb.read_check(ADDR_CTRL, 32'hF, '1, "CTRL all ones");
    write_ctrl(32'hFFFF_FFE0);
    apb.read_check(ADDR_CTRL, 32'h0, '1, "CTRL reserved ones");
    write_ctrl(32'h0000_0015);
    apb.read_check(ADDR_CTRL, 32'h5, '1, "CTRL with the clear bit");
    apb.write(ADDR_SMEM_BASE, 32'hFFFF_FFFF);
    apb.read_check(ADDR_SMEM_BASE, 32'hFFFF_E000, '1, "SMEM_BASE all ones");
    apb.write(ADDR_SMEM_BASE, 32'h1234_5678);
    apb.read_check(ADDR_SMEM_BASE, 32'h1234_4000, '1, "SMEM_BASE pattern");
    apb.write(ADDR_STATUS, 32'hFFFF_FFFF);
    apb.read_check(ADDR_STATUS, 32'h1, '1, "STATUS after writing ones");

    // Address bits 1:0 are ignored
    apb.write(ADDR_SMEM_BASE | 12'h3, WINDOW_B);
    apb.read_check(ADDR_SMEM_BASE | 12'h1, WINDOW_B, '1, "SMEM_BASE at an unaligned address");
    apb.read_check(ADDR_CTRL | 12'h2, 32'h5, '1, "CTRL at an unaligned address");
    apb.read_check(ADDR_ID | 12'h3, ID_EXPECTED, '1, "ID at an unaligned address");

    // Partial strobes, read-only and unmapped addresses
    foreach (unmapped[k]) unmapped.delete();
    unmapped = '{
        12'h004,
        12'h020,
        12'h024,
        12'h0FC,
        12'h148,
        12'h14C,
        12'h150,
        12'h200,
        12'h800,
        12'hFFC
    };
    read_only = '{ADDR_ID, ADDR_ERR_LINE, ADDR_ERR_INFO, ADDR_ERR_COUNT};
    for (int k = 0; k < 2 * COUNTER_COUNT; k++) read_only.push_back(ADDR_COUNTERS + 4 * k);
    foreach (unmapped[k]) begin
      apb.access(1'b0, unmapped[k], '0, 4'h0, rdata, slverr);
      apb.access(1'b1, unmapped[k], 32'hFFFF_FFFF, 4'hF, rdata, slverr);
    end
    foreach (read_only[k]) apb.access(1'b1, read_only[k], 32'hFFFF_FFFF, 4'hF, rdata, slverr);
    for (int strobe = 0; strobe < 15; strobe++) begin
      apb.access(1'b1, ADDR_CTRL, 32'h0000_001A, 4'(strobe), rdata, slverr);
      apb.access(1'b1, ADDR_SMEM_BASE, 32'h0000_0000, 4'(strobe), rdata, slverr);
      apb.access(1'b1, ADDR_STATUS, 32'hFFFF_FFFF, 4'(strobe), rdata, slverr);
    end
    apb.read_check(ADDR_CTRL, 32'h5, '1, "CTRL after refused writes");
    apb.read_check(ADDR_SMEM_BASE, WINDOW_B, '1, "SMEM_BASE after refused writes");
    check_reset_values_after_writes();

    // Accesses back to back, each setup phase right after an access phase
    for (int k = 0; k < 24; k++) begin
      case (k % 6)
        0: apb.access(1'b1, ADDR_SMEM_BASE, WINDOW_A + 32'h2000 * k, 4'hF, rdata, slverr, -1, 1'b1);
        1: apb.access(1'b0, ADDR_SMEM_BASE, '0, 4'h0, rdata, slverr, -1, 1'b1);
        2: apb.access(1'b0, ADDR_ID, '0, 4'h0, rdata, slverr, -1, 1'b1);
        3: apb.access(1'b1, 12'h004, '0, 4'hF, rdata, slverr, -1, 1'b1);
        4: apb.access(1'b0, counter_address(k % COUNTER_COUNT), '0, 4'h0, rdata, slverr, -1, 1'b1);
        default: apb.access(1'b1, ADDR_CTRL, k & 7, 4'hF, rdata, slverr, -1, 1'b1);
      endcase
    end
    apb.release_bus();
    write_ctrl(32'h0);

    // Counters under traffic, frozen, cleared
    knobs_pressure();
    open_window(WINDOW_A);
    clear_counters();
    lsu_gen_config(0, 1, int'(WINDOW_A >> WINDOW_SHIFT));
    start_reader();
    u_core.generate_left = 200;
    wait_drained();
    stop_reader();
    write_ctrl(ctrl_value | (1 << CTRL_BIT_FREEZE));
    read_counters(frozen);
    u_core.generate_left = 100;
    start_reader();
    wait_drained();
    stop_reader();
    read_counters(again);
    foreach (frozen[k]) begin
      if (again[k] != frozen[k])
        tb_fail($sformatf(
                "CNT_%s moved from %0d to %0d while frozen", COUNTER_NAMES[k], frozen[k], again[k]
                ));
    end
    if (frozen[COUNTER_LOADS] == 0 || frozen[COUNTER_PASSES] == 0 || frozen[COUNTER_LINE_READS] == 0)
      tb_fail("counters did not count the traffic");

    // Clear and freeze in one write, then clear under traffic
    apb.write(ADDR_CTRL, ctrl_value | (1 << CTRL_BIT_CLEAR));
    read_counters(again);
    foreach (again[k])
      if (again[k] != 0)
        tb_fail($sformatf("CNT_%s %0d after a frozen clear", COUNTER_NAMES[k], again[k]));
    write_ctrl(ctrl_value & ~(1 << CTRL_BIT_FREEZE));
    u_core.generate_left = 150;
    start_reader();
    wait_cycles(100);
    clear_counters();
    wait_cycles(50);
    apb.write(ADDR_CTRL, ctrl_value | (1 << CTRL_BIT_CLEAR) | (1 << CTRL_BIT_FREEZE));
    $display("NOTE CTRL written with clear and freeze in cycle %0d", apb.last_access_cycle);
    ctrl_value |= 1 << CTRL_BIT_FREEZE;
    wait_drained();
    stop_reader();
    write_ctrl(ctrl_value & ~(1 << CTRL_BIT_FREEZE));

    // CTRL writes in the cycle of a take: the take counts under the old value
    // of CNT_FREEZE, and a clear written in that cycle drops it
    counter_meeting("freeze", 1 << CTRL_BIT_FREEZE, 1);
    counter_meeting("unfreeze", 0, 0);
    counter_meeting("clear", 1 << CTRL_BIT_CLEAR, 0);
    counter_meeting("clear and freeze", (1 << CTRL_BIT_CLEAR) | (1 << CTRL_BIT_FREEZE), 0);
    write_ctrl(ctrl_value & ~(1 << CTRL_BIT_FREEZE));

    // HI returns the hold of the last LO read
    apb.read(counter_address(COUNTER_LOADS), value);
    apb.read_check(counter_address(COUNTER_PASSES) + 4, 0, '1, "HI after a LO of another counter");
    apb.read_check(counter_address(COUNTER_REQ_STALL) + 4, 0, '1, "HI read twice");
    clear_counters();
  endtask

  // A load taken in the access cycle of a CTRL write. Before the write the
  // counters are cleared and CNT_FREEZE is set for the unfreeze case only.
  task automatic counter_meeting(string name, int unsigned written, int unsigned expected);
    int unsigned     addresses     [NUM_LANES];
    request_t        request;
    longint unsigned loads_counted;
    int              access_at;

    wait_drained();
    write_ctrl(
        (ctrl_value & ~(1 << CTRL_BIT_FREEZE)) | ((written == 0) ? 1 << CTRL_BIT_FREEZE : 0));
    clear_counters();
    foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, 1, lane);
    request          = shaped(1'b0, 32'hFFFF, addresses);
    access_at        = cycle + 6;
    request.at_cycle = access_at;
    send(request);
    ctrl_value = (ctrl_value & ~(1 << CTRL_BIT_FREEZE)) | (written & CTRL_STORED);
    apb.write(ADDR_CTRL, ctrl_value | (written & (1 << CTRL_BIT_CLEAR)), 4'hF, access_at);
    if (last_take != access_at) tb_fail($sformatf("%s: take missed the CTRL write", name));
    wait_drained();
    apb.read_counter(COUNTER_LOADS, loads_counted);
    if (loads_counted != expected)
      tb_fail($sformatf(
              "CTRL write of %s in the cycle of a take: CNT_LOADS %0d, expected %0d",
              name,
              loads_counted,
              expected
              ));
  endtask

  task automatic check_reset_values_after_writes();
    apb.read_check(ADDR_ID, ID_EXPECTED, '1, "ID after refused writes");
    apb.read_check(ADDR_ERR_LINE, 0, '1, "ERR_LINE after refused writes");
    apb.read_check(ADDR_ERR_INFO, 0, '1, "ERR_INFO after refused writes");
    apb.read_check(ADDR_ERR_COUNT, 0, '1, "ERR_COUNT after refused writes");
  endtask

  // ---------------------------------------------------------------------------
  // Test: reset_mid
  // ---------------------------------------------------------------------------
  task automatic test_reset_mid();
    knobs_pressure();
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 64);
    lsu_gen_config(0, 1, int'(WINDOW_A >> WINDOW_SHIFT));
    u_core.generate_left = 1_000_000;
    for (int round = 0; round < 8; round++) begin
      int length;
      int first;
      wait_cycles(random_between(200, 1200));
      length            = random_between(1, 6);
      first             = cycle + length + 1;
      taken_first_cycle = 1'b0;
      $display("NOTE reset for %0d cycles under traffic at cycle %0d", length, cycle + 1);
      if (round % 2 == 0) begin
        fork
          begin : first_read
            apb_data_t value;
            apb.read(ADDR_STATUS, value, first);
            if (value !== 32'h1)
              tb_fail($sformatf("STATUS 0x%08h in the first cycle after reset", value));
          end
        join_none
      end else begin
        fork
          apb.write(ADDR_CTRL, 1 << CTRL_BIT_SMEM_EN, 4'hF, first);
        join_none
      end
      reset_block(length);
      wait_cycles(4);
      if (apb.last_access_cycle != first) tb_fail("APB access missed the first cycle after reset");
      if (!taken_first_cycle) tb_fail("no request taken in the first cycle after reset");
      open_window(WINDOW_A);
    end
    u_core.generate_left = 200;
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Test: random_init
  // ---------------------------------------------------------------------------
  task automatic test_random_init();
    check_reset_values();
    test_random(0, 4000);
  endtask

  // ---------------------------------------------------------------------------
  // Test: idle_output
  // ---------------------------------------------------------------------------
  // Idle rises this many cycles after the request is done at the latest
  localparam int IDLE_RISE_MAX = 3;

  task automatic idle_case(string name, request_t request);
    longint        take_at;
    longint        done;
    split_window_t window;
    int unsigned   lines   [$];
    int            passes;

    wait_drained();
    wait_cycles(4);
    window           = window_now();
    take_at          = cycle + 3;
    request.at_cycle = take_at;
    send(request);
    wait_drained();
    if (last_take != take_at)
      tb_fail($sformatf("%s: taken in %0d, not %0d", name, last_take, take_at));
    if (!idle_at_take) tb_fail($sformatf("%s: idle low in the cycle of the take", name));

    global_lines(request, window, lines);
    passes = shared_passes(request, window);
    done   = take_at + 1;
    if (!request.store) done = answered_at[perf_last_tag];
    else begin
      if (passes > 0) done = take_at + 2 + passes;
      if (lines.size() > 0 && u_axi.last_b_cycle > done) done = u_axi.last_b_cycle;
    end
    $display("PERF idle_rise_%s %0d", name, idle_rose_at - done);
    if (idle_rose_at <= done)
      tb_fail($sformatf("%s: idle high in %0d, done in %0d", name, idle_rose_at, done));
    if (idle_rose_at > done + IDLE_RISE_MAX)
      tb_fail($sformatf("%s: idle high %0d cycles after done", name, idle_rose_at - done));
  endtask

  task automatic test_idle_output();
    int unsigned addresses[NUM_LANES];
    apb_data_t   status;

    knobs_fixed(10);
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 16);
    foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, 1, lane);
    idle_case("shared_load", shaped(1'b0, 32'hFFFF, addresses));
    idle_case("shared_store", shaped(1'b1, 32'hFFFF, addresses));
    foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, lane % 8, 2);
    idle_case("shared_load_8_passes", shaped(1'b0, 32'hFFFF, addresses));
    idle_case("shared_store_8_passes", shaped(1'b1, 32'hFFFF, addresses));
    foreach (addresses[lane]) addresses[lane] = GLOBAL_A + lane;
    idle_case("global_load", shaped(1'b0, 32'hFFFF, addresses));
    idle_case("global_store", shaped(1'b1, 32'hFFFF, addresses));
    foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 16 * (lane % 3) + lane;
    idle_case("global_load_3_lines", shaped(1'b0, 32'hFFFF, addresses));
    idle_case("global_store_3_lines", shaped(1'b1, 32'hFFFF, addresses));
    foreach (addresses[lane])
      addresses[lane] = (lane < 8) ? shared_address(WINDOW_A, lane, 9) : GLOBAL_B + lane;
    idle_case("mixed_load", shaped(1'b0, 32'hFFFF, addresses));
    idle_case("mixed_store", shaped(1'b1, 32'hFFFF, addresses));
    idle_case("zero_mask_load", shaped(1'b0, 0, addresses));
    idle_case("zero_mask_store", shaped(1'b1, 0, addresses));

    // A response held by the core keeps idle low
    u_core.rsp_ready_pct = 0;
    foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, 2, lane);
    fork
      begin
        wait_cycles(40);
        u_core.rsp_ready_pct = 100;
      end
    join_none
    idle_case("held_response", shaped(1'b0, 32'hFFFF, addresses));

    // STATUS.IDLE while a long read is out
    knobs_fixed(60);
    foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 16 * 77 + lane;
    send(shaped(1'b0, 32'hFFFF, addresses));
    wait_cycles(20);
    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_IDLE] !== 1'b0) tb_fail("STATUS.IDLE high while a load was out");
    wait_drained();
  endtask

  // ---------------------------------------------------------------------------
  // Tests: perf_targets and latency_contention
  // ---------------------------------------------------------------------------
  localparam int PERF_LATENCY = 10;

  longint take_log[$];
  bit     logging;

  always @(posedge clk) begin
    if (logging && rst_n && lsu_req_valid && lsu_req_ready === 1'b1) take_log.push_back(cycle);
  end

  initial logging = 1'b0;

  // Steady-state cycles per instruction over the second half of a stream
  task automatic stream(string name, request_t requests[$], int interval);
    int     half;
    longint span;
    int     count;

    wait_drained();
    take_log.delete();
    u_core.hold = 1'b1;
    foreach (requests[k]) send(requests[k]);
    @(posedge clk);
    logging     = 1'b1;
    u_core.hold = 1'b0;
    wait_drained();
    logging = 1'b0;
    if (take_log.size() != requests.size()) begin
      tb_fail($sformatf("%s: %0d takes logged of %0d", name, take_log.size(), requests.size()));
      return;
    end
    half  = requests.size() / 2;
    span  = take_log[requests.size()-1] - take_log[half];
    count = requests.size() - 1 - half;
    $display("PERF %s %0.2f", name, real'(span) / count);
    $display("NOTE %s target %0d cycles per instruction", name, interval);
    if (span > longint'(interval) * count)
      tb_fail($sformatf(
              "%s: %0d cycles for %0d instructions, target %0d each", name, span, count, interval));
  endtask

  int unsigned stream_line;

  // Lanes over k distinct lines, none used by an earlier stream
  function automatic request_t lines_request(bit store, int k);
    int unsigned addresses[NUM_LANES];
    foreach (addresses[lane]) addresses[lane] = 16 * (stream_line + lane % k) + random_below(16);
    stream_line += k;
    return shaped(store, 32'hFFFF, addresses);
  endfunction

  // Lanes over k rows of one bank
  function automatic request_t rows_request(bit store, int k);
    int unsigned addresses[NUM_LANES];
    int unsigned bank;
    int unsigned first;
    bank  = random_below(16);
    first = random_below(256);
    foreach (addresses[lane]) begin
      addresses[lane] = (k == 1) ? shared_address(WINDOW_A, random_below(512), lane) :
          shared_address(WINDOW_A, first + 7 * (lane % k), bank);
    end
    return shaped(store, 32'hFFFF, addresses);
  endfunction

  // Lanes 0 to 7 over shared rows, lanes 8 to 15 over global lines
  function automatic request_t mixed_request(bit store, int lines, int rows);
    int unsigned addresses[NUM_LANES];
    int unsigned bank;
    bank = random_below(16);
    foreach (addresses[lane]) begin
      if (lane < 8) addresses[lane] = shared_address(WINDOW_A, 11 * (lane % rows), bank);
      else addresses[lane] = 16 * (stream_line + lane % lines) + lane;
    end
    stream_line += lines;
    return shaped(store, 32'hFFFF, addresses);
  endfunction

  task automatic throughput_streams();
    request_t requests   [$];
    int       sizes      [4];
    int       mixed_lines[6];
    int       mixed_rows [6];

    sizes       = '{2, 4, 8, 16};
    mixed_lines = '{1, 4, 2, 8, 1, 8};
    mixed_rows  = '{1, 2, 4, 8, 8, 1};
    for (int store = 0; store < 2; store++) begin
      string kind;
      kind = store ? "store" : "load";
      requests.delete();
      repeat (64) requests.push_back(lines_request(store, 1));
      stream({"single_line_", kind}, requests, 1);
      requests.delete();
      repeat (64) requests.push_back(rows_request(store, 1));
      stream({"shared_conflict_free_", kind}, requests, 1);
      foreach (sizes[s]) begin
        requests.delete();
        repeat ((sizes[s] > 4) ? 16 : 32) requests.push_back(lines_request(store, sizes[s]));
        stream($sformatf("lines_%0d_%s", sizes[s], kind), requests, sizes[s]);
        requests.delete();
        repeat ((sizes[s] > 4) ? 16 : 32) requests.push_back(rows_request(store, sizes[s]));
        stream($sformatf("conflict_%0d_%s", sizes[s], kind), requests, sizes[s]);
      end
      for (int shape = 0; shape < 6; shape++) begin
        int lines;
        int rows;
        lines = mixed_lines[shape];
        rows  = mixed_rows[shape];
        requests.delete();
        repeat (24) requests.push_back(mixed_request(store, lines, rows));
        stream($sformatf("mixed_%0d_lines_%0d_rows_%s", lines, rows, kind), requests,
               ((lines > rows) ? lines : rows) + 1);
      end
    end
  endtask

  task automatic latency_targets();
    longint worst_shared;
    longint worst_ar;
    longint worst_r;
    longint worst_aw;

    worst_shared = 0;
    worst_ar     = 0;
    worst_r      = 0;
    worst_aw     = 0;
    for (int round = 0; round < 8; round++) begin
      send_alone(rows_request(1'b0, 1));
      if (perf_take_to_response > worst_shared) worst_shared = perf_take_to_response;
      send_alone(lines_request(1'b0, 1 + round % 3));
      if (perf_take_to_ar > worst_ar) worst_ar = perf_take_to_ar;
      if (perf_r_to_response > worst_r) worst_r = perf_r_to_response;
      send_alone(lines_request(1'b1, 1));
      if (perf_store_to_aw > worst_aw) worst_aw = perf_store_to_aw;
    end
    $display("PERF shared_load_take_to_response %0d", worst_shared);
    $display("NOTE shared_load_take_to_response target %0d", SHARED_LOAD_LATENCY);
    $display("PERF global_take_to_ar %0d", worst_ar);
    $display("NOTE global_take_to_ar target %0d", ADDRESS_LATENCY);
    $display("PERF global_take_to_aw %0d", worst_aw);
    $display("NOTE global_take_to_aw target %0d", ADDRESS_LATENCY);
    $display("PERF last_r_to_response %0d", worst_r);
    $display("NOTE last_r_to_response target %0d", R_TO_RESPONSE);
    if (worst_shared > SHARED_LOAD_LATENCY) tb_fail("shared load latency target missed");
    if (worst_ar > ADDRESS_LATENCY) tb_fail("AR latency target missed");
    if (worst_aw > ADDRESS_LATENCY) tb_fail("AW latency target missed");
    if (worst_r > R_TO_RESPONSE) tb_fail("R to response target missed");
  endtask

  // Ten global loads and ten shared loads timed to complete in the same ten
  // cycles, two completions a cycle against one response a cycle
  task automatic contention();
    int unsigned addresses[NUM_LANES];
    request_t    request;
    longint      start;

    wait_drained();
    worst_shared_latency = 0;
    worst_global_after_r = 0;
    worst_latency        = 0;
    start                = cycle + 8;
    for (int k = 0; k < 10; k++) begin
      foreach (addresses[lane]) addresses[lane] = 16 * (stream_line + k) + lane;
      request          = shaped(1'b0, 32'hFFFF, addresses);
      request.at_cycle = start + k;
      send(request);
    end
    stream_line += 10;
    for (int k = 0; k < 10; k++) begin
      foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, k, lane);
      request          = shaped(1'b0, 32'hFFFF, addresses);
      request.at_cycle = start + PERF_LATENCY + k;
      send(request);
    end
    take_log.delete();
    logging = 1'b1;
    wait_drained();
    logging = 1'b0;
    foreach (take_log[k]) begin
      if (take_log[k] != start + k + ((k >= 10) ? PERF_LATENCY - 10 : 0))
        tb_fail($sformatf(
                "contention load %0d taken in cycle %0d, planned %0d",
                k,
                take_log[k],
                start + k + ((k >= 10) ? PERF_LATENCY - 10 : 0)
                ));
    end
    $display("PERF contention_shared_take_to_response %0d", worst_shared_latency);
    $display("PERF contention_last_r_to_response %0d", worst_global_after_r);
    $display("PERF contention_worst_take_to_response %0d", worst_latency);
  endtask

  task automatic test_perf_targets();
    knobs_fixed(PERF_LATENCY);
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 512);
    clear_counters();
    hazards_excluded = 1'b1;
    stream_line      = GLOBAL_A >> 4;
    throughput_streams();
    latency_targets();
    contention();
  endtask

  // A zero-mask load, a shared load and the last R of a global load complete
  // in one cycle, and are answered in that order in the three cycles after.
  localparam int MEET_LATENCY = 3;

  task automatic three_completions();
    int unsigned addresses  [NUM_LANES];
    request_t    zero_load;
    request_t    near_load;
    request_t    far_load;
    longint      zero_delay;
    longint      start;
    int          tags       [        3];

    knobs_fixed(MEET_LATENCY);
    foreach (addresses[lane]) addresses[lane] = shared_address(WINDOW_A, 5, lane);
    zero_load = shaped(1'b0, 0, addresses);
    send_alone(zero_load);
    zero_delay = perf_take_to_response - 1;

    near_load  = shaped(1'b0, 32'hFFFF, addresses);
    foreach (addresses[lane]) addresses[lane] = 16 * stream_line + lane;
    stream_line++;
    far_load = shaped(1'b0, 32'hFFFF, addresses);
    tags     = '{random_below(32), 0, 0};
    tags[1]  = (tags[0] + 1 + random_below(30)) % 32;
    tags[2]  = (tags[1] + 1) % 32;
    if (tags[2] == tags[0]) tags[2] = (tags[2] + 1) % 32;
    zero_load.tag      = tags[0];
    near_load.tag      = tags[1];
    far_load.tag       = tags[2];

    start              = cycle + 8;
    far_load.at_cycle  = start;
    near_load.at_cycle = start + MEET_LATENCY;
    zero_load.at_cycle = start + MEET_LATENCY + SHARED_WRITE_STAGE + 1 - zero_delay;
    if (zero_load.at_cycle <= near_load.at_cycle) begin
      tb_fail($sformatf("a zero_load-mask load completes %0d cycles after its take", zero_delay));
      return;
    end
    response_log.delete();
    send(far_load);
    send(near_load);
    send(zero_load);
    wait_drained();
    if (response_log.size() != 3) begin
      tb_fail($sformatf("%0d responses logged of 3", response_log.size()));
      return;
    end
    $display("NOTE three completions: tags %0d %0d %0d answered in cycles %0d %0d %0d",
             response_log[0].tag, response_log[1].tag, response_log[2].tag, response_log[0].cycle,
             response_log[1].cycle, response_log[2].cycle);
    for (int k = 0; k < 3; k++) begin
      longint expected_cycle;
      expected_cycle = near_load.at_cycle + SHARED_WRITE_STAGE + 2 + k;
      if (response_log[k].tag != tags[k] || response_log[k].cycle != expected_cycle)
        tb_fail($sformatf(
                "three completions in one cycle: response %0d is tag %0d in cycle %0d, expected tag %0d in cycle %0d",
                k,
                response_log[k].tag,
                response_log[k].cycle,
                tags[k],
                expected_cycle
                ));
    end
  endtask

  task automatic test_latency_contention();
    knobs_fixed(PERF_LATENCY);
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 16);
    stream_line = GLOBAL_B >> 4;
    for (int round = 0; round < 4; round++) contention();
    for (int round = 0; round < 8; round++) three_completions();
  endtask

  // ---------------------------------------------------------------------------
  // Cycle trace of the directed timing tests
  // ---------------------------------------------------------------------------
  bit   tracing;
  logic idle_trace   [int];
  logic irq_trace    [int];
  logic ready_trace  [int];
  int   ar_fires     [  $];
  int   aw_fires     [  $];
  int   r_fires      [  $];
  int   r_fire_ids   [  $];
  int   b_fires      [  $];
  int   stray_r_fires[  $];
  int   stray_b_fires[  $];

  initial tracing = 1'b0;

  always @(posedge clk) begin
    if (tracing && rst_n) begin
      idle_trace[cycle]  = idle;
      irq_trace[cycle]   = irq;
      ready_trace[cycle] = lsu_req_ready;
      if (axi_arvalid === 1'b1 && axi_arready) ar_fires.push_back(cycle);
      if (axi_awvalid === 1'b1 && axi_awready) aw_fires.push_back(cycle);
      if (axi_rvalid && axi_rready === 1'b1) begin
        if (axi_r_stray) begin
          stray_r_fires.push_back(cycle);
        end else begin
          r_fires.push_back(cycle);
          r_fire_ids.push_back(int'(axi_rid));
        end
      end
      if (axi_bvalid && axi_bready === 1'b1) begin
        if (axi_b_stray) stray_b_fires.push_back(cycle);
        else b_fires.push_back(cycle);
      end
    end
  end

  function automatic void start_trace();
    idle_trace.delete();
    irq_trace.delete();
    ready_trace.delete();
    ar_fires.delete();
    aw_fires.delete();
    r_fires.delete();
    r_fire_ids.delete();
    b_fires.delete();
    stray_r_fires.delete();
    stray_b_fires.delete();
    tracing = 1'b1;
  endfunction

  function automatic void stop_trace();
    tracing = 1'b0;
  endfunction

  function automatic void check_level(string what, string name, ref logic trace[int],
                                      input int first, input int last, input logic value);
    for (int c = first; c <= last; c++) begin
      if (!trace.exists(c)) tb_fail($sformatf("%s: %s not traced in cycle %0d", what, name, c));
      else if (trace[c] !== value)
        tb_fail($sformatf("%s: %s %b in cycle %0d, expected %b", what, name, trace[c], c, value));
    end
  endfunction

  function automatic string cycle_list(int cycles[$]);
    string text;
    text = "";
    foreach (cycles[k]) text = {text, (k > 0) ? " " : "", $sformatf("%0d", cycles[k])};
    return (cycles.size() == 0) ? "none" : text;
  endfunction

  function automatic void check_fires(string what, string name, int seen[$], int expected[$]);
    bit same;
    same = seen.size() == expected.size();
    foreach (expected[k]) if (same && seen[k] != expected[k]) same = 1'b0;
    if (!same)
      tb_fail($sformatf(
              "%s: %s taken in cycles %s, expected %s",
              what,
              name,
              cycle_list(seen),
              cycle_list(expected)
              ));
  endfunction

  function automatic apb_data_t error_info(request_t request);
    return (1 << 31) | ((request.warp & 31) << 24) | (request.pc & 32'hFF_FFFF);
  endfunction

  function automatic request_t line_store(int unsigned line, int unsigned warp, int unsigned pc);
    int unsigned addresses[NUM_LANES];
    request_t    request;
    foreach (addresses[lane]) addresses[lane] = 16 * line + random_below(16);
    request      = shaped(1'b1, 32'hFFFF, addresses);
    request.warp = warp;
    request.pc   = pc;
    return request;
  endfunction

  function automatic request_t line_load(int unsigned line);
    int unsigned addresses[NUM_LANES];
    foreach (addresses[lane]) addresses[lane] = 16 * line + random_below(16);
    return shaped(1'b0, random_mask(), addresses);
  endfunction

  // ---------------------------------------------------------------------------
  // Test: review_stray_same_cycle
  // ---------------------------------------------------------------------------
  // Checks STATUS, ERR_COUNT and irq after a dropped response, then clears
  // PROTO_ERR
  task automatic check_dropped(string what, bit irq_enabled, int unsigned failures);
    apb_data_t status;
    wait_cycles(4);
    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_PROTO_ERR] !== 1'b1)
      tb_fail($sformatf("%s: STATUS.PROTO_ERR not set", what));
    if (status[STATUS_BIT_WRITE_ERR] !== 1'b0) tb_fail($sformatf("%s: STATUS.WRITE_ERR set", what));
    @(posedge clk);
    if (irq !== irq_enabled) tb_fail($sformatf("%s: irq %b, expected %b", what, irq, irq_enabled));
    apb.read_check(ADDR_ERR_COUNT, failures, '1, {what, ": ERR_COUNT"});
    apb.write(ADDR_STATUS, 1 << STATUS_BIT_PROTO_ERR);
    wait_cycles(2);
    if (irq !== 1'b0) tb_fail($sformatf("%s: irq high after PROTO_ERR was cleared", what));
  endtask

  task automatic test_review_stray_same_cycle();
    int unsigned line;
    string       what;

    // Every real response answers OKAY
    knobs_fixed(1);
    u_axi.vary_okay = 1'b0;
    open_window(WINDOW_A);
    errors_expected = 1'b1;
    for (int round = 0; round < 8; round++) begin
      bit irq_enabled;
      irq_enabled = round % 2 == 0;
      write_ctrl((ctrl_value & ~32'h6) | (irq_enabled ? 32'h6 : 32'h0));
      line = (GLOBAL_A >> 4) + 1200 + 2 * round;

      // Stray R in the cycle its AR transfers, real R in the next
      what = $sformatf("round %0d: R with the ID of the AR of its cycle", round);
      u_axi.hold_ar = 1'b1;
      send(line_load(line));
      wait_address(1'b0);
      wait_cycles(2);
      start_trace();
      u_axi.inject_r_with_ar();
      while (u_axi.stray_r_with_ar > 0) @(posedge clk);
      u_axi.hold_ar = 1'b0;
      wait_drained(400);
      stop_trace();
      $display("NOTE %s: AR in %s, stray R in %s, real R in %s", what, cycle_list(ar_fires),
               cycle_list(stray_r_fires), cycle_list(r_fires));
      if (ar_fires.size() != 1) begin
        tb_fail($sformatf("%s: AR taken in cycles %s", what, cycle_list(ar_fires)));
      end else begin
        check_fires(what, "stray R", stray_r_fires, '{ar_fires[0]});
        check_fires(what, "real R", r_fires, '{ar_fires[0] + 1});
      end
      check_dropped(what, irq_enabled, 0);

      // Stray B with an error code in the cycle its AW transfers, real B next
      what = $sformatf("round %0d: B in the cycle of the AW of its write", round);
      u_axi.hold_aw = 1'b1;
      u_axi.hold_w  = round >= 4;
      send(line_store(line + 1, round, 32'h10_0000 + round));
      wait_address(1'b1);
      wait_cycles(2);
      start_trace();
      u_axi.inject_b_with_aw((round % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR);
      while (u_axi.stray_b_with_aw > 0) @(posedge clk);
      u_axi.hold_aw = 1'b0;
      u_axi.hold_w  = 1'b0;
      wait_drained(400);
      stop_trace();
      $display("NOTE %s: AW in %s, stray B in %s, real B in %s", what, cycle_list(aw_fires),
               cycle_list(stray_b_fires), cycle_list(b_fires));
      if (aw_fires.size() != 1) begin
        tb_fail($sformatf("%s: AW taken in cycles %s", what, cycle_list(aw_fires)));
      end else begin
        check_fires(what, "stray B", stray_b_fires, '{aw_fires[0]});
        check_fires(what, "real B", b_fires, '{aw_fires[0] + 1});
      end
      check_dropped(what, irq_enabled, 0);

      // The line written reads back through the block
      send_alone(line_load(line + 1));
    end
    write_ctrl(ctrl_value & ~32'h6);
    u_axi.vary_okay = 1'b1;
    errors_expected = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: review_error_timing
  // ---------------------------------------------------------------------------
  // Bs are held to a planned cycle this long after the first take
  localparam int B_PLAN_DELAY = 24;

  int unsigned bad_lines[$];

  // Every third line answers DECERR with mixed set, the others SLVERR
  task automatic poison_bad_lines(int count, bit mixed = 1'b1);
    bad_lines.delete();
    for (int k = 0; k < count; k++) begin
      bad_lines.push_back((GLOBAL_B >> 4) + 300 + 3 * k + random_below(3));
      u_axi.poison_line(bad_lines[k], (mixed && k % 3 == 2) ? POISON_DECERR : POISON_SLVERR);
    end
  endtask

  task automatic clear_bad_lines();
    foreach (bad_lines[k]) u_axi.poison_line(bad_lines[k], POISON_NONE);
    bad_lines.delete();
  endtask

  // Two failing Bs for two lines in cycles t and t+1, STATUS read in t+probe
  // and ERR_COUNT in t+probe+2
  task automatic write_error_timing(int probe, bit irq_enabled);
    request_t  first;
    request_t  second;
    longint    take_at;
    int        b_at;
    apb_data_t count_before;
    apb_data_t status;
    apb_data_t count;
    int        counted;
    string     what;

    what = $sformatf("failing Bs, STATUS read at B plus %0d, IRQ_WRITE_EN %0d", probe, irq_enabled);
    write_ctrl((ctrl_value & ~(1 << CTRL_BIT_IRQ_WRITE)) |
               (irq_enabled ? 1 << CTRL_BIT_IRQ_WRITE : 0));
    wait_drained();
    apb.read(ADDR_ERR_COUNT, count_before);
    first  = line_store(bad_lines[2*probe], 1 + probe, 32'hA0_0000 + random_below(32'h1_0000));
    second = line_store(bad_lines[2*probe+1], 17 + probe, 32'hB0_0000 + random_below(32'h1_0000));
    take_at            = cycle + 6;
    first.at_cycle     = take_at;
    second.at_cycle    = take_at + 1;
    b_at               = int'(take_at) + B_PLAN_DELAY;
    u_axi.b_not_before = b_at;
    start_trace();
    send(first);
    send(second);
    apb.read(ADDR_STATUS, status, b_at + probe);
    apb.read(ADDR_ERR_COUNT, count, b_at + probe + 2);
    wait_drained();
    wait_cycles(8);
    stop_trace();
    u_axi.b_not_before = 0;

    $display("NOTE %s: Bs in cycles %s, STATUS 0x%08h in %0d, ERR_COUNT %0d in %0d", what,
             cycle_list(b_fires), status, b_at + probe, count, b_at + probe + 2);
    check_fires(what, "B", b_fires, '{b_at, b_at + 1});
    if (status[STATUS_BIT_WRITE_ERR] !== (probe >= 2))
      tb_fail($sformatf(
              "%s: STATUS.WRITE_ERR %b, expected %b", what, status[STATUS_BIT_WRITE_ERR], probe >= 2
              ));
    counted = (probe >= 1) ? 2 : 1;
    if (count != count_before + counted)
      tb_fail($sformatf(
              "%s: ERR_COUNT %0d at B plus %0d, expected %0d",
              what,
              count,
              probe + 2,
              count_before + counted
              ));
    check_level(what, "irq", irq_trace, b_at - 4, b_at + 2, 1'b0);
    check_level(what, "irq", irq_trace, b_at + 3, b_at + 8, irq_enabled);
    apb.read_check(ADDR_ERR_LINE, bad_lines[2*probe], '1, {what, ": ERR_LINE"});
    apb.read_check(ADDR_ERR_INFO, error_info(first), '1, {what, ": ERR_INFO"});
    apb.read_check(ADDR_ERR_COUNT, count_before + 2, '1, {what, ": ERR_COUNT"});
    check_error_log(what);
    apb.write(ADDR_STATUS, 1 << STATUS_BIT_WRITE_ERR);
    lsu_model_clear_error_log();
  endtask

  // A stray R or B in cycle s, STATUS read in s+probe
  task automatic stray_timing(bit write, int probe);
    int        stray_at;
    apb_data_t status;
    string     what;

    what = $sformatf("stray %s, STATUS read at its cycle plus %0d", write ? "B" : "R", probe);
    wait_drained();
    stray_at = cycle + 8;
    start_trace();
    if (write) u_axi.inject_b(0, AXI_RESP_OKAY, stray_at);
    else u_axi.inject_r(40 + probe, stray_at);
    apb.read(ADDR_STATUS, status, stray_at + probe);
    wait_cycles(8);
    stop_trace();
    $display("NOTE %s: STATUS 0x%08h in %0d", what, status, stray_at + probe);
    if (write) check_fires(what, "stray B", stray_b_fires, '{stray_at});
    else check_fires(what, "stray R", stray_r_fires, '{stray_at});
    if (status[STATUS_BIT_PROTO_ERR] !== (probe >= 1))
      tb_fail($sformatf(
              "%s: STATUS.PROTO_ERR %b, expected %b", what, status[STATUS_BIT_PROTO_ERR], probe >= 1
              ));
    if (status[STATUS_BIT_WRITE_ERR] !== 1'b0) tb_fail($sformatf("%s: STATUS.WRITE_ERR set", what));
    check_level(what, "irq", irq_trace, stray_at - 4, stray_at + 1, 1'b0);
    check_level(what, "irq", irq_trace, stray_at + 2, stray_at + 6, 1'b1);
    apb.write(ADDR_STATUS, 1 << STATUS_BIT_PROTO_ERR);
    wait_cycles(2);
  endtask

  task automatic test_review_error_timing();
    knobs_fixed(2);
    write_ctrl((1 << CTRL_BIT_IRQ_WRITE) | (1 << CTRL_BIT_IRQ_PROTO));
    open_window(WINDOW_A);
    errors_expected = 1'b1;
    poison_bad_lines(10, 1'b0);
    u_axi.poison_line(bad_lines[8], POISON_DECERR);
    u_axi.poison_line(bad_lines[9], POISON_DECERR);
    for (int probe = 0; probe < 4; probe++) write_error_timing(probe, 1'b1);
    write_error_timing(4, 1'b0);
    for (int probe = 0; probe < 2; probe++) begin
      stray_timing(1'b0, probe);
      stray_timing(1'b1, probe);
    end
    clear_bad_lines();
    write_ctrl(ctrl_value & ~32'h6);
    errors_expected = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: review_w1c_meet
  // ---------------------------------------------------------------------------
  int unsigned logged_line;
  apb_data_t   logged_info;

  // A failing B taken in cycle t and a W1C of STATUS in cycle t+offset. The
  // B is applied in t+1, and a W1C there loses to the set.
  task automatic w1c_meet(string what, int unsigned line, apb_data_t written, int offset);
    request_t  request;
    apb_data_t status;
    longint    take_at;
    int        b_at;
    bit        was_set;
    bit        proto_before;
    bit        expect_set;
    bit        expect_new;
    bit        expect_proto;

    wait_drained();
    apb.read(ADDR_STATUS, status);
    was_set      = status[STATUS_BIT_WRITE_ERR];
    proto_before = status[STATUS_BIT_PROTO_ERR];
    expect_new   = !was_set || (written[STATUS_BIT_WRITE_ERR] && offset <= 0);
    expect_set   = !(written[STATUS_BIT_WRITE_ERR] && offset >= 2);
    expect_proto = proto_before && !written[STATUS_BIT_PROTO_ERR];
    $display("NOTE %s: WRITE_ERR %0d PROTO_ERR %0d before, W1C 0x%0h at B plus %0d", what, was_set,
             proto_before, written, offset);

    request            = line_store(line, random_below(32), random_below(32'h100_0000));
    take_at            = cycle + 6;
    request.at_cycle   = take_at;
    b_at               = int'(take_at) + B_PLAN_DELAY;
    u_axi.b_not_before = b_at;
    start_trace();
    send(request);
    apb.write(ADDR_STATUS, written, 4'hF, b_at + offset);
    if (apb.last_access_cycle != b_at + offset)
      tb_fail($sformatf("%s: W1C in cycle %0d, planned %0d", what, apb.last_access_cycle,
                        b_at + offset));
    wait_drained();
    stop_trace();
    u_axi.b_not_before = 0;
    check_fires(what, "B", b_fires, '{b_at});

    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_WRITE_ERR] !== expect_set)
      tb_fail($sformatf(
              "%s: STATUS.WRITE_ERR %b, expected %b", what, status[STATUS_BIT_WRITE_ERR], expect_set
              ));
    if (status[STATUS_BIT_PROTO_ERR] !== expect_proto)
      tb_fail($sformatf(
              "%s: STATUS.PROTO_ERR %b, expected %b",
              what,
              status[STATUS_BIT_PROTO_ERR],
              expect_proto
              ));
    if (expect_new) begin
      logged_line = line;
      logged_info = error_info(request);
    end
    apb.read_check(ADDR_ERR_LINE, logged_line, '1, {what, ": ERR_LINE"});
    apb.read_check(ADDR_ERR_INFO, logged_info, '1, {what, ": ERR_INFO"});
    apb.read_check(ADDR_ERR_COUNT, lsu_model_write_errors(), '1, {what, ": ERR_COUNT"});
  endtask

  task automatic set_proto_error();
    u_axi.inject_r(50);
    wait_cycles(6);
  endtask

  task automatic clear_write_error();
    apb.write(ADDR_STATUS, 1 << STATUS_BIT_WRITE_ERR);
  endtask

  task automatic test_review_w1c_meet();
    knobs_fixed(2);
    write_ctrl((1 << CTRL_BIT_IRQ_WRITE) | (1 << CTRL_BIT_IRQ_PROTO));
    open_window(WINDOW_A);
    errors_expected = 1'b1;
    poison_bad_lines(9);

    // WRITE_ERR clear with an old line logged, PROTO_ERR set
    send_alone(line_store(bad_lines[0], 5, 32'h00_1234));
    logged_line = bad_lines[0];
    logged_info = (1 << 31) | (5 << 24) | 32'h00_1234;
    clear_write_error();
    set_proto_error();
    w1c_meet("W1C 0x6 in the apply cycle, WRITE_ERR clear", bad_lines[1], 32'h6, 1);
    w1c_meet("W1C of WRITE_ERR in the apply cycle of a second failing B", bad_lines[2], 32'h2, 1);

    // The cycles on either side
    clear_write_error();
    set_proto_error();
    w1c_meet("W1C 0x6 in the cycle of the B, WRITE_ERR clear", bad_lines[3], 32'h6, 0);
    clear_write_error();
    set_proto_error();
    w1c_meet("W1C 0x6 after the apply cycle, WRITE_ERR clear", bad_lines[4], 32'h6, 2);
    send_alone(line_store(bad_lines[5], 9, 32'h00_5678));
    logged_line = bad_lines[5];
    logged_info = (1 << 31) | (9 << 24) | 32'h00_5678;
    w1c_meet("W1C of WRITE_ERR in the cycle of the B, WRITE_ERR set", bad_lines[6], 32'h2, 0);
    w1c_meet("W1C of WRITE_ERR after the apply cycle, WRITE_ERR set", bad_lines[7], 32'h2, 2);
    set_proto_error();
    w1c_meet("W1C of PROTO_ERR alone in the apply cycle", bad_lines[8], 32'h4, 1);

    clear_bad_lines();
    apb.write(ADDR_STATUS, 32'h6);
    write_ctrl(ctrl_value & ~32'h6);
    errors_expected = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: review_stray_error_b
  // ---------------------------------------------------------------------------
  task automatic stray_error_b(string what, int id, logic [1:0] resp, bit outstanding,
                               bit irq_proto);
    apb_data_t line_before;
    apb_data_t info_before;
    apb_data_t count_before;
    apb_data_t status;

    write_ctrl((1 << CTRL_BIT_SMEM_EN) | (1 << CTRL_BIT_IRQ_WRITE) |
               (irq_proto ? 1 << CTRL_BIT_IRQ_PROTO : 0));
    wait_drained();
    apb.read(ADDR_ERR_LINE, line_before);
    apb.read(ADDR_ERR_INFO, info_before);
    apb.read(ADDR_ERR_COUNT, count_before);
    start_trace();
    if (outstanding) begin
      knobs_fixed(80);
      send(line_store((GLOBAL_A >> 4) + 1500 + random_below(64), 3, 32'h33_0000));
      wait_address(1'b1);
      wait_cycles(4);
      if (u_axi.writes_out != 1) tb_fail($sformatf("%s: no write outstanding", what));
    end
    u_axi.inject_b(id, resp);
    wait_cycles(8);
    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_PROTO_ERR] !== 1'b1)
      tb_fail($sformatf("%s: STATUS.PROTO_ERR not set", what));
    if (status[STATUS_BIT_WRITE_ERR] !== 1'b0) tb_fail($sformatf("%s: STATUS.WRITE_ERR set", what));
    @(posedge clk);
    if (irq !== irq_proto) tb_fail($sformatf("%s: irq %b, expected %b", what, irq, irq_proto));
    if (outstanding) begin
      if (u_axi.writes_out != 1) tb_fail($sformatf("%s: write answered early", what));
      wait_drained();
      apb.read(ADDR_STATUS, status);
      if (status[STATUS_BIT_WRITE_ERR] !== 1'b0)
        tb_fail($sformatf("%s: STATUS.WRITE_ERR set after the real B", what));
      knobs_fixed(2);
    end
    stop_trace();
    if (b_fires.size() != int'(outstanding))
      tb_fail($sformatf("%s: real B taken in cycles %s", what, cycle_list(b_fires)));
    if (stray_b_fires.size() != 1)
      tb_fail($sformatf("%s: stray B taken in cycles %s", what, cycle_list(stray_b_fires)));
    apb.read_check(ADDR_ERR_LINE, line_before, '1, {what, ": ERR_LINE"});
    apb.read_check(ADDR_ERR_INFO, info_before, '1, {what, ": ERR_INFO"});
    apb.read_check(ADDR_ERR_COUNT, count_before, '1, {what, ": ERR_COUNT"});
    apb.write(ADDR_STATUS, 1 << STATUS_BIT_PROTO_ERR);
    wait_cycles(2);
    if (irq !== 1'b0) tb_fail($sformatf("%s: irq high after the clear", what));
  endtask

  task automatic test_review_stray_error_b();
    logic [1:0] codes[2];

    knobs_fixed(2);
    open_window(WINDOW_A);
    errors_expected = 1'b1;
    poison_bad_lines(1);

    // A failing write logs its line, then WRITE_ERR is cleared so that the
    // next failing B would log again
    send_alone(line_store(bad_lines[0], 11, 32'h0B_EEF0));
    check_error_log("failing write ahead of the strays");
    clear_write_error();
    wait_cycles(2);
    if (irq !== 1'b0) tb_fail("irq high after WRITE_ERR was cleared");

    codes = '{AXI_RESP_SLVERR, AXI_RESP_DECERR};
    for (int round = 0; round < 2; round++) begin
      foreach (codes[k]) begin
        string code;
        code = (codes[k] == AXI_RESP_SLVERR) ? "SLVERR" : "DECERR";
        stray_error_b($sformatf("B %s with no write outstanding", code), 0, codes[k], 1'b0,
                      round == 0);
        stray_error_b($sformatf("B %s with ID 5 and no write outstanding", code), 5, codes[k],
                      1'b0, round == 1);
        stray_error_b($sformatf("B %s with ID 1 while a write is outstanding", code), 1, codes[k],
                      1'b1, round == 0);
        stray_error_b($sformatf("B %s with ID 63 while a write is outstanding", code), 63,
                      codes[k], 1'b1, round == 1);
      end
    end
    check_error_log("after the strays");
    clear_bad_lines();
    write_ctrl(ctrl_value & ~32'h6);
    errors_expected = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: review_idle_shared_store
  // ---------------------------------------------------------------------------
  // Idle around a store taken in a planned cycle T with nothing in flight
  localparam int IDLE_TRACE_AFTER = 10;

  task automatic idle_store(string what, request_t request, int kind);
    int take_at;

    wait_drained();
    wait_cycles(4);
    take_at          = cycle + 4;
    request.at_cycle = take_at;
    start_trace();
    send(request);
    wait_drained();
    wait_cycles(IDLE_TRACE_AFTER + 2);
    stop_trace();
    if (last_take != take_at) begin
      tb_fail($sformatf("%s: taken in cycle %0d, planned %0d", what, last_take, take_at));
      return;
    end
    check_level(what, "idle", idle_trace, take_at - 2, take_at, 1'b1);
    case (kind)
      0: begin
        // One shared pass: low in T+1 to T+3
        check_level(what, "idle", idle_trace, take_at + 1, take_at + 3, 1'b0);
        check_level(what, "idle", idle_trace, take_at + 4, take_at + 4 + IDLE_TRACE_AFTER, 1'b1);
      end
      1: begin
        // Zero mask: high from T+2 at the latest
        check_level(what, "idle", idle_trace, take_at + 2, take_at + 2 + IDLE_TRACE_AFTER, 1'b1);
      end
      default: begin
        // One global line: low until the cycle after its B
        if (b_fires.size() != 1) begin
          tb_fail($sformatf("%s: B taken in cycles %s", what, cycle_list(b_fires)));
          return;
        end
        check_level(what, "idle", idle_trace, take_at + 1, b_fires[0] + 1, 1'b0);
        check_level(what, "idle", idle_trace, b_fires[0] + 2, b_fires[0] + 2 + IDLE_TRACE_AFTER,
                    1'b1);
      end
    endcase
  endtask

  task automatic test_review_idle_shared_store();
    int unsigned addresses[NUM_LANES];
    int unsigned row;

    knobs_fixed(10);
    open_window(WINDOW_A);
    for (int round = 0; round < 6; round++) begin
      // One pass: every bank at most one row, lanes on one word now and then
      row = random_below(512);
      foreach (addresses[lane]) begin
        case (round % 3)
          0:       addresses[lane] = shared_address(WINDOW_A, row, lane);
          1:       addresses[lane] = shared_address(WINDOW_A, random_below(512), lane);
          default: addresses[lane] = shared_address(WINDOW_A, row, 7);
        endcase
      end
      idle_store($sformatf("round %0d: one-pass shared store", round),
                 shaped(1'b1, (round % 2) ? random_mask() : 32'hFFFF, addresses), 0);

      // Zero mask, shared and global addresses
      idle_store($sformatf("round %0d: zero-mask store", round), shaped(1'b1, 0, addresses), 1);
      foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 16 * (2000 + round) + lane;
      idle_store($sformatf("round %0d: zero-mask global store", round), shaped(1'b1, 0, addresses
                 ), 1);

      // One global line
      foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 16 * (2100 + round) + random_below(16);
      idle_store($sformatf("round %0d: one-line global store", round),
                 shaped(1'b1, random_mask(), addresses), 2);
    end

    // The global store again at other latencies
    for (int latency = 1; latency <= 4; latency++) begin
      knobs_fixed(latency * 7);
      foreach (addresses[lane]) addresses[lane] = GLOBAL_A + 16 * (2200 + latency) + lane;
      idle_store($sformatf("one-line global store at latency %0d", latency * 7),
                 shaped(1'b1, 32'hFFFF, addresses), 2);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test: review_throughput_latency
  // ---------------------------------------------------------------------------
  localparam int RATE_REQUESTS = 4000;
  localparam real RATE_MARGIN = 0.02;

  // Requests per cycle over the last three quarters of a stream of one-line
  // requests, against the limits of the tags and tables
  task automatic rate_run(string name, bit store, int latency);
    request_t requests[$];
    real      formula;
    real      rate;
    real      whole;
    int       start;
    int       first;
    int       last;
    int       low_cycles;

    wait_drained();
    knobs_fixed(latency);
    if (store) formula = 16.0 / (latency + 3);
    else begin
      formula = 32.0 / (latency + 7);
      if (64.0 / (latency + 3) < formula) formula = 64.0 / (latency + 3);
    end
    if (formula > 1.0) formula = 1.0;

    repeat (RATE_REQUESTS) requests.push_back(lines_request(store, 1));
    take_log.delete();
    u_core.hold = 1'b1;
    foreach (requests[k]) send(requests[k]);
    @(posedge clk);
    start_trace();
    logging     = 1'b1;
    u_core.hold = 1'b0;
    wait_drained(RATE_REQUESTS * 8);
    logging = 1'b0;
    stop_trace();
    if (take_log.size() != RATE_REQUESTS) begin
      tb_fail($sformatf("%s: %0d takes logged of %0d", name, take_log.size(), RATE_REQUESTS));
      return;
    end

    start      = int'(take_log[0]);
    first      = int'(take_log[RATE_REQUESTS/4]);
    last       = int'(take_log[RATE_REQUESTS-1]);
    rate       = real'(RATE_REQUESTS - 1 - RATE_REQUESTS / 4) / real'(last - first);
    whole      = real'(RATE_REQUESTS - 1) / real'(last - start);
    low_cycles = 0;
    for (int c = first; c <= last; c++) if (ready_trace.exists(c) && ready_trace[c] !== 1'b1)
      low_cycles++;
    $display("PERF %s %0.4f", name, rate);
    $display("PERF %s_whole_run %0.4f", name, whole);
    $display("PERF %s_ready_low_cycles %0d", name, low_cycles);
    $display("NOTE %s formula %0.4f per cycle at latency %0d", name, formula, latency);
    if (rate < formula * (1.0 - RATE_MARGIN))
      tb_fail($sformatf(
              "%s: %0.4f requests per cycle at latency %0d, formula %0.4f", name, rate, latency,
              formula));
    if (formula >= 1.0 && low_cycles > 0)
      tb_fail($sformatf(
              "%s: lsu_req_ready low in %0d cycles of the steady state", name, low_cycles));
  endtask

  task automatic test_review_throughput_latency();
    open_window(WINDOW_A);
    clear_counters();
    hazards_excluded = 1'b1;
    stream_line      = (GLOBAL_B >> 4) + 4096;
    rate_run("review_load_rate_lr25", 1'b0, 25);
    rate_run("review_load_rate_lr40", 1'b0, 40);
    rate_run("review_store_rate_lb13", 1'b1, 13);
    rate_run("review_store_rate_lb30", 1'b1, 30);
  endtask

  // ---------------------------------------------------------------------------
  // Test: review_multi_line_rate
  // ---------------------------------------------------------------------------
  localparam int LINE_RATE_LATENCY = 10;

  // Every address of a run of requests transfers in consecutive cycles
  task automatic address_run(string what, bit store, request_t requests[$]);
    int unsigned lines [$];
    int          expected;
    int          fires [$];

    expected = 0;
    foreach (requests[k]) begin
      global_lines(requests[k], window_now(), lines);
      expected += lines.size();
    end
    wait_drained();
    u_core.hold = 1'b1;
    foreach (requests[k]) send(requests[k]);
    @(posedge clk);
    start_trace();
    u_core.hold = 1'b0;
    wait_drained();
    stop_trace();
    if (store) fires = aw_fires;
    else fires = ar_fires;
    $display("NOTE %s: %s in cycles %s", what, store ? "AW" : "AR", cycle_list(fires));
    if (fires.size() != expected) begin
      tb_fail($sformatf("%s: %0d addresses, expected %0d", what, fires.size(), expected));
      return;
    end
    for (int k = 1; k < fires.size(); k++) begin
      if (fires[k] != fires[k-1] + 1)
        tb_fail($sformatf(
                "%s: address %0d in cycle %0d, %0d cycles after the one before",
                what,
                k,
                fires[k],
                fires[k] - fires[k-1]
                ));
    end
  endtask

  function automatic request_t four_lines(bit store, int unsigned first, int order);
    int unsigned addresses[NUM_LANES];
    foreach (addresses[lane]) begin
      case (order % 3)
        0:       addresses[lane] = 16 * (first + lane % 4) + random_below(16);
        1:       addresses[lane] = 16 * (first + lane / 4) + random_below(16);
        default: addresses[lane] = 16 * (first + (lane * 7 + order) % 4) + lane;
      endcase
    end
    return shaped(store, 32'hFFFF, addresses);
  endfunction

  task automatic test_review_multi_line_rate();
    request_t    requests[$];
    int unsigned line;

    knobs_fixed(LINE_RATE_LATENCY);
    open_window(WINDOW_A);
    hazards_excluded = 1'b1;
    line             = (GLOBAL_A >> 4) + 3000;
    for (int round = 0; round < 6; round++) begin
      requests = '{four_lines(1'b0, line, round)};
      address_run($sformatf("4-line load %0d", round), 1'b0, requests);
      line += 4;
    end
    requests.delete();
    for (int k = 0; k < 8; k++) begin
      requests.push_back(four_lines(1'b0, line, k));
      line += 4;
    end
    address_run("8 four-line loads", 1'b0, requests);
    requests.delete();
    for (int k = 0; k < 48; k++) requests.push_back(line_load(line++));
    address_run("48 one-line loads", 1'b0, requests);

    for (int round = 0; round < 3; round++) begin
      requests = '{four_lines(1'b1, line, round)};
      address_run($sformatf("4-line store %0d", round), 1'b1, requests);
      line += 4;
    end
    requests.delete();
    for (int k = 0; k < 12; k++) requests.push_back(line_store(line++, k, k));
    address_run("12 one-line stores", 1'b1, requests);
  endtask

  // ---------------------------------------------------------------------------
  // Test: model_stray_r_after_r
  // ---------------------------------------------------------------------------
  int unsigned stray_line;

  // Loads of 16 lines each keep every read ID up to the followed one in use.
  // The stray R repeats the ID of the real R taken in the cycle before it,
  // while that entry is still held.
  task automatic stray_after_r(string what, int id, logic [1:0] resp, bit irq_enabled);
    int unsigned addresses       [NUM_LANES];
    int          load_count;
    longint      answered_before;
    longint      errors_before;
    int          real_at;
    int          stray_at;

    write_ctrl((ctrl_value & ~(1 << CTRL_BIT_IRQ_PROTO)) |
               (irq_enabled ? 1 << CTRL_BIT_IRQ_PROTO : 0));
    wait_drained();
    answered_before = responses;
    errors_before   = error_responses;
    load_count      = (id / 16 + 2 > 4) ? 4 : id / 16 + 2;
    start_trace();
    u_axi.inject_r_after_r(id, resp);
    for (int k = 0; k < load_count; k++) begin
      foreach (addresses[lane])
      addresses[lane] = 16 * (stray_line + 16 * k + lane) + random_below(16);
      send(shaped(1'b0, 32'hFFFF, addresses));
    end
    stray_line += 16 * load_count;
    wait_drained();
    wait_cycles(8);
    stop_trace();

    real_at = -1;
    foreach (r_fire_ids[k]) if (r_fire_ids[k] == id && real_at < 0) real_at = r_fires[k];
    $display("NOTE %s: real R in %0d, stray R in %s, %0d loads", what, real_at,
             cycle_list(stray_r_fires), load_count);
    if (real_at < 0) begin
      tb_fail($sformatf("%s: no R with ID %0d taken", what, id));
      return;
    end
    stray_at = real_at + 1;
    check_fires(what, "stray R", stray_r_fires, '{stray_at});
    if (responses - answered_before != load_count)
      tb_fail($sformatf("%s: %0d responses for %0d loads", what, responses - answered_before,
                        load_count));
    if (error_responses != errors_before)
      tb_fail($sformatf("%s: %0d responses with an error", what, error_responses - errors_before));
    check_level(what, "irq", irq_trace, stray_at - 4, stray_at + 1, 1'b0);
    check_level(what, "irq", irq_trace, stray_at + 2, stray_at + 6, irq_enabled);
    check_dropped(what, irq_enabled, 0);
  endtask

  task automatic test_model_stray_r_after_r();
    int          ids  [$];
    logic  [1:0] codes[3];
    string       names[3];

    knobs_calm();
    u_axi.latency_min = 70;
    u_axi.latency_max = 90;
    errors_expected   = 1'b1;
    stray_line        = (GLOBAL_B >> 4) + 4000;
    ids               = '{0, 1, 2, 7, 15, 16, 30, 31, 32, 47, 62, 63};
    repeat (4) ids.push_back(random_below(64));
    codes = '{AXI_RESP_SLVERR, AXI_RESP_OKAY, AXI_RESP_DECERR};
    names = '{"SLVERR", "OKAY", "DECERR"};
    foreach (ids[k]) begin
      u_core.rsp_ready_pct = (k % 4 == 3) ? 50 : 100;
      stray_after_r($sformatf("stray R %s after the R of ID %0d", names[k%3], ids[k]), ids[k],
                    codes[k%3], k % 2 == 0);
    end
    u_core.rsp_ready_pct = 100;
    write_ctrl(ctrl_value & ~32'h6);
    errors_expected = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: model_stray_b_after_b
  // ---------------------------------------------------------------------------
  // The first store has its AW and W transferred and its B held back. The
  // second store is then held at AW, at W too when asked, and a load of its
  // line waits behind it. The B of the first store is taken in cycle c and a
  // stray B in c+1, when no write whose AW transferred is unanswered.
  task automatic stray_after_b(string what, int unsigned first_line, int unsigned second_line,
                               logic [1:0] resp, bit hold_data, bit irq_enabled);
    int unsigned addresses    [NUM_LANES];
    request_t    first;
    apb_data_t   line_before;
    apb_data_t   info_before;
    apb_data_t   count_before;
    apb_data_t   status;
    bit          first_fails;
    longint      aw_before;
    longint      w_before;
    int          waited;
    int          stray_at;

    write_ctrl((ctrl_value & ~32'h6) | (irq_enabled ? 1 << CTRL_BIT_IRQ_PROTO : 0));
    wait_drained();
    apb.read(ADDR_ERR_LINE, line_before);
    apb.read(ADDR_ERR_INFO, info_before);
    apb.read(ADDR_ERR_COUNT, count_before);
    first_fails        = u_axi.poison.exists(first_line);

    // First store up to its B
    u_axi.b_not_before = cycle + 100_000;
    aw_before          = u_axi.aw_count;
    w_before           = u_axi.w_count;
    first              = line_store(first_line, 4, 32'h44_0000 + random_below(32'h1_0000));
    send(first);
    waited = 0;
    while ((u_axi.aw_count == aw_before || u_axi.w_count == w_before) && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (waited >= 100) tb_fail($sformatf("%s: first store not sent", what));

    // Second store and a load of its line
    u_axi.hold_aw = 1'b1;
    u_axi.hold_w  = hold_data;
    foreach (addresses[lane]) addresses[lane] = 16 * second_line + lane;
    send(shaped(1'b1, 32'hFFFF, addresses));
    foreach (addresses[lane]) addresses[lane] = 16 * second_line + 15 - lane;
    send(shaped(1'b0, 32'hFFFF, addresses));
    wait_address(1'b1);
    ar_lines.delete();
    start_trace();
    wait_cycles(4);
    if (u_axi.early_data.size() != int'(!hold_data))
      tb_fail($sformatf("%s: %0d W ahead of their AW", what, u_axi.early_data.size()));

    // Real B of the first store, stray B right behind it
    u_axi.inject_b_after_b(resp);
    u_axi.b_not_before = cycle + 2;
    wait_cycles(24);
    $display("NOTE %s: real B in %s, stray B in %s", what, cycle_list(b_fires),
             cycle_list(stray_b_fires));
    if (b_fires.size() != 1) begin
      tb_fail($sformatf("%s: real B taken in cycles %s", what, cycle_list(b_fires)));
      stray_at = cycle - 20;
    end else begin
      stray_at = b_fires[0] + 1;
      check_fires(what, "stray B", stray_b_fires, '{stray_at});
    end
    if (u_axi.aw_count != aw_before + 1) tb_fail($sformatf("%s: held AW transferred", what));
    foreach (ar_lines[k]) begin
      if (ar_lines[k] == second_line)
        tb_fail($sformatf("%s: read of the held store's line raised", what));
    end
    check_level(what, "idle", idle_trace, stray_at - 2, stray_at + 16, 1'b0);
    check_level(what, "irq", irq_trace, stray_at - 4, stray_at + 1, 1'b0);
    check_level(what, "irq", irq_trace, stray_at + 2, stray_at + 16, irq_enabled);
    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_PROTO_ERR] !== 1'b1)
      tb_fail($sformatf("%s: STATUS.PROTO_ERR not set", what));
    if (status[STATUS_BIT_WRITE_ERR] !== first_fails)
      tb_fail($sformatf("%s: STATUS.WRITE_ERR %b, expected %b", what,
                        status[STATUS_BIT_WRITE_ERR], first_fails));
    if (first_fails) begin
      line_before = first_line;
      info_before = error_info(first);
    end
    apb.read_check(ADDR_ERR_LINE, line_before, '1, {what, ": ERR_LINE"});
    apb.read_check(ADDR_ERR_INFO, info_before, '1, {what, ": ERR_INFO"});
    apb.read_check(ADDR_ERR_COUNT, count_before + first_fails, '1, {what, ": ERR_COUNT"});
    apb.write(ADDR_STATUS, 1 << STATUS_BIT_PROTO_ERR);
    wait_cycles(2);
    if (irq !== 1'b0) tb_fail($sformatf("%s: irq high after PROTO_ERR was cleared", what));

    // The second store answered by its own B, and the load behind it
    u_axi.hold_aw = 1'b0;
    u_axi.hold_w  = 1'b0;
    wait_drained();
    wait_cycles(4);
    stop_trace();
    $display("NOTE %s: AW in %s, real B in %s, AR in %s", what, cycle_list(aw_fires),
             cycle_list(b_fires), cycle_list(ar_fires));
    if (b_fires.size() != 2 || stray_b_fires.size() != 1 || aw_fires.size() != 1) begin
      tb_fail($sformatf("%s: AW in %s, real B in %s, stray B in %s", what, cycle_list(aw_fires),
                        cycle_list(b_fires), cycle_list(stray_b_fires)));
    end else if (ar_fires.size() != 1 || ar_fires[0] < b_fires[1] + 3) begin
      tb_fail($sformatf("%s: load AR in %s with the store's B in %0d", what,
                        cycle_list(ar_fires), b_fires[1]));
    end
    apb.read(ADDR_STATUS, status);
    if (status[STATUS_BIT_PROTO_ERR] !== 1'b0)
      tb_fail($sformatf("%s: STATUS.PROTO_ERR set by the second store's B", what));
    if (status[STATUS_BIT_WRITE_ERR] !== first_fails)
      tb_fail($sformatf("%s: STATUS.WRITE_ERR %b after the second store, expected %b", what,
                        status[STATUS_BIT_WRITE_ERR], first_fails));
    apb.read_check(ADDR_ERR_LINE, line_before, '1, {what, ": ERR_LINE at the end"});
    apb.read_check(ADDR_ERR_INFO, info_before, '1, {what, ": ERR_INFO at the end"});
    apb.read_check(ADDR_ERR_COUNT, count_before + first_fails, '1, {what, ": ERR_COUNT at the end"
                   });
    if (first_fails) begin
      clear_write_error();
      lsu_model_clear_error_log();
    end
  endtask

  task automatic test_model_stray_b_after_b();
    logic        [1:0] codes[4];
    string             names[4];
    int unsigned       line;

    knobs_fixed(3);
    errors_expected = 1'b1;
    codes           = '{AXI_RESP_SLVERR, AXI_RESP_OKAY, AXI_RESP_SLVERR, AXI_RESP_DECERR};
    names           = '{"SLVERR", "OKAY", "SLVERR", "DECERR"};
    line            = (GLOBAL_B >> 4) + 5000;
    for (int round = 0; round < 8; round++) begin
      bit    first_fails;
      bit    same_line;
      string what;
      first_fails = round % 4 == 0;
      same_line   = round % 3 == 2;
      what        = $sformatf(
          "round %0d: stray B %s after the first store's B%s%s%s",
          round,
          names[round%4],
          first_fails ? ", first store failing" : "",
          same_line ? ", one line" : "",
          (round % 2) ? ", W held" : ""
      );
      if (first_fails) u_axi.poison_line(line, POISON_SLVERR);
      stray_after_b(what, line, same_line ? line : line + 1, codes[round%4], round % 2 == 1,
                    (round / 2) % 2 == 0);
      if (first_fails) u_axi.poison_line(line, POISON_NONE);
      line += 2;
    end
    write_ctrl(ctrl_value & ~32'h6);
    errors_expected = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test: completion_queue_full
  // ---------------------------------------------------------------------------
  // Responses are held off until every tag has completed, so all 32 loads wait
  // in the completion queue, and the queue is then drained with backpressure.
  localparam int COMPLETION_WAIT = 400;

  task automatic test_completion_queue_full();
    int unsigned addresses[NUM_LANES];
    request_t    request;
    longint      first_take;

    knobs_calm();
    open_window(WINDOW_A);
    fill_shared(WINDOW_A, 4);
    for (int round = 0; round < 4; round++) begin
      u_core.rsp_ready_pct = 0;
      first_take           = takes;
      for (int tag = 0; tag < LOAD_TAGS; tag++) begin
        int unsigned line;
        line = (GLOBAL_A >> 4) + 64 * round + tag;
        foreach (addresses[lane]) begin
          if (round == 3 && tag % 4 == 2) addresses[lane] = shared_address(WINDOW_A, tag % 4, lane);
          else addresses[lane] = 16 * line + random_below(16);
        end
        request     = shaped(1'b0, (round > 0 && tag % 4 == 1) ? 0 : random_mask(), addresses);
        request.tag = tag;
        send(request);
      end
      wait_for_takes(first_take + LOAD_TAGS);
      wait_cycles(COMPLETION_WAIT);
      if (responses != load_takes - LOAD_TAGS)
        tb_fail($sformatf("%0d responses while the response port was held low",
                          responses - (load_takes - LOAD_TAGS)));
      u_core.rsp_ready_pct   = (round % 2 == 0) ? 100 : 60;
      u_core.rsp_stretch_max = (round % 2 == 0) ? 0 : 6;
      u_core.rsp_run_max     = 10;
      wait_drained();
      u_core.rsp_stretch_max = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------
  initial begin : main
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    lsu_model_init(seed);
    memory_salt = 32'h2545_F491 * seed + 32'h9E37;
    $display("TEST %s seed %0d", test_name, seed);

    @(posedge clk);
    reset_block(RESET_CYCLES);
    @(posedge clk);
    case (test_name)
      "smoke":                test_smoke();
      "random_mix":           test_random(0, 8000);
      "random_load_heavy":    test_random(6, 8000);
      "one_line_all_lanes":   test_one_line();
      "distinct_lines_16":    test_distinct_lines();
      "broadcast":            test_broadcast();
      "bank_conflict_16":     test_bank_conflict();
      "mixed_shared_global":  test_mixed();
      "store_load_two_warps": test_store_load();
      "write_after_read":     test_write_after_read();
      "read_tables_full":     test_tables_full();
      "tag_reuse":            test_tag_reuse();
      "window_change":        test_window_change();
      "mixed_complete_meet":  test_mixed_meet();
      "stray_responses":      test_stray();
      "read_error":           test_read_error();
      "write_error":          test_write_error();
      "zero_mask":            test_zero_mask();
      "apb_regs":             test_apb_regs();
      "reset_mid":            test_reset_mid();
      "random_init":          test_random_init();
      "idle_output":          test_idle_output();
      "perf_targets":         test_perf_targets();
      "latency_contention":   test_latency_contention();
      "review_stray_same_cycle": test_review_stray_same_cycle();
      "review_error_timing": test_review_error_timing();
      "review_w1c_meet": test_review_w1c_meet();
      "review_stray_error_b": test_review_stray_error_b();
      "review_idle_shared_store": test_review_idle_shared_store();
      "review_throughput_latency": test_review_throughput_latency();
      "review_multi_line_rate": test_review_multi_line_rate();
      "model_stray_r_after_r": test_model_stray_r_after_r();
      "model_stray_b_after_b": test_model_stray_b_after_b();
      "completion_queue_full": test_completion_queue_full();
      default:                tb_fail($sformatf("unknown test %s", test_name));
    endcase
    final_checks();
    end_test();
  end


endmodule
