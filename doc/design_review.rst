=============================================
Malvasia-WS and Malvasia-LSU Design Review
=============================================

1. Scope
========

Sections 1 to 3 hold the review of Malvasia-WS, and section 4 that of
Malvasia-LSU. The plan of Malvasia-WS was reviewed before design work by reviewers who had no
part in it and who had only the requirements and the plan. They worked
concrete cases through it and kept only faults they could show. A second
review of the revised plan added cases S1 to S5. The block as built departs
from the plan in a few places, so a third review by a reviewer who had no part
in the design read the requirements, the plan and the as-built documents and
added cases S6 to S15. A review of those fixes added S16 to S18, and a review
of their fixes added S19 to S23. A review of the registered fetch request
port, counter events and register file write port found no fault. A review
of the hold of warps released without a head, the fix of S18, added S24 to
S27, and a review of the restart of candidates without a head, the fix of
S27, added S28. A review of three later changes, the fetch of a variant B
warp with one plain entry left, the cap of three collectors for SFU and LSU
work in every cycle and the promotion of the longest-waiting aged candidate
ahead of fresh wakes, added S29 and S30. A review of the order of the fetch
park slots and of the place limits in the issue bound added S31 to S36, and a
review of their fixes, the load tag reservation of one scheduler and the bound
on ready cycles, added S37 to S40. Every fix below is part of the Malvasia-WS
Interface Specification and the Malvasia-WS Microarchitecture. The last column names
the tests that cover each case.
Every one of them is in the suite that ``make test`` runs, and they passed in
the run recorded in the test plan, except where a row says the case is open.

2. Findings
===========

