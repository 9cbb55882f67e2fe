================================
Malvasia-LSU Microarchitecture
================================

1. Block Structure
==================

Malvasia-LSU takes one load or store of 16 lanes per cycle, splits its lanes
between a banked shared memory and global memory behind an AXI4 manager port,
and answers each load once all of its lanes have been read. The behaviour at
the ports and registers is defined in the Malvasia-LSU Interface
Specification. This document describes how the block is built to meet it.

The block runs on one clock with one synchronous, active-low reset, and there
are no clock crossings. The top module ``mws_lsu_top`` has the flat ports of
the specification and joins eight units through SystemVerilog interfaces with
modports. The package ``mws_lsu_pkg`` holds the sizes, the register map, the
counter indices and the records passed between units. All modules carry the
``mws_lsu_`` prefix.

Forward data crosses a register at each unit boundary with three
exceptions. The load open of the request stage reaches the load assembly in
the cycle in which it is made, and so do the line issue and read fill of the
line tracker. The counter events reach the control and status unit in the
cycle in which they occur. Ready runs backward without a register from the
line tracker through the coalescer to the global part queue, and from the bank
scheduler to the shared part queue.

The following table lists the units. Flop counts are the declared register
bits of each module, summed in section 9.

==================  ======================  ==========================================  ======================================
Unit                Module                  Function                                    Main state (flops)
==================  ======================  ==========================================  ======================================
Request stage       ``mws_lsu_request``     Input register, address add, split into     Input register 1,123, shared part
                                            shared and global lanes, lane-pair          queue 2 × 1,283, global part queue
                                            matrices, part queues, load open            2 × 1,331, pointers 8 (6,359)
Bank scheduler      ``mws_lsu_bank_sched``  One shared-memory pass per cycle            Pending lanes 16, started flag 1,
                                                                                        pass register 760 (777)
Shared memory       ``mws_lsu_smem``,       16 banks of two macros, read delay, lane    Read delay 87, fill register 535,
                    ``mws_lsu_smem_bank``   crossbar, fill register                     macro select 16 (638), 32 macros
Coalescer           ``mws_lsu_coalescer``   One global line per cycle, word strobes,    Pending lanes 16, started flag 1,
                                            store data merge                            line register 673 (690)
Line tracker        ``mws_lsu_tracker``     Hazard compare, read table, write queue,    Read table 64 × 115, write queue
                                            read lookup for the assembly                16 × 58 and pointers 13 (8,301)
AXI manager         ``mws_lsu_axi``         AR, AW and W registers, R and B intake,     Channel registers 593, intake
                                            stray response detection                    registers 522, write count 5 (1,120)
Load assembly       ``mws_lsu_assembly``    Lanes and completion state per tag,         32 tags × 522, completion queue
                                            completion queue, response port             32 × 5 and pointers 16 (16,880)
Control and status  ``mws_lsu_csr``         APB4 slave, registers, error log,           Registers 125, counters
                                            ``irq``, ``idle``, counters                 9 × (48 + 16) (701)
==================  ======================  ==========================================  ======================================

The following diagram shows the units and the interfaces between them. The
event interface runs from all units to the control and status unit and is
drawn only once.

::

      lsu_req_*                                        apb_*  irq  idle
          |                                                 ^
          v                                                 |
   +-------------------------------+       cfg       +---------------------+
   | Request stage                 |<----------------| Control and status  |
   | mws_lsu_request               |                 | mws_lsu_csr         |
   +-------------------------------+                 +---------------------+
      |spart            |open     |gpart                ^ events (all units)
      v                 |         v
   +----------------+   |   +----------------+
   | Bank scheduler |   |   | Coalescer      |
   +----------------+   |   +----------------+
      |pass             |         |line
      v                 |         v
   +----------------+   |   +----------------+  axi   +----------------+
   | Shared memory  |   |   | Line tracker   |<------>| AXI manager    |<--> axi_*
   | 16 banks,      |   |   +----------------+        +----------------+
   | 32 macros      |   |         |gfill
   +----------------+   |         |
      |sfill            v         v
      |            +-----------------------+
      +----------->| Load assembly         |---> lsu_rsp_*
                   +-----------------------+

2. Unit Interfaces
==================

The following table lists the interfaces instantiated in ``mws_lsu_top``. A
signal named as registered is driven from flops of its source unit.

======================  ===================  ===================  ===========================================
Interface               Source               Sink                 Content and timing
======================  ===================  ===================  ===========================================
``mws_lsu_cfg_if``      Control and status   Request stage        ``CTRL.SMEM_EN`` and ``SMEM_BASE.BASE``,
                                                                  registered.
