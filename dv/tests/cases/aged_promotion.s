; =============================================================================
; aged_promotion.s
; Wake stream against barrier-release and launch candidates
; =============================================================================

; Twenty-four warps loop on a short load and its use, so a wake candidate is
; waiting in almost every cycle. The eight youngest warps meet at a barrier
; every pass. Without the aged rule their release candidates would wait
; behind the wake stream for as long as it lasts.
.knob lsu_latency_min=10
.knob lsu_latency_max=16
.knob max_cycles=200000

stream: s2r r0, lane
        s2r r1, wg
        movi r10, 0
        movi r11, 60
        movi r8, 0
        movi r3, 0x48000
        movi r4, 16
        imad r3, r1, r4, r3
        iadd r3, r3, r0
sloop:  ld r7, [r3+0]
        iadd r8, r7, r8
        iaddi r11, r11, -1
        isetp.gt p2, r11, r10
        @p2 bra sloop
        exit

gather: s2r r0, lane
        movi r10, 0
        movi r11, 24
gloop:  bar
        iadd r1, r0, r0
        imul r2, r1, r0
        iadd r5, r2, r1
        iaddi r11, r11, -1
        isetp.gt p2, r11, r10
        @p2 bra gloop
        exit

.fill 0x48000 64 3 1

.launch wg=0 size=8 mask=0xffff pc=stream count=8
.launch wg=1 size=8 mask=0xffff pc=stream count=8
.launch wg=2 size=8 mask=0xffff pc=stream count=8
.launch wg=3 size=8 mask=0xffff pc=gather count=8
