// =============================================================================
// mws_tb_lsu_joint.sv
// Malvasia-LSU and AXI memory in place of the LSU model
// =============================================================================

module mws_tb_lsu_joint
  import mws_pkg::*;
  import mws_tb_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned SALT = 32'h15B1
) (
    input logic clk,
    input logic rst_n,
    input int   seed,
    input int   ready_pct,
    input int   latency_min,
    input int   latency_max,
    input int   stall_start,
    input int   stall_cycles,
    input int   stretch_max,
    input int   run_max,

    input  logic                  lsu_req_valid,
    output logic                  lsu_req_ready,
    input  logic                  lsu_req_store,
    input  logic [LOAD_TAG_W-1:0] lsu_req_tag,
    input  logic [    WARP_W-1:0] lsu_req_warp,
    input  logic [      PC_W-1:0] lsu_req_pc,
    input  logic [ NUM_LANES-1:0] lsu_req_mask,
    input  logic [     IMM_W-1:0] lsu_req_imm,
    input  logic [     VEC_W-1:0] lsu_req_addr,
    input  logic [     VEC_W-1:0] lsu_req_data,

    output logic                  lsu_rsp_valid,
    input  logic                  lsu_rsp_ready,
    output logic [LOAD_TAG_W-1:0] lsu_rsp_tag,
    output logic [     VEC_W-1:0] lsu_rsp_data,
    output logic                  lsu_rsp_error
);

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Cycles of the LSU itself in a global load: the AR is valid 4 cycles after
  // the take and the response 2 cycles after the R.
  localparam int LSU_OWN_CYCLES = 6;

  localparam int unsigned WINDOW_WORDS = 8192;
  localparam int unsigned WINDOW_STORES = WINDOW_WORDS / NUM_LANES;

  // Memory layout of the random generator: group g keeps its data in the
  // first 2048 words of an instance of 0x4000 words at 0x10000 + g * 0x4000,
  // so a window on an instance serves every lane of that group.
  localparam int unsigned GEN_MEMORY_BASE = 32'h1_0000;
  localparam int unsigned GEN_INSTANCE_WORDS = 32'h4000;
  localparam int unsigned GEN_INSTANCES = 16;

  localparam apb_addr_t LSU_REG_ID = 12'h000;
  localparam apb_addr_t LSU_REG_CTRL = 12'h008;
  localparam apb_addr_t LSU_REG_SMEM_BASE = 12'h00C;
  localparam apb_data_t LSU_ID_VALUE = 32'h4D4C_5301;
  localparam int unsigned LSU_CTRL_SMEM_EN = 0;
  localparam int unsigned LSU_CTRL_IRQ_WRITE_EN = 1;
  localparam int unsigned LSU_CTRL_IRQ_PROTO_EN = 2;

  // ---------------------------------------------------------------------------
  // Block and environment
  // ---------------------------------------------------------------------------
  logic                  dut_req_valid;
  logic                  dut_req_ready;
  logic                  dut_req_store;
  logic [LOAD_TAG_W-1:0] dut_req_tag;
  logic [    WARP_W-1:0] dut_req_warp;
  logic [      PC_W-1:0] dut_req_pc;
  logic [ NUM_LANES-1:0] dut_req_mask;
  logic [     IMM_W-1:0] dut_req_imm;
  logic [     VEC_W-1:0] dut_req_addr;
  logic [     VEC_W-1:0] dut_req_data;

  logic                  axi_awvalid;
  logic                  axi_awready;
  logic [           5:0] axi_awid;
  logic [          33:0] axi_awaddr;
  logic [           7:0] axi_awlen;
  logic [           2:0] axi_awsize;
  logic                  axi_wvalid;
  logic                  axi_wready;
  logic [         511:0] axi_wdata;
  logic [          63:0] axi_wstrb;
  logic                  axi_wlast;
  logic                  axi_bvalid;
  logic                  axi_bready;
  logic [           5:0] axi_bid;
  logic [           1:0] axi_bresp;
  logic                  axi_arvalid;
  logic                  axi_arready;
  logic [           5:0] axi_arid;
  logic [          33:0] axi_araddr;
  logic [           7:0] axi_arlen;
  logic [           2:0] axi_arsize;
  logic                  axi_rvalid;
  logic                  axi_rready;
  logic [           5:0] axi_rid;
  logic [         511:0] axi_rdata;
  logic [           1:0] axi_rresp;
  logic                  axi_rlast;

  logic                  irq;
  logic                  idle;

  mws_tb_apb_bus lsu_apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  mws_lsu_top u_lsu_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .lsu_req_valid(dut_req_valid),
      .lsu_req_ready(dut_req_ready),
      .lsu_req_store(dut_req_store),
      .lsu_req_tag  (dut_req_tag),
      .lsu_req_warp (dut_req_warp),
      .lsu_req_pc   (dut_req_pc),
      .lsu_req_mask (dut_req_mask),
      .lsu_req_imm  (dut_req_imm),
      .lsu_req_addr (dut_req_addr),
      .lsu_req_data (dut_req_data),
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
      .axi_awburst  (),
      .axi_awlock   (),
      .axi_awcache  (),
      .axi_awprot   (),
      .axi_awqos    (),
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
      .axi_arburst  (),
      .axi_arlock   (),
      .axi_arcache  (),
      .axi_arprot   (),
      .axi_arqos    (),
      .axi_rvalid   (axi_rvalid),
      .axi_rready   (axi_rready),
      .axi_rid      (axi_rid),
      .axi_rdata    (axi_rdata),
      .axi_rresp    (axi_rresp),
      .axi_rlast    (axi_rlast),
      .apb_psel     (lsu_apb.psel),
      .apb_penable  (lsu_apb.penable),
      .apb_pwrite   (lsu_apb.pwrite),
      .apb_paddr    (lsu_apb.paddr),
      .apb_pwdata   (lsu_apb.pwdata),
      .apb_pstrb    (lsu_apb.pstrb),
      .apb_pprot    (lsu_apb.pprot),
      .apb_prdata   (lsu_apb.prdata),
      .apb_pready   (lsu_apb.pready),
      .apb_pslverr  (lsu_apb.pslverr),
      .irq          (irq),
      .idle         (idle)
  );

  mws_tb_lsu_joint_axi u_axi (
      .clk        (clk),
      .rst_n      (rst_n),
      .seed       (seed),
      .axi_awvalid(axi_awvalid),
      .axi_awready(axi_awready),
      .axi_awid   (axi_awid),
      .axi_awaddr (axi_awaddr),
      .axi_awlen  (axi_awlen),
      .axi_awsize (axi_awsize),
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
      .axi_rvalid (axi_rvalid),
      .axi_rready (axi_rready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (axi_rlast)
  );

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  bit          window_on;
  bit          window_auto;
  bit          preload_on;
  int unsigned window_base;
  int          axi_latency;
  int          axi_ready_pct;

  function automatic void fail(string message);
    tb.tb_fail($sformatf("joint LSU: %s", message));
  endfunction

  function automatic bit poisoned(int unsigned address);
    int error;
    void'(mws_mem_load(int'(address), error));
    return error != 0;
  endfunction

  function automatic bit window_poisoned(int unsigned base);
    for (int unsigned word = 0; word < WINDOW_WORDS; word++) if (poisoned(base + word)) return 1'b1;
    return 1'b0;
  endfunction

  // Instances in use, from the group sizes of the launch list
  function automatic int instances_used();
    int count;
    int left;
    int wg;
    int size;
    int pc;
    int mask;

    count = 0;
    left  = 0;
    for (int index = 0; index < mws_model_num_launches(); index++) begin
      mws_model_launch_info(index, wg, size, pc, mask);
      if (left == 0) begin
        count++;
        left = size;
      end
      left--;
    end
    return (count > GEN_INSTANCES) ? GEN_INSTANCES : count;
  endfunction

  // The window goes on an instance of a random group whose words hold no
  // poisoned load address, because a shared lane cannot fail.
  function automatic void choose_window();
    mws_tb_rng pick;
    int        count;
    int        first;
    int unsigned base;

    pick  = new(SALT ^ seed);
    count = instances_used();
    first = int'(pick.below(count));
    for (int step = 0; step < count; step++) begin
      base = GEN_MEMORY_BASE + GEN_INSTANCE_WORDS * ((first + step) % count);
      if (!window_poisoned(base)) begin
        window_base = base;
        return;
      end
    end
    fail($sformatf("no instance of the %0d groups is free of poisoned words for the window", count));
    window_on = 1'b0;
  endfunction

  initial begin
    string text;

    window_on   = 1'b0;
    window_auto = 1'b0;
    window_base = 0;
    if ($value$plusargs("smem=%s", text)) begin
      if (text == "auto") begin
        window_on   = 1'b1;
        window_auto = 1'b1;
      end else if (text != "off") begin
        if (text.len() > 2 && text.substr(0, 1) == "0x") text = text.substr(2, text.len() - 1);
        window_on = $sscanf(text, "%h", window_base) == 1;
        if (!window_on) $fatal(1, "+smem=%s is not off, auto or a hex word address", text);
        if (window_base % WINDOW_WORDS != 0)
          $fatal(1, "+smem=0x%08h is not aligned to the window size", window_base);
      end
    end
    if (!$value$plusargs("smem_preload=%d", preload_on)) preload_on = window_on;
    if (!$value$plusargs("axi_latency=%d", axi_latency)) axi_latency = 0;
    if (!$value$plusargs("axi_ready_pct=%d", axi_ready_pct)) axi_ready_pct = 80;
  end

  // The knobs give take-to-response latencies, and the AXI latency is what
  // is left after the LSU's own cycles, unless +axi_latency fixes it.
  initial begin
    int low;
    int high;

    @(posedge clk);
    if (window_auto) choose_window();
    low  = (axi_latency > 0) ? axi_latency : latency_min - LSU_OWN_CYCLES;
    high = (axi_latency > 0) ? axi_latency : latency_max - LSU_OWN_CYCLES;
    u_axi.configure(low, high, axi_ready_pct);
    $display("JOINT window %s base 0x%08h preload %0d, AXI latency %0d..%0d, AXI ready %0d%%",
             window_on ? "on" : "off", window_base, preload_on, u_axi.latency_min,
             u_axi.latency_max, u_axi.ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Configuration and shared-memory preload after each reset
  // ---------------------------------------------------------------------------
  // Requests of the core wait until the window is set and, when asked for,
  // every window word holds the model memory's value, since shared memory is
  // undefined at power-up and the model reads never-written words as a hash.
  int          resets;
  bit          open;
  bit          preloading;
  bit          configured_once;
  logic        preload_valid;
  logic [VEC_W-1:0] preload_addr;
  logic [VEC_W-1:0] preload_data;

  initial begin
    resets          = 0;
    open            = 1'b0;
    preloading      = 1'b0;
    configured_once = 1'b0;
    preload_valid   = 1'b0;
    preload_addr    = '0;
    preload_data    = '0;
  end

  always @(posedge clk) if (!rst_n) resets++;

  task automatic preload(int epoch);
    int error;
    int unsigned address;

    preloading = 1'b1;
    for (int unsigned store = 0; store < WINDOW_STORES; store++) begin
      @(negedge clk);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        address = window_base + store * NUM_LANES + lane;
        preload_addr[lane*LANE_W+:LANE_W] = address;
        preload_data[lane*LANE_W+:LANE_W] = mws_mem_load(int'(address), error);
      end
      preload_valid = 1'b1;
      do @(posedge clk); while (rst_n && resets == epoch && !dut_req_ready);
      if (!rst_n || resets != epoch) break;
    end
    @(negedge clk);
    preload_valid = 1'b0;
    preloading    = 1'b0;
  endtask

  task automatic configure(int epoch);
    apb_data_t ctrl;

    ctrl = (apb_data_t'(window_on) << LSU_CTRL_SMEM_EN) | (1 << LSU_CTRL_IRQ_WRITE_EN) |
        (1 << LSU_CTRL_IRQ_PROTO_EN);
    lsu_apb.read_check(LSU_REG_ID, LSU_ID_VALUE, '1, "LSU ID");
    lsu_apb.write(LSU_REG_SMEM_BASE, window_base);
    lsu_apb.write(LSU_REG_CTRL, ctrl);
    lsu_apb.read_check(LSU_REG_SMEM_BASE, window_base, '1, "LSU SMEM_BASE");
    lsu_apb.read_check(LSU_REG_CTRL, ctrl, '1, "LSU CTRL");
    if (resets != epoch) return;
    if (window_on && preload_on) preload(epoch);
    if (resets != epoch) return;
    if (lsu_apb.errors != 0) fail($sformatf("%0d errors on the LSU register bus", lsu_apb.errors));
    open            = 1'b1;
    configured_once = 1'b1;
  endtask

  // A reset during the set-up starts it again once the reset is over.
  initial begin
    int epoch;
    forever begin
      @(posedge clk iff !rst_n);
      open = 1'b0;
      @(posedge clk iff rst_n);
      do begin
        epoch = resets;
        configure(epoch);
        if (resets != epoch) @(posedge clk iff rst_n);
      end while (resets != epoch);
    end
  end

  // ---------------------------------------------------------------------------
  // Request gate
  // ---------------------------------------------------------------------------
  // Backpressure of the random knobs is put on the request by a gate in
  // front of the LSU. A request that the LSU has seen keeps the gate open
  // until it is taken, because the LSU port does not allow valid to fall.
  mws_tb_rng     gate_rng;
  mws_tb_stretch stretches;
  logic          gate;
  longint        run_cycle;

  initial begin
    gate_rng  = new(SALT + 1);
    stretches = new(SALT + 2);
    gate      = 1'b0;
    run_cycle = 0;
  end

  always @(posedge clk) begin
    bit held;
    bit stretch;

    if (!rst_n) begin
      gate_rng.reseed(seed ^ SALT);
      stretches.restart(seed ^ (SALT + 2), stretch_max, run_max);
      run_cycle = 0;
      gate <= 1'b0;
    end else begin
      held    = lsu_req_valid && gate && !dut_req_ready;
      stretch = stretches.step(stretch_max, run_max);
      gate <= open && (held || (gate_rng.chance(ready_pct)
          && !in_stall(run_cycle + 1, stall_start, stall_cycles) && !stretch));
      run_cycle++;
    end
  end

  // ---------------------------------------------------------------------------
  // Request port
  // ---------------------------------------------------------------------------
  assign dut_req_valid = preloading ? preload_valid : lsu_req_valid && gate;
  assign dut_req_store = preloading ? 1'b1 : lsu_req_store;
  assign dut_req_tag   = preloading ? '0 : lsu_req_tag;
  assign dut_req_warp  = preloading ? '0 : lsu_req_warp;
  assign dut_req_pc    = preloading ? '0 : lsu_req_pc;
  assign dut_req_mask  = preloading ? '1 : lsu_req_mask;
  assign dut_req_imm   = preloading ? '0 : lsu_req_imm;
  assign dut_req_addr  = preloading ? preload_addr : lsu_req_addr;
  assign dut_req_data  = preloading ? preload_data : lsu_req_data;
  assign lsu_req_ready = !preloading && gate && dut_req_ready;

  // ---------------------------------------------------------------------------
  // Takes: expected AXI lines and load outcomes
  // ---------------------------------------------------------------------------
  // Load errors are per lane in the model and per line on AXI. A read fails
  // when a lane of its own load names a poisoned word of that line, so the
  // load fails exactly when the model says it does. Lines are listed in the
  // order of their lowest lane, which is the order the LSU sends them.
  typedef struct {
    int unsigned line;
    bit          error;
    bit [15:0]   words;
    bit [511:0]  data;
  } line_t;

  longint cycle;
  bit     outstanding     [LOAD_TAGS];
  longint take_cycle      [LOAD_TAGS];
  bit     global_load     [LOAD_TAGS];
  bit     expected_error  [LOAD_TAGS];

  longint loads;
  longint stores;
  longint global_loads;
  longint global_latency_min;
  longint global_latency_max;
  longint global_latency_sum;
  longint shared_latency_min;
  longint shared_latency_max;
  longint error_loads;
  longint shared_lanes;
  longint global_lanes;
  longint mixed_requests;
  longint refusals;

  initial begin
    cycle              = 0;
    loads              = 0;
    stores             = 0;
    global_loads       = 0;
    global_latency_min = -1;
    global_latency_max = -1;
    global_latency_sum = 0;
    shared_latency_min = -1;
    shared_latency_max = -1;
    error_loads        = 0;
    shared_lanes       = 0;
    global_lanes       = 0;
    mixed_requests     = 0;
    refusals           = 0;
    foreach (outstanding[t]) outstanding[t] = 1'b0;
  end

  function automatic bit in_window(int unsigned address);
    return window_on && address[31:13] == window_base[31:13];
  endfunction

  function automatic void take_request();
    line_t       lines     [$];
    int unsigned address;
    int          found;
    int          shared;
    int          global_count;
    bit          error;

    shared = 0;
    global_count = 0;
    error  = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (!lsu_req_mask[lane]) continue;
      address = lane_word(lsu_req_addr, lane) + signed_imm(lsu_req_imm);
      if (in_window(address)) begin
        shared++;
        if (!lsu_req_store && poisoned(address))
          fail($sformatf("load at PC 0x%06h reads poisoned word 0x%08h in the shared window",
                         lsu_req_pc, address));
        continue;
      end
      global_count++;
      found = -1;
      foreach (lines[i]) if (lines[i].line == address >> 4) found = i;
      if (found < 0) begin
        lines.push_back('{line: address >> 4, error: 1'b0, words: '0, data: '0});
        found = lines.size() - 1;
      end
      if (lsu_req_store) begin
        lines[found].words[address[3:0]] = 1'b1;
        lines[found].data[32*address[3:0]+:32] = lane_word(lsu_req_data, lane);
      end else if (poisoned(address)) begin
        lines[found].error = 1'b1;
        error = 1'b1;
      end
    end

    shared_lanes += shared;
    global_lanes += global_count;
    if (shared > 0 && global_count > 0) mixed_requests++;
    foreach (lines[i]) begin
      if (lsu_req_store) u_axi.expect_write(lines[i].line, lines[i].words, lines[i].data);
      else u_axi.expect_read(lines[i].line, lines[i].error);
    end

    if (lsu_req_store) begin
      stores++;
    end else begin
      if (outstanding[lsu_req_tag]) fail($sformatf("load tag %0d taken while outstanding", lsu_req_tag));
      outstanding[lsu_req_tag]    = 1'b1;
      take_cycle[lsu_req_tag]     = cycle;
      global_load[lsu_req_tag]    = lines.size() > 0;
      expected_error[lsu_req_tag] = error;
      loads++;
    end
  endfunction

  function automatic void take_response();
    longint latency;

    if (!outstanding[lsu_rsp_tag]) begin
      fail($sformatf("response for tag %0d, which has no load outstanding", lsu_rsp_tag));
      return;
    end
    outstanding[lsu_rsp_tag] = 1'b0;
    if (lsu_rsp_error !== expected_error[lsu_rsp_tag])
      fail($sformatf("tag %0d answered with error %b, expected %b", lsu_rsp_tag, lsu_rsp_error,
                     expected_error[lsu_rsp_tag]));
    if (lsu_rsp_error) error_loads++;

    latency = cycle - take_cycle[lsu_rsp_tag];
    if (global_load[lsu_rsp_tag]) begin
      global_loads++;
      global_latency_sum += latency;
      if (global_latency_min < 0 || latency < global_latency_min) global_latency_min = latency;
      if (latency > global_latency_max) global_latency_max = latency;
    end else begin
      if (shared_latency_min < 0 || latency < shared_latency_min) shared_latency_min = latency;
      if (latency > shared_latency_max) shared_latency_max = latency;
    end
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      foreach (outstanding[t]) outstanding[t] = 1'b0;
    end else begin
      if (lsu_req_valid && lsu_req_ready) take_request();
      if (!preloading && dut_req_valid && !dut_req_ready) refusals++;
      if (lsu_rsp_valid && lsu_rsp_ready) take_response();
      if (irq === 1'b1) fail("LSU irq raised, so a write failed or an R or B was dropped");
    end
  end

  // ---------------------------------------------------------------------------
  // End of run
  // ---------------------------------------------------------------------------
  final begin
    $display("PERF %s joint: loads=%0d stores=%0d lanes shared/global=%0d/%0d mixed=%0d error_loads=%0d refused=%0d",
             tb.test_name, loads, stores, shared_lanes, global_lanes, mixed_requests, error_loads,
             refusals);
    $display("PERF %s joint: port latency global %0d..%0d mean %0.1f (%0d loads), shared %0d..%0d",
             tb.test_name, global_latency_min, global_latency_max,
             (global_loads > 0) ? real'(global_latency_sum) / real'(global_loads) : 0.0,
             global_loads, shared_latency_min, shared_latency_max);
    $display("PERF %s joint: AXI AR to R %0d..%0d, %0d reads (%0d failed), %0d writes, %0d reads out at most",
             tb.test_name, u_axi.read_latency_min, u_axi.read_latency_max, u_axi.ar_count,
             u_axi.error_reads, u_axi.aw_count, u_axi.most_reads);
    if (!configured_once) $error("joint LSU: the LSU was never configured");
    if (rst_n && !u_axi.quiet())
      $error("joint LSU: AXI traffic left at the end: %0d reads, %0d writes, %0d/%0d/%0d expected",
             u_axi.reads.size(), u_axi.writes.size(), u_axi.read_expect.size(),
             u_axi.aw_expect.size(), u_axi.w_expect.size());
    if (rst_n && idle !== 1'b1) $error("joint LSU: idle low at the end");
  end

endmodule