``mws_lsu_spart_if``    Request stage        Bank scheduler       Head of the shared part queue and its
                                                                  valid, registered. ready is combinational
                                                                  (last pass of the head).
``mws_lsu_gpart_if``    Request stage        Coalescer            Head of the global part queue and its
                                                                  valid, registered. ready is combinational
                                                                  (last line of the head loaded).
``mws_lsu_open_if``     Request stage        Load assembly        A load leaving the input register, its tag
                                                                  and whether it has a shared and a global
                                                                  part. Combinational from the split.
``mws_lsu_pass_if``     Bank scheduler       Shared memory        One pass (``bank_pass_t``), registered. It
                                                                  has no ready, as the memory takes every
                                                                  pass.
``mws_lsu_sfill_if``    Shared memory        Load assembly        The lanes read by one load pass, with tag
                                                                  and last flag, registered.
``mws_lsu_line_if``     Coalescer            Line tracker         One line (``line_rec_t``) from the line
                                                                  register. ready is the tracker's advance,
                                                                  combinational.
``mws_lsu_axi_if``      Line tracker and     Both                 Channel register loads from the tracker
                        AXI manager                               (combinational). Free flags, the AR
                                                                  transfer and the R and B intake registers
                                                                  from the manager. Issued entries from the
                                                                  tracker, registered.
``mws_lsu_gfill_if``    Line tracker         Load assembly        Line issue, combinational with the
                                                                  tracker's advance. Read fill, from the R
                                                                  intake register through the read table
                                                                  lookup.
``mws_lsu_event_if``    All units            Control and status   Counter events and the write report,
                                                                  combinational. Busy flags, from registers.
======================  ===================  ===================  ===========================================

3. Pipeline
===========

3.1 Shared Path
---------------

The following table gives the steps of a shared load taken in cycle *T*
with empty queues ahead of it. A shared store writes the memory in *T* + 3 and
has no further steps. The last column names the registers loaded at the end of
each cycle.

======  ===================  ====================================  ==========================================
Cycle   Unit                 Work                                  Registered at the end of the cycle
======  ===================  ====================================  ==========================================
T       Request stage        Take                                  ``in_*`` and the window copy ``in_window``
T+1     Request stage        Address add, split, lane-pair         ``shared_entry``, ``shared_count``. For a
                             matrices, leave, load open            load, the tag state of the assembly.
T+2     Bank scheduler       Selection of the first pass           ``pass_q``, ``pass_valid_q``,
                                                                   ``pending_q``, ``started``
T+3     Shared memory        Macro access. A store writes here.    Macro ``rd_out``, ``half_q``,
                                                                   ``read_*_q``
T+4     Shared memory        Macro select, lane crossbar           ``sfill`` (valid, tag, lanes, last, data)
T+5     Load assembly        Lane write, completion check, push    ``lanes_q``, ``shared_done_q``,
                                                                   ``pushed_q``, ``queue_q``, queue pointers
T+6     Load assembly        ``lsu_rsp_valid`` from                ``open_q`` cleared at the end of the
                             ``queue_count_q``                     transfer cycle
======  ===================  ====================================  ==========================================

A part with *k* passes selects one pass per cycle from *T* + 2 to *T* + *k* +
1, and each pass moves through the memory and the fill register as above. The
next part is selected in the cycle after the last pass of the part before.

3.2 Global Path
---------------

The following table gives the steps of a global request taken in cycle *T*
with empty queues, a free line register and free channel registers.

======  ===================  ====================================  ==========================================
Cycle   Unit                 Work                                  Registered at the end of the cycle
======  ===================  ====================================  ==========================================
T       Request stage        Take                                  ``in_*``, ``in_window``
T+1     Request stage        Address add, split, lane-pair         ``global_entry``, ``global_count``. For a
                             matrices, leave, load open            load, the tag state of the assembly.
T+2     Coalescer            Selection of the first line, word     ``line_rec_q``, ``line_valid_q``,
                             strobes, store merge                  ``pending_q``, ``started_q``
T+3     Line tracker         Hazard compare, table allocation,     Load: read table entry, ``ar_*_q``,
                             channel register load                 assembly ``count_q``. Store: write queue
                                                                   tail, ``aw_*_q``, ``w_*_q``.
T+4     AXI manager          ``axi_arvalid``, or ``axi_awvalid``   ``read_issued_q`` of the entry at the end
                             and ``axi_wvalid``, high              of the AR transfer. ``aw_count_q`` at the
                                                                   end of the AW transfer.
======  ===================  ====================================  ==========================================

The coalescer loads one line per cycle while the tracker takes them, so a
part of *k* lines leaves the line register in *k* consecutive cycles.

3.3 Responses
-------------

The following table gives the steps that follow an R taken in cycle *R* and a
B taken in cycle *B*.

