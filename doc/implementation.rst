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

The figures of sections 2.1 to 2.3, 3, 6.1, 6.2 and 7 were taken on the RTL
of release 1.0, by the make targets named with them. Sections 2.4, 2.5 and 4
give earlier runs on earlier RTL, as each of them states.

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
as modules of the netlist. On the RTL before the last scheduling changes, two
runs on the same tree gave the same netlist, byte for byte, in each variant.
That was not repeated on the RTL of release 1.0.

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
Cells, macros included                         306,307                 430,753
Flip-flops                                     46,496                  62,182
Area, of which 128 register file macros        76,680 um2, 35,224 um2  95,387 um2, 35,224 um2
Period by the layout estimate of synthesis     1,451 ps                1,519 ps
Worst slack, path report before buffering      +733.2 ps               +614.5 ps
Worst register-to-register slack, same report  +1,014.5 ps             +1,037.3 ps
=============================================  ======================  ======================

The path report has no failing end in any group. Its worst path runs from an
input into a unit, from the load response tag into the candidate order of the
pool in variant A and from the fetch response warp into the instruction
buffer heads in variant B. The longest estimated path runs from the write
targets of the write-back unit into the chain registers of the scoreboard in
variant A, and from the instruction buffer heads into the same registers in
variant B. Each run took about 25 minutes on 4 threads, the two variants side
by side (``SYN_THREADS=4``), with 4.1 GB and 5.5 GB of peak memory. The counters, the fetch request
outputs and the register file write mask failed in earlier runs and are now
driven from registers.

2.3 Results by Unit
-------------------

The following table gives the figures of each unit from the same runs, taken
from the cell report by module and the unit summary of ``make synth``. The
worst slack is that of the path report over the register, macro and output
ends of the unit. The outputs of the top have +748.7 ps (A) and +765.2 ps (B).

================================  =======  ============  ============  =============  =======  ============  ============  =============
Unit                              Cells A  Flip-flops A  Area A (um2)  Worst slack A  Cells B  Flip-flops B  Area B (um2)  Worst slack B
================================  =======  ============  ============  =============  =======  ============  ============  =============
``mws_fetch``                     8,368    1,239         1,088         +1,061.3 ps    8,772    1,294         1,173         +877.0 ps
``mws_ibuffer``                   23,247   6,656         3,472         +796.0 ps      24,196   6,656         3,550         +614.5 ps
``mws_predicate``                 27,247   4,608         3,728         +1,163.1 ps    34,542   4,608         4,654         +1,017.4 ps
``mws_scoreboard``                70,778   4,576         8,892         +765.7 ps      72,418   4,576         9,096         +800.1 ps
``mws_pool``                      11,223   848           1,296         +733.2 ps      6,491    592           754           +788.7 ps
``mws_issue``                     25,190   829           2,901         +1,308.8 ps    19,360   584           2,213         +1,363.1 ps
``mws_opc``                       34,212   6,752         5,075         +1,017.2 ps    92,623   13,537        13,719        +803.7 ps
``mws_rf``                        11,546   2,356         36,856        +763.5 ps      17,662   4,432         37,753        +1,122.9 ps
``mws_dispatch``                  22,097   4,963         3,477         +916.3 ps      35,831   6,591         5,435         +893.0 ps
``mws_writeback``                 46,109   9,413         6,509         +1,075.3 ps    89,428   14,390        13,163        +900.9 ps
``mws_lifecycle``                 18,876   3,101         2,553         +867.6 ps      18,872   3,101         2,563         +965.0 ps
``mws_fault_queue``               1,540    426           228           +1,453.1 ps    1,533    426           227           +1,483.1 ps
``mws_csr``                       3,330    729           476           +1,132.6 ps    6,391    1,395         904           +707.0 ps
Outside the units (``mws_glue``)  2,544    0             132                          2,634    0             184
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
turn. Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), except
in the runs that section 3.7 lists. Section 4 gives the reasons for laying out
the block unit by unit.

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
``mws_glue``      2,550           3,568           15 %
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

The cells outside the units (2,436 in variant A and 3,701 in B) sit in the top
module itself. Most are inverters and buffers on nets between units, the reset
buffers and the OR of the busy bits of the units. They are laid out as one more
block, ``mws_glue`` (``make pnr UNIT=mws_glue``), which ``syn/unit_netlist.py``
writes from the top module with the unit instances taken out. Every net bit
that links a glue cell to a unit or to a port of the top becomes a port of the
block, with the same port delays as a unit. The glue has no register, so its
ports keep the ideal clock.

``make equiv-glue`` proves the top module of the synthesized netlist equal to
a top module that holds the 13 units, as black boxes compared at their pins,
and one instance of this block, wired as ``syn/unit_netlist.py`` writes them
(section 6.2). The script stops if a cell of the top module is left outside
the glue or if two net names would collide.

3.6 Results
-----------

The following two tables give the figures of each block. Cells (without tap
and fill cells), die, utilization and wall time are from ``make pnr`` on 2
threads, on a machine shared with other jobs. The slacks, the router DRC count
and the routed nets are from ``make pnr-check``, and the proof of the routed
netlist is from ``make equiv-pnr``. The hold margin column gives the margin of
hold repair of each run (section 3.7). The wires between the blocks are not part of any
figure here.

