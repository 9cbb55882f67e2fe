=======================================
Malvasia-LSU Interface Specification
=======================================

1. Overview
===========

Malvasia-LSU is the coalescing load-store unit of a 16-lane shader core. It
takes loads and stores from the LSU port of Malvasia-WS, whose signals and
widths it matches signal for signal, and serves them from a 32 KiB on-chip
shared memory of 16 banks and from global memory behind an AXI4 manager port.
It is usable alone, with any source of requests that keeps the rules of
section 3.

Each instruction carries 16 lane addresses. Lanes inside the shared-memory
window go to the shared path, which serves them in passes and replays a pass
for every bank conflict. The other active lanes go to the global path, which
coalesces them into 64-byte line transfers on AXI. A load is answered once,
when both of its parts are done, and loads may be answered in any order.
Requests are performed in the order they are taken, so a load sees every
store taken before it.

The following table gives the sizes of the block.

====================================  ==========================================
Parameter                             Value
====================================  ==========================================
Top module                            ``mws_lsu_top``
Lanes                                 16 of 32 bits
Load tags                             32
Shared memory                         16 banks of 512 words of 32 bits (32 KiB)
Global line                           16 words (64 bytes)
Reads outstanding on AXI              64 (read table entries)
Writes outstanding on AXI             16 (write queue entries)
AXI data width                        512 bits
====================================  ==========================================

2. Clock and Reset
==================

The block has one clock, ``clk``, and all ports are synchronous to its rising
edge. The reference flow runs it at 333 MHz. There is one reset, ``rst_n``,
which is synchronous and active low.

A cycle in which ``rst_n`` is low is a reset cycle. During reset every valid
and ready output of the block is low, so no port transfers, and
``apb_pready``, ``apb_pslverr`` and ``apb_prdata`` are low as well. At the
clock edge that ends a reset cycle the block clears every table, queue, flag,
counter and register, which take the reset values of section 10. One reset
cycle is enough. ``irq`` is a register and keeps its old value through the
first reset cycle. Shared-memory contents are not cleared and are undefined
at power-up.

A reset in the middle of traffic discards everything in flight. Loads taken
before the reset are never answered, and a store taken before the reset may or
may not have been performed, in shared or in global memory. The core and the
AXI subordinate must be reset together with the block, and no response to a
request made before the reset may arrive after it.

The APB requester must be reset with the block as well. An access whose setup
phase came before the last reset cycle is abandoned.

The first cycle after reset is the first cycle with ``rst_n`` high. In that
cycle every port can transfer: ``lsu_req_ready``, ``axi_rready`` and
``axi_bready`` are high, and an APB access completes. The block has nothing to
send yet, so ``lsu_rsp_valid`` and the AXI valids are low.

3. Ports
========

3.1 Handshake Rules
-------------------

The core request, the core response and the five AXI channels are valid/ready
pairs. The following rules apply to all of them.

* A transfer takes place in a cycle in which valid and ready are both high.
* Once the sender raises valid, it holds valid and every payload bit stable
  until the transfer.
* A ready output of the block does not depend combinationally on a valid input
  of the same cycle.
* A valid output of the block and its payload are driven from registers and do
  not depend on the ready input of the same cycle.
* The environment may raise and lower its own ready in any cycle.

In the port tables, *W* is the width in bits and *Dir* is seen from the block.

3.2 Clock and Reset Ports
-------------------------

The following table lists the clock and reset ports.

==========  ===  ===  ===================================================
Port        Dir  W    Description
==========  ===  ===  ===================================================
``clk``     in   1    Clock. All ports are sampled at its rising edge.
``rst_n``   in   1    Synchronous reset, active low (section 2).
==========  ===  ===  ===================================================

3.3 Core Request
----------------

The request port takes loads and stores. The following table lists its
signals.

===================  ===  ===  ================================================
Port                 Dir  W    Description
===================  ===  ===  ================================================
``lsu_req_valid``    in   1    Request.
``lsu_req_ready``    out  1    The block takes the request.
``lsu_req_store``    in   1    1 for a store, 0 for a load.
``lsu_req_tag``      in   5    Load tag, 0 to 31. Ignored for stores.
``lsu_req_warp``     in   5    Warp slot, logged with write errors.
``lsu_req_pc``       in   24   PC of the instruction, logged with write
                               errors.
