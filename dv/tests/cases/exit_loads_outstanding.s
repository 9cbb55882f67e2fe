; =============================================================================
; exit_loads_outstanding.s
; Exit while loads are outstanding, then reuse of the slots
; =============================================================================

.knob lsu_latency_min=150
.knob lsu_latency_max=300
.knob max_cycles=40000

start:  s2r r0, lane
        s2r r2, rank
        s2r r9, wg
        movi r1, 0x70000
        movi r3, 64
        imad r1, r2, r3, r1
        movi r10, 0x400
        imad r1, r9, r10, r1
        iadd r1, r1, r0
        movi r4, 99
        st [r1+48], r4
        ld r5, [r1+0]
        ld r6, [r1+16]
        ld r7, [r1+32]
        ld r8, [r1+48]
        exit

.launch wg=0 size=4 mask=0xffff pc=start count=4
.launch wg=1 size=4 mask=0x00ff pc=start count=4
; Second instances of both indices run after the first ones complete
.launch wg=0 size=4 mask=0xffff pc=start count=4
.launch wg=1 size=4 mask=0xf0f0 pc=start count=4
