// =============================================================================
// mws_tb_apb_bus.sv
// APB4 requester signals and access tasks
// =============================================================================

interface mws_tb_apb_bus
  import mws_pkg::*;
  import mws_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic                    psel;
  logic                    penable;
  logic                    pwrite;
  logic [  APB_ADDR_W-1:0] paddr;
  logic [  APB_DATA_W-1:0] pwdata;
  logic [APB_DATA_W/8-1:0] pstrb;
  logic [             2:0] pprot;
  logic [  APB_DATA_W-1:0] prdata;
  logic                    pready;
  logic                    pslverr;

  int                      errors;
  bit                      busy;
  int                      accesses;
  int unsigned             next_ticket;
  int unsigned             serving;

  initial begin
    psel     = 1'b0;
    penable  = 1'b0;
    pwrite   = 1'b0;
    paddr    = '0;
    pwdata   = '0;
    pstrb    = '0;
    pprot    = '0;
    errors   = 0;
    busy        = 1'b0;
    accesses    = 0;
    next_ticket = 0;
    serving     = 0;
  end

  // ---------------------------------------------------------------------------
  // One access
  // ---------------------------------------------------------------------------
  // The bus is driven with blocking writes on the falling edge. Verilator can
  // commit two non-blocking writes of one variable made in the same time step
  // by a suspended task in the wrong order, which broke back-to-back accesses.
  // An access leaves one idle cycle behind it and returns on the falling edge
  // after its access phase, so a write has taken effect by then.
  // Accesses are served in the order they were called. A plain busy flag let a
  // requester that calls again in the same time step take the bus every time,
  // which starved the fault handler behind the background reads.
  task automatic access (input bit write, input apb_addr_t addr, input apb_data_t wdata,
                         input logic [APB_DATA_W/8-1:0] strb, output apb_data_t rdata,
                         output bit slverr, output bit aborted);
    bit          reset_seen;
    int unsigned ticket;

    ticket = next_ticket++;
    while (busy || ticket != serving) @(negedge clk);
    busy       = 1'b1;
    reset_seen = 1'b0;

    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : '0;
    pstrb   = write ? strb : '0;
    pprot   = 3'(accesses);
    @(posedge clk);
    reset_seen |= !rst_n;

    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    reset_seen |= !rst_n;

    rdata   = prdata;
    slverr  = pslverr;
    aborted = reset_seen;
    if (!reset_seen && pready !== 1'b1) begin
      errors++;
      $display("ERROR apb: pready not high in the access phase at 0x%03h", addr);
    end

    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    accesses++;
    serving++;
    busy = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Read and write with response check
  // ---------------------------------------------------------------------------
  task automatic read(input apb_addr_t addr, output apb_data_t data, input bit expect_error = 1'b0);
    bit slverr;
    bit aborted;

    access (1'b0, addr, '0, '0, data, slverr, aborted);
    if (!aborted && slverr !== expect_error) begin
      errors++;
      $display("ERROR apb: read 0x%03h pslverr %b, expected %b", addr, slverr, expect_error);
    end
    if (!aborted && expect_error && data !== '0) begin
      errors++;
      $display("ERROR apb: read 0x%03h with pslverr returned 0x%08h, expected 0", addr, data);
    end
  endtask

  task automatic write(input apb_addr_t addr, input apb_data_t data,
                       input logic [APB_DATA_W/8-1:0] strb = 4'hF, input bit expect_error = 1'b0);
    apb_data_t unused;
    bit        slverr;
    bit        aborted;

    access (1'b1, addr, data, strb, unused, slverr, aborted);
    if (!aborted && slverr !== expect_error) begin
      errors++;
      $display("ERROR apb: write 0x%03h <- 0x%08h strobe %h pslverr %b, expected %b", addr, data,
               strb, slverr, expect_error);
    end
  endtask

  task automatic read_check(input apb_addr_t addr, input apb_data_t expected,
                            input apb_data_t mask = '1, input string name = "");
    apb_data_t data;

    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $display("ERROR apb: %s at 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h)", name, addr,
               data, expected, mask);
    end
  endtask

  task automatic read_counter(input int unsigned sched, input int unsigned index,
                              output longint unsigned value);
    apb_data_t low;
    apb_data_t high;

    read(counter_address(sched, index), low);
    read(counter_address(sched, index) + 12'h4, high);
    if (high[31:16] !== '0) begin
      errors++;
      $display("ERROR apb: counter %0d/%0d HI reads 0x%08h, bits 31:16 must be 0", sched, index,
               high);
    end
    value = {16'h0, high[15:0], low};
  endtask

endinterface
