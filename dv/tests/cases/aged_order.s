; =============================================================================
; aged_order.s
; Aged candidates under a steady excess of warps
; =============================================================================

; Thirty-two warps loop on a 300-cycle load and 16 independent ALU
; instructions before its use. A warp holds an active slot for about 136
; cycles a round and is away for 300, so the warps ask for more slots than
; there are and every candidate waits past the aged limit. Each aged
; candidate must then be promoted before the candidates that came after it.
.knob lsu_latency_min=300
.knob lsu_latency_max=300
.knob max_cycles=200000

start:  s2r r0, lane
        movi r1, 3
        s2r r2, warp
        movi r3, 32
        movi r4, 0x78000
        imad r2, r2, r3, r4
        iadd r2, r2, r0
        movi r20, 0
        movi r21, 0
        movi r22, 6
oloop:  ld r5, [r2+0]
        iadd r10, r0, r1
        iadd r11, r0, r1
        iadd r12, r0, r1
        iadd r13, r0, r1
        iadd r14, r0, r1
        iadd r15, r0, r1
        iadd r16, r0, r1
        iadd r17, r0, r1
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
        @p1 bra oloop
        st [r2+0], r20
        exit

.fill 0x78000 1024 9 1

.launch wg=0 size=16 mask=0xffff pc=start count=16
.launch wg=1 size=16 mask=0xffff pc=start count=16