======  ===================  ====================================  ==========================================
Cycle   Unit                 Work                                  Registered at the end of the cycle
======  ===================  ====================================  ==========================================
R       AXI manager          Acceptance check                      ``r_valid_q``, ``r_id_q``, ``r_data_q``,
                                                                   ``r_error_q``
R+1     Line tracker,        Read table lookup, scatter, lane      ``lanes_q``, ``count_q``, ``error_q``,
        load assembly        write, completion check, push         queue. ``read_valid_q`` of the entry
                                                                   cleared.
R+2     Load assembly        ``lsu_rsp_valid``                     None
B       AXI manager          Acceptance check                      ``b_valid_q``, ``b_error_q``,
                                                                   ``aw_count_q``
B+1     Line tracker,        Write queue pop, error report         ``write_head_q``, ``write_count_q``,
        control and status                                         ``write_valid_q``. For a failing B,
                                                                   ``STATUS.WRITE_ERR``, error log and
                                                                   ``ERR_COUNT``.
======  ===================  ====================================  ==========================================

A load with a zero mask opens its tag and is pushed into the completion queue
in *T* + 1, so ``lsu_rsp_valid`` is high for it in *T* + 2 when the queue was
empty. These cycles give the latencies of the Malvasia-LSU Interface
Specification, section 5.5.

4. Request Stage
================

The input register holds the whole request together with a copy of
``CTRL.SMEM_EN`` and ``SMEM_BASE.BASE`` taken with it (``in_window``, 20
bits). ``lsu_req_ready`` is high outside reset when the input register is
empty or when both part queues hold fewer than two parts. It is formed from
``in_valid`` and the two queue counts only. A pop in the same cycle does not
count as room, which keeps the ready output off the selection logic of the
bank scheduler and the coalescer.

In the cycle after the take (stage 1) each lane adds the sign-extended
immediate to its address in a 32-bit adder. A masked lane is shared when the
window copy is enabled and address bits [31:13] equal the base. The other
masked lanes are global. Stage 1 also forms three lane-pair matrices over
the sums, of which only the lower triangle (lane *j* below lane *i*, 120
pairs) is computed. The rest is tied low. The following table lists them.

===============  ==================  ===========================================
Matrix           Address bits        Used by
===============  ==================  ===========================================
``same_bank``    [3:0]               Bank scheduler, lowest lane and highest
                                     lane of each bank
``same_word``    [12:0]              Bank scheduler, lanes on the row of the
                                     lowest lane
``same_line``    [31:4]              Coalescer, lanes in the line of the lowest
                                     lane
===============  ==================  ===========================================

The request builds a shared part (``shared_part_t``, 1,283 bits) with the
bank and row of each lane and the first two matrices, and a global part
(``global_part_t``, 1,331 bits) with the line and word of each lane and the
third matrix. Both carry the store flag, tag, warp, PC, lane mask and the data
of all 16 lanes.

The request leaves the input register in a cycle in which each queue that it
needs holds fewer than two parts. It then pushes the parts that have lanes,
and a load asserts ``open.valid`` to the load assembly, also with a zero mask.
A request whose two parts both have lanes waits until both queues have room.
While the input register is full, ready requires room in both queues, so a
request taken in that cycle always finds the register leaving.

Each part queue has two entries, a one-bit read and write pointer and a
two-bit count. The entry at the read pointer drives the part output, and
valid is the count being nonzero. The depth must be a power of two because
the pointers wrap by overflow, which an elaboration check enforces.

5. Shared Path
==============

5.1 Bank Scheduler
------------------

The bank scheduler makes one pass in each cycle in which the shared part
queue is not empty. The lanes still to be served are the head's lane mask in
its first pass and ``pending_q`` afterwards, as marked by ``started``. The
selection of a pass works on these pending lanes in four steps:

1. A pending lane is the lowest of its bank when no pending lane below it has
   ``same_bank`` set (``lowest``).
2. A pending lane joins when a lowest lane below it has ``same_word`` set
   (``joins_lowest``).
3. The served lanes are the lowest and joining lanes (``served``).
4. A served lane is the highest of its bank when no served lane above it has
   ``same_bank`` set (``highest``).

Served lanes of one bank share one row, so the bank fields are AND-OR trees
over the lanes without priority. Bank *b* is enabled when a served lane names
it, takes the row of its served lanes, and takes the store data of its highest
served lane. The pass register ``pass_q`` holds the store flag, tag, last
flag, 16 bank enables, rows and data, the served lanes and the bank of every
lane of the head (759 bits). Load passes fill the data field too, which the
memory ignores.

