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

The figures of sections 2.2, 2.3, 6.1, 6.2 and 7 were taken on the current
RTL, that of release 1.1 with the later changes to the park order of the
fetch unit and to the load tag reservation of the issue unit, by the make
targets named with them. Only the fetch and issue units were laid out again
from the netlists of that RTL. Section 3.6 states which blocks keep their
layouts from the netlists of release 1.1 or 1.0. Sections 3.7 and 6.4 give
runs on the netlists of release 1.1, and sections 2.4, 2.5 and 4 give earlier
runs on earlier RTL, as each of them states.

The following table lists the make targets behind the figures. None of them
runs in CI. The tools that run each step, and their versions, are listed in
the Malvasia-WS tool flow, section 1.

=====================================  ==================================================
Target                                 Step
=====================================  ==================================================
``make synth VARIANT=a``               Synthesis of one variant at the slow corner
``make pnr VARIANT=a UNIT=mws_fetch``  Layout of one unit, or of the glue between units
``make pnr-units VARIANT=a``           Layout of every unit and of the glue, in turn
``make pnr-check VARIANT=a``           Sign-off checks on the reports of every layout
``make equiv-rtl VARIANT=a``           Proof of the synthesized netlist against the RTL
``make equiv-pnr VARIANT=a``           Proof of each routed unit against its module
``make equiv VARIANT=a``               Both proofs, in turn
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
earlier RTL two runs gave the same netlist in each variant.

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
side on 3 threads each (``SYN_THREADS=3``), beside other jobs at a load
average of about 45 to 60, in 14.9 and 16.0 minutes, with 4.0 GB and 5.4 GB
of peak memory. The counters, the fetch request outputs and the register file
write mask failed in earlier runs and are now driven from registers.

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

The block is laid out unit by unit. Each of the 13 units that ``mws_core``
instantiates is held once in the synthesized netlist of each variant, under
its own name. ``make pnr VARIANT=a UNIT=mws_fetch`` takes the module of the
unit out of that netlist with ``syn/unit_netlist.py`` and lays it out with the
stock flow of OpenROAD-flow-scripts, from ``syn/config.mk`` and
``syn/mws.sdc``, at 3.0 ns with the WC and BC corners, in
``build/pnr/a/mws_fetch``. ``make pnr-units`` runs every unit and the glue in
turn. Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), and
two units get a second hold repair (section 3.7). Section 4 gives the reasons
for laying out the block unit by unit.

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
the others. The following table lists them with their port bits, as given in
``syn/config.mk``.

================  ==============  ==============  ===============
Block             Port bits (A)   Port bits (B)   Utilization set
================  ==============  ==============  ===============
``mws_dispatch``  12,793          21,364          14 %
``mws_glue``      1,143           2,782           15 %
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
and 3,702 in B in the current netlists. The glue blocks of section 3.6 were
laid out from the netlists of release 1.1, with 1,017 and 2,845 cells. Most
are inverters and buffers on nets between units, the reset buffers and the OR
of the busy bits of the units. They are laid out as one more block,
``mws_glue`` (``make pnr UNIT=mws_glue``), which ``syn/unit_netlist.py`` writes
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
constraints of section 3.2 and the hold margin of 20 ps. The netlist column
gives the netlist that the block was laid out from. The blocks marked current,
``mws_fetch`` and ``mws_issue`` of both variants, were laid out from the
netlists of section 2.2, because their RTL changed. The blocks marked release
1.1 keep their layouts from the netlists of release 1.1, and those marked
release 1.0 their layouts of release 1.0, because their RTL did not change
since. Their modules in the current netlists differ from those that they were
laid out from (section 2.3), and they were not laid out again, so their routed
netlists were proved against the netlists of their own release and not
against the current ones. This holds for the glue as well. The RTL of the top
module did not change, but its cells outside the units did (section 2.3).

Cells (without tap and fill cells), die, utilization and wall time are from
``make pnr`` on 2 threads (``PNR_CORES=2``). The current blocks were laid out
two at a time on the 8-core machine beside other jobs, at a load average of
45 to 55, those of release 1.1 one or two at a time at a load average of 5 to
58, and those of release 1.0 four at a time. The wall times of the current
blocks are those of the flow's stages, without the 1.0 to 1.4 minutes in
which ``syn/unit_netlist.py`` first reads the whole netlist. The slacks, the
router DRC count and the routed nets are from ``make pnr-check``, and the
proof of the routed netlist is from ``make equiv-pnr``. The wires between the
blocks are not part of any figure here.

