; =============================================================================
; launch_half_choice.s
; Launch into the half that is not full of draining warps
; =============================================================================

; The first 32 launches alternate between the halves. Every even slot gets a
; warp that exits with a load outstanding and drains for 2000 cycles. The odd
; slots get four long runners and twelve warps of workgroup 1 that finish
; early. The second use of workgroup 1 waits for its first completion, so it
; launches while the even half is full of draining warps and the odd half
; holds only the runners and has no live warp less than the even half.
.knob lsu_latency_min=2000
.knob lsu_latency_max=2000
.knob launch_gap=0
.knob max_cycles=100000

drain:  s2r r0, lane
        movi r1, 0x50000
        iadd r1, r1, r0
        ld r2, [r1+0]
        exit

runner: s2r r0, lane
        movi r10, 0
        movi r11, 700
rloop:  iadd r1, r0, r11
        imul r2, r1, r1
        iaddi r11, r11, -1
        isetp.gt p2, r11, r10
        @p2 bra rloop
        exit

medium: s2r r0, lane
        movi r10, 0
        movi r11, 30
mloop:  iadd r1, r0, r11
        iaddi r11, r11, -1
        isetp.gt p2, r11, r10
        @p2 bra mloop
        exit

quick:  s2r r0, lane
        iadd r1, r0, r0
        exit

.fill 0x50000 16 5 1
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=2 size=4 mask=0xffff pc=runner
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=2 size=4 mask=0xffff pc=runner
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=2 size=4 mask=0xffff pc=runner
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=2 size=4 mask=0xffff pc=runner
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
.launch wg=0 size=16 mask=0xffff pc=drain
.launch wg=1 size=12 mask=0xffff pc=medium
; Second group on index 1, after the first one completed
.launch wg=1 size=8 mask=0xffff pc=quick count=8
