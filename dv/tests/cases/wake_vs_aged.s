; =============================================================================
; wake_vs_aged.s
; Load wakes meeting freed slots with aged candidates
; =============================================================================

; Thirty-two warps loop on two short loads, so the active pool is always full
; and nearly every candidate turns aged before it is promoted. The first load
; is used by the next instruction of its fetch line, and its warp leaves the
; pool two cycles after the issue. The second load is used across a line
; boundary, and its warp leaves when the next line arrives. The two kinds of
; departure fall in one cycle now and then, and a load wake landing just
; before then finds two slots free with the overdue candidate waiting.
.knob lsu_latency_min=10
.knob lsu_latency_max=16
.knob max_cycles=100000

start:  s2r r0, lane
        s2r r2, warp
        movi r3, 32
        movi r4, 0x70000
        imad r2, r2, r3, r4
        iadd r2, r2, r0
        movi r20, 0
        movi r21, 0
        movi r22, 16
        movi r23, 0
wloop:  ld r5, [r2+0]
        iadd r20, r20, r5
        iadd r10, r0, r0
        ld r6, [r2+0]
        iadd r21, r21, r6
        iaddi r22, r22, -1
        isetp.gt p1, r22, r23
        @p1 bra wloop
        iadd r20, r20, r21
        st [r2+0], r20
        exit

.fill 0x70000 1024 5 1

.launch wg=0 size=16 mask=0xffff pc=start count=16
.launch wg=1 size=16 mask=0xffff pc=start count=16
