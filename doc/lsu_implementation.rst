========================================
Malvasia-LSU Synthesis and Layout Report
========================================

1. Design and Flow
==================

Malvasia-LSU is synthesized at the ASAP7 slow corner for one 3.0 ns clock
(333 MHz), laid out unit by unit, proved equal to the RTL link by link and run
as a netlist in the simulator. The eight units that ``mws_lsu_top``
instantiates stay modules of the synthesized netlist, so that each can be laid
out and proved on its own. The flow, the scripts and the constraints are those
of Malvasia-WS, described in the Malvasia-WS Synthesis and Layout Report. This
report gives what differs for the LSU and its figures.

Every figure was taken on the RTL of the LSU as it stands in this tree, by the
make targets named with it. The following table lists those targets. Each
takes ``BLOCK=lsu`` in place of ``VARIANT``, and none of them runs in CI.

=============================================  ==================================================
Target                                         Step
=============================================  ==================================================
``make synth BLOCK=lsu``                       Synthesis at the slow corner
``make pnr BLOCK=lsu``                         Layout of every unit and of the glue, then the
                                               sign-off checks, proofs and netlist simulation
``make pnr BLOCK=lsu UNIT=mws_lsu_tracker``    Layout of one unit, or of the glue between units,
                                               then its sign-off checks and routed proof
``make pnr-check BLOCK=lsu``                   Sign-off checks on the reports of every layout
``make equiv-rtl BLOCK=lsu``                   Proof of the synthesized netlist against the RTL
``make equiv-glue BLOCK=lsu``                  Proof of the top module against the glue and units
``make equiv-pnr BLOCK=lsu``                   Proof of each routed block against its module
``make equiv BLOCK=lsu``                       The three proofs, in turn
``make equiv-planted BLOCK=lsu``               Unit proof on a copy with one planted fault
``make gls BLOCK=lsu``                         Netlist simulation of LSU top-level tests
=============================================  ==================================================

2. Synthesis
============

2.1 Settings
------------

``make synth BLOCK=lsu`` reads the RVT cell libraries of the slow corner and
the library of the shared-memory macro (``fakeram7_256x32``), with the
constraints of ``syn/mws.sdc``. It uses the default speed goal and high effort
of the core, and keeps the eight units listed in ``LSU_SYN_KEEP_UNITS`` of the
tool include. The 32 macros are black boxes in synthesis and sit in the shared
memory unit. A second run of ``make synth BLOCK=lsu`` in a clean copy of the
tree gave the same netlist, byte for byte.

2.2 Results
-----------

The following table gives the figures of the block.

=================================================  ==========================
Figure (``make synth BLOCK=lsu``, 3.0 ns)          Value
=================================================  ==========================
Cells, macros included                             162,004
Flip-flops                                         34,648
Macros                                             32
Area, of which macros                              35,283 um2, 11,008 um2
Period by the layout estimate of synthesis         1,436 ps
Worst slack, path report before buffering          +605.5 ps
Worst register-to-register slack, same report      +786.9 ps
=================================================  ==========================

The path report has no failing end in any group. The following table gives
the worst path of each group.

=========  ===========  ==========================================  ======================================
Group      Slack        Start                                       End
=========  ===========  ==========================================  ======================================
in2out     +605.5 ps    ``rst_n``                                   ``lsu_rsp_data``
reg2reg    +786.9 ps    Pass register of the bank scheduler         Read bank register of the shared memory
in2reg     +891.7 ps    ``axi_awready``                             Completion queue tail of the assembly
reg2out    +1,180.6 ps  Completion queue head of the assembly       ``lsu_rsp_data``
to_macro   +1,623.3 ps  ``rst_n``                                   Macro enable (``ce_in``)
macro2reg  +2,358.4 ps  Macro read data                             Fill register of the shared memory
=========  ===========  ==========================================  ======================================

The longest estimated path runs from the completion queue head through the
32-to-1 tag select to ``lsu_rsp_data``. The paths that the Malvasia-LSU
Microarchitecture, section 10, lists as not cut, from the tracker's advance
and the R intake through the completion check into the completion queue, meet
with room to spare. The worst input path of the report is one of them, from
``axi_awready`` to the queue tail. No path of the RTL was pipelined for timing.

