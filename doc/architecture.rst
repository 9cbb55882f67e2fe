=================================
Malvasia-WS Microarchitecture
=================================

1. Block Structure
==================

Malvasia-WS keeps 32 warps resident, fetches and decodes their instructions,
selects one instruction per cycle per scheduler, gathers its operands from the
banked register file in an operand collector and hands it to the ALU, SFU or
LSU. Results return through result buffers that arbitrate for the write port
of each bank. The behaviour seen at the ports and registers is defined in the
Malvasia-WS Interface Specification. This document describes how the block is
built to meet it.

The whole block runs on one clock with one synchronous reset, and there are no
clock crossings. Both variants come from one source tree. A variant parameter
in the package sets the number of schedulers, banks, collectors and ALU ports,
and two thin top modules (``mws_top_a`` and ``mws_top_b``) fix it and expose
flat ports. Units are joined by SystemVerilog interfaces with modports, and
every module carries the ``mws_`` prefix.

The following table lists the units.

=========================  =====================================================  ================================
Unit                       Function                                               Main state
=========================  =====================================================  ================================
Package and interfaces     Sizes, instruction format, opcodes, classes, records   None
Fetch                      Per-warp PC, fetch arbitration, response steering,     PCs, outstanding and discard
                           redirect and flush                                     flags
Decode                     Decode of one 64-bit word into a buffer entry          None (combinational)
Instruction buffer         Two decoded entries per warp                           32 × 2 entries
Scoreboard                 Pending bits and long-producer flags, head             32 × (64 + 64 + 8) bits
                           dependency results
Warp pool                  Active and pending pools, demotion, promotion, age     Active slot table, age order
                           order
Issue                      Selection, starvation override, guard evaluation,      Greedy pointer, wait counters,
                           elision, control, collector allocation                 chain state
Predication                Launch masks, predicate file, guard masks, compare     32 × 8 × 16 bits,
                           merge, uniformity check                                32 × 16 bits
Operand collector          Collectors, bank arbitration, bank-to-slot crossbar    4 or 8 collectors, age matrix
Register file              Banks behind the RAM wrapper, macro tiling             128 macros
Dispatch                   Collector-to-pipe arbitration, program-order           Dispatch registers, ALU
                           dispatch, ALU credits, load tags                       credits, 32-entry tag table
Writeback                  Result buffers, per-bank write arbitration,            Result buffers
                           scoreboard release, predicate merge, wake events
Warp lifecycle             Launch, slot choice, barriers, exit, drain,            Warp states, 8-entry barrier
                           completion                                             table
Fault queue                Held records per warp and the queue                    8 entries, 32 held records
Control and status         APB4 slave, registers, counters, interrupt             Registers, 48-bit counters
=========================  =====================================================  ================================

2. Variants
===========

Variant A has one scheduler over all 32 warps, 4 collectors and 4 banks of 512
rows. Variant B splits the warps by slot parity into two schedulers of 16
warps, each with 4 collectors and its own ALU port, over 8 banks of 256 rows.
The SFU, the LSU, the load tags, the instruction cache port and the banks are
shared between the two schedulers of variant B. The eight collectors share one
age order for bank arbitration, and a bit that alternates every cycle orders
two collectors allocated in the same cycle, so that neither scheduler always
loses a shared bank.

3. Pipeline
===========

The following table gives the stages of one instruction with no stalls.
Cycle numbers are relative to its select cycle.

====================  =======  ================================================================
Stage                 Cycle    Work
====================  =======  ================================================================
Fetch                 before   One warp per cycle sends a 128-bit aligned request.
Decode                before   Both words of the response are decoded into the warp's buffer.
Select and issue      0        Readiness, selection, guard read, elision or control handling,
                               buffer pop, scoreboard set and collector write.
Bank arbitration      1        Each bank grants one read and drives the macro address.
Operand read          2        Macro data crosses the crossbar into the collector slot, or
                               straight into the dispatch register for the last operand.
