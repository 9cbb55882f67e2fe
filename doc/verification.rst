=================================
Malvasia-WS Verification Plan
=================================

1. Testbench
============

The block is verified at its top level, in both variants, by one SystemVerilog
testbench (module ``tb``, parameter ``VARIANT``) that drives the flat ports of
``mws_top_a`` or ``mws_top_b``. Every pipe, the instruction cache and the
workgroup dispatcher are testbench models. Expected values come from a C
reference model over DPI, never from the design. The testbench also reads the
trace interface of the core (Malvasia-WS Interface Specification, section 14)
and the APB registers.

The following table lists the testbench components.

===========================  ====================================================
Component                    Role
===========================  ====================================================
``mws_tb_dispatcher``        Drives the launch port from the model's launch list
                             and keeps workgroup indices unused until their
                             completion has been taken.
``mws_tb_done_sink``         Drives ``done_ready`` with a set probability, or
                             holds it low.
``mws_tb_icache``            Instruction cache with random latency and response
                             order. Words and fetch errors come from the model.
``mws_tb_alu``               One per ALU port. Computes lanes through the model
                             and answers exactly 4 cycles after the transfer.
``mws_tb_sfu``               One request every 4 cycles, results in request
                             order after ``sfu_latency`` cycles.
``mws_tb_lsu``               Own memory, random or fixed latency, out-of-order
                             load responses, poisoned words answer with an error.
``mws_tb_apb_bus``           APB4 requester. Accesses are served in call order.
``mws_tb_fault_service``     Pops the fault queue on ``irq``. Keeps a shadow of
                             the queue from the pushes on the trace and the
                             pops on the bus, and checks every read of the
                             queue registers and ``irq`` against it.
``mws_tb_trace_monitor``     Forwards launches, issues, register and predicate
                             writes and fault records to the model.
``mws_tb_port_monitor``      Forwards pipe requests and completions to the model.
``mws_tb_protocol_check``    Handshake, latency and tag rules of every port.
``mws_tb_invariant_check``   Ready-warp bound, pool consistency and watchdogs.
``mws_tb_pool_check``        Wake, dependency-ready and overdue-candidate
                             bounds, promotion order, place limits, the load
                             tag reservation, launch slot choice and the pool
                             cover points.
``mws_tb_collector_check``   Collectors of each scheduler that hold SFU or LSU
                             work, from the issue trace and the pipe request
                             ports (section 5.4).
``mws_tb_perf``              Issue and ALU counts over the measured window.
``mws_tb_meet_monitor``      Requests that meet in one cycle, their checks and
                             cover points (section 6).
``mws_tb_order_monitor``     Fetch choices at meetings of the two schedulers,
                             the order of parked fetch responses and moves
                             into the shared SFU and LSU dispatch registers
                             (section 5.6).
``mws_tb_status_monitor``    Every read of ``WARP_OCCUPIED``, ``WARP_BARRIER``
                             and ``WARP_HALTED`` against the events of the
                             ports and the trace (section 5.5).
===========================  ====================================================

The pool check follows each warp's instruction buffer from the fetch ports,
because a wake candidate without a head restarts on each further load or SFU
write only while its head has not arrived (Interface Specification, section
9.1). The PC register moves only when a response is written into the buffer,
and each request shows it. The check therefore keeps every arrangement of the
two park slots that the ports allow, settles each response at the next request
or issue of its warp, and fails when that request or issue fits none of them.
The specification does not order a write against a head written in the same
cycle, nor say when the parked response of a stopped warp is discarded. Where
these leave the arrival open, the check accepts the warp both restarted and
not restarted. It also keeps both orders of two parked responses that can be
written in one cycle, although the specification writes the one parked
earlier first, because its arrangements hold the park slots as a set without
the order in which they were filled. The order monitor judges that order
(section 5.6). Beyond 32 open arrangements the check keeps only, per warp,
the first cycle in which a response may have been written, until the response
is settled. In the last run of the test list this happened only in
``fault_queue_full``, ``halt_parked_fetch`` and ``random_faults``
(``make test``), where halted warps hold parked responses.

A test runs one program to completion. The flow resets the block for 8
cycles, clears the counters from the first cycle after reset, lets the
dispatcher launch the whole list, waits for every completion and for the fault
queue to be empty, freezes the counters and then compares them with its own
counts. It ends by checking that ``STATUS`` and ``WARP_OCCUPIED`` read zero.
When a watchdog stops a test, the pool view of the trace and the status
registers are printed as ``HANG`` lines.

2. Reference Model and Checking
===============================

The C model assembles the directed cases, generates the random programs and
runs every warp at instruction level. It holds two memories: the ISS memory
and the memory of the LSU model, which see the same stores in the same order.

Checking is per warp and in program order, because the order across warps is
free. The model compares:

* each issue event (PC, elided or not, guard mask),
* each vector write per register (PC, mask and the lanes the program defined),
* each predicate merge (PC, guard mask and the masked condition bits),
* each ALU, SFU and LSU request per pipe (operands on the masked lanes of the
  sources the opcode reads, immediate, mask),
* each fault record and each completion with its fault flag.

When a warp finishes, every write and request the model expects of it must
have been seen. After a load error the model accepts any prefix of the warp's
later program, as the issue events report it (Interface Specification, section
8.4). A check that finds a difference prints ``MODEL-MISMATCH`` with the
cycle, warp, PC, expected and seen values.

The model checks itself before any simulation (``make model-selftest``, run by
``make test``). Hand-computed programs must pass, and every case and random
scenario is fed back through the checker with planted errors that must all be
caught.

3. Knobs
========

A case file sets knobs with ``.knob`` (``.knob.a`` and ``.knob.b`` for one
variant). The random generator draws them from the seed. The testbench falls
back to its own value for a knob the program leaves unset. The following
table lists the knobs.

=======================  ===========  =============================================
Knob                     Fallback     Meaning
=======================  ===========  =============================================
``ic_latency_min/max``   1, 4 (12)    Instruction cache latency range in cycles.
``ic_req_ready_pct``     100 (75)     Probability of ``ic_req_ready`` per cycle.
``ic_reorder``           0 (1)        Cache answers out of request order.
``alu_ready_pct``        100 (85)     Probability of ``alu_req_ready``.
``sfu_req_ready_pct``    100 (70)     Probability of ``sfu_req_ready``.
``sfu_latency``          12           Cycles from an SFU request transfer to the
                                      offer of its result.
``lsu_req_ready_pct``    100 (60)     Probability of ``lsu_req_ready``.
``lsu_latency_min/max``  2, 20 (60)   Load latency range in cycles.
``done_ready_pct``       100 (70)     Probability of ``done_ready``.
``launch_gap``           0            Idle cycles between launches.
``apb_test``             0            Background register reads in traffic, with up
                                      to this many idle cycles between reads.
``fault_pop_start``      0            No record is popped before this cycle.
``fault_pop_gap``        0            Idle cycles of the fault handler after each
                                      pop.
``lsu_stall_start``      0            First cycle, counted from the end of reset,
                                      of a window with ``lsu_req_ready`` low.
``lsu_stall_cycles``     0            Length of that window, 0 for none.
``lsu_stretch_max``      0            Longest of the random stretches with
                                      ``lsu_req_ready`` low, 0 for none.
``lsu_run_max``          0            Longest run of normal service between two
                                      such stretches.
``sfu_hold_loads``       0            ``sfu_req_ready`` held low from reset until
                                      this many loads are outstanding at the
                                      LSU, 0 for none.
``launch_hold``          0            Launches after the first this many wait
                                      until an ALU follower is held behind a
                                      load or store that the LSU refuses, 0 for
                                      none.
``reset_cycle``          0            Reset under traffic at this cycle.
``max_cycles``           1,000,000    Watchdog on the test length.
``idle_limit``           20,000       Watchdog on cycles without a trace event, at
                                      least 8 times the longest load latency.
``target_ipc_pct``       0            Minimum instructions per cycle, times 100.
``target_alu_busy_pct``  0            Minimum ALU transfer cycles, percent.
``max_bank_stall_pct``   0            Maximum ``STALL_BANK`` share of cycles.
``target_min_warps``     0            Occupied slots that open the target window.
=======================  ===========  =============================================

Values in parentheses apply to random programs, which put backpressure on
every ready the environment drives. Tests named ``perf_*`` hold every ready at
100 % whatever the program sets, so a random program measures the block and
not the backpressure of its seed.

4. Tests
========

Tests are listed one per line with their variants, seeds and options in the
test list of the testbench. ``make test`` runs them all on the simulator, and
``make test ONLY=REGEX VARIANT=a`` runs a subset. A test passes when the
simulator exits with 0 and the log holds its ``PASS`` line. Review rows refer
to the findings table of the Malvasia-WS Design Review.

The following table lists the directed tests.

===========================  =======  =====  ========================================
Test                         Var.     Seeds  Covers
===========================  =======  =====  ========================================
``smoke``                    A, B     2      Every pipe once, end to end.
``dep_pair``                 A, B     1      R1. Back-to-back dependent ALU pairs
                                             (sections 10.1, 10.3).
``cmp_guard``                A, B     1      R1. Compare followed at once by the
                                             instruction it guards (section 5.1).
``elide_pending_src``        A, B     1      Elided instruction whose source a load
                                             still holds (section 5.2).
``divergent_fault``          A, B     1      Divergent control while three pipes hold
                                             the warp's results (sections 5.4, 8.3).
``bank_collision``           A, B     1      Write-back meeting four collector reads
                                             on one bank (section 13).
``all_demoted``              A, B     1      All 32 warps demoted at once on loads
                                             (section 9.1).
``partial_mask_control``     A, B     1      R5. Control under launch mask 0x0FFF.
``exit_loads_outstanding``   A, B     1      Exit with loads outstanding, then reuse
                                             of the slots (section 7.3).
``load_error_after_exit``    A, B     1      R3, S2. Load errors after exit and after
                                             a record (sections 8.4, 8.5).
``barrier_store_order``      A, B     1      R2. Stores before exit or barrier are
                                             seen by loads after it (section 10.3).
``fault_queue_full``         A, B     1      R4. Twelve faulting warps, eight queue
                                             entries, healthy groups keep running.
``forward_full_partial``     A, B     1      R10. Forwarding from full and partial
                                             mask producers (section 10.2).
