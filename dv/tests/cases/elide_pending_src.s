; =============================================================================
; elide_pending_src.s
; Elided instructions whose operands a load still holds
; =============================================================================

.knob lsu_latency_min=200
.knob lsu_latency_max=200
.knob max_cycles=20000

start:  s2r r0, lane
        s2r r2, rank
        movi r1, 0x20000
        movi r3, 64
        imad r1, r2, r3, r1
        iadd r1, r1, r0
        movi r9, 0
        isetp.lt p1, r0, r9

        ld r4, [r1+0]
        @p1 iadd r5, r4, r4
        @p1 ld r4, [r1+16]
        @p1 st [r1+32], r4
        @p1 ffma r6, r4, r4, r4
        @p1 cos r7, r4
        @p1 isetp.eq p2, r4, r4
        @p1 bra away
        @p1 exit
        iadd r6, r4, r0
        st [r1+48], r6
        exit

away:   exit

.launch wg=0 size=2 mask=0xffff pc=start count=2
