// =============================================================================
// mws_lsu_pkg.sv
// Malvasia-LSU sizes, register map and records
// =============================================================================

package mws_lsu_pkg;

  // ---------------------------------------------------------------------------
  // Core port
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_LANES  = 16;
  localparam int unsigned LANE_IDX_W = 4;
  localparam int unsigned LANE_W     = 32;
  localparam int unsigned VEC_W      = NUM_LANES * LANE_W;
  localparam int unsigned WARP_W     = 5;
  localparam int unsigned PC_W       = 24;
  localparam int unsigned IMM_W      = 27;
  localparam int unsigned LOAD_TAGS  = 32;
  localparam int unsigned LOAD_TAG_W = 5;
  localparam int unsigned ADDR_W     = 32;

  // ---------------------------------------------------------------------------
  // Shared memory
  // ---------------------------------------------------------------------------
  // A word address inside the window is row A[12:4] and bank A[3:0].
  localparam int unsigned SMEM_BANKS       = 16;
  localparam int unsigned BANK_W           = 4;
  localparam int unsigned SMEM_ROWS        = 512;
  localparam int unsigned ROW_W            = 9;
  localparam int unsigned SMEM_OFFSET_W    = BANK_W + ROW_W;
  localparam int unsigned SMEM_BASE_W      = ADDR_W - SMEM_OFFSET_W;
  localparam int unsigned SMEM_MACRO_ROWS  = 256;
  localparam int unsigned SMEM_MACRO_ADDR_W = 8;

  // ---------------------------------------------------------------------------
  // Global memory and AXI4
  // ---------------------------------------------------------------------------
  // A line is 16 words (64 bytes): line A[31:4], word A[3:0].
  localparam int unsigned LINE_WORDS    = 16;
  localparam int unsigned WORD_IDX_W    = 4;
  localparam int unsigned LINE_W        = ADDR_W - WORD_IDX_W;
  localparam int unsigned LINE_COUNT_W  = 5;
  localparam int unsigned READ_ENTRIES  = 64;
  localparam int unsigned READ_ID_W     = 6;
  localparam int unsigned WRITE_ENTRIES = 16;
  localparam int unsigned WRITE_IDX_W   = 4;

  localparam int unsigned AXI_ADDR_W = 34;
  localparam int unsigned AXI_DATA_W = 512;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W   = 6;

  localparam logic [7:0] AXI_LEN   = 8'd0;
  localparam logic [2:0] AXI_SIZE  = 3'd6;
  localparam logic [1:0] AXI_BURST = 2'b01;
  localparam logic       AXI_LOCK  = 1'b0;
  localparam logic [3:0] AXI_CACHE = 4'b0011;
  localparam logic [2:0] AXI_PROT  = 3'b000;
  localparam logic [3:0] AXI_QOS   = 4'd0;

  localparam logic [AXI_ID_W-1:0] WRITE_ID = '0;

  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Queues
  // ---------------------------------------------------------------------------
  localparam int unsigned PART_DEPTH       = 2;
  localparam int unsigned COMPLETION_DEPTH = LOAD_TAGS;

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned COUNTER_W  = 48;

  localparam logic [APB_ADDR_W-1:0] REG_ID        = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL      = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_SMEM_BASE = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS    = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_LINE  = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_INFO  = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_COUNT = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] REG_CNT_BASE  = 12'h100;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4D4C5301;

  // CTRL fields
  localparam int unsigned CTRL_SMEM_EN       = 0;
  localparam int unsigned CTRL_IRQ_WRITE_EN  = 1;
  localparam int unsigned CTRL_IRQ_PROTO_EN  = 2;
  localparam int unsigned CTRL_CNT_FREEZE    = 3;
  localparam int unsigned CTRL_CNT_CLEAR     = 4;

  // STATUS fields
  localparam int unsigned STATUS_IDLE        = 0;
  localparam int unsigned STATUS_WRITE_ERR   = 1;
  localparam int unsigned STATUS_PROTO_ERR   = 2;

  // Counters, each read as LO at REG_CNT_BASE + 8k and HI 4 bytes above
  typedef enum logic [3:0] {
    CNT_LOADS        = 4'd0,
    CNT_STORES       = 4'd1,
    CNT_LINE_READS   = 4'd2,
    CNT_LINE_WRITES  = 4'd3,
    CNT_PASSES       = 4'd4,
    CNT_CONFLICTS    = 4'd5,
    CNT_HAZARD_STALL = 4'd6,
    CNT_TABLE_STALL  = 4'd7,
    CNT_REQ_STALL    = 4'd8
  } counter_e;

  localparam int unsigned NUM_COUNTERS = 9;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef logic [NUM_LANES-1:0]                  lane_mask_t;
  typedef logic [NUM_LANES-1:0][LANE_W-1:0]      lane_data_t;
  typedef logic [NUM_LANES-1:0][NUM_LANES-1:0]   lane_matrix_t;

  // Window copy taken with each request
  typedef struct packed {
    logic                   en;
    logic [SMEM_BASE_W-1:0] base;
  } window_t;

  // Shared part of one instruction. Matrix bit [i][j] compares lanes i and j
  // and is only meaningful for j < i.
  typedef struct packed {
    logic                                 store;
    logic [LOAD_TAG_W-1:0]                tag;
    logic [WARP_W-1:0]                    warp;
    logic [PC_W-1:0]                      pc;
    lane_mask_t                           lanes;
    logic [NUM_LANES-1:0][BANK_W-1:0]     bank;
    logic [NUM_LANES-1:0][ROW_W-1:0]      row;
    lane_matrix_t                         same_bank;
    lane_matrix_t                         same_word;
    lane_data_t                           data;
  } shared_part_t;

  // Global part of one instruction
  typedef struct packed {
    logic                                 store;
    logic [LOAD_TAG_W-1:0]                tag;
    logic [WARP_W-1:0]                    warp;
    logic [PC_W-1:0]                      pc;
    lane_mask_t                           lanes;
    logic [NUM_LANES-1:0][LINE_W-1:0]     line;
    logic [NUM_LANES-1:0][WORD_IDX_W-1:0] word;
    lane_matrix_t                         same_line;
    lane_data_t                           data;
  } global_part_t;

  // One shared-memory pass. Lane data of a load leaves the memory unit two
  // cycles after the pass.
  typedef struct packed {
    logic                                 store;
    logic [LOAD_TAG_W-1:0]                tag;
    logic                                 last;
    logic [SMEM_BANKS-1:0]                bank_en;
    logic [SMEM_BANKS-1:0][ROW_W-1:0]     bank_row;
    logic [SMEM_BANKS-1:0][LANE_W-1:0]    bank_data;
    lane_mask_t                           lanes;
    logic [NUM_LANES-1:0][BANK_W-1:0]     lane_bank;
  } bank_pass_t;

  // One global line. data holds the merged store line, word w at bits
  // [32w+31:32w].
  typedef struct packed {
    logic                                 store;
    logic [LOAD_TAG_W-1:0]                tag;
    logic [WARP_W-1:0]                    warp;
    logic [PC_W-1:0]                      pc;
    logic                                 last;
    logic [LINE_W-1:0]                    line;
    lane_mask_t                           lanes;
    logic [NUM_LANES-1:0][WORD_IDX_W-1:0] offset;
    logic [LINE_WORDS-1:0]                strobe;
    lane_data_t                           data;
  } line_rec_t;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [AXI_ADDR_W-1:0] line_byte_addr(logic [LINE_W-1:0] line);
    return {line, 6'b000000};
  endfunction

  function automatic logic [AXI_STRB_W-1:0] word_to_byte_strobe(logic [LINE_WORDS-1:0] words);
    logic [AXI_STRB_W-1:0] bytes;
    for (int unsigned word = 0; word < LINE_WORDS; word++) begin
      bytes[4*word+:4] = {4{words[word]}};
    end
    return bytes;
  endfunction

endpackage
