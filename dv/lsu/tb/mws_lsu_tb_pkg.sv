// =============================================================================
// mws_lsu_tb_pkg.sv
// LSU testbench constants, records and lane helpers
// =============================================================================

package mws_lsu_tb_pkg;

  import mws_lsu_pkg::NUM_LANES;
  import mws_lsu_pkg::VEC_W;
  import mws_lsu_pkg::LANE_W;
  import mws_lsu_pkg::APB_ADDR_W;
  import mws_lsu_pkg::APB_DATA_W;
  import mws_lsu_dpi_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;

  localparam apb_addr_t ADDR_ID = 12'h000;
  localparam apb_addr_t ADDR_CTRL = 12'h008;
  localparam apb_addr_t ADDR_SMEM_BASE = 12'h00C;
  localparam apb_addr_t ADDR_STATUS = 12'h010;
  localparam apb_addr_t ADDR_ERR_LINE = 12'h014;
  localparam apb_addr_t ADDR_ERR_INFO = 12'h018;
  localparam apb_addr_t ADDR_ERR_COUNT = 12'h01C;
  localparam apb_addr_t ADDR_COUNTERS = 12'h100;

  localparam apb_data_t ID_EXPECTED = 32'h4D4C_5301;
  localparam apb_data_t CTRL_STORED = 32'h0000_000F;
  localparam apb_data_t BASE_STORED = 32'hFFFF_E000;
  localparam apb_data_t STATUS_USED = 32'h0000_0007;
  localparam apb_data_t ERR_LINE_USED = 32'h0FFF_FFFF;
  localparam apb_data_t ERR_INFO_USED = 32'h9FFF_FFFF;

  localparam int unsigned COUNTER_COUNT = 9;
  localparam int unsigned COUNTER_STRIDE = 8;

  // CTRL fields
  localparam int unsigned CTRL_BIT_SMEM_EN = 0;
  localparam int unsigned CTRL_BIT_IRQ_WRITE = 1;
  localparam int unsigned CTRL_BIT_IRQ_PROTO = 2;
  localparam int unsigned CTRL_BIT_FREEZE = 3;
  localparam int unsigned CTRL_BIT_CLEAR = 4;

  // STATUS fields
  localparam int unsigned STATUS_BIT_IDLE = 0;
  localparam int unsigned STATUS_BIT_WRITE_ERR = 1;
  localparam int unsigned STATUS_BIT_PROTO_ERR = 2;

  // Counter numbers
  localparam int unsigned COUNTER_LOADS = 0;
  localparam int unsigned COUNTER_STORES = 1;
  localparam int unsigned COUNTER_LINE_READS = 2;
  localparam int unsigned COUNTER_LINE_WRITES = 3;
  localparam int unsigned COUNTER_PASSES = 4;
  localparam int unsigned COUNTER_CONFLICTS = 5;
  localparam int unsigned COUNTER_HAZARD_STALL = 6;
  localparam int unsigned COUNTER_TABLE_STALL = 7;
  localparam int unsigned COUNTER_REQ_STALL = 8;

  localparam string COUNTER_NAMES[COUNTER_COUNT] = '{
      "LOADS",
      "STORES",
      "LINE_READS",
      "LINE_WRITES",
      "PASSES",
      "CONFLICTS",
      "HAZARD_STALL",
      "TABLE_STALL",
      "REQ_STALL"
  };

  // AXI response codes and poison kinds of the model
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  localparam int POISON_NONE = 0;
  localparam int POISON_SLVERR = 1;
  localparam int POISON_DECERR = 2;

  // Window sizes
  localparam int unsigned WINDOW_WORDS = 8192;
  localparam int unsigned WINDOW_SHIFT = 13;

  // ---------------------------------------------------------------------------
  // Register helpers
  // ---------------------------------------------------------------------------
  function automatic apb_addr_t counter_address(int unsigned index);
    return apb_addr_t'(int'(ADDR_COUNTERS) + index * COUNTER_STRIDE);
  endfunction

  function automatic bit is_counter_address(apb_addr_t word_address);
    return word_address >= ADDR_COUNTERS &&
        word_address < ADDR_COUNTERS + COUNTER_COUNT * COUNTER_STRIDE;
  endfunction

  function automatic bit is_mapped(apb_addr_t word_address);
    return word_address == ADDR_ID || word_address == ADDR_CTRL ||
        word_address == ADDR_SMEM_BASE || word_address == ADDR_STATUS ||
        word_address == ADDR_ERR_LINE || word_address == ADDR_ERR_INFO ||
        word_address == ADDR_ERR_COUNT || is_counter_address(word_address);
  endfunction

  function automatic bit is_writable(apb_addr_t word_address);
    return word_address == ADDR_CTRL || word_address == ADDR_SMEM_BASE ||
        word_address == ADDR_STATUS;
  endfunction

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------
  localparam int TAG_POLICY_RANDOM = 0;
  localparam int TAG_POLICY_LOWEST = 1;
  localparam int TAG_POLICY_RECENT = 2;

  // tag -1 lets the driver pick a free tag. A nonzero at_cycle holds the
  // request back until that cycle.
  typedef struct {
    bit             store;
    int             tag;
    int unsigned    warp;
    int unsigned    pc;
    int unsigned    mask;
    int unsigned    imm;
    bit [VEC_W-1:0] addr;
    bit [VEC_W-1:0] data;
    longint         at_cycle;
  } request_t;

  typedef struct {
    bit          enable;
    int unsigned base;
  } split_window_t;

  function automatic int unsigned lane_word(bit [VEC_W-1:0] vector, int lane);
    return vector[lane*LANE_W+:LANE_W];
  endfunction

  function automatic int unsigned signed_imm(int unsigned imm);
    return (imm[26]) ? (imm | 32'hF800_0000) : (imm & 32'h07FF_FFFF);
  endfunction

  function automatic int unsigned lane_address(request_t request, int lane);
    return lane_word(request.addr, lane) + signed_imm(request.imm);
  endfunction

  function automatic bit is_shared(int unsigned address, split_window_t window);
    return window.enable && (address >> WINDOW_SHIFT) == window.base;
  endfunction

  function automatic int unsigned line_of(int unsigned address);
    return address >> 4;
  endfunction

  // Shared lanes and global lanes of a request under one window
  function automatic int unsigned shared_lanes(request_t request, split_window_t window);
    int unsigned lanes;
    lanes = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (request.mask[lane] && is_shared(lane_address(request, lane), window)) lanes |= 1 << lane;
    end
    return lanes;
  endfunction

  function automatic int unsigned global_lanes(request_t request, split_window_t window);
    return request.mask & 16'hFFFF & ~shared_lanes(request, window);
  endfunction

  // Lines of the global lanes in the order the coalescer sends them, which is
  // the order of first appearance by lane.
  function automatic void global_lines(request_t request, split_window_t window,
                                       ref int unsigned lines[$]);
    int unsigned lanes;
    bit          seen;
    lines.delete();
    lanes = global_lanes(request, window);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lanes[lane]) begin
        seen = 1'b0;
        foreach (lines[k]) if (lines[k] == line_of(lane_address(request, lane))) seen = 1'b1;
        if (!seen) lines.push_back(line_of(lane_address(request, lane)));
      end
    end
  endfunction

  // Passes of the shared part: the most distinct rows named in one bank
  function automatic int shared_passes(request_t request, split_window_t window);
    int unsigned lanes;
    int unsigned rows  [16][$];
    int          most;
    bit          seen;
    int unsigned bank;
    int unsigned row;
    lanes = shared_lanes(request, window);
    most  = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lanes[lane]) begin
        bank = lane_address(request, lane) & 4'hF;
        row  = (lane_address(request, lane) >> 4) & 9'h1FF;
        seen = 1'b0;
        for (int k = 0; k < rows[bank].size(); k++) if (rows[bank][k] == row) seen = 1'b1;
        if (!seen) rows[bank].push_back(row);
        if (rows[bank].size() > most) most = rows[bank].size();
      end
    end
    return most;
  endfunction

  function automatic bit [VEC_W-1:0] set_lane(bit [VEC_W-1:0] vector, int lane, int unsigned value);
    vector[lane*LANE_W+:LANE_W] = value;
    return vector;
  endfunction

  // A request with every lane given by its address, immediate 0
  function automatic request_t make_request(
      bit store, int unsigned mask, int unsigned addresses[NUM_LANES],
      int unsigned values[NUM_LANES], int unsigned warp = 0, int unsigned pc = 0);
    request_t request;
    request.store    = store;
    request.tag      = -1;
    request.warp     = warp;
    request.pc       = pc;
    request.mask     = mask;
    request.imm      = 0;
    request.addr     = '0;
    request.data     = '0;
    request.at_cycle = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      request.addr = set_lane(request.addr, lane, addresses[lane]);
      request.data = set_lane(request.data, lane, values[lane]);
    end
    return request;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory background
  // ---------------------------------------------------------------------------
  // Global words that no store has written read as a hash of their address,
  // so the model can be told a word's value the first time a request names it.
  int unsigned memory_salt = 32'h1234_5678;

  function automatic int unsigned background_word(int unsigned address);
    int unsigned value;
    value = (address ^ memory_salt) * 32'h9E37_79B1;
    value = value ^ (value >> 15);
    value = value * 32'h85EB_CA6B;
    return value ^ (value >> 13);
  endfunction

  function automatic int unsigned random_below(int unsigned bound);
    return (bound <= 1) ? 0 : lsu_gen_rand(bound);
  endfunction

  function automatic int unsigned random_between(int unsigned low, int unsigned high);
    return (high <= low) ? low : low + lsu_gen_rand(high - low + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    return percent >= 100 || (percent > 0 && lsu_gen_rand(100) < percent);
  endfunction

  // ---------------------------------------------------------------------------
  // Ready with long stretches low
  // ---------------------------------------------------------------------------
  // Outside its stretches ready is high with the given chance. A stretch of 1
  // to stretch_max low cycles follows 1 to run_max cycles of normal service.
  class ready_source;
    int stretch_left;
    int run_left;

    function new();
      stretch_left = 0;
      run_left     = 0;
    endfunction

    function void clear();
      stretch_left = 0;
      run_left     = 0;
    endfunction

    function bit next(int percent, int stretch_max, int run_max);
      if (stretch_max > 0) begin
        if (stretch_left > 0) begin
          stretch_left--;
          return 1'b0;
        end
        if (run_left > 0) begin
          run_left--;
        end else begin
          stretch_left = int'(random_between(1, stretch_max)) - 1;
          run_left     = int'(random_between(1, (run_max > 0) ? run_max : 1));
          return 1'b0;
        end
      end
      return chance(percent);
    endfunction
  endclass

endpackage