``lsu_req_mask``     in   16   Lanes to access. Bit *i* belongs to lane *i*.
``lsu_req_imm``      in   27   Immediate, sign-extended and added to every
                               lane address.
``lsu_req_addr``     in   512  Word address of lane *i* in bits
                               [32i+31:32i].
``lsu_req_data``     in   512  Store data of lane *i* in bits [32i+31:32i].
                               Ignored for loads.
===================  ===  ===  ================================================

``lsu_req_ready`` is high outside reset when the input register is empty, or
when both part queues of the request stage hold fewer than two entries
(section 5.1). It depends on registers only. The requester must not send a
load with a tag that is still outstanding. A tag is outstanding from the
transfer of its load until the transfer of its response, and it may be used
again in the cycle after that response.

3.4 Core Response
-----------------

The response port returns one result for every load. The following table
lists its signals.

===================  ===  ===  ================================================
Port                 Dir  W    Description
===================  ===  ===  ================================================
``lsu_rsp_valid``    out  1    Load result.
``lsu_rsp_ready``    in   1    The requester takes the result.
``lsu_rsp_tag``      out  5    Tag of the load.
``lsu_rsp_data``     out  512  Loaded word of lane *i* in bits [32i+31:32i].
                               Lanes outside the load's mask are undefined.
``lsu_rsp_error``    out  1    A line of the load failed on AXI (section 8).
                               The data is then undefined.
===================  ===  ===  ================================================

Every load taken is answered exactly once, and stores get no response. Loads
are answered in the order in which they complete, which need not be the order
in which they were taken. A low ``lsu_rsp_ready`` never stops the block from
taking R or B transfers, because the block holds an assembly entry and a
completion queue place for every tag.

3.5 AXI4 Manager
----------------

Global memory is reached through an AXI4 manager port. Every transfer is one
aligned 64-byte beat. The following table lists the signals.

==================  ===  ===  ================================================
Port                Dir  W    Description
==================  ===  ===  ================================================
``axi_awvalid``     out  1    Write address valid.
``axi_awready``     in   1    Write address ready.
``axi_awid``        out  6    Always 0.
``axi_awaddr``      out  34   Byte address of the line, bits [5:0] zero.
``axi_awlen``       out  8    Always 0 (one beat).
``axi_awsize``      out  3    Always 6 (64 bytes).
``axi_awburst``     out  2    Always 1 (INCR).
``axi_awlock``      out  1    Always 0.
``axi_awcache``     out  4    Always 0x3 (normal, non-cacheable,
                              bufferable).
``axi_awprot``      out  3    Always 0.
``axi_awqos``       out  4    Always 0.
``axi_wvalid``      out  1    Write data valid.
``axi_wready``      in   1    Write data ready.
``axi_wdata``       out  512  Line data. Word *w* of the line in bits
                              [32w+31:32w].
``axi_wstrb``       out  64   Byte strobes. The four strobes of a word are
                              equal. Words not written have strobes and
                              data low.
``axi_wlast``       out  1    Always 1.
``axi_bvalid``      in   1    Write response valid.
``axi_bready``      out  1    High in every cycle outside reset.
``axi_bid``         in   6    Must be 0 (section 8).
``axi_bresp``       in   2    OKAY or EXOKAY, or SLVERR or DECERR for a
                              failed write.
``axi_arvalid``     out  1    Read address valid.
``axi_arready``     in   1    Read address ready.
``axi_arid``        out  6    Read table entry, 0 to 63.
``axi_araddr``      out  34   Byte address of the line, bits [5:0] zero.
``axi_arlen``       out  8    Always 0.
``axi_arsize``      out  3    Always 6.
``axi_arburst``     out  2    Always 1 (INCR).
``axi_arlock``      out  1    Always 0.
``axi_arcache``     out  4    Always 0x3.
``axi_arprot``      out  3    Always 0.
``axi_arqos``       out  4    Always 0.
``axi_rvalid``      in   1    Read data valid.
``axi_rready``      out  1    High in every cycle outside reset.
``axi_rid``         in   6    Read table entry of the read.
``axi_rdata``       in   512  Line data.
``axi_rresp``       in   2    OKAY or EXOKAY, or SLVERR or DECERR for a
                              failed read.
