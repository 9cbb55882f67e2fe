=====================================
Malvasia-WS Interface Specification
=====================================

1. Overview
===========

Malvasia-WS is the warp scheduler and operand-collection engine of one 16-lane
shader core. It holds 32 resident warps of 16 threads, fetches their 64-bit
instructions from an instruction cache, tracks register hazards, selects
instructions, reads their operands from a banked vector register file and sends
them to three external pipes (ALU, SFU and LSU). Results are written back
through per-bank write arbitration. Divergence is handled by predication alone,
so control instructions must be uniform across the lanes of a warp.

The instruction cache, the ALU, the SFU, the LSU and the workgroup dispatcher
are outside the block. The block does no arithmetic of its own. The ALU, SFU
and LSU compute what section 4 defines, and the block carries operands,
results, masks and tags between them and the register file.

Two variants are built from one source tree. The following table gives the
sizes in which they differ. Everything else in this specification applies to
both.

================================  ===================  ============================
Parameter                         Variant A            Variant B
================================  ===================  ============================
Top module                        ``mws_top_a``        ``mws_top_b``
Schedulers                        1                    2 (even warps, odd warps)
Instructions selected per cycle   1                    2
Warps per scheduler               32                   16
Active pool slots per scheduler   8                    8
Operand collectors                4                    8 (0 to 3 scheduler 0,
                                                       4 to 7 scheduler 1)
Register file banks               4 of 512 rows        8 of 256 rows
ALU ports (``NUM_ALU``)           1                    2 (port *s* serves
                                                       scheduler *s*)
SFU and LSU ports                 1 each               1 each, shared
Load tags                         32                   32, shared
================================  ===================  ============================

Each warp has 64 vector registers (``r0`` to ``r63``) of 16 lanes by 32 bits
and 8 predicate registers (``p0`` to ``p7``) of 16 bits. Lane *i* of a vector
occupies bits [32i+31:32i], and bit *i* of a predicate or mask belongs to lane
*i*. Workgroups are numbered 0 to 7 and warp slots 0 to 31. In variant B
scheduler *s* owns the warps whose slot index has bit 0 equal to *s*.

A program counter (PC) is a 24-bit instruction word address, where one word is
64 bits. PC arithmetic wraps modulo 2\ :sup:`24`.

2. Clock and Reset
==================

The block has one clock, ``clk``, and all ports are synchronous to its rising
edge. The reference flow runs it at 333 MHz. There is one reset, ``rst_n``,
which is synchronous and active low.

A cycle in which ``rst_n`` is low is a reset cycle. During reset all valid and
ready outputs of the block are low, so no port transfers anything, and the
block ignores ``ic_rsp_valid`` and ``alu_rsp_valid``. ``apb_pready``,
``apb_pslverr`` and ``apb_prdata`` are low as well. ``irq`` is a register and
keeps its old value through the first reset cycle. It is cleared at the clock
edge that ends that cycle. One reset cycle is enough. At the clock edge that
ends it the block clears all control state: warp slots, pools, instruction
buffers, scoreboard, collectors, dispatch registers, result buffers, load tags,
barrier table, held fault records, the fault queue, counters and the APB
registers, which take the reset values of section 11. Register file contents
are not cleared. Predicate registers are cleared at each launch instead
(section 7.1), and a program must not read a vector register it has not
written.

A reset in the middle of traffic discards everything in flight. No completion
is reported for workgroups that were running, and faults not yet popped are
lost. The environment (dispatcher, instruction cache and pipes) must be reset
together with the block, and no response to a request made before the reset
may arrive after it.

The first cycle after reset is the first cycle with ``rst_n`` high. In that
cycle all ports can transfer: ``launch_ready``, ``sfu_rsp_ready`` and
``lsu_rsp_ready`` are high, and an APB access completes. The block has no
request to make yet, so its request valids and ``done_valid`` are low.

3. Ports
========

3.1 Handshake Rules
-------------------

The launch, completion, instruction cache request, pipe request, SFU result
and LSU result ports are valid/ready pairs. The following rules apply to all
of them.

* A transfer takes place in a cycle in which valid and ready are both high.
* Once the sender raises valid, it holds valid and every payload bit stable
  until the transfer, don't-care bits included.
* A ready output of the block does not depend combinationally on a valid input
  of the same cycle.
* A valid output of the block and its payload do not depend combinationally on
  the ready input of the same cycle, so the environment may compute its ready
  from the block's valid.
* The environment may raise and lower its own ready in any cycle.

The instruction cache response and the ALU result have no ready. The block
takes them in the cycle they are valid. The APB4 port follows its own
protocol (section 3.9), and ``irq`` is a level (section 3.10).

In the port tables, *W* is the width in bits and *Dir* is seen from the block.
Ports of the ALU are packed arrays indexed by port number
(``[NUM_ALU-1:0]``), and the width given is that of one port.

3.2 Clock and Reset Ports
-------------------------

The following table lists the clock and reset ports.

==========  ===  ===  ===================================================
Port        Dir  W    Description
==========  ===  ===  ===================================================
``clk``     in   1    Clock. All ports are sampled at its rising edge.
``rst_n``   in   1    Synchronous reset, active low (section 2).
==========  ===  ===  ===================================================

3.3 Launch
----------

The workgroup dispatcher starts one warp per transfer on the launch port. The
following table lists its signals.

===================  ===  ===  ===============================================
Port                 Dir  W    Description
===================  ===  ===  ===============================================
``launch_valid``     in   1    Launch request.
``launch_ready``     out  1    A warp slot is free (section 7.1).
``launch_wg``        in   3    Workgroup index, 0 to 7.
``launch_wg_size``   in   6    Warps in the workgroup, 1 to 32.
``launch_pc``        in   24   Start PC.
``launch_mask``      in   16   Launch mask (lanes that run).
===================  ===  ===  ===============================================

``launch_ready`` is high in a cycle when a warp slot is free at the start of
that cycle. A slot freed during the cycle counts from the next cycle. At most
one warp is launched per cycle. The warp that takes slot *w* in cycle *t*
exists from cycle *t* + 1. The dispatcher must follow these rules, which are
checked by assertions, and the behaviour is undefined when it does not:

* ``launch_wg_size`` is between 1 and 32 on the launch that opens a
  workgroup.
* Exactly ``launch_wg_size`` warps are launched for each workgroup, with the
  value given by the first launch. Later launches to the same open workgroup
  carry any value, which is ignored.
* A workgroup index is not reused until its completion has been transferred
  (section 3.4). It may be reused from the cycle after that transfer.

Barriers add a rule that no assertion checks. A barrier releases only after
every warp of its workgroup has launched (section 7.2), and warps waiting at a
barrier keep their slots. While its programs use barriers, the dispatcher must
therefore either complete the launches of each workgroup before it opens the
next, or keep the warps of all open workgroups within the 32 slots together.
Otherwise a barrier can wait forever for warps that find no free slot.

3.4 Completion
--------------

The block reports each finished workgroup on the completion port. The
following table lists its signals.

===============  ===  ===  ==================================================
Port             Dir  W    Description
===============  ===  ===  ==================================================
``done_valid``   out  1    A workgroup has completed.
``done_ready``   in   1    The dispatcher takes the report.
``done_wg``      out  3    Workgroup index.
``done_fault``   out  1    At least one warp of the workgroup made a fault
                           record, of any code.
===============  ===  ===  ==================================================

A workgroup completes when all its warps have been launched, have finished
(by exit or fault) and have freed their slots (section 7.4). When several
workgroups are complete, the lowest index is offered first. An offer is held
until it is taken, so a lower index completing later waits for the next offer.
Each workgroup is reported exactly once.

3.5 Instruction Cache
---------------------

The block fetches 128-bit pairs of instruction words from the instruction cache
port. The following table lists its signals.

==================  ===  ===  ===================================================
Port                Dir  W    Description
==================  ===  ===  ===================================================
``ic_req_valid``    out  1    Fetch request.
``ic_req_ready``    in   1    The cache takes the request.
``ic_req_addr``     out  24   Word address of the pair. Bit 0 is always 0.
``ic_req_warp``     out  5    Requesting warp.
``ic_rsp_valid``    in   1    Response, taken in the cycle it is valid.
``ic_rsp_warp``     in   5    Warp of the response.
``ic_rsp_data``     in   128  Word ``ic_req_addr`` in [63:0], word
                              ``ic_req_addr + 1`` in [127:64].
``ic_rsp_error``    in   1    Neither word of the pair is usable.
==================  ===  ===  ===================================================

Each warp has at most one request outstanding, so ``ic_rsp_warp`` identifies
the request. The cache must return exactly one response for each request
transfer, and never a response for a warp without an outstanding request. The
response must arrive at least one cycle after the transfer of its request,
and responses of different warps may arrive in any order. At most one
response arrives per cycle. The response has no ready.

The block requests the pair that contains the warp's PC. When the PC is odd,
only the upper word is used. A warp never takes a branch while its request is
outstanding, because it is chosen only with an empty buffer or with one entry
without control effect left behind, and a branch that takes effect is not
followed by a choice (see below). An assertion checks this, so no response is
discarded for a redirect. An error response causes no fault by itself. The
warp faults (``FAULT_FETCH``) only when it reaches the first word it needed
from that pair, as section 8 describes.