Dispatch              2        A complete collector moves into its pipe's dispatch register.
Execute               3        The dispatch register drives the pipe request. The ALU result
                               returns in cycle 7.
Writeback             8        The result buffer wins the bank write port and the pending bit
                               is released.
====================  =======  ================================================================

Select and issue is a one-cycle loop. Everything needed to select the same
warp again in cycle 1 completes in cycle 0. Readiness is computed in the select
cycle from registered state only (instruction buffer heads, pending bits, pool,
collector and tag state), so the pending bit that a selection sets in cycle 0
is seen by the next selection in cycle 1. Nothing is computed a cycle ahead,
and the second buffer entry is never examined.

A collector written in cycle 0 empties into its dispatch register in cycle 2
and takes a new instruction in cycle 3. A collector therefore turns around in
3 cycles, and four collectors give 1.33 issues per cycle of capacity, which
absorbs a one-cycle bank conflict without losing an issue slot.

4. Fetch and Instruction Buffer
===============================

Each warp has a PC and a two-entry buffer of decoded instructions. Fetch
chooses one warp per cycle and sends its request from registers in the next
cycle, with the address read from the chosen warp's PC. Active-pool warps go
first, together with the pending warps held for their head at or after a
barrier (section 6.1), in the order of a rotating pointer within each group. A
warp can be chosen when it is live, has no request outstanding and its buffer
is empty, or when it issues in the current cycle and the issue either empties
its buffer or leaves a second entry without control effect. The second case
asks for the next pair one cycle before the warp needs it, which makes up for
the cycle that the registered port costs when the warp goes on issuing. In
variant B an active warp whose buffer holds one entry without control effect
can also be chosen from registers, in the group of the active warps with an
empty buffer. A warp that lost the port in the cycle of its issue is then
asked for in the next cycle instead of after its last entry has issued. Its
response will usually find that entry still held and park, so these warps are
held back while both park slots are taken, because a dropped response would
cost the port a second request. Variant A keeps the earlier rule, because its
one scheduler gains nothing from it. A warp chosen from the current issue
takes turns with the other waiting active warps.
In variant B a bit that changes at every meeting decides between two such
warps of the two schedulers. With a fixed order the odd scheduler would lose
every meeting and wait about twice as long for the port.

A response is written into the buffer when the buffer is empty. Otherwise it
waits in one of two park slots, which hold the raw 128-bit pair, until the
buffer of its warp is empty. A parked response goes ahead of a new one, so the
source of the decoders is known from registers, and the new response then
takes the lowest free slot. When both parked responses can be written, the one
parked earlier goes first. A register bit records which slot was filled last,
and a parked response is therefore written in the first or the second cycle in
which it can be written. A fixed order by slot would not bound the wait. In
variant B a response can arrive in nearly every cycle, and each would refill
the lower slot and be written ahead of the response in the upper slot. With
both slots taken a waiting response is dropped and the pair is asked for
again, because the PC moves only when the words are written. Each warp
increments its own PC on that write, so the response warp selects only an
enable and not an adder input. When the PC is even both words of the pair are
kept, and when it is odd only the upper word is kept. No second entry with
control effect is fetched past, so a taken branch never meets an outstanding
fetch of its warp. A taken branch loads the target PC one cycle after the
issue, from registers, and flushes the buffer. An error response is written
into the buffer as a fetch-fault entry, which faults only if it reaches the
head.

5. Scoreboard and Forwarding
============================

5.1 Pending Bits
----------------

The scoreboard holds, per warp, a pending bit for each of 64 vector and 8
predicate registers and a long-producer flag for each vector register. The
destination's bit is set at issue and released in the cycle its register or
predicate is written. A dependent bank read therefore reaches the macro at
least two cycles after the write, and a read and a write never meet on one
row. The scoreboard gives the issue stage, per warp head, whether each source,
destination and guard is clear, forwardable or waiting on a long producer.

5.2 Forwarding
--------------