Synthesis found 817 register bits constant and removed them, mostly the
tied-low triangle of the lane-pair matrices in the part queues. The run took
5.4 minutes on 4 threads (``SYN_THREADS=4``) with 3.0 GB of peak memory.

2.3 Results by Unit
-------------------

The following table gives the figures of each unit from the same run, taken
from the cell report by module and the unit summary. The worst slack is that
of the path report over the register, macro and output ends of the unit. The
outputs of the top have +605.5 ps. The port bits count every bit of the
interfaces of the unit, each of which becomes a pin in layout.

===========================  =======  ==========  ============  =========  =============
Unit                         Cells    Flip-flops  Area (um2)    Port bits  Worst slack
===========================  =======  ==========  ============  =========  =============
``mws_lsu_request``          26,285   5,543       3,985         3,756      +1,078.0 ps
``mws_lsu_bank_sched``       9,058    776         1,226         2,050      +1,405.4 ps
``mws_lsu_smem``             6,342    638         11,935        1,298      +786.9 ps
``mws_lsu_coalescer``        7,666    689         1,036         2,010      +1,334.7 ps
``mws_lsu_tracker``          32,696   8,301       4,724         2,531      +1,148.7 ps
``mws_lsu_axi``              3,599    1,120       535           2,440      +1,147.4 ps
``mws_lsu_assembly``         73,192   16,880      11,392        1,672      +891.7 ps
``mws_lsu_csr``              3,136    701         447           189        +1,008.2 ps
Outside the units (glue)     30       0           2             32
===========================  =======  ==========  ============  =========  =============

The cell count and area of the shared memory include its 32 macros.

3. Layout
=========

3.1 Method
----------

With 162,004 cells the block is well above 40,000 cells, above which layout
runs unit by unit (Malvasia-WS Microarchitecture, section 15), so it is laid
out as the core is. ``make pnr BLOCK=lsu UNIT=mws_lsu_tracker`` takes the
module of the unit out of the synthesized netlist with
``syn/unit_netlist.py`` and lays it out with the stock flow of
OpenROAD-flow-scripts, from the same ``syn/config.mk`` and ``syn/mws.sdc`` as
the core, at 3.0 ns with the WC and BC corners. The cells of the top module
outside the units form one more block, ``mws_lsu_glue``. ``make pnr
BLOCK=lsu`` lays out the nine blocks and then runs the checks, proofs and
netlist simulation of the LSU, as for the core (Malvasia-WS Synthesis and
Layout Report, section 3.1). The block was not laid out whole.

3.2 Constraints
---------------

Every unit port takes the port delays of the constraints (900 ps maximum,
50 ps minimum on inputs and 0 ps on outputs), counted from the clock pin of a
register once the tree is built. Hold is repaired with the margin of 20 ps.
The reasons for these figures are those of the Malvasia-WS Synthesis and
Layout Report, section 3.2. The constraints hold no timing exception.

3.3 Utilization and Shared Memory
---------------------------------

The blocks of the LSU take the shared-memory macro views in place of the
register file's, chosen in ``syn/config.mk`` by the ``mws_lsu_`` prefix of the
block name. The units are placed at the 40 % core utilization of the core's
units, except two. The AXI manager has 2,440 port bits on 3,599 cells and
is placed at 20 %, so that its edges hold its pins. The glue has 30 cells and
32 ports and is placed at 1 %.

The shared memory unit (``mws_lsu_smem``) places its 32 macros with
``syn/macro_place.tcl``, which also places the macros of the register file
unit of the core. Each of the 16 banks is a stack of its two macros, mirrored
so that their pins face a 10 um channel on the right, and the stacks stand
8 to a row in 2 rows. The die is fixed at 180 x 200 um, and the pins stay on M4
and M5.

3.4 Results
-----------

