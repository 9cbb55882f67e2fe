; =============================================================================
; warp_state_reads.s
; Launches, barriers, exits and load errors under register reads
; =============================================================================

.knob launch_gap=3
.knob lsu_latency_min=4
.knob lsu_latency_max=80
.knob max_cycles=200000

; Groups of four warps meet at two barriers and exit. In some groups a warp
; loads a poisoned word after the last barrier and halts while it waits for
; the data, and in others a warp exits with loads outstanding. The testbench
; reads the warp registers all through the run.

meet:   s2r r0, lane
        s2r r1, rank
        iadd r2, r0, r1
        bar
        iadd r3, r2, r0
        imul r4, r3, r2
        bar
        iadd r5, r4, r3
        exit

late:   s2r r0, lane
        s2r r1, rank
        iadd r2, r0, r1
        iadd r2, r2, r1
        imul r2, r2, r0
        bar
        iadd r3, r2, r0
        bar
        iadd r5, r3, r3
        iadd r5, r5, r3
        exit

failing: s2r r0, lane
        s2r r1, rank
        movi r6, 0xC0400
        iadd r6, r6, r0
        bar
        iadd r3, r0, r1
        bar
        ld r7, [r6+0]
        iadd r5, r7, r3
        iadd r5, r5, r3
        exit

leaving: s2r r0, lane
        s2r r1, rank
        s2r r2, wg
        movi r6, 0xD0000
        movi r4, 64
        imad r6, r1, r4, r6
        movi r4, 512
        imad r6, r2, r4, r6
        iadd r6, r6, r0
        bar
        ld r7, [r6+0]
        ld r8, [r6+16]
        bar
        ld r9, [r6+32]
        exit

.poison_load 0xC0400

.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=leaving
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=failing
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=leaving
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=leaving
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=failing
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=leaving
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=failing
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0x00ff pc=late
.launch wg=7 size=4 mask=0x00ff pc=leaving
.launch wg=7 size=4 mask=0x00ff pc=meet
.launch wg=7 size=4 mask=0x00ff pc=failing
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=leaving
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=failing
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=leaving
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=leaving
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=leaving
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=failing
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=leaving
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=leaving
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=failing
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=leaving
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=leaving
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=leaving
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=failing
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=leaving
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=leaving
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=leaving
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=leaving
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=leaving
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=failing
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=leaving
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=leaving
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=leaving
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=failing
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=leaving
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=leaving
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=leaving
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=leaving
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=leaving
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=leaving
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=leaving
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=leaving
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=failing
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=leaving
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=leaving
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=failing
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=leaving
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=leaving
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=leaving
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=leaving
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=failing
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=leaving
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=leaving
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=failing
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=leaving
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=leaving
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=failing
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=leaving
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=leaving
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=failing
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=failing
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=leaving
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=leaving
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=failing
.launch wg=0 size=4 mask=0xffff pc=late
.launch wg=0 size=4 mask=0xffff pc=leaving
.launch wg=0 size=4 mask=0xffff pc=meet
.launch wg=0 size=4 mask=0xffff pc=failing
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=meet
.launch wg=1 size=4 mask=0xffff pc=late
.launch wg=1 size=4 mask=0xffff pc=leaving
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=2 size=4 mask=0xffff pc=late
.launch wg=2 size=4 mask=0xffff pc=failing
.launch wg=2 size=4 mask=0xffff pc=meet
.launch wg=3 size=4 mask=0xffff pc=failing
.launch wg=3 size=4 mask=0xffff pc=late
.launch wg=3 size=4 mask=0xffff pc=leaving
.launch wg=3 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=failing
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=4 size=4 mask=0xffff pc=meet
.launch wg=4 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=leaving
.launch wg=5 size=4 mask=0xffff pc=meet
.launch wg=5 size=4 mask=0xffff pc=late
.launch wg=5 size=4 mask=0xffff pc=failing
.launch wg=6 size=4 mask=0xffff pc=meet
.launch wg=6 size=4 mask=0xffff pc=failing
.launch wg=6 size=4 mask=0xffff pc=late
.launch wg=6 size=4 mask=0xffff pc=leaving
.launch wg=7 size=4 mask=0xffff pc=meet
.launch wg=7 size=4 mask=0xffff pc=failing
.launch wg=7 size=4 mask=0xffff pc=late
.launch wg=7 size=4 mask=0xffff pc=meet
