=======================================
Malvasia-WS Synthesis and Layout Report
=======================================

1. Design and Flow
==================

Both variants of Malvasia-WS are synthesized at the ASAP7 slow corner for one
3.0 ns clock (333 MHz), laid out unit by unit, proved equal to the RTL and run
as netlists in the simulator. The units that ``mws_core`` instantiates stay
modules of the synthesized netlist, so that each can be laid out and proved on
its own.

The figures of sections 2.2, 2.3, 3.6, 6 and 7 were taken on the RTL of
release 1.2 by the make targets named with them. That RTL was synthesized
twice, with the same figures, and twice more, with the same netlists byte for
byte (section 2.1). The netlists of the first two runs were proved against the
RTL and run in the simulator. From those of the last run, ``make pnr`` laid
out every block of both variants and then checked, proved and simulated them
(section 3.6). Section 3.7 gives runs on the
netlists of release 1.1 beside those on the current ones, and sections 2.4,
2.5 and 4 and the last paragraphs of sections 6.3, 6.4 and 7 give earlier
runs on earlier RTL, as each of them states.

The following table lists the make targets behind the figures. None of them
runs in CI. Without ``VARIANT`` or ``BLOCK`` they take variant A, variant B
and Malvasia-LSU. The tools that run each step, and their versions, are listed in
the Malvasia-WS and Malvasia-LSU tool flow, section 1.

=====================================  ==================================================
Target                                 Step
=====================================  ==================================================
``make synth VARIANT=a``               Synthesis of one variant at the slow corner
``make pnr VARIANT=a``                 Layout of every unit and of the glue, then the
                                       sign-off checks, proofs and netlist simulation
``make pnr VARIANT=a UNIT=mws_fetch``  Layout of one unit, or of the glue between units,
                                       then its sign-off checks and routed proof
``make pnr-check VARIANT=a``           Sign-off checks on the reports of every layout
``make equiv-rtl VARIANT=a``           Proof of the synthesized netlist against the RTL
``make equiv-glue VARIANT=a``          Proof of the top module against the glue and units
``make equiv-pnr VARIANT=a``           Proof of each routed unit against its module
``make equiv VARIANT=a``               The three proofs, in turn
``make equiv-planted VARIANT=a``       Unit or glue proof of a copy with a planted fault
``make gls VARIANT=a``                 Netlist simulation of the smoke test
=====================================  ==================================================

2. Synthesis
============

2.1 Settings
------------

``make synth`` reads the RVT cell libraries of the slow corner and the
register file macro library, with the constraints of ``syn/mws.sdc``. It builds
for speed by default, at a period of its own, and the layout estimate of
synthesis (wires, clock tree and buffers at the ports) puts that period at
about half the 3.0 ns clock in both variants. The 13 units of the core are kept
as modules of the netlist. On the RTL of release 1.0, ``make synth VARIANT=a``
in a clean clone gave the same netlist, byte for byte, as the release run. On
earlier RTL two runs gave the same netlist in each variant. On the current RTL
a second run of each variant gave the same cells, flip-flops, area and worst
slack as the first, in the whole netlist and in every unit. The netlists of the
first run were not kept, so the two were not compared byte for byte. Two
further runs of ``make synth`` in clean clones, each taking both variants and
then Malvasia-LSU on 8 threads, gave the same netlists byte for byte, with the
figures of section 2.2. The later of them took 13.2 minutes in all.

Two kinds of timing figure are given. The layout estimate covers the whole
design only. The path report takes ideal clocks and unbuffered nets, and its
groups are register to register, inputs, outputs, macro pins and macro
outputs.

2.2 Results by Variant
----------------------

The following table gives the figures of each variant.

=============================================  ======================  ======================
Figure (``make synth``, slow corner, 3.0 ns)   Variant A               Variant B
=============================================  ======================  ======================
Cells, macros included                         304,265                 438,792
Flip-flops                                     46,495                  62,181
Area, of which 128 register file macros        76,379 um2, 35,224 um2  96,126 um2, 35,224 um2
Period by the layout estimate of synthesis     1,455 ps                1,534 ps
Worst slack, path report before buffering      +699.1 ps               +635.7 ps
Worst register-to-register slack, same report  +1,106.3 ps             +922.5 ps
=============================================  ======================  ======================

The path report has no failing end in any group. Its worst path in variant A
runs from the warp register of a collector (``u_opc``) to a read address pin
of a register file macro, and in variant B from the load response tag
(``lsu_rsp_tag``) into the candidate order of the pool scheduler. The longest
estimated path runs from the instruction buffer heads into the chain registers
of the scoreboard in both variants. The two variants were synthesized side by
side on 3 threads each (``SYN_THREADS=3``), beside other jobs, with 4.0 GB and
5.4 GB of peak memory. The first run took 14.9 and 16.0 minutes at a load
average of about 45 to 60, and the second 10.5 and 11.3 minutes at a load
average that fell from about 44 to 8. The counters, the fetch request outputs
and the register file write mask failed in earlier runs and are now driven
from registers.

2.3 Results by Unit
-------------------