The following table gives the figures of each block, laid out from a
netlist with the figures of section 2.2 with the constraints of section 3.2,
by the ``make pnr`` run of the Malvasia-WS Synthesis and Layout Report,
section 3.6, which laid out the blocks of the core and of the LSU three at a
time on 2 threads each. Cells (without tap and fill cells), die, utilization
and wall time are from that run, and the wall time is the sum of the times of
the flow's stages. The slacks, the router DRC count and the routed nets are
from its ``make pnr-check``, and the proof of the routed netlist is from its
``make equiv-pnr``. The hold margin column gives the margin of hold repair of
each block (section 3.5). The wires between the blocks are not part of any
figure here.

=======================  =======  ============  =====  ===========  =================  ================  ===  ==================  ========  =============  =============
Block                    Cells    Die           Util.  Hold margin  Setup WC, BC (ps)  Hold WC, BC (ps)  DRC  Nets routed         Wall      ``pnr-check``  ``equiv-pnr``
=======================  =======  ============  =====  ===========  =================  ================  ===  ==================  ========  =============  =============
``mws_lsu_request``      43,476   104 x 104 um  55 %   20 ps        +924.9, +1055.5    +45.6, +15.6      0    44,927 of 44,927    1.4 min   pass           equal
``mws_lsu_bank_sched``   12,935   59 x 59 um    51 %   20 ps        +580.1, +874.8     +45.0, +19.1      0    13,920 of 13,920    0.8 min   pass           equal
``mws_lsu_smem``         12,438   180 x 200 um  38 %   20 ps        +1679.1, +1840.2   +39.1, +7.6       0    14,192 of 14,192    1.0 min   pass           equal
``mws_lsu_coalescer``    11,364   55 x 55 um    52 %   20 ps        +608.1, +883.6     +54.5, +19.0      0    12,563 of 12,563    0.7 min   pass           equal
``mws_lsu_tracker``      53,667   113 x 113 um  56 %   20 ps        +394.8, +780.1     +40.1, +19.1      0    54,873 of 54,873    1.5 min   pass           equal
``mws_lsu_axi``          10,128   56 x 56 um    40 %   20 ps        +682.9, +921.9     +53.1, +16.9      0    11,320 of 11,320    0.5 min   pass           equal
``mws_lsu_assembly``     112,220  173 x 173 um  51 %   20 ps        +527.0, +837.3     +44.9, +18.6      0    113,372 of 113,372  4.8 min   pass           equal
``mws_lsu_csr``          4,514    37 x 37 um    52 %   20 ps        +905.1, +1037.3    +50.8, +18.4      0    4,634 of 4,634      0.4 min   pass           equal
``mws_lsu_glue``         36       20 x 20 um    2 %    20 ps        +1099.2, +1126.3   +40.8, +21.0      0    49 of 49            0.2 min   pass           equal
=======================  =======  ============  =====  ===========  =================  ================  ===  ==================  ========  =============  =============

Every block reached the end of the flow and passes ``make pnr-check`` and
``make equiv-pnr``, with no router DRC violation, every signal net routed and
no negative setup or hold slack at WC and BC. ``make pnr-check BLOCK=lsu``
passed all 165 checks of the block. The tightest setup slack is that of the
line tracker (+394.8 ps at WC), on a path from the line record input
(``line.rec``) through the hazard compare to the ``events.table_stall``
output, which runs from a unit input to a unit output. The tightest hold slack
is +7.6 ps, that of the shared memory at BC.

Hold buffers make up most of the growth over the block from the synthesized
cells. The
utilization of the shared memory counts its macros.

3.5 Hold Margin
---------------

Every block is laid out with the 20 ps hold margin of ``syn/config.mk``. The
line tracker and the AXI manager hold their read table and channel registers
through feedback muxes, and 9,293 and 2,289 of their ends missed the margin
before repair. With the flow's own hold repair, which stops at a cap of
buffers of 20 % of the cells, BC hold failed after detailed route in both. The
following table gives the two failing runs.

========================  =====================  =========================
Block (margin 20 ps)      Worst hold slack, BC   Total negative hold slack
========================  =====================  =========================
``mws_lsu_tracker``       -4.62 ps               -3,361.63 ps
``mws_lsu_axi``           -0.52 ps               -1.08 ps
========================  =====================  =========================