ALU results are forwarded into collector slots. The issue stage keeps a shadow
of each ALU result-buffer entry (warp, register, lane mask, superseded flag
and whether the result has arrived). A source is forwardable when its producer
is an ALU instruction of the same scheduler that holds a result tag, whose
result has not arrived and does not arrive in the current cycle, that has not
been superseded, and whose lane mask equals the launch mask. The collector
slot then captures the value from the ALU result port by tag. A producer with a
partial mask is not forwardable, because the lanes it leaves must come from
the bank. Each ALU port serves one scheduler, so forwarding stays within it.

The ALU returns every result exactly 4 cycles after its request transfer, so
the writeback unit predicts each arrival with a 4-stage shift register per ALU
port, loaded at the transfer. The "arrives this cycle" term of forwarding and
the compare merge into the predicate file are taken from this prediction, and
the result port carries only data into them. A bound assertion checks that the
result valid and tag match the prediction. The compare target is picked one
cycle before the result arrives, so the merge in the arrival cycle needs only
the result bits and the registered guard mask.

5.3 Accumulate Chain
--------------------

An accumulating instruction such as ``r1 = a * b + r1`` reads and writes the
same register. Without further help it could never forward, because its
destination is pending, and a chain of nine FMAs per pixel would hold eight
warps to 8/9 instructions per cycle. The issue stage therefore allows an ALU
instruction whose pending destination is also one of its sources, when that
source is forwardable, the producer is its only pending writer and the warp
has no chain open. Issue marks the producer's entry superseded and opens the
warp's chain on that register. When the producer's result is written, the
chain closes and the pending bit stays set for the younger writer, whose own
write releases it. Both writes use the same bank and leave the result buffer
in arrival order, which is program order.

6. Warp Pools and Selection
===========================

6.1 Two-Level Pools
-------------------

Each scheduler has an active slot table of 8 entries. Every other live warp of
the scheduler is in the pending pool. Warp age is launch order and is kept as
an age matrix over the 32 slots.

An active warp is demoted in the cycle after its head is found waiting on a
long producer or at a barrier. An exited or halted warp leaves its slot in the
next cycle and is not promoted again. It drains outside the pools and keeps
only its warp slot, so halted warps can never block the active pool.

A pending warp becomes a promotion candidate when its head no longer waits on
a long producer and it is not at a barrier. Each scheduler promotes up to two
candidates per cycle. The classes are ranked as follows:

1. The overdue candidate, which is the aged candidate that has waited longest.
2. Wake candidates in their first 4 cycles as candidates, longest-waiting
   first.
3. Other aged candidates, which have waited 64 cycles as candidates,
   longest-waiting first.
4. Other wake candidates, oldest first.
5. Barrier-release and launch candidates, oldest first.

A warp is a wake candidate only when a long-latency write made it a
candidate. One bit per warp records, while the warp is not a candidate,
whether its head waits on a long producer outside a barrier, and a candidate
keeps the bit it entered with. A warp released from a barrier after its load
returned is therefore ranked with the barrier-release candidates and cannot
push a warp woken in the same cycle out of the free slots.

A warp released from a barrier can still have an empty buffer, and so can a
warp demoted in the cycle its head issued, and then its head cannot be judged.
The scoreboard reports per warp whether any load or SFU write of it is
outstanding (the OR of its pending and long flags) and whether one is written
in the current cycle. A bit per warp records that the warp has had no head
since its barrier or such a demotion, and it clears when the head arrives or
when a long write lands outside the barrier. While the bit is set and a write is
outstanding the warp is held out of the candidates, so a write its head turns
out to wait on still wakes it. Any landing ends the hold, because the block
cannot tell whether the head needed that write, and a head that still waits
demotes the warp again once it arrives. The pool asks fetch to serve these
warps with the active ones. A head that arrives first and waits on none of the
outstanding writes makes the warp a barrier-release candidate, which one
register of the previous cycle's head-valid bits detects. A candidate that
still has no head is restarted by each further long write of it: its count of
cycles as a candidate returns to zero, its pair registers put it behind every
candidate that stays, and it keeps the wake class. It therefore ranks as a
warp woken by its last write before the head arrives, which is the write its
head reads or a later one.