The following table gives the figures of each unit from the same runs, taken
from the cell report by module and the unit summary of ``make synth``. The
worst slack is that of the path report over the register, macro and output
ends of the unit. The outputs of the top have +792.6 ps (A) and +769.8 ps (B).
Synthesis builds each unit with the times of the whole design, so the module
of every unit differs in its cell count from that of release 1.1, those whose
RTL did not change included. The differences run from 1 cell
(``mws_fault_queue`` of variant B) to 5,732 cells (``mws_scoreboard`` of
variant B, 74,343 against 68,611). Only ``mws_fetch`` has one flip-flop more
than at release 1.1 in each variant, the register that marks the older park
slot. The top module holds 2,363 cells outside the units in variant A and
3,702 in B, against 1,017 and 2,845 at release 1.1, most of them inverters.

================================  =======  ============  ============  =============  =======  ============  ============  =============
Unit                              Cells A  Flip-flops A  Area A (um2)  Worst slack A  Cells B  Flip-flops B  Area B (um2)  Worst slack B
================================  =======  ============  ============  =============  =======  ============  ============  =============
``mws_fetch``                     8,305    1,240         1,081         +968.4 ps      8,132    1,295         1,139         +838.6 ps
``mws_ibuffer``                   23,028   6,656         3,455         +784.6 ps      24,682   6,656         3,567         +743.4 ps
``mws_predicate``                 26,451   4,608         3,655         +1,158.9 ps    34,034   4,608         4,602         +975.4 ps
``mws_scoreboard``                69,426   4,576         8,730         +795.0 ps      74,343   4,576         9,358         +683.8 ps
``mws_pool``                      11,893   848           1,340         +715.1 ps      7,473    592           845           +635.7 ps
``mws_issue``                     25,029   827           2,902         +1,399.6 ps    19,960   582           2,252         +1,364.0 ps
``mws_opc``                       34,135   6,752         5,064         +1,015.8 ps    94,584   13,537        13,831        +837.3 ps
``mws_rf``                        11,491   2,356         36,852        +699.1 ps      17,682   4,432         37,768        +1,185.7 ps
``mws_dispatch``                  22,648   4,963         3,458         +923.0 ps      35,710   6,591         5,457         +961.8 ps
``mws_writeback``                 46,125   9,413         6,496         +1,003.1 ps    90,960   14,390        13,315        +935.2 ps
``mws_lifecycle``                 18,555   3,101         2,524         +947.2 ps      19,109   3,101         2,596         +736.1 ps
``mws_fault_queue``               1,532    426           227           +1,523.9 ps    1,537    426           228           +1,473.6 ps
``mws_csr``                       3,284    729           472           +1,215.5 ps    6,884    1,395         923           +1,006.4 ps
Outside the units (``mws_glue``)  2,363    0             123                          3,702    0             245
================================  =======  ============  ============  =============  =======  ============  ============  =============

2.4 Kept Units
--------------

Keeping the units as modules costs little. The following table compares the
netlist of variant A with and without them, both from ``make synth`` on the
RTL before the last scheduling changes (not run again on the RTL of release
1.0). The flat netlist is built with ``SYN_KEEP_UNITS=`` left empty.
With the units kept the layout estimate is 26 ps longer.

====================================  ===========  ======================
Figure (``make synth``, variant A)    Flat         Units kept
====================================  ===========  ======================
Cells                                 301,704      297,955
Area                                  76,001 um2   75,599 um2
Period by the layout estimate         1,454 ps     1,480 ps
Worst slack, path report              +697.4 ps    +775.2 ps
====================================  ===========  ======================

2.5 Balanced Goal
-----------------

``SYN_GOAL=balanced`` gives the spare time back for area. The following table
gives the figures of the flat netlists at that goal, taken before the units
were kept.

=========================================  ========================  ========================
Figure (``make synth SYN_GOAL=balanced``)  Variant A                 Variant B
=========================================  ========================  ========================
Cells                                      262,966                   385,761
Area                                       71,464 um2                89,480 um2
Layout estimate against the clock          meets by 4.7 ps           meets by 2.0 ps
Path report before buffering               fails by 411.0 ps         fails by 220.4 ps
                                           (4,744 ends)              (896 ends)
=========================================  ========================  ========================

Every failing end at the balanced goal loads the outcome of the select loop in
the selection cycle. The ends are in the chain and pending state of the
scoreboard, the fault records of the lifecycle unit, the instruction buffer
shift, the load tag table and, in variant A, 18 bits of the buffer-empty copy
of the fetch unit.

3. Layout
=========

3.1 Method
----------

Each variant is far above 40,000 cells, above which layout runs unit by unit
(Malvasia-WS Microarchitecture, section 15), so the block is laid out unit by
unit. Each of the 13 units that ``mws_core``
instantiates is held once in the synthesized netlist of each variant, under
its own name. ``make pnr VARIANT=a UNIT=mws_fetch`` takes the module of the
unit out of that netlist with ``syn/unit_netlist.py`` and lays it out with the
stock flow of OpenROAD-flow-scripts, from ``syn/config.mk`` and
``syn/mws.sdc``, at 3.0 ns with the WC and BC corners, in
``build/pnr/a/mws_fetch``. Hold is repaired with a margin of 20 ps
(``HOLD_SLACK_MARGIN``), and two units get a second hold repair (section 3.7).
Section 4 gives the reasons for laying out the block unit by unit.