The request outputs are driven from registers. ``ic_req_valid`` and
``ic_req_warp`` come straight from flip-flops (``ic_req_valid`` also goes low
in reset), and ``ic_req_addr`` is the PC register of the requesting warp, read
through a select on ``ic_req_warp``. A warp is chosen for the port in one
cycle and requested in the next. It can be chosen when it is live, has no
request outstanding and either its instruction buffer is empty or it issues
in the current cycle. A warp that issues can be chosen when the issue empties
its buffer, or when the entry left behind is an instruction without control
effect (``CTRL_NOP``) and without a fetch fault, which the warp is expected to
issue next. A branch or exit that takes effect is not followed by a choice.
In variant B an active-pool warp can also be chosen when its buffer holds
exactly one entry at the start of the cycle, that entry is an instruction
without control effect and without a fetch fault, and at least one park slot
is free at the start of the cycle. One warp is chosen per cycle and only while
the port is free or transfers in that cycle. Active-pool warps, and pending
warps without a head that are fetched with them (section 9.1), are served
before other pending ones. A rotating pointer orders the waiting warps within
each group, those with an empty buffer and, in variant B, the active ones with
one such entry alike. It starts at slot 0 after reset and moves past each warp
that it chooses. A warp that issues in the current cycle alternates with the
waiting active warps: in every cycle in which both are present and a warp is
chosen, the turn passes to the other group, and the warps that issue go first
at the first such meeting after reset. In variant B a warp that issues its single entry
held at the start of the cycle is also a waiting active warp in that cycle,
so it can meet itself, and the pointer can choose it. In variant B, when both
schedulers issue a warp that can be chosen and the alternation gives the
choice to the warps that issue, a bit decides which. It starts with scheduler
0 after reset and changes each time it decides, so the two schedulers win
these choices in turn. When the pointer chooses, the bit keeps its value. The
other warp can be chosen in a later cycle.

A response whose warp holds an entry at the start of the cycle waits in one of
two park slots. A parked response can be written into the buffer in a cycle in
which its warp is live and the buffer of that warp is empty at the start of
the cycle, and it is then written unless the other parked response goes first.
Only one response is written per cycle. A parked response goes ahead of a
response arriving in the same cycle, which then waits in a park slot itself.
When both parked responses can be written, the one parked earlier is written
first, so a parked response is written in the first or the second cycle in
which it can be written, unless its warp stops being live first and the
response is discarded. A response is discarded when its warp is no longer
live, or when it has to wait and both park slots stay taken. The PC then
stays, so the same pair is requested again later. A warp's request remains
outstanding, and the warp is not requested again, until its response is
written or discarded.

3.6 ALU
-------

Each ALU port takes one instruction of its scheduler per cycle and returns its
result exactly 4 cycles later. The following table lists the signals of one
port. Variant B has two ports, and port *s* carries only instructions of
scheduler *s*.

===================  ===  ===  =================================================
Port                 Dir  W    Description
===================  ===  ===  =================================================
``alu_req_valid``    out  1    Request.
``alu_req_ready``    in   1    The ALU takes the request.
``alu_req_tag``      out  3    Result tag, 0 to 7.
``alu_req_op``       out  8    Opcode (section 4.3).
``alu_req_warp``     out  5    Warp slot (used by ``S2R``).
``alu_req_wg``       out  3    Workgroup (used by ``S2R``).
``alu_req_rank``     out  5    Rank in the workgroup (used by ``S2R``).
``alu_req_pc``       out  24   PC of the instruction.
``alu_req_mask``     out  16   Guard mask. Only these lanes are written.
``alu_req_imm``      out  27   Immediate field, unextended.
``alu_req_a``        out  512  Value of ``src0``.
``alu_req_b``        out  512  Value of ``src1``.
``alu_req_c``        out  512  Value of ``src2``.
``alu_rsp_valid``    in   1    Result, exactly 4 cycles after the request
                               transfer.
``alu_rsp_tag``      in   3    Tag of the request.
``alu_rsp_data``     in   512  Result. For compares bit *i* is the condition
                               of lane *i* and bits [511:16] are zero.
===================  ===  ===  =================================================

On the ALU, SFU and LSU ports, operands an opcode does not read, operand lanes
outside the mask and result lanes outside the mask are don't care. Outside the
mask a forwarded operand (section 10.2) carries the lanes of an ALU result, not
those of the register. A request transferred in cycle *t* must return its
result in cycle *t* + 4 with the same tag. The ALU result has no ready and
cannot be refused. Each request holds one of the 8 result-buffer entries of its
port from dispatch, and the tag names that entry. An ALU instruction moves into
the dispatch register only while an entry of its port is free. The ALU model
holds ``alu_req_ready`` high in normal runs. The block tolerates it low and
then waits, and the 4-cycle result rule still applies to the transfer cycle.

3.7 SFU
-------

The SFU port is shared by both schedulers in variant B. The following table
lists its signals.

===================  ===  ===  ================================================
Port                 Dir  W    Description
===================  ===  ===  ================================================
``sfu_req_valid``    out  1    Request.
``sfu_req_ready``    in   1    The SFU takes the request.
``sfu_req_tag``      out  2    Result tag, 0 to 3.
``sfu_req_op``       out  8    Opcode (section 4.7).
``sfu_req_warp``     out  5    Warp slot.
``sfu_req_pc``       out  24   PC of the instruction.
``sfu_req_mask``     out  16   Guard mask.
``sfu_req_a``        out  512  Value of ``src0``.
``sfu_rsp_valid``    in   1    Result.
``sfu_rsp_ready``    out  1    The block takes the result.
``sfu_rsp_tag``      in   2    Tag of the request.
``sfu_rsp_data``     in   512  Result.
===================  ===  ===  ================================================

The SFU model takes one request every 4 cycles. Its ``sfu_req_ready`` is low
for the 3 cycles after each transfer. It offers each result 12 cycles after
the request transfer and returns results in the order it took the requests.
The block relies on none of these figures. It requires only that the SFU
returns exactly one result for each request transfer, with the tag of that
request, and never a tag without an outstanding request. A request holds one
of the four SFU result entries from dispatch, and an SFU instruction moves
into the dispatch register only while one is free. ``sfu_rsp_ready`` is
therefore high whenever the block is out of reset.

3.8 LSU
-------

The LSU port carries loads and stores and is shared by both schedulers in
variant B. The following table lists its signals.

===================  ===  ===  ================================================
Port                 Dir  W    Description
===================  ===  ===  ================================================
``lsu_req_valid``    out  1    Request.
``lsu_req_ready``    in   1    The LSU takes the request.
``lsu_req_store``    out  1    1 for a store, 0 for a load.
``lsu_req_tag``      out  5    Load tag, 0 to 31. Don't care for stores.
``lsu_req_warp``     out  5    Warp slot.
``lsu_req_pc``       out  24   PC of the instruction.
``lsu_req_mask``     out  16   Guard mask. Only these lanes are accessed.
``lsu_req_imm``      out  27   Immediate field, unextended.
``lsu_req_addr``     out  512  Value of ``src0`` (addresses).
``lsu_req_data``     out  512  Value of ``src1`` for stores. Don't care for
                               loads.
``lsu_rsp_valid``    in   1    Load result.
``lsu_rsp_ready``    out  1    The block takes the result.
``lsu_rsp_tag``      in   5    Load tag of the request.
``lsu_rsp_data``     in   512  Load data.
``lsu_rsp_error``    in   1    The load failed (section 8.4). Data is ignored.
===================  ===  ===  ================================================

The LSU performs accesses in the order it takes them and may return load
results in any order. Up to 32 loads are outstanding, one per tag. A tag is
reserved when the load is selected and is free again in the cycle after its
response transfer. Stores get no response, and the block sees no store error.
``lsu_rsp_ready`` is low in reset and while the four LSU result entries are
all occupied. An error response takes no entry but waits for the same ready,
so ready does not depend on the payload. The LSU must respond exactly once to
each load it took, and never with a tag that has no outstanding load.

3.9 APB4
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

An access completes in its first access phase, with no wait states. The address
is decoded in the setup phase, so every access phase must follow a setup phase
with the same address, as APB4 requires. An assertion checks it. A setup phase
in the last reset cycle is decoded, so its access can complete in the first
cycle after reset. A read returns the register state at the start of the access
cycle. A write takes effect at the end of the access cycle, so it is visible
from the next cycle. ``apb_pslverr`` is raised in the access phase, and the
access changes nothing and reads as zero, in these cases:

* The address is not mapped (section 11.2).
* A write goes to a read-only register.
* A write has ``apb_pstrb`` other than ``4'hF``.

A read of the write-only register returns zero without error. Reads ignore
``apb_pstrb``.

3.10 Interrupt
--------------

The following table lists the interrupt output.

=========  ===  ===  ===========================================================
Port       Dir  W    Description
=========  ===  ===  ===========================================================
``irq``    out  1    Fault queue not empty and ``CTRL.IRQ_EN`` set. Level,
                     driven from a register.
=========  ===  ===  ===========================================================

``irq`` in cycle *t* + 1 equals ``CTRL.IRQ_EN`` and ``STATUS.NOT_EMPTY`` as
they read in cycle *t*. A record pushed into an empty queue at the end of
cycle *t* therefore shows in ``STATUS`` in cycle *t* + 1 and on ``irq`` in
cycle *t* + 2.

4. Instruction Set
==================

4.1 Format
----------

An instruction is one 64-bit word. The following table gives its fields.

=========  ==============  ======================================================
Bits       Field           Use
=========  ==============  ======================================================
[63:56]    ``opcode``      Operation (section 4.3).
[55]       ``guard_en``    1 to guard the instruction with a predicate.
[54]       ``guard_neg``   1 to use the inverted predicate.
[53:51]    ``guard_pred``  Guard predicate, ``p0`` to ``p7``.
[50:45]    ``dst``         Destination vector register. Compares use
                           ``dst[2:0]`` as the predicate register and ignore
                           ``dst[5:3]``.
