// =============================================================================
// mws_fault_queue.sv
// Eight-entry queue of fault records
// =============================================================================

module mws_fault_queue
  import mws_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          mws_fault_if.queue fault
);

  localparam int unsigned PTR_W = $clog2(FAULT_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;

  fault_rec_t [FAULT_DEPTH-1:0] records;
  logic       [      PTR_W-1:0] read_ptr;
  logic       [      PTR_W-1:0] write_ptr;
  logic       [    COUNT_W-1:0] count;
  logic                         push;
  logic                         pop;

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------
  // A pop never makes room for a push in the same cycle, so push_ready depends
  // on the registered count alone.
  assign fault.push_ready = (count != COUNT_W'(FAULT_DEPTH));
  assign push             = fault.push_valid && fault.push_ready;
  assign pop              = fault.pop && (count != '0);

  // ---------------------------------------------------------------------------
  // Pointers and count
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (push) begin
      records[write_ptr] <= fault.push_rec;
    end
  end

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------
  assign fault.head_valid = (count != '0);
  assign fault.head_rec   = records[read_ptr];
  assign fault.full       = !fault.push_ready;
  assign fault.count      = count;

endmodule