The following table lists each failing case, its severity, the fix and the
test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 34 15

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - R1
     - ``add r1,r2,r3`` then ``add r4,r1,r5`` in one warp. Readiness of the
       second is computed a cycle ahead while r1 is not yet pending, so it
       issues in the next cycle and reads the old r1. A compare followed by
       the instruction it guards fails the same way.
     - High
     - The plan's fix checked buffer entry 1 against the destination of
       entry 0. The block computes readiness in the select cycle from
       registered state instead, so the pending bit set by the previous
       selection is always seen and the check is not needed.
     - ``dep_pair``, ``cmp_guard``, in both variants
   * - R2
     - Warp A runs ``st [x],r5`` then ``exit``, warp B runs ``bar`` then
       ``ld r6,[x]``. A's store waits in a collector on a denied bank read,
       A counts as finished at once, the barrier releases and B's load
       reaches the LSU before the store.
     - High
     - Exit and fault count a warp as finished only once no collector or
       dispatch register holds an instruction of it, as for a barrier
       arrival.
     - ``barrier_store_order``
   * - R3
     - ``ld r1`` then ``exit``, and the load returns an error. Exit and fault
       both count the warp as finished, so a barrier releases early or a
       workgroup completes while a warp still runs. A warp at a barrier that
       takes a load error is counted arrived and finished.
     - High
     - Per-warp arrived and finished bits. Only the first of exit and fault
       counts, and a fault after arrival moves the warp from arrived to
       finished. One record per launch, later errors set ``more``.
     - ``load_error_after_exit``
   * - R4
     - Sixteen warps fault on divergent branches with the interrupt off. The
       queue fills, the eight warps still holding records keep all active
       slots, healthy pending warps are never promoted and the block hangs.
     - High
     - An exited or halted warp leaves its active slot in the next cycle,
       drains outside the pools and is never promoted.
     - ``fault_queue_full``
   * - R5
     - A warp launched with mask 0x0FFF reaches an unguarded exit. Its guard
       mask is neither full nor zero, so it faults as divergent.
     - High
     - Control takes effect when the guard mask equals the launch mask, is
       elided when it is zero and faults otherwise.
     - ``partial_mask_control``
   * - R6
     - All 32 load tags are in use. A greedy warp puts a load in collector 0,
       which cannot dispatch, and three younger adds in collectors 1 to 3,
       which may not pass it. No collector is free and the ALU idles for the
       load latency.
     - Medium
     - A load takes its tag at issue and is not ready without one. At most
       two collectors per scheduler hold SFU and two hold LSU instructions.
       The plan also kept a warp back while an older SFU or LSU instruction
       of it waited in a collector. The block replaces this with the follower
       rule of S6.
     - ``tags_exhausted``, ``tag_reserve_collector``
   * - R7
     - An SFU result of warp 12 and a load result of warp 3 are written in one
       cycle with two slots free. One promotion per cycle makes warp 12
       eligible at *t* + 5, and barrier-released warps promoted first delay
       it further.
     - Medium
     - Wake candidates rank ahead of barrier-release and launch candidates,
       and up to two warps are promoted per cycle per scheduler. The SFU and
       LSU buffers each write one entry per cycle, so at most two warps wake
       at once.
     - ``double_wake`` and the wake-bound assertion
   * - R8
     - With dispatch straight from the collector, a collector turns around in
       4 cycles, so four of them give exactly 1.0 issue per cycle and every
       bank conflict costs an issue. The random mix would stall about 12 to
       14% of cycles against 8%, and the bank-conflict counter could never
       count.
     - High
     - One dispatch register per pipe port, so a collector turns around in 3
       cycles. The bank-conflict stall counts cycles in which nothing issued,
       a warp lacked only a collector and an occupied collector had a read
       denied during its occupancy.
     - ``perf_random_mix``, ``perf_conv``
   * - R9
     - In variant B simultaneous allocations were ordered scheduler 0 first,
       so scheduler 1 lost every shared bank and variant B reached about 1.67
       against 1.7 instructions per cycle.
     - Medium
     - The order of simultaneous allocations alternates every cycle.
     - ``perf_conv`` in variant B, with per-scheduler issue rates
   * - R10
     - A convolution with one output pixel per thread chains nine FMAs on one
       accumulator. Dependent instructions nine cycles apart hold eight warps
       to 0.89 instructions per cycle in variant A and about 1.22 in variant
       B.
     - High
     - ALU results are forwarded into collector slots of the same scheduler
       when the producer writes every lane of the launch mask, giving a
       5-cycle distance. Fetch requests the next pair when the buffer will be
       empty at the end of the cycle.
     - ``perf_conv`` at 8, 16 and 32 warps, ``forward_full_partial``
   * - S1
     - ``r1 = a * b + r1`` has its destination pending, so it can never use
       forwarding and the chained convolution stays at 8/9 = 0.89
       instructions per cycle with 8 warps.
     - High
     - Accumulate chain: an ALU instruction may issue with its destination
       pending when that register is also a forwardable source, its producer
       the only pending writer and the warp has no chain open. The two writes
       keep program order through one bank.
     - ``accumulate_chain``, ``perf_conv``
   * - S2
     - A load error that returns after a clean exit, or after the warp's
       record has been popped, is lost.
     - High
     - Any first error makes a record, after exit too. The record stays with
       the warp until all its loads have returned and is then queued, so
       later errors set its ``more`` flag.
     - ``load_error_after_exit``
   * - S3
     - Variant B chooses the half with fewer live warps. Draining warps hold
       slots without being live, so a launch can be accepted into a half with
       no free slot.
     - High
     - The half with fewer occupied slots is chosen, counting draining warps
       and warps that hold a record, and the even half on a tie.
     - ``launch_half_choice``
   * - S4
     - A steady stream of wake candidates keeps launched and barrier-released
       warps out of the active pool indefinitely.
     - Medium
     - A candidate that has waited 64 cycles is promoted ahead of every class,
       oldest first.
     - ``aged_promotion``
   * - S5
     - A warp that is ready only one cycle in four, behind the SFU quota,
       restarts its wait count each time and is never forced through, which
       breaks the 16-cycle bound.
     - Medium
     - The wait count runs from the cycle the dependencies clear and is kept
       through collector, quota and tag stalls. A freed resource is reserved
       for the longest-waiting starving warp.
     - ``starvation_intermittent`` and the issue-bound assertion
   * - S6
     - The LSU holds its request ready low for 100 cycles. Two warps' stores
       and one follower fill three collectors, so one collector turns over
       every 3 cycles and seven ALU warps wait about 20 cycles each with the
       ALU idle.
     - Medium
     - A follower takes a quota place of the pipe its older instruction waits
       for, so at most two collectors per scheduler wait on the LSU and two on
       the SFU.
     - ``lsu_stall_follower``, the issue-bound assertion
   * - S7
     - In the same stall a warp whose own store waits behind the follower of
       another warp is dependency-ready for 100 cycles and never selected, so
       the 16-cycle bound fails.
     - Medium
     - Waiting behind an older SFU or LSU instruction of the warp counts as a
       dependency wait, so the wait count does not run and the bounds' window
       starts again when it ends.
     - ``lsu_stall_follower``
   * - S8
     - Variant B with every load tag in use. A tag reservation of each
       scheduler that holds for both shuts out the other, so no load is ever
       selected again.
     - High
     - One tag reservation for the whole block. It passes to the next
       claimant when it ends, and the favoured scheduler wins a claim made by
       both in one cycle. The collisions section states the meeting.
     - ``tag_reserve_both``
   * - S9
     - A starving load warp that lacks both a collector and a tag reserves the
       collector, so freed collectors stay empty and the ALU idles for the
       load latency.
     - Medium
     - A collector is reserved only when it is the one thing the warp lacks.
     - ``tag_reserve_collector``
   * - S10
     - A warp holding a reservation halts on a load error and is never
       selected, so the reservation never ends.
     - Medium
     - A reservation ends when its warp is selected, leaves the active pool or
       stops being the longest-waiting starving warp.
     - ``reserve_halt``
   * - S11
     - A slot frees in the cycle a load wakes a warp, and an aged candidate
       takes it, so the woken warp misses the 4-cycle bound of the
       requirements.
     - Medium
     - A wake candidate ranks ahead of aged candidates during its first 4
       cycles as a candidate.
     - ``wake_vs_aged``, ``double_wake``, the wake-bound checker
   * - S12
     - With 32 warps and 300-cycle loads every candidate ages, and aged
       candidates ordered by launch age starve the youngest warps.
     - Low
     - Aged candidates are ordered by time waited, launch age on a tie.
     - ``aged_order``, ``aged_promotion``
   * - S13
     - Records pushed lowest slot first let a stream of zero-mask launches in
       low slots keep an older record in a high slot out of the queue.
     - Low
     - The push takes the first ready slot above the last one pushed, so a
       ready record waits behind at most 31 others.
     - ``record_push_order``
   * - S14
     - The push condition referred to the drain rule, which itself waited for
       the push.
     - Low
     - The specification names the push condition directly and states the
       slot-free rule separately.
     - Reading only (specification text)
   * - S15
     - The microarchitecture and this table still described the plan's
       readiness check and the plan's SFU and LSU rule.
     - Low
     - Both documents were brought in line with the block.
     - Reading only (document text)
   * - S16
     - The LSU holds its request ready low while a busy SFU lets the SFU quota
       fill the other two collectors of a scheduler. All four collectors then
       wait on the two pipes, and an ALU warp that waits behind nothing waits
       18 to 24 cycles, over the 16-cycle bound.
     - Medium
     - At most three collectors of a scheduler take places of pipes that
       refused a request in the previous cycle, so a stalled LSU and a busy
       SFU leave one collector to other work (S20 limits the cap to such
       pipes). A warp behind an older SFU or LSU instruction waits while the
       cap leaves no place of that pipe, and a top warp short of a place
       through the cap reserves that pipe's places. The bound itself is met
       through S19.
     - ``quota_cap`` in both variants, ``random_stress``, the issue-bound
       assertion
   * - S17
     - The wake bound did not exclude a warp that still waits at a barrier
       when its load is written, so a checker written from the text fires.
     - Low
     - The bound applies to a warp that does not wait at a barrier.
     - ``release_wake`` (variant A) and ``random_stress``, whose loads are
       written while warps wait at a barrier, with the wake-bound checker
   * - S18
     - A warp released from a barrier whose load returned during the wait
       counts as a wake candidate, so at a release several such warps can
       rank ahead of a warp woken in the same cycle and push it past the
       4-cycle bound.
     - Low
     - A candidate is a wake candidate only when its head waited on a
       long-latency producer outside a barrier in the cycle before it became
       a candidate. Released warps rank with the barrier-release candidates.
       A warp released with an empty instruction buffer, or demoted in the
       cycle its head issued, has no head to judge. It is held while a load
       or SFU write of it is outstanding and none has landed since, and its
       head is fetched with the active warps. A landing write ends the hold and makes it a wake
       candidate, and a fetched head that waits on none of the outstanding
       writes makes it a release candidate.
     - ``release_wake`` in both variants, ``random_stress``, the pool unit
       testbench, the wake-bound checker and assertion
   * - S19
     - The LSU takes no request for 400 cycles and the SFU is nearly never
       ready. Three collectors hold stores and an RCP, six ALU warps share the
       fourth, which frees every third cycle, and each waits 17 cycles. Eight
       warps whose IMADs read one bank wait up to 24 cycles with no SFU or
       LSU traffic at all.
     - Medium
     - No scheduling rule serves 8 warps from collectors that turn around in
       3 cycles at best. The issue bound counts a cycle in which no collector
       of the warp's scheduler is free for it as saturated, and the cap stays
       for throughput.
     - ``cap_alu_share``, ``bank_bound_alu``, the issue-bound assertion
   * - S20
     - Two RCPs hold SFU places against an SFU that is nearly never ready,
       while the LSU is idle. The cap of three leaves loads one LSU place, so
       a load warp waits 20 cycles with tags free and a collector empty.
     - Medium
     - Only places of a pipe whose request port showed valid high and ready
       low in the previous cycle count against the cap, so a pipe that takes
       its requests keeps both of its places.
     - ``cap_load_share``
   * - S21
     - In the convolution of variant B, both schedulers are offered tags, yet
       the tag reservation passes between them in every cycle, because the
       other scheduler's top warp claims whenever the free tag is reserved
       for the holder.
     - Low
     - A top warp claims the reservation only in a cycle in which no tag is
       offered to its scheduler.
     - ``perf_conv`` in variant B, the claim assertion of the issue checker
   * - S22
     - Variant B with all tags held by scheduler 1. The holder on scheduler 0
       loses the reservation whenever it lacks a collector, so scheduler 1
       takes every returning tag and the warp waits 115 cycles.
     - Medium
     - The reservation is kept in every cycle in which no tag is offered to
       its warp, whatever else it lacks, and ends after a cycle in which its
       warp is offered a tag and not selected.
     - ``tag_collector_loss``, the keep assertion of the issue checker
   * - S23
     - The issue-bound assertion exempted every missing collector or place,
       and the testbench exempted a lone free tag in variant B for both
       schedulers, so neither checked the exemption as the specification
       states it.
     - Low
     - Both follow section 9.4 as revised for S19 and S20. The assertion
       sees the pipe request ports, the tag offer and the free collectors.
     - ``cap_alu_share``, ``cap_load_share``, ``bank_bound_alu``
   * - S24
     - A warp leaves a barrier with an empty instruction buffer and two
       loads outstanding, and its next instruction reads only the first. The
       first load is written before the next pair arrives. The pool holds
       the warp until its head arrives 8 cycles later and then ranks it as a
       barrier-release candidate, so it is not active 4 cycles after the
       write although 7 slots are free. Section 9.4 as revised for S18 ends
       the wait only at the last outstanding write, which narrows the
       required 4-cycle wake. Before the hold the warp was active in time.
     - Medium
     - Any long write that lands after the release ends the hold and makes
       the warp a wake candidate. A head that still waits demotes it again.
       S27 follows from this fix.
     - ``release_partial_wake``, ``release_headless``
   * - S25
     - An active warp issues an elided instruction that reads a load still
       outstanding, and its instruction buffer is then empty. The head
       counts as waiting on the load, so the warp is demoted in the cycle it
       issues and is a fresh wake candidate in the next cycle with no result
       written. It takes its slot back ahead of aged candidates, and when
       its load is written it is an older candidate that ranks behind warps
       freed the same way, so it misses the 4-cycle bound. In a loop of 24
       such warps, launch candidates wait over 3,700 cycles.
     - Medium
     - Such a warp is held without a head like a released one, until a long
       write lands or its head arrives. In ``elided_stale_wake`` the longest
       candidate wait falls from 8,170 to 773 cycles in variant A and from
       4,763 to 279 in variant B (``make test``).
     - ``elided_stale_wake``
   * - S26
     - Section 3.5 still states that active-pool warps are fetched before
       pending ones, while section 9.1 fetches a pending warp that waits
       for its head after a barrier with the active warps. A checker written
       from section 3.5 fires.
     - Low
     - Section 3.5 serves the pending warps without a head that section 9.1
       fetches with the active warps in the group of the active warps.
     - Reading only (specification text)
   * - S27
     - After the fix of S24, a warp leaves a barrier as in S24 but with an
       RCP and a load outstanding, and its head reads only the load. The RCP
       result makes the warp a wake candidate while all 8 slots are taken.
       The load is written 10 cycles later, before the head arrives, when the
       warp already ranks as an other wake candidate, so the slot freed 3
       cycles after the write goes to an aged launch candidate and the warp
       is not active 4 cycles after the write.
     - Medium
     - Each load or SFU write of a candidate without a head restarts it as
       a wake candidate in its first cycle (sections 9.1 and 9.4), and the
       testbench follows the restart. The warp is active 4 cycles after the
       write.
     - ``release_stale_wake`` (variant A, seed 4), the pool unit testbench,
       the wake-bound assertion
   * - S28
     - After the fix of S27, a warp leaves a barrier with an empty
       instruction buffer and a load and an RCP outstanding, and its head
       reads only the load. The load is written at cycle 190 with all 8
       slots taken and makes the warp a wake candidate. The RCP result at
       cycle 192 restarts it, in the cycle in which the load of an older
       warp makes that warp a wake candidate. Both are in their first cycle
       at cycle 193, when one slot frees, and the older warp takes it. The
       warp is not active 4 cycles after the write its head reads, although
       section 9.4 ranks ahead of it only wake candidates that became
       candidates no later than it. Without the restart it is active in
       time. The slot always goes to another wake candidate in its first 4
       cycles, so no aged, release or launch candidate gains.
     - Low
     - The pool cannot tell which write the head reads. A restart that
       kept the place of the earlier write could rank the warp ahead of a
       wake candidate that entered more than 3 cycles after it, and one that
       gives the place up drops the earlier write's bound. The RTL keeps the
       restart, and section 9.4 states that for a warp without a head the
       bound runs from its last load or SFU write before its head arrives.
       The testbench judges the bound that way. The narrower bound is listed
       in the known issues. The other choice, which keeps the time waited
       and order of a candidate restarted in its first 3 cycles and extends
       only its first-4-cycle class with one 2-bit count per warp, was not
       taken, because it moves the miss onto the other wake candidate.
     - ``release_restart_order`` (variant A, seed 2)
   * - S29
     - In variant B both schedulers issue in one cycle, and the warp of
       scheduler 1 issues the single plain entry it held at the start of the
       cycle. It is then both a warp that issues and, under the new fetch
       rule, a waiting active warp. When the alternation gives the choice to
       the waiting warps, the pointer chooses it, the scheduler bit neither
       decides nor changes, and the alternation counts a meeting of the warp
       with itself. Section 3.5 said the bit decides whenever both schedulers
       issue a warp that can be chosen and one of them is chosen.
     - Low
     - Section 3.5 states that such a warp is also a waiting active warp in
       that cycle, that the bit decides only when the alternation gives the
       choice to the warps that issue, and that it keeps its value when the
       pointer chooses. The testbench follows that text. Taking the issuing
       warps out of the register path would put the issue outputs on it.
     - ``fetch_meet`` (variant B, seed 1)
   * - S30
     - One slot frees while an aged candidate waits and a load wakes warp W.
       The overdue candidate takes the slot, and with single free slots this
       can repeat while aged candidates wait, so W is not active 4 cycles
       after its write although a slot was free. The requirement reads that a
       woken warp becomes eligible within 4 cycles when an active slot is
       free.
     - Medium
     - Kept. Without the overdue candidate ahead of fresh wakes, warps that
       keep waking can hold every freed slot and a candidate waits without a
       bound in freed slots. Section 9.4 states that a slot the overdue
       candidate takes is not free for the wake, and the wake bound is judged
       that way. ``wake_vs_aged`` now reaches a wake that meets two free slots
       while an aged candidate waits. ``elided_two_writes`` no longer
       reaches the same situation from a restarting write and is listed in
       the known issues, as is the narrower reading.
     - ``wake_vs_aged`` (variant A), ``aged_order``, the wake-bound and
       overdue-bound assertions
   * - S31
     - Variant B, 31 load tags in use, loads returning every second cycle.
       Successive top warps of scheduler 1 with load heads claim the tag
       reservation in turn. Each reservation kept the highest free tag from
       a load warp of scheduler 0 for one cycle, so that warp lacked a tag in
       every second cycle with nothing saturated and was selected after 18
       cycles. The issue-bound assertion fired on this legal input.
     - High
     - The reservation keeps tags only from the other warps of its own
       scheduler (section 9.3). The other scheduler is offered a tag only
       when two or more are free and never the one offered to the holder,
       so the holder still gets the first tag that frees.
     - The variant B tag case of the issue unit testbench,
       ``tag_reserve_both``, ``tag_collector_loss``,
       ``saturated_tag_order``, the issue-bound assertion
   * - S32
     - Variant A with the LSU always ready. Both LSU places are taken in one
       cycle of every three, and the place-limit rule of section 9.4 counts
       each such cycle as saturation, so a warp with a store head restarts
       its window every third cycle. A fault that clears its wait count
       while it lacks a place leaves it unselected for 200 cycles, and a
       check written from the bound with exemptions stays silent.
     - Medium
     - A third bound counts only the cycles in which the warp is ready in
       every respect, from the cycle it becomes dependency-ready, with no
       exemption. It follows from the starvation order of section 9.3 (8
       cycles before the warp starves, then at most one to each of the 7
       other active warps).
     - The ready-cycle assertion of the issue checker in every test and in
       the issue unit testbench. The fault was planted on a copy and caught
       there (Verification Plan)
   * - S33
     - Two parked fetch responses can both be written, and the warp of the
       later one halts on a load error in the cycle the first is written. Its
       response is discarded, while section 3.5 and the collision row said
       it would be written in the next cycle.
     - Medium
     - Section 3.5 and the collision row say that such a response is
       discarded.
     - ``halt_parked_fetch``, the park-bound assertion of the fetch checker
   * - S34
     - Variant B with a fetch response in every cycle. The fetch unit wrote
       the lowest ready park slot first and parked each new response in the
       lowest free slot, so slot 0 was refilled and written in every cycle
       and slot 1 waited as long as responses kept reaching empty buffers.
       The specification text had been changed ahead of the design.
     - Medium
     - The fetch unit keeps which slot was filled earlier in one register
       bit and writes that slot first. The fetch checker asserts the order
       and the two-cycle bound.
     - ``fetch_saturation`` (both variants, seeds 1 and 2), the order
       monitor, the park-order and park-bound assertions
   * - S35
     - "For a follower its pipe is the pipe of the place it needs" could be
       read as applying to a refusing port as well, so two checkers could
       exempt an IADD that follows an RCP on different ports.
     - Low
     - Section 9.4 says the follower clause belongs to the place-limit rule,
       and that a refusing port counts only for the pipe of the instruction
       itself.
     - Reading only
   * - S36
     - The sentence on result entries in section 9.4 named the SFU and the
       ALU and left out the LSU, which dispatches without a result entry.
     - Low
     - Section 9.4 says that loads and stores need no result entry, and
       that full LSU result entries show as no tag offered.
     - Reading only
   * - S37
     - While ``CTRL.ISSUE_EN`` is 0 a warp can meet every condition of
       section 9.2 for 20 cycles, so the ready-cycle bound, which has no
       exemption, would fail as written.
     - Medium
     - Section 9.2 says that no warp is ready in every respect while
       ``CTRL.ISSUE_EN`` is 0, as the design and the trace already do.
     - ``issue_enable``, the ready-cycle assertion
   * - S38
     - Section 9.4 said that its bounds are checked by assertions, and no
       assertion checked the new ready-cycle bound.
     - Medium
     - The issue checker asserts it.
     - The ready-cycle assertion of the issue checker
   * - S39
     - Variant B. Warps 4 and 7 have parked responses, warp 4's parked
       first. Both issue their last entries in one cycle, and a load error
       halts warp 4 in it. In the next cycle the design discards warp 4's
       response and writes warp 7's, while the text asked for warp 4's to
       be written first.
     - Medium
     - A parked response can be written only while its warp is live
       (section 3.5), so only warp 7's can be written in that cycle.
     - Reading and the park-order assertion, which judges only live warps
   * - S40
     - Section 9.3 still said that the holder of the tag reservation is
       offered every free tag, which the new sentence on the other scheduler
       contradicts.
     - Low
     - It now says that the holder is offered a tag whenever one is free.
     - Reading only

