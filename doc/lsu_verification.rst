===============================
Malvasia-LSU Verification Plan
===============================

1. Testbench
============

Malvasia-LSU is verified at its top level by one SystemVerilog testbench
(module ``lsu_tb``) that drives every port of ``mws_lsu_top``. The testbench
and the reference model were written from the Malvasia-LSU Interface
Specification and the port list of the top, by engineers who did not read the
RTL. Expected values come from a C reference model over DPI, never from the
design. The bank scheduler, the hardest unit of the shared path, also has a
unit testbench with a model of its own.

The following table lists the testbench components.

===========================  ====================================================
Component                    Role
===========================  ====================================================
``mws_lsu_tb_core``          Drives the request port from the generator or from
                             directed code, picks a free tag for each load,
                             holds valid and payload until the take, and drives
                             ``lsu_rsp_ready`` with random stretches low.
``mws_lsu_tb_axi``           AXI subordinate with its own word memory. Holds off
                             each channel at random, performs each access at a
                             random cycle between its address and its response,
                             reorders R, orders B against R freely, answers
                             poisoned lines with SLVERR or DECERR, and injects
                             stray R and B on demand, also in exact cycles. A
                             fixed-latency mode serves the performance tests.
                             It checks the AXI rules it sees.
``mws_lsu_tb_apb_bus``       APB requester, with access phases placed in chosen
                             cycles.
``mws_lsu_dpi_pkg``          Imports of the reference model and generator.
``lsu_tb``                   Clock, reset, watchdogs, window and counter
                             shadows, response and idle checks, the tests and
                             the ``PERF`` lines.
===========================  ====================================================

Words of global memory that no request has written read as a hash of their
address, and the model learns each word the first time a request names it.
Shared memory is filled by stores before random traffic reads it, because its
contents are undefined at power-up. A run fails on a mismatch, on an
assertion of a bound checker, on a port rule broken, or when its cycle
watchdog or its no-progress watchdog expires, so a hang is a failure.

2. Reference Model
==================

The reference model (``dv/lsu/model``) is transaction level. It holds word
arrays for shared memory (8192 words, each with a known flag) and for global
memory (sparse), applies each request in the order taken with the window that
applies to it, and records the expected data, the known lanes and the error
flag of each load. Every response is compared with that record, and each
load must be answered exactly once. A reset makes every shared word written by
a store since the last cycle with ``idle`` high unknown, because such a store
may or may not have been performed. The testbench then copies its AXI memory
into the model. The model also keeps the write-error count and the first
failing line, warp and PC.

The random generator belongs to the model. It draws whole instructions from
seven profiles (mixed, global single line, global distinct lines, shared
conflict-free, shared 16-way conflict, hazard-heavy and load-heavy), with
global lines from a small pool so that loads and stores meet on lines, and
negative immediates so that addresses wrap.

``make test`` first runs the model self-test (``model-selftest-lsu``). It
checks hand-computed cases of each address and window rule, duplicate lanes,
zero masks, poisoned lines, the error log, reset and tag reuse, and then feeds
random traffic of every profile through the model with planted wrong lanes,
wrong error flags and responses for free tags, each of which must be
reported.

3. Tests
========

Each test runs on fixed seeds, listed with its run options in
``dv/lsu/tb/tests.txt``. Every run has backpressure on the response port, and
the random and directed tests also hold off every AXI channel unless they
measure a figure. The following table lists the tests.

============================  ===================================================
Test                          What it covers
============================  ===================================================
``smoke``                     A few loads and stores of each kind.
``random_mix``                Profile mixed, 8000 instructions, lines poisoned in
                              the middle third, six seeds.
``random_load_heavy``         Load-heavy profile, three seeds.
``one_line_all_lanes``        All 16 lanes in one line, loads and stores.
``distinct_lines_16``         16 lanes in 16 lines.
``broadcast``                 Lanes on one shared word.
``bank_conflict_16``          16 lanes on one bank in 16 rows.
``mixed_shared_global``       Instructions with shared and global lanes.
``store_load_two_warps``      Store then load of one line from two warps (read
                              after write).
