===========================
Malvasia-WS Design Review
===========================

1. Scope
========

The plan of the block was reviewed before design work by reviewers who had no
part in it and who had only the requirements and the plan. They worked
concrete cases through it and kept only faults they could show. A second
review of the revised plan added cases S1 to S5. Every fix below is part of
the Malvasia-WS Interface Specification and the Malvasia-WS
Microarchitecture. No test has been written yet, so every entry names the test
that will cover it and is marked planned.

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
     - Buffer entry 1 is also checked against the vector or predicate
       destination of entry 0 whenever readiness is computed ahead.
     - Planned: ``dep_pair``, ``cmp_guard``, in both variants
   * - R2
     - Warp A runs ``st [x],r5`` then ``exit``, warp B runs ``bar`` then
       ``ld r6,[x]``. A's store waits in a collector on a denied bank read,
       A counts as finished at once, the barrier releases and B's load
       reaches the LSU before the store.
     - High
     - Exit and fault count a warp as finished only once no collector or
       dispatch register holds an instruction of it, as for a barrier
       arrival.
     - Planned: ``barrier_store_order``
   * - R3
     - ``ld r1`` then ``exit``, and the load returns an error. Exit and fault
       both count the warp as finished, so a barrier releases early or a
       workgroup completes while a warp still runs. A warp at a barrier that
       takes a load error is counted arrived and finished.
     - High
     - Per-warp arrived and finished bits. Only the first of exit and fault
       counts, and a fault after arrival moves the warp from arrived to
       finished. One record per launch, later errors set ``more``.
     - Planned: ``load_error_after_exit``
   * - R4
     - Sixteen warps fault on divergent branches with the interrupt off. The
       queue fills, the eight warps still holding records keep all active
       slots, healthy pending warps are never promoted and the block hangs.
     - High
     - An exited or halted warp leaves its active slot in the next cycle,
       drains outside the pools and is never promoted.
     - Planned: ``fault_queue_full``
   * - R5
     - A warp launched with mask 0x0FFF reaches an unguarded exit. Its guard
       mask is neither full nor zero, so it faults as divergent.
     - High
     - Control takes effect when the guard mask equals the launch mask, is
       elided when it is zero and faults otherwise.
     - Planned: ``partial_mask_control``
   * - R6
     - All 32 load tags are in use. A greedy warp puts a load in collector 0,
       which cannot dispatch, and three younger adds in collectors 1 to 3,
       which may not pass it. No collector is free and the ALU idles for the
       load latency.
     - Medium
     - A load takes its tag at issue and is not ready without one. A warp is
       not ready while an older SFU or LSU instruction of it waits in a
       collector. At most two collectors per scheduler hold SFU and two hold
       LSU instructions.
     - Planned: ``tags_exhausted``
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
     - Planned: ``double_wake`` and the wake-bound assertion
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
     - Planned: ``perf_random_mix``, ``perf_conv``
   * - R9
     - In variant B simultaneous allocations were ordered scheduler 0 first,
       so scheduler 1 lost every shared bank and variant B reached about 1.67
       against 1.7 instructions per cycle.
     - Medium
     - The order of simultaneous allocations alternates every cycle.
     - Planned: ``perf_conv`` in variant B, with per-scheduler issue rates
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
     - Planned: ``perf_conv`` at 8, 16 and 32 warps, ``forward_full_partial``
   * - S1
     - ``r1 = a * b + r1`` has its destination pending, so it can never use
       forwarding and the chained convolution stays at 8/9 = 0.89
       instructions per cycle with 8 warps.
     - High
     - Accumulate chain: an ALU instruction may issue with its destination
       pending when that register is also a forwardable source, its producer
       the only pending writer and the warp has no chain open. The two writes
       keep program order through one bank.
     - Planned: ``accumulate_chain``, ``perf_conv``
   * - S2
     - A load error that returns after a clean exit, or after the warp's
       record has been popped, is lost.
     - High
     - Any first error makes a record, after exit too. The record stays with
       the warp until all its loads have returned and is then queued, so
       later errors set its ``more`` flag.
     - Planned: ``load_error_after_exit``
   * - S3
     - Variant B chooses the half with fewer live warps. Draining warps hold
       slots without being live, so a launch can be accepted into a half with
       no free slot.
     - High
     - The half with fewer occupied slots is chosen, counting draining warps
       and warps that hold a record, and the even half on a tie.
     - Planned: ``launch_half_choice``
   * - S4
     - A steady stream of wake candidates keeps launched and barrier-released
       warps out of the active pool indefinitely.
     - Medium
     - A candidate that has waited 64 cycles is promoted ahead of every class,
       oldest first.
     - Planned: ``aged_promotion``
   * - S5
     - A warp that is ready only one cycle in four, behind the SFU quota,
       restarts its wait count each time and is never forced through, which
       breaks the 16-cycle bound.
     - Medium
     - The wait count runs from the cycle the dependencies clear and is kept
       through collector, quota and tag stalls. A freed resource is reserved
       for the longest-waiting starving warp.
     - Planned: ``starvation_intermittent`` and the issue-bound assertion