[44:39]    ``src0``        First source register.
[38:33]    ``src1``        Second source register.
[32:27]    ``src2``        Third source register.
[26:0]     ``imm``         Signed immediate. Where it is used as a value it is
                           sign-extended to 32 bits, written ``sext(imm)``.
=========  ==============  ======================================================

Fields an opcode does not use may hold any value. The word at PC is bits
[63:0] of the pair when PC is even and bits [127:64] when PC is odd.

4.2 Execution Model
-------------------

Each lane computes independently, with operands *a*, *b* and *c* taken from
``src0``, ``src1`` and ``src2`` of that lane. Integer arithmetic is modulo
2\ :sup:`32`. An instruction writes only the lanes of its guard mask (section
5). After each instruction other than a taken branch the PC advances by one.

4.3 Opcodes
-----------

The following table lists the opcodes. The *Reads* column gives the source
registers read from the register file. An opcode not in the table is illegal
and raises ``FAULT_ILLEGAL`` (section 8).

=========  ====  =======  ==========  =============================================
Mnemonic   Hex   Class    Reads       Result per lane
=========  ====  =======  ==========  =============================================
NOP        00    control  none        None.
EXIT       01    control  none        The warp exits.
BAR        02    control  none        The warp waits at its workgroup barrier.
BRA        03    control  none        PC becomes PC + ``sext(imm)``.
IADD       10    ALU      a, b        a + b
ISUB       11    ALU      a, b        a - b
IMUL       12    ALU      a, b        Low 32 bits of a × b
IMAD       13    ALU      a, b, c     Low 32 bits of a × b + c
AND        14    ALU      a, b        a AND b
OR         15    ALU      a, b        a OR b
XOR        16    ALU      a, b        a XOR b
SHL        17    ALU      a, b        a shifted left by b[4:0]
SHR        18    ALU      a, b        a shifted right logically by b[4:0]
SRA        19    ALU      a, b        a shifted right arithmetically by b[4:0]
IMIN       1A    ALU      a, b        Signed minimum
IMAX       1B    ALU      a, b        Signed maximum
MOV        1C    ALU      a           a
MOVI       1D    ALU      none        ``sext(imm)``
IADDI      1E    ALU      a           a + ``sext(imm)``
FADD       20    ALU      a, b        a + b
FSUB       21    ALU      a, b        a - b
FMUL       22    ALU      a, b        a × b
FFMA       23    ALU      a, b, c     a × b + c, fused, one rounding
FMIN       24    ALU      a, b        Minimum (section 4.4)
FMAX       25    ALU      a, b        Maximum (section 4.4)
I2F        26    ALU      a           Signed integer a to binary32
F2I        27    ALU      a           Binary32 a to signed integer (section 4.4)
S2R        28    ALU      none        Special register ``imm[1:0]`` (section 4.6)
ISETP      30    compare  a, b        Integer condition ``imm[2:0]`` into
                                      predicate ``dst[2:0]``
FSETP      31    compare  a, b        Float condition ``imm[2:0]`` into predicate
                                      ``dst[2:0]``
RCP        40    SFU      a           1 / a
RSQ        41    SFU      a           1 / sqrt(a)
SIN        42    SFU      a           sin(a), a in radians
COS        43    SFU      a           cos(a), a in radians
EX2        44    SFU      a           2 to the power a
LG2        45    SFU      a           Base-2 logarithm of a
LD         50    load     a           Word at address a + ``sext(imm)``
ST         51    store    a, b        b stored at address a + ``sext(imm)``
=========  ====  =======  ==========  =============================================

ALU and compare instructions are short-latency producers. SFU and load
instructions are long-latency producers. Stores and control instructions
write no register.

4.4 Floating Point
------------------

FADD to I2F operate on IEEE 754 binary32 values. The following rules apply.

* Rounding is to nearest, ties to even. FFMA rounds once.
* Subnormal inputs and results are kept. Nothing is flushed to zero.
* A NaN result of FADD, FSUB, FMUL, FFMA, FMIN or FMAX is returned as
  ``0x7FC00000``. Signalling and quiet NaN inputs are treated alike.
* FMIN and FMAX return the other operand when exactly one operand is a NaN,
  and ``0x7FC00000`` when both are. They order -0 below +0, so FMIN of the two
  zeros is -0 and FMAX is +0.
* F2I rounds toward zero and saturates. Values at or above 2\ :sup:`31`
  (including +infinity) give ``0x7FFFFFFF``, values below -2\ :sup:`31`
  (including -infinity) give ``0x80000000``, and a NaN gives 0.
* No exception flags are kept.

4.5 Compares
------------

ISETP and FSETP evaluate the condition selected by ``imm[2:0]`` in each lane
and merge it into predicate ``dst[2:0]`` under the guard mask (section 5.3).
The following table gives the conditions. ISETP compares signed integers
except for codes 6 and 7. FSETP conditions 0 to 5 are ordered, so a NaN
operand makes them false, except NE, which is then true. As usual, -0 equals
+0.

====  =====================  ============================
Code  ISETP                  FSETP
====  =====================  ============================
0     a = b                  a = b
1     a ≠ b                  a ≠ b, or unordered
2     a < b                  a < b
3     a ≤ b                  a ≤ b
4     a > b                  a > b
5     a ≥ b                  a ≥ b
6     a < b, unsigned        a < b, or unordered
7     a ≥ b, unsigned        a ≥ b, or unordered
====  =====================  ============================

4.6 Special Registers
---------------------

S2R writes the special register selected by ``imm[1:0]`` to each lane of the
guard mask. The following table gives the selection. The ALU takes the warp
slot, workgroup and rank from the request and knows the lane index itself.

=============  ===========  =====================================================
``imm[1:0]``   Name         Value
=============  ===========  =====================================================
0              lane index   *i* in lane *i*, 0 to 15
1              warp slot    Slot index of the warp, 0 to 31
2              workgroup    Workgroup index, 0 to 7
3              rank         Launch order of the warp within its workgroup, 0 to
                            31
=============  ===========  =====================================================

The first warp launched to a workgroup index after the index was opened has
rank 0, the next rank 1, and so on. A warp launched with a zero mask takes a
rank too.

4.7 SFU Functions
-----------------

RCP, RSQ, SIN, COS, EX2 and LG2 take and return binary32 values. Their
accuracy is that of the SFU, and the block carries the results unchanged. The
SFU model and the reference model must use the same functions of the C
library (``1.0f / x``, ``1.0f / sqrtf(x)``, ``sinf``, ``cosf``, ``exp2f`` and
``log2f``).

4.8 Load and Store
------------------

Memory is an array of 32-bit words with word addresses. The address of lane
*i* is lane *i* of ``src0`` plus ``sext(imm)``, modulo 2\ :sup:`32`. Only the
lanes of the guard mask are accessed. LD writes the loaded word into lane *i*
of ``dst``. ST writes lane *i* of ``src1`` to memory. When two lanes of one
store name the same address, the higher lane's value is stored. The LSU
performs requests in the order it takes them, so a load sees all stores taken
before it. A load that fails returns an error (section 8.4).

4.9 Control
-----------

NOP, EXIT, BAR and BRA are resolved by the block when they are selected, and
no pipe is involved. BRA redirects the warp to PC + ``sext(imm)``. Section 5.4
decides whether a control instruction takes effect, is elided or faults. An
elided BRA is a branch not taken, and the warp continues at PC + 1. EXIT and
BAR are described in section 7. A warp issues nothing after a control
instruction until its outcome has been applied.

5. Predication
==============

5.1 Guard Mask
--------------

The guard mask of an instruction is computed when it is selected, from the
predicate register as it stands after all older writes of the warp.