The following table gives the blocks of variant A (``VARIANT=a``).

===================  ======  ============  =====  ===========  =================  ================  ===  ================  ========  =============  =============
Block                Cells   Die           Util.  Netlist      Setup WC, BC (ps)  Hold WC, BC (ps)  DRC  Nets routed       Wall      ``pnr-check``  ``equiv-pnr``
===================  ======  ============  =====  ===========  =================  ================  ===  ================  ========  =============  =============
``mws_fetch``        10,377  56 x 56 um    47 %   current      +298.1, +735.7     +45.4, +18.2      0    10,749 of 10,749  1.0 min   pass           equal
``mws_ibuffer``      40,926  97 x 97 um    58 %   release 1.1  +831.6, +991.3     +43.8, +16.7      0    41,156 of 41,156  4.6 min   pass           equal
``mws_predicate``    32,835  99 x 99 um    45 %   release 1.1  +707.8, +932.6     +48.9, +15.1      0    33,060 of 33,060  7.6 min   pass           equal
``mws_scoreboard``   76,430  154 x 154 um  40 %   release 1.1  +291.9, +718.6     +49.5, +18.7      0    77,772 of 77,772  7.7 min   pass           equal
``mws_pool``         14,613  62 x 62 um    47 %   release 1.1  +804.1, +981.9     +48.0, +19.7      0    15,862 of 15,862  1.4 min   pass           equal
``mws_issue``        32,950  89 x 89 um    47 %   current      +22.6, +579.5      +46.3, +20.2      0    39,087 of 39,087  4.0 min   pass           equal
``mws_opc``          57,371  124 x 124 um  48 %   release 1.1  +482.2, +813.0     +41.5, +16.1      0    60,086 of 60,086  5.3 min   pass           equal
``mws_rf``           30,840  316 x 300 um  44 %   release 1.0  +1355.4, +1710.6   +10.7, +11.1      0    41,098 of 41,098  18.4 min  pass           equal
``mws_dispatch``     46,888  162 x 162 um  22 %   release 1.0  +446.7, +811.2     +41.6, +13.9      0    54,288 of 54,288  7.8 min   pass           equal
``mws_writeback``    68,187  132 x 132 um  52 %   release 1.0  +930.7, +1037.4    +39.5, +16.2      0    69,906 of 69,906  5.0 min   pass           equal
``mws_lifecycle``    26,167  84 x 84 um    50 %   release 1.1  +317.3, +742.5     +41.4, +14.1      0    27,847 of 27,847  3.1 min   pass           equal
``mws_fault_queue``  2,606   28 x 28 um    57 %   release 1.1  +1497.9, +1780.4   +45.9, +19.3      0    2,662 of 2,662    2.6 min   pass           equal
``mws_csr``          4,767   38 x 38 um    52 %   release 1.1  +716.6, +950.0     +51.1, +18.6      0    4,984 of 4,984    1.5 min   pass           equal
``mws_glue``         1,216   25 x 25 um    22 %   release 1.1  +1063.1, +1109.2   +40.3, +20.6      0    1,770 of 1,770    0.8 min   pass           equal
===================  ======  ============  =====  ===========  =================  ================  ===  ================  ========  =============  =============

The following table gives the blocks of variant B (``VARIANT=b``).

