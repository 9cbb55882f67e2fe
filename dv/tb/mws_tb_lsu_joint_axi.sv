// =============================================================================
// mws_tb_lsu_joint_axi.sv
// AXI4 subordinate over the reference model memory
// =============================================================================

module mws_tb_lsu_joint_axi
  import mws_tb_pkg::*;
  import mws_dpi_pkg::*;
#(
    parameter int unsigned SALT = 32'h15B2
) (
    input logic clk,
    input logic rst_n,
    input int   seed,

    input  logic         axi_awvalid,
    output logic         axi_awready,
    input  logic [  5:0] axi_awid,
    input  logic [ 33:0] axi_awaddr,
    input  logic [  7:0] axi_awlen,
    input  logic [  2:0] axi_awsize,
    input  logic         axi_wvalid,
    output logic         axi_wready,
    input  logic [511:0] axi_wdata,
    input  logic [ 63:0] axi_wstrb,
    input  logic         axi_wlast,
    output logic         axi_bvalid,
    input  logic         axi_bready,
    output logic [  5:0] axi_bid,
    output logic [  1:0] axi_bresp,

    input  logic         axi_arvalid,
    output logic         axi_arready,
    input  logic [  5:0] axi_arid,
    input  logic [ 33:0] axi_araddr,
    input  logic [  7:0] axi_arlen,
    input  logic [  2:0] axi_arsize,
    output logic         axi_rvalid,
    input  logic         axi_rready,
    output logic [  5:0] axi_rid,
    output logic [511:0] axi_rdata,
    output logic [  1:0] axi_rresp,
    output logic         axi_rlast
);

  localparam int unsigned LINE_WORDS = 16;
  localparam int unsigned READ_IDS = 64;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  typedef struct {
    int unsigned line;
    bit          error;
  } read_expect_t;

  typedef struct {
    int unsigned line;
    bit [15:0]   words;
    bit [511:0]  data;
  } write_expect_t;

  typedef struct {
    int          id;
    int unsigned line;
    bit          error;
    longint      ar_cycle;
    longint      perform_at;
    longint      respond_at;
    bit          performed;
    bit [511:0]  data;
    logic [1:0]  resp;
  } read_t;

  typedef struct {
    int unsigned line;
    bit          has_address;
    bit          has_data;
    bit [15:0]   words;
    bit [511:0]  data;
    longint      ready_cycle;
    bit          scheduled;
    longint      perform_at;
    longint      respond_at;
    bit          performed;
  } write_t;

  // ---------------------------------------------------------------------------
  // Settings and state
  // ---------------------------------------------------------------------------
  int            latency_min;
  int            latency_max;
  int            ready_pct;
  bit            fixed;

  mws_tb_rng     rng;
  longint        now;
  read_expect_t  read_expect   [$];
  write_expect_t aw_expect     [$];
  write_expect_t w_expect      [$];
  read_t         reads         [$];
  write_t        writes        [$];
  int            address_count;
  int            data_count;
  bit            id_busy       [READ_IDS];
  bit            r_presenting;
  bit            b_presenting;
  longint        last_perform;
  longint        last_respond;

  bit            ar_waiting;
  bit            aw_waiting;
  bit            w_waiting;
  logic [ 39:0]  ar_held;
  logic [ 39:0]  aw_held;
  logic [576:0]  w_held;

  // Figures
  longint        ar_count;
  longint        aw_count;
  longint        error_reads;
  longint        read_latency_min;
  longint        read_latency_max;
  int            most_reads;

  initial begin
    rng              = new(SALT);
    latency_min      = 1;
    latency_max      = 1;
    ready_pct        = 100;
    fixed            = 1'b1;
    ar_count         = 0;
    aw_count         = 0;
    error_reads      = 0;
    read_latency_min = -1;
    read_latency_max = -1;
    most_reads       = 0;
    now              = 0;
    clear_state();
    axi_arready = 1'b0;
    axi_awready = 1'b0;
    axi_wready  = 1'b0;
    axi_rvalid  = 1'b0;
    axi_rid     = '0;
    axi_rdata   = '0;
    axi_rresp   = '0;
    axi_rlast   = 1'b0;
    axi_bvalid  = 1'b0;
    axi_bid     = '0;
    axi_bresp   = '0;
  end

  function automatic void fail(string message);
    tb.tb_fail($sformatf("joint AXI: %s", message));
  endfunction

  function automatic void clear_state();
    read_expect.delete();
    aw_expect.delete();
    w_expect.delete();
    reads.delete();
    writes.delete();
    foreach (id_busy[i]) id_busy[i] = 1'b0;
    address_count = 0;
    data_count    = 0;
    r_presenting  = 1'b0;
    b_presenting  = 1'b0;
    last_perform  = 0;
    last_respond  = 0;
    ar_waiting    = 1'b0;
    aw_waiting    = 1'b0;
    w_waiting     = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Set-up and expectations, called by the joint LSU model
  // ---------------------------------------------------------------------------
  // A fixed latency answers every access that many cycles after its address
  // (AR) or after the later of AW and W, with every ready high.
  function automatic void configure(int low, int high, int percent);
    latency_min = (low < 1) ? 1 : low;
    latency_max = (high < latency_min) ? latency_min : high;
    fixed       = latency_min == latency_max;
    ready_pct   = fixed ? 100 : percent;
  endfunction

  function automatic void expect_read(int unsigned line, bit error);
    read_expect.push_back('{line: line, error: error});
  endfunction

  function automatic void expect_write(int unsigned line, bit [15:0] words, bit [511:0] data);
    aw_expect.push_back('{line: line, words: words, data: data});
    w_expect.push_back('{line: line, words: words, data: data});
  endfunction

  function automatic bit quiet();
    return read_expect.size() == 0 && aw_expect.size() == 0 && w_expect.size() == 0 &&
        reads.size() == 0 && writes.size() == 0 && !r_presenting && !b_presenting;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  function automatic bit [511:0] read_line(int unsigned line);
    bit [511:0] data;
    int         unused;
    for (int word = 0; word < LINE_WORDS; word++)
      data[32*word+:32] = mws_mem_load(int'((line << 4) | word), unused);
    return data;
  endfunction

  function automatic bit [511:0] junk_line();
    bit [511:0] data;
    for (int word = 0; word < LINE_WORDS; word++) data[32*word+:32] = rng.next();
    return data;
  endfunction

  function automatic longint latency();
    return longint'(rng.between(latency_min, latency_max));
  endfunction

  function automatic longint between(longint low, longint high);
    if (high <= low) return low;
    return low + longint'(rng.below(int'(high - low + 1)));
  endfunction

  // Writes are performed and answered in address order, as they share ID 0.
  function automatic void schedule_write(int index);
    longint respond;
    respond = writes[index].ready_cycle + latency();
    if (respond <= last_respond) respond = last_respond + 1;
    writes[index].scheduled  = 1'b1;
    writes[index].respond_at = respond;
    writes[index].perform_at = fixed ? writes[index].ready_cycle :
        between(writes[index].ready_cycle, respond - 1);
    if (writes[index].perform_at < last_perform) writes[index].perform_at = last_perform;
    last_perform = writes[index].perform_at;
    last_respond = respond;
  endfunction

  function automatic void perform_write(int index);
    writes[index].performed = 1'b1;
    for (int word = 0; word < LINE_WORDS; word++) begin
      if (writes[index].words[word])
        mws_mem_store(int'((writes[index].line << 4) | word), int'(writes[index].data[32*word+:32]));
    end
  endfunction

  function automatic void perform_read(int index);
    reads[index].performed = 1'b1;
    if (reads[index].error) begin
      reads[index].resp = rng.chance(50) ? RESP_SLVERR : RESP_DECERR;
      reads[index].data = junk_line();
    end else begin
      reads[index].resp = (!fixed && rng.chance(10)) ? RESP_EXOKAY : RESP_OKAY;
      reads[index].data = read_line(reads[index].line);
    end
  endfunction

  function automatic int due_read(longint next);
    int due[$];
    int oldest;
    foreach (reads[i]) if (reads[i].performed && reads[i].respond_at <= next) due.push_back(i);
    if (due.size() == 0) return -1;
    if (!fixed) return due[rng.below(due.size())];
    oldest = due[0];
    foreach (due[k]) if (reads[due[k]].respond_at < reads[oldest].respond_at) oldest = due[k];
    return oldest;
  endfunction

  // ---------------------------------------------------------------------------
  // Addresses and data against the takes
  // ---------------------------------------------------------------------------
  function automatic void check_shape(string channel, logic [33:0] addr, logic [7:0] len,
                                      logic [2:0] size);
    if ($isunknown({addr, len, size})) fail($sformatf("%s payload has unknown bits", channel));
    if (len !== 8'd0 || size !== 3'd6)
      fail($sformatf("%s LEN %0d SIZE %0d, expected one 64-byte beat", channel, len, size));
    if (addr[5:0] !== 6'd0) fail($sformatf("%s address 0x%09h not line aligned", channel, addr));
  endfunction

  function automatic void take_read();
    read_t       read;
    int unsigned line;

    check_shape("AR", axi_araddr, axi_arlen, axi_arsize);
    line = int'(axi_araddr[33:6]);
    if (id_busy[axi_arid]) fail($sformatf("AR ID %0d reused while its read is out", axi_arid));
    id_busy[axi_arid] = 1'b1;

    read.error = 1'b0;
    if (read_expect.size() == 0) begin
      fail($sformatf("AR of line 0x%07h with no global load line taken", line));
    end else begin
      if (read_expect[0].line != line)
        fail($sformatf("AR of line 0x%07h, expected line 0x%07h next", line, read_expect[0].line));
      read.error = read_expect[0].error;
      void'(read_expect.pop_front());
    end

    read.id         = int'(axi_arid);
    read.line       = line;
    read.ar_cycle   = now;
    read.respond_at = now + latency();
    read.perform_at = fixed ? now : between(now, read.respond_at - 1);
    read.performed  = 1'b0;
    read.data       = '0;
    read.resp       = RESP_OKAY;
    reads.push_back(read);
    ar_count++;
    if (reads.size() > most_reads) most_reads = reads.size();
  endfunction

  function automatic void take_write_address();
    int unsigned line;

    check_shape("AW", axi_awaddr, axi_awlen, axi_awsize);
    if (axi_awid !== '0) fail($sformatf("AWID %0d, expected 0", axi_awid));
    line = int'(axi_awaddr[33:6]);
    if (aw_expect.size() == 0) begin
      fail($sformatf("AW of line 0x%07h with no global store line taken", line));
    end else begin
      if (aw_expect[0].line != line)
        fail($sformatf("AW of line 0x%07h, expected line 0x%07h next", line, aw_expect[0].line));
      void'(aw_expect.pop_front());
    end
    if (address_count == writes.size()) writes.push_back('{line: line, default: '0});
    else writes[address_count].line = line;
    writes[address_count].has_address = 1'b1;
    writes[address_count].ready_cycle = now;
    address_count++;
    aw_count++;
  endfunction

  function automatic void take_write_data();
    bit [15:0] words;

    if ($isunknown({axi_wstrb, axi_wlast})) fail("W strobe or WLAST unknown");
    if (axi_wlast !== 1'b1) fail("WLAST low");
    for (int word = 0; word < LINE_WORDS; word++) begin
      words[word] = axi_wstrb[4*word];
      if (axi_wstrb[4*word+:4] != {4{words[word]}})
        fail($sformatf("WSTRB 0x%016h splits word %0d", axi_wstrb, word));
      if (!words[word] && axi_wdata[32*word+:32] !== '0)
        fail($sformatf("W word %0d without strobe has data 0x%08h", word, axi_wdata[32*word+:32]));
    end
    if (w_expect.size() == 0) begin
      fail("W with no global store line taken");
    end else begin
      if (words != w_expect[0].words)
        fail($sformatf("W of line 0x%07h writes words 0x%04h, expected 0x%04h", w_expect[0].line,
                       words, w_expect[0].words));
      for (int word = 0; word < LINE_WORDS; word++) begin
        if (w_expect[0].words[word] && axi_wdata[32*word+:32] !== w_expect[0].data[32*word+:32])
          fail($sformatf("W of line 0x%07h word %0d is 0x%08h, expected 0x%08h", w_expect[0].line,
                         word, axi_wdata[32*word+:32], w_expect[0].data[32*word+:32]));
      end
      void'(w_expect.pop_front());
    end
    if (data_count == writes.size()) writes.push_back('{default: '0});
    writes[data_count].has_data = 1'b1;
    writes[data_count].words    = words;
    writes[data_count].data     = axi_wdata;
    if (now > writes[data_count].ready_cycle) writes[data_count].ready_cycle = now;
    data_count++;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    bit ar_fire;
    bit aw_fire;
    bit w_fire;
    int chosen;

    now++;
    if (!rst_n) begin
      if (axi_arvalid !== 1'b0 || axi_awvalid !== 1'b0 || axi_wvalid !== 1'b0)
        fail("AXI valid high in reset");
      rng.reseed(seed ^ SALT);
      clear_state();
      axi_rvalid  <= 1'b0;
      axi_bvalid  <= 1'b0;
      axi_arready <= 1'b1;
      axi_awready <= 1'b1;
      axi_wready  <= 1'b1;
    end else begin
      // Handshake rules
      if ($isunknown({axi_arvalid, axi_awvalid, axi_wvalid})) fail("AXI valid unknown");
      if (axi_rready !== 1'b1 || axi_bready !== 1'b1) fail("RREADY or BREADY low outside reset");
      if (ar_waiting && (axi_arvalid !== 1'b1 || ar_held !== {axi_arid, axi_araddr}))
        fail("AR valid or payload changed before its transfer");
      if (aw_waiting && (axi_awvalid !== 1'b1 || aw_held !== {axi_awid, axi_awaddr}))
        fail("AW valid or payload changed before its transfer");
      if (w_waiting && (axi_wvalid !== 1'b1 || w_held !== {axi_wdata, axi_wstrb, axi_wlast}))
        fail("W valid or payload changed before its transfer");

      ar_fire    = axi_arvalid === 1'b1 && axi_arready;
      aw_fire    = axi_awvalid === 1'b1 && axi_awready;
      w_fire     = axi_wvalid === 1'b1 && axi_wready;
      ar_waiting = axi_arvalid === 1'b1 && !axi_arready;
      aw_waiting = axi_awvalid === 1'b1 && !axi_awready;
      w_waiting  = axi_wvalid === 1'b1 && !axi_wready;
      ar_held    = {axi_arid, axi_araddr};
      aw_held    = {axi_awid, axi_awaddr};
      w_held     = {axi_wdata, axi_wstrb, axi_wlast};

      // Responses taken
      if (axi_rvalid) begin
        foreach (reads[i]) begin
          if (reads[i].id == int'(axi_rid)) begin
            if (read_latency_min < 0 || now - reads[i].ar_cycle < read_latency_min)
              read_latency_min = now - reads[i].ar_cycle;
            if (now - reads[i].ar_cycle > read_latency_max)
              read_latency_max = now - reads[i].ar_cycle;
            if (reads[i].error) error_reads++;
            id_busy[reads[i].id] = 1'b0;
            reads.delete(i);
            break;
          end
        end
        r_presenting = 1'b0;
      end
      if (axi_bvalid) begin
        void'(writes.pop_front());
        address_count--;
        data_count--;
        b_presenting = 1'b0;
      end

      // Addresses and data taken
      if (ar_fire) take_read();
      if (aw_fire) take_write_address();
      if (w_fire) take_write_data();
      foreach (writes[i]) begin
        if (writes[i].has_address && writes[i].has_data && !writes[i].scheduled) schedule_write(i);
      end

      // Accesses performed
      foreach (writes[i]) begin
        if (writes[i].scheduled && !writes[i].performed && writes[i].perform_at <= now)
          perform_write(i);
      end
      foreach (reads[i]) begin
        if (!reads[i].performed && reads[i].perform_at <= now) perform_read(i);
      end

      // Next R and B
      chosen = due_read(now + 1);
      if (chosen >= 0) begin
        r_presenting = 1'b1;
        axi_rvalid <= 1'b1;
        axi_rid    <= 6'(reads[chosen].id);
        axi_rdata  <= reads[chosen].data;
        axi_rresp  <= reads[chosen].resp;
        axi_rlast  <= 1'b1;
      end else begin
        axi_rvalid <= 1'b0;
      end
      if (writes.size() > 0 && writes[0].performed && writes[0].respond_at <= now + 1) begin
        b_presenting = 1'b1;
        axi_bvalid <= 1'b1;
        axi_bid    <= '0;
        axi_bresp  <= (!fixed && rng.chance(10)) ? RESP_EXOKAY : RESP_OKAY;
      end else begin
        axi_bvalid <= 1'b0;
      end

      // Readies
      axi_arready <= rng.chance(ready_pct);
      axi_awready <= rng.chance(ready_pct);
      axi_wready  <= rng.chance(ready_pct);
    end
  end

endmodule