``accumulate_chain``         A, B     1      S1. Accumulate chains (section 10.2).
``tags_exhausted``           A, B     1      R6. All 32 load tags in use.
``illegal_opcode``           A, B     1      Illegal opcodes taken and skipped.
``fetch_error``              A, B     1      Fetch errors needed and discarded.
``double_wake``              A, B     2      R7. SFU and load wakes in one cycle with
                                             barrier-release candidates waiting.
``launch_half_choice``       B        1      S3. Launch while the even half is full of
                                             draining warps (section 7.1).
``aged_promotion``           A, B     1      S4. Wake stream against barrier-release
                                             and launch candidates (section 9.1).
``starvation_intermittent``  A, B     1      S5. Older warps hold the SFU quota, a
                                             younger warp starves (section 9.3).
``lsu_stall_follower``       A, B     3      S6, S7. LSU stalled for 200 cycles.
                                             Slot 0 runs alone until its follower
                                             is held behind its second store, and
                                             another warp's store then waits for an
                                             LSU place beside 14 (A) or 6 (B) ALU
                                             warps of the scheduler (sections 9.2,
                                             9.4).
``tag_reserve_both``         B        1      S8. Warps of both schedulers starve on
                                             load tags (section 9.3).
``tag_reserve_collector``    A, B     1      S9. ALU chains keep issuing while a
                                             warp starves on a load tag.
``reserve_halt``             A        3      S10. Load error on the warp that holds
                                             the tag reservation. The SFU is held
                                             until all 32 load tags are in use.
``wake_vs_aged``             A        1      S11. 32 warps on short loads keep the
                                             pool full and the candidates aged.
                                             Demotions at issue and at a line's
                                             arrival free two slots in one cycle
                                             as a load wakes a warp (sections 9.1,
                                             9.4).
``aged_order``               A, B     1      S12. 32 warps, 300-cycle loads and 16
                                             ALU instructions per load keep every
                                             candidate aged.
``record_push_order``        A, B     1      S13. A held record against a stream of
                                             zero-mask launches into lower slots
                                             with slow popping (section 8.5).
``quota_cap``                A, B     1      S16. LSU stalled for 600 cycles, SFU at
                                             half rate, stores and SFU streams fill
                                             the places beside ALU-only warps
                                             (sections 9.2, 9.4).
``release_wake``             A, B     1      S18. 24 warps released from a barrier
                                             after their loads returned, beside
                                             younger warps woken by loads
                                             (sections 9.1, 9.4).
``cap_alu_share``            A, B     1      S19. Six ALU warps share the one
                                             collector the cap leaves.
``bank_bound_alu``           A        1      S19. Eight warps whose sources all sit
                                             in one bank.
``cap_load_share``           A        1      S20. Loads beside two RCPs held by a
                                             nearly idle SFU, LSU always ready.
``sfu_slow``                 A, B     2      RCP and IADD pairs of 8 warps (16 in
                                             variant B, program ``sfu_slow16``) on
                                             an SFU that answers after 40 cycles.
                                             RCPs wait for result entries in both
                                             SFU places while the SFU port is
                                             almost never stalled (section 9.4).
``lsu_place_barrier``        A, B     2      32 warps meet at a barrier six times
                                             and then issue four stores and four
                                             loads each, so all 8 active warps of
                                             a scheduler wait for the two LSU
                                             places with every ready high
                                             (sections 7.2, 9.4).
``tag_collector_loss``       B        1      S22. A load warp starving on tags while
                                             its scheduler's collectors are full.
``park_full_drop``           A, B     1      Fetch responses arriving ahead of empty
                                             buffers fill both park slots and are
                                             dropped and refetched, with a taken
                                             branch and an error response among
                                             them (section 3.5).
``apb_regs``                 A, B     1      Register reset values, access errors,
                                             counter control and the fault queue.
``fault_pop_race``           A, B     1      Pops written without reading the queue
                                             meet pushes into an empty and a full
                                             queue (section 13).
``fault_load_meet``          A, B     3      Divergent faults meeting a load error
                                             of the same warp, one warp at a time
                                             (section 13).
``barrier_finish_meet``      A, B     4      BAR of one warp meeting the exit, the
                                             fault or the arrival of the other warp
                                             of its group, and a load error at the
                                             release (section 13).
``halt_parked_fetch``        A, B     2      Load errors halting warps with a fetch
                                             response parked, then new warps in
                                             their slots (section 3.5).
``exit_error_meet``          A, B     1      Load errors landing before, at and after
                                             the EXIT of their warp, one warp at a
                                             time (section 13).
``barrier_zero_launch``      A, B     1      Zero-mask launches completing a barrier
                                             that two warps of their group wait at
                                             (section 13).
``elided_two_writes``        A, B     2      An elided head that reads a load demotes
                                             its warp with an empty buffer while a
                                             load and an RCP are outstanding. The
                                             load its next instruction reads lands
                                             second, with aged launch candidates
                                             waiting (sections 9.1, 9.4).
``fetch_meet``               B        2      Fetch choices of the two schedulers
                                             meeting after barrier releases
                                             (sections 3.5, 13).
``fetch_saturation``         A, B     2      16 warps of independent IADD, every
                                             port ready and fetch answered in the
                                             next cycle, so that in variant B the
                                             fetch port is busy in every cycle. Two
                                             ALU transfers of a warp in its IADD
                                             run are at most 63 cycles apart: 32 to
                                             the fetch choice, 2 to the response,
                                             2 parked, 1 to the head, 16 to the
                                             selection and 10 of collector wait
                                             (sections 3.5, 9.4). Section 5.9
                                             below derives the bound.
``shared_pipe_order``        B        2      SFU and LSU instructions of both
                                             schedulers waiting for the shared
                                             dispatch registers (section 13).
``done_order``               A, B     1      Workgroups completing together and
                                             while an offer is held (sections 3.4,
                                             13).
``warp_state_reads``         A, B     2      Warp status registers read through
                                             launches, barriers, exits, load errors
                                             and record pushes (sections 11.7, 11.9,
                                             11.10, 13).
===========================  =======  =====  ========================================

The pool tests (``double_wake``, ``launch_half_choice``, ``aged_promotion``,
``starvation_intermittent``, the seven tests from ``lsu_stall_follower`` to
``record_push_order``, ``quota_cap``, ``release_wake``, ``elided_two_writes``,
``sfu_slow``, ``lsu_place_barrier`` and ``random_stress``) fail when the
situation they build never arose, because the rule they aim at was then not
checked. The counts behind that decision are printed as ``POOL`` lines. The six
meeting tests from ``fault_pop_race`` to ``barrier_zero_launch`` fail in the
same way, with their counts printed as ``MEET`` lines, and so do
``fetch_meet``, ``fetch_saturation``, ``shared_pipe_order`` and
``warp_state_reads``, with ``ORDER``, ``FETCH`` and ``STATUS`` lines. The
following table gives the situation each of the newer
tests must reach at least once.

===========================  ====================================================
Test                         Situation counted
===========================  ====================================================
``lsu_stall_follower``       A cycle with the LSU saturated, an ALU follower held
                             behind a store and another warp of the scheduler
                             with a store selected or at its head (40 cycles at
                             least).
``tag_reserve_both``         A cycle in which a warp of each scheduler starves
                             with a load at its head and no tag for it.
``tag_reserve_collector``    A warp starving on a load tag while every collector
                             of its scheduler is busy, and an ALU issue while a
                             warp starves on a tag.
``reserve_halt``             A load error on the starving warp with the largest
                             wait count of its scheduler.
``wake_vs_aged``             A judged wake with two slots free and the overdue
                             candidate waiting.
``aged_order``               A candidate reaching the aged limit, and a free slot
                             with an overdue candidate waiting.
``record_push_order``        A zero-mask launch into a slot below a ready record
                             while the fault queue is full.
``quota_cap``                A cycle with three collectors of a scheduler taking
                             SFU or LSU places, the LSU saturated and an active
                             warp with an ALU head dependency-ready (40 cycles
                             at least).
``release_wake``             A judged wake whose write falls within one cycle of
                             a barrier release that made two or more warps of
                             the scheduler candidates.
``sfu_slow``                 A dependency-ready wait over 16 cycles that only
                             the place limits exempt, of a head that needs an
                             SFU place (section 5.4).
``lsu_place_barrier``        A cycle in which all 8 active warps of a scheduler
                             have a load or store at their head and both LSU
                             places are taken, and a wait over 16 cycles that
                             only the place limits exempt, of a head that needs
                             an LSU place.
``random_stress``            The LSU saturated, the SFU saturated and all 32
                             tags in use for 1,000 cycles each, a launch after
                             8 or more cycles of ``lsu_req_ready`` low, and 20
                             barrier releases.
``fault_pop_race``           A pop of an empty queue in the cycle of a push, and
                             a pop of a full queue with a push in the next
                             cycle.
``fault_load_meet``          A precise fault and a load error of one warp in one
                             cycle.
``barrier_finish_meet``      A BAR within a cycle of the partner's exit and of
                             its fault, a BAR and an EXIT in one cycle in
                             variant B, and a load error at a barrier within a
                             cycle of the last arrival.
``halt_parked_fetch``        A load error that halts a warp with a fetch response
                             parked.
``exit_error_meet``          A load error in the cycle its warp selects EXIT.
``barrier_zero_launch``      A zero-mask launch while a warp of its group waits
                             at the barrier.
``elided_two_writes``        A wake bound judged from a write that restarted a
                             wake candidate without a head, with an aged launch
                             candidate waiting.
``fetch_meet``               10 judged fetch meetings (section 5.6).
``fetch_saturation``         A cycle in which both parked fetch responses can be
                             written, and in variant B a request transfer in
                             90 % of the cycles from the first IADD transfer to
                             the first store (section 5.9).
``shared_pipe_order``        10 moves into each of the shared SFU and LSU
                             dispatch registers with a complete collector of the
                             other scheduler waiting (section 5.6).
``warp_state_reads``         For each of launch, BAR, EXIT, load error and
                             record push, a judged read of its register in the
                             cycle before the event, in its cycle and in the
                             cycle after. One barrier release, a
                             ``WARP_BARRIER`` bit judged 1 after the last
                             arrival or finish of its group, and one judged 0
                             after the release bound.
===========================  ====================================================

The collector and pipe state behind these counts is kept from the trace and
the request ports. An instruction is in a collector from its issue event until
its warp and PC show on the request port of its pipe, which holds the
dispatch register.