3. Cases That Held
==================

The reviews of the scheduling fixes (S16 to S23), of the registered fetch
request port, counter events and register file write port, of the hold of
warps released without a head, of the restart of candidates without a
head, of the three changes of S29 and S30 and of the changes of S31 to S40
also worked the following cases through the rules and found no fault.
The review of the registered ports found no case to add to the findings. The
following table lists each case with the test that covers it, or says that
it was checked by reading only.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Covered by
   * - Two top warps of variant B want the last free tag. The favoured
       scheduler takes it, the other claims the reservation and is favoured
       in the next cycle.
     - ``tag_reserve_both``
   * - A load that follows an RCP takes an SFU and an LSU place in one
       collector, and the counts stay within 2, 2 and 3.
     - ``quota_cap``, ``random_stress``
   * - A follower held when the cap is reached waits behind its older
       instruction without deadlock.
     - ``quota_cap``, ``lsu_stall_follower``
   * - ``CTRL.ISSUE_EN`` falls while the tag reservation holds. It is kept,
       no warp takes a tag, and its warp is selected in the first enabled
       cycle.
     - ``issue_enable``
   * - The reservation holder is halted by an older load's error, and the
       reservation ends after that cycle. A holder cannot exit while its
       head is a load.
     - ``reserve_halt``
   * - The cap cannot starve an SFU warp, because places free as the SFU
       drains and the top warp's place reservation takes the next one.
     - ``starvation_intermittent``, ``random_stress``
   * - A barrier release in the cycle of the load write gives the release
       class, and a load written after the release gives the wake class.
     - ``release_wake``, ``double_wake``
   * - A warp demoted in the cycle its load is written is a wake candidate
       in the next cycle.
     - ``wake_vs_aged``, ``random_stress``
   * - A fetch response arrives with both park slots taken, including an
       error response. It is dropped, the request clears and the pair is
       requested again.
     - ``park_full_drop``, ``fetch_error``
   * - A taken branch never meets a parked or outstanding fetch, because a
       warp is requested ahead only past an entry without control effect.
     - ``park_full_drop``, ``fetch_error``
   * - A warp exits, halts or faults with a fetch response outstanding or
       parked. The response is dropped or the slot discarded, and the
       request clears.
     - ``fetch_error``, ``divergent_fault`` (outstanding),
       ``halt_parked_fetch`` (parked at a load error), reading only (parked
       at a precise fault)
   * - A reset falls in the cycle of a fetch response. Park slots and
       requests clear and ``ic_req_valid`` is low in reset.
     - ``reset_mid``, ``random_reset``
   * - A bank write lands one cycle after its result is accepted. A
       dependent reader is selected no earlier than the cycle after the
       pending bit clears and reads the macro one cycle later, so it sees
       the write. Accumulate chains write in order.
     - ``forward_full_partial``, ``dep_pair``, ``accumulate_chain``, the
       register file assertion on reads of a row written in the cycle before
   * - A counter clear or freeze meets an event in the same cycle, and a
       read follows an event in the next cycle. The 48-bit value stays
       consistent.
     - ``apb_regs``, the counter assertions
   * - A warp leaves a barrier with an empty instruction buffer and one load
       outstanding that its next instruction reads. It is held, its pair is
       fetched with the active warps, and the write of the load makes it a
       wake candidate in the next cycle, active 2 cycles after the write.
     - ``release_headless``
   * - The head of a held warp arrives while its load is outstanding and
       reads no load result. The warp is a barrier-release candidate in the
       arrival cycle and keeps that class until it is promoted.
     - ``release_headless``
   * - The head of a held warp arrives in the cycle of the write that ends
       the hold, up to 2 cycles before it or up to 3 cycles after it. The
       warp becomes a wake candidate in the cycle after the write in each
       case.
     - ``release_headless`` run by hand with load latencies of 86 to 91
       cycles (variant A)
   * - Held warps of both schedulers of variant B, one woken by its write
       and one released by its fetched head, share the fetch port.
     - ``release_headless`` (variant B)
   * - Barrier releases of 24 warps meet load wakes of 8 others while
       fetches take 25 to 45 cycles. Held warps leave the hold through their
       writes (43 times in variant A and 97 in variant B, counted in a run
       with a monitor on the pool) and meet the wake bound.
     - ``release_wake_slow_fetch``
   * - A held warp's load returns an error. The warp halts and drains, and
       a warp launched into the freed slot starts with no hold and goes
       through the hold again at its own barrier.
     - ``release_hold_fault``
   * - The shortest barrier wait is 2 cycles, and the warp leaves its slot
       in the first, so a warp without a head is always marked as unfetched
       since the barrier before it is released.
     - Reading only
   * - Tags in use and wait counts at their limit do not meet the hold,
       which changes neither the issue scheduler nor the load tags.
     - Reading only
   * - The head of a candidate without a head arrives in the cycle of the
       write it reads. The pending bit of that register is still set in that
       cycle, so the head waits and the warp leaves the candidates without a
       restart, and it returns in the next cycle as a wake candidate in its
       first cycle.
     - Reading only
   * - The head arrives between two writes. A head that reads the second
       write takes the warp out of the candidates until that write, after
       which it is a wake candidate in its first cycle. A head that reads the
       first write, or neither, keeps the place and class the first write
       gave, and the second write no longer restarts it.
     - Reading only
   * - A write restarts a candidate in the cycle it is promoted. The
       promotion uses the rank of that cycle and the restart has no effect,
       so the warp is active in the next cycle.
     - Pool unit testbench, which requires the case to be seen
   * - Two candidates restart in one cycle, or one restarts while another
       becomes a candidate for the first time. Both have waited no cycle,
       and the older one ranks first, as for two warps that enter together.
       The pool checker orders them the same way.
     - Pool unit testbench, whose runs of variant A seed 2 and variant B
       seed 2 promote one of such a pair of wake candidates
   * - A candidate restarts while an aged candidate waits. It passes the aged
       candidate only in its first 4 cycles and is promoted at most once per
       stay in the pending pool. It restarts at most once per load or SFU
       result that was outstanding when it left the active pool, because it
       issues nothing while pending, and only until its head arrives. Each
       write still makes at most one fresh wake candidate, as before the
       restart. A candidate without a head that had aged loses that rank at
       each restart, at most as often.
     - Pool unit testbench, whose variant A runs promote restarted
       candidates past aged ones
   * - A restarted candidate halts on a load error. The error write may
       restart it, and it is halted and leaves the candidates in the next
       cycle. A pending warp cannot reach a barrier, because it issues
       nothing.
     - ``release_hold_fault``, reading only for the restart
   * - In variant B each scheduler restarts only candidates it owns, and the
       pair order of one scheduler never meets a warp of the other.
     - Pool unit testbench (variant B)
   * - A warp exits with loads outstanding, and their writes still show as
       long-latency writes. The warp drains and is neither running nor a
       candidate, so it cannot restart. A wake bit that the draining warp may
       hold is cleared by the next launch into the slot, which waits for the
       drain.
     - ``exit_loads_outstanding``, ``load_error_after_exit``, reading only
       for the restart
   * - The single entry fetched for in variant B is always a plain
       instruction, so no branch, exit or barrier takes effect while its
       request is outstanding. A taken branch empties the buffer. After a
       halt or exit a parked or arriving response is dropped.
     - ``halt_parked_fetch`` (variant B, seeds 1 and 2), ``park_full_drop``
       (variant B)
   * - Variant A fetch is unchanged by the new rule, because with one
       scheduler no park slot opens the register path for a warp with one
       entry.
     - The variant A tests of fetch and park
   * - A warp demoted with one plain entry is still requested in its
       demotion cycle, and its response parks for the whole load latency.
       No throughput is lost and no deadlock follows, because a response for
       an empty buffer never needs the park.
     - ``aged_order`` (variant B, 1.673 instructions per cycle against
       1.631 before the change)
   * - Collector cap: places are checked at selection and a follower's place
       appears only from the next cycle, with one selection per scheduler per
       cycle, so no more than 3 collectors of a scheduler hold SFU or LSU
       work. A collector that takes both places counts once. A collector
       freed by a reserved pipe cannot be taken by the other pipe, which is
       then at its quota of 2.
     - ``quota_cap``, ``cap_alu_share``, ``cap_load_share``,
       ``lsu_stall_follower``, the collector-occupancy check of the
       testbench
   * - Promotion pick: with one free slot only the overdue candidate is
       promoted, with two the overdue candidate and the first fresh wake.
       Other wake, launch and release candidates never pass an aged one.
       Two candidates that age in one cycle are ordered by launch age, and a
       restarted candidate ranks behind a warp that entered in the same
       cycle, in the design and in the checker.
     - ``aged_order``, ``aged_promotion``, ``double_wake``, the overdue-bound
       assertion
   * - The new promotion bound holds, because an aged candidate can only be
       passed by candidates that aged earlier. The 16-cycle issue bound under
       the cap rests on the exemption of section 9.4 and on the place
       reservation of the top warp.
     - ``cap_load_share`` (variant A, seed 1), the issue-bound assertion
   * - A new fetch response in a cycle in which both parked responses can
       be written parks behind them. With one response per cycle the park
       slots act as a two-cycle delay line and stay within the bound. A
       response that meets the issue emptying its buffer parks for one cycle.
     - ``fetch_saturation``, the park-bound assertion
   * - Two variant B early requests made with one park slot free lose the
       second response, which costs one request. The rotating pointer serves
       a waiting warp within 31 of its choices and gets every second
       contested choice, and the scheduler bit alternates.
     - ``fetch_meet``, ``fetch_saturation``
   * - A 40-cycle SFU that fills the four SFU result entries, and a barrier
       release of 8 warps with load or store heads, are both exempted by the
       place limits. A shortage of ALU result entries and bank conflicts show
       as full collectors, and the shared SFU and LSU dispatch registers of
       variant B as full places.
     - ``sfu_slow``, ``lsu_place_barrier``, ``bank_bound_alu``, the
       issue-bound assertion
   * - A place reservation blocks a warp for at most one cycle after an
       exempt cycle. A collector reservation counts as saturation. Control
       and elided heads are selected within 15 cycles, and a follower either
       waits behind its older instruction or is held by the place limits.
     - ``quota_cap``, ``lsu_stall_follower``, the issue-bound assertion
   * - With the reservation of one scheduler, its holder still gets the
       first tag that frees, because its scheduler is favoured. Two
       reservations never shut each other out (S8), and the other scheduler
       cannot take every returning tag (S22). While a reservation is kept no
       tag is free, so the change matters only in the first cycle of a hold.
     - ``tag_reserve_both``, ``tag_collector_loss``, the variant B tag case
       of the issue unit testbench
   * - The ready-cycle bound holds with wait counts at 31 and ties, a
       nonzero wait count at the start, the greedy warp, reservations and
       ready cycles scattered between cycles that lack a resource. The
       longest count seen was 11 ready cycles.
     - The ready-cycle assertions of the issue checker and the testbench