Without ``UNIT``, ``make pnr`` lays out every unit and the glue and then runs
``make pnr-check`` (section 5), ``make equiv`` (section 6) and ``make gls``
(section 7) for the block. Without ``VARIANT`` or ``BLOCK`` it lays out the
14 blocks of each variant and the 9 of Malvasia-LSU, 37 in all, by default
three at a time on 2 threads each (``PNR_JOBS``, ``PNR_CORES``), largest netlist first, each with its log in
``build/pnr/logs``. It fails if a layout ends with an error or a check, proof
or simulation fails. With ``UNIT`` it runs the sign-off checks and the routed
proof of that unit alone. Each layout records the digests of its netlist and of
the layout settings (``syn/config.mk``, ``syn/mws.sdc`` and the Tcl hooks of
``syn/``) in its folder. A later call resumes the stages already done while
they match, and starts the layout over when they differ or no record is found.
It also records the variables given on the command line or taken from the
environment in place of a default of ``syn/config.mk``, and ``make pnr-check``
fails a layout made with any of them.

3.2 Constraints and Port Delays
-------------------------------

Every unit port takes the delays of the constraints, 900 ps on each input and
on each output. A path from a port to a register or from a register to a port
therefore has 2,100 ps, and a path from a unit input to a unit output has
1,200 ps less the 50 ps clock uncertainty. No port budget was derived from the
whole design, and the constraints hold no timing exception.

The least input delay is 50 ps and the least output delay 0 ps, so that their
sum equals the clock uncertainty. A unit then holds each output for the 50 ps
after the clock that the unit it drives takes as the hold of its inputs, and
a wire from one unit to another needs no hold check of its own. The layouts
before release 1.0 took 50 ps for both, which left 50 ps of hold between units
that no layout checked, and the glue block, whose paths run from inputs to
outputs only, showed exactly that budget as its hold slack (+50.0 ps).
``make pnr-check`` therefore judges a block without registers by its least
delay from an input to an output against the hold that the port delays leave
between blocks.

From clock tree synthesis on, the port delays count from the clock pin of a
register (``syn/port_reference.tcl``). This is done because the registers at
the far end of a port sit on a tree balanced to that of the unit itself.

3.3 Pins and Utilization
------------------------

Pins are placed on every track of M4 and M6 on the left and right edges and of
M5 and M7 on the top and bottom edges, because the ports of several units
outnumber the tracks of one layer at the default core size. For the same
reason three blocks are placed at a lower core utilization than the 40 % of
the others. The following table lists them with their port bits in the
current netlists, as given in ``syn/config.mk``.

================  ==============  ==============  ===============
Block             Port bits (A)   Port bits (B)   Utilization set
================  ==============  ==============  ===============
``mws_dispatch``  12,793          21,364          14 %
``mws_glue``      2,471           3,600           15 %
``mws_opc``       9,529           19,018          35 %
================  ==============  ==============  ===============

3.4 Register File
-----------------

The register file unit (``mws_rf``) has a macro placement of its own
(``syn/macro_place.tcl``), set in the register file section of
``syn/config.mk``. Its 128 macros are placed in arrays by bank, in a fixed die
of 316 x 300 um that serves both variants. Its pins stay on M4 and M5.

3.5 Glue Block
--------------

The cells outside the units sit in the top module itself, 2,363 in variant A
and 3,702 in B in the current netlists. Most are inverters and buffers on nets
between units, the reset buffers and the OR of the busy bits of the units.
They are laid out as one more block,
``mws_glue`` (``make pnr VARIANT=a UNIT=mws_glue``), which ``syn/unit_netlist.py`` writes
from the top module with the unit instances taken out. Every net bit that
links a glue cell to a unit or to a port of the top becomes a port of the
block, with the same port delays as a unit. The glue has no register, so its
ports keep the ideal clock.

``make equiv-glue`` proves the top module of the synthesized netlist equal to
a top module that holds the 13 units, as black boxes compared at their pins,
and one instance of this block, wired as ``syn/unit_netlist.py`` writes them
(section 6.2). The script stops if a cell of the top module is left outside
the glue or if two net names would collide.

3.6 Results
-----------

The following two tables give the figures of each block with the
constraints of section 3.2 and the hold margin of 20 ps. Every block of both
variants was laid out by ``make pnr``, run after ``make synth`` in a clean
clone of this tree with an empty home folder, from netlists with the figures
of section 2.2. Every unit is laid out from its module of the synthesized
netlist of the whole variant, those whose RTL did not change since release
1.1 or 1.0 included, because synthesis of the whole variant changed the module
of every unit and the cells of the glue (section 2.3).

Cells (without tap and fill cells), die, utilization and wall time are from
that run, which laid out the 37 blocks of both variants and of Malvasia-LSU
three at a time on 2 threads each, on the 8-core machine, in 31 minutes from
the first layout to the last. The wall time
is the sum of the times of the flow's stages. The slacks, the router DRC
count and the routed nets are from the ``make pnr-check`` of the same run, and
the proof of the routed netlist is from its ``make equiv-pnr``. The wires
between the blocks are not part of any figure here.