``guard_mask = (guard_en ? (guard_neg ? ~p[guard_pred] : p[guard_pred]) : 16'hFFFF) & launch_mask``

5.2 Elision
-----------

A non-control instruction with a zero guard mask is elided. It takes the issue
slot, waits only for its guard predicate to have no pending write, reads no
operand, reserves nothing, marks no register pending and goes to no pipe. It
counts in ``ELIDED`` and not in ``ISSUED``. Its source and destination
registers may still be pending when it is elided.

An illegal opcode, or a word of a failed fetch, faults whatever its guard
(section 8), so it is never elided.

5.3 Write Masks
---------------

An instruction that is not elided runs with its guard mask as lane mask. It
writes only those lanes of its vector destination, and the other lanes keep
their values. A compare merges its result into the predicate register, so that
for each lane *i* in the guard mask ``p[dst][i]`` takes the condition and the
other bits are unchanged. Loads and stores access only the lanes of the guard
mask. Each pipe request carries the guard mask.

5.4 Uniform Control
-------------------

BRA, EXIT and BAR must be uniform across the launched lanes of the warp. Each
waits only for its guard predicate and then acts on its guard mask as follows:

* Equal to the launch mask: the instruction takes effect and counts in
  ``ISSUED``.
* Zero: the instruction is elided, counts in ``ELIDED`` and the warp continues
  at PC + 1.
* Any other value: a precise ``FAULT_DIVERGENT`` with the guard mask in the
  record.

An unguarded control instruction always takes effect. A warp launched with a
partial mask is therefore uniform whenever its launched lanes agree. NOP never
faults. It is elided when its guard mask is zero and otherwise counts in
``ISSUED``.

6. Register File Mapping
========================

The vector register file has ``NUM_BANKS`` banks (4 in variant A, 8 in
variant B) of 512-bit rows, each with one read and one write port. Register
*r* of warp *w* is placed in bank ``(r + w) mod NUM_BANKS`` at row
``{w, r[5:log2(NUM_BANKS)]}``. The following table gives the row width and an
example.

=========  =========  ==========  =================================
Variant    Banks      Row bits    ``r13`` of warp 6
=========  =========  ==========  =================================
A          4          9           bank 3, row ``{6, 3}`` = 99
B          8          8           bank 3, row ``{6, 1}`` = 49
=========  =========  ==========  =================================

Each bank grants one read and performs one write per cycle. Predicate
registers are held in flops, not in the banks.

7. Warp Lifecycle
=================

7.1 Launch
----------

In variant A a launch takes the lowest free slot. In variant B the slots form
an even half (0, 2, ..., 30) and an odd half (1, 3, ..., 31). A launch takes
the lowest free slot of the half with fewer occupied slots, and the even half
on a tie. A slot is occupied while it holds a warp that is live, draining or
holding a fault record. This choice always finds a free slot when
``launch_ready`` is high.

At launch the warp gets its start PC and launch mask, predicates ``p0`` to
``p7`` are cleared to zero, its scoreboard is clear and its instruction buffer
empty. It gets the next rank of its workgroup and becomes the youngest warp in
age order, where age is launch order. The first launch to an idle workgroup
index opens it with ``launch_wg_size`` as its expected warp count.

The warp enters a free active slot of its scheduler directly when one is free
and no promotion candidate of that scheduler is waiting. Otherwise it enters
the pending pool as a launch candidate (section 9.1).

A launch with a zero mask is a launch fault. The warp takes a slot and a rank
but enters neither pool and never fetches or runs. It makes a
``FAULT_LAUNCH`` record with the launch PC and a zero mask, counts as finished
at once, and frees its slot when the record has been queued.

7.2 Barriers
------------

Each workgroup has a barrier with an expected count (the workgroup size), an
arrived count and a finished count. Each warp has its own arrived and finished
bits, so it is counted at most once in each.

When BAR takes effect in cycle *t*, the warp waits at the barrier from cycle
*t* + 1. It is not ready and is demoted in cycle *t* + 1. Its arrival is
counted in the first cycle from *t* + 1 on in which no collector or dispatch
register holds an instruction of it. Its stores selected before the BAR have
then been taken by the LSU.

The barrier releases in a cycle in which the arrived count is non-zero and
equals the expected count minus the finished count. Both counts are taken as
they stand at the start of the cycle, so the release follows the arrival or
finish that completes them by one cycle. Warps not yet launched are part of the
expected count, so a barrier cannot release before all warps of the workgroup
have launched or finished. On release all waiting warps of the workgroup leave
the barrier together at the end of the release cycle, the arrived count returns
to zero, and the released warps can become promotion candidates from the next
cycle (section 9.1). A warp whose BAR was elided does not arrive.

7.3 Exit, Halt and Drain
------------------------

A warp leaves when EXIT takes effect or when it takes a fault. It selects
nothing after the exit or faulting instruction (for a load error, nothing after
the response cycle). When it holds an active slot, it is demoted in the cycle
after the exit, the fault or the load error response, so its bit in
``WARP_ACTIVE`` clears one cycle later. It is never promoted again. Older
instructions already selected complete and write.

A leaving warp is counted as finished in the first cycle after the exit, the
fault or the load error response in which no collector or dispatch register
holds an instruction of it. Only the first of its exit and faults counts. If
its arrival at a barrier had been counted, the same update moves it from
arrived to finished.

A leaving warp drains. It has drained in the first cycle in which all of these
hold:

* No collector or dispatch register holds an instruction of it.
* Its scoreboard is clear, so all outstanding loads have returned and all
  results have been written.
* No fetch of it is outstanding.

A drained warp without a fault record frees its slot in that cycle. A drained
warp with a record frees its slot in the cycle in which the record enters the
fault queue (section 8.5), which can be later. A slot freed in cycle *t* can
take a launch from cycle *t* + 1.

7.4 Completion
--------------

A workgroup completes when its expected number of warps have all launched,
finished and freed their slots. It is then offered on the completion port
(section 3.4) with ``done_fault`` set if any of its warps made a fault record.
The offer is registered, so when the last slot of the workgroup is freed in
cycle *t*, ``done_valid`` rises in cycle *t* + 2 at the earliest, and later
when another offer is still waiting. Because a slot is freed only after its
record has been queued, all records of the workgroup are in the fault queue, or
already popped, when the completion is offered. The workgroup index becomes
idle when the completion transfers.

8. Faults
=========

8.1 Fault Codes
---------------

The following table lists the fault codes.

====  ======================  =========  ================================================
Code  Name                    Kind       Cause
====  ======================  =========  ================================================
1     ``FAULT_DIVERGENT``     precise    Control instruction whose guard mask is neither
                                         zero nor the launch mask.
2     ``FAULT_ILLEGAL``       precise    Opcode not in section 4.3.
3     ``FAULT_FETCH``         precise    Instruction word from an error response of the
                                         instruction cache.
4     ``FAULT_LOAD``          imprecise  Load response with ``lsu_rsp_error`` set.
5     ``FAULT_LAUNCH``        launch     Launch with a zero mask.
====  ======================  =========  ================================================

8.2 Fault Record
----------------

The following table gives the contents of a record.

==========  =====  ==============================================================
Field       Bits   Value
==========  =====  ==============================================================
warp        5      Warp slot.
wg          3      Workgroup.
code        3      Fault code.
more        1      A later error of the same warp occurred (section 8.5).
pc          24     PC of the faulting instruction, the failed load or the launch.
mask        16     Guard mask for ``FAULT_DIVERGENT``, lane mask of the load for
                   ``FAULT_LOAD``, launch mask for ``FAULT_ILLEGAL`` and
                   ``FAULT_FETCH``, zero for ``FAULT_LAUNCH``.
==========  =====  ==============================================================

8.3 Precise Faults
------------------

A precise fault is taken when the faulting instruction reaches the head of the
warp's buffer and would be selected. The warp halts at that instruction. The
faulting instruction and everything younger are never selected, write nothing
and go to no pipe. Older instructions in collectors and pipes complete and
write. An illegal or fetch-error head needs no operand or guard and faults as
soon as the warp is active and not blocked. A fetch error is reported at the PC
of the first word the warp needed from the failed pair. A response that is
discarded (section 3.5) causes no fault, and its pair is fetched again while
the warp is live. A fault cycle counts in no counter other than ``CYCLES`` and
``ALU_BUSY`` (section 12.2) and does not show as an issue on the trace
interface.

8.4 Load Errors
---------------

A load error is imprecise. The failed load writes nothing, so its destination
keeps its old value in every lane. Its pending bit is released and its tag is
freed. The warp halts in the response cycle and selects nothing from the next
cycle on. Instructions younger than the load that were selected before the
halt are not undone. They complete and write like any other, and the record
names the load, not the last instruction that ran. Because no instruction that
reads the load's destination can be selected before the release, none of them
runs with the stale value.

To follow a load error, the testbench takes the set of instructions the warp
ran after the load from the issue events of the trace interface (section 14),
not from the program.

A load error also makes a record when the warp has already exited. It sets
``more`` in the record the warp already holds when it has one.

8.5 Record and Queue Rules
--------------------------

Each warp makes at most one record per launch, at its first fault or load
error. Every later error of that warp, whether a load error after a fault,
after exit or after another load error, sets ``more`` and changes nothing else
in the record.

The record stays with its warp so that a late load error still finds it. A
record is ready to be pushed in every cycle in which no collector or dispatch
register holds an instruction of its warp, the warp's scoreboard is clear and
no fetch of the warp is outstanding. The push frees the slot in the same cycle
(section 7.3).

The fault queue holds 8 records. Records enter it one per cycle, and a push
needs the queue not full at the start of the cycle. When several records are
ready, the first ready slot above the slot pushed last is taken, wrapping from
slot 31 to slot 0. After reset the search starts at slot 0. A ready record
therefore waits behind at most 31 others, however many new records become
ready. While the queue is full, the warp keeps its record and its slot, so no
record is lost. Other warps keep running throughout.

Software reads the head record through ``FAULT_INFO``, ``FAULT_PC`` and
``FAULT_MASK`` and removes it by writing ``FAULT_POP`` (section 11).

9. Scheduling
=============

9.1 Pools
---------

Each scheduler has an active pool of 8 slots. The pending pool of a scheduler
is every other live warp it owns. Only active warps are selected.

An active warp is demoted, leaving its slot in the next cycle, when its head
waits on a long-latency producer (a source or destination it uses is pending
with a load or SFU result) or when it waits at a barrier. An exited or halted
warp leaves its slot in the next cycle and goes to neither pool.

A pending warp becomes a promotion candidate when its head no longer waits on
a long-latency producer and it is not at a barrier. It is a wake candidate
when, in the cycle before its first cycle as a candidate, its head waited on a
long-latency producer and it did not wait at a barrier, which means that a
load or SFU result made it a candidate. Every other candidate is a
barrier-release or launch candidate. A warp released from a barrier is
therefore a barrier-release candidate even when its head waited on a load
during the barrier wait, and also when its release and the write of that load
fall in the same cycle. A candidate keeps its class until it is promoted,
apart from the restart of a candidate without a head described below.

A pending warp can be without a head to judge, when its instruction buffer has
been empty since it waited at a barrier, or since it was demoted in the cycle
in which its head was selected (an elided head whose registers wait on a
load, since a control instruction reads and writes no register). Outside a barrier such a warp counts as waiting on a long-latency
producer while a load or SFU result of it is outstanding and none has been
written since it lost its head or since the release. While it waits at the
barrier or after it, or after such a demotion, with such a result outstanding,
it is fetched in the group of the active warps (section 3.5). When a result is
written before its head arrives, the warp becomes a wake candidate as above,
even when other results are still outstanding. Each further load or SFU
result of the warp written before its head arrives starts it again as a wake
candidate: in the next cycle it is in its first cycle as a candidate, so it
ranks as a wake candidate in its first 4 cycles, behind those of that class
that have waited longer. The warp gives up the place that an earlier write
gave it, so it can rank behind a wake candidate that entered between the two
writes, also when its head reads the earlier result. A warp restarts at most
as often as it has results outstanding, because it issues nothing while
pending. When its head arrives first, while a result is
still outstanding, and waits on none of them, the warp
becomes a barrier-release candidate in that cycle. From then on its head is
judged as for any other warp.

Each scheduler promotes up to two candidates per cycle into free active slots,
in this order:

1. The overdue candidate, which is the longest-waiting aged candidate of the
   scheduler. A scheduler has at most one overdue candidate in a cycle.
2. Wake candidates in their first 4 cycles as candidates, longest-waiting
   first.
3. Other aged candidates, longest-waiting first.
4. Other wake candidates, oldest first.
5. Barrier-release and launch candidates, oldest first.

An aged candidate has been a candidate for 64 cycles or more, which means that
it is a candidate in the current cycle and was one in each of the 64 cycles
before it. Longest-waiting means the most consecutive cycles as a candidate,
and the oldest on a tie. Oldest means earliest launched. A launched warp skips
the pending pool only when a slot is free and no candidate is waiting (section
7.1).

A slot is free for promotion in cycle *t* when fewer than 8 warps of the
scheduler hold an active slot in cycle *t* (``warp_active``, section 14). A
slot left in cycle *t* counts as free from cycle *t* + 1. A candidate promoted
in cycle *t* holds its active slot from cycle *t* + 1. When exactly one slot is
free, only the first candidate in the order above is promoted.

9.2 Readiness
-------------

An active warp is dependency-ready when its head entry is valid, it is not
blocked (at a barrier, exited, halted or waiting for a control outcome), it
does not wait behind an older SFU or LSU instruction (see below) and the
registers its head uses have no pending write that stops it. For an
instruction that is not elided or control this means that each source read is
not pending or is forwardable, the vector destination is not pending (or is an
accumulate chain, section 10.2), and the predicate destination and guard
predicate are not pending. An elided or control instruction only needs its
guard predicate not pending. An illegal or fetch-error head is
dependency-ready as soon as it is valid and the warp is not blocked.

A collector takes an SFU place while it holds an SFU instruction or a held
follower of one, and an LSU place while it holds a load or store or a held
follower of one. A follower is an instruction selected while an older SFU or
LSU instruction of its warp is still in a collector. It is held from the next
cycle until its collector is free again, and a scheduler holds at most one
follower at a time. A follower that is itself an SFU or LSU instruction also
takes a place of its own pipe, so one collector can take both places.

An instruction needs an SFU place when it is an SFU instruction or a follower
of one, and an LSU place when it is a load or store or a follower of one. A
place of a pipe is available to it when both of these hold:

* Fewer than 2 collectors of the scheduler take a place of that pipe.
* Fewer than 3 collectors of the scheduler take a place of the SFU or of the
  LSU. A collector that takes both places counts once.

Both conditions hold in every cycle, whatever the state of the pipes. No more
than 3 collectors of a scheduler therefore hold SFU or LSU instructions, or
held followers of them, in any cycle, and a collector of the scheduler is
always left for other instructions. Each pipe holds at most 2 collectors per
scheduler.

A warp whose head is bound for a collector and that still has an older SFU or
LSU instruction in a collector waits behind it, and is not dependency-ready,
while the scheduler holds a follower or while no place of that older
instruction's pipe is available. An elided or control head does not wait behind
it.

A dependency-ready warp is ready in every respect when, for an instruction
bound for a collector, all of these also hold:

* A collector of its scheduler is free.
* Each place the instruction needs is available.
* For a load, a load tag is offered to its scheduler. The tag is reserved at
  selection.
* None of these resources is reserved for another warp (section 9.3).

Otherwise the warp lacks each resource that is missing or reserved for
another warp. No warp is ready in every respect while ``CTRL.ISSUE_EN`` is 0.

In variant A the lowest free load tag is offered to the scheduler whenever one
is free. In variant B the load tags are shared. In each cycle the favoured
scheduler is offered the lowest free tag when one is free, and the other
scheduler the highest free tag only when two or more are free, so the two never
take the same tag. Scheduler 1 is favoured in a cycle in which one of its warps
holds the load tag reservation (section 9.3), and scheduler 0 otherwise.

9.3 Selection
-------------

Each scheduler selects at most one ready warp per cycle, greedy-then-oldest.
The warp selected last keeps priority while it stays ready, and otherwise the
oldest ready warp is selected. Selection stops while ``CTRL.ISSUE_EN`` is 0.

Each active warp has a wait count. It runs in every cycle in which the warp is
dependency-ready and not selected, also when the warp lacks a collector, a
place or a load tag and also while ``CTRL.ISSUE_EN`` is 0. It keeps its value
in other cycles. It stops at 31, and it returns to zero when the warp is
selected or leaves the active pool. A warp with a wait count of 8 or more is
starving.

Starving warps take precedence over the greedy and oldest rules. When any
starving warp is ready, the ready starving warp with the largest wait count is
selected. The top warp of a scheduler in a cycle is the starving
dependency-ready warp with the largest wait count, whether it is ready or not.
In both choices, when two warps are at 31, the one that reached 31 first ranks
first, and any other tie goes to the older warp. A warp at 31 therefore ranks
behind at most 7 warps of its scheduler, those that reached 31 before it, and
each of them leaves 31 when it is selected. This also holds while all load tags
are in use.

When the top warp is not ready, the resources it lacks are reserved for it
from the next cycle, as follows:

* A place of a pipe that it lacks is reserved, and no other warp of the
  scheduler may take a place of that pipe.
* A collector is reserved only when it is the one thing the warp lacks, and no
  other warp of the scheduler may then take a collector.
* A load tag that it lacks is claimed through the load tag reservation below.

Collector and place reservations are decided again in every cycle, so each
lasts only while its warp is the top warp and still lacks the resource.

One load tag reservation serves the whole block, and it holds tags only while
they are exhausted for its warp. While it holds, no other warp of its
scheduler may take a tag. The other scheduler is offered a tag only when two
or more are free, and never the one offered to the holder (section 9.2), so it
keeps taking tags beside the holder. A top warp claims it in a cycle in which
its head is a load that is not elided and no load tag is offered to its
scheduler. A free tag that the reservation holds for another warp does not
make a claim. The reservation holds from the cycle after the claim and is kept
in every cycle in which no tag is offered to its warp, whatever else that warp
lacks. It ends after the first cycle in which its warp is selected, is offered
a tag and not selected, leaves the active pool or stops being the top warp of
its scheduler. Its warp is offered a tag whenever one is free, because its
scheduler is favoured, so the reservation keeps a free tag from the other
warps of its scheduler in at most one cycle. When the reservation ends or is
free, the next claimant takes it, and when both schedulers claim in one cycle
the favoured scheduler's warp takes it.

9.4 Bounds
----------

A pipe is saturated in a cycle when its request port shows valid high and
ready low. For a load, the LSU also counts as saturated in a cycle in which no
load tag is offered to the warp's scheduler (section 9.2). This is the case
when all 32 tags are in use, and in variant B also when exactly one is free
and the other scheduler is favoured. For an instruction bound for a collector,
the collectors count as saturated in a cycle in which no collector of the
warp's scheduler is free, or every free one is reserved for another warp
(section 9.3). A collector turns around in 3 cycles at best and bank reads
serialize, so collectors that hold instructions waiting on their banks or
their pipes cannot serve 8 warps within the bound. For an instruction that
needs an SFU or LSU place, its pipe also counts as saturated in a cycle in
which no place of that pipe is available to the scheduler because of the
limits of section 9.2, which means that 2 collectors of the scheduler take a
place of that pipe or 3 take a place of the SFU or of the LSU. In this rule
the pipe of a follower is the pipe of each place it needs, and an instruction
that needs places of both pipes counts as saturated when either of them is at
its limit. A port that refuses counts only for the pipe of the instruction
itself. A collector keeps its place until its instruction moves into the
dispatch register, at best one turnaround, and longer while that register is
taken or no result entry of the pipe is free. The 2 places of a pipe, or the
single place that the cap leaves, therefore cannot serve 8 warps within the
bound. A free place reserved for another warp (section 9.3), and a free tag
that the load tag reservation holds for another warp, do not count as
saturation.

The result entries of a pipe are not counted on their own. An SFU instruction
waits in its collector for a free SFU result entry and keeps its place
meanwhile, and an ALU instruction waits in its collector for a free ALU result
entry, so both show as missing places or collectors. A load or store needs no
result entry. While the LSU result entries are full, load responses wait and
their tags stay in use, which shows as no tag offered.

The following bounds hold and are checked by assertions:

* An active warp that is ready in every respect in cycle *t* is selected no
  later than cycle *t* + 16.
* An active warp that is dependency-ready in every cycle from *t* on is
  selected no later than cycle *t* + 16.
* An active warp that is dependency-ready in every cycle from *t* on is
  selected no later than in the 16th cycle from *t* in which it is ready in
  every respect. This bound has no exemption. It follows from section 9.3,
  because at most 8 of those cycles pass before the warp starves, and after
  that it loses at most one to each of the 7 other active warps of its
  scheduler.
* When a load or SFU result written in cycle *t* ends the long-latency wait
  (section 9.1) of a pending warp that does not wait at a barrier, that warp
  becomes a wake candidate in cycle *t* + 1 and is in the active pool
  and can be selected in cycle *t* + 4 at the latest when an active slot of
  its scheduler is free for it. A slot is free for it when, in one of the
  cycles *t* + 1 to *t* + 3, the free slots of the scheduler outnumber the
  candidates ranked ahead of it and at most one candidate ranks ahead. In
  those cycles only the overdue candidate, wake candidates that became
  candidates up to 3 cycles earlier, and older wake candidates that became
  candidates in the same cycle, rank ahead of it (section 9.1). For a warp
  without a head, the bound runs from the last load or SFU write of the warp
  before its head arrives, whichever result its head reads, because each such
  write restarts it (section 9.1).
* In every cycle in which a slot of a scheduler is free for promotion and the
  scheduler has an aged candidate, its overdue candidate is promoted in that
  cycle and holds an active slot from the next cycle (section 9.1).

Aged candidates are therefore promoted in the order in which they aged, at
least one in each cycle in which a slot of their scheduler is free. A
candidate that has aged, and stays a candidate without a restart (section
9.1), is promoted no later than in the (*n* + 1)-th cycle with a free slot of
its scheduler, counted from the cycle in which it aged. Here *n* is the number
of aged candidates ranked ahead of it in that cycle, which aged before it or
in the same cycle and are older. It is smaller than the number of pending
warps of the scheduler.

The first two bounds hold when ``CTRL.ISSUE_EN`` stays 1 and neither the pipe
of the head instruction nor, for an instruction bound for a collector, the
collectors are saturated in any cycle of the window. A warp is also
exempt while it waits behind an older SFU or LSU instruction (section 9.2),
and the window starts again when that wait ends. The wait count does not run
during such a wait, which outlasts a few cycles only while an older SFU or LSU
instruction of the warp is held in its collector by a saturated pipe.

10. Hazards and Ordering
========================

10.1 Scoreboard
---------------

Each warp has a pending bit for each of its 64 vector and 8 predicate
registers. The destination's bit is set when the instruction is selected and
is visible from the next cycle. It is released in the cycle the register or
predicate is written, and a later reader is selected no earlier than the next
cycle. Each pending vector register also records whether its producer is a
long-latency one (SFU or load). Elided instructions set no pending bit.

10.2 Forwarding and the Accumulate Chain
----------------------------------------

A vector source is forwardable when its producer is an ALU instruction (not a
compare) of the same scheduler that holds an ALU result tag, whose result has
not arrived and does not arrive in the current cycle, that has not been
superseded, and whose lane mask equals the warp's launch mask. The consumer's
collector slot then captures the result from the ALU result port by tag
instead of reading the bank. A producer with a partial mask is not
forwardable, because the lanes it does not write must come from the bank.
Forwarding does not cross schedulers.

An ALU instruction may be selected while its own vector destination is
pending, provided that the destination is also one of its sources, that
source is forwardable with the producer as the only pending writer, and the
warp has no chain open. The accumulating form ``r1 = a * b + r1`` is the
common case. Selection then marks the producer superseded and opens the
warp's chain on that register. When the producer's result is written, the
chain closes and the pending bit stays set, owned by the younger instruction,
whose write releases it. Both writes go to the same bank in arrival order, so
they happen in program order.

With forwarding, dependent ALU instructions reach the ALU 5 cycles apart
without stalls, against 9 cycles through the register file.

10.3 Ordering
-------------

The following ordering rules hold within one warp. Across warps any order is
allowed, except as barriers impose.

* Writes to one vector or predicate register happen in program order.
* An operand always holds the value of the youngest older write of its warp
  to that register.
* Instructions leave the collectors for the dispatch registers in program
  order. A younger writer therefore reaches its pipe only after all older
  readers have their operands, which covers write-after-read.
* Loads and stores reach the LSU in program order.
* Stores selected before a BAR or EXIT have been taken by the LSU before the
  warp's arrival or finish is counted. A load of another warp selected after
  the barrier releases therefore sees them.

11. Register Map
================

11.1 Access Rules
-----------------

All registers are 32 bits wide at byte addresses aligned to 4. Reserved bits
read as zero and ignore writes. Access types are RO (read only), RW (read and
write) and WO (write only, reads as zero). Section 3.9 gives the error
responses.

11.2 Map
--------

The following table lists the registers. In variant A the counter block of
scheduler 1 is not mapped. Addresses not listed are unmapped.

===============  ===================  ======  ====================================
Address          Name                 Access  Content
===============  ===================  ======  ====================================
0x000            ``ID``               RO      Block identification
0x004            ``CONFIG``           RO      Variant sizes
0x008            ``CTRL``             RW      Issue, interrupt and counter control
0x00C            ``STATUS``           RO      Busy and fault queue state
0x010            ``WARP_OCCUPIED``    RO      Occupied slots
0x014            ``WARP_ACTIVE``      RO      Active pool members
0x018            ``WARP_BARRIER``     RO      Warps at a barrier
0x01C            ``WARP_HALTED``      RO      Warps draining
0x020            ``FAULT_INFO``       RO      Head record
0x024            ``FAULT_PC``         RO      Head record PC
0x028            ``FAULT_MASK``       RO      Head record mask
0x02C            ``FAULT_POP``        WO      Pop the head record
0x100 to 0x157   ``CNT0_*``           RO      Counters of scheduler 0
0x180 to 0x1D7   ``CNT1_*``           RO      Counters of scheduler 1 (variant B)
===============  ===================  ======  ====================================

11.3 ID (0x000)
---------------

The following table gives the fields of ``ID``.

=======  ========  ======  ============  ======================================
Bits     Field     Access  Reset         Description
=======  ========  ======  ============  ======================================
[31:0]   ``ID``    RO      0x4D575301    ASCII ``MWS`` and version 1.
=======  ========  ======  ============  ======================================

11.4 CONFIG (0x004)
-------------------

The following table gives the fields of ``CONFIG``. The value is 0x00420441 in
variant A and 0x00420882 in variant B.

=========  ===============  ======  =============  ===================================
Bits       Field            Access  Reset (A, B)   Description
=========  ===============  ======  =============  ===================================
[1:0]      ``SCHEDULERS``   RO      1, 2           Schedulers.
[7:4]      ``BANKS``        RO      4, 8           Register file banks.
[11:8]     ``COLLECTORS``   RO      4, 8           Operand collectors.
[17:12]    ``WARPS``        RO      32, 32         Warp slots.
[22:18]    ``LANES``        RO      16, 16         Lanes per warp.
=========  ===============  ======  =============  ===================================

11.5 CTRL (0x008)
-----------------

The following table gives the fields of ``CTRL``.

=======  ===============  ======  =====  ============================================
Bits     Field            Access  Reset  Description
=======  ===============  ======  =====  ============================================
[0]      ``ISSUE_EN``     RW      1      0 stops selection. Instructions already
                                         selected complete, and launches, fetches
                                         and fault pushes go on.
[1]      ``IRQ_EN``       RW      0      Enables ``irq``.
[2]      ``CNT_FREEZE``   RW      0      1 stops all counters (section 12.1).
[3]      ``CNT_CLEAR``    WO      0      Writing 1 clears all counters (section
                                         12.1). The bit is not stored.
=======  ===============  ======  =====  ============================================

A write takes effect from the next cycle. ``CNT_CLEAR`` acts only in the cycle
of the write and always reads as 0. The hardware changes no bit of ``CTRL``.

11.6 STATUS (0x00C)
-------------------

The following table gives the fields of ``STATUS``.

=======  ===============  ======  =====  ============================================
Bits     Field            Access  Reset  Description
=======  ===============  ======  =====  ============================================
[0]      ``BUSY``         RO      0      At least one slot is occupied.
[1]      ``NOT_EMPTY``    RO      0      The fault queue holds a record.
[2]      ``FULL``         RO      0      The fault queue holds 8 records.
[7:4]    ``COUNT``        RO      0      Records in the fault queue, 0 to 8.
=======  ===============  ======  =====  ============================================

11.7 WARP_OCCUPIED (0x010)
--------------------------

The following table gives the fields of ``WARP_OCCUPIED``.

=======  ===============  ======  =====  ============================================
Bits     Field            Access  Reset  Description
=======  ===============  ======  =====  ============================================
[31:0]   ``OCCUPIED``     RO      0      Bit *w* set while slot *w* holds a warp
                                         that is live, draining or holding a
                                         record.
=======  ===============  ======  =====  ============================================

11.8 WARP_ACTIVE (0x014)
------------------------

The following table gives the fields of ``WARP_ACTIVE``.

=======  ===============  ======  =====  ============================================
Bits     Field            Access  Reset  Description
=======  ===============  ======  =====  ============================================
[31:0]   ``ACTIVE``       RO      0      Bit *w* set while warp *w* holds an active
                                         pool slot.
=======  ===============  ======  =====  ============================================

11.9 WARP_BARRIER (0x018)
-------------------------

The following table gives the fields of ``WARP_BARRIER``.

=======  ===============  ======  =====  ============================================
Bits     Field            Access  Reset  Description
=======  ===============  ======  =====  ============================================
[31:0]   ``BARRIER``      RO      0      Bit *w* set from the cycle after warp *w*'s
                                         BAR takes effect until its release.
=======  ===============  ======  =====  ============================================

11.10 WARP_HALTED (0x01C)
-------------------------

The following table gives the fields of ``WARP_HALTED``.

=======  ===============  ======  =====  ============================================
Bits     Field            Access  Reset  Description
=======  ===============  ======  =====  ============================================
[31:0]   ``HALTED``       RO      0      Bit *w* set while warp *w* has exited or
                                         halted and has not freed its slot.
=======  ===============  ======  =====  ============================================

11.11 FAULT_INFO (0x020)
------------------------

The following table gives the fields of ``FAULT_INFO``. The register reads as
zero when the queue is empty.

=========  ===========  ======  =====  ============================================
Bits       Field        Access  Reset  Description
=========  ===========  ======  =====  ============================================
[31]       ``VALID``    RO      0      The queue holds a record.
[30]       ``MORE``     RO      0      A later error of the same warp occurred.
[26:24]    ``CODE``     RO      0      Fault code (section 8.1).
[18:16]    ``WG``       RO      0      Workgroup.
[12:8]     ``WARP``     RO      0      Warp slot.
=========  ===========  ======  =====  ============================================

11.12 FAULT_PC (0x024)
----------------------

The following table gives the fields of ``FAULT_PC``. The register reads as
zero when the queue is empty.

=======  ===========  ======  =====  ============================================
Bits     Field        Access  Reset  Description
=======  ===========  ======  =====  ============================================
[23:0]   ``PC``       RO      0      PC of the head record.
=======  ===========  ======  =====  ============================================

11.13 FAULT_MASK (0x028)
------------------------

The following table gives the fields of ``FAULT_MASK``. The register reads as
zero when the queue is empty.

=======  ===========  ======  =====  ============================================
Bits     Field        Access  Reset  Description
=======  ===========  ======  =====  ============================================
[15:0]   ``MASK``     RO      0      Mask of the head record.
=======  ===========  ======  =====  ============================================

11.14 FAULT_POP (0x02C)
-----------------------

The following table gives the fields of ``FAULT_POP``.

=======  ===========  ======  =====  ============================================
Bits     Field        Access  Reset  Description
=======  ===========  ======  =====  ============================================
[31:0]   ``POP``      WO      0      Any write removes the head record. A write
                                     to an empty queue has no effect.
=======  ===========  ======  =====  ============================================

11.15 Counters (0x100 and 0x180)
--------------------------------

Counter *k* of scheduler *s* is read as two words at
``0x100 + s * 0x80 + k * 8`` (``LO``) and 4 bytes above it (``HI``). Section
12 lists the counters and their indices. The following table gives the fields
of the two words.

==========  ============  ======  =====  ===========================================
Word, bits  Field         Access  Reset  Description
==========  ============  ======  =====  ===========================================
LO [31:0]   ``COUNT_LO``  RO      0      Bits [31:0] of the counter. The read also
                                         copies bits [47:32] into the hold
                                         register of this counter.
HI [15:0]   ``COUNT_HI``  RO      0      The hold register of this counter, bits
                                         [47:32] as they were at its last ``LO``
                                         read.
==========  ============  ======  =====  ===========================================

Software reads ``LO`` then ``HI`` of one counter to get a consistent 48-bit
value. Each counter has its own hold register, so reads of other counters in
between do no harm. Hold registers are cleared by reset only. A read returns
the events up to and including the cycle before its setup phase (section
12.1).

12. Counters
============

12.1 Counter List
-----------------

Each scheduler has the counters below. They are 48 bits wide, wrap, and count
only while ``CTRL.CNT_FREEZE`` is 0. The event of a cycle counts when
``CNT_FREEZE`` is 0 in that cycle, and it is added to the counter in the
following cycle. A read in the access phase of cycle *t* therefore sees the
events up to cycle *t* - 2. A clear written in cycle *t* sets the counters to 0
at the end of that cycle and drops the events of cycles *t* - 1 and *t*, so the
counters count the events of cycle *t* + 1 on. The counts are exact, and only
their visibility lags by one cycle. The following table gives their indices and
definitions.

=====  ======================  ================================================
Index  Name                    Counts
=====  ======================  ================================================
0      ``CYCLES``              Cycles.
1      ``ISSUED``              Instructions selected that were neither elided
                               nor faulting, including NOP and control
                               instructions that take effect.
2      ``ELIDED``              Elided instructions.
3      ``ALU_BUSY``            Cycles with a transfer on the scheduler's ALU
                               port.
4      ``STALL_NO_WARP``       Stall cycles, cause "no warp" (section 12.2).
5      ``STALL_EMPTY``         Stall cycles, cause "empty".
6      ``STALL_SHORT``         Stall cycles, cause "short dependency".
7      ``STALL_LONG``          Stall cycles, cause "long dependency".
8      ``STALL_BARRIER``       Stall cycles, cause "barrier".
9      ``STALL_COLLECTOR``     Stall cycles, cause "collector".
10     ``STALL_BANK``          Stall cycles, cause "bank conflict".
=====  ======================  ================================================

12.2 Stall Causes
-----------------

A stall cycle of a scheduler is a cycle in which it selects nothing and takes
no fault. In each stall cycle exactly one stall counter counts, the first of
the following that applies. When ``CTRL.ISSUE_EN`` is 0, ``STALL_NO_WARP``
counts whatever else applies.

============================  ====================================================
Counter                       Condition
============================  ====================================================
``STALL_BANK``                Some active warp is dependency-ready and bound for
                              a collector, no collector of this scheduler is
                              free, and each place and load tag that the warp
                              needs is available (a reservation for another
                              warp is not considered here). Some collector of
                              this scheduler that is occupied now must also
                              have had a read request denied during its current
                              occupancy because another collector was granted
                              the bank.
``STALL_COLLECTOR``           Some active warp is dependency-ready but lacks a
                              collector, an SFU or LSU quota place or a load
                              tag, or finds one reserved for another warp.
``STALL_SHORT``               Some active warp with a valid head waits on a
                              pending ALU or compare result and on no pending
                              load or SFU result, or waits behind an older SFU
                              or LSU instruction of its own (section 9.2).
``STALL_LONG``                Some active warp waits on a pending load or SFU
                              result, or a warp leaves the active pool in this
                              cycle because of one.
``STALL_BARRIER``             Some live warp of the scheduler waits at a barrier.
``STALL_EMPTY``               Some active warp has an empty instruction buffer or
                              waits for a control outcome.
``STALL_NO_WARP``             None of the above, including the case of no active
                              warp.
============================  ====================================================

A cycle with a fault at selection counts in no counter except ``CYCLES`` and
``ALU_BUSY``. Apart from such cycles, ``CYCLES`` equals ``ISSUED`` plus
``ELIDED`` plus the seven stall counters.

13. Collisions
==============

The following table gives the outcome wherever two events meet on one address,
register or resource in the same cycle. Where the order of two events is free,
the table says so, and a testbench must accept either order.

==========================================  ==========================================
Meeting                                     Outcome
==========================================  ==========================================
Register read and a hardware update of any  The read returns the state at the start of
status or fault register                    the cycle.
``CTRL`` write and a selection, a counted   The cycle of the write runs under the old
event or ``irq`` of the same cycle          value, and the new value applies from the
                                            next cycle. A freeze written in cycle *t*
                                            still counts the events of cycle *t*.
``CTRL`` write with ``CNT_CLEAR`` set and   The counters clear at the end of the write
a later read of ``CTRL``                    cycle. The bit is not stored, so every
                                            read of ``CTRL`` returns 0 in bit 3.
``CNT_CLEAR`` and a counter increment       Clear wins. The counter reads 0 in the
                                            next cycle, and the events of the write
                                            cycle and the cycle before it are not
                                            counted (section 12.1).
``CNT_CLEAR`` and ``CNT_FREEZE`` written    Counters are cleared and then held.
together
``CNT_CLEAR`` and a hold register           Hold registers keep their value. A ``HI``
                                            read after the clear and before the next
                                            ``LO`` read of that counter returns the
                                            bits held before the clear.
APB write to a counter and its increment    The write is refused with ``apb_pslverr``
                                            and the counter counts as usual.
Counter ``LO`` read and an increment        The read and the hold register take the
                                            value at the start of the cycle, which
                                            holds the events up to two cycles before.
Fault push and ``FAULT_POP`` write          The pop removes the head as it stood at
                                            the start of the cycle. The push happens
                                            only if the queue was not full at the
                                            start of the cycle, so a pop never makes
                                            room for a push in the same cycle. A pop
                                            of an empty queue has no effect, and a
                                            record pushed in that cycle stays.
Several warps ready to push a record        One record enters per cycle, the first
                                            ready slot above the slot pushed last
                                            (section 8.5).
Push into an empty queue and ``IRQ_EN``     ``irq`` rises two cycles after the push
set                                         cycle.
``FAULT_POP`` of the last record and        ``irq`` falls two cycles after the pop
``IRQ_EN`` set                              cycle.
Launch and the drain of the same slot, or   A slot freed in cycle *t* is free from
the push of its record                      cycle *t* + 1, so the launch in cycle *t*
                                            takes another slot or waits.
Two launches in consecutive cycles          Each takes the slot given by section 7.1
                                            with the occupancy left by the one before,
                                            and ranks follow launch order.
Launch and the completion of the same       Not allowed. The index may be reused from
workgroup index                             the cycle after the completion transfer.
Launch, arrival, finish and freed slots of  All are counted in the same update of the
one workgroup in one cycle                  workgroup's counts, including the finish
                                            of a launch with a zero mask.
Several workgroups complete                 Lowest index offered first, one per
                                            transfer. An offer stays until taken, so a
                                            lower index that completes while another
                                            is offered waits.
Completion transfer and the completion of   The next offer is chosen in the transfer
another workgroup                           cycle among the workgroups then complete,
                                            other than the one transferred, and shows
                                            from the next cycle.
Arrival of one warp and finish of another   Both count in the same update, and the
                                            barrier releases in the next cycle if the
                                            condition then holds.
Barrier release and a load error of a       That warp halts and is not released. It
waiting warp                                counts as finished when it has left the
                                            collectors (section 7.3). The other warps
                                            are released. A precise fault cannot meet
                                            a release, because a warp at a barrier
                                            selects nothing.
Load error and exit of the same warp        The exit counts as finish, and the error
                                            still makes a record.
Load error of a warp that holds a record    ``more`` is set, nothing else changes.
Load error and a selection of the same      The instruction selected in the response
warp                                        cycle runs and writes. The warp selects
                                            nothing from the next cycle.
Load error and a precise fault of the same  The fault is taken in that cycle and makes
warp                                        the record, and the error sets ``more``.
Load result and the exit of its warp        The result is written as usual. The warp
                                            drains after the write (section 7.3).
Taken branch and an outstanding fetch       Does not happen. A warp with a request
                                            outstanding takes no branch (section 3.5),
                                            and an assertion checks it.
Both schedulers issue a warp that fetch     When one of them is chosen, a bit that
can choose, in one cycle (variant B)        starts with scheduler 0 after reset and
                                            changes at each such choice decides which
                                            (section 3.5).
Fetch response and the issue that empties   The buffer counts as occupied in that
its warp's buffer                           cycle, so the response waits in a park
                                            slot and can be written from the next
                                            cycle.
Parked response and a new response in one   The parked response is written first and
cycle                                       the new one takes a park slot (section
                                            3.5).
Two parked responses that can both be       The one parked earlier is written, and the
written                                     other is written in the next cycle, or
                                            discarded there when its warp is no
                                            longer live (section 3.5).
Fetch response and a load error of its      The warp is still live in the response
warp                                        cycle, so the response is written or
                                            parked. It is never issued, and a parked
                                            response is discarded in the next cycle.
                                            An exit or a precise fault cannot meet an
                                            outstanding fetch, because the buffer then
                                            holds no control or faulting entry
                                            (section 3.5).
Two wakes in one cycle                      Both can be promoted in that cycle.
Wake, barrier-release and launch            Promoted in the order of section 9.1.
candidates for one free slot
Demotion and promotion in one cycle         An active slot left in cycle *t* is
                                            counted free from cycle *t* + 1, so the
                                            promotion in cycle *t* uses another free
                                            slot or waits.
Launch and a waiting candidate of the same  The launched warp enters the pending pool,
scheduler                                   also when an active slot is free (section
                                            7.1).
Selection and demotion of the same warp in  Happens for an elided head whose
one cycle                                   registers wait on a load or SFU result.
                                            The instruction is selected, and the warp
                                            leaves the active pool at the end of the
                                            cycle (section 9.1).
Selections of both schedulers in one cycle  Both proceed. They use different warps,
(variant B)                                 collectors and ALU ports, and different
                                            load tags (section 9.2).
Write of a register or predicate and the    The pending bit is released in the write
selection of a reader                       cycle, and the reader can be selected from
                                            the next cycle (section 10.1). An ALU
                                            result that arrives in the cycle of the
                                            selection is not forwarded (section 10.2).
Selection of a writer and the write of the  Only in an accumulate chain (section
same register                               10.2). The producer's result has not
                                            arrived when the chain opens, so its write
                                            cannot fall in that cycle.
Two results for one register                Only in an accumulate chain. The older
                                            arrives first and is written first.
Predicate merges of both ALU ports in one   Both merge. They belong to different
cycle (variant B)                           warps, because each warp has one
                                            scheduler.
Several collector reads on one bank         One read per bank per cycle, granted to
                                            the oldest collector with a slot waiting
                                            on that bank. Slots of one collector that
                                            name the same register share one read, and
                                            a collector can read several banks in one
                                            cycle.
Write-back and four collector reads on one  The write uses the write port and is not
bank                                        delayed. Reads are granted one per cycle,
                                            oldest collector first.
Bank read and write on one row              Does not happen, because a reader waits
                                            for the pending bit. An assertion checks
                                            it, also for a read in the cycle after the
                                            write, and the RAM model returns the old
                                            data in both cases.
Two collectors allocated in one cycle       The scheduler favoured by a bit that
(variant B)                                 alternates every cycle is older. Scheduler
                                            0 is favoured in the first cycle after
                                            reset.
Dispatch of a collector and an allocation   A collector taken by dispatch in cycle *t*
                                            is free from cycle *t* + 1.
Several complete collectors for one pipe    The oldest moves into the dispatch
                                            register first. A collector waits while an
                                            older collector holds an instruction of
                                            its warp, so each warp leaves in program
                                            order (section 10.3).
Both schedulers offer to the SFU or LSU     The oldest complete collector moves into
(variant B)                                 the shared dispatch register first.
Request transfer and the next instruction   The dispatch register is loaded again in
for the same pipe                           the transfer cycle, so requests can
                                            transfer in consecutive cycles.
Bank write of a result and dispatch to the  An ALU or SFU entry freed by a bank write
same result buffer                          in cycle *t* can be taken from cycle
                                            *t* + 1. A compare entry is freed in the
                                            cycle its result arrives and can be taken
                                            from the next cycle.
Two or more results for one bank            One write per bank per cycle, oldest
                                            arrival first among the results offered.
                                            Results that arrive in one cycle are
                                            ordered ALU port 0, ALU port 1, SFU, LSU.
                                            The SFU and the LSU buffer each offer only
                                            their oldest result, so a younger ALU
                                            result can be written ahead of an SFU or
                                            LSU result that waits behind another in
                                            its buffer. Results of different registers
                                            may be written in any order. A result
                                            taken in cycle *t* is written in cycle
                                            *t* + 1 when no older result waits for
                                            its bank and, for an SFU or load
                                            result, no other waits in its buffer.
                                            It is written no later than cycle
                                            *t* + 16 in variant A and *t* + 24 in
                                            variant B.
Load response and a load selection          The tag of the response is free from the
                                            next cycle (section 3.8), so the load
                                            takes another tag or waits.
Both schedulers want the last load tag      The favoured scheduler takes it (section
(variant B)                                 9.2).
Both schedulers claim the load tag          The favoured scheduler's warp takes it
reservation (variant B)                     (section 9.3). The other warp takes a tag
                                            only when two or more are free, and it
                                            claims again when the reservation ends
                                            if it still lacks one.
==========================================  ==========================================

14. Verification View
=====================

The core instantiates the trace interface ``mws_trace_if`` as ``trace``, with
parameters ``NUM_SCHED`` and ``NUM_BANKS`` of the variant (1 and 4 in variant
A, 2 and 8 in variant B). A testbench reads it hierarchically at
``<top instance>.u_core.trace``, for example ``tb.dut.u_core.trace``,
through its ``monitor`` modport. All signals are sampled at the rising edge of
``clk`` and are meaningful only when ``rst_n`` is high.

The following table gives the meaning of each signal. *[s]* is indexed by
scheduler and *[b]* by bank.

=========================  ===========  ===========================================
Signal                     W            Meaning
=========================  ===========  ===========================================
``launch_fire``            1            A launch transferred in this cycle.
``launch_warp``            5            The slot it took.
``issue_valid[s]``         1            Scheduler *s* took an instruction from the
                                        buffer of ``issue_warp[s]``, issued or
                                        elided. A faulting instruction is not
                                        shown here.
``issue_warp[s]``          5            Warp of the instruction.
``issue_pc[s]``            24           PC of the instruction.
``issue_elided[s]``        1            The instruction was elided.
``issue_mask[s]``          16           Its guard mask.
``vwrite_valid[b]``        1            Bank *b* writes a vector register.
``vwrite_warp[b]``         5            Warp of the register.
``vwrite_reg[b]``          6            Register number.
``vwrite_pc[b]``           24           PC of the producing instruction.
``vwrite_mask[b]``         16           Lanes written.
``vwrite_data[b]``         512          Value. Lanes outside the mask are don't
                                        care.
``pwrite_valid[s]``        1            A compare result of ALU port *s* merges
                                        into a predicate register.
``pwrite_warp[s]``         5            Warp of the predicate.
``pwrite_reg[s]``          3            Predicate number.
``pwrite_pc[s]``           24           PC of the compare.
``pwrite_mask[s]``         16           Guard mask. Bit *i* of the predicate takes
                                        ``pwrite_data[s][i]`` for each lane *i*
                                        in it.
``pwrite_data[s]``         16           Condition per lane.
``fault_push``             1            A record enters the fault queue.
``fault_rec``              52           The record, type ``fault_rec_t``
                                        (warp, wg, code, more, pc, mask).
``warp_active``            32           Bit *w*: warp *w* holds an active slot.
``warp_ready``             32           Bit *w*: warp *w* is ready in every
                                        respect in this cycle (section 9.2).
                                        All bits are 0 while
                                        ``CTRL.ISSUE_EN`` is 0.
``warp_dep_ready``         32           Bit *w*: warp *w* is active and
                                        dependency-ready in this cycle (section
                                        9.2), also while ``CTRL.ISSUE_EN`` is 0.
``warp_candidate``         32           Bit *w*: warp *w* is in the pending pool
                                        and is a promotion candidate of any
                                        class in this cycle (section 9.1).
=========================  ===========  ===========================================

For each warp the register and predicate writes on this interface appear in
program order per register. The testbench scoreboard checks them per warp
against the reference model, with their values and masks, and checks the
records on ``fault_push`` against the model's faults. Order across warps is
free. Issue events give the instructions a warp ran after a load error
(section 8.4).

The following invariants are checked by bound assertions and can be checked by
the testbench from this interface:

* Every instruction in a warp's program path is selected exactly once, as
  issued or elided, or is the faulting instruction of a precise fault.
* No operand value differs from the youngest older write of its register.
* The bounds of section 9.4.
* At most one write per bank and one predicate merge per ALU port per cycle.