The head pops in the cycle in which no pending lane is left after the served
ones (``last``). Otherwise ``pending_q`` takes the remaining lanes and
``started`` is set. A part therefore takes as many passes as the largest
number of distinct rows in one bank, which is 16 at most. The pass event is
raised in each selection cycle and the conflict event in each selection
cycle with ``started`` set.

5.2 Shared Memory
-----------------

A pass drives the macros straight from the pass register. Bank *b* is
accessed when ``rst_n``, the pass valid and its bank enable are high, with
the write enable set for a store. A store pass is complete at that clock
edge. A load pass goes on through a read delay register (valid, tag, last
flag, served lanes and lane banks), which is loaded only for loads.

In the next cycle each lane selects the read word of its own bank through a
16-to-1 crossbar of 32 bits, so lanes on one word all receive it, and the
fill register to the load assembly is loaded. A pass that reads a word which
the pass before wrote finds the new value, since the write completes at the
edge before the read.

Each bank (``mws_lsu_smem_bank``) is tiled from two ``fakeram7_256x32``
macros of the ASAP7 platform, each 256 words of 32 bits behind one read and
write port (``ce_in``, ``we_in``, ``addr_in``, ``wd_in``, ``rd_out``). The
following table gives the tiling.

==============================  ============================================
Item                            Value
==============================  ============================================
Banks                           16
Bank size                       512 words of 32 bits
Macros per bank                 2
Macro select                    Row bit 8 gates ``ce_in`` of one macro
Macro address                   Row bits [7:0], to both macros
Macros in the block             32
Macro bits                      262,144 (32 KiB)
Macro clock to ``rd_out``       0.218 ns (macro library)
Macro input setup               0.050 ns (macro library)
==============================  ============================================

A flop per bank (``half_q``) records row bit 8 of the last read and selects
the output of that macro. It moves only on a read, as the macro outputs do,
so a bank's read data holds the last word read until its next read. The
project's own simulation model of the macro leaves ``rd_out`` unchanged on a
write. An elaboration check in the bank requires two macros per bank, a row
one bit wider than the macro address and 32-bit words.

6. Global Path
==============

6.1 Coalescer
-------------

The coalescer makes one line per cycle from the head of the global part
queue, whenever its line register is free or taken by the tracker in that
cycle. The pending lanes are the head's lane mask in its first line and
``pending_q`` afterwards, as marked by ``started_q``. The lowest pending lane
picks the line, and a pending lane is served when it is the lowest or when
``same_line`` pairs it with the lowest. The line address is an AND-OR of the
lowest lane's line field, so no line compare is made in this cycle.

Within the line, a 16 × 16 matrix marks which served lane names which word.
A word's strobe is the OR of its column, and its data is taken from the
highest lane naming it through a priority pick and an AND-OR tree. Words
without a strobe carry zero data. The line register holds the store flag, tag,
warp, PC, last flag, line, served lanes, the word of all 16 lanes, the 16
word strobes and the merged data (672 bits). A load line carries the merged
data too, which the tracker does not use.

The head pops when the line register is loaded with its last line. Loading a
line that is not the last updates ``pending_q`` and sets ``started_q``.

6.2 Line Tracker
----------------

The line tracker holds the read table, the write queue and the hazard check
for the line in the coalescer's line register. The following table gives the
state.

==================  ===========  ====================================================
Table               Entries      Fields per entry (bits)
==================  ===========  ====================================================
Read table          64           Valid 1, issued 1, line 28, tag 5, lanes 16,
                                 word of each lane 64
Write queue         16           Valid 1, line 28, warp 5, PC 24. Head and tail
                                 pointers of 4 bits and a count of 5 bits.
==================  ===========  ====================================================

In each cycle the line is compared with the line of all 64 read entries and
all 16 write entries. The valid bits of the compare come from registers, so an
entry that the R or B intake frees in the current cycle still holds the line.
A load line uses the write-queue matches (read after write), and a store line
the read-table matches (write after read), which are the rules of the
Malvasia-LSU Interface Specification, section 6.2. The table is full for a
load line when all 64 read entries are valid, and for a store line when the
write count is 16. The line advances when it is valid, has no hazard, finds
its table not full and finds its channel register free. Advance is the ready
of the line interface.

A load line takes the lowest free read entry, found by a priority chain over
the valid bits and encoded into its ID by an AND-OR tree. The entry stores the
line, tag, lanes and word of each lane, and the AR register is loaded with the
ID and line. The load assembly is told of the line in the same cycle
(``issue_valid`` with tag and last flag). The issued bit of an entry is set at
the end of the cycle in which its AR transfers. Valid and issued bits clear at
the end of the cycle in which the R intake register holds the entry's R,
which is the cycle after the R transfer. The AXI manager accepts an R only for
an entry that is both valid and issued.