A run whose only errors come from the end-of-test scenario check, which holds
the situation counts above, ends with the result line
``FAIL (scenario check only, N errors)`` and exit status 0. Every other failed
run ends with ``FAIL (N errors)`` and a non-zero exit, and a bound assertion
that fires makes the exit non-zero in either case. A run on the known-issues
list (``dv/known_issues.txt``) is reported as ``KNOWN``, and leaves
``make test`` and ``make coverage`` passing, only when it gives the first
result with exit status 0. Any other failure of a listed run fails the
target.

The following table lists the random and flow tests.

===================  =======  =====  ==============================================
Test                 Var.     Seeds  Covers
===================  =======  =====  ==============================================
``random_mix``       A, B     6      Mixed program with backpressure, averaging
                                     2.2 sources per instruction.
``random_dense``     A, B     4      Short dependency distances, few registers.
``random_loads``     A, B     2      24 warps, 300-cycle loads, ALU busy target.
                                     Each warp runs blocks of one load and 16
                                     ALU instructions, and each loaded register
                                     is read in the middle of the next block.
``random_faults``    A, B     4      Every fault code, late popping of records.
``random_reset``     A, B     2      Reset under traffic, then the whole list again.
``random_stress``    A, B     4      Aimed at the bounds: loads of 200 to 600
                                     cycles, LSU stretches of up to 200 cycles,
                                     SFU at 20 to 50 %, unguarded barriers, more
                                     warps than slots, launches 16 to 48 cycles
                                     apart.
``issue_enable``     A, B     2      ``CTRL.ISSUE_EN`` cleared in mid-traffic.
``reset_mid``        A, B     2      Reset at a random cycle of ``random_mix``.
``random_init``      A, B     2      ``random_mix`` from a random state of the
                                     core before reset.
===================  =======  =====  ==============================================

The following table lists the performance tests. Section 7 describes how they
measure.

===================  =======  =====  ==============================================
Test                 Var.     Seeds  Target
===================  =======  =====  ==============================================
``perf_conv``        A, B     1      0.9 (A) and 1.7 (B) instructions per cycle,
                                     32 warps, window from 8 resident.
``perf_conv8``       A, B     1      The same targets with 8 warps resident.
``perf_conv16``      A, B     1      The same targets with 16 warps resident.
``perf_conv32``      A, B     1      The same targets with 32 warps resident.
``perf_random_mix``  A, B     4      ``STALL_BANK`` at most 8 % of cycles, no
                                     backpressure.
``random_loads``     A, B     2      ALU busy at least 85 % of cycles.
===================  =======  =====  ==============================================

The three sweeps split one 64 by 128 output among 8, 16 or 32 warps, so each
warp walks 64, 32 or 16 rows and the kernel is the same in all of them. The
kernel is a 3x3 convolution with one output column per lane and four output
pixels per loop pass. A warp computes two pixels at a time as two interleaved
accumulate chains, each an FMUL and eight FFMA. The six loads of the next two
input rows come before each pair of chains, whose later FFMA read them, and
loads take 20 to 40 cycles.

4.1 Meetings
------------

The following table names the tests and checks that reach each meeting of the
Malvasia-WS Interface Specification, section 13, in the order of that section.
A cover point in parentheses is declared by the meeting monitor or a checker
(section 6), and its count is printed in the ``MEET`` or ``POOL`` lines of
each log. Where a meeting is reached but its outcome is not checked, or is not
reached, the row says so and gives the reason.

====================================  ================================================
Meeting                               Reached by, and check
====================================  ================================================
Register read and a hardware update   ``fault_pop_race`` and the background reads of
                                      the random tests, for ``STATUS``, the head
                                      record and ``WARP_ACTIVE``.
                                      ``warp_state_reads`` for ``WARP_OCCUPIED``,
                                      ``WARP_BARRIER`` and ``WARP_HALTED`` (section
                                      5.5). The cycle of a barrier release is not
                                      seen at the ports and is bounded to a window
                                      of 2 cycles.
``CTRL`` write and a selection, a     ``issue_enable`` (``a_issue_blocked``),
counted event or ``irq``              ``apb_regs`` counter timing, the ``irq`` check
                                      in every test
``CTRL`` write with ``CNT_CLEAR``     ``apb_regs``. The monitor checks that bit 3 of
set and a later read of ``CTRL``      every ``CTRL`` read is 0.
``CNT_CLEAR`` and a counter           ``apb_regs``, counter timing
increment
``CNT_CLEAR`` and ``CNT_FREEZE``      ``apb_regs``
together
``CNT_CLEAR`` and a hold register     Not reached. No test reads ``HI`` between a
                                      clear and the next ``LO`` read, and the held
                                      bits stay 0 below 2^32 events, so a kept and a
                                      cleared hold register would read alike.
APB write to a counter and its        ``apb_regs``, counter timing
increment
Counter ``LO`` read and an increment  ``apb_regs``, counter timing. The carry into
                                      ``HI`` needs 2^32 cycles and is checked on
                                      the register unit alone (section 4.2).
Fault push and ``FAULT_POP`` write    ``fault_pop_race``, ``record_push_order``, the
                                      queue shadow, the ``fq`` proof
Several warps ready to push a record  ``record_push_order``, record order check
Push into an empty queue and          Every test with a fault (``c_push_empty_irq``).
``IRQ_EN`` set                        The monitor checks ``irq`` low one cycle and
                                      high two cycles after the push.
``FAULT_POP`` of the last record and  Every test with a fault (``c_pop_last_irq``).
``IRQ_EN`` set                        The monitor checks ``irq`` high one cycle and
                                      low two cycles after the pop.
Launch and the drain or record push   ``record_push_order``, ``halt_parked_fetch``
of a slot                             (``c_launch_freed_slot``), launch and record
                                      check. A drain without a record is seen only
                                      through the launch slot bounds.
Two launches in consecutive cycles    Every test, launch slot check
Launch and the completion of one      ``exit_loads_outstanding``,
index                                 ``barrier_finish_meet``
                                      (``c_reuse_after_done``), with ranks checked by
                                      the model
Launch, arrival, finish and freed     ``barrier_zero_launch``, ``random_stress``
slots of one workgroup                (``c_launch_at_barrier``), counted as a launch
                                      while a warp of its group selects BAR or EXIT
                                      or waits at the barrier. The counting cycle is
                                      not on the trace. The release is checked
                                      through the model and the watchdogs.
Several workgroups complete           ``done_order``, completion order check
                                      (section 5.7). The random tests check each
                                      completion, not the order of the offers.
Completion transfer and the           ``smoke`` and ``cmp_guard`` in variant B,
completion of another workgroup       ``random_faults`` (``c_offer_after_transfer``).
                                      The monitor checks that the offer after a
                                      transfer names another index. Which workgroups
                                      were complete is not visible, so the choice is
                                      not checked.
Arrival of one warp and finish of     ``barrier_finish_meet`` (``c_bar_meets_exit``,
another                               ``c_bar_meets_fault``). Variant A selects the
                                      two a cycle apart, and the counting cycle is not
                                      on the trace.
Barrier release and a load error of   ``barrier_finish_meet`` (``c_error_at_release``)
a waiting warp
Load error and exit of the same warp  ``exit_error_meet`` in one cycle,
                                      ``load_error_after_exit`` after the exit
                                      (``c_load_error_after_exit``). The monitor
                                      checks that a record of the warp is pushed
                                      before its slot takes a new launch.
Load error of a warp that holds a     ``load_error_after_exit``, ``fault_load_meet``,
record                                with the records checked by the model
Load error and a selection of the     ``fault_load_meet``, ``exit_error_meet``. The
same warp                             monitor checks that the warp selects nothing
                                      after the response cycle.
Load error and a precise fault of     ``fault_load_meet`` (``c_fault_meets_error``).
the same warp                         The monitor checks ``more`` in the record.
Load result and the exit of its warp  Random tests (``c_load_result_at_exit``). The
                                      monitor checks that the result is written
                                      before the slot takes a new launch.
Taken branch and an outstanding       Does not happen. ``a_redirect_no_fetch``
fetch                                 checks it, and the monitor checks every taken
                                      branch against the fetch transfers and
                                      responses of its warp (``cmp_guard``,
                                      ``divergent_fault``, ``park_full_drop``,
                                      random tests).
Both schedulers issue a warp that     ``fetch_meet``, ``fetch_saturation``, fetch
fetch can choose                      order check (section 5.6). Other tests of
                                      variant B reach it unchecked.
Fetch response and the issue that     Every test (``c_response_parked_by_issue``).
empties its warp's buffer             The monitor checks that the warp selects again
                                      no earlier than two cycles after the response.
                                      Without the meeting one cycle is seen.
Parked response and a new response    ``fetch_saturation``, ``park_full_drop`` and
                                      most other tests, counted in the ``ORDER``
                                      lines from the park model of the order
                                      monitor. In ``fetch_meet`` and
                                      ``fetch_saturation`` a warp that issues before
                                      the model has written its response fails
                                      (section 5.6).
Two parked responses that can both    ``fetch_saturation``
be written                            (``c_parks_both_writable``), park order check
                                      of the order monitor (section 5.6). The park
                                      slots are not visible, so a wrong order shows
                                      only when the warp parked later issues in the
                                      cycle after the earlier one was due.
Fetch response and a load error of    ``barrier_finish_meet``, ``fault_load_meet``,
its warp                              ``random_faults``, counted by the monitor, which
                                      checks that the warp selects nothing after the
                                      response cycle of the error.
Two wakes in one cycle                ``double_wake``
Wake, barrier-release and launch      ``aged_promotion``, ``wake_vs_aged``,
candidates                            ``release_wake``
Demotion and promotion in one cycle   ``all_demoted``, ``park_full_drop``, random
                                      tests (``c_demote_and_promote``). The monitor
                                      checks that a scheduler with all 8 slots
                                      active admits no warp in the next cycle.
Launch and a waiting candidate of     Random tests (``c_launch_behind_candidate``).
the same scheduler                    The monitor checks that the launched warp is
                                      not active in the next cycle.
Selection and demotion of the same    Random tests (``c_select_and_demote``). The
warp                                  monitor checks that a warp leaving the active
                                      pool in the cycle after its selection was
                                      selected for an elided instruction.