Each candidate has a saturating count of its cycles as a candidate, which
places it in the wake and aged classes. The longest-waiting order comes from
one register per pair of warps of the scheduler. It records which of the two
became a candidate first, and takes launch age when both become candidates in
the same cycle. Ranks and pair order are formed from registers alone, so the
candidate bits, which arrive late from the scoreboard, only gate one matrix
ahead of the counting trees that find the first and second candidate.

Which aged warp is overdue depends on those late candidate bits, so the
overdue class is not a rank of its own. The matrix leaves every pair of a
fresh wake warp and an aged warp unordered, and two ORs over the candidate
bits, one for each of these classes, run beside the counting trees. A fresh
wake candidate counts one more candidate ahead of it while any aged candidate
waits. An aged candidate with no aged candidate ahead is the overdue one and
goes first, and any other aged candidate loses its second place to a waiting
fresh wake candidate. This adds one gate level after the counting trees.

The SFU and LSU result buffers each write at most one entry per cycle, so at
most two warps wake per cycle and both can be promoted at once. A warp woken
by a write in cycle *t* is selectable by cycle *t* + 4 when a slot is free for
it, because in its first cycles as a candidate only warps woken before it rank
ahead. The aged class keeps a stream of older wake candidates from holding
launched and released warps out of the active pool. The overdue candidate
takes the first free slot in every cycle, even from a warp woken in the
previous 4 cycles, so aged candidates enter the active pool in the order they
aged and none waits behind a stream of wakes. A fresh wake candidate that
meets it needs a second free slot in that cycle or waits for a later one. The
wake bound counts the overdue candidate among those ranked ahead
(Malvasia-WS Interface Specification, section 9.4).

6.2 Selection
-------------

Selection is greedy-then-oldest over the ready active warps. The warp selected
last keeps priority while it stays ready, and otherwise the oldest ready warp
wins. Each active warp has a wait counter that runs in every cycle its
dependencies are clear and it is not selected, whether or not it finds a
collector, quota place or load tag. The counter holds in other cycles and is
cleared on selection or on leaving the active pool. A warp with a count of 8 or
more overrides greedy and oldest, and the largest count wins among such warps.
This keeps a warp that is ready only one cycle in four (behind the SFU quota,
for example) from being passed over, and bounds the wait of a ready active
warp to 16 cycles unless its pipe is saturated. The count stops at 31, and one
register per pair of warps of the scheduler records which of the two reached
31 first, with launch age when both reach it in the same cycle. Warps at 31
rank in that order, so a load warp that waits there while the tags are in use
is not passed by older warps that return to 31 after it.

A warp is ready when its head is valid, it is not blocked, its dependencies are
clear (or only its guard, for an elided or control instruction), a collector is
free, the SFU or LSU quota allows the instruction, a load is offered a tag, and
no reservation holds one of these for another warp. A follower is an
instruction selected past an older SFU or LSU instruction of its own warp that
is still in a collector. A warp with such an older instruction in a collector
is treated as not dependency-ready while a follower is held or while the quota
places of that pipe are all taken, so its wait counter stops. The issue stage
marks a follower with two bits per collector, written at every allocation,
which name the pipe it waits behind, and a follower counts as held while its
collector is busy.