The following table gives the blocks of variant A (``VARIANT=a``).

===================  ======  ============  =====  =================  ================  ===  ================  =======  =============  =============
Block                Cells   Die           Util.  Setup WC, BC (ps)  Hold WC, BC (ps)  DRC  Nets routed       Wall     ``pnr-check``  ``equiv-pnr``
===================  ======  ============  =====  =================  ================  ===  ================  =======  =============  =============
``mws_fetch``        10,377  56 x 56 um    47 %   +298.1, +735.7     +45.4, +18.2      0    10,749 of 10,749  0.6 min  pass           equal
``mws_ibuffer``      41,133  97 x 97 um    58 %   +805.7, +978.8     +40.1, +14.7      0    41,363 of 41,363  1.1 min  pass           equal
``mws_predicate``    33,306  100 x 100 um  45 %   +744.2, +948.9     +53.2, +15.6      0    33,531 of 33,531  1.5 min  pass           equal
``mws_scoreboard``   74,235  152 x 152 um  40 %   +289.0, +717.1     +50.4, +18.6      0    75,577 of 75,577  4.1 min  pass           equal
``mws_pool``         14,677  62 x 62 um    47 %   +851.1, +1000.0    +52.3, +19.7      0    15,926 of 15,926  0.7 min  pass           equal
``mws_issue``        32,950  89 x 89 um    47 %   +22.6, +579.5      +46.3, +20.2      0    39,087 of 39,087  1.9 min  pass           equal
``mws_opc``          56,554  124 x 124 um  48 %   +502.6, +831.0     +46.0, +17.1      0    59,269 of 59,269  2.2 min  pass           equal
``mws_rf``           30,720  316 x 300 um  44 %   +1439.5, +1712.6   +47.3, +15.4      0    40,978 of 40,978  4.2 min  pass           equal
``mws_dispatch``     47,777  161 x 161 um  22 %   +389.8, +776.8     +33.9, +15.6      0    55,177 of 55,177  1.9 min  pass           equal
``mws_writeback``    68,450  131 x 131 um  52 %   +981.2, +1063.2    +37.5, +12.8      0    70,169 of 70,169  2.7 min  pass           equal
``mws_lifecycle``    26,317  83 x 83 um    50 %   +278.1, +718.6     +40.2, +17.9      0    27,993 of 27,993  1.2 min  pass           equal
``mws_fault_queue``  2,599   28 x 28 um    58 %   +1488.3, +1778.7   +43.9, +19.8      0    2,655 of 2,655    0.4 min  pass           equal
``mws_csr``          4,717   38 x 38 um    51 %   +737.8, +961.1     +44.9, +18.9      0    4,934 of 4,934    0.4 min  pass           equal
``mws_glue``         2,555   33 x 33 um    24 %   +1063.9, +1108.5   +40.2, +20.6      0    3,762 of 3,762    0.3 min  pass           equal
===================  ======  ============  =====  =================  ================  ===  ================  =======  =============  =============

The following table gives the blocks of variant B (``VARIANT=b``).

===================  =======  ============  =====  =================  ================  ===  ==================  ========  =============  =============
Block                Cells    Die           Util.  Setup WC, BC (ps)  Hold WC, BC (ps)  DRC  Nets routed         Wall      ``pnr-check``  ``equiv-pnr``
===================  =======  ============  =====  =================  ================  ===  ==================  ========  =============  =============
``mws_fetch``        10,234   57 x 57 um    47 %   +254.3, +710.5     +50.1, +19.3      0    10,686 of 10,686    0.6 min   pass           equal
``mws_ibuffer``      42,469   98 x 98 um    57 %   +763.6, +959.0     +41.1, +17.2      0    42,708 of 42,708    1.2 min   pass           equal
``mws_predicate``    39,211   111 x 111 um  42 %   +414.3, +804.7     +48.3, +17.2      0    39,477 of 39,477    2.3 min   pass           equal
``mws_scoreboard``   78,160   157 x 157 um  40 %   +312.6, +735.9     +52.0, +18.1      0    79,672 of 79,672    3.6 min   pass           equal
``mws_pool``         9,171    50 x 50 um    47 %   +809.3, +983.5     +48.1, +19.4      0    9,905 of 9,905      0.6 min   pass           equal
``mws_issue``        25,258   79 x 79 um    45 %   +117.5, +643.2     +50.8, +19.3      0    30,905 of 30,905    1.2 min   pass           equal
``mws_opc``          134,739  203 x 203 um  44 %   +413.4, +756.9     +41.1, +14.8      0    140,193 of 140,193  8.4 min   pass           equal
``mws_rf``           46,509   316 x 300 um  46 %   +1500.7, +1763.8   +28.6, +15.2      0    58,943 of 58,943    4.6 min   pass           equal
``mws_dispatch``     72,442   201 x 201 um  22 %   +348.4, +762.3     +36.2, +11.2      0    86,488 of 86,488    3.1 min   pass           equal
``mws_writeback``    126,542  186 x 186 um  49 %   +907.0, +1024.3    +39.0, +15.5      0    128,845 of 128,845  7.1 min   pass           equal
``mws_lifecycle``    26,760   85 x 85 um    50 %   +276.6, +728.0     +40.4, +16.4      0    28,440 of 28,440    1.0 min   pass           equal
``mws_fault_queue``  2,585    28 x 28 um    57 %   +1534.9, +1798.2   +57.3, +19.1      0    2,641 of 2,641      0.3 min   pass           equal
``mws_csr``          9,477    52 x 52 um    50 %   +742.0, +950.3     +45.5, +17.1      0    9,702 of 9,702      0.5 min   pass           equal
``mws_glue``         3,740    44 x 44 um    17 %   +1064.0, +1108.7   +30.7, +18.0      0    5,346 of 5,346      0.4 min   pass           equal
===================  =======  ============  =====  =================  ================  ===  ==================  ========  =============  =============