``write_after_read``          Load then store of one line.
``read_tables_full``          64 reads and 16 writes outstanding.
``tag_reuse``                 A tag reused in the cycle after its response.
``window_change``             ``SMEM_BASE`` written while a mixed request waits
                              behind a 16-way conflict, and in the cycle of a
                              take (review case LSU-3).
``mixed_complete_meet``       The shared part and the last R of one load
                              complete in one cycle, counted and required
                              (review case LSU-1).
``stray_responses``           Stray R and B while AR and AW are held off (review
                              case LSU-4).
``read_error``                SLVERR and DECERR on loads.
``write_error``               SLVERR and DECERR on stores, the sticky bit, the
                              log, the count and ``irq``.
``zero_mask``                 Loads and stores with a zero mask.
``apb_regs``                  Every register, reset values, PSLVERR cases,
                              counters with freeze and clear, and the hold.
``reset_mid``                 Reset in mid-traffic, then a request and an APB
                              access in the first cycle after it.
``random_init``               Random start state of the block, then reset.
``idle_output``               ``idle`` through takes, responses and B.
``perf_targets``              The figures of section 5.6 of the specification.
``latency_contention``        Ten shared and ten global loads completing
                              together (review case LSU-5).
``review_*``                  The seven tests of the as-built review cases
                              LSU-6 to LSU-14 (Malvasia-WS and Malvasia-LSU
                              Design Review, section 4).
``model_stray_r_after_r``,    A stray R or B in the cycle after the real one,
``model_stray_b_after_b``     the counterexamples of the protocol models
                              (review cases LSU-15 and LSU-16).
``completion_queue_full``     All 32 tags completed behind a response port held
                              low, with global, zero-mask and shared loads, then
                              drained with and without backpressure.
``unit:lsu_bank_sched``       Bank scheduler unit testbench: directed and random
                              parts against its own pass model, with a reset in
                              a 16-pass part.
============================  ===================================================

4. Checkers
===========

Each unit has a bound checker in ``rtl/lsu/checkers`` whose concurrent
assertions run in every test. They hold the core and AXI handshake rules, the
hazard rules (no AR for a line with a write in the queue, no AW for a line
with a read in the table), read ID ownership, R taken only for issued
entries, each queue's count and order, the one completion of each load, the
APB rules and the counter and interrupt formulas. The Malvasia-LSU
Microarchitecture lists the assertions of each checker. A checker disables
itself in a reset cycle and in the first edge after one, because
``disable iff`` reads ``rst_n`` unsampled.

5. Protocol Models
==================

The ordering protocol was model-checked in two Murphi models (``make model``,
outside CI, with rumur). The message model passed before the line tracker and
the load assembly were written, and the cycle model was finished while they
were being written. Section 11 of the Malvasia-LSU Interface Specification
gives the models, their sizes, what they check and what they leave out, and
section 4.4 of the Malvasia-WS and Malvasia-LSU Design Review their
counterexamples.

6. Performance Measurement
==========================

The testbench counts cycles between a take and its response, between a take
and its AR or AW, and between the last R of a load and its response, and
prints them as ``PERF`` lines. ``perf_targets`` runs each shape with a
fixed-latency AXI and ready high, and fails when a figure misses its target.

7. Results
==========

The figures below were measured by ``make test BLOCK=lsu``, seed 1. All 74
runs of the list pass, 71 top-level runs and 3 of the unit testbench. The
following table
gives the figures of section 5.6 of the specification.

=============================================  ===========  ==========
Figure (``perf_targets``)                      Target       Measured
=============================================  ===========  ==========
Global, all lanes in one line                  1 cycle      1.00
Shared, conflict-free                          1 cycle      1.00
Global, *k* = 2, 4, 8, 16 lines                *k* cycles   *k*
Shared, *k* = 2, 4, 8, 16 rows in one bank     *k* cycles   *k*
Mixed, 1 to 8 lines with 1 to 8 rows           Larger + 1   Larger
Shared load, take to response valid            6 cycles     6
Take to AR or AW valid                         4 cycles     4
Last R to response valid                       2 cycles     2
=============================================  ===========  ==========