``syn/config.mk`` therefore gives these two blocks, as it gives the
instruction buffer of Malvasia-WS, a second hold repair after the clock tree
with the cap raised to 50 % (``UNIT_HOLD_BUFFER_PERCENT`` and
``syn/hold_repair.tcl``). Both then pass at 20 ps, with the figures of
section 3.4. Before that, both were laid out at a margin of 5 ps, where they
passed with a BC hold slack of +6.5 ps and +5.2 ps.

4. Sign-off Checks
==================

``make pnr-check BLOCK=lsu`` runs ``syn/check_layout.py`` over every block of
the LSU, or over ``UNIT`` alone, with the checks of the Malvasia-WS Synthesis
and Layout Report, section 5. A layout fails on a unit of the netlist left
out, a netlist or layout setting that changed after the layout began, a
variable given outside ``syn/config.mk``, a missing, unreadable or stale
report, negative or INF setup or hold slack at WC or BC, a failing endpoint,
too little delay through a block without registers, a gap that the timer's
checks find in the constraints, an unrouted signal net or unjoined pin, a
violation of the router or of the final design rule check, a clock other than
one ``clk`` on port ``clk`` at 3.0 ns propagated through its tree, an
uncertainty or port delay other than that of the constraints, a port without
both a minimum and a maximum delay, another kind of constraint, or a timing
exception that is not in the constraints with its reason.

5. Equivalence
==============

5.1 Synthesized Netlist
-----------------------

``make equiv-rtl BLOCK=lsu`` proves the netlist of ``make synth BLOCK=lsu``,
with the eight units kept as modules, equal to the RTL. The following table
gives the proof, run on 2 threads (``EQUIV_THREADS=2``) with the default
budget of 3,600 s, and the proof that ``make pnr`` ran in the run of the
Malvasia-WS Synthesis and Layout Report, section 3.6, on the default 4
threads, with the same compared points.

================================  ======================
Proof (``make equiv-rtl``)        Value
================================  ======================
Result                            equivalent
Output bits compared              1,268 of 1,268
Macro pins compared               1,376 of 1,376
CPU time, wall time               190 s, 448 s
CPU time, wall time, make pnr     154 s, 56 s
================================  ======================

Each of the 32 macros has 43 input pins by its library.

5.2 Glue Block
--------------

``make equiv-glue BLOCK=lsu`` proves the top module of the synthesized netlist
against the glue block and the eight units as black boxes, wired as
``syn/unit_netlist.py`` writes them. The glue holds the 30 cells of the top
module outside the units, which are inverters and buffers on the reset and on
a few nets between the units and the ports. The following table gives the
proof that ``make pnr`` ran.

================================  ======================
Proof (``make equiv-glue``)       Value
================================  ======================
Result                            equivalent
Glue cells                        30
Output bits compared              1,268 of 1,268
Unit input pins compared          8,193 of 8,193
CPU time, wall time               2 s, 1 s
================================  ======================

5.3 Routed Netlists
-------------------

``make equiv-pnr BLOCK=lsu`` proves the routed netlist of each unit
(``6_final.v``) equal to the module of that unit in the synthesized netlist,
and the routed glue equal to the glue block, register by register, with the
macros of the shared memory compared at their pins. Every block is equal
(section 3.4). The following table gives the compared points of each proof
that ``make pnr`` ran.

=======================  ====================  =================  ==================
Block                    Output bits compared  Macro pins         CPU time, wall time
=======================  ====================  =================  ==================
``mws_lsu_request``      2,629 of 2,629                           6 s, 2 s
``mws_lsu_bank_sched``   764 of 764                               3 s, 1 s
``mws_lsu_smem``         536 of 536            1,376 of 1,376     2 s, 1 s
``mws_lsu_coalescer``    675 of 675                               3 s, 1 s
``mws_lsu_tracker``      1,325 of 1,325                           12 s, 3 s
``mws_lsu_axi``          1,248 of 1,248                           3 s, 1 s
``mws_lsu_assembly``     520 of 520                               12 s, 2 s
``mws_lsu_csr``          56 of 56                                 2 s, 1 s
``mws_lsu_glue``         18 of 18                                 2 s, 1 s
=======================  ====================  =================  ==================