Every block of both variants reached the end of the flow and passed
``make pnr-check`` and ``make equiv-pnr``, with no router DRC violation, every
signal net routed and no negative setup or hold slack at WC and BC.
``make pnr`` ran ``make pnr-check`` once for each variant over its 14 layouts,
and ``make equiv-pnr`` for each block in turn. Both glue blocks fit at the
utilization of section 3.3. The tightest setup slack is that of ``mws_issue`` (+22.6 ps in A,
+117.5 ps in B at WC), on paths from the collector inputs (``coll.free`` in A,
``coll.holds_lsu`` in B) to the issue outputs (``issue.stall`` and
``issue.mask``). Each such path runs from a unit input to a unit output. The
tightest hold slack is +11.2 ps, that of ``mws_dispatch`` of variant B at BC,
on a path from an ALU request register to its output (``alu_req_c``). The
clock reaches that register 6 ps before the register from which the port
delays count (section 3.2). The register file rows use the macro placement of
section 3.4.

3.7 Hold Margin
---------------

Every block is laid out with the 20 ps hold margin of ``syn/config.mk``. The
instruction buffer and the fault queue hold nearly every register through a
feedback mux, so most of their ends need a hold buffer. The flow passes no
buffer cap to hold repair, which therefore stops at its default cap of 20 % of
the cells. At release 1.0 these two units of variant A failed BC hold after
route at 20 ps and were laid out at 5 ps and 0 ps.

Both units now get a second hold repair after the clock tree, with the cap
raised to 50 %. ``syn/config.mk`` sets it for these two units in both variants
(``UNIT_HOLD_BUFFER_PERCENT_mws_ibuffer`` and
``UNIT_HOLD_BUFFER_PERCENT_mws_fault_queue``), and the flow runs it from
``syn/hold_repair.tcl`` through its hook after clock tree synthesis. The
following table gives the runs of variant A on the netlist of release 1.1,
each checked with ``make pnr-check``.

==================================  ===========================  ================  ==============
Run (variant A)                     Hold buffers added           Hold WC, BC (ps)  ``pnr-check``
==================================  ===========================  ================  ==============
``mws_ibuffer``, flow alone         5,746 and 6,896, at the cap  +16.9, -4.0       fail (61 ends)
``mws_ibuffer``, second repair      5,746, 7,528 and 116         +43.8, +16.7      pass
``mws_fault_queue``, flow alone     376 and 450, at the cap      +30.3, +0.6       pass
``mws_fault_queue``, second repair  376, 524 and none            +45.9, +19.3      pass
==================================  ===========================  ================  ==============

The buffers are counted in the order in which they were added: after the
clock tree, by the second repair where it runs, and after global route. The
second repair reaches the margin before global route in both units. The
following table gives the layouts of both units on the current netlists
(section 3.6). The repair of the flow again stopped at its cap in all four,
and the second repair reached the margin.

==================================  =====================  ================  ==============
Layout (current netlists)           Hold buffers added     Hold WC, BC (ps)  ``pnr-check``
==================================  =====================  ================  ==============
``mws_ibuffer``, variant A          5,777, 7,523 and 151   +40.1, +14.7      pass
``mws_ibuffer``, variant B          6,078, 7,139 and 79    +41.1, +17.2      pass
``mws_fault_queue``, variant A      374, 526 and none      +43.9, +19.8      pass
``mws_fault_queue``, variant B      374, 511 and none      +57.3, +19.1      pass
==================================  =====================  ================  ==============

4. Whole Layout of Variant A
============================

Before the unit method, variant A was laid out whole twice with the
whole-block layout target of that time, which no longer exists. Both runs took the RTL before the registered fetch request
port, counter events and register file write port, synthesized flat at the
balanced goal.

The first layout timed the ports against the ideal clock at the port. Its tree
reaches the registers 512 to 543 ps after the clock pin at WC, so hold failed
by 485 ps on 36,920 ends (the reset input reaches every flip-flop). Hold repair
stopped at its buffer limit.

The second layout counted the port delays from the clock pin of a register and
met setup and hold after global route. Detailed route was stopped during its
sixth iteration, after 57 minutes, with violations left. The following table
gives its figures up to that point.