``axi_rlast``       in   1    Ignored, as every read is one beat.
==================  ===  ===  ================================================

A read uses the index of its read table entry as ID, and an ID is not used
again until the R of that read has been taken. A write is counted as
answered by its B, and the block does not check that the W of that write
transferred first. EXOKAY counts as success. All writes use ID 0, so their
responses return in the order of their write addresses. AW and W of one write
are raised together and may transfer in either order. The block never holds
off R or B.

3.6 APB4
--------

Control and status registers are reached through an APB4 slave. The following
table lists its signals.

=================  ===  ===  ===================================================
Port               Dir  W    Description
=================  ===  ===  ===================================================
``apb_psel``       in   1    Select.
``apb_penable``    in   1    Access phase.
``apb_pwrite``     in   1    1 for a write.
``apb_paddr``      in   12   Byte address. Bits [1:0] are ignored.
``apb_pwdata``     in   32   Write data.
``apb_pstrb``      in   4    Write strobes. Must be ``4'hF`` on writes.
``apb_pprot``      in   3    Ignored.
``apb_prdata``     out  32   Read data, valid in the access phase.
``apb_pready``     out  1    High whenever ``apb_psel`` is high outside reset.
``apb_pslverr``    out  1    Error, valid in the access phase.
=================  ===  ===  ===================================================

An access completes in its first access phase, with no wait states. The
address is decoded in the setup phase, so every access phase must follow a
setup phase with the same address, as APB4 requires. A setup phase in the
last reset cycle is decoded, so its access can complete in the first cycle
after reset. A read returns the
register state at the start of the access cycle. A write takes effect at the
end of the access cycle, so it is visible from the next cycle.
``apb_pslverr`` is raised in the access phase, and the access changes nothing
and reads as zero, in these cases:

* The address is not mapped (section 10.2).
* A write goes to a read-only register.
* A write has ``apb_pstrb`` other than ``4'hF``.

Reads ignore ``apb_pstrb``.

3.7 Status Outputs
------------------

The following table lists the status outputs.

=========  ===  ===  ===========================================================
Port       Dir  W    Description
=========  ===  ===  ===========================================================
``irq``    out  1    Interrupt, a level driven from a register (section 10.6).
``idle``   out  1    Nothing taken is outstanding.
=========  ===  ===  ===========================================================

``idle`` is low from the cycle after a request is taken until the request is
done: a store when its last shared pass has written the memory and the B of
its last line has been taken, a load when its response has transferred. It is
computed from registers only. It is high again in the cycle after the
response transfer of a load, two cycles after the B of the last line of a
store, and in the cycle after the memory access of the last pass of a shared
store (*T* + 4 for a store of one pass taken in cycle *T*). A store with a
zero mask taken in cycle *T* is done in cycle *T* + 1 and holds ``idle`` low
in that cycle only. A distributor that waits for ``idle`` before a context
save must also stop sending requests, since ``idle`` is still high in the
cycle of a take.

4. Addresses
============

4.1 Lane Address
----------------

Memory is an array of 32-bit words with 32-bit word addresses. The address of
lane *i* is ``A = lsu_req_addr[32i+31:32i] + sext(lsu_req_imm)`` modulo
2\ :sup:`32`. Only the lanes of ``lsu_req_mask`` are accessed.

4.2 Shared and Global Lanes
---------------------------

The shared-memory window is 8192 words (32 KiB) at ``SMEM_BASE``, aligned to
its size. A masked lane is shared when ``CTRL.SMEM_EN`` is 1 and
``A[31:13]`` equals ``SMEM_BASE[31:13]``. Every other masked lane is global.
One instruction may have shared lanes, global lanes or both. Shared and global
addresses never alias, and a global access to an address inside the window
while ``SMEM_EN`` is 0 goes to AXI.