4. Malvasia-LSU
===============

4.1 Scope
---------

The plan of Malvasia-LSU was reviewed before design work by a reviewer who had
no part in it and who had the requirements, the plan and the LSU port and
memory rules of Malvasia-WS. Its cases LSU-1 to LSU-5 were fixed in the plan.
The block as built was then reviewed by a second reviewer who had no part in
the design and who read the requirements, the plan, its review and the
Malvasia-LSU Interface Specification, but no RTL or testbench. That review
added LSU-6 to LSU-14. Every fix is part of the Malvasia-LSU Interface
Specification. Of the protocol models of section 4.4, the message model was
written and run before the line tracker and the load assembly were built, and
the cycle model was finished while they were being written. Its results
changed no rule of the RTL. The last column names the
tests that cover each case, all of them in the suite that ``make test`` runs.

4.2 Findings
------------

The following table lists each failing case, its severity, the fix and the
test that covers it.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 34 15

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - LSU-1
     - Load tag 4 has lanes 0 to 7 global in one line and lanes 8 to 15
       shared without conflict. The shared part writes its lanes and sets its
       done flag in the cycle in which the only R takes the line count to
       zero. If each path checks completion against the other's registered
       state, neither pushes and the tag hangs. If each looks at the other's
       next state, both push and the tag is answered twice.
     - High
     - One completion check per tag, from the combined next state of the line
       count, the last-line flag and the shared-done flag, with exactly one
       push. The cycle model has the shared completion as an event of its
       own.
     - ``mixed_complete_meet`` (the meeting is counted and required, at fixed
       and random AXI latency), the cycle model
   * - LSU-2
     - Variant B of Malvasia-WS at 85 % ALU busy needs 0.106 loads per
       cycle. With 32 tags the mean tag lifetime can be at most 301 cycles,
       but a 300-cycle AXI latency plus the LSU's own cycles gives at least
       308, which caps ALU busy at 83.1 %.
     - High
     - The joint condition is the core's: 300 cycles from request transfer to
       response transfer at the LSU port, so the AXI latency is 300 less the
       LSU's own cycles (294 from AR transfer to R, with the AR 4 cycles after
       the take and the response 2 cycles after the R).
     - ``joint_loads`` (both variants, seeds 1 and 2): every load takes
       300 cycles at the port with an AXI latency of 294 cycles, and the ALU
       is busy 85.4 to 85.6 % of cycles in variant B
   * - LSU-3
     - Load tag 7 with lanes inside window W0 waits in the input register.
       An APB write moves ``SMEM_BASE``, and the request is split with the
       new window, so its lanes read global memory.
     - Medium
     - The enable bit and ``SMEM_BASE[31:13]`` are copied into the input
       register with the request, and the split uses the copy.
     - ``window_change``
   * - LSU-4
     - Load tag 2 takes read entry 9 and ARREADY is held low. A stray R with
       ID 9 is taken as entry 9's data. A stray B likewise retires the head
       write before its AW went out.
     - Low
     - Each read entry has an issued bit set when its AR transfers, and R
       matches only issued entries. B counts only against writes whose AW has
       transferred.
     - ``stray_responses``, the message model
   * - LSU-5
     - AR is valid four cycles after the take, against a target of three.
       With ten shared and ten global loads completing together, either the
       six-cycle shared bound or the bound after the last R is missed.
     - Low
     - The AR target is four cycles, and both latency bounds are stated for
       an empty completion queue.
     - ``perf_targets``, ``latency_contention`` (worst latencies reported)
   * - LSU-6
     - AXI latency 1. Entry 5's AR transfers in cycle 10, and a stray R with
       ID 5 arrives in the same cycle and is dropped. The real R arrives in
       cycle 11. Had the rule that drops an R repeating the previous cycle's
       ID counted every R taken, the real R would be dropped and the load
       would hang.
     - High
     - The rule counts only an R accepted in the previous cycle, as the RTL
       already did. The specification says so.
     - ``review_stray_same_cycle``
   * - LSU-7
     - Two failing B for two lines are taken in cycles 50 and 51. The cycle in
       which a B changes ``STATUS``, ``ERR_COUNT``, the log and ``irq`` was
       not stated. With the update one cycle after the take, the second B
       could be read as taken while ``WRITE_ERR`` read 0 and log its line.
     - Medium
     - A B taken in cycle *t* is applied in *t* + 1, and its status, count
       and log change at the end of *t* + 1, with the log condition read in
       *t* + 1. A dropped R or B sets ``PROTO_ERR`` at the end of *t*.
     - ``review_error_timing``
   * - LSU-8
     - ``WRITE_ERR`` is 0, and a failing B meets a W1C write of 0x6. The
       meeting row said the log keeps the old line, section 10.7 that it is
       written.
     - Medium
     - The meeting row now says the bit is set and the log is written only
       if ``WRITE_ERR`` read 0 in that cycle.
     - ``review_w1c_meet``
   * - LSU-9
     - A stray B carrying SLVERR matched both the failing-B row and the
       dropped-B row of the error table.
     - Medium
     - A dropped R or B changes only ``PROTO_ERR``. ``WRITE_ERR``,
       ``ERR_COUNT`` and the log count only a B that answers a write.
     - ``review_stray_error_b``
   * - LSU-10
     - One-line stores with the B 20 cycles after the AW run at 16 / 23 lines
       per cycle, not one, because a write queue entry is busy for
       *Lb* + 3 cycles. The throughput table gave no latency condition.
     - Medium
     - Section 5.6 gives the rates of the read table, the write queue and the
       tags as functions of the AXI latencies.
     - ``review_throughput_latency``
   * - LSU-11
     - A one-pass shared store taken at *T* makes its memory access at
       *T* + 3, and ``idle`` could be read as high at *T* + 3 or *T* + 4.
     - Medium
     - ``idle`` is high in the cycle after the memory access of the last
       pass, *T* + 4.
     - ``review_idle_shared_store``
   * - LSU-12
     - A setup phase in cycle 100, a reset cycle in 101 and the access phase
       in 102: the outcome of the access was not defined.
     - Medium
     - The APB requester must be reset with the block, and an access whose
       setup phase came before the last reset cycle is abandoned.
     - ``reset_mid`` (the APB requester is reset with the block)
   * - LSU-13
     - A faulty subordinate sends a failing B in the cycle of the AW
       transfer and the real B a cycle later. "Has transferred" could
       include the current cycle.
     - Low
     - B counts only against writes whose AW transferred in an earlier cycle.
     - ``review_stray_same_cycle``
   * - LSU-14
     - A 4-line load with ARREADY high. If an occupied AR register held the
       next line even while it transfers, lines would leave every other
       cycle.
     - Low
     - The tracker holds a line only while its channel register is occupied
       and does not transfer in the same cycle.
     - ``review_multi_line_rate``

