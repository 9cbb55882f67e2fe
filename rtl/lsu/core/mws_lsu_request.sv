// =============================================================================
// mws_lsu_request.sv
// Request intake, address split and part queues
// =============================================================================

module mws_lsu_request
  import mws_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Core request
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

    mws_lsu_cfg_if.request   cfg,
    mws_lsu_spart_if.source  spart,
    mws_lsu_gpart_if.source  gpart,
    mws_lsu_open_if.request  open,
    mws_lsu_event_if.request events
);

  localparam int unsigned PART_PTR_W = $clog2(PART_DEPTH);
  localparam int unsigned PART_COUNT_W = PART_PTR_W + 1;
  localparam logic [PART_COUNT_W-1:0] PART_FULL = PART_COUNT_W'(PART_DEPTH);

  if (PART_DEPTH != (1 << PART_PTR_W)) begin : g_bad_depth
    $error("the part queue pointers wrap by overflow, so PART_DEPTH must be a power of two");
  end

  // ---------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------
  logic                          in_valid;
  logic                          in_store;
  logic       [  LOAD_TAG_W-1:0] in_tag;
  logic       [      WARP_W-1:0] in_warp;
  logic       [        PC_W-1:0] in_pc;
  lane_mask_t                    in_mask;
  logic       [       IMM_W-1:0] in_imm;
  lane_data_t                    in_addr;
  lane_data_t                    in_data;
  window_t                       in_window;

  logic                          take;
  logic                          leave;
  logic                          shared_room;
  logic                          global_room;

  logic       [PART_COUNT_W-1:0] shared_count;
  logic       [PART_COUNT_W-1:0] global_count;

  // A pop in this cycle does not count as room, so ready needs registers only
  assign shared_room   = (shared_count != PART_FULL);
  assign global_room   = (global_count != PART_FULL);
  assign lsu_req_ready = rst_n && (!in_valid || (shared_room && global_room));
  assign take          = lsu_req_valid && lsu_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else if (take) begin
      in_valid <= 1'b1;
    end else if (leave) begin
      in_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      in_store  <= lsu_req_store;
      in_tag    <= lsu_req_tag;
      in_warp   <= lsu_req_warp;
      in_pc     <= lsu_req_pc;
      in_mask   <= lsu_req_mask;
      in_imm    <= lsu_req_imm;
      in_addr   <= lsu_req_addr;
      in_data   <= lsu_req_data;
      in_window <= '{en: cfg.smem_en, base: cfg.smem_base};
    end
  end

  // ---------------------------------------------------------------------------
  // Addresses and split
  // ---------------------------------------------------------------------------
  logic       [ADDR_W-1:0] offset;
  lane_data_t              word_addr;
  lane_mask_t              shared_lanes;
  lane_mask_t              global_lanes;
  logic                    need_shared;
  logic                    need_global;

  assign offset = {{(ADDR_W - IMM_W) {in_imm[IMM_W-1]}}, in_imm};

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    assign word_addr[lane] = in_addr[lane] + offset;
    assign shared_lanes[lane] = in_mask[lane] && in_window.en
        && (word_addr[lane][ADDR_W-1:SMEM_OFFSET_W] == in_window.base);
    assign global_lanes[lane] = in_mask[lane] && !shared_lanes[lane];
  end

  assign need_shared = |shared_lanes;
  assign need_global = |global_lanes;

  // ---------------------------------------------------------------------------
  // Lane pair matrices
  // ---------------------------------------------------------------------------
  // Only the lower triangle (j < i) is filled. The rest is tied low.
  lane_matrix_t same_bank;
  lane_matrix_t same_word;
  lane_matrix_t same_line;

  always_comb begin
    same_bank = '0;
    same_word = '0;
    same_line = '0;
    for (int i = 1; i < NUM_LANES; i++) begin
      for (int j = 0; j < i; j++) begin
        same_bank[i][j] = (word_addr[i][BANK_W-1:0] == word_addr[j][BANK_W-1:0]);
        same_word[i][j] = (word_addr[i][SMEM_OFFSET_W-1:0] == word_addr[j][SMEM_OFFSET_W-1:0]);
        same_line[i][j] = (word_addr[i][ADDR_W-1:WORD_IDX_W] == word_addr[j][ADDR_W-1:WORD_IDX_W]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Parts
  // ---------------------------------------------------------------------------
  shared_part_t shared_new;
  global_part_t global_new;

  always_comb begin
    shared_new.store     = in_store;
    shared_new.tag       = in_tag;
    shared_new.warp      = in_warp;
    shared_new.pc        = in_pc;
    shared_new.lanes     = shared_lanes;
    shared_new.same_bank = same_bank;
    shared_new.same_word = same_word;
    shared_new.data      = in_data;

    global_new.store     = in_store;
    global_new.tag       = in_tag;
    global_new.warp      = in_warp;
    global_new.pc        = in_pc;
    global_new.lanes     = global_lanes;
    global_new.same_line = same_line;
    global_new.data      = in_data;

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      shared_new.bank[lane] = word_addr[lane][BANK_W-1:0];
      shared_new.row[lane]  = word_addr[lane][SMEM_OFFSET_W-1:BANK_W];
      global_new.line[lane] = word_addr[lane][ADDR_W-1:WORD_IDX_W];
      global_new.word[lane] = word_addr[lane][WORD_IDX_W-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Leaving the input register
  // ---------------------------------------------------------------------------
  logic shared_push;
  logic global_push;

  assign leave = in_valid && (!need_shared || shared_room) && (!need_global || global_room);
  assign shared_push = leave && need_shared;
  assign global_push = leave && need_global;

  // A load with a zero mask still opens its entry, with neither part
  assign open.valid = rst_n && leave && !in_store;
  assign open.tag = in_tag;
  assign open.has_shared = need_shared;
  assign open.has_global = need_global;

  // ---------------------------------------------------------------------------
  // Shared part queue
  // ---------------------------------------------------------------------------
  shared_part_t [PART_DEPTH-1:0] shared_entry;
  logic         [PART_PTR_W-1:0] shared_read_ptr;
  logic         [PART_PTR_W-1:0] shared_write_ptr;
  logic                          shared_pop;

  assign spart.valid = rst_n && (shared_count != '0);
  assign spart.part  = shared_entry[shared_read_ptr];
  assign shared_pop  = spart.valid && spart.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shared_read_ptr  <= '0;
      shared_write_ptr <= '0;
      shared_count     <= '0;
    end else begin
      if (shared_push) begin
        shared_write_ptr <= shared_write_ptr + 1'b1;
      end
      if (shared_pop) begin
        shared_read_ptr <= shared_read_ptr + 1'b1;
      end
      shared_count <= shared_count + PART_COUNT_W'(shared_push) - PART_COUNT_W'(shared_pop);
    end
  end

  for (genvar entry = 0; entry < PART_DEPTH; entry++) begin : g_shared_entry
    always_ff @(posedge clk) begin
      if (shared_push && (shared_write_ptr == PART_PTR_W'(entry))) begin
        shared_entry[entry] <= shared_new;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Global part queue
  // ---------------------------------------------------------------------------
  global_part_t [PART_DEPTH-1:0] global_entry;
  logic         [PART_PTR_W-1:0] global_read_ptr;
  logic         [PART_PTR_W-1:0] global_write_ptr;
  logic                          global_pop;

  assign gpart.valid = rst_n && (global_count != '0);
  assign gpart.part  = global_entry[global_read_ptr];
  assign global_pop  = gpart.valid && gpart.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      global_read_ptr  <= '0;
      global_write_ptr <= '0;
      global_count     <= '0;
    end else begin
      if (global_push) begin
        global_write_ptr <= global_write_ptr + 1'b1;
      end
      if (global_pop) begin
        global_read_ptr <= global_read_ptr + 1'b1;
      end
      global_count <= global_count + PART_COUNT_W'(global_push) - PART_COUNT_W'(global_pop);
    end
  end

  for (genvar entry = 0; entry < PART_DEPTH; entry++) begin : g_global_entry
    always_ff @(posedge clk) begin
      if (global_push && (global_write_ptr == PART_PTR_W'(entry))) begin
        global_entry[entry] <= global_new;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------
  assign events.load_taken   = take && !lsu_req_store;
  assign events.store_taken  = take && lsu_req_store;
  assign events.req_stall    = rst_n && lsu_req_valid && !lsu_req_ready;
  assign events.request_busy = in_valid || (shared_count != '0) || (global_count != '0);

endmodule
