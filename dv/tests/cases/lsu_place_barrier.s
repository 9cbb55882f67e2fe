; =============================================================================
; lsu_place_barrier.s
; Stores and loads of every warp after each barrier
; =============================================================================

; Thirty-two warps of one workgroup do a little ALU work, meet at the barrier
; and then issue four stores and four loads that depend on nothing pending.
; After each release the eight active warps of a scheduler all have a store at
; their head, and the two LSU places of the scheduler serve them in turn while
; the LSU takes every request and load tags never run out. The address and the
; data of each store sit in one bank, so its two reads follow each other and
; its collector keeps the place longer.
.knob lsu_latency_min=1
.knob lsu_latency_max=80
.knob max_cycles=100000

start:  s2r r0, lane
        s2r r1, warp
        movi r2, 64
        movi r3, 0x50000
        imad r12, r1, r2, r3
        iadd r12, r12, r0
        movi r3, 0x58000
        imad r8, r1, r2, r3
        iadd r8, r8, r0
        movi r44, 0
        movi r40, 6

loop:   iadd r16, r0, r40
        iadd r20, r1, r40
        imul r24, r16, r20
        iadd r28, r24, r0
        bar
        st [r8+0], r16
        st [r8+16], r20
        st [r8+32], r24
        st [r8+48], r28
        ld r56, [r12+0]
        ld r57, [r12+16]
        ld r58, [r12+32]
        ld r59, [r12+48]
        iaddi r40, r40, -1
        isetp.gt p1, r40, r44
        @p1 bra loop

        iadd r60, r56, r57
        iadd r61, r58, r59
        iadd r60, r60, r61
        st [r8+0], r60
        exit

.fill 0x50000 2048 1 3
.launch wg=0 size=32 mask=0xffff pc=start count=32