In the cycle after an R, the intake's ID selects the tag, lanes and words of
the entry through 64-to-1 multiplexers, and these go with the intake data and
error flag to the load assembly (``fill_*``).

A store line is pushed at the tail of the write queue with its line, warp and
PC, and the AW and W registers are loaded with line, strobes and data. All
writes use ID 0, so their B return in queue order. The B intake pops the head
in the cycle after the B transfer, and the head's line, warp and PC go with
the error flag to the control and status unit.

The hazard event is the line being valid with a hazard, and the table event
is the line being valid with a full table and no hazard. A line that waits
only for its channel register raises neither.

6.3 AXI Manager
---------------

The AXI manager holds one register per address and data channel and one
intake register per response channel. Each output valid is the register
valid gated with ``rst_n``, and the constant fields come from the package.
The following table gives the channel registers.

=========  ===============================  ==========================================
Channel    Register (bits)                  Free for a new load when
=========  ===============================  ==========================================
AR         Valid 1, ID 6, line 28           Empty or transferring in this cycle
AW         Valid 1, line 28                 AW and W each empty or transferring in
W          Valid 1, strobes 16, data 512    this cycle
=========  ===============================  ==========================================

A load of a register sets its valid, and a transfer clears it. AW and W are
loaded together and are cleared by their own transfers, so they may transfer
in either order. The 64 byte strobes repeat each word strobe four times. The
byte address is the line followed by six zero bits.

``axi_rready`` and ``axi_bready`` are ``rst_n``. An R is accepted when its ID
names an issued entry and is not the ID held in the R intake register in that
cycle, because that entry has already taken its only beat. An accepted R
loads the intake with ID, data and an error flag for SLVERR or DECERR.
``axi_rlast`` is not used. A 5-bit count of writes whose AW has transferred
and whose B has not been accepted rises on each AW transfer. A B is accepted
when its ID is 0 and the count is nonzero, and it loads the B intake with an
error flag. An R or B that is taken and not accepted raises the stray event
for ``STATUS.PROTO_ERR`` and changes nothing else.

7. Load Assembly
================

7.1 Tag State
-------------

The load assembly keeps an entry for each of the 32 tags. The following table
gives its fields.

==================  ====  ====================================================
Field               Bits  Meaning
==================  ====  ====================================================
``open_q``          1     A load of this tag is outstanding.
``pushed_q``        1     The tag has been placed in the completion queue.
``count_q``         5     Lines issued to the read table and not yet returned.
``last_issued_q``   1     The last line has been issued, or the load has no
                          global part.
``shared_done_q``   1     The last pass has been filled, or the load has no
                          shared part.
``error_q``         1     An R of the load returned SLVERR or DECERR.
``lanes_q``         512   The 16 lanes of the result.
==================  ====  ====================================================

An open of a tag that is not open sets ``open_q``, clears the count and the
error flag and sets each done flag when the load has no part of that kind. An
open of a tag that is still open is ignored, so a faulty tag reuse cannot
place one tag twice in the queue. A line issue raises the tag's count, an R
fill lowers it, and the flags collect the last line, the last pass and the
error. ``open_q`` clears at the end of the cycle in which the tag's response
transfers.

The R scatter is formed once for all tags. Lane *i* takes word
``fill_offset[i]`` of the line through a 16-to-1 multiplexer. Each lane of
each tag is written by an R fill that serves it or, failing that, by a shared
fill that serves it. The two never serve the same lane of one tag.

7.2 Completion Check
--------------------

Each tag is checked once per cycle on its next state, formed from the
registered fields and the events of the cycle. A tag that is open and not yet
pushed completes when its next count is zero and both next done flags are
set. A mixed load whose last pass and last R arrive in one cycle therefore
completes once.

The open of a load arrives late, after the stage-1 add and split, so the check
is split into a held part and an open part. The held part uses only the
registered fields and the issue, R fill and shared fill events of the cycle.
For a tag opened in the cycle, the outcome is instead whether the load has
neither part, which holds only for a zero mask.

7.3 Completion Queue and Response
---------------------------------

The completion queue has 32 entries of 5-bit tags with a head pointer, a tail
pointer and a 6-bit count. Each tag holds at most one place, so the queue
cannot overflow. Up to three tags are pushed in one cycle, in the order
zero-mask open, shared fill, R fill. An R fill of a tag that is also in the
shared fill of that cycle is not pushed a second time.

A completing tag always has one of the three events of the cycle, so the
shared and R pushes are found first on their own tags. Each entry compares its
index with the tail and prepares two placements, one without and one with the
open push ahead of the others. The late open push then selects between them,
and selects the tail advance by zero or one more.