At most two collectors per scheduler take SFU places and at most two take LSU
places. A collector takes a place while it holds an instruction of that pipe
or a held follower behind one. A third rule caps at three the collectors that
take a place of either pipe, counting a collector that takes both once. The
cap holds in every cycle and reads only the place bits of the collectors, so
it needs nothing from the request ports. The pipe a follower waits behind
comes from one bit per warp that records whether its last SFU or LSU
instruction went to the SFU. One bit suffices, because a warp that can be
selected has at most one SFU or LSU instruction in a collector. With these
rules, a busy SFU or LSU ties up at most two collectors per scheduler, and
exhausted tags hold back none. The two pipes together never hold a fourth
collector, so one collector of each scheduler keeps turning over for ALU work.
One collector serves six ALU warps only about every 18 cycles, so the issue
bound counts a cycle without a free collector as saturated, as it counts a
stalled pipe. For an instruction that needs a place of a pipe, the bound also
counts that pipe as saturated in a cycle in which the quota or the cap leaves
it no place. Places can stay taken while the request port is idle, because a
collector keeps its place until its instruction moves into the dispatch
register, and an SFU instruction moves only while one of the four SFU result
entries is free. A free place reserved for another warp does not count.

The longest-waiting starving warp of each scheduler has the resources it lacks
reserved from the next cycle. A quota place is reserved whenever the warp
lacks one. A collector is reserved only when it is the one thing the warp
lacks, because a collector held for a warp that also waits for a tag or a
quota place would leave the pipes idle. These reservations are found again in
every cycle, so they end when the warp is selected, leaves the pool or is
overtaken.

The load tag reservation is one register in the issue stage for the whole
block, holding the reserving warp. The top warp claims it only in a cycle in
which no tag is offered to its scheduler, and when both schedulers claim in
one cycle the favoured one wins. The holder keeps it while no tag is offered
to it, also while it lacks a collector or a place, because the other scheduler
would otherwise take every tag that returns meanwhile. It lets it go after it
is selected, leaves the pool, is overtaken or is offered a tag and not
selected. A claim made only because the free tags were reserved for the holder
would pass the reservation between the schedulers in every cycle, and a holder
kept while tags are free would let loads go one at a time. The holder's
scheduler is favoured in the tag offer, so that it sees a lone free tag, and a
free tag is kept from the other warps of that scheduler in at most one cycle.
Each scheduler's readiness sees only its own scheduler's reservation. The
other scheduler is offered only the highest of two or more free tags, never
the holder's, and blocking it as well would let claims taken in turn on one
scheduler hold a load of the other back in every second cycle. Every readiness
term that these rules add comes from registers, which keeps them off the
select loop.

7. Operand Collection
=====================

A collector receives the whole instruction at issue, including its immediate
and lane mask. Each source slot requests its bank until it is read. Each bank
grants the slot of the oldest requesting collector, where collector age is
allocation order, and within one collector the lowest slot. One read fills
every slot of that collector that names the same register.

New collectors are always younger, so a slot waits at most for the earlier
slots of the older collectors on its bank. The following table gives the
resulting bound.

=========  ==========  ============================  ===============
Variant    Collectors  Older slots ahead             Wait bound
=========  ==========  ============================  ===============
A          4           3 × 3 + 2                     11 cycles
B          8           7 × 3 + 2                     23 cycles
=========  ==========  ============================  ===============

The collectors, the bank arbiters and the 512-bit crossbar form one module,
parameterized by warps, banks, collectors and data width, with the register
file outside it, so that it can be proved on its own at 2 warps and 2
banks.

8. Dispatch
===========

Each pipe port has one dispatch register. A complete collector moves into it
when it is free, and the register drives the port's valid and payload until
the pipe takes them. Within one warp, instructions leave the collectors in
program order, so an instruction leaves only when no older instruction of its
warp is still in a collector. A younger writer therefore reaches its pipe only
after every older reader has its operands, which covers write-after-read, and
each warp's loads and stores reach the LSU in program order. In variant B the
shared SFU and LSU dispatch registers take the oldest complete collector.

ALU dispatch needs a credit, which is a free entry in that port's 8-entry ALU
result buffer, because the ALU result has no ready. An SFU request holds one of
four SFU result entries. A load reserves one of 32 load tags at issue, and the
tag table keeps its warp, destination, lane mask and PC until the response.

9. Result Buffers and Writeback
===============================