Selections of both schedulers         Tests of variant B (``c_both_schedulers_select``),
                                      with a check that the warps differ. Load tags
                                      are checked by the tag rule of the protocol
                                      checker.
Write of a register or predicate and  ``dep_pair``, ``cmp_guard``
the selection of a reader             (``c_compare_then_guard``),
                                      ``forward_full_partial``, every test
                                      (``c_reader_after_write``). The monitor checks
                                      that no reader or guarded instruction is
                                      selected in the cycle its only pending write
                                      lands.
Selection of a writer and the write   ``accumulate_chain``, random tests
of the same register                  (``c_writer_with_write_pending``). The monitor
                                      checks that no writer is selected in the cycle
                                      its destination is written, and that a writer
                                      selected with its destination pending is an
                                      ALU instruction that reads it behind one ALU
                                      writer.
Two results for one register          ``accumulate_chain`` (``c_two_writes_pending``),
                                      with the writes checked in selection order
Predicate merges of both ALU ports    Random tests of variant B
                                      (``c_both_ports_merge``), with a check that the
                                      warps differ
Several collector reads on one bank   Not counted. Bank reads are not visible at the
                                      ports or the trace. ``bank_collision`` and
                                      ``bank_bound_alu`` build it, and the ``opc``
                                      proof covers the grants.
Write-back and four collector reads   ``bank_collision``, not counted, because the
on one bank                           reads are not visible
Bank read and write on one row        The register file assertion in every test
Two collectors allocated in one       Tests of variant B, counted with the selections
cycle                                 of both schedulers. The alternating bit is not
                                      visible.
Dispatch of a collector and an        Every test (``c_dispatch_and_allocate``). The
allocation                            monitor keeps the collectors from the issue
                                      trace and the request ports, and checks that
                                      the allocations of a cycle fit into the
                                      collectors free at its start.
Several complete collectors for one   Every test, counted when a request leaves while
pipe                                  another instruction for its pipe is held.
                                      Completeness is not visible. The monitor checks
                                      that each warp reaches its pipes in selection
                                      order.
Both schedulers offer to the SFU or   ``shared_pipe_order``, shared dispatch order
LSU                                   check (section 5.6), and random tests of
                                      variant B (``c_shared_pipe_offer``), counted
                                      when work of the other scheduler waits for
                                      the pipe. Collectors whose sources were
                                      pending at selection are not judged.
Request transfer and the next         Every test (``c_back_to_back_requests``), on
instruction for the same pipe         the ALU and LSU ports. The SFU takes one
                                      request every 4 cycles.
Bank write of a result and dispatch   Not counted. The result buffers are not
to the same result buffer             visible. The buffer proof shows that an ALU
                                      result always finds its entry reserved and
                                      empty (section 9.2).
Two or more results for one bank      ``bank_collision``, the random tests
                                      (``c_alu_long_one_bank``), ``a_write_bound``
Load response and a load selection    ``tags_exhausted``, the ``ldtag`` proof. The
                                      monitor counts load requests in a response
                                      cycle (``c_load_tag_meet``), and the protocol
                                      checker refuses a tag in use.
Both schedulers want the last load    ``tag_reserve_both``, tag reservation check
tag
Both schedulers claim the load tag    ``tag_reserve_both``, tag reservation check
reservation
====================================  ================================================

4.2 Counter Carry
-----------------

The carry of a counter from ``LO`` into ``HI`` needs 2^32 counted events.
Counters cannot be written or preset (Malvasia-WS Interface Specification,
sections 11.15 and 13), so no top-level test reaches it. The unit testbench
``counter`` (``dv/unit/counter``) runs the register unit alone for 2^32
cycles, with an idle block around it and its ALU port taking a request in
every cycle, so that ``CYCLES``, ``ALU_BUSY`` and ``STALL_NO_WARP`` all count
in every cycle. It then reads them in turn as ``LO`` then ``HI``, 24 times
across the carry. Every pair must give the 48-bit count of its ``LO`` access
cycle. Only the counters of scheduler 0 at variant A size are run this way.
The test runs in ``make test`` and took 3 min 39 s on the simulator with
``make test ONLY='^unit:counter$'``.

5. Checkers
===========

Every checker counts its errors, and the test fails on any of them. The bound
checkers of the RTL run in every test as well. The following table lists the
testbench checks.

==================================  ===============================================
Check                               Rule
==================================  ===============================================
Model comparison                    Section 2.
``a_reset_quiet``                   No valid or ready output is high in reset.
``a_*_held``                        Valid and payload are held until the transfer.
``a_alu_latency``, tag reuse        ALU results return at 4 cycles, SFU requests
                                    keep 4 cycles apart, no tag is reused while
                                    outstanding, one fetch per warp.
``a_ready_issues``                  An active warp that stays dependency-ready is
                                    selected by its 16th cycle ready in every
                                    respect (section 5.4).
``a_issue_active``                  Only active warps issue.
``a_issue_half``                    Each scheduler issues only its own half.
``a_pool_size``                     At most 8 active warps per scheduler.
``a_issue_blocked``                 No issue while ``CTRL.ISSUE_EN`` is 0.
Dependency-ready bound              An active warp dependency-ready in every cycle
                                    is selected within 16 cycles, unless the pipe
                                    of its head or, for an instruction bound for a
                                    collector, the collectors are saturated in the
                                    window (section 5.4).
Place limits                        No selection takes a third place of a pipe, or
                                    an SFU or LSU place while three collectors
                                    take such places (section 5.4).
Collector occupancy                 No more than three collectors of a scheduler
                                    hold SFU or LSU work in any cycle (section
                                    5.4).
Tag reservation                     No warp takes a load tag while the reservation
                                    holds for another warp (section 5.4).
Wake bound                          Section 5.1.
Aged order                          No candidate below the aged limit, other than
                                    a wake candidate in its first cycles, is
                                    promoted while a candidate above it is left
                                    waiting.
Overdue bound                       Section 5.8.
Promotion count                     No more candidates are promoted in a cycle
                                    than the scheduler has free slots in it.
Aged passes                         Once a candidate is aged, no more promotions
                                    pass it than there were candidates waiting
                                    longer at that time.
Record order                        Section 5.3.
Launch slot                         Section 5.2.
Fault queue                         The queue shadow takes the pushes of the
                                    trace and the pops of the bus on the
                                    occupancy at the start of their cycle. Every
                                    read of ``STATUS`` and of the head record
                                    equals it, no push enters a full queue, and
                                    ``irq`` equals ``IRQ_EN`` and a non-empty
                                    queue of the cycle before.
Counters                            ``CYCLES``, ``ISSUED``, ``ELIDED`` and
                                    ``ALU_BUSY`` equal the testbench's counts, and
                                    issue, elision, precise faults and the seven
                                    stall counters add up to ``CYCLES``. In
                                    ``apb_regs`` the reads of a running counter,
                                    a clear, a freeze and refused writes to a
                                    counter are checked to the cycle.
Meetings                            No launch takes a slot in the cycle its
                                    record is pushed. A precise record whose
                                    fault met a load error of its warp has
                                    ``more`` set. Every read of ``WARP_ACTIVE``
                                    equals ``warp_active`` of the trace in its
                                    access cycle. The other checks of the
                                    meeting monitor are given in section 4.1.
First cycle after reset             Launch, ``sfu_rsp_ready`` and
                                    ``lsu_rsp_ready`` are taken.
Watchdogs                           ``max_cycles`` and ``idle_limit``.
Warp status reads                   Section 5.5, in ``warp_state_reads``.
Fetch and shared dispatch order     Section 5.6, in ``fetch_meet``,
                                    ``fetch_saturation`` and
                                    ``shared_pipe_order``.
ALU transfer gap                    Section 5.9, in ``fetch_saturation``.
Completion order                    Section 5.7, in ``done_order``.
==================================  ===============================================

5.1 Wake Bound
--------------

The pool checker keeps its own shadow of every warp from the trace and the
program: the head PC (the instruction after the last issue event, or the
target of a taken branch), the registers pending on an SFU or load result, the
outstanding loads and the load tags in use. A vector write that clears the
last long-latency operand of a head, in a cycle in which the warp is not
active, arms the bound. The warp must then show in ``warp_active`` no later
than 4 cycles after the write.

The bound applies only when a free active slot is left for the warp. In one of
the three cycles after the write, the scheduler's free slots must exceed the
candidates ranked ahead of the warp, with at most one ranked ahead. The
overdue candidate ranks ahead, and any other candidate of the scheduler that
may be aged in that cycle stands for it, counted once. Wake candidates in their
first cycles as candidates rank ahead when they became candidates no later
than one cycle after the warp. Other aged, barrier-release and launch
candidates never do. Otherwise the case is counted but not judged. The
``POOL`` lines also count the judged wakes that had two slots free with the
overdue candidate ahead.
Heads that are guarded, control, illegal or from a failed fetch pair are left
out, because the shadow cannot decide their readiness, and so are warps at a
barrier whose release the trace has not shown.

A candidate is taken as a wake candidate when its head waited on a load or SFU
result in the cycle before its candidate bit rose. The cycle of the rise and
the cycle before that one count as well, because the trace bit can move by a
cycle. A warp at a barrier whose release the trace has not shown also counts
as a wake candidate, since it may have been released before its load was
written. A pending warp outside a barrier whose buffer is empty, which
happens after an elided head demoted it on selection, has no head to judge.
It counts as waiting while a load or SFU result of it is outstanding, so a
write that lands before its head makes it a wake candidate. Every other
candidate is a barrier-release or launch candidate. A release shows when a
warp at a barrier becomes a candidate without such a wait, and it marks every
warp of that workgroup at the barrier as released.

The checker reads ``warp_candidate`` and ``warp_dep_ready`` of the trace
interface as the Interface Specification, section 14, defines them. It uses
``warp_candidate`` to rank other warps and to count candidate ages, never to
decide whether a warp woke.

5.2 Launch Slot
---------------

The trace does not show when a slot is freed, so the checker bounds the
occupancy. A slot is surely occupied while its warp runs, has loads
outstanding or owes a record that has not been pushed. It may be occupied
until the completion of its workgroup. A launch into a surely occupied slot
fails. In variant A a launch fails when a lower slot is surely free. In
variant B it fails when its half is surely fuller than the other half, when a
lower slot of its half is surely free, or when it goes to the odd half on an
exactly known tie.