4.3 Cases That Held
-------------------

The review of the block as built also worked the following cases through the
specification and found no fault. The following table lists each case with
the test that covers it, or says that it was checked by reading only.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Case
     - Covered by
   * - The ready and leave rules: a full input register always leaves when
       ready is high, one-line streams run at one per cycle and two-line
       streams at one per two cycles.
     - ``perf_targets``
   * - Shared load 6 cycles, AR or AW at *T* + 4, response 2 cycles after the
       last R.
     - ``perf_targets``
   * - Read entry reuse: an R at *r* frees its entry at the end of *r* + 1,
       so a legitimate R never repeats the previous cycle's ID.
     - ``read_tables_full``, ``tag_reuse``
   * - Read after write and write after read with the delayed free: release
       is never early, and a later load always finds the store in the write
       queue.
     - ``store_load_two_warps``, ``write_after_read``, the message model
   * - Store, load, store and load, store, load on one line wait on each
       other in turn.
     - ``random_mix`` (profile with few lines), the message model
   * - The completion queue holds at most 32 tags, takes at most three pushes
       a cycle and keeps the stated order.
     - ``latency_contention``, assembly checker
   * - A tag answered at *t* is reopened at the end of *t* + 2 at the
       earliest, so no late write reaches it.
     - ``tag_reuse``
   * - The response payload is stable while ``lsu_rsp_ready`` is low.
     - Testbench response checks in every test
   * - An APB write and a take in one cycle use the old window.
     - ``window_change``
   * - A shared store pass followed by a load pass of the same word reads the
       new value.
     - ``random_mix``, ``bank_conflict_16``
   * - Duplicate lanes of a store keep the higher lane in both paths, and
       duplicate lanes of a load both get the word.
     - ``broadcast``, ``random_mix``
   * - No circular wait: every wait ends on an R or B that is never held off.
     - ``read_tables_full``, the message model (no deadlock)
   * - Reset: every valid and ready output is low in reset and every port
       transfers in the first cycle after it.
     - ``reset_mid``, ``random_init``
   * - Counter LO then HI across a carry gives one value, and the nine
       counters fill 0x100 to 0x147.
     - ``apb_regs`` (the carry by reading only)
   * - The port matches the Malvasia-WS LSU port signal for signal, with tag
       reuse in the cycle after the response and both readies from
       registers.
     - The joint tests (``joint_loads``, ``joint_barrier``,
       ``joint_load_errors``), with the LSU in place of the core's LSU model
   * - The joint ALU-busy condition in variant B: an AXI latency of 294
       cycles from AR to R keeps about 32 of the 64 read entries busy, so the
       tags stay the only limit.
     - ``joint_loads``: at most 32 reads outstanding on AXI

