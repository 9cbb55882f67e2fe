// =============================================================================
// mws_tb_pkg.sv
// Testbench constants, register map and random source
// =============================================================================

package mws_tb_pkg;

  import mws_pkg::*;

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------
  typedef logic [APB_ADDR_W-1:0] apb_addr_t;
  typedef logic [APB_DATA_W-1:0] apb_data_t;

  localparam apb_addr_t REG_ID = 12'h000;
  localparam apb_addr_t REG_CONFIG = 12'h004;
  localparam apb_addr_t REG_CTRL = 12'h008;
  localparam apb_addr_t REG_STATUS = 12'h00C;
  localparam apb_addr_t REG_WARP_OCCUPIED = 12'h010;
  localparam apb_addr_t REG_WARP_ACTIVE = 12'h014;
  localparam apb_addr_t REG_WARP_BARRIER = 12'h018;
  localparam apb_addr_t REG_WARP_HALTED = 12'h01C;
  localparam apb_addr_t REG_FAULT_INFO = 12'h020;
  localparam apb_addr_t REG_FAULT_PC = 12'h024;
  localparam apb_addr_t REG_FAULT_MASK = 12'h028;
  localparam apb_addr_t REG_FAULT_POP = 12'h02C;
  localparam apb_addr_t REG_COUNTER_BASE = 12'h100;

  localparam int unsigned COUNTER_STRIDE = 8;
  localparam int unsigned SCHED_STRIDE = 'h80;

  localparam apb_data_t ID_VALUE = 32'h4D57_5301;

  // CTRL fields
  localparam int unsigned CTRL_ISSUE_EN = 0;
  localparam int unsigned CTRL_IRQ_EN = 1;
  localparam int unsigned CTRL_CNT_FREEZE = 2;
  localparam int unsigned CTRL_CNT_CLEAR = 3;
  localparam apb_data_t CTRL_RESET = 32'h0000_0001;
  localparam apb_data_t CTRL_WRITABLE = 32'h0000_0007;

  // STATUS fields
  localparam int unsigned STATUS_BUSY = 0;
  localparam int unsigned STATUS_NONEMPTY = 1;
  localparam int unsigned STATUS_FULL = 2;
  localparam int unsigned STATUS_COUNT_LO = 4;

  // ---------------------------------------------------------------------------
  // Register values
  // ---------------------------------------------------------------------------
  function automatic apb_addr_t counter_address(int unsigned sched, int unsigned index);
    return apb_addr_t'(int'(REG_COUNTER_BASE) + sched * SCHED_STRIDE + index * COUNTER_STRIDE);
  endfunction

  function automatic apb_data_t config_value(logic [1:0] schedulers, logic [3:0] banks,
                                             logic [3:0] collectors);
    apb_data_t value;
    value        = '0;
    value[1:0]   = schedulers;
    value[7:4]   = banks;
    value[11:8]  = collectors;
    value[17:12] = 6'(NUM_WARPS);
    value[22:18] = 5'(NUM_LANES);
    return value;
  endfunction

  function automatic apb_data_t fault_info_value(logic [WARP_W-1:0] warp, logic [WG_W-1:0] wg,
                                                 fault_e code, logic more);
    apb_data_t value;
    value        = '0;
    value[31]    = 1'b1;
    value[30]    = more;
    value[26:24] = code;
    value[18:16] = wg;
    value[12:8]  = warp;
    return value;
  endfunction

  function automatic apb_data_t status_value(bit busy, int unsigned count);
    apb_data_t value;
    value                     = '0;
    value[STATUS_BUSY]        = busy;
    value[STATUS_NONEMPTY]    = count != 0;
    value[STATUS_FULL]        = count == FAULT_DEPTH;
    value[STATUS_COUNT_LO+:4] = 4'(count);
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Operand helpers
  // ---------------------------------------------------------------------------
  function automatic int lane_word(logic [VEC_W-1:0] vector, int unsigned lane);
    return int'(vector[lane*LANE_W+:LANE_W]);
  endfunction

  function automatic int raw_imm(logic [IMM_W-1:0] imm);
    return int'({{(32 - IMM_W) {1'b0}}, imm});
  endfunction

  function automatic int signed_imm(logic [IMM_W-1:0] imm);
    return int'({{(32 - IMM_W) {imm[IMM_W-1]}}, imm});
  endfunction

  function automatic bit is_compare(logic [7:0] opcode);
    return opcode == OP_ISETP || opcode == OP_FSETP;
  endfunction

  // ---------------------------------------------------------------------------
  // Random source
  // ---------------------------------------------------------------------------
  // xorshift64* rather than $urandom, so both simulators draw the same stream
  // for a given seed and a failing seed replays anywhere.
  class mws_tb_rng;
    local longint unsigned state;

    function new(int unsigned seed = 1);
      reseed(seed);
    endfunction

    function void reseed(int unsigned seed);
      state = 64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed} ^ ({32'h0, seed} << 29);
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function int unsigned next();
      longint unsigned scrambled;
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      scrambled = state * 64'h2545_F491_4F6C_DD1D;
      return 32'(scrambled >> 32);
    endfunction

    function int unsigned below(int unsigned bound);
      if (bound == 0) return 0;
      return next() % bound;
    endfunction

    function int unsigned between(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Random stretches of ready low, each of 1 to stretch_max cycles, with 1 to
  // run_max cycles of normal service between them
  class mws_tb_stretch;
    local mws_tb_rng rng;
    local int        stretch_left;
    local int        run_left;

    function new(int unsigned salt);
      rng          = new(salt);
      stretch_left = 0;
      run_left     = 0;
    endfunction

    function void restart(int unsigned seed, int stretch_max, int run_max);
      rng.reseed(seed);
      stretch_left = 0;
      run_left     = (stretch_max > 0) ? int'(rng.between(1, (run_max > 0) ? run_max : 1)) : 0;
    endfunction

    function bit step(int stretch_max, int run_max);
      if (stretch_max <= 0) return 1'b0;
      if (stretch_left > 0) begin
        stretch_left--;
        return 1'b1;
      end
      if (run_left > 0) begin
        run_left--;
        return 1'b0;
      end
      stretch_left = int'(rng.between(1, stretch_max)) - 1;
      run_left     = int'(rng.between(1, (run_max > 0) ? run_max : 1));
      return 1'b1;
    endfunction
  endclass

  // Fixed window of ready low from a start cycle
  function automatic bit in_stall(longint at, int start, int cycles);
    return cycles > 0 && at >= longint'(start) && at < longint'(start) + longint'(cycles);
  endfunction

endpackage