Under contention (``latency_contention``, ten shared and ten global loads
completing together) the worst shared take-to-response was 15 cycles and the
worst last-R-to-response 12 cycles. ``review_throughput_latency`` measured
0.683 loads per cycle at an R latency of 40 cycles against 32 / 47 = 0.681,
and 0.485 store lines per cycle at a B latency of 30 cycles against
16 / 33 = 0.485, and one per cycle at 25 and 13 cycles.

7.1 Mutants
-----------

The 30 rows of ``dv/mutants/lsu_mutants.tsv`` were drawn by
``make mutants-draw BLOCK=lsu`` across the eight units, 15 in control logic
and 15 in data, and committed before any run. They are deliberate test
faults, each applied to a scratch copy. ``make mutants BLOCK=lsu`` killed 27.
m018 (the default of the counter word, seen only for a counter index that the
decode never selects), m022 and m023 (the default of the lane-pair matrices
above their diagonal, which no consumer reads) survived. ``make mutants-prove
BLOCK=lsu`` proves all three equivalent with eqy: m018 at the register unit
with its buses as plain ports (``proofs/lsu_m018.eqy``, by PDR, 33 s), and
m022 and m023 at the request stage with the matrix bits that no consumer
reads tied low (``proofs/mws_lsu_request_masked.sv``, 141 s and 260 s). The
same proofs pass on an unmutated copy and fail on copies with a planted
change in a bit that is read, which were run once outside the repository. No
row is waived, and the rows of every unit run in CI.

7.2 Coverage
------------

Line and branch coverage is measured by ``make coverage BLOCK=lsu`` with
Verilator, on the first seed of every test and with the bound checkers on.
The covered files are the units under ``rtl/lsu/core`` and ``rtl/lsu/ram``.
The target fails when the lines or the branches are below 90 % or when a
cover point of the plan was never hit. The following table gives the figures
of 34 passing runs. No code is excluded.

======================  ===========  ==========
Unit                    Lines        Branches
======================  ===========  ==========
``mws_lsu_request``     78 / 78      22 / 22
``mws_lsu_bank_sched``  37 / 37      12 / 12
``mws_lsu_smem_bank``   2 / 2        2 / 2
``mws_lsu_smem``        28 / 28      8 / 8
``mws_lsu_coalescer``   60 / 60      10 / 10
``mws_lsu_tracker``     59 / 59      28 / 28
``mws_lsu_axi``         51 / 51      25 / 25
``mws_lsu_assembly``    73 / 73      28 / 28
``mws_lsu_csr``         118 / 118    50 / 50
Total                   100 %        100 %
======================  ===========  ==========

The cover points belong to the cover monitor ``mws_lsu_tb_cover``, which
judges them at the ports from its own record of takes, addresses, responses
and register writes, with the timing of section 5.5 of the Malvasia-LSU
Interface Specification. A zero-mask load is taken to complete in the cycle
after its take, which the specification does not state, so the monitor fails
a run in which a zero-mask load alone is presented other than two cycles
after its take. It also fails a run in which its verdict on a stray R or B
differs from that of the AXI subordinate. A point on the cycle of a
completion is judged only when every request since the block was last idle
was taken with ``lsu_req_ready`` high in every cycle, because only then is
the shared timing fixed.

The following table lists the cover points of the meetings of section 6.3 of
the specification, with their hits in the run above.

=====================================  =======  ==============================================
Cover point                            Hits     Judged when
=====================================  =======  ==============================================
``c_store_lanes_one_word_shared``      3545     Two lanes of a store name one shared word.
``c_store_lanes_one_word_global``      11160    Two lanes of a store name one global word.
``c_load_lanes_one_word_shared``       5105     Two lanes of a load name one shared word.
``c_load_lanes_one_word_global``       12613    Two lanes of a load name one global word.
``c_bank_rows``                        8656     A shared part needs more than one pass.
``c_shared_load_after_store``          51       A shared load of a word is taken at most two
                                                cycles after a store to it.