====================================================  ============================
Figure (second whole layout)                          Value
====================================================  ============================
Die, utilization after global route                   423 x 423 um, 44 %
Hold buffers inserted (clock tree, global route)      29,232 and 2,366
Setup worst slack after global route, WC and BC       +124.1 ps, +639.0 ps
Hold worst slack after global route, WC and BC        +18.7 ps, -0.05 ps (one end)
Maximum slew violations after global route            9 (hold buffer inputs)
Router DRC violations, detailed route                 10,864 after iteration 5
Wall time to the start of detailed route (4 threads)  50 min
====================================================  ============================

After the second router iteration, 10,012 of the violations were of the type
Fixed Spacing, most of them on M4. A sample of 400 of them all lie within 3 um
of a register file macro, which the macro placer had spread over the die with
a 2 um halo.

Variant B was never laid out whole. The whole layout of variant A took 50
minutes to reach detailed route and did not close there, and variant B has
45 % more cells. Both variants are therefore laid out unit by unit.

5. Sign-off Checks
==================

``make pnr-check`` runs ``syn/check_layout.py`` over every unit and the glue
of each block it takes, or over ``UNIT`` alone. It reads the reports that ``syn/signoff.tcl`` writes at
the end of each layout, the router's log and report, and the final
constraints of the layout, which it compares with the 3.0 ns clock and
with ``syn/mws.sdc``. The following table lists the conditions on which it
fails a layout.

=================================  ================================================
Check                              Fails on
=================================  ================================================
Source constraints                 ``syn/mws.sdc`` missing or without its port
                                   delay and uncertainty figures
Units                              Without ``UNIT``, a module of the synthesized
                                   netlist that is not laid out, a layout that is
                                   not a unit of it, or no glue block
Inputs                             A netlist or layout setting that changed after
                                   the layout began, no readable record of them,
                                   or a layout made with variables given outside
                                   ``syn/config.mk``
Reports                            A missing report, result or report section, a
                                   line missing or unreadable, or a sign-off
                                   report older than the final layout
Timing                             Negative setup or hold slack at WC or BC, a
                                   slack of INF (no path timed), or an endpoint
                                   that the timer counts as failing
Hold through a block               In a block without registers, a least delay
                                   from an input to an output below the hold that
                                   the port delays leave between blocks
                                   (section 3.2)
Constraint gaps                    A register without a clock or with two, an
                                   endpoint without a timing check, a loop, a
                                   derived clock without a source, or a port
                                   without a minimum or a maximum delay, as the
                                   timer's checks for such gaps find them
Routing                            A signal net without a wire, or a pin left
                                   unjoined by the router's own test
Router DRC                         A violation left by the router, by the count
                                   of its log and of its report
Final DRC                          A violation found by a design rule check of the
                                   final layout (``syn/signoff.tcl``)
Clock                              Other than one clock ``clk`` on port ``clk``
                                   at 3.0 ns, rising at 0 and falling at 1.5 ns,
                                   propagated through its tree where the block
                                   has registers
Clock uncertainty                  A figure other than that of the constraints
Port delays                        A port without both a minimum and a maximum
                                   delay, a delay other than the figure of the
                                   constraints, or a delay from the falling edge
Constraint kinds                   A kind of constraint other than the clock, its
                                   uncertainty and propagation, the port delays
                                   and the timing exceptions
Timing exceptions                  More exceptions in the final constraints than
                                   in ``syn/mws.sdc``, or an exception there
                                   without a written reason
=================================  ================================================

The router leaves its DRC report empty when it ends clean. The check of the
final layout therefore writes its own count line, and a report without that
line fails.

The checks were shown to fail on deliberate test faults, each applied to a
scratch copy of a finished layout of ``mws_fault_queue``, ``mws_csr`` or the
glue of either block, or given on the command line of such a copy, never to
the product. Each fault made ``make pnr`` or ``make pnr-check`` exit non-zero
with a FAIL line for the check that the following table names, and the clean
layouts of the same units passed. The faults given on the command line were
run before the record of command-line settings was added. With that record
such a fault fails the Inputs check first, as the two rows marked so show.

=======================================================  ======================
Deliberate test fault                                    Failing check
=======================================================  ======================
Constraints file given on the command line with a        Clock uncertainty
clock uncertainty of 0
The same with a maximum output delay of 100 ps           Port delays
The same with a clock period of 4.0 ns                   Clock
The same, one glue input with only a maximum delay       Constraint gaps, port
                                                         delays
The same, glue without port delays                       Timing (INF slack),
                                                         constraint gaps
Constraints file on the command line, one input of a     Inputs (with the
unit with registers without a minimum delay              record)
``CORE_UTILIZATION=45`` on the command line              Inputs (with the
                                                         record)
One cell changed in the unit's module of the             Inputs, and the layout
synthesized netlist                                      starts over
``SYN_KEEP_UNITS`` of two units, whole-block check       Units
Report line ``gap loops 1``, or a line in                Constraint gaps
``6_signoff_gaps.rpt``
Report line ``routed design 0``                          Routing
Worst setup slack INF, or 3 failing setup endpoints      Timing
``6_final.odb`` removed, or the sign-off report          Reports
dated before it
``set_clock_latency`` added to the final constraints     Constraint kinds
``set_propagated_clock`` removed                         Clock (propagation)
One output delay changed from 900 ps to 800 ps           Port delays
Clock waveform with its falling edge at 500 ps           Clock
One input delay taken from the falling edge              Port delays
=======================================================  ======================