The following table gives the blocks of variant A (``VARIANT=a``).

===================  ======  ============  =====  ===========  =================  ================  ===  ================  ========  =============  =============
Block                Cells   Die           Util.  Hold margin  Setup WC, BC (ps)  Hold WC, BC (ps)  DRC  Nets routed       Wall      ``pnr-check``  ``equiv-pnr``
===================  ======  ============  =====  ===========  =================  ================  ===  ================  ========  =============  =============
``mws_fetch``        10,444  56 x 56 um    47 %   20 ps        +299.0, +733.5     +50.9, +18.6      0    10,785 of 10,785  1.4 min   pass           equal
``mws_ibuffer``      34,267  97 x 97 um    51 %   5 ps         +786.7, +968.5     +35.0, +4.4       0    34,497 of 34,497  3.2 min   pass           equal
``mws_predicate``    32,859  100 x 100 um  45 %   20 ps        +749.4, +949.8     +68.0, +15.1      0    33,084 of 33,084  6.4 min   pass           equal
``mws_scoreboard``   72,096  147 x 147 um  42 %   20 ps        +433.0, +792.5     +86.9, +18.2      0    73,438 of 73,438  7.3 min   pass           equal
``mws_pool``         11,362  56 x 56 um    48 %   0 ps         +862.3, +1009.6    +23.1, +7.9       0    12,547 of 12,547  5.7 min   pass           equal
``mws_issue``        31,823  87 x 87 um    46 %   20 ps        +59.8, +606.4      +36.9, +19.3      0    37,962 of 37,962  8.1 min   pass           equal
``mws_opc``          57,180  124 x 124 um  48 %   20 ps        +500.4, +827.4     +30.1, +18.5      0    59,895 of 59,895  5.0 min   pass           equal
``mws_rf``           29,576  316 x 300 um  44 %   20 ps        +1371.8, +1684.1   +45.8, +12.4      0    39,962 of 39,962  10.8 min  pass           equal
``mws_dispatch``     44,918  162 x 162 um  21 %   20 ps        +444.4, +803.2     +42.4, +17.1      0    52,318 of 52,318  11.6 min  pass           equal
``mws_writeback``    69,839  131 x 131 um  53 %   20 ps        +981.5, +1062.0    +32.5, +18.7      0    71,558 of 71,558  9.4 min   pass           equal
``mws_lifecycle``    24,793  85 x 85 um    46 %   0 ps         +344.7, +756.8     +18.2, +7.6       0    26,418 of 26,418  7.8 min   pass           equal
``mws_fault_queue``  2,120   28 x 28 um    51 %   0 ps         +1518.2, +1790.5   +38.4, +7.3       0    2,176 of 2,176    2.1 min   pass           equal
``mws_csr``          4,740   38 x 38 um    51 %   20 ps        +734.1, +959.0     +45.0, +19.0      0    4,957 of 4,957    1.1 min   pass           equal
``mws_glue``         2,387   33 x 33 um    22 %   20 ps        +1063.9, +1108.8   +50.0, +50.0      0    3,629 of 3,629    1.2 min   pass           equal
===================  ======  ============  =====  ===========  =================  ================  ===  ================  ========  =============  =============

The following table gives the blocks of variant B (``VARIANT=b``).

===================  =======  ============  =====  ===========  =================  ================  ===  ==================  ========  =============  =============
Block                Cells    Die           Util.  Hold margin  Setup WC, BC (ps)  Hold WC, BC (ps)  DRC  Nets routed         Wall      ``pnr-check``  ``equiv-pnr``
===================  =======  ============  =====  ===========  =================  ================  ===  ==================  ========  =============  =============
``mws_fetch``        9,914    57 x 57 um    46 %   0 ps         +295.9, +728.7     +26.9, +8.1       0    10,322 of 10,322    5.9 min   pass           equal
``mws_ibuffer``      42,565   99 x 99 um    56 %   20 ps        +772.6, +967.9     +38.6, +16.6      0    42,804 of 42,804    5.8 min   pass           equal
``mws_predicate``    39,513   111 x 111 um  42 %   20 ps        +471.6, +827.2     +46.5, +16.5      0    39,779 of 39,779    11.3 min  pass           equal
``mws_scoreboard``   73,726   152 x 152 um  41 %   20 ps        +494.2, +828.2     +87.3, +17.1      0    75,238 of 75,238    9.9 min   pass           equal
``mws_pool``         6,482    43 x 43 um    48 %   0 ps         +890.8, +1023.5    +25.5, +7.2       0    7,152 of 7,152      3.7 min   pass           equal
``mws_issue``        24,853   78 x 78 um    44 %   0 ps         +119.9, +642.2     +47.4, +19.1      0    30,502 of 30,502    9.2 min   pass           equal
``mws_opc``          132,163  202 x 202 um  44 %   20 ps        +368.2, +734.7     +31.3, +17.9      0    137,614 of 137,614  15.5 min  pass           equal
``mws_rf``           47,076   316 x 300 um  46 %   20 ps        +1464.0, +1678.7   +30.0, +10.7      0    59,638 of 59,638    6.3 min   pass           equal
``mws_dispatch``     70,305   202 x 202 um  21 %   20 ps        +370.5, +765.5     +45.9, +17.4      0    84,351 of 84,351    6.9 min   pass           equal
``mws_writeback``    126,442  188 x 188 um  48 %   20 ps        +840.1, +1016.6    +21.2, +15.5      0    128,744 of 128,744  11.5 min  pass           equal
``mws_lifecycle``    25,039   85 x 85 um    47 %   0 ps         +319.8, +745.4     +33.9, +7.2       0    26,728 of 26,728    7.4 min   pass           equal
``mws_fault_queue``  2,126    28 x 28 um    51 %   0 ps         +1537.1, +1799.1   +29.9, +7.5       0    2,182 of 2,182      3.1 min   pass           equal
``mws_csr``          7,956    51 x 51 um    47 %   0 ps         +733.2, +959.5     +22.8, +7.2       0    8,181 of 8,181      5.0 min   pass           equal
``mws_glue``         3,230    45 x 45 um    15 %   20 ps        +1062.3, +1108.3   +50.0, +50.0      0    4,814 of 4,814      0.9 min   pass           equal
===================  =======  ============  =====  ===========  =================  ================  ===  ==================  ========  =============  =============

