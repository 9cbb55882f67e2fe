; =============================================================================
; wake_vs_aged.s
; Load wakes meeting freed slots with aged candidates
; =============================================================================

; Thirty-two warps loop on a 150-cycle load, eight independent ALU
; instructions and the use of the load, so warps keep leaving the active pool
; and loads keep waking pending warps. Launch and wake candidates wait long
; enough to be aged, so a slot that frees as a load wakes a warp is also
; wanted by an aged candidate.
.knob lsu_latency_min=150
.knob lsu_latency_max=150
.knob max_cycles=100000

start:  s2r r0, lane
        movi r1, 3
        s2r r2, warp
        movi r3, 32
        movi r4, 0x70000
        imad r2, r2, r3, r4
        iadd r2, r2, r0
        movi r20, 0
        movi r21, 0
        movi r22, 8
wloop:  ld r5, [r2+0]
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
        iadd r20, r20, r5
        iaddi r22, r22, -1
        isetp.gt p1, r22, r21
        @p1 bra wloop
        st [r2+0], r20
        exit

.fill 0x70000 1024 5 1

.launch wg=0 size=16 mask=0xffff pc=start count=16
.launch wg=1 size=16 mask=0xffff pc=start count=16