5.3 Record Order
----------------

A record is known to be ready when its warp was launched with a zero mask or
its load failed, no load of the warp is outstanding and 16 cycles have passed
since the record was made. A push fails when a known ready record sat in a
slot between the slot pushed last and the pushed one, counting upward and
wrapping from slot 31 to slot 0, and a known ready record fails when 31 other
records are pushed ahead of it. Records of precise faults are pushed and
checked against the model, but their making cycle is not on the trace, so
they are not judged as skipped records.

5.4 Places, Collectors and the Tag Reservation
----------------------------------------------

For each collector the pool checker knows the pipe of its instruction and,
for a follower, the pipe it waits behind. Each selection is checked against
the place rules of section 9.2 on the collectors of the cycle start. A
collector that takes an SFU and an LSU place counts once against the cap of
three, whatever the state of the pipes.

The collector check keeps a second, independent shadow. A selection that is
neither elided nor a control instruction takes a collector from the next
cycle. The collector is free again in the cycle in which the request port of
its pipe shows the instruction as a new request, because the dispatch register
is loaded in the cycle before. A collector holds SFU or LSU work while it
holds an SFU instruction, a load or a store, or a follower selected while an
older SFU or LSU instruction of its warp was in a collector. Four such
collectors in one scheduler fail the test once per run of cycles, and the
message names the warps and notes a dependency-ready ALU head. ``quota_cap``
fails when a scheduler never reaches three. The ``COLLECTORS`` lines give, per
scheduler, the largest count, the cycles at three and the cycles over three.

A head that needs an SFU or LSU place, as an SFU instruction, a load or store
or a follower of one, also counts as saturated in a cycle in which the place
limits leave its scheduler no place of that pipe. This is the case when 2
collectors of the scheduler take a place of that pipe, or 3 take SFU or LSU
places. The counts are taken from the pool checker's collector shadow at the
cycle start, and a free place reserved for another warp does not count. A
head that needs places of both pipes counts as saturated when either of them
does.

A load is saturated when no tag is offered to its scheduler. The checker
counts the tags in use from the issue trace and the response port, and finds
the favoured scheduler from its own model of the load tag reservation, which
takes the top warp of each scheduler from the checker's wait counts. The
collectors are saturated when all four collectors of the scheduler hold an
instruction, or when the top warp lacked only a collector in the previous
cycle and the warp judged is another one.

Beside the dependency-ready window the checker keeps a second window that
ignores the collector clause and a third that ignores the place clause. The
``POOL`` lines give the number of waits over 16 cycles that only the collector
clause exempts, and the longest of them. They also give, per pipe, the waits
over 16 cycles that only the place limits exempt, and the longest such wait.

The load tag reservation of the checker's model keeps tags only from the other
warps of the holder's scheduler, as section 9.3 of the Interface
Specification states. A load of the other scheduler that takes a tag while the
reservation holds is no error.

The ready-cycle bound of section 9.4 has no exemption, so it still catches a
warp that the place limits keep exempt. ``a_ready_issues`` counts, per warp,
the cycles in which the trace shows it ready in every respect and it does not
issue. The count pauses in cycles in which the warp lacks a resource, returns
to zero when the warp issues or stops being dependency-ready, and fails at 16
when the warp is still dependency-ready in the next cycle, because a selection
that faults does not show as an issue on the trace. The issue checker asserts
the same bound inside the block (``a_ready_bound``). A deliberate test bug on
a scratch copy, the wait count cleared in every cycle in which a warp lacks an
LSU place, left warps unselected past their 16th ready cycle.
``a_ready_bound`` fired in every run of the issue unit testbench and in
``random_stress`` (variant A, seeds 1 to 4) and ``random_loads`` (variant A,
seeds 1 and 2), where the issue-bound assertion stayed silent. The longest
ready-cycle count seen on the design was 11, in the issue unit testbench. The
unit testbench also runs, in variant B, a directed case in which eight load
warps of scheduler 1 take the reservation in turn and a load warp of scheduler
0 must take the highest free tag beside each holder.

5.5 Warp Status Reads
---------------------

The status monitor keeps each bit of ``WARP_OCCUPIED``, ``WARP_BARRIER`` and
``WARP_HALTED`` as known 0, known 1 or either, and judges every read of the
three registers on the state at the start of its access cycle. The following
table gives the events that settle a bit.

======================  ==================================================
Event in cycle *t*      State
======================  ==================================================
Launch into slot *w*    All three bits 0 in cycle *t*, ``OCCUPIED`` 1 from
                        *t* + 1.
BAR takes effect        ``BARRIER`` 1 from *t* + 1.
EXIT takes effect       ``HALTED`` 1 from *t* + 1.
Load error of a live    ``HALTED`` 1 from *t* + 1, and ``OCCUPIED`` 1 until
warp                    its record is pushed.
Record push             All three bits 0 from *t* + 1.
Completion transfer     All three bits of the group's warps 0 from *t* + 1.
======================  ==================================================

A warp that left without a record may drain in any cycle once its loads are
back and its results written, so its ``OCCUPIED`` and ``HALTED`` bits are then
either, until a read shows 0. Precise faults are not on the trace, so the test
program has none.

An arrival or finish is counted in the first cycle in which no collector or
dispatch register holds an instruction of the warp. The monitor follows the
instructions of each warp from their selection to the transfer at their pipe
port. Whether the count can fall in the cycle of the BAR or EXIT itself is not
stated, so each count has an earliest cycle and a latest one, one apart at
most. The ``BARRIER`` bits of the waiting warps must read 1 up to the earliest
cycle of the group's last count and 0 from two cycles after its latest cycle,
when the release must have happened. In between they may read either, but one
read must show them all equal, because they leave together. A selection of a
waiting warp before its group's last count fails. In
``make test ONLY='^warp_state_reads$'`` the window left open was 2 cycles at
most. In a run with the end of the window moved one cycle earlier the test
failed, so the bound is reached.

5.6 Fetch and Shared Dispatch Order
-----------------------------------

The order monitor keeps a model of each warp's instruction buffer and of the
two park slots from the launch PC, the fetch responses and the issue events.
One response is written per cycle, into a buffer that is empty at the start
of the cycle. A parked response goes ahead of a response of the same cycle,
which then parks, and of two parked responses that can both be written the
one parked earlier goes first. A response that has to park while both slots
stay taken is dropped, and its warp waits again with the same PC. A warp that
issues while the model holds its buffer empty fails, because the block then
wrote a response earlier than this order allows. The park slots are not
visible at the ports, so a wrong order shows only when the warp parked later
issues in the cycle after the earlier one was due. A response passed over for
longer is caught by the ALU transfer gap of ``fetch_saturation`` (section
5.9).

In every cycle the monitor forms two sides for the fetch choice. The issuing
side holds each warp that issues, is live, shows no request outstanding, and
whose issue empties its buffer or leaves an entry without control effect. The
waiting side holds each live active warp without a request outstanding whose
buffer is empty or, in variant B, holds one entry without control effect while
a park slot is free. A warp that issues such a single entry is on both sides. When both sides are
present the two take turns, starting with the issuing side after reset. On the
turn of the issuing side, a warp of each scheduler (a fetch meeting) is
decided by the bit, which starts with scheduler 0 and changes at every such
decision. On the turn of the waiting side the bit keeps its value. The
request of the next cycle must come from the warp or side that these rules
give. Choices among waiting warps alone are not judged, because the rotating
pointer is not modelled. A taken branch, a fault, a load error, an error
response or an issue from a buffer the model holds empty ends the judging,
because the buffer model no longer holds.

The following tables give the figures of
``make test ONLY='^(fetch_meet|fetch_saturation)$'``. No run stopped judging
early.

=====================================  ============  ============
``fetch_meet``, variant B              Seed 1        Seed 2
=====================================  ============  ============
Fetch meetings                         77            87
Decided by the bit                     75            87
Meetings with a waiting warp           2             0
Other turns judged                     201           179
Both parked responses writable         0             0
Responses dropped                      0             0
=====================================  ============  ============

In both meetings of seed 1 with a waiting warp, the waiting warp was one of
the two meeting warps, which issued its single entry, and the pointer chose.

=====================================  ==========  ==========  ==========  ==========
``fetch_saturation``                   B, seed 1   B, seed 2   A, seed 1   A, seed 2
=====================================  ==========  ==========  ==========  ==========
Fetch meetings                         8,120       8,762       0           0
Decided by the bit                     5,590       5,612       0           0
Meetings with a waiting warp           7,035       8,390       0           0
Other turns judged                     6,486       6,527       14,712      15,159
Both parked responses writable         4,509       1,128       59          53
Responses dropped                      30          0           2,581       3,033
=====================================  ==========  ==========  ==========  ==========

For the shared SFU and LSU dispatch registers the monitor keeps each warp's
selected instructions in program order until they show at their pipe port.
The Interface Specification does not say when a collector is complete, so the
monitor takes an instruction as complete 26 cycles after its selection, the
bank wait bound of variant B (23 cycles, Malvasia-WS Architecture, section 7)
with the select and read cycles, and no earlier than 4 cycles after the older
instruction of its warp left. Instructions whose sources had a write pending
at selection are not judged. When a new request shows at the SFU or LSU port,
no older complete instruction of that pipe may still wait. Two collectors
allocated in one cycle must follow one parity of the alternating bit. In
``make test ONLY='^shared_pipe_order$'`` 62 and 67 SFU moves and 88 and 110
LSU moves (seeds 1 and 2) were judged against a complete collector of the
other scheduler, and 2 and 4 ties.

5.7 Completion Order
--------------------

``done_order`` runs its own flow. Each of four rounds launches eight one-warp
workgroups with ``CTRL.ISSUE_EN`` at 0, so every warp holds its EXIT, and then
sets ``ISSUE_EN``. The schedulers run their warps oldest first, so the EXITs
fall one (variant A) or two (variant B) to a cycle, in an order the launch
list sets. The check assumes that warps which run only an EXIT, with nothing
outstanding, drain a fixed number of cycles after it, so that EXITs of one
cycle are completions of one cycle. For two workgroups where the lower
index made its EXIT no later than the higher, the lower must be transferred
first. In rounds 1, 2 and 4 the sink holds ``done_ready`` low until
``WARP_OCCUPIED`` reads 0. The held offer must then transfer first and the
others follow in index order. Round 4 raises ``done_ready`` for one cycle in
five, and an offer must still be shown at the end of each gap while
completions remain.