With ``make equiv-rtl`` and ``make equiv-glue`` these proofs cover the chain
from the RTL to each routed block. Each proof is judged on its report as well
as on its exit, as for the core.

5.4 Planted Fault
-----------------

``make equiv-planted BLOCK=lsu`` turns the first AND2 cell of a copy of the
shared memory module into an OR2 cell and proves the copy against the
unchanged module, which must end with a difference and a complete
counterexample. The shared memory is the default unit of the LSU because its
proof also compares the macro pins. The following table gives the run.

==============================================  ================================================
Run                                             Outcome
==============================================  ================================================
``make equiv-planted BLOCK=lsu``, cell          Counterexample in frame 1 at the data pin of
``_07726_`` of ``mws_lsu_smem``                 ``read_lanes_q[0]``, 3 s wall
==============================================  ================================================

The same fault planted in the coalescer, the AXI manager and the control and
status unit gave a difference each, but each counterexample listed 256 values
and was marked incomplete, so the report check fails these runs. The bank
scheduler gave a complete one. The glue holds no AND2 cell, so no fault can be
planted in it.

6. Netlist Simulation
=====================

``make gls BLOCK=lsu`` runs top-level tests of the LSU testbench on the
synthesized netlist from unknown values, beside an RTL copy of the block on the
same inputs, with the bound checkers on the copy. A run passes when all of the
following hold:

* the simulator exits 0 and the testbench passes,
* no output bit of the netlist differs from a known RTL bit,
* all 11 control outputs (every valid and ready output, ``apb_pslverr``,
  ``irq`` and ``idle``) are known from the first clock edge after reset is
  released.

The following table gives the runs, all with ``make gls BLOCK=lsu
GLS_TESTS='smoke:1 smoke:2 random_mix:1'``. They took 2.6 minutes together.
``make pnr`` ran the two smoke seeds again, with the same figures.

=====================================================  ============  ============  ============
Run (``make gls BLOCK=lsu``)                           smoke, 1      smoke, 2      random_mix, 1
=====================================================  ============  ============  ============
Result                                                 pass          pass          pass
Cycles compared                                        165           158           130,819
Known RTL output bits compared                         107,320       102,514       164,567,254
Netlist output bits unknown before the first clock     640 of 1,268  640 of 1,268  640 of 1,268
Control outputs known at the end of reset              11 of 11      11 of 11      11 of 11
=====================================================  ============  ============  ============

Four more tests, each with seed 1, were run on the same netlist with
``GLS_TESTS='reset_mid:1 read_error:1 stray_responses:1 apb_regs:1'``, for a
reset in the middle of traffic, failing reads, stray responses and the
registers. The following table gives them. All four pass, with the same
640 of 1,268 output bits unknown before the first clock and 11 of 11 control
outputs known at the end of reset.

=================================  ===============  ==============================
Run (``make gls BLOCK=lsu``)       Cycles compared  Known RTL output bits compared
=================================  ===============  ==============================
``reset_mid``, seed 1              8,424            8,397,032
``read_error``, seed 1             2,643            1,535,372
``stray_responses``, seed 1        1,582            1,114,708
``apb_regs``, seed 1               8,397            8,026,714
=================================  ===============  ==============================

Outputs that the RTL ties to constants (the fixed AXI fields) or gates with
the low reset (``lsu_rsp_data``) are known before the first clock edge. The
routed unit netlists were not simulated, because no routed netlist of the
whole block exists.

7. Not Run
==========

The following table lists what has not been run or made, with the reason.

==========================================  ==============================================
Item                                        Reason
==========================================  ==============================================
Whole layout of the block, the wires        The block is laid out as separate units, so
between the blocks and a GDS of the whole   the timing between the units rests on the
block                                       synthesis estimate
Simulation of routed netlists               No routed netlist of the whole block
Synthesis at the balanced goal              The speed goal is the default of the flow
Planted fault in the glue                   The glue holds no AND2 cell
Planted fault in the whole netlist          Not tried with ``make equiv-rtl``
A complete counterexample of a planted      Incomplete in the coalescer, the AXI manager
fault in every unit                         and the control and status unit (section 5.4)
==========================================  ==============================================