The constraints file with one input of a unit with registers lacking its
minimum delay passed every check before the record was added, because
``syn/port_reference.tcl`` sets the delays of every port again from the same
file before the clock tree. A sign-off report cut short after its timing
section, standing in for a final stage that ended early, is not a check,
because the next ``make pnr`` runs the final stage again and passes.

6. Equivalence
==============

``make equiv`` proves each routed block equal to the RTL in three steps: the
synthesized netlist against the RTL (``make equiv-rtl``), its top module
against the glue and the units (``make equiv-glue``), and the routed netlist
of each block against its module of the synthesized netlist
(``make equiv-pnr``). Together the three steps prove each routed block against
the RTL.

6.1 Synthesized Netlist
-----------------------

``make equiv-rtl`` proves the netlist of ``make synth``, with the 13 units of
the core kept as modules, equal to the RTL. A pass needs exit 0 and a report
that compares every output bit of the RTL top and all 146 input pins of each of
the 128 register file macros, with no compare point one-sided, open or
skipped.

The following table gives the proofs of the netlists of both synthesis runs
of section 2.2 on 2 threads (``EQUIV_THREADS=2``), with a budget of 5,400 s
wall given on the command line (``EQUIV_BUDGET=5400``) against the default of
3,600 s, because the machine was shared with layout runs and other jobs. The
load average was 40 to 55 in the first run. In the second run it was 4 to 58
in the proof of variant A, which ran beside the layouts, and 2 to 10 in that
of variant B, which was started after them. All four proofs ended within the
default budget. The last row gives the proofs that ``make pnr`` ran in the run
of section 3.6, on the default 4 threads and budget, beside a CI run.

===============================  ================  ================
Proof (``make equiv-rtl``)       Variant A         Variant B
===============================  ================  ================
Result, every run                equivalent        equivalent
Output bits compared             3,372 of 3,372    5,000 of 5,000
Macro pins compared              18,688 of 18,688  18,688 of 18,688
CPU time, wall time, first run   662 s, 870 s      933 s, 673 s
CPU time, wall time, second run  1,543 s, 1,871 s  986 s, 497 s
CPU time, wall time, make pnr    1,763 s, 1,137 s  1,171 s, 1,011 s
===============================  ================  ================

6.2 Glue Block
--------------

``make equiv-glue`` proves the top module of the synthesized netlist against
the glue block and the 13 units as black boxes (section 3.5). The following
table gives the proofs that ``make pnr`` ran in the run of section 3.6.

============================  ==================  ==================
Proof (``make equiv-glue``)   Variant A           Variant B
============================  ==================  ==================
Result                        equivalent          equivalent
Glue cells                    2,363               3,702
Output bits compared          3,372 of 3,372      5,000 of 5,000
Unit input pins compared      38,711 of 38,711    52,613 of 52,613
CPU time, wall time           3 s, 3 s            3 s, 1 s
============================  ==================  ==================

6.3 Routed Netlists
-------------------

``make equiv-pnr`` proves the routed netlist of each unit (``6_final.v``)
equal to the module of that unit in the synthesized netlist, and the routed
glue equal to the glue block, register by register, with the register file
macros compared at their pins. The following table gives the proofs of every
block of section 3.6, each of them equivalent, that ``make pnr`` ran in the
same run, on 4 threads. The proofs of ``mws_rf`` also compare all 18,688 input
pins of its 128 macros in each variant.

===================================  ==============  ===========  ================  ===========
Block (``make equiv-pnr``)           Output bits A   CPU, wall A  Output bits B     CPU, wall B
===================================  ==============  ===========  ================  ===========
``mws_fetch``                        275 of 275      4 s, 5 s     275 of 275        4 s, 2 s
``mws_ibuffer``                      3,360 of 3,360  5 s, 6 s     3,360 of 3,360    5 s, 1 s
``mws_predicate``                    1,024 of 1,024  5 s, 6 s     1,024 of 1,024    7 s, 2 s
``mws_scoreboard``                   704 of 704      21 s, 24 s   704 of 704        17 s, 4 s
``mws_pool``                         128 of 128      3 s, 3 s     128 of 128        3 s, 1 s
``mws_issue``                        223 of 223      25 s, 28 s   384 of 384        8 s, 2 s
``mws_opc``                          6,800 of 6,800  6 s, 6 s     13,560 of 13,560  15 s, 4 s
``mws_rf``                           2,048 of 2,048  3 s, 4 s     4,096 of 4,096    5 s, 2 s
``mws_dispatch``                     3,499 of 3,499  6 s, 7 s     5,192 of 5,192    11 s, 3 s
``mws_writeback``                    2,535 of 2,535  13 s, 16 s   4,988 of 4,988    27 s, 7 s
``mws_lifecycle``                    1,518 of 1,518  5 s, 6 s     1,518 of 1,518    5 s, 1 s
``mws_fault_queue``                  59 of 59        2 s, 2 s     59 of 59          2 s, 0 s
``mws_csr``                          37 of 37        2 s, 3 s     37 of 37          2 s, 1 s
``mws_glue``                         1,263 of 1,263  2 s, 2 s     1,993 of 1,993    2 s, 1 s
===================================  ==============  ===========  ================  ===========

