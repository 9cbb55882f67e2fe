; =============================================================================
; all_demoted.s
; All 32 warps demoted at once, waiting on loads
; =============================================================================

.knob lsu_latency_min=400
.knob lsu_latency_max=400
.knob launch_gap=0
.knob max_cycles=40000

start:  s2r r0, lane
        s2r r1, wg
        s2r r2, rank
        movi r3, 8
        imad r4, r1, r3, r2
        movi r5, 32
        movi r6, 0x60000
        imad r6, r4, r5, r6
        iadd r6, r6, r0
        ld r7, [r6+0]
        iadd r8, r7, r0
        ld r9, [r6+16]
        iadd r10, r9, r8
        st [r6+0], r10
        exit

.launch wg=0 size=8 mask=0xffff pc=start count=8
.launch wg=1 size=8 mask=0xffff pc=start count=8
.launch wg=2 size=8 mask=0xffff pc=start count=8
.launch wg=3 size=8 mask=0xffff pc=start count=8