The response port presents the head entry. ``lsu_rsp_valid`` is the count
being nonzero, and tag, data and error are read through the head tag from
``queue_q``, ``lanes_q`` and ``error_q``. In reset the valid is low and the
payload is zero.

8. Control and Status
=====================

The APB4 slave decodes the address in the setup phase and registers the
result (``select_q``, counter index and ``LO`` or ``HI`` word). The access
phase completes in its first cycle, with ``apb_pready`` equal to ``apb_psel``
outside reset. Read data and ``apb_pslverr`` are formed from the registered
decode, the register state and the access inputs of that cycle. A write takes
effect at the end of the access cycle. A setup phase in a reset cycle is
decoded too, and a reset cycle without a setup phase sets the decode to no
register.

The register fields are given in the Malvasia-LSU Interface Specification,
section 10. ``CTRL.SMEM_EN`` and the 19 bits of ``SMEM_BASE`` drive the
configuration interface of the request stage directly. Writing 1 to
``CTRL.CNT_CLEAR`` clears the counters at the end of the write cycle and is
not stored. ``STATUS.WRITE_ERR`` is set by the write report of the tracker at
the end of the cycle after a failing B transfer, and ``STATUS.PROTO_ERR`` by a
stray R or B at the end of its transfer cycle. A set in the same cycle beats
a write-one-to-clear. The error log is written by a failing write report while
``WRITE_ERR`` reads 0, and ``ERR_COUNT`` rises on each failing write report
up to its saturation value. ``irq`` is a register loaded with the enabled
status bits.

``idle`` is the NOR of seven busy flags, each formed from registers of its
unit. The following table lists them.

==================  ===============================================================
Unit                Busy while
==================  ===============================================================
Request stage       The input register or a part queue holds a request.
Bank scheduler      ``started`` or the pass register is valid.
Shared memory       The read delay or the fill register is valid.
Coalescer           ``started_q`` or the line register is valid.
Line tracker        A read entry is valid or the write count is nonzero.
AXI manager         A channel or intake register is valid, or the write count is
                    nonzero.
Load assembly       A tag is open.
==================  ===============================================================

There are nine 48-bit counters, each with a 16-bit hold register. A counter
adds its event at the end of the event's cycle unless ``CTRL.CNT_FREEZE`` is
set, and a clear takes priority over the event. Unlike Malvasia-WS, the events
are not registered first. The event selects between the count and its
increment, so a late event adds only the final multiplexer to the carry chain.
A read of a ``LO`` word loads bits [47:32] into the hold register, which only
reset clears.

9. State and Storage
====================

The following table gives the flops of each unit, counted from the declared
registers of the RTL. No synthesis of the block has been run, so no cell
counts are given.

==================  ===========  ==================================================
Unit                Flops        Largest items
==================  ===========  ==================================================
Request stage       6,359        Part queues 5,228, input register 1,123
Bank scheduler      777          Pass register 759
Shared memory       638          Fill register 535
Coalescer           690          Line register 672
Line tracker        8,301        Read table 7,360, write queue 941
AXI manager         1,120        W register 529, R intake 520
Load assembly       16,880       Lanes 16,384
Control and status  701          Counters and hold registers 576
Total               35,466
==================  ===========  ==================================================

Of these, 816 flops of the part queues hold the tied-low diagonal and upper
triangle of the lane-pair matrices, and 58 hold the warp and PC of the shared
parts, which nothing reads. Synthesis can remove both groups, which leaves
34,592. The shared memory adds 32 macros and 262,144 macro bits. All tables
(part queues, read table, write queue, tag lanes and completion queue) are
coded as registers per entry, so no memory is inferred.

10. Timing
==========

The reference flow targets 333 MHz (3.0 ns) in ASAP7. No synthesis of
Malvasia-LSU has been run yet. The paths below are read from the RTL, and the
depths are estimates in levels of two-input logic before buffering.

The following cuts are built into the RTL:

* The lane-pair matrices are formed in stage 1 and stored with the parts, so
  the bank scheduler and the coalescer make no address compare.
* The bank fields and the line address are AND-OR trees without priority.
* The pass register feeds the macro pins directly, and the crossbar has a
  cycle of its own after the macro read.
* The coalescer's line register separates line selection from the hazard
  compare, and the hazard compare uses registered valid bits only.
* R and B are accepted into intake registers, so the read table lookup, the
  scatter and the queue pop happen in the next cycle.
* ``lsu_req_ready`` and the AXI valids are formed from registers.
* The completion check is split so that the late load open selects between
  two prepared queue placements.
* The APB decode is registered in the setup phase, and a counter event only
  selects between the count and its increment.

The following table lists the paths to watch, longest first.