``c_load_after_store_line``            4327     A load is taken for a line with a store line
                                                not yet answered by B.
``c_store_after_load_line``            3674     A store is taken for a line with a read not
                                                yet answered by R.
``c_two_reads_one_line``               10277    AR is raised for a line already being read.
``c_reads_reordered``                  3589     The R of the later of two reads of a line
                                                comes first.
``c_two_writes_one_line``              2640     AW is raised for a line already being
                                                written.
``c_mixed_parts_one_cycle``            23       The shared part and the last R of one load
                                                complete in one cycle.
``c_completions_one_cycle``            91       Loads of two tags complete in one cycle.
``c_three_completions``                8        A zero-mask load, a shared part and an R
                                                complete in one cycle.
``c_completion_at_response``           8578     A load completes in the cycle of another
                                                tag's response.
``c_entry_reused_at_free``             14224    AR of an ID is raised three cycles after
                                                its R.
``c_held_load_after_b``                2613     A load taken before a B raises AR for that
                                                line three cycles after the B.
``c_tag_reused_next_cycle``            8127     A tag is taken in the cycle after its
                                                response.
``c_window_write_at_take``             33       ``CTRL`` or ``SMEM_BASE`` is written in the
                                                cycle of a take.
``c_w1c_meets_first_error``            1        A failing B is applied in the cycle of a
                                                W1C of ``WRITE_ERR``, which reads 0.
``c_w1c_meets_later_error``            2        The same, with ``WRITE_ERR`` reading 1.
``c_stray_r_unissued``                 14       R for an ID with no read issued.
``c_stray_b_none``                     22       B with no write issued.
=====================================  =======  ==============================================

The following table lists the cover points of the full tables and queues and
of the errors of section 8 of the specification. A queue of the request stage
is judged full when ``lsu_req_ready`` is low and only its path has been used
since the block was last idle. A load with a tag still outstanding is not
allowed, so it has no cover point.

=====================================  =======  ==============================================
Cover point                            Hits     Judged when
=====================================  =======  ==============================================
``c_read_table_full``                  2430     64 reads between AR valid and R.
``c_write_queue_full``                 12948    16 writes between AW valid and B.
``c_tags_full``                        3489     32 loads outstanding.
``c_completion_queue_full``            1569     32 completed loads not yet answered.
``c_shared_queue_full``                1340     Shared queue full.
``c_global_queue_full``                17894    Global queue full.
``c_read_slverr``                      1853     R of a read with SLVERR.
``c_read_decerr``                      579      R of a read with DECERR.
``c_write_slverr``                     885      B of a write with SLVERR.
``c_write_decerr``                     172      B of a write with DECERR.
``c_error_response``                   1504     Response with ``lsu_rsp_error`` high.
``c_stray_r_with_ar``                  12       R in the cycle in which its AR transfers.
``c_stray_r_repeat``                   16       R with the ID of the R of the cycle before.
``c_stray_b_id``                       16       B with an ID other than 0.
``c_stray_b_with_aw``                  8        B in the cycle of the only AW.
``c_stray_failing_code``               41       Stray R or B with SLVERR or DECERR.
``c_zero_mask_load``                   627      Load with a zero mask.
``c_zero_mask_store``                  338      Store with a zero mask.
``c_apb_unmapped``                     24       APB access to an unmapped address.
``c_apb_read_only``                    22       APB write to a read-only register.
``c_apb_partial_strobe``               45       APB write with partial strobes.
``c_irq_write_error``                  191325   ``irq`` high from ``WRITE_ERR``.
``c_irq_proto_error``                  1549     ``irq`` high from ``PROTO_ERR``.
=====================================  =======  ==============================================

The Verilator build took 203 s and the whole target 5 min 8 s with two jobs.
In a ``make coverage`` of both blocks the build overlaps those of the two
variants of Malvasia-WS.

8. Joint Test with Malvasia-WS
==============================