``CTRL.SMEM_EN`` and ``SMEM_BASE[31:13]`` are copied into the input register
with each request when it is taken, and the split uses the copy. A change
applies to requests taken in cycles after the APB write transfer, and a
request taken in the cycle of the write uses the old values.

4.3 Shared Memory
-----------------

A shared lane names bank ``A[3:0]`` and row ``A[12:4]`` of the 16 banks of 512
words. Consecutive words lie in consecutive banks, so 16 lanes with
consecutive addresses are served without conflict.

4.4 Global Lines
----------------

A global lane names line ``A[31:4]`` and word ``A[3:0]`` within the line. The
AXI byte address of the line is ``{A[31:4], 6'b000000}``.

4.5 Duplicate Lanes
-------------------

When two lanes of one store name the same word, the higher lane's value is
stored, in both paths. Two lanes of one load may name the same word, and both
receive it. A zero mask accesses nothing. A load with a zero mask is answered
with ``lsu_rsp_error`` low, and a store with a zero mask has no effect.

5. Operation
============

5.1 Request Stage
-----------------

A request is taken into the input register. In the next cycle (stage 1) the
16 lane addresses are added, split by the window copy, and keyed by bank and
row or by line and word, and lane-pair comparisons are formed for the passes
and lines that follow. The request then leaves the input register by pushing
its shared part into the shared queue and its global part into the global
queue, in the same cycle, and a load opens its assembly entry. It leaves only
when every queue that it needs holds fewer than two entries, so a mixed
instruction waits until both queues have room. A request that needs one queue
leaves as soon as that queue has room, although ``lsu_req_ready`` stays low
until both queues have room. Each queue holds two parts.

5.2 Shared Path
---------------

The bank scheduler serves the part at the head of the shared queue in passes,
one pass per cycle. In each bank, a pass serves the row of the lowest pending
lane of that bank, together with every other pending lane on the same bank and
row. A load pass broadcasts the word to every lane it serves. A store pass
writes the word of the highest lane it serves in that bank. The number of
passes of a part is therefore the largest number of distinct rows that its
lanes name in any one bank, and a conflict-free part takes one pass. The next
part starts its first pass in the cycle after the last pass of the part
before.

5.3 Global Path
---------------

The coalescer serves the part at the head of the global queue one line per
cycle. Each line is the line of the lowest pending lane, with every pending
lane in that line. A store line carries the word strobes of its lanes and, for
each word, the data of the highest lane that names it. A part of *k* distinct
lines takes *k* cycles.

Each line then passes the line tracker, which holds it while a hazard rule of
section 6.2 applies, while its table is full, or while its AXI channel
register is occupied and does not transfer in the same cycle. A load line takes the lowest free read table entry,
whose index is its AXI read ID, and raises AR. A store line takes the tail of
the write queue and raises AW and W. An entry is freed in the cycle after its
R or B is taken.

5.4 Load Assembly
-----------------

Each tag has an assembly entry of 16 lanes. Shared passes write the lanes
that they serve, and each R writes the lanes of its read, lane *i* taking word
``A[3:0]`` of the line. An entry counts its lines outstanding and holds a flag
for its shared part done, a flag for its last line taken by the tracker and an
error flag. A load is complete when every line has returned and its shared
part is done, and it is then pushed once into the completion queue. The
response port presents the head of that queue.

5.5 Pipeline
------------

The following table gives the cycle of each step of a request taken in cycle
*T* when nothing waits ahead of it, the AXI channel is ready and the
completion queue is empty.

======  ===================================  ======================================
Cycle   Shared path                          Global path
======  ===================================  ======================================
T       Request taken                        Request taken
T+1     Address add, split, push             Address add, split, push
T+2     First pass selected                  First line selected
T+3     Memory access                        Hazard check, table write
T+4     Crossbar to lanes                    ``axi_arvalid`` or ``axi_awvalid``
                                             and ``axi_wvalid`` high
T+5     Assembly write, load complete        ..
T+6     ``lsu_rsp_valid`` high               ..
======  ===================================  ======================================

An R taken in cycle *R* writes the assembly entry in cycle *R* + 1, and when
it completes the load, ``lsu_rsp_valid`` is high for it in cycle *R* + 2 if
the completion queue was empty. A pass *k* cycles after the first moves every
shared step *k* cycles later, and likewise a line. Completions can enter the
queue at up to three a cycle (a zero-mask load, a shared pass and an R) and
leave at one a cycle, so the two latencies above hold only with an empty
completion queue.

5.6 Throughput and Latency
--------------------------

The following table gives the throughput and latency that the block is built
for, with AXI ready high and the response port ready. The throughput figures
also need the tables and tags to be free in time. A read table entry is free
again *Lr* + 3 cycles after it was taken, where *Lr* is the time from AR
transfer to R, and a write queue entry *Lb* + 3 cycles after, where *Lb* is
the time from AW transfer to B. A tag is free again *Lr* + 7 cycles after its
load was taken. Global lines therefore run at most at 64 / (*Lr* + 3) reads
and 16 / (*Lb* + 3) writes per cycle, and loads at most at 32 / (*Lr* + 7)
per cycle, so one line per cycle holds for *Lr* up to 61 cycles and *Lb* up to
13 cycles, and one load per cycle for *Lr* up to 25 cycles.

=================================================  =============================
Case                                               Figure
=================================================  =============================
Global instruction, all lanes in one line          1 instruction per cycle
Shared instruction without conflict                1 instruction per cycle
Global instruction, *k* distinct lines             *k* cycles
Shared instruction, *k* rows in its worst bank     *k* cycles
Mixed instruction                                  The larger part plus at most
                                                   one cycle
Shared load, take to response valid                6 cycles
Global access, take to AR or AW valid              4 cycles
Last R to response valid                           2 cycles
=================================================  =============================

6. Ordering
===========

6.1 Memory Rule
---------------

The block performs requests in the order it takes them. A load returns, for
each lane, the value of the last store taken before it that wrote the same
word, or the memory's value if there is none. Lanes of one load are read as
one access per line or per pass, and the order of the lines and passes within
one instruction is not visible.

The shared path runs its passes in the order the parts were taken, and a pass
reads what an earlier pass wrote. The global path sends its lines in the order
the coalescer produced them. Reads may complete on AXI in any order. All
writes use one ID, so writes stay in order. Shared and global lanes never
alias, so the two paths need no order between them.

6.2 Hazard Rules
----------------

The line tracker holds the line at its head while either rule applies:

* It is a load line, and the write queue holds a write of the same line (read
  after write). The load waits for that write's B.
* It is a store line, and the read table holds a read of the same line (write
  after read). The store waits for that read's R.

A hazard compares whole lines, so lanes in different words of one line also
wait. Two reads of one line may be outstanding together, and two writes of
one line follow each other in order on ID 0. Lines behind a held line wait
too, in the order the coalescer produced them.

6.3 Meetings
------------

The following table gives the outcome wherever two events meet on one line,
word, bank, tag or table entry, or states that their order is free.

=====================================================  ==========================================
Meeting                                                Outcome
=====================================================  ==========================================
Two lanes of one store on one word (either path)       The higher lane's value is stored.
Two lanes of one load on one word                      Both lanes receive the word.
Lanes of one instruction on one bank, different rows   One pass per distinct row, lowest lane's
                                                       row first.
Shared store, then a shared load of the same word      The load reads the stored value.
Store taken, then a load of the same global line       The load's AR waits for the store's B.
Load taken, then a store to the same global line       The store's AW waits for the load's R.
Two loads of the same global line                      Both reads may be outstanding. Their R may
                                                       return in either order.
Two stores to the same global line                     Sent in order on ID 0.
Shared part and last R of one mixed load in one cycle  One completion, pushed once.
Completions of different tags in one cycle             All are pushed, in the order zero-mask
                                                       load, shared part, R.
Completion of a tag and a response of another tag      Both happen. The queue keeps its order.
R taken for a read table entry and a new load line     The entry is freed at the end of the cycle
wanting an entry                                       after the R, so its ID is raised again on AR
                                                       three cycles after the R at the earliest.
B taken and a load line of the same line held          The write is freed at the end of the cycle
                                                       after the B, so the load's AR is valid three
                                                       cycles after the B at the earliest.
Tag answered and a new load with that tag              The new load may be sent in the cycle after
                                                       the response transfer.
APB write of ``CTRL`` or ``SMEM_BASE`` and a take      The take uses the old window.
in one cycle
Failing B applied and a W1C of                         The bit is set. The log is written only if
``STATUS.WRITE_ERR`` in one cycle                      ``WRITE_ERR`` read 0 in that cycle.
R with an ID whose AR has not transferred              Dropped, ``STATUS.PROTO_ERR`` set.
B while no write's AW is unanswered                    Dropped, ``STATUS.PROTO_ERR`` set.
=====================================================  ==========================================

7. Flow Control
===============

The request port stalls while the input register holds a request that cannot
leave (section 5.1). The table limits and the hazard rules stall only the head
line of the global path, and the coalescer and the global queue behind it.
The shared path never waits for the global path, and the global path never
waits for the shared path, except through the shared request stage. An R or a
B always frees an entry, and R and B are never held off, so no wait is
circular. A low ``lsu_rsp_ready`` delays responses only.

8. Errors
=========

The following table gives the outcome of each error.

===============================================  =============================================
Event                                            Outcome
===============================================  =============================================
R with SLVERR or DECERR on a line of a load      The load is answered with ``lsu_rsp_error``
                                                 high once all its lines and its shared part
                                                 are done.
B with SLVERR or DECERR                          The store is complete. ``STATUS.WRITE_ERR``
                                                 is set, the first failing line, warp and PC
                                                 are logged, ``ERR_COUNT`` rises, and ``irq``
                                                 is raised if enabled. The memory contents of
                                                 the line are undefined.
R whose ID names no read table entry whose AR    Dropped. ``STATUS.PROTO_ERR`` is set and
transferred in an earlier cycle, or the ID of    ``irq`` is raised if enabled.
an R accepted in the previous cycle
B with an ID other than 0, or while no write     Dropped. ``STATUS.PROTO_ERR`` is set and
whose AW transferred in an earlier cycle is      ``irq`` is raised if enabled.
unanswered
A load with a tag that is still outstanding      Not allowed. A bound assertion reports it.
APB access to an unmapped address, write to a    ``apb_pslverr`` (section 3.6).
read-only register or with partial strobes
===============================================  =============================================

A write error is reported for the line, not for the store instruction.
Stores to several lines can each fail, and each failing B counts once. A
dropped R or B changes only ``STATUS.PROTO_ERR``, whatever its response code.
``WRITE_ERR``, ``ERR_COUNT`` and the log count only a B that answers a write.

An R or B taken in cycle *t* is applied in cycle *t* + 1. A failing B taken
in *t* sets ``WRITE_ERR``, raises ``ERR_COUNT`` and writes the log at the end
of *t* + 1, and the log is written only if ``WRITE_ERR`` reads 0 in *t* + 1.
A dropped R or B in *t* sets ``PROTO_ERR`` at the end of *t*. ``irq`` follows
its status bit one cycle later (section 10.6).

9. Reset of Traffic in Flight
=============================

Section 2 gives the reset. A test of reset in mid-traffic must reset the core
side and the AXI subordinate with the block. After the reset every shared word
that a store taken before it addressed, and every global line that such a
store addressed, holds either its old or its new value.

10. Registers
=============

10.1 Access Rules
-----------------

All registers are 32 bits wide at byte addresses aligned to 4. Reserved bits
read as zero and ignore writes. Access types are RO (read only), RW (read and
write), W1C (read, and write 1 to clear) and WO (write only, reads as zero).
Section 3.6 gives the error responses.

10.2 Map
--------

The following table lists the registers. Addresses not listed are unmapped.

===============  ===================  ======  ====================================
Address          Name                 Access  Content
===============  ===================  ======  ====================================
0x000            ``ID``               RO      Block identification
0x008            ``CTRL``             RW      Window, interrupt and counter control
0x00C            ``SMEM_BASE``        RW      Shared-memory window base
0x010            ``STATUS``           RW      Idle and sticky error bits
0x014            ``ERR_LINE``         RO      Line of the first failing write
0x018            ``ERR_INFO``         RO      Warp and PC of the first failing write
0x01C            ``ERR_COUNT``        RO      Failing writes
0x100 to 0x147   ``CNT_*``            RO      Counters
===============  ===================  ======  ====================================

10.3 ID (0x000)
---------------

The following table gives the fields of ``ID``.

=======  ========  ======  ============  ======================================
Bits     Field     Access  Reset         Description
=======  ========  ======  ============  ======================================
[31:0]   ``ID``    RO      0x4D4C5301    ASCII ``MLS`` and version 1.
=======  ========  ======  ============  ======================================

10.4 CTRL (0x008)
-----------------

The following table gives the fields of ``CTRL``.

=======  ==================  ======  =====  ============================================
Bits     Field               Access  Reset  Description
=======  ==================  ======  =====  ============================================
[0]      ``SMEM_EN``         RW      0      Enables the shared-memory window.
[1]      ``IRQ_WRITE_EN``    RW      0      Enables ``irq`` on ``STATUS.WRITE_ERR``.
[2]      ``IRQ_PROTO_EN``    RW      0      Enables ``irq`` on ``STATUS.PROTO_ERR``.
[3]      ``CNT_FREEZE``      RW      0      1 stops all counters.
[4]      ``CNT_CLEAR``       WO      0      Writing 1 clears all counters at the end
                                            of the write cycle, and the events of that
                                            cycle are not counted. The bit is not
                                            stored.
=======  ==================  ======  =====  ============================================

10.5 SMEM_BASE (0x00C)
----------------------

The following table gives the fields of ``SMEM_BASE``.

=======  ===========  ======  =====  ============================================
Bits     Field        Access  Reset  Description
=======  ===========  ======  =====  ============================================
[31:13]  ``BASE``     RW      0      Word address bits [31:13] of the window.
=======  ===========  ======  =====  ============================================

10.6 STATUS (0x010)
-------------------

The following table gives the fields of ``STATUS``. A write of 1 to a W1C bit
clears it, unless the hardware sets it in the same cycle.

=======  ===============  ======  =====  ============================================
Bits     Field            Access  Reset  Description
=======  ===============  ======  =====  ============================================
[0]      ``IDLE``         RO      1      The ``idle`` output.
[1]      ``WRITE_ERR``    W1C     0      A B with SLVERR or DECERR answered a
                                         write (section 8).
[2]      ``PROTO_ERR``    W1C     0      An R or B was dropped (section 8).
=======  ===============  ======  =====  ============================================

``irq`` in cycle *t* + 1 is ``(WRITE_ERR and CTRL.IRQ_WRITE_EN) or (PROTO_ERR
and CTRL.IRQ_PROTO_EN)`` as they read in cycle *t*.

10.7 Error Log (0x014 to 0x01C)
-------------------------------

The log holds the first failing write since ``STATUS.WRITE_ERR`` was last
clear. It is written by a failing B whose apply cycle (section 8) finds
``WRITE_ERR`` reading 0, and it keeps its value when ``WRITE_ERR`` is cleared,
until the next failing B. The
following table gives the fields.

=========  ================  =========  ======  ==========================================
Register   Bits              Field      Reset   Description
=========  ================  =========  ======  ==========================================
ERR_LINE   [27:0]            ``LINE``   0       Word address bits [31:4] of the line.
ERR_INFO   [23:0]            ``PC``     0       PC of the store.
ERR_INFO   [28:24]           ``WARP``   0       Warp of the store.
ERR_INFO   [31]              ``VALID``  0       The log has been written since reset.
ERR_COUNT  [31:0]            ``COUNT``  0       Failing B that answered a write since
                                                 reset, saturating.
=========  ================  =========  ======  ==========================================

10.8 Counters (0x100)
---------------------

Counter *k* is read as two words at ``0x100 + k * 8`` (``LO``, bits [31:0])
and 4 bytes above it (``HI``, bits [47:32] in [15:0]). Each counter has a
hold register. A read of ``LO`` captures bits [47:32] into it, and a read of
``HI`` returns it, so a read of ``LO`` then ``HI`` gives one consistent value.
The hold registers are cleared by reset only.
Counters wrap at 2\ :sup:`48`. An event of cycle *t* is counted at the end of
*t* unless ``CTRL.CNT_FREEZE`` reads 1 in *t*. The following table lists the
counters.

===  ====================  ================================================
k    Name                  Counts
===  ====================  ================================================
0    ``CNT_LOADS``         Loads taken, zero masks included.
1    ``CNT_STORES``        Stores taken, zero masks included.
2    ``CNT_LINE_READS``    AR transfers.
3    ``CNT_LINE_WRITES``   AW transfers.
4    ``CNT_PASSES``        Shared-memory passes, counted in the cycle the
                           pass is selected.
5    ``CNT_CONFLICTS``     Passes after the first of a part (bank conflicts).
6    ``CNT_HAZARD_STALL``  Cycles in which the head line is held by a hazard
                           rule.
7    ``CNT_TABLE_STALL``   Cycles in which the head line is held, with no
                           hazard, by a full read table or write queue.
8    ``CNT_REQ_STALL``     Cycles with ``lsu_req_valid`` high and
                           ``lsu_req_ready`` low.
===  ====================  ================================================

11. Protocol Models
===================

The ordering of loads and stores over AXI was model-checked in Murphi. The
message model passed before the line tracker and the load assembly were
built, and the cycle model was finished while they were being built, with
only the stalls and bypasses that this specification states. ``make model``
runs both
models and a planted copy of each for the faults below, and passes only if
the models end with no error and no deadlock after a full search and every
planted copy gives a counterexample. It is not part of CI, because it needs
the Debian package rumur.

The following table gives the two models.

=================  ================================================  =================================
Model              Contents and size                                 Checks
=================  ================================================  =================================
``lsu_message``    The LSU's hazard rules and ID use against an      Each load returns the last store
                   AXI subordinate that reorders reads, delays       to its line taken before it, each
                   responses and performs each access at any point   load is answered once, an ID is
                   between address and response. Stray R and B. 2    held by one read, R matches only
                   lines, 1 write queue entry, 2 read IDs.           its read, no deadlock.
                   132,832 states.
``lsu_cycle``      Coalescer, line register, tracker, R and B        Each load answered exactly once,
                   intake and load assembly, cycle by cycle, with    after all its lines and its
                   the shared part's completion as an event of its   shared part, with its data and
                   own. 2 lanes, 2 tags, 2 lines, 2 read entries,    error flag, no tag pushed twice,
                   1 write entry. 1,534,708 states.                  no queue overflow, no deadlock.
=================  ================================================  =================================

Planted copies without the read-after-write rule, without the
write-after-read rule, with R matched without the issued bit, and with the
completion checked by each path against the other's registered state or next
state each give a counterexample.

While the models were written they showed two faults of a literal reading of
the plan, and the rules of section 8 close both. A stray R in the cycle after
the real R of the same ID would be taken as a second R, because the entry is
freed only when the R is applied, so an R repeating the ID of the R accepted
in the previous cycle is dropped. A stray B in the cycle after a real B would
retire a write if the count of unanswered writes fell only when the write
queue pops, so it falls when the B is taken. The models also fixed these
rules, which sections 5 and 6 state: entries freed in a cycle stop blocking
only in the next cycle, the line register advances in the cycle its channel
register transfers, two loads of one line may be outstanding together, and
stores change no assembly counter.

The models leave out the following. The message model has single-line loads
with one word and no tags, no shared path, no cycle timing, no errors and no
reset, and with one write entry it does not exercise two writes of one line.
The cycle model reduces the shared path to one completion event per load,
has a global queue of one part, one word per line, single-lane stores to one
line, AW and W that transfer together, stray R and B as invariants on every
state rather than as events, and no sticky bits, counters, interrupt or
reset. Those are covered by the simulation tests.