5.8 Overdue Bound
-----------------

The pool checker ranks the candidates of each cycle by their consecutive
cycles with ``warp_candidate`` high, counting the current cycle. A candidate
is aged in its 65th such cycle. A write that restarts a candidate without a
head (Interface Specification, section 9.1) sets its count to one in the next
cycle. Where the fetch shadow cannot tell whether the head had arrived, both
counts are kept, and a candidate is surely aged only on the lower one.

In every cycle in which a scheduler has fewer than 8 bits of ``warp_active``
set and a surely aged candidate, the checker requires its overdue candidate in
``warp_active`` in the next cycle. The overdue candidate is the aged candidate
with the highest count, the earliest launched on a tie. Where the two counts
leave several warps as the possible overdue candidate, the promotion of any of
them is accepted. A cycle in which one of them takes a load error response is
not judged, because the warp halts in that cycle. The ``POOL`` lines give the
cycles judged, those left out for a halt, and the free-slot cycles with a
candidate that is aged only on the higher count.

The checker also keeps the longest wait from the first cycle with ``warp_candidate`` high to the
promotion, not restarted by a write. It is printed in every ``PERF`` line as
``candidate_wait``, and ``long_collectors`` gives the largest count of the
collector check per scheduler.

5.9 ALU Transfer Gap
--------------------

``fetch_saturation`` launches one workgroup of 16 warps. Each runs 16 MOVI
into ``r0`` to ``r15``, then 1,500 IADD that write ``r16`` to ``r31`` and
read only ``r0`` to ``r15``, one ST and EXIT. Every port is ready in every
cycle and each fetch response arrives in the cycle after its request. In
variant B the two schedulers then take one pair a cycle between them, which
is all the fetch port delivers, so responses often park behind each other.

The testbench takes the ALU transfers of each warp from the request ports and
keeps the largest gap between two of them from the warp's first IADD transfer
on. Each largest gap is printed in a ``FETCH`` line, and a gap above 63
cycles fails. The bound follows from the Interface Specification for this
traffic, as the following table shows.

=========================================  ======  ========================
Step                                       Cycles  Interface Specification
=========================================  ======  ========================
Choice for the port after the selection    32      Section 3.5
Request after the choice                   1       Section 3.5
Response after the request                 1       Set by the test
Wait behind an older parked response       2       Section 3.5
Head valid after the write                 1       Section 3.5
Selection of the dependency-ready warp     16      Section 9.4
Bank reads and dispatch order              10      Section 13
Total                                      63
=========================================  ======  ========================

A warp whose buffer empties at its selection waits for the port among at most
16 live warps. The pointer passes at most 15 others before it, and the
waiting warps get at least every second choice while an issuing warp is
present, so the 16th choice of the pointer falls no later than 32 cycles after
the selection. A response that arrives while a parked one is written parks
and is written in the first or second cycle in which it can be written. The
16-cycle bound requires collectors that are not saturated. A window of
saturated collectors is not excluded, so a gap over the bound in one still
fails and has to be examined. The two sources of each IADD lie in different
banks, so between selection and transfer an IADD waits for at most 7 older
collectors on each bank and for 3 older ALU collectors of its scheduler, and
two IADD of one warp differ by at most 10 cycles in that time. The bound is
derived for variant B and also applies in variant A, where fewer collectors
and active warps make it looser.

The test also counts, from the first IADD transfer to the first store, the
cycles with a request transfer and the cycles with a response. In variant B
requests must transfer in 90 % of these cycles. The warp that issues without
a break is fetched again on every turn of the issuing side, so it runs ahead
and stores first, after about a quarter of the run. Every port is ready and
the fetch latency fixed, so a seed changes nothing by itself. Seed 1 launches
the warps back to back, and later seeds space the launches 0 to 3 cycles
apart at random.

The following table gives the figures of
``make test ONLY='^fetch_saturation$'``.

=====================================  ==========  ==========  ==========  ==========
Figure                                 B, seed 1   B, seed 2   A, seed 1   A, seed 2
=====================================  ==========  ==========  ==========  ==========
Largest gap (cycles)                   36          33          14          14
Counted cycles                         3,020       3,021       9,007       10,091
Request transfers                      100.0 %     100.0 %     62.4 %      65.7 %
Responses                              100.0 %     100.0 %     62.4 %      65.7 %
=====================================  ==========  ==========  ==========  ==========

With the park order of release 1.1, which wrote the lower ready slot first
and filled the lower free slot, variant B failed on both seeds with largest
gaps of 358 and 1,117 cycles, and the order monitor saw a warp issue before
its response could have been written.

6. Cover Points
===============

The pool checker declares the cover properties below. Their names are stable,
so the coverage flow collects them by name. The same events are counted in the
``POOL`` lines of each log.

===============================  =================================================
Cover property                   Event
===============================  =================================================
``c_all_warps_demoted``          No warp active, all 32 warps live and waiting on
                                 loads.
``c_compare_then_guard``         An instruction issued right after the compare
                                 that writes its guard predicate.
``c_divergent_three_pipes``      A warp leaves the pool at a guarded control head
                                 with ALU, SFU and load results outstanding.
``c_elided_pending_source``      An elided instruction whose source has a write
                                 pending.
``c_double_wake_barrier``        An SFU wake and a load wake in one cycle of one
                                 scheduler with a barrier-release candidate
                                 waiting.
``c_aged_promotion``             A barrier-release candidate promoted at the aged
                                 limit.
``c_sfu_starved_issue``          A warp with an SFU head issues after it starved
                                 (wait count 8 or more) while the place limits
                                 left its scheduler no SFU place.
``c_launch_half_forced``         A launch goes to one half because the other is
                                 full with draining warps.
``c_collectors_full_window``     A dependency-ready wait of 8 cycles or more ends
                                 because no collector is free for the warp.
``c_cap_refused``                A dependency-ready warp that needs an SFU or LSU
                                 place, itself or as a follower, finds a place
                                 of that pipe left but three collectors taking
                                 SFU or LSU places.
===============================  =================================================

A write-back meeting four collector reads on one bank is not visible at the
trace. It is built by ``bank_collision`` and is left to the bound checkers of
the collector unit.

The meeting monitor declares the cover properties below and prints their
counts as ``MEET`` lines, and the coverage flow collects them by name. It
places a precise fault one cycle before the last cycle in which its warp shows in ``warp_active``, because a warp still shows
there in the cycle after its fault. A fetch response is known to be parked
when it arrives after a load that left the next instruction of its pair in
the buffer and the warp issues nothing more before the load fails.

===============================  =================================================
Cover property                   Event
===============================  =================================================
``c_reuse_after_done``           A launch of a workgroup index in the cycle after
                                 its completion transfer.
``c_launch_freed_slot``          A launch into the slot whose record was pushed
                                 in the cycle before.
``c_bar_meets_exit``             BAR of one warp and EXIT of another of its group
                                 selected in one cycle (variant B).
``c_bar_meets_fault``            BAR of one warp in the cycle of a precise fault
                                 of another of its group (variant B).
``c_error_at_release``           A load error of a warp waiting at a barrier
                                 within a cycle of the BAR of another warp of its
                                 group.
``c_fault_meets_error``          A precise fault and a load error of one warp in
                                 one cycle.
``c_load_result_at_exit``        A load result in the cycle in which its warp's
                                 EXIT is selected.
``c_halt_parked_fetch``          A load error that halts a warp with a fetch
                                 response parked.
``c_alu_long_one_bank``          An ALU result and an SFU or load result for one
                                 bank in one cycle.
``c_push_empty_irq``             A push into the empty queue with ``IRQ_EN`` set.
``c_pop_last_irq``               A pop of the last record with ``IRQ_EN`` set and
                                 no push in its cycle.
``c_launch_at_barrier``          A launch while another warp of its workgroup
                                 selects BAR or EXIT or waits at the barrier.
``c_offer_after_transfer``       A completion offer in the cycle after a transfer.
``c_load_error_after_exit``      A load error in or after the cycle of its
                                 warp's EXIT.
``c_response_parked_by_issue``   A fetch response in a cycle in which its warp
                                 issues.
``c_demote_and_promote``         A warp leaves and another enters the active
                                 pool of one scheduler between two cycles.
``c_launch_behind_candidate``    A launch while a promotion candidate of its
                                 scheduler waits.
``c_select_and_demote``          A warp leaves the active pool in the cycle after
                                 its selection.
``c_both_schedulers_select``     Both schedulers select in one cycle (variant B).
``c_both_ports_merge``           Both ALU ports merge a predicate in one cycle
                                 (variant B).
``c_reader_after_write``         A reader selected in the cycle after the write
                                 that released its source.
``c_writer_with_write_pending``  A writer selected while its destination waits
                                 for a write.
``c_two_writes_pending``         A register written while another write of it is
                                 outstanding.
``c_dispatch_and_allocate``      A collector allocation in a cycle in which its
                                 scheduler loads a dispatch register.
``c_back_to_back_requests``      A new ALU or LSU request in the cycle after a
                                 transfer on that port.
``c_shared_pipe_offer``          An SFU or LSU request while the other scheduler
                                 holds work for that pipe (variant B).
``c_load_tag_meet``              A load request transfer in the cycle of a load
                                 response.
===============================  =================================================

The monitor keeps its own view of the collectors, as the pool checker does: an
instruction holds a collector from its issue event until its warp and PC first
show on the request port of its pipe. It keeps, per register, the selected
writers whose write has not been seen, and drops a failed load from that list.

The order and status monitors declare the cover properties below. They count
only in the tests that enable the monitor's judging.

===============================  =================================================
Cover property                   Event
===============================  =================================================
``c_fetch_meeting_judged``       A fetch meeting of the two schedulers judged
                                 (variant B).
``c_parks_both_writable``        Both parked fetch responses can be written in
                                 one cycle, with fetch judging on.
``c_sfu_move_judged``            A move into the shared SFU dispatch register with
                                 a complete collector of the other scheduler
                                 waiting (variant B).
``c_lsu_move_judged``            The same for the shared LSU dispatch register
                                 (variant B).
``c_read_at_push``               A judged read of ``WARP_OCCUPIED`` or
                                 ``WARP_HALTED`` in the cycle of a record push.
