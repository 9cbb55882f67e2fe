// =============================================================================
// mws_lsu_tb_axi.sv
// AXI4 subordinate with word memory and protocol checks
// =============================================================================

module mws_lsu_tb_axi
  import mws_lsu_pkg::*;
  import mws_lsu_tb_pkg::*;
  import mws_lsu_dpi_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reset_last,
    input int   cycle,

    input  logic                  axi_awvalid,
    output logic                  axi_awready,
    input  logic [  AXI_ID_W-1:0] axi_awid,
    input  logic [AXI_ADDR_W-1:0] axi_awaddr,
    input  logic [           7:0] axi_awlen,
    input  logic [           2:0] axi_awsize,
    input  logic [           1:0] axi_awburst,
    input  logic                  axi_awlock,
    input  logic [           3:0] axi_awcache,
    input  logic [           2:0] axi_awprot,
    input  logic [           3:0] axi_awqos,

    input  logic                  axi_wvalid,
    output logic                  axi_wready,
    input  logic [AXI_DATA_W-1:0] axi_wdata,
    input  logic [AXI_STRB_W-1:0] axi_wstrb,
    input  logic                  axi_wlast,

    output logic                axi_bvalid,
    input  logic                axi_bready,
    output logic [AXI_ID_W-1:0] axi_bid,
    output logic [         1:0] axi_bresp,

    input  logic                  axi_arvalid,
    output logic                  axi_arready,
    input  logic [  AXI_ID_W-1:0] axi_arid,
    input  logic [AXI_ADDR_W-1:0] axi_araddr,
    input  logic [           7:0] axi_arlen,
    input  logic [           2:0] axi_arsize,
    input  logic [           1:0] axi_arburst,
    input  logic                  axi_arlock,
    input  logic [           3:0] axi_arcache,
    input  logic [           2:0] axi_arprot,
    input  logic [           3:0] axi_arqos,

    output logic                  axi_rvalid,
    input  logic                  axi_rready,
    output logic [  AXI_ID_W-1:0] axi_rid,
    output logic [AXI_DATA_W-1:0] axi_rdata,
    output logic [           1:0] axi_rresp,
    output logic                  axi_rlast,

    output logic r_stray,
    output logic b_stray
);

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------
  localparam longint NEVER = -1000;

  // An entry is raised again on AR, and a held line raised on AR or AW, three
  // cycles after the R or B that freed it at the earliest.
  localparam longint FREE_DELAY = 3;

  typedef struct {
    int          id;
    int unsigned line;
    longint      ar_cycle;
    longint      perform_at;
    longint      respond_at;
    bit          performed;
    bit [511:0]  data;
    logic [1:0]  resp;
  } read_t;

  typedef struct {
    int unsigned line;
    longint      aw_cycle;
    bit          has_data;
    longint      w_cycle;
    bit [511:0]  data;
    bit [63:0]   strobe;
    bit          scheduled;
    longint      perform_at;
    longint      respond_at;
    bit          performed;
    logic [1:0]  resp;
  } write_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strobe;
    longint     cycle;
  } data_t;

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------
  int                  ar_ready_pct;
  int                  aw_ready_pct;
  int                  w_ready_pct;
  int                  stretch_max;
  int                  run_max;
  int                  latency_min;
  int                  latency_max;
  int                  fixed_latency;
  bit                  reorder;
  bit                  hold_ar;
  bit                  hold_aw;
  bit                  hold_w;
  bit                  vary_okay;

  // Real B responses wait until this cycle
  longint              b_not_before;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  int unsigned         memory          [int unsigned];
  int                  poison          [int unsigned];

  read_t               reads           [ $];
  write_t              writes          [ $];
  data_t               early_data      [ $];
  longint              last_perform;
  longint              last_respond;

  // Read table entries seen on AR, and the lines with reads or writes out
  bit                  id_busy         [64];
  longint              id_freed        [64];
  int                  line_reads      [int unsigned];
  longint              line_read_done  [int unsigned];
  int                  line_writes     [int unsigned];
  longint              line_write_done [int unsigned];

  // Response channels
  bit                  r_presenting;
  int                  r_index_id;
  bit                  b_presenting;

  // Stray responses asked for, each with the cycle it must be presented in
  // or 0 for the first free cycle
  int                  stray_r_ids     [ $];
  longint              stray_r_cycles  [ $];
  int                  stray_r_with_ar;
  int                  stray_b_ids     [ $];
  logic        [  1:0] stray_b_resps   [ $];
  longint              stray_b_cycles  [ $];
  int                  stray_b_with_aw;
  logic        [  1:0] stray_b_aw_resp;

  // Strays that repeat a real R of an armed ID, or the next real B, in the
  // cycle after it
  logic        [  1:0] stray_r_follow  [int];
  logic        [  1:0] stray_b_follow  [ $];
  bit                  follow_r;
  int                  follow_r_id;
  logic        [  1:0] follow_r_resp;
  bit                  follow_b;
  logic        [  1:0] follow_b_resp;

  // Previous cycle, for the handshake rules
  logic                ar_waiting;
  logic                aw_waiting;
  logic                w_waiting;
  logic        [ 64:0] ar_held;
  logic        [ 64:0] aw_held;
  logic        [576:0] w_held;

  ready_source         ar_source;
  ready_source         aw_source;
  ready_source         w_source;

  // Statistics
  int                  errors;
  longint              ar_count;
  longint              aw_count;
  longint              w_count;
  longint              r_count;
  longint              b_count;
  longint              stray_r_sent;
  longint              stray_b_sent;
  int                  reads_out;
  int                  writes_out;
  int                  most_reads;
  int                  most_writes;
  longint              last_b_cycle;

  initial begin
    ar_ready_pct    = 100;
    aw_ready_pct    = 100;
    w_ready_pct     = 100;
    stretch_max     = 0;
    run_max         = 0;
    latency_min     = 1;
    latency_max     = 8;
    fixed_latency   = 0;
    reorder         = 1'b1;
    hold_ar         = 1'b0;
    hold_aw         = 1'b0;
    hold_w          = 1'b0;
    vary_okay       = 1'b1;
    b_not_before    = 0;
    errors          = 0;
    ar_count        = 0;
    aw_count        = 0;
    w_count         = 0;
    r_count         = 0;
    b_count         = 0;
    stray_r_sent    = 0;
    stray_b_sent    = 0;
    stray_r_with_ar = 0;
    stray_b_with_aw = 0;
    stray_b_aw_resp = AXI_RESP_OKAY;
    most_reads      = 0;
    most_writes     = 0;
    ar_source       = new();
    aw_source       = new();
    w_source        = new();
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
    r_stray     = 1'b0;
    b_stray     = 1'b0;
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR axi: %s at cycle %0d", message, cycle);
  endfunction

  function automatic void clear_state();
    reads.delete();
    writes.delete();
    early_data.delete();
    line_reads.delete();
    line_read_done.delete();
    line_writes.delete();
    line_write_done.delete();
    stray_r_ids.delete();
    stray_r_cycles.delete();
    stray_b_ids.delete();
    stray_b_resps.delete();
    stray_b_cycles.delete();
    stray_r_with_ar = 0;
    stray_b_with_aw = 0;
    stray_r_follow.delete();
    stray_b_follow.delete();
    follow_r = 1'b0;
    follow_b = 1'b0;
    foreach (id_busy[i]) begin
      id_busy[i]  = 1'b0;
      id_freed[i] = NEVER;
    end
    last_perform = 0;
    last_respond = 0;
    r_presenting = 1'b0;
    b_presenting = 1'b0;
    ar_waiting   = 1'b0;
    aw_waiting   = 1'b0;
    w_waiting    = 1'b0;
    reads_out    = 0;
    writes_out   = 0;
    last_b_cycle = NEVER;
  endfunction

  // ---------------------------------------------------------------------------
  // Memory
  // ---------------------------------------------------------------------------
  function automatic int unsigned word_value(int unsigned address);
    return memory.exists(address) ? memory[address] : background_word(address);
  endfunction

  // First mention of a word: its background value becomes a stored word, and
  // the caller tells the model.
  function automatic bit touch(int unsigned address);
    if (memory.exists(address)) return 1'b0;
    memory[address] = background_word(address);
    return 1'b1;
  endfunction

  function automatic void poison_line(int unsigned line, int kind);
    if (kind == POISON_NONE) poison.delete(line);
    else poison[line] = kind;
    lsu_poison_set(line, kind);
  endfunction

  // A good access answers OKAY or, now and then, EXOKAY
  function automatic logic [1:0] line_resp(int unsigned line);
    if (!poison.exists(line)) return (vary_okay && chance(10)) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
    return (poison[line] == POISON_DECERR) ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
  endfunction

  function automatic void resynchronise();
    foreach (memory[address]) lsu_global_set(address, memory[address]);
  endfunction

  function automatic bit [511:0] read_line(int unsigned line);
    bit [511:0] data;
    for (int word = 0; word < 16; word++) data[32*word+:32] = word_value((line << 4) | word);
    return data;
  endfunction

  function automatic bit [511:0] junk_line();
    bit [511:0] data;
    for (int word = 0; word < 16; word++) data[32*word+:32] = random_below(32'hFFFF_FFFF);
    return data;
  endfunction

  // ---------------------------------------------------------------------------
  // Stray responses
  // ---------------------------------------------------------------------------
  // An R with an ID that has no read whose AR transferred, or one with the ID
  // of the AR now held off, sent in the cycle its AR transfers. A B likewise,
  // with any response code, or in the cycle the held AW transfers.
  function automatic void inject_r(int id, longint at_cycle = 0);
    stray_r_ids.push_back(id);
    stray_r_cycles.push_back(at_cycle);
  endfunction

  function automatic void inject_r_with_ar();
    stray_r_with_ar++;
  endfunction

  function automatic void inject_b(int id, logic [1:0] resp = AXI_RESP_OKAY,
                                   longint at_cycle = 0);
    stray_b_ids.push_back(id);
    stray_b_resps.push_back(resp);
    stray_b_cycles.push_back(at_cycle);
  endfunction

  function automatic void inject_b_with_aw(logic [1:0] resp);
    stray_b_with_aw++;
    stray_b_aw_resp = resp;
  endfunction

  // The R taken next with this ID is followed by a stray R with the same ID
  function automatic void inject_r_after_r(int id, logic [1:0] resp = AXI_RESP_OKAY);
    stray_r_follow[id] = resp;
  endfunction

  function automatic void inject_b_after_b(logic [1:0] resp = AXI_RESP_OKAY);
    stray_b_follow.push_back(resp);
  endfunction

  function automatic bit quiet();
    return reads.size() == 0 && writes.size() == 0 && early_data.size() == 0 &&
        !r_presenting && !b_presenting && stray_r_ids.size() == 0 &&
        stray_b_ids.size() == 0 && stray_r_with_ar == 0 && stray_b_with_aw == 0 &&
        stray_r_follow.size() == 0 && stray_b_follow.size() == 0 && !follow_r && !follow_b;
  endfunction

  // A timed stray that cannot be presented in its cycle spoils the test
  function automatic void check_stray_cycle(string channel, longint at_cycle, longint next);
    if (at_cycle > 0 && at_cycle != next)
      fail($sformatf("stray %s asked for cycle %0d presented in %0d", channel, at_cycle, next));
  endfunction

  // ---------------------------------------------------------------------------
  // Address and data checks
  // ---------------------------------------------------------------------------
  function automatic void check_address(string channel, logic [AXI_ID_W-1:0] id,
                                        logic [AXI_ADDR_W-1:0] addr, logic [7:0] len,
                                        logic [2:0] size, logic [1:0] burst, logic lock,
                                        logic [3:0] cache, logic [2:0] prot, logic [3:0] qos);
    if ($isunknown({id, addr, len, size, burst, lock, cache, prot, qos}))
      fail($sformatf("%s payload has unknown bits", channel));
    if (len !== 8'd0) fail($sformatf("%sLEN %0d, expected 0", channel, len));
    if (size !== 3'd6) fail($sformatf("%sSIZE %0d, expected 6", channel, size));
    if (burst !== 2'b01) fail($sformatf("%sBURST %0d, expected INCR", channel, burst));
    if (lock !== 1'b0) fail($sformatf("%sLOCK %0d, expected 0", channel, lock));
    if (cache !== 4'h3) fail($sformatf("%sCACHE 0x%0h, expected 0x3", channel, cache));
    if (prot !== 3'd0) fail($sformatf("%sPROT %0d, expected 0", channel, prot));
    if (qos !== 4'd0) fail($sformatf("%sQOS %0d, expected 0", channel, qos));
    if (addr[5:0] !== 6'd0) fail($sformatf("%sADDR 0x%09h not line aligned", channel, addr));
  endfunction

  function automatic void check_data(logic [AXI_STRB_W-1:0] strobe, logic last);
    if ($isunknown({strobe, last})) fail("W strobe or WLAST unknown");
    if (last !== 1'b1) fail("WLAST low");
    if (strobe == '0) fail("W with no strobe");
    for (int word = 0; word < 16; word++) begin
      if (strobe[4*word+:4] != 4'h0 && strobe[4*word+:4] != 4'hF)
        fail($sformatf("WSTRB 0x%016h splits word %0d", strobe, word));
    end
  endfunction

  // A new address is one raised in this cycle, not one held from the last.
  function automatic void new_read_address(longint now);
    int          id;
    int unsigned line;
    int          lowest;

    id   = int'(axi_arid);
    line = int'(axi_araddr[AXI_ADDR_W-1:6]);
    if (id_busy[id]) fail($sformatf("AR ID %0d raised while its read is outstanding", id));
    else if (id_freed[id] > now - FREE_DELAY)
      fail($sformatf("AR ID %0d raised %0d cycles after its R", id, now - id_freed[id]));

    // A load line takes the lowest free read table entry
    lowest = -1;
    for (int entry = 0; entry < 64 && lowest < 0; entry++) begin
      if (!id_busy[entry] && id_freed[entry] <= now - FREE_DELAY) lowest = entry;
    end
    if (lowest >= 0 && id != lowest)
      fail($sformatf("AR ID %0d raised while entry %0d was the lowest free", id, lowest));

    if (line_writes.exists(line))
      fail($sformatf("AR of line 0x%07h raised while a write of it is outstanding", line));
    else if (line_write_done.exists(line) && line_write_done[line] > now - FREE_DELAY)
      fail($sformatf(
           "AR of line 0x%07h raised %0d cycles after the B of its write",
           line,
           now - line_write_done[line]
           ));
    id_busy[id] = 1'b1;
    if (line_reads.exists(line)) line_reads[line]++;
    else line_reads[line] = 1;
  endfunction

  function automatic void new_write_address(longint now);
    int unsigned line;

    line = int'(axi_awaddr[AXI_ADDR_W-1:6]);
    if (axi_awid !== '0) fail($sformatf("AWID %0d, expected 0", axi_awid));
    if (line_reads.exists(line))
      fail($sformatf("AW of line 0x%07h raised while a read of it is outstanding", line));
    else if (line_read_done.exists(line) && line_read_done[line] > now - FREE_DELAY)
      fail($sformatf(
           "AW of line 0x%07h raised %0d cycles after the R of its read",
           line,
           now - line_read_done[line]
           ));
    if (line_writes.exists(line)) line_writes[line]++;
    else line_writes[line] = 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Scheduling
  // ---------------------------------------------------------------------------
  function automatic longint latency();
    if (fixed_latency > 0) return fixed_latency;
    return longint'(random_between(latency_min, latency_max));
  endfunction

  function automatic void schedule_write(int index, longint now);
    longint start;
    longint respond;
    start   = now;
    respond = now + latency();
    if (respond <= last_respond) respond = last_respond + 1;
    writes[index].scheduled = 1'b1;
    writes[index].respond_at = respond;
    writes[index].perform_at = (fixed_latency > 0) ? start :
        longint'(random_between(int'(start), int'(respond - 1)));
    if (writes[index].perform_at < last_perform) writes[index].perform_at = last_perform;
    last_perform = writes[index].perform_at;
    last_respond = respond;
  endfunction

  function automatic void perform_write(int index);
    int unsigned line;
    line                    = writes[index].line;
    writes[index].performed = 1'b1;
    writes[index].resp      = line_resp(line);
    if (writes[index].resp[1]) return;
    for (int word = 0; word < 16; word++) begin
      if (writes[index].strobe[4*word]) memory[(line<<4)|word] = writes[index].data[32*word+:32];
    end
  endfunction

  function automatic void perform_read(int index);
    reads[index].performed = 1'b1;
    reads[index].resp      = line_resp(reads[index].line);
    reads[index].data      = reads[index].resp[1] ? junk_line() : read_line(reads[index].line);
  endfunction

  // A due read to present in the next cycle, or -1
  function automatic int due_read(longint next);
    int due[$];
    foreach (reads[i]) if (reads[i].performed && reads[i].respond_at <= next) due.push_back(i);
    if (due.size() == 0) return -1;
    if (!reorder || fixed_latency > 0) begin
      int oldest;
      oldest = due[0];
      foreach (due[k]) if (reads[due[k]].respond_at < reads[oldest].respond_at) oldest = due[k];
      return oldest;
    end
    return due[random_below(due.size())];
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    longint now;
    bit     ar_fire;
    bit     aw_fire;
    bit     w_fire;
    bit     r_fire;
    bit     b_fire;
    bit     ar_ready_next;
    bit     aw_ready_next;
    bit     w_ready_next;
    bit     aw_forced;
    bit     w_forced;

    now = longint'(cycle);
    if (!rst_n) begin
      // Every valid and ready of the block is low in reset
      if (axi_arvalid !== 1'b0 || axi_awvalid !== 1'b0 || axi_wvalid !== 1'b0)
        fail($sformatf("valid in reset: AR %b AW %b W %b", axi_arvalid, axi_awvalid, axi_wvalid));
      if (axi_rready !== 1'b0 || axi_bready !== 1'b0)
        fail($sformatf("ready in reset: R %b B %b", axi_rready, axi_bready));
      clear_state();
      ar_source.clear();
      aw_source.clear();
      w_source.clear();
      axi_rvalid  <= 1'b0;
      axi_bvalid  <= 1'b0;
      axi_arready <= reset_last && !hold_ar && (fixed_latency > 0 || chance(ar_ready_pct));
      axi_awready <= reset_last && !hold_aw && (fixed_latency > 0 || chance(aw_ready_pct));
      axi_wready  <= reset_last && !hold_w && (fixed_latency > 0 || chance(w_ready_pct));
    end else begin
      // -----------------------------------------------------------------------
      // Handshake rules
      // -----------------------------------------------------------------------
      if ($isunknown({axi_arvalid, axi_awvalid, axi_wvalid}))
        fail("AXI valid unknown outside reset");
      if (axi_rready !== 1'b1) fail("RREADY low outside reset");
      if (axi_bready !== 1'b1) fail("BREADY low outside reset");

      if (ar_waiting && (axi_arvalid !== 1'b1 || ar_held !== {axi_arid, axi_araddr, axi_arlen,
          axi_arsize, axi_arburst, axi_arlock, axi_arcache, axi_arprot, axi_arqos}))
        fail("AR valid or payload changed before its transfer");
      if (aw_waiting && (axi_awvalid !== 1'b1 || aw_held !== {axi_awid, axi_awaddr, axi_awlen,
          axi_awsize, axi_awburst, axi_awlock, axi_awcache, axi_awprot, axi_awqos}))
        fail("AW valid or payload changed before its transfer");
      if (w_waiting && (axi_wvalid !== 1'b1 || w_held !== {axi_wdata, axi_wstrb, axi_wlast}))
        fail("W valid or payload changed before its transfer");

      if (axi_arvalid === 1'b1) begin
        check_address("AR", axi_arid, axi_araddr, axi_arlen, axi_arsize, axi_arburst, axi_arlock,
                      axi_arcache, axi_arprot, axi_arqos);
        if (!ar_waiting) new_read_address(now);
      end
      if (axi_awvalid === 1'b1) begin
        check_address("AW", axi_awid, axi_awaddr, axi_awlen, axi_awsize, axi_awburst, axi_awlock,
                      axi_awcache, axi_awprot, axi_awqos);
        if (!aw_waiting) new_write_address(now);
      end
      if (axi_wvalid === 1'b1) check_data(axi_wstrb, axi_wlast);

      ar_fire = axi_arvalid === 1'b1 && axi_arready;
      aw_fire = axi_awvalid === 1'b1 && axi_awready;
      w_fire = axi_wvalid === 1'b1 && axi_wready;
      r_fire = axi_rvalid && axi_rready === 1'b1;
      b_fire = axi_bvalid && axi_bready === 1'b1;

      ar_waiting = axi_arvalid === 1'b1 && !axi_arready;
      aw_waiting = axi_awvalid === 1'b1 && !axi_awready;
      w_waiting = axi_wvalid === 1'b1 && !axi_wready;
      ar_held = {
        axi_arid,
        axi_araddr,
        axi_arlen,
        axi_arsize,
        axi_arburst,
        axi_arlock,
        axi_arcache,
        axi_arprot,
        axi_arqos
      };
      aw_held = {
        axi_awid,
        axi_awaddr,
        axi_awlen,
        axi_awsize,
        axi_awburst,
        axi_awlock,
        axi_awcache,
        axi_awprot,
        axi_awqos
      };
      w_held = {axi_wdata, axi_wstrb, axi_wlast};

      // -----------------------------------------------------------------------
      // Responses taken
      // -----------------------------------------------------------------------
      if (r_fire) begin
        r_presenting = 1'b0;
        if (r_stray) begin
          stray_r_sent++;
        end else begin
          int          found;
          int unsigned line;
          found = -1;
          foreach (reads[i]) if (reads[i].id == r_index_id && found < 0) found = i;
          if (stray_r_follow.exists(r_index_id)) begin
            follow_r      = 1'b1;
            follow_r_id   = r_index_id;
            follow_r_resp = stray_r_follow[r_index_id];
            stray_r_follow.delete(r_index_id);
          end
          line                 = reads[found].line;
          id_busy[r_index_id]  = 1'b0;
          id_freed[r_index_id] = now;
          line_read_done[line] = now;
          line_reads[line]     = line_reads[line] - 1;
          if (line_reads[line] == 0) line_reads.delete(line);
          reads.delete(found);
          r_count++;
          reads_out--;
        end
      end
      if (b_fire) begin
        b_presenting = 1'b0;
        if (b_stray) begin
          stray_b_sent++;
        end else begin
          if (stray_b_follow.size() > 0) begin
            follow_b      = 1'b1;
            follow_b_resp = stray_b_follow.pop_front();
          end
          line_write_done[writes[0].line] = now;
          line_writes[writes[0].line]     = line_writes[writes[0].line] - 1;
          if (line_writes[writes[0].line] == 0) line_writes.delete(writes[0].line);
          void'(writes.pop_front());
          b_count++;
          writes_out--;
          last_b_cycle = now;
        end
      end

      // -----------------------------------------------------------------------
      // Addresses and data taken
      // -----------------------------------------------------------------------
      if (ar_fire) begin
        read_t  read;
        longint respond;
        ar_count++;
        respond = now + latency();
        read.id = int'(axi_arid);
        read.line = int'(axi_araddr[AXI_ADDR_W-1:6]);
        read.ar_cycle = now;
        read.respond_at = respond;
        read.perform_at = (fixed_latency > 0) ? now :
            longint'(random_between(int'(now), int'(respond - 1)));
        read.performed = 1'b0;
        read.data = '0;
        read.resp = AXI_RESP_OKAY;
        reads.push_back(read);
        reads_out++;
        if (reads_out > most_reads) most_reads = reads_out;
        if (reads_out > READ_ENTRIES) fail($sformatf("%0d reads outstanding", reads_out));
      end
      if (aw_fire) begin
        write_t write;
        aw_count++;
        write.line      = int'(axi_awaddr[AXI_ADDR_W-1:6]);
        write.aw_cycle  = now;
        write.has_data  = 1'b0;
        write.scheduled = 1'b0;
        write.performed = 1'b0;
        write.resp      = AXI_RESP_OKAY;
        if (early_data.size() > 0) begin
          write.has_data = 1'b1;
          write.data     = early_data[0].data;
          write.strobe   = early_data[0].strobe;
          write.w_cycle  = early_data[0].cycle;
          void'(early_data.pop_front());
        end
        writes.push_back(write);
        writes_out++;
        if (writes_out > most_writes) most_writes = writes_out;
        if (writes_out > WRITE_ENTRIES) fail($sformatf("%0d writes outstanding", writes_out));
        if (writes[$].has_data) schedule_write(writes.size() - 1, now);
      end
      if (w_fire) begin
        int waiting;
        w_count++;
        waiting = -1;
        foreach (writes[i]) if (!writes[i].has_data && waiting < 0) waiting = i;
        if (waiting >= 0) begin
          writes[waiting].has_data = 1'b1;
          writes[waiting].data     = axi_wdata;
          writes[waiting].strobe   = axi_wstrb;
          writes[waiting].w_cycle  = now;
          schedule_write(waiting, now);
        end else begin
          early_data.push_back('{data: axi_wdata, strobe: axi_wstrb, cycle: now});
        end
      end

      // -----------------------------------------------------------------------
      // Accesses performed
      // -----------------------------------------------------------------------
      foreach (writes[i]) begin
        if (writes[i].scheduled && !writes[i].performed && writes[i].perform_at <= now)
          perform_write(i);
      end
      foreach (reads[i]) begin
        if (!reads[i].performed && reads[i].perform_at <= now) perform_read(i);
      end

      // -----------------------------------------------------------------------
      // Next R
      // -----------------------------------------------------------------------
      ar_ready_next = !hold_ar &&
          (fixed_latency > 0 || ar_source.next(ar_ready_pct, stretch_max, run_max));
      if (!r_presenting) begin
        int chosen;
        if (follow_r) begin
          follow_r     = 1'b0;
          r_presenting = 1'b1;
          r_stray    <= 1'b1;
          axi_rvalid <= 1'b1;
          axi_rid    <= AXI_ID_W'(follow_r_id);
          axi_rdata  <= junk_line();
          axi_rresp  <= follow_r_resp;
          axi_rlast  <= !vary_okay || chance(80);
        end else if (stray_r_with_ar > 0 && axi_arvalid === 1'b1 && !axi_arready) begin
          // Raised together with the ready of the AR it imitates
          stray_r_with_ar--;
          ar_ready_next = 1'b1;
          r_presenting  = 1'b1;
          r_stray    <= 1'b1;
          axi_rvalid <= 1'b1;
          axi_rid    <= axi_arid;
          axi_rdata  <= junk_line();
          axi_rresp  <= AXI_RESP_OKAY;
          axi_rlast  <= !vary_okay || chance(80);
        end else if (stray_r_ids.size() > 0 && stray_r_cycles[0] <= now + 1) begin
          check_stray_cycle("R", stray_r_cycles.pop_front(), now + 1);
          r_presenting = 1'b1;
          r_stray    <= 1'b1;
          axi_rvalid <= 1'b1;
          axi_rid    <= AXI_ID_W'(stray_r_ids.pop_front());
          axi_rdata  <= junk_line();
          axi_rresp  <= AXI_RESP_OKAY;
          axi_rlast  <= !vary_okay || chance(80);
        end else begin
          chosen = due_read(now + 1);
          if (chosen >= 0) begin
            r_presenting = 1'b1;
            r_stray <= 1'b0;
            r_index_id = reads[chosen].id;
            axi_rvalid <= 1'b1;
            axi_rid    <= AXI_ID_W'(reads[chosen].id);
            axi_rdata  <= reads[chosen].data;
            axi_rresp  <= reads[chosen].resp;
            axi_rlast  <= !vary_okay || chance(80);
          end else begin
            axi_rvalid <= 1'b0;
          end
        end
      end

      // -----------------------------------------------------------------------
      // Next B
      // -----------------------------------------------------------------------
      aw_forced = 1'b0;
      w_forced  = 1'b0;
      if (!b_presenting) begin
        if (follow_b) begin
          follow_b     = 1'b0;
          b_presenting = 1'b1;
          b_stray    <= 1'b1;
          axi_bvalid <= 1'b1;
          axi_bid    <= '0;
          axi_bresp  <= follow_b_resp;
        end else if (stray_b_with_aw > 0 && axi_awvalid === 1'b1 && !axi_awready) begin
          // Raised together with the ready of the AW it imitates, and with the
          // ready of its W if that waits too
          stray_b_with_aw--;
          aw_forced    = 1'b1;
          w_forced     = axi_wvalid === 1'b1 && !axi_wready;
          b_presenting = 1'b1;
          b_stray    <= 1'b1;
          axi_bvalid <= 1'b1;
          axi_bid    <= '0;
          axi_bresp  <= stray_b_aw_resp;
        end else if (stray_b_ids.size() > 0 && stray_b_cycles[0] <= now + 1) begin
          check_stray_cycle("B", stray_b_cycles.pop_front(), now + 1);
          b_presenting = 1'b1;
          b_stray    <= 1'b1;
          axi_bvalid <= 1'b1;
          axi_bid    <= AXI_ID_W'(stray_b_ids.pop_front());
          axi_bresp  <= stray_b_resps.pop_front();
        end else if (writes.size() > 0 && writes[0].performed && writes[0].respond_at <= now + 1 &&
                     now + 1 >= b_not_before) begin
          b_presenting = 1'b1;
          b_stray    <= 1'b0;
          axi_bvalid <= 1'b1;
          axi_bid    <= '0;
          axi_bresp  <= writes[0].resp;
        end else begin
          axi_bvalid <= 1'b0;
        end
      end

      // -----------------------------------------------------------------------
      // Readies
      // -----------------------------------------------------------------------
      axi_arready <= ar_ready_next;
      aw_ready_next = !hold_aw && (fixed_latency > 0 || aw_source.next(
          aw_ready_pct, stretch_max, run_max
      ));
      axi_awready <= aw_ready_next || aw_forced;
      w_ready_next = !hold_w && (fixed_latency > 0 || w_source.next(
          w_ready_pct, stretch_max, run_max
      ));
      axi_wready <= w_ready_next || w_forced;
    end
  end

endmodule