With ``make equiv-rtl`` and ``make equiv-glue`` these proofs close the chain
from the current RTL to every routed block of both variants, link by link.

Each proof of ``make equiv-rtl``, ``make equiv-glue`` and ``make equiv-pnr``
is judged on its report (``tools/equiv_report.py``) as well as on its exit.
It fails on a missing or unreadable report, a port line of the reference that
cannot be read, an output bit or a macro or unit input pin not compared, a
compare point one-sided, open, broken or skipped, an unpaired register or a
dropped instance.

The global route netlist of the second whole layout of variant A (section 4)
was written from ``5_1_grt.odb``, before detailed route, which changes no
logic. It was proved equal to its flat synthesized netlist of the earlier RTL,
register by register with the 128 macros compared at their pins, with the
settings of ``make equiv-pnr``, in 35 min wall. The whole routed netlist of
variant A was not proved, because its detailed route did not finish.

6.4 Planted Faults
------------------

``make equiv-planted`` shows that the unit and glue proofs find a fault. It
turns the first AND2 cell of a copy of one synthesized module into an OR2
cell, a deliberate test bug on a copy, and proves the copy against the
unchanged module. The target fails unless the proof finds a difference. The
following table gives the runs on the current netlist of variant A.

==============================================================  ================================================
Run                                                             Outcome
==============================================================  ================================================
``make equiv-planted VARIANT=a``, cell ``_2175_`` of            Counterexample in frame 1 at the data pin of
``mws_fault_queue``                                             ``count[0]``, 2 s wall
``make equiv-planted VARIANT=a PLANTED_UNIT=mws_glue``, cell    Difference at the unit pin
``_22322_`` of the glue                                         ``u_core.u_issue.lsu_saturated``, 9 s wall
==============================================================  ================================================

An earlier copy of the whole variant B netlist with the AND gate that drives
``sfu_req_valid`` turned into an OR gate ended ``make equiv-rtl`` without an
answer (exit 2) after a budget of 1,200 s, so the proof of the whole netlist
has not been shown to find a fault.

7. Netlist Simulation
=====================

``make gls`` runs the smoke test (seeds 1 and 2) on the synthesized netlist of
each variant from unknown values, beside an RTL copy on the same inputs. A run
passes when all of the following hold:

* the simulator exits 0 and the testbench passes,
* no output bit of the netlist differs from a known RTL bit,
* all 11 control outputs (every valid and ready output, ``irq``,
  ``apb_pready`` and ``apb_pslverr``) are known from the first clock edge after
  reset is released.

The netlists of both synthesis runs of section 2.2, with the 13 units of the
core kept as modules, were run on the same RTL, and gave the same figures,
which the following table gives. Both variants pass both seeds, the two seeds
taking 72 s (A) and 104 s (B) wall on the netlists of the first run.
``make pnr`` ran both seeds again on the netlists of the run of section 3.6,
with the same figures. The
figures equal those of the netlists of release 1.1, except the known RTL bits
of seed 2 in variant A (479,054 against 478,798).

==================================================  ===================  =======================
Run (``make gls``)                                  Variant A            Variant B
==================================================  ===================  =======================
Result, seeds 1 and 2                               pass and pass        pass and pass
Cycles compared, seeds 1 and 2                      227 and 233          288 and 283
Known RTL output bits compared, seeds 1 and 2       463,039 and 479,054  1,204,176 and 1,014,824
Netlist output bits unknown before the first clock  3,329 of 3,372       4,956 of 5,000
Control outputs known at the end of reset           11 of 11             11 of 11
==================================================  ===================  =======================

The global route netlist of variant A from the earlier RTL (322,261 cells with
31,598 hold buffers) passed the same two runs, given to ``make gls`` as
``SYN_NETLIST``.

8. Not Run
==========

The following table lists what has not been run or made, with the reason.

==========================================  ==============================================
Item                                        Reason
==========================================  ==============================================
Wires between the blocks, a floorplan of    The block is laid out as separate units, so
the whole block and its GDS                 the timing between the units rests on the
                                            synthesis estimate
Whole layout of variant A to the end        Detailed route did not close (section 4)
Whole layout of variant B                   Laid out unit by unit only (section 4)
Proof or simulation of a whole routed       No whole layout finished detailed route
netlist
Byte comparison of the first two synthesis  The netlists of the first run were not kept
runs                                        (section 2.1)
``make equiv-planted`` on variant B         Run on the current netlist of variant A only
                                            (section 6.4)
A planted fault in the whole netlist        An earlier try on variant B ended without an
found by ``make equiv-rtl``                 answer after 1,200 s (section 6.4)
Flat synthesis and synthesis at the         Run on earlier RTL only (sections 2.4 and
balanced goal on the current RTL            2.5)
Layouts of the instruction buffer and       The second hold repair is set for both, and
fault queue with the hold repair of the     the flow alone was run on the netlists of
flow alone on the current netlists          release 1.1 only (section 3.7)
==========================================  ==============================================