The top-level testbench of Malvasia-WS runs ``mws_lsu_top`` with its bound
checkers in place of its LSU model, in both variants, against an AXI
subordinate over the core model's memory (Malvasia-WS Verification Plan,
section 10). The testbench sets ``SMEM_BASE`` and ``CTRL`` after every reset,
fills the window through the request port before the core runs, and requires
``irq`` to stay low. Each AR, AW and W is checked against the lines of the
takes, in the order of their lowest lane. A read fails on AXI when a lane of
its own load names a poisoned word of its line, so load errors match the
core's model lane for lane.

``joint_loads`` measured 300 cycles from request transfer to response transfer
for every global load with an AXI latency of 294 cycles, which settles review
case LSU-2. The request and response payloads pass unchanged, with unknown
values in their don't-care bits, and the bound checkers judge only the bits
that the specifications define.

9. Formal Proofs
================

``make formal`` runs the SymbiYosys proofs of Malvasia-LSU beside those of
Malvasia-WS, and ``make formal BLOCK=lsu`` runs them alone. Each task is one
sby call and passes only when its status file reads PASS. A harness drives its
units with free inputs, constrained only by the protocol of their interfaces,
keeps a shadow model of what the units must do, and states each property as an
immediate assertion. The same properties run as concurrent assertions in the
bound checkers in every test. Each proof also has a cover task that reaches the
cases named below.

The units are built at full size from the package. To keep the solver time
within CI, the harnesses use only part of each table, as the following table
gives. The bank scheduler proof is a complete k-induction. The other two are
bounded and hold only up to the stated depth from reset.

=============  ==============================  =============================  ========================
Proof          Units                           Part in use                    Engine
=============  ==============================  =============================  ========================
``lsutrack``   ``mws_lsu_tracker``,            read IDs 0 to 3, at most 4     BMC, depth 8 (yices)
               ``mws_lsu_axi``                 unacknowledged writes
``lsuasm``     ``mws_lsu_assembly``            tags 0 to 3, all 32 queue      BMC, depth 8 (yices)
                                               slots
``lsusched``   ``mws_lsu_bank_sched``          lanes 0 to 5, all 16 banks     k-induction, depth 1
                                               and 512 rows                   (yices)
=============  ==============================  =============================  ========================

k-induction was tried on the line tracker and the load assembly with the
shadow tied to the unit's registers. At full size the induction step had not
closed after ten minutes with bitwuzla, and at the sizes above it had not
closed after three minutes with yices. The bank scheduler step closes in
seconds with six lanes and had not closed after two minutes with eight.

9.1 Line Tracker and AXI Manager
--------------------------------

The two units are proved together at the AXI port. The subordinate is free, so
R and B may come for any ID in any cycle, including stray ones. The shadow
follows each read ID from its AR load to its AR transfer, to the first R that
names it after that transfer, and to the cycle in which the tracker applies
that R. It keeps the unacknowledged writes oldest first, each from its AW load
to the B that answers it, and a B answers only a write whose AW transferred in
an earlier cycle. One watched line (any line, fixed per proof) is followed
through both.

The proof shows the hazard rule for the watched line: no AR is loaded or
transferred while a write of the line is unacknowledged, and no AW is loaded
or transferred while a read of the line is loaded or sent and not yet
answered. It shows read ID ownership: an ID is loaded only when free and
transferred on AR only once per load, an R is taken exactly when its ID is
outstanding, every other R and every unanswerable B is flagged as stray, and
an ID is freed only in the cycle after the R that answered it. The valid bit
of each read entry equals the shadow, so every outstanding read is freed
exactly once. The covers reach a hazard stall of each kind, a stray R for an
ID whose R is being applied, and a stray B while writes are outstanding.

9.2 Load Assembly
-----------------

The core opens a load only on a free tag. Lines are issued only for an open
load whose last line is not yet issued, at most 16 of them, an R comes only
for a load with a line outstanding, and shared passes only for an open load
whose shared part has not ended. The response port has free backpressure. The
shadow keeps, for each load, its outstanding lines, its last-line flag and its
shared-done flag, and marks the load done in the cycle in which the last of
these completes. A done load is given a queue slot in the order zero-mask
open, shared part, R.