===================  =======  ============  =====  ===========  =================  ================  ===  ==================  ========  =============  =============
Block                Cells    Die           Util.  Netlist      Setup WC, BC (ps)  Hold WC, BC (ps)  DRC  Nets routed         Wall      ``pnr-check``  ``equiv-pnr``
===================  =======  ============  =====  ===========  =================  ================  ===  ==================  ========  =============  =============
``mws_fetch``        10,234   57 x 57 um    47 %   current      +254.3, +710.5     +50.1, +19.3      0    10,686 of 10,686    1.0 min   pass           equal
``mws_ibuffer``      42,292   98 x 98 um    57 %   release 1.1  +787.4, +974.2     +43.4, +17.0      0    42,531 of 42,531    3.2 min   pass           equal
``mws_predicate``    40,095   112 x 112 um  42 %   release 1.0  +422.6, +813.0     +48.6, +17.3      0    40,361 of 40,361    12.6 min  pass           equal
``mws_scoreboard``   76,686   155 x 155 um  41 %   release 1.0  +386.8, +776.6     +44.7, +17.9      0    78,198 of 78,198    12.3 min  pass           equal
``mws_pool``         8,721    48 x 48 um    48 %   release 1.1  +801.5, +974.6     +51.9, +19.8      0    9,455 of 9,455      0.9 min   pass           equal
``mws_issue``        25,258   79 x 79 um    45 %   current      +117.5, +643.2     +50.8, +19.3      0    30,905 of 30,905    1.5 min   pass           equal
``mws_opc``          135,864  202 x 202 um  45 %   release 1.0  +404.8, +758.8     +31.2, +17.1      0    141,318 of 141,318  27.8 min  pass           equal
``mws_rf``           44,994   316 x 300 um  45 %   release 1.1  +1522.1, +1716.6   +2.8, +7.0        0    57,428 of 57,428    5.8 min   pass           equal
``mws_dispatch``     75,099   201 x 201 um  22 %   release 1.1  +364.5, +768.5     +39.3, +15.7      0    89,145 of 89,145    7.2 min   pass           equal
``mws_writeback``    122,036  185 x 185 um  48 %   release 1.0  +891.7, +1038.4    +37.2, +18.5      0    124,339 of 124,339  26.4 min  pass           equal
``mws_lifecycle``    26,894   84 x 84 um    50 %   release 1.1  +302.1, +733.3     +41.0, +16.5      0    28,623 of 28,623    8.9 min   pass           equal
``mws_fault_queue``  2,601    28 x 28 um    57 %   release 1.1  +1507.2, +1781.8   +57.1, +19.8      0    2,657 of 2,657      1.2 min   pass           equal
``mws_csr``          9,334    52 x 52 um    50 %   release 1.1  +711.9, +949.2     +48.7, +16.9      0    9,559 of 9,559      1.6 min   pass           equal
``mws_glue``         2,900    41 x 41 um    17 %   release 1.1  +1063.6, +1109.0   +29.9, +17.3      0    4,122 of 4,122      1.3 min   pass           equal
===================  =======  ============  =====  ===========  =================  ================  ===  ==================  ========  =============  =============

Every block of both variants reached the end of the flow and passed
``make pnr-check`` and ``make equiv-pnr`` in the run that laid it out, with no
router DRC violation, every signal net routed and no negative setup or hold
slack at WC and BC. Each current block was checked and proved on its own
(``make pnr-check UNIT=...``, ``make equiv-pnr UNIT=...``). The tightest setup
slack is that of ``mws_issue`` (+22.6 ps in A, +117.5 ps in B at WC), on paths
from the collector inputs (``coll.free`` in A, ``coll.holds_lsu`` in B) to the
issue outputs (``issue.stall`` and ``issue.mask``). Each such path runs from a
unit input to a unit output. The layouts of ``mws_issue`` of release 1.1 had
+66.8 ps (A) and +98.4 ps (B) there. The tightest hold slack is +2.8 ps, that
of ``mws_rf`` of variant B at WC (release 1.1), on a path from a write data
input (``rf.wr_data``) into a bank write register. The clock reaches that
register 36 ps after the register from which the port delays count (section
3.2). Hold repair reached its margin before route there, with no buffer cap in
the way. The register file rows use the macro placement of section 3.4.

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
second repair reaches the margin before global route in both units. In
variant B it added 7,067 buffers to the instruction buffer and 515 to the
fault queue, which end at +17.0 ps and +19.8 ps at BC.

4. Whole Layout of Variant A
============================

Before the unit method, variant A was laid out whole twice with ``make pnr``
(no ``UNIT``). Both runs took the RTL before the registered fetch request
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
Figure (``make pnr VARIANT=a``, second whole layout)  Value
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

``make pnr-check`` runs ``syn/check_layout.py`` over every unit of a variant,
or over ``UNIT`` alone. The following table lists the conditions on which it
fails a layout.

=================================  ================================================
Check                              Fails on
=================================  ================================================
Reports                            A missing report or report section
Timing                             Negative setup or hold slack at WC or BC
Routing                            A signal net not routed
Router DRC                         A violation left by the router, by the count
                                   of its log and of its report
Final DRC                          A violation found by a design rule check of the
                                   final layout (``syn/signoff.tcl``)
Clock                              A period other than 3.0 ns
Port delays                        A port without both a minimum and a maximum
                                   delay
Timing exceptions                  An exception that is not in the constraints
                                   with its reason
=================================  ================================================

The router leaves its DRC report empty when it ends clean. The check of the
final layout therefore writes its own count line, and a report without that
line fails.

6. Equivalence
==============

``make equiv`` proves the routed netlist equal to the RTL in two steps, the
synthesized netlist against the RTL (``make equiv-rtl``) and the routed
netlist of each unit against its module of the synthesized netlist
(``make equiv-pnr``). Together the two steps prove each routed unit against
the RTL.