Every block of both variants reached the end of the flow and passes
``make pnr-check`` and ``make equiv-pnr``, with no router DRC violation, every
signal net routed and no negative setup or hold slack at WC and BC. The
tightest setup slack is that of ``mws_issue`` (+59.8 ps in A, +119.9 ps in B at
WC), on paths from the free flags of the collectors (``coll.free``) to the
issue outputs (``issue.taken``, ``issue.mask``, ``issue.stall``). Each such
path runs from a unit input to a unit output. The register file rows use the
macro placement of section 3.4.

3.7 Hold Margin
---------------

The blocks laid out before the 20 ps margin of ``syn/config.mk`` was set ran at
0 ps and were not laid out again.

The instruction buffer and the fault queue of variant A hold nearly every
register through a feedback mux. At 20 ps, hold repair stopped at its cap of
buffers (20 % of the cells) with those loops short of the margin, and BC hold
failed after detailed route by 1.07 ps (``mws_ibuffer``) and 0.1 ps
(``mws_fault_queue``). At 0 ps the instruction buffer failed by 0.32 ps. Both
were therefore laid out again with the margin given on the command line
(``HOLD_SLACK_MARGIN=5`` and ``HOLD_SLACK_MARGIN=0``), and both pass.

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

The following table gives the proofs of the netlists of section 2.2 on 3
threads (``EQUIV_THREADS=3``), with a budget of 5,400 s wall given on the
command line (``EQUIV_BUDGET=5400``) against the default of 3,600 s, because
the machine was shared with layout runs and simulations at a load average of
10 to 80. Both proofs ended within the default budget. They ran one after the
other.

==========================  ================  ================
Proof (``make equiv-rtl``)  Variant A         Variant B
==========================  ================  ================
Result                      equivalent        equivalent
Output bits compared        3,372 of 3,372    5,000 of 5,000
Macro pins compared         18,688 of 18,688  18,688 of 18,688
CPU time, wall time         1,601 s, 2,990 s  1,529 s, 1,886 s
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
Glue cells                    2,544               2,634
Output bits compared          3,372 of 3,372      5,000 of 5,000
Unit input pins compared      38,711 of 38,711    52,613 of 52,613
Wall time                     2 s                 2 s
============================  ==================  ==================

6.3 Routed Netlists
-------------------

``make equiv-pnr`` proves the routed netlist of each unit (``6_final.v``)
equal to the module of that unit in the synthesized netlist, and the routed
glue equal to the glue block, register by register, with the register file
macros compared at their pins. Every block of both variants is equal
(section 3.6). With ``make equiv-rtl`` and ``make equiv-glue`` this proves the
chain from the RTL to the routed blocks link by link.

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
following table gives the runs on the netlist of variant A.

==============================================================  ================================================
Run                                                             Outcome
==============================================================  ================================================
``make equiv-planted VARIANT=a``, cell ``_2136_`` of            Counterexample in frame 1 at the data pin of
``mws_fault_queue``                                             ``read_ptr[0]``, 1 s wall
``make equiv-planted VARIANT=a PLANTED_UNIT=mws_glue``, cell    Difference at the unit pin
``_22734_`` of the glue                                         ``u_core.u_issue.alu_saturated[0]``, 2 s wall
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
pass both seeds, and the figures equal those of the netlists of the earlier
RTL, whose changes the smoke test does not reach.

==================================================  ===================  =======================
Run (``make gls``)                                  Variant A            Variant B
==================================================  ===================  =======================
Result, seeds 1 and 2                               pass and pass        pass and pass
Cycles compared, seeds 1 and 2                      227 and 233          288 and 283
Known RTL output bits compared, seeds 1 and 2       463,039 and 478,798  1,204,176 and 1,014,824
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
==========================================  ==============================================
