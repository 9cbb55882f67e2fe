// =============================================================================
// mws_pkg.sv
// Shared sizes, instruction format and types
// =============================================================================

package mws_pkg;

  // ---------------------------------------------------------------------------
  // Variant
  // ---------------------------------------------------------------------------
  typedef enum logic {
    VARIANT_A = 1'b0,
    VARIANT_B = 1'b1
  } variant_e;

  function automatic int unsigned variant_schedulers(variant_e variant);
    return (variant == VARIANT_B) ? 2 : 1;
  endfunction

  function automatic int unsigned variant_banks(variant_e variant);
    return (variant == VARIANT_B) ? 8 : 4;
  endfunction

  // ---------------------------------------------------------------------------
  // Fixed sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_WARPS  = 32;
  localparam int unsigned WARP_W     = 5;
  localparam int unsigned NUM_LANES  = 16;
  localparam int unsigned LANE_W     = 32;
  localparam int unsigned VEC_W      = NUM_LANES * LANE_W;
  localparam int unsigned NUM_VREGS  = 64;
  localparam int unsigned VREG_W     = 6;
  localparam int unsigned NUM_PREGS  = 8;
  localparam int unsigned PREG_W     = 3;
  localparam int unsigned NUM_SRCS   = 3;
  localparam int unsigned NUM_WG     = 8;
  localparam int unsigned WG_W       = 3;
  localparam int unsigned WG_SIZE_W  = 6;
  localparam int unsigned RANK_W     = 5;
  localparam int unsigned PC_W       = 24;
  localparam int unsigned IMM_W      = 27;
  localparam int unsigned INSTR_W    = 64;
  localparam int unsigned IC_DATA_W  = 128;
  localparam int unsigned IBUF_DEPTH = 2;

  localparam int unsigned ACTIVE_SLOTS      = 8;
  localparam int unsigned COLL_PER_SCHED    = 4;
  localparam int unsigned COLL_SFU_QUOTA    = 2;
  localparam int unsigned COLL_LSU_QUOTA    = 2;
  localparam int unsigned COLL_LONG_QUOTA   = 3;
  localparam int unsigned STARVE_CYCLES     = 8;
  localparam int unsigned PROMOTE_PER_CYCLE = 2;
  localparam int unsigned PROMOTE_AGE_LIMIT = 64;

  localparam int unsigned ALU_LATENCY  = 4;
  localparam int unsigned SFU_LATENCY  = 12;
  localparam int unsigned SFU_INTERVAL = 4;
  localparam int unsigned ALU_TAGS     = 8;
  localparam int unsigned ALU_TAG_W    = 3;
  localparam int unsigned SFU_TAGS     = 4;
  localparam int unsigned SFU_TAG_W    = 2;
  localparam int unsigned LOAD_TAGS    = 32;
  localparam int unsigned LOAD_TAG_W   = 5;
  localparam int unsigned LSU_RESULTS  = 4;

  localparam int unsigned FAULT_DEPTH = 8;
  localparam int unsigned COUNTER_W   = 48;
  localparam int unsigned APB_ADDR_W  = 12;
  localparam int unsigned APB_DATA_W  = 32;

  localparam int unsigned MACRO_ROWS = 128;
  localparam int unsigned MACRO_BITS = 64;

  // ---------------------------------------------------------------------------
  // Instruction word
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]        opcode;      // 63:56
    logic              guard_en;    // 55
    logic              guard_neg;   // 54
    logic [PREG_W-1:0] guard_pred;  // 53:51
    logic [VREG_W-1:0] dst;         // 50:45
    logic [VREG_W-1:0] src0;        // 44:39
    logic [VREG_W-1:0] src1;        // 38:33
    logic [VREG_W-1:0] src2;        // 32:27
    logic [IMM_W-1:0]  imm;         // 26:0
  } instr_t;

  // ---------------------------------------------------------------------------
  // Opcodes
  // ---------------------------------------------------------------------------
  localparam logic [7:0] OP_NOP  = 8'h00;
  localparam logic [7:0] OP_EXIT = 8'h01;
  localparam logic [7:0] OP_BAR  = 8'h02;
  localparam logic [7:0] OP_BRA  = 8'h03;

  localparam logic [7:0] OP_IADD  = 8'h10;
  localparam logic [7:0] OP_ISUB  = 8'h11;
  localparam logic [7:0] OP_IMUL  = 8'h12;
  localparam logic [7:0] OP_IMAD  = 8'h13;
  localparam logic [7:0] OP_AND   = 8'h14;
  localparam logic [7:0] OP_OR    = 8'h15;
  localparam logic [7:0] OP_XOR   = 8'h16;
  localparam logic [7:0] OP_SHL   = 8'h17;
  localparam logic [7:0] OP_SHR   = 8'h18;
  localparam logic [7:0] OP_SRA   = 8'h19;
  localparam logic [7:0] OP_IMIN  = 8'h1A;
  localparam logic [7:0] OP_IMAX  = 8'h1B;
  localparam logic [7:0] OP_MOV   = 8'h1C;
  localparam logic [7:0] OP_MOVI  = 8'h1D;
  localparam logic [7:0] OP_IADDI = 8'h1E;

  localparam logic [7:0] OP_FADD = 8'h20;
  localparam logic [7:0] OP_FSUB = 8'h21;
  localparam logic [7:0] OP_FMUL = 8'h22;
  localparam logic [7:0] OP_FFMA = 8'h23;
  localparam logic [7:0] OP_FMIN = 8'h24;
  localparam logic [7:0] OP_FMAX = 8'h25;
  localparam logic [7:0] OP_I2F  = 8'h26;
  localparam logic [7:0] OP_F2I  = 8'h27;
  localparam logic [7:0] OP_S2R  = 8'h28;

  localparam logic [7:0] OP_ISETP = 8'h30;
  localparam logic [7:0] OP_FSETP = 8'h31;

  localparam logic [7:0] OP_RCP = 8'h40;
  localparam logic [7:0] OP_RSQ = 8'h41;
  localparam logic [7:0] OP_SIN = 8'h42;
  localparam logic [7:0] OP_COS = 8'h43;
  localparam logic [7:0] OP_EX2 = 8'h44;
  localparam logic [7:0] OP_LG2 = 8'h45;

  localparam logic [7:0] OP_LD = 8'h50;
  localparam logic [7:0] OP_ST = 8'h51;

  // Compare conditions (imm[2:0] of ISETP and FSETP)
  localparam logic [2:0] CMP_EQ  = 3'd0;
  localparam logic [2:0] CMP_NE  = 3'd1;
  localparam logic [2:0] CMP_LT  = 3'd2;
  localparam logic [2:0] CMP_LE  = 3'd3;
  localparam logic [2:0] CMP_GT  = 3'd4;
  localparam logic [2:0] CMP_GE  = 3'd5;
  localparam logic [2:0] CMP_LTU = 3'd6;
  localparam logic [2:0] CMP_GEU = 3'd7;

  // Special registers (imm[1:0] of S2R)
  localparam logic [1:0] SR_LANE = 2'd0;
  localparam logic [1:0] SR_WARP = 2'd1;
  localparam logic [1:0] SR_WG   = 2'd2;
  localparam logic [1:0] SR_RANK = 2'd3;

  // ---------------------------------------------------------------------------
  // Decoded classes
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    CLASS_ALU   = 3'd0,
    CLASS_CMP   = 3'd1,
    CLASS_SFU   = 3'd2,
    CLASS_LOAD  = 3'd3,
    CLASS_STORE = 3'd4,
    CLASS_CTRL  = 3'd5
  } iclass_e;

  typedef enum logic [1:0] {
    CTRL_NOP  = 2'd0,
    CTRL_EXIT = 2'd1,
    CTRL_BAR  = 2'd2,
    CTRL_BRA  = 2'd3
  } ctrl_e;

  typedef enum logic [1:0] {
    PIPE_NONE = 2'd0,
    PIPE_ALU  = 2'd1,
    PIPE_SFU  = 2'd2,
    PIPE_LSU  = 2'd3
  } pipe_e;

  // ---------------------------------------------------------------------------
  // Faults
  // ---------------------------------------------------------------------------
  typedef enum logic [2:0] {
    FAULT_NONE      = 3'd0,
    FAULT_DIVERGENT = 3'd1,
    FAULT_ILLEGAL   = 3'd2,
    FAULT_FETCH     = 3'd3,
    FAULT_LOAD      = 3'd4,
    FAULT_LAUNCH    = 3'd5
  } fault_e;

  typedef struct packed {
    logic [WARP_W-1:0]    warp;
    logic [WG_W-1:0]      wg;
    fault_e               code;
    logic                 more;
    logic [PC_W-1:0]      pc;
    logic [NUM_LANES-1:0] mask;
  } fault_rec_t;

  // ---------------------------------------------------------------------------
  // Decoded instruction buffer entry
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [PC_W-1:0]                 pc;
    logic [7:0]                      opcode;
    iclass_e                         iclass;
    ctrl_e                           ctrl;
    pipe_e                           pipe;
    logic [NUM_SRCS-1:0]             src_en;
    logic [NUM_SRCS-1:0][VREG_W-1:0] src;
    logic                            dst_en;
    logic                            dst_pred;
    logic [VREG_W-1:0]               dst;
    logic                            guard_en;
    logic                            guard_neg;
    logic [PREG_W-1:0]               guard_pred;
    logic [IMM_W-1:0]                imm;
    fault_e                          fault;
  } dec_t;

  // ---------------------------------------------------------------------------
  // Stall causes, highest priority first
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    STALL_NONE      = 4'd0,
    STALL_BANK      = 4'd1,
    STALL_COLLECTOR = 4'd2,
    STALL_SHORT     = 4'd3,
    STALL_LONG      = 4'd4,
    STALL_BARRIER   = 4'd5,
    STALL_EMPTY     = 4'd6,
    STALL_NO_WARP   = 4'd7
  } stall_e;

  // ---------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------
  localparam int unsigned CNT_CYCLES          = 0;
  localparam int unsigned CNT_ISSUED          = 1;
  localparam int unsigned CNT_ELIDED          = 2;
  localparam int unsigned CNT_ALU_BUSY        = 3;
  localparam int unsigned CNT_STALL_NO_WARP   = 4;
  localparam int unsigned CNT_STALL_EMPTY     = 5;
  localparam int unsigned CNT_STALL_SHORT     = 6;
  localparam int unsigned CNT_STALL_LONG      = 7;
  localparam int unsigned CNT_STALL_BARRIER   = 8;
  localparam int unsigned CNT_STALL_COLLECTOR = 9;
  localparam int unsigned CNT_STALL_BANK      = 10;
  localparam int unsigned NUM_COUNTERS        = 11;

endpackage