The proof shows that a response is valid exactly when a done load is waiting,
that the response names a done load whose lines and shared part have all
ended, and that its tag is free afterwards, so no load is answered twice.
Every done load holds exactly one slot between head and tail, so it is
answered within as many responses. The covers reach three completions in one
cycle, a shared part and the last R of one load ending together, and a pop
meeting pushes.

9.3 Bank Scheduler
------------------

The queue head holds until it is popped, and its lane-pair matrices agree with
its bank and row fields for active lanes. The shadow keeps the lanes served so
far for the head and the lanes of its previous pass, read from the pass
register. The proof shows that every pass serves at least one lane, only lanes
of the head and none served before, and that the last pass leaves no lane of
the head unserved, so every active lane is served exactly once. Each pass
serves one whole row of every bank that still has lanes, and each lane it
serves has a lane of its own bank in the previous pass. Lanes of one bank
served in different passes are on different rows, so following the banks back
from the last pass finds a bank with at least as many rows as the head took
passes. The count itself is checked in simulation (``a_pass_rows``), because
the solver does not prove it in reasonable time. The covers reach a head of
six passes and one of six lanes in one pass.

9.4 Checker Assertions
----------------------

The following table lists the concurrent assertions that carry these
properties into every test.

================================  =================================================
Checker                           Assertions
================================  =================================================
``mws_lsu_axi_checker``           ``a_ar_hazard``, ``a_ar_sent_hazard``,
                                  ``a_aw_hazard``, ``a_aw_sent_hazard``,
                                  ``a_id_load_free``, ``a_id_sent_once``,
                                  ``a_id_r_owned``, ``a_id_freed_once``,
                                  ``a_id_issued``, ``a_b_owned``
``mws_lsu_tracker_checker``       ``a_read_after_write``, ``a_write_after_read``,
                                  ``a_r_frees``, ``a_entry_kept``
``mws_lsu_assembly_checker``      ``a_rsp_parts_done``, ``a_done_queued``,
                                  ``a_queued_done``, ``a_rsp_pushed``,
                                  ``a_rsp_count``
``mws_lsu_bank_sched_checker``    ``a_lane_once``, ``a_lane_all``, ``a_pass_rows``
================================  =================================================

9.5 Planted Faults
------------------

``make formal-planted`` applies each fault below to a scratch copy of its unit
and runs the named proof on it, and fails unless every such proof fails. The
induction of ``lsusched`` runs there as a bounded check of 12 cycles, and the
two bounded proofs keep their depth. The following table gives the faults and
their outcomes.

==============  ==============================================  ============================
Proof           Fault                                           Outcome
==============  ==============================================  ============================
``lsutrack``    A load line ignores the write queue in the      Fails at step 2, AR loaded
                hazard check.                                   for the watched line while
                                                                its write is unacknowledged.
``lsutrack``    A repeated R is taken in the cycle after the    Fails at step 4, an R for
                real one.                                       an answered ID is taken.
``lsuasm``      A load completes before its shared part has     Fails at step 3, queue count
                ended.                                          and pushed flag differ from
                                                                the shadow.
``lsusched``    Lanes on the word of the lowest lane wait for   Fails at step 2, a row is
                a later pass.                                   split over two passes.
==============  ==============================================  ============================

9.6 Results
-----------

``make formal BLOCK=lsu FORMAL_JOBS=2`` passed all six tasks in 2 minutes 51
seconds on the shared 8-core machine. The longest tasks were the load
assembly BMC (132 s) and the line tracker BMC (100 s), and the bank scheduler
induction took 44 s. A run on four jobs was not measured, and it cannot take
less than the longest task. ``make formal-planted BLOCK=lsu`` caught all four
faults, each in 18 s or less.

10. Not Run
===========

Synthesis, layout, equivalence and netlist simulation of the LSU are given in
the Malvasia-LSU Synthesis and Layout Report. The protocol models of section
11 of the Malvasia-LSU Interface Specification run with ``make model``,
outside CI. A layout of the whole block, and therefore a simulation of a whole
routed netlist, has not been made.