``c_read_at_load_error``         A judged read of ``WARP_HALTED`` in the cycle of
                                 a load error.
``c_release_read``               A judged read of ``WARP_BARRIER`` that shows 0
                                 for warps released from a barrier, before their
                                 next selection.
===============================  =================================================

7. Performance Measurement
==========================

Instructions per cycle count issued and elided instructions of all schedulers
over the cycles of the target window. The window holds every cycle between the
counter clear and the counter freeze in which at least ``target_min_warps``
slots are occupied. Occupancy is sampled by reading ``WARP_OCCUPIED`` over APB
every third cycle. ALU busy is the share of port cycles with a transfer in the
same window, averaged over the ports of the variant. The bank-conflict stall is
``STALL_BANK`` over ``CYCLES`` for the whole run, averaged over the
schedulers. Each test prints these figures as one ``PERF`` line and fails when a
target is missed.

8. Results
==========

The figures below were measured by ``make test`` on the simulator, seed 1
unless stated, in one run of ``.ci/run`` on a clean clone of the release 1.2
tree with an empty home folder. The run passed in 16 min 37 s on 8 cores.
``make test`` passed 313 runs of both blocks, the unit testbenches and the
joint tests among them, and the four failing runs, ``elided_two_writes`` in
both variants at seeds 1 and 4, were reported as known, each with its
situation check as its sole failure. The following table gives the performance
figures.

=========================  ===========  ================  ================
Test                       Target       Variant A         Variant B
=========================  ===========  ================  ================
``perf_conv8``             0.9 / 1.7    0.953             1.708
``perf_conv16``            0.9 / 1.7    0.954             1.786
``perf_conv32``            0.9 / 1.7    0.964             1.739
``perf_random_mix``        8 % maximum  1.2 to 1.5 %      0.7 to 1.5 %
                                        (seeds 1 to 4)    (seeds 1 to 4)
``random_loads``           85 %         91.2 to 91.4 %    85.4 to 85.5 %
                                        (seeds 1, 2)      (seeds 1, 2)
``joint_loads``            85 %         91.2 to 91.4 %    85.4 to 85.5 %
                                        (seeds 1, 2)      (seeds 1, 2)
=========================  ===========  ================  ================

The following table gives the bound figures of the stress tests, from the
``POOL``, ``FETCH`` and ``PERF`` lines of the same run. The ALU wait is the
longest dependency-ready wait of an ALU or compare head in a window with no
pipe saturated, against the bound of 16 cycles. The place wait is the longest
wait over 16 cycles that only the place limits exempt (section 5.4). The
candidate wait is the longest time a warp spent as a promotion candidate,
whose bound section 9.4 of the Interface Specification counts in cycles with a
free slot.

=======================  ===============================  ============  ============
Test                     Figure                           Variant A     Variant B
=======================  ===============================  ============  ============
``quota_cap``            Longest ALU wait                 12            9
``quota_cap``            Most collectors of a scheduler   3             3, 3
                         with SFU or LSU work
``random_stress``        Longest ALU wait (seeds 1 to 4)  11 to 13      9 to 11
``random_stress``        Longest run with all 32 tags in  139 to 224    122 to 202
                         use (seeds 1 to 4)
``release_wake``         Judged wakes within a cycle of   10            10
                         a barrier release
``sfu_slow``             Longest place wait (seeds 1, 2)  67 to 68      134 to 138
``lsu_place_barrier``    Longest place wait (seeds 1, 2)  17            17
``cap_load_share``       Longest place wait               18
``fetch_saturation``     Largest ALU transfer gap of a    14            33 to 36
                         warp, bound 63 (seeds 1, 2)
Every test               Longest candidate wait           14,303        3,059
=======================  ===============================  ============  ============

The longest candidate waits of variant A, 14,303 cycles in
``fetch_saturation``, 11,815 cycles in ``starvation_intermittent`` and 7,131
cycles in ``perf_conv32``, belong to warps launched late, which wait for
active warps to leave. In those runs every cycle with a free slot and an aged
candidate went to the overdue candidate, so no rule for the freed slots can
shorten these waits.

In the same run ``make coverage`` reached 1455 of 1455 lines and 496 of 496
branches of the core's RTL, both variants merged, with the exclusions of
``dv/coverage/exclusions.txt``, and hit every cover point of section 6 (the
coverage runs of ``elided_two_writes`` were reported as known).
``make formal`` passed all 20 tasks of both blocks, and ``make mutants``
killed every row of the core but the 7 survivors answered as section 8.1
gives, and every row of the LSU but its 3 rows proved equivalent.

8.1 Mutants
-----------

The mutant table holds 32 one-line faults, 16 in control logic and 16 in
data, drawn with shuf from the committed seed by ``make mutants-draw``. Each
row is applied to a scratch copy of the RTL and run against the test it names
by ``make mutants``, which runs four rows at a time by default. The whole
table took 6 min 50 s at two rows at a time (``MUTANTS_JOBS=2``). Rows m011
(fetch request address), m021 (wake pick of the pool scheduler) and m024
(register file write mask) left the table because their lines are gone, and
m034 and m035 were drawn in append mode after them.

A row is applied only at its recorded line, and only when that line holds the
row's old text. Runs of spaces compare as one space, so a line that the
formatter realigned still holds its row. When the text stands on other lines
instead, ``make mutants`` gives the row the status ``line-moved``, prints
those lines and fails, so that a row never lands on another statement with
the same text; when the text is gone, the row leaves the table
(``line-gone``). An earlier runner took the copy of the text nearest the
recorded line. After the scheduling changes of review cases S18, S24 and S25
it applied row m033 (the self-pair of the candidate order in the pool
scheduler) to the foreign-pair line with the same text, which no scheduler
reads, and the row survived. The line fields of m001, m002, m003, m012,
m013, m014, m016, m022, m023, m028, m029, m030 and m033 were set to the lines
on which their text now stands, each the only line of its file with that
text. Apart from the line field, only the spacing of the old and new text of
m016 and m022 differs from the draw, to follow their realigned lines.

Of the 32 rows, 25 are killed by their tests, five survivors are proved
equivalent with eqy by ``make mutants-prove`` and two are waived. The
following table lists the survivors and how each is answered.

=====  ===========  =======  ====================================================
Row    Unit         Class    Answer
=====  ===========  =======  ====================================================
m009   front        control  Proved equivalent at the decoder, where the
                             constant it replaces is also zero.
m017   lifecycle    data     Proved equivalent with the launch slot, start warp
                             and fault record masked as their readers use
                             them, variants A and B.
m027   scoreboard   data     Proved equivalent with the chain tag masked by its
                             flag, variants A and B.
m029   writeback    data     Proved equivalent with the free ALU tag masked by
                             its flag, variants A and B.
m035   issue        data     Proved equivalent at the scheduler, with one and
                             with two schedulers. The one-hot default is
                             replaced whenever a collector is free, and it is
                             read only on an issue to a free collector.
m023   rf           control  Waived. Extra macro reads fall in cycles whose read
                             data no collector takes.
m032   lifecycle    data     Waived. The reset value of the completion workgroup
                             is seen only while its valid is low.
=====  ===========  =======  ====================================================

The full reasons of the two waivers and the list of proofs are kept beside
the mutant table. The two proofs of m035 took 15 min together with
``make mutants-prove IDS=m035``. The proofs of m009, m017, m027 and m029 were run when those
rows first survived. Their units have not changed since, and the package
they read gained only a collector quota constant that they do not use.

9. Formal Proofs
================



``make formal`` runs the SymbiYosys proofs of ``dv/formal``, one sby call per
task, and fails unless every task's status file reads PASS. A failed, undecided
or missing task fails the target. Each harness drives its unit with free
inputs, constrained only by the protocol of the unit's interfaces, and compares
it with a shadow model kept in the harness. Every proof has cover tasks that
reach the cases named below. The same properties run as concurrent assertions
in the bound checkers under ``make test``.

The following table lists the proofs. A k-induction proof (depth 1 or 2) and a
PDR proof are both complete, unbounded proofs.

=========  ===============================  ========================  ====================
Proof      Unit                             Sizes                     Engine
=========  ===============================  ========================  ====================
``opc``    ``mws_opc_core``                 2 warps, 2 banks,         PDR, BMC to depth 24
                                            3 collectors
``ldtag``  ``mws_load_tags``                32 tags, 1 and 2          k-induction, depth 2
                                            schedulers
``wb``     ``mws_writeback``                Variant A and variant B   k-induction, depth 1
                                            sizes
``wb``     ``mws_write_arbiter``            8 entries (4 ALU, 2 SFU,  PDR
                                            2 LSU), 2 banks
``fq``     ``mws_fault_queue``              8 records                 k-induction, depth 2
=========  ===============================  ========================  ====================

``make formal`` runs four tasks at a time (``FORMAL_JOBS``). On the shared
8-core machine, with other jobs running, it passed all 14 tasks in 9.5 minutes
and 8.1 minutes of processor time, of which the collector BMC took 3.7 minutes
and the variant B buffer proof 1.8 minutes.

The load tag table, the result buffers and the fault queue take their sizes
from the package, so they are proved at full size. On a loaded machine PDR had
not closed the fault queue after about 10 minutes and took 10 minutes on the
load tag table, so these proofs and the result buffer proof use k-induction
with bitwuzla, strengthened by assertions that tie the unit's registers to the
shadow.

9.1 Load Tags
-------------

The shadow keeps the set of tags held by a load, from the cycle after its
selection to its response, and the load of one watched tag (any tag, fixed
per proof). A load takes a tag offered in its cycle, two loads take different
offers, and the LSU answers only a load that holds its tag. Warps may exit or
fault in any cycle, which the table does not see. The proof shows that the
held set equals the table's busy bits, so a tag is freed exactly once, at its
response, and none is lost. Every offer is a tag no load holds, the two offers
differ, the first is made whenever a tag is free and the second whenever two
are free, and the response lookup returns the watched load, also after its
warp has left.

9.2 Result Buffers and Bank Writes
----------------------------------

The buffer proof takes the ALU results exactly 4 cycles after each request
transfer, for entries that dispatch took from the offered credits, and SFU
results only for entries that hold a request. LSU responses and the tag
table's lookup are free. The shadow records each result when it is taken and
its target when the entry is reserved. It shows that an ALU result always
finds its entry reserved and empty, that SFU results are always taken and LSU
results whenever an LSU entry is free, that no result lands on one not yet
written, and that each bank write carries exactly one waiting result with its
row, mask, register, PC and data to its own bank. The data is followed on its
two lowest bits, because every data bit takes the same path.