Each pipe has an unordered result buffer: 8 entries per ALU port, 4 for the
SFU and 4 for the LSU. The write arbiter of each bank grants one entry per
cycle among those offered to it, oldest arrival first, and writes it with its
lane mask. The SFU and LSU buffers offer only their oldest entry, so an ALU
result can pass an SFU or LSU result that waits behind another bank's write. The ALU is never stalled and no result is dropped. Compare results
bypass the banks and merge into the predicate file under their guard mask.

Results of one register meet only in an accumulate chain, because every other
write-after-write is caught at issue. Write order between entries of different
registers is therefore free. A write releases its pending bit, and a
long-latency write also raises the wake event of its warp. A load error
response writes nothing, releases the destination, frees the tag and halts the
warp.

10. Predication and Control
===========================

The predication unit holds each warp's launch mask and its eight 16-bit
predicates. At issue it forms the guard mask from the guard predicate, the
negate bit and the launch mask. An instruction with a zero guard mask is
elided. It uses the issue slot and nothing else. Branch, exit and barrier act
when their guard mask equals the launch mask and fault as divergent when it is
neither that nor zero. They are resolved in the issue stage, and the warp
cannot issue again until the outcome is applied.

11. Warp Lifecycle and Faults
=============================

Each slot has a lifecycle state (free, live, leaving, holding a record) with
its own arrived and finished bits. The barrier table has one entry per
workgroup with expected, arrived and finished counts. An arrival, and the
finish of an exiting or faulting warp, is registered only once the warp has
nothing left in a collector or dispatch register, so its older stores have
reached the LSU before another warp can pass the barrier. A warp that faults
after its arrival was registered moves from arrived to finished in one update.

In variant B a launch goes to the half with fewer occupied slots, counting
draining warps and warps that hold a record, so a launch accepted by
``launch_ready`` always finds a slot.

A warp makes one fault record per launch. The record stays with the warp while
it drains, so a load error that returns after exit or after a precise fault
only sets its ``more`` flag. The record is pushed into the 8-entry queue once
no collector or dispatch register holds an instruction of the warp, its
scoreboard is clear and no fetch of it is outstanding, and only then is the
slot freed. A full queue therefore holds back the slot, never the record.
Among ready records, the first slot above the one pushed last goes first, so
a stream of new records cannot hold back an older one.

12. Control and Status
======================

The APB4 slave has no wait states. It holds the identification, configuration,
control and status registers, the warp state bitmaps, the head of the fault
queue and the counters. The address is decoded in the setup phase and the
result is registered for the access phase, which still completes in its first
cycle. Each scheduler has eleven 48-bit counters. The events of a cycle are
registered and added in the next cycle, so no carry chain follows the select
loop. The event register is cleared by a counter clear and holds no event while
the counters are frozen, which keeps the counts exact. A priority encoder picks the
single stall cause of a cycle in which the scheduler selects nothing, in the
order bank conflict, collector, short dependency, long dependency, barrier,
empty buffer and no warp. Each collector keeps a bit recording that one of its
reads was denied by a conflict during its current occupancy, which the
bank-conflict cause needs.

13. Register File
=================

Each bank is a 1R1W RAM of 512-bit rows with a per-lane write mask, behind the
RAM wrapper. Reads are synchronous with one cycle of latency. The wrapper
tiles each bank from ASAP7 ``fakeregfile_128x64`` macros, which are 128 rows
by 64 bits with one read port, one write port and a bit mask. A 64-bit macro
column holds two lanes, and the lane mask drives its bit mask. The following
table gives the tiling.

=========  ===========  ===========  ===========  ================  ==============
Variant    Bank rows    Macro rows   Macro cols   Macros per bank   Total macros
=========  ===========  ===========  ===========  ================  ==============
A          512          4            8            32                128
B          256          2            8            16                128
=========  ===========  ===========  ===========  ================  ==============