4.4 Protocol Models
-------------------

The Murphi models of the ordering protocol (Malvasia-LSU Interface
Specification, section 11) were written alongside the line tracker and the
load assembly, the message model first. The following table lists the
counterexamples that they
gave on the way, each with the rule that closes it and its test.

.. list-table::
   :header-rows: 1
   :widths: 5 38 8 34 15

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - LSU-15
     - A load of line 0 is taken in cycle 1, its AR transfers in cycle 4 and
       its R with ID 0 in cycle 5. The entry stays valid and issued until the
       R is applied, so a stray R with ID 0 in cycle 6 is taken as a second R.
     - High
     - An R repeating the ID of the R accepted in the previous cycle is
       dropped and flagged.
     - ``model_stray_r_after_r``
   * - LSU-16
     - A store's AW and W transfer in cycle 4 and its B arrives in cycle 5. If
       the count of unanswered writes fell only when the write queue pops, a
       stray B in cycle 6 would retire the next write.
     - High
     - The count falls in the cycle the B is taken.
     - ``model_stray_b_after_b``
   * - LSU-17
     - The mixed load of LSU-1 in the cycle model: its R is applied in the
       cycle in which its shared part finishes. With the completion checked
       by each path against the other's registered state the load is never
       answered, and against the other's next state it is answered twice.
     - High
     - One check per tag on the combined next state (LSU-1). The committed
       model passes, and both planted copies fail.
     - ``mixed_complete_meet``, ``make model``