================================  ==================================================  ======  ====================================
Path                              Logic from the code                                 Levels  Status
================================  ==================================================  ======  ====================================
Line register to completion       80 compares of 28 bits, 64-input OR, advance,       ~40     Not cut. The issue terms can
queue (cycle T+3)                 issue decode, 5-bit count step and zero test,               leave the check, because a tag
                                  32-to-1 select by the shared fill's tag, push               that still receives lines has its
                                  placement, tail add                                         last flag low.
R intake to completion queue      64-to-1 tag lookup, tag decode, count step and      ~35     Not cut beyond the intake register.
(cycle R+1)                       zero test, 32-to-1 select by the fill tag, push
                                  placement, tail add
Bank scheduler selection          Head select, lowest, joining and highest lanes      ~27     Matrices from stage 1, AND-OR bank
(cycle T+2)                       over 16 lanes, bank data AND-OR                             fields, pass register.
Coalescer selection               Head select, lowest lane, served lanes, word pick   ~25     Matrix from stage 1, line register.
(cycle T+2)                       from the top, data AND-OR
Stage 1 leave (cycle T+1)         32-bit add, 19-bit window compare, 16-input OR,     ~23     Ready from registers, split check in
                                  leave, open push placement                                  the assembly.
Response port                     32-to-1 head tag, 32-to-1 of 512 lanes to           ~11     Not cut. The head tag drives 512
                                  ``lsu_rsp_data``                                            multiplexers, plus the output delay.
R acceptance                      ``axi_rid`` to 64-to-1 issued bit and repeat        ~8      Input to 519 enables.
                                  compare, intake enables
Shared read (cycle T+4)           Macro output, 2-to-1 select, 16-to-1 crossbar       ~5      Own cycle, after 0.218 ns in the
                                                                                              macro.
================================  ==================================================  ======  ====================================

Several of these paths end in a wide enable. The tracker's advance enables
about 9,400 flops (read table payload, channel registers, coalescer line
register and write queue). The leave of stage 1 enables one of two part queue
entries of 1,283 or 1,331 bits, and an R fill enables up to 16 lanes of 32
bits in one tag.

Some inputs reach deep logic in their own cycle. ``axi_arready``,
``axi_awready`` and ``axi_wready`` enter the tracker's advance and with it the
first path of the table. ``lsu_req_valid`` enables the 1,122 payload flops of
the input register. The APB inputs pass through the access check to
``apb_pready``, ``apb_pslverr`` and ``apb_prdata`` in the same cycle, so the
input and output delays of the APB port share one cycle.

11. Reset
=========

Reset is synchronous. The control state of each unit is cleared at the edge
that ends a reset cycle, and most payload registers are not reset. The valid
and ready outputs of the block are gated with ``rst_n``, so they are low
during reset. The following table gives the reset of each unit.

==================  =============================================  ==============================================
Unit                Cleared by reset                               Not reset
==================  =============================================  ==============================================
Request stage       ``in_valid``, queue pointers and counts        Input register payload, part queue entries
Bank scheduler      ``started``, ``pending_q``, ``pass_valid_q``   ``pass_q``
Shared memory       Read delay and fill valid. The macros are      Read delay and fill payload, ``half_q``, macro
                    not accessed during reset.                     contents
Coalescer           ``started_q``, ``pending_q``,                  ``line_rec_q``
                    ``line_valid_q``
Line tracker        Read valid and issued bits, write valid        Read and write entry payload
                    bits, write pointers and count
AXI manager         Channel and intake valids, write count         Channel and intake payload
Load assembly       Tag flags and counts, queue pointers and       ``lanes_q``, ``queue_q``
                    count
Control and status  ``CTRL``, ``SMEM_BASE``, status bits, error    Counter index and ``LO`` or ``HI`` select of
                    log, ``ERR_COUNT``, ``irq``, counters and      the decode
                    hold registers. The decode is loaded from a
                    setup phase, or set to no register.
==================  =============================================  ==============================================

``irq`` is a register cleared at the end of the first reset cycle, so it keeps
its old value during that cycle. ``lsu_rsp_tag`` and ``lsu_rsp_data`` are zero
during reset. In the first cycle after reset ``lsu_req_ready``,
``axi_rready`` and ``axi_bready`` are high.

12. Checkers
============

Each design unit has a checker module, bound to it with ``bind``, whose
concurrent assertions sample at the rising clock edge. Properties are
disabled in reset cycles and also held off through a registered copy of
``rst_n``, because ``disable iff`` reads ``rst_n`` unsampled and would
otherwise enable them at the release edge on values sampled in reset. The
reset properties are checked during reset. The following table lists the
checkers.