The bank registers its write port, so the macros are written one cycle after
the request. Each macro has its own copy of the two lane bits of the write
mask, which keeps every mask net within one macro (32 pins), and the copies
are kept apart in synthesis. The scoreboard releases a register only in its
write cycle, so the earliest dependent read reaches the macro two cycles
after the request and finds the new data. An assertion checks that no read
meets the row written in the previous cycle. The project writes its own
simulation model of the macro, which returns the old data if a read and a
write ever meet on one row. Other large arrays
(instruction buffers, scoreboard, collectors, result buffers and the tag table)
are coded as registers per entry, because the synthesis flow refuses inferred
memories over 4,096 bits.

14. Performance Rules
=====================

The following rules set the block's throughput. They follow from the pipeline
above and are what the performance tests will measure against the targets of
the Malvasia-WS requirements.

* A collector turns around in 3 cycles, so four collectors offer 1.33 issues
  per cycle and a one-cycle bank conflict costs no issue slot.
* Dependent ALU instructions reach the ALU 5 cycles apart through forwarding,
  against 9 cycles through the register file. An accumulate chain keeps the
  5-cycle distance.
* With 8 warps on a chained convolution, 5-cycle chains allow up to 8/5
  instructions per cycle from dependencies alone, so the collectors, banks and
  the single ALU port of variant A set the limit.
* A follower lets one warp per scheduler select past its own load, store or
  SFU instruction while that instruction is still in a collector, which would
  otherwise cost the warp 3 cycles. It matters most with 4 warps per scheduler.
  The follower takes a quota place of the pipe it waits behind, so a stalled
  SFU or LSU never ties up more than two collectors of a scheduler.
* SFU and LSU work holds at most three collectors of a scheduler in any
  cycle, whether or not the pipes take their requests.
* In variant B a warp that loses the fetch port in the cycle of its issue is
  asked for in the next cycle when it is left with one plain entry and a park
  slot is free, so a meeting of the two schedulers costs the loser one cycle.
* A woken warp is selectable within 4 cycles of its write when a slot is free.
* The aged candidate that has waited longest takes the first free slot of
  its scheduler in every cycle, so aged candidates are promoted in the order
  they aged.
* A ready active warp waits at most 16 cycles unless its pipe or the
  collectors of its scheduler are saturated.

15. Timing
==========

The reference flow targets 333 MHz (3.0 ns) in ASAP7, where a 32-bit add stage
takes about 1.1 ns at the slow corner. The following loops are expected to be
the hardest:

* The select and issue loop, including the forwarding and chain checks.
* Bank arbitration into the macro address pins.
* The 512-bit crossbar fan-out to 12 collector slots in variant A and 24 in
  variant B, each of which also takes its ALU's result.
* The write data multiplexer from the result buffers into each bank.

A path that misses is pipelined in the RTL without changing the cycle-level
rules of the specification, unless the rule itself is revised. Above 40,000
cells, layout runs at reduced sizes or unit by unit from one configuration and
one SDC.

Synthesis at the slow corner (``make synth``) found three such paths, which
were changed as follows:

* The 48-bit counters added their increment behind the stall classification
  of the select loop. Each counter now adds a registered event in the next
  cycle (section 12), and the specification states the lag.
* The fetch request outputs were reached from the buffer heads through the
  select loop. They now come from registers, with a lookahead and a park for
  early responses (section 4).
* One lane bit of the register file write mask drove the mask pins of a whole
  macro column. The bank now registers its write port, with a mask copy per
  macro (section 13).

Two input paths were shortened as well. Each warp increments its own PC when
a response is written, so the response warp no longer selects an adder input,
and the fetch pointer moves one cycle after an early grant. Synthesized for
speed, both variants then meet the clock with no failing end before
buffering. Synthesized at the balanced goal, which gives spare time back for
area, the report before buffering still fails on the loads of the select
loop's outcome in the selection cycle: the scoreboard, the lifecycle fault
records, the instruction buffer shift, the load tag table and the fetch
unit's buffer-empty copy. The Malvasia-WS Synthesis and Layout Report,
section 2.5, gives the figures.
