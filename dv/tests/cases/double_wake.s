; =============================================================================
; double_wake.s
; SFU and load wakes in one cycle beside barrier releases
; =============================================================================

; Workgroup 0 meets at a barrier every pass. Ranks 0 to 3 then wait on an
; RCP and ranks 4 to 7 on a load, so their results land close together and
; often in one cycle. Workgroup 1 runs a short barrier loop of its own, so
; barrier-release candidates keep appearing while the others wake.
.knob lsu_latency_min=8
.knob lsu_latency_max=24
.knob max_cycles=100000

start:  s2r r0, lane
        s2r r1, rank
        movi r9, 4
        movi r10, 0
        movi r11, 150
        movi r6, 0
        movi r8, 0
        iaddi r12, r0, 1
        i2f r4, r12
        movi r3, 0x40000
        iadd r3, r3, r0
        isetp.lt p1, r1, r9
wloop:  bar
        @p1 bra sfu_side
        ld r7, [r3+0]
        iadd r8, r7, r8
        bra next
sfu_side:
        rcp r5, r4
        fadd r6, r5, r6
next:   iaddi r11, r11, -1
        isetp.gt p2, r11, r10
        @p2 bra wloop
        exit

bstart: s2r r0, lane
        movi r10, 0
        movi r11, 500
bloop:  bar
        iadd r1, r0, r0
        iadd r2, r1, r0
        iaddi r11, r11, -1
        isetp.gt p2, r11, r10
        @p2 bra bloop
        exit

.fill 0x40000 16 100 7

.launch wg=0 size=8 mask=0xffff pc=start count=8
.launch wg=1 size=8 mask=0xffff pc=bstart count=8