===============================  ========================  ========================================================
Checker                          Bound to                  Asserts
===============================  ========================  ========================================================
``mws_lsu_request_checker``      ``mws_lsu_request``       Ready and valids low in reset and ready high after it.
                                                           The core holds a refused request. Ready follows the
                                                           input register and queue counts. A take loads the
                                                           request and window copy, never over a request that
                                                           stays. The input register holds until it leaves and
                                                           leaves whenever both queues have room, and only with
                                                           room in the queues it needs. The split partitions the
                                                           mask, and no lane is shared with the window off. Pushes
                                                           and open follow the split. Queue counts follow push and
                                                           pop, stay within two and match valid. The head is stable
                                                           until popped and has lanes. Events follow the
                                                           handshakes.
``mws_lsu_bank_sched_checker``   ``mws_lsu_bank_sched``    Pass valid low in reset. Pending lanes lie in the head.
                                                           Served lanes are pending and nonempty, one row per bank,
                                                           include the lowest lane of each bank and every pending
                                                           lane on a served word, all checked against bank and row
                                                           fields rather than the matrices. The head pops at its
                                                           last pass only, pending lanes shrink by the served ones,
                                                           and a part takes at most 16 passes. The pass register
                                                           and bank enables follow the selection. Events follow the
                                                           passes.
``mws_lsu_smem_checker``         ``mws_lsu_smem``          Pass valid and controls known, rows of accessed banks
                                                           known. Every lane of a pass names an enabled bank, and
                                                           bank access follows the pass. A load pass gives its fill
                                                           two cycles later, a store pass none, and every fill has
                                                           its pass. Fill data equals a reference memory for words
                                                           stored since reset. The busy flag follows the passes in
                                                           flight.
``mws_lsu_coalescer_checker``    ``mws_lsu_coalescer``     The head has lanes and stays until its last line. Served
                                                           lanes equal a reference built from whole line compares,
                                                           so a wrong matrix is caught too. Pending lanes shrink by
                                                           the served ones and hold without a load. The line
                                                           register loads when free, holds until taken, and carries
                                                           the head's fields, the reference line, lanes and last
                                                           flag, strobes from the lanes' words and the highest
                                                           lane's data per word. Busy follows the state.
``mws_lsu_tracker_checker``      ``mws_lsu_tracker``       Ready equals a reference of valid, hazard, full and
                                                           channel free, with at most one channel load. No AR load
                                                           while the write queue holds the line and no AW load
                                                           while the read table holds it. Stall events follow the
                                                           reference. A load takes the lowest free entry and writes
                                                           it. Only unsent valid entries are sent, and sending
                                                           marks them issued. R comes only for issued entries, the
                                                           fill follows the entry, and the R frees it. Entries
                                                           change only by allocation and R. Write count, pointers
                                                           and valid bits agree, with no push when full and no pop
                                                           when empty. The write report follows the queue head.
                                                           Busy follows the tables.
``mws_lsu_axi_checker``          ``mws_lsu_axi``           Valids and readies low in reset, no state left after it,
                                                           and R and B ready high outside it. AR, AW and W hold
                                                           until transferred, carry the constant fields, aligned
                                                           addresses and ``WLAST``, load only when free, show the
                                                           loaded payload and rise only on a load. Free flags and
                                                           transfer reports match the channels. An accepted R or B
                                                           appears in the intake in the next cycle with its error
                                                           flag, and nothing else does. Stray events match the
                                                           acceptance rules. The write count follows AW and B and
                                                           stays within 16. Busy follows the state.
``mws_lsu_assembly_checker``     ``mws_lsu_assembly``      A load opens a free tag, which is the core protocol
                                                           check of the Malvasia-LSU Interface Specification,
                                                           section 8. Issues, R fills and shared fills hit open,
                                                           unpushed tags with work outstanding, and a shared fill
                                                           and an R of one tag write different lanes. Counts stay
                                                           within 16. Tag states match a reference, every finished
                                                           tag has been pushed, and each completion pushes once on
                                                           a distinct tag. The queue stays within 32 and answers in
                                                           the order of a reference queue, only for pushed tags,
                                                           with a stable response until it transfers, which closes
                                                           the tag. Response valid low in reset. Busy follows the
                                                           open tags.
``mws_lsu_csr_checker``          ``mws_lsu_csr``           No APB response in reset. ``apb_pready`` follows
                                                           ``apb_psel``. Errors only in the access phase and on
                                                           partial writes. Read data only on a good read. The
                                                           requester keeps the setup and access order at one
                                                           address. ``SMEM_EN`` reaches the window. ``irq``,
                                                           ``idle``, status bits and the first error log follow
                                                           their rules. Counters clear, and otherwise add their
                                                           unfrozen event.
===============================  ========================  ========================================================