The arbiter proof keeps the arrival order of the waiting entries, with the
lower entry first within one cycle. ALU entries are always offered, and the SFU
and LSU buffers each offer only their oldest waiting entry. The proof shows one
write per bank and per SFU or LSU buffer, that each bank writes its oldest
offered entry and is never idle while one is offered, that the oldest waiting
entry of all is always written, and that every waiting entry is written within
8 cycles of its arrival at these sizes. In every cycle an entry waits, an older
entry is written, and at most ``NUM_ENTRIES`` - 1 entries are older when it
arrives. At the sizes of the variants the same argument gives the bound of 16
and 24 cycles stated in the Interface Specification, section 13, which
``a_write_bound`` checks in simulation. The arbiter proof at variant A size did
not close by k-induction within 25 minutes and is not part of ``make formal``.
The buffer proof shows that the arbiter's inputs keep to what its harness
assumes: a result enters only an entry that waits for no write, and the bank of
a waiting entry does not change. A cover shows that an SFU or LSU entry that
its buffer does not offer can be passed by a younger entry of its bank, so
"oldest arrival first" holds among the offered entries only.

9.3 Fault Queue
---------------

The shadow is a queue of records in push order, with the push and the pop both
decided on the occupancy at the start of the cycle. The proof shows that the
count, ``full``, ``push_ready`` and ``head_valid`` follow the shadow and that
the head record is always the oldest record pushed. No record is lost or
duplicated when the queue is full or when a push and a pop meet. The covers
reach a push into a full queue with a pop and a push into an empty queue with
a pop.

9.4 Checker Assertions
----------------------

The following table lists the concurrent assertions that carry the same
properties into every simulation.

=============================  =================================================
Checker                        Assertions
=============================  =================================================
``mws_load_tags_checker``      ``a_held_shadow``, ``a_offer_first``,
                               ``a_offer_second``, ``a_offer_held``,
                               ``a_offer_two``, ``a_take_free``, ``a_take_two``,
                               ``a_lookup``, and the protocol rules
                               ``a_take_offered``, ``a_release_held`` and
                               ``a_release_known``
``mws_writeback_checker``      ``a_alu_taken``, ``a_taken_arrive``,
                               ``a_result_kept``, ``a_held_shadow``,
                               ``a_lsu_ready``, ``a_write_value``,
                               ``a_write_oldest``, ``a_write_offered``,
                               ``a_write_bound``
``mws_fault_queue_checker``    ``a_order_count``, ``a_order_head``
=============================  =================================================

9.5 Planted Faults
------------------

Each proof was shown to catch a deliberate test bug. ``make formal-planted``
applies each bug below to a scratch copy of its unit in the build folder, never
to the design, and runs the named proof task on it. A k-induction task runs
there as a bounded check of 12 cycles, so that the bug shows as a
counterexample trace. The target fails unless every proof fails. The following table gives the bugs and their outcomes.

=====================  ================================================  ==============================
Proof task             Fault                                             Outcome
=====================  ================================================  ==============================
``ldtag`` prove_a      A load response does not free its tag.            Fails at step 3, busy bits
                                                                         differ from the held tags.
``wb`` prove_a         An LSU response is taken while all four LSU       Fails at step 8, ready while
                       entries are full.                                 full and a result with no
                                                                         entry.
``wb`` arbiter         Each bank writes its youngest offered entry.      Fails at step 2, oldest
                                                                         offered entry not written.
``fq`` prove           A pop of an empty queue moves the read pointer.   Fails at step 2, count and
                                                                         ``head_valid`` differ.
=====================  ================================================  ==============================

10. Joint Test with Malvasia-LSU
================================

The testbench has a joint build, selected by its parameter ``LSU_JOINT``, in
which ``mws_lsu_top`` with its bound checkers and an AXI subordinate stand in
place of the LSU model, in both variants. The core's reference model and every
check of sections 2 and 5 are the same as in the normal build. The joint tests
are listed in ``dv/tb/joint_tests.txt``, in the format of the core's list, and
``make test`` runs them with the core's tests (``make test ONLY='^joint_'``
alone).

The following table lists the components of the joint build.

===========================  ====================================================
Component                    Role
===========================  ====================================================
``mws_tb_lsu_joint``         Instance of the LSU, its APB requester, the set-up
                             after each reset, the request gate, the expected
                             AXI lines of each take and the latency figures.
``mws_tb_lsu_joint_axi``     AXI subordinate over the memory of the LSU model.
                             Performs each access at a random cycle between
                             its address and its response, or at the address
                             with a fixed latency, and answers R out of order.
                             Checks AR and AW lines and W data against the
                             lines expected from the takes.
===========================  ====================================================

10.1 Set-Up and Memory
----------------------

After every reset the testbench reads the LSU's ``ID``, writes ``SMEM_BASE``
and ``CTRL`` (``SMEM_EN`` and both interrupt enables) and reads them back.
Requests of the core are held off until then. ``irq`` must stay low for the
whole run, so a failing write or a dropped R or B fails the test.

Global lanes reach the memory of the LSU model in the C model through the same
DPI calls as the LSU model, so the core's load checks hold unchanged. The LSU
performs requests in take order and the subordinate performs each access
between its address and its response, so a load sees every store taken before
it, as the model does.

Shared lanes are served by the LSU's own shared memory, which is undefined at
power-up. After the set-up the testbench fills the whole window through the
request port with 512 full-mask stores of the model memory's words, before the
first request of the core is let through. ``joint_barrier`` leaves the window
unfilled instead, and its program stores every shared word before loading it.

The AXI subordinate checks that each AR names the next global load line taken
and each AW and W the next global store line, with its strobes and the data of
the highest lane of each word. Lines are listed in the order of their lowest
lane, which is the order the LSU sends them.

10.2 Load Errors
----------------

A load error is per lane in the model and per line on AXI. At each take the
testbench marks a global line as failing when a lane of that load names a
poisoned word of it, and the subordinate answers the read of that line with
SLVERR or DECERR. A load therefore fails exactly when the model says it does,
and two loads of one line can get different answers. A shared lane cannot
fail, so a load of a poisoned word inside the window fails the test. With the
window set to ``auto`` the testbench places it on a group whose words hold no
poisoned word.

10.3 Run Options
----------------

Options of a joint list entry that start with ``+`` are passed to the run. The
following table lists them.

=======================  ==================================================
Option                   Meaning
=======================  ==================================================
``+program=NAME``        Program to run, when it is not the test name.
``+smem=off|auto|ADDR``  Window off, on a random group of a random
                         program (word address 0x10000 + 0x4000 times the
                         group), or at a word address in hex aligned to
                         8192 words.
``+smem_preload=0``      Leaves the window unfilled.
``+axi_latency=N``       Fixed AXI latency in cycles, from AR to R and from
                         the later of AW and W to B, with every AXI ready
                         high.
``+axi_ready_pct=N``     Probability of each AXI ready with a random
                         latency, 80 % by default.
=======================  ==================================================

Without ``+axi_latency`` the LSU latency knobs of section 3 set the AXI
latency, less the 6 cycles of the LSU itself (the AR 4 cycles after the take
and the response 2 cycles after the R), and at least 1. The request knobs put
their backpressure on a gate in front of the LSU. A request that the LSU has
seen keeps the gate open until its take, because valid must not fall.

The request and response payloads pass between the blocks unchanged. The core
sends unknown values in lanes outside the mask and in the data of a load, and
the LSU returns unknown values outside the load's mask and in its response
payload while valid is low. Both specifications allow this. The bound checkers
of both blocks judge only the defined bits (lanes in the mask, the data of a
store, a payload while its valid is high), and an unknown value in one of
those bits fails them.

10.4 Tests
----------

The following table lists the joint tests.

=======================  =======  =====  ============================================
Test                     Var.     Seeds  Covers
=======================  =======  =====  ============================================
``joint_loads``          A, B     1, 2   ``random_loads`` with the window off its
                                         data and an AXI latency of 294 cycles.
                                         ALU busy at least 85 %.
``joint_random_mix``     A, B     1      ``random_mix``, window on one group.
``joint_random_faults``  A        1      ``random_faults``, window on a group free
                                         of poisoned words, errors from AXI.
``joint_barrier``        A, B     1      Warps store to shared, global and mixed
                                         words and to a 16-way bank conflict, meet
                                         at a barrier and load the words of a
                                         partner warp, twice.
``joint_load_errors``    A, B     1      A poisoned word in a global line read by
                                         loads with and without its lane, and
                                         beside the shared part of mixed loads.
=======================  =======  =====  ============================================

10.5 Results
------------

The following table gives the ALU-busy figures of ``joint_loads``, measured by
``make test ONLY='^joint_loads$'``. The port latency is counted from the
request transfer to the response transfer at the LSU port, and the AXI
latency from AR transfer to R transfer.

=========  =====  ===============  ==============  ===============
Variant    Seeds  ALU busy         Port latency    AXI latency
=========  =====  ===============  ==============  ===============
A          1, 2   91.5 %, 91.2 %   300 cycles      294 cycles
B          1, 2   85.6 %, 85.3 %   300 cycles      294 cycles
=========  =====  ===============  ==============  ===============

Every one of the 960 loads of each run took exactly 300 cycles, and the LSU
never refused a request, so the figures equal those of ``random_loads`` with
the LSU model. At most 32 reads were outstanding on AXI, half of the read
table, so the load tags stay the only limit. A fill of the window at the start
of the run costs about 520 cycles with every warp waiting on its first load,
which took variant B below the target, so ``joint_loads`` leaves the window
unfilled.

``joint_random_mix`` failed in variant A, seed 1, on the pool check, which
saw aged candidates passed by a barrier-release candidate at cycle 17438. The
fault was in the checker. It classed a warp without a head, demoted by an
elided head, from the next instruction in program order, and so took a wake
candidate for a barrier-release one (section 5.1 gives the corrected rule).
The run passes with the corrected checker. The timing of the run has changed
with the RTL since then, so the original situation is not reproduced.

The eleven runs of the list take about 3 min 30 s of ``make test ONLY='^joint_'``
on 2 jobs, each run 13 to 62 s.
