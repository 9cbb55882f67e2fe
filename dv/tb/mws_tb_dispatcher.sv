// =============================================================================
// mws_tb_dispatcher.sv
// Workgroup dispatcher driving the launch port
// =============================================================================

module mws_tb_dispatcher
  import mws_pkg::*;
  import mws_dpi_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input int   launch_gap,

    output logic                 launch_valid,
    input  logic                 launch_ready,
    output logic [     WG_W-1:0] launch_wg,
    output logic [WG_SIZE_W-1:0] launch_wg_size,
    output logic [     PC_W-1:0] launch_pc,
    output logic [NUM_LANES-1:0] launch_mask,

    input logic            done_valid,
    input logic            done_ready,
    input logic [WG_W-1:0] done_wg,

    output int   launch_index,
    output logic finished,
    output int   groups
);

  typedef struct {
    int unsigned wg;
    int unsigned wg_size;
    int unsigned pc;
    int unsigned mask;
    int          index;
  } entry_t;

  entry_t      entries      [     $];
  int unsigned position;
  int unsigned gap_left;
  int unsigned remaining    [NUM_WG];
  bit          awaiting_done[NUM_WG];

  initial begin
    launch_valid   = 1'b0;
    launch_wg      = '0;
    launch_wg_size = '0;
    launch_pc      = '0;
    launch_mask    = '0;
    launch_index   = -1;
    position       = 0;
    gap_left       = 0;
    groups         = 0;
  end

  // ---------------------------------------------------------------------------
  // Launch lists
  // ---------------------------------------------------------------------------
  // A list keeps its place across a reset, which restarts it from entry 0.
  task automatic load_model();
    int wg;
    int wg_size;
    int pc;
    int mask;

    entries.delete();
    for (int index = 0; index < mws_model_num_launches(); index++) begin
      mws_model_launch_info(index, wg, wg_size, pc, mask);
      entries.push_back('{wg: wg, wg_size: wg_size, pc: pc, mask: mask, index: index});
    end
    position = 0;
    groups   = count_groups();
  endtask

  task automatic load_directed(input int unsigned wg, input int unsigned wg_size,
                               input int unsigned pc, input int unsigned mask);
    entries.push_back('{wg: wg, wg_size: wg_size, pc: pc, mask: mask, index: -1});
    groups = count_groups();
  endtask

  task automatic clear();
    entries.delete();
    position = 0;
    groups   = 0;
  endtask

  // Workgroup instances in the list, one completion expected for each
  function automatic int count_groups();
    int unsigned left  [NUM_WG];
    int          total;

    total = 0;
    foreach (left[wg]) left[wg] = 0;
    foreach (entries[i]) begin
      if (left[entries[i].wg] == 0) begin
        total++;
        left[entries[i].wg] = (entries[i].wg_size == 0) ? 0 : entries[i].wg_size - 1;
      end else begin
        left[entries[i].wg]--;
      end
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Launch sequencing
  // ---------------------------------------------------------------------------
  // An index is reused only after the completion of its previous group.
  function automatic bit may_launch(int unsigned at);
    entry_t entry;
    if (!enable || at >= entries.size()) return 1'b0;
    entry = entries[at];
    return !(remaining[entry.wg] == 0 && awaiting_done[entry.wg]);
  endfunction

  // A launch into an open workgroup carries a random size, which the block
  // must ignore
  task automatic present(int unsigned at);
    launch_valid   <= 1'b1;
    launch_wg      <= WG_W'(entries[at].wg);
    launch_wg_size <= (remaining[entries[at].wg] != 0) ? WG_SIZE_W'($urandom) :
        WG_SIZE_W'(entries[at].wg_size);
    launch_pc      <= PC_W'(entries[at].pc);
    launch_mask    <= NUM_LANES'(entries[at].mask);
    launch_index   <= entries[at].index;
  endtask

  // The first entry is presented during reset, so a transfer can happen in the
  // first cycle after reset.
  always @(posedge clk) begin
    if (!rst_n) begin
      position = 0;
      gap_left = 0;
      foreach (remaining[wg]) begin
        remaining[wg]     = 0;
        awaiting_done[wg] = 1'b0;
      end
      launch_valid <= 1'b0;
      if (may_launch(0)) present(0);
    end else begin
      if (done_valid && done_ready) awaiting_done[done_wg] = 1'b0;

      if (launch_valid && launch_ready) begin
        if (remaining[launch_wg] == 0) begin
          remaining[launch_wg] = (launch_wg_size == 0) ? 0 : int'(launch_wg_size) - 1;
        end else begin
          remaining[launch_wg]--;
        end
        if (remaining[launch_wg] == 0) awaiting_done[launch_wg] = 1'b1;
        position++;
        gap_left = launch_gap;
      end

      if (!launch_valid || launch_ready) begin
        launch_valid <= 1'b0;
        if (gap_left > 0) begin
          gap_left--;
        end else if (may_launch(position)) begin
          present(position);
        end
      end
    end
  end

  assign finished = position >= entries.size();

endmodule