6.1 Synthesized Netlist
-----------------------

``make equiv-rtl`` proves the netlist of ``make synth``, with the 13 units of
the core kept as modules, equal to the RTL. A pass needs exit 0 and a report
that compares every output bit of the RTL top and all 146 input pins of each of
the 128 register file macros, with no compare point one-sided, open or
skipped.

The following table gives the proofs of the netlists of section 2.2 on 2
threads (``EQUIV_THREADS=2``), with a budget of 5,400 s wall given on the
command line (``EQUIV_BUDGET=5400``) against the default of 3,600 s, because
the machine was shared with layout runs and simulations at a load average of
40 to 55. Both proofs ended within the default budget. The proof of variant B
was started 11 minutes after that of variant A.

==========================  ================  ================
Proof (``make equiv-rtl``)  Variant A         Variant B
==========================  ================  ================
Result                      equivalent        equivalent
Output bits compared        3,372 of 3,372    5,000 of 5,000
Macro pins compared         18,688 of 18,688  18,688 of 18,688
CPU time, wall time         662 s, 870 s      933 s, 673 s
==========================  ================  ================

6.2 Glue Block
--------------

``make equiv-glue`` proves the top module of the synthesized netlist against
the glue block and the 13 units as black boxes (section 3.5). The following
table gives the proofs on the netlists of section 2.2.

============================  ==================  ==================
Proof (``make equiv-glue``)   Variant A           Variant B
============================  ==================  ==================
Result                        equivalent          equivalent
Glue cells                    2,363               3,702
Output bits compared          3,372 of 3,372      5,000 of 5,000
Unit input pins compared      38,711 of 38,711    52,613 of 52,613
Wall time                     6 s                 5 s
============================  ==================  ==================

6.3 Routed Netlists
-------------------

``make equiv-pnr`` proves the routed netlist of each unit (``6_final.v``)
equal to the module of that unit in the synthesized netlist, and the routed
glue equal to the glue block, register by register, with the register file
macros compared at their pins. Every block of both variants is equal to the
module that it was laid out from (section 3.6). The following table gives the
proofs of the blocks marked current, each of them equivalent, on 2 threads.

===================================  ==========  ==========
Proof (``make equiv-pnr UNIT=...``)  Variant A   Variant B
===================================  ==========  ==========
``mws_fetch``, output bits compared  275 of 275  275 of 275
``mws_fetch``, CPU time, wall time   3 s, 7 s    4 s, 8 s
``mws_issue``, output bits compared  223 of 223  384 of 384
``mws_issue``, CPU time, wall time   17 s, 30 s  5 s, 11 s
===================================  ==========  ==========

With ``make equiv-rtl`` and ``make equiv-glue`` these proofs close the chain
from the current RTL to the routed fetch and issue units of both variants,
link by link. The blocks that keep their layouts of release 1.1 or 1.0 were
proved against the netlists of their own release, so their chain runs through
those netlists and the RTL of that release. No proof links them to the current
netlists, because they were not laid out again.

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
following table gives the runs on the netlist of variant A of release 1.1,
which were not made again on the current netlists.

==============================================================  ================================================
Run                                                             Outcome
==============================================================  ================================================
``make equiv-planted VARIANT=a``, cell ``_2105_`` of            Counterexample in frame 1 at the data pin of
``mws_fault_queue``                                             ``write_ptr[1]``, 4 s wall
``make equiv-planted VARIANT=a PLANTED_UNIT=mws_glue``, cell    Difference at the unit pin
``_20584_`` of the glue                                         ``u_core.u_issue.lsu_saturated``, 2 s wall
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

The netlists of section 2.2, with the 13 units of the core kept as modules,
were run on the same RTL. The following table gives the figures. Both variants
pass both seeds, the two seeds taking 72 s (A) and 104 s (B) wall. The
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
Proof of a whole routed netlist             No whole layout finished detailed route
Layout of the blocks marked release 1.1     Their RTL did not change, so they keep their
and 1.0 (section 3.6), the glue among       earlier layouts, although their modules
them, from the current netlists, and a      differ from those they were laid out from
proof of those routed blocks against the    (section 2.3)
current netlists
``make equiv-planted`` on the current       Run on the netlists of release 1.1 only
netlists                                    (section 6.4)
Runs of section 3.7 on the current          The instruction buffer and fault queue were
netlists                                    not laid out again
==========================================  ==============================================
