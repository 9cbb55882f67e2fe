// =============================================================================
// mws_lsu_tb_apb_bus.sv
// APB4 requester signals and access tasks
// =============================================================================

interface mws_lsu_tb_apb_bus
  import mws_lsu_pkg::APB_ADDR_W;
  import mws_lsu_pkg::APB_DATA_W;
  import mws_lsu_tb_pkg::*;
(
    input logic clk,
    input int   cycle
);

  logic                           psel;
  logic                           penable;
  logic                           pwrite;
  logic        [  APB_ADDR_W-1:0] paddr;
  logic        [  APB_DATA_W-1:0] pwdata;
  logic        [APB_DATA_W/8-1:0] pstrb;
  logic        [             2:0] pprot;
  logic        [  APB_DATA_W-1:0] prdata;
  logic                           pready;
  logic                           pslverr;

  int                             errors;
  bit                             busy;
  int                             accesses;
  int unsigned                    next_ticket;
  int unsigned                    serving;
  int                             last_access_cycle;

  initial begin
    psel              = 1'b0;
    penable           = 1'b0;
    pwrite            = 1'b0;
    paddr             = '0;
    pwdata            = '0;
    pstrb             = '0;
    pprot             = '0;
    errors            = 0;
    busy              = 1'b0;
    accesses          = 0;
    next_ticket       = 0;
    serving           = 0;
    last_access_cycle = -1;
  end

  // ---------------------------------------------------------------------------
  // One access
  // ---------------------------------------------------------------------------
  // The bus is driven with blocking writes on the falling edge, and the access
  // returns on the falling edge after its access phase, so a write has taken
  // effect by then. Accesses are served in the order they were called. With
  // access_cycle >= 0 the access phase falls in exactly that cycle, and with
  // chained set the setup phase follows the previous access phase at once.
  task automatic access (input bit write, input apb_addr_t addr, input apb_data_t wdata,
                         input logic [3:0] strb, output apb_data_t rdata, output bit slverr,
                         input int access_cycle = -1, input bit chained = 1'b0);
    int unsigned ticket;

    ticket = next_ticket++;
    while (busy || ticket != serving) @(negedge clk);
    busy = 1'b1;

    if (access_cycle >= 0) begin
      if (access_cycle <= cycle) begin
        errors++;
        $display("ERROR apb: access asked for cycle %0d at cycle %0d", access_cycle, cycle);
      end
      while (cycle < access_cycle - 1) @(negedge clk);
    end else if (!chained || psel !== 1'b1) begin
      @(negedge clk);
    end

    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = write ? wdata : random_below(32'hFFFF_FFFF);
    pstrb   = strb;
    pprot   = 3'(accesses);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    rdata             = prdata;
    slverr            = pslverr;
    last_access_cycle = cycle;

    @(negedge clk);
    penable = 1'b0;
    if (!chained) begin
      psel   = 1'b0;
      pwrite = 1'b0;
    end
    accesses++;
    serving++;
    busy = 1'b0;
  endtask

  // Ends a chain of accesses
  task automatic release_bus();
    while (busy) @(negedge clk);
    psel   = 1'b0;
    pwrite = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Reads and writes
  // ---------------------------------------------------------------------------
  task automatic read(input apb_addr_t addr, output apb_data_t data, input int access_cycle = -1);
    bit slverr;
    access (1'b0, addr, '0, 4'(accesses), data, slverr, access_cycle);
  endtask

  task automatic write(input apb_addr_t addr, input apb_data_t data, input logic [3:0] strb = 4'hF,
                       input int access_cycle = -1);
    apb_data_t unused;
    bit        slverr;
    access (1'b1, addr, data, strb, unused, slverr, access_cycle);
  endtask

  task automatic read_check(input apb_addr_t addr, input apb_data_t expected,
                            input apb_data_t mask = '1, input string name = "");
    apb_data_t data;
    read(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      errors++;
      $display("ERROR apb: %s at 0x%03h reads 0x%08h, expected 0x%08h (mask 0x%08h) at cycle %0d",
               name, addr, data, expected, mask, cycle);
    end
  endtask

  task automatic read_counter(input int unsigned index, output longint unsigned value);
    apb_data_t low;
    apb_data_t high;
    read(counter_address(index), low);
    read(counter_address(index) + 12'h4, high);
    value = {16'h0, high[15:0], low};
  endtask

endinterface
