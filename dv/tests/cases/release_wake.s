; =============================================================================
; release_wake.s
; Barrier releases meeting load wakes of younger warps
; =============================================================================

; Workgroup 0 has 24 warps that load, wait at a barrier and then use the load.
; Rank 0 uses its load before the barrier, so the release follows its load
; and the other ranks' loads have mostly returned during the wait. Those warps
; are barrier-release candidates. The eight younger warps of workgroup 1 loop
; on a load and its use, so their wakes keep landing beside releases. A warp
; woken in the cycle of a release must still be selectable within 4 cycles.
.knob lsu_latency_min=20
.knob lsu_latency_max=60
.knob max_cycles=100000

group:  s2r r0, lane
        s2r r1, rank
        movi r2, 0x80000
        movi r3, 32
        imad r2, r1, r3, r2
        iadd r2, r2, r0
        movi r6, 0
        movi r9, 0
        movi r20, 0
        movi r21, 120
        isetp.eq p1, r1, r20
gloop:  ld r5, [r2+0]
        @p1 iadd r9, r5, r9
        bar
        iadd r6, r5, r6
        iaddi r21, r21, -1
        isetp.gt p2, r21, r20
        @p2 bra gloop
        st [r2+16], r6
        exit

woken:  s2r r0, lane
        s2r r1, rank
        movi r2, 0x88000
        movi r3, 32
        imad r2, r1, r3, r2
        iadd r2, r2, r0
        movi r8, 0
        movi r20, 0
        movi r21, 150
wloop:  ld r7, [r2+0]
        iadd r8, r7, r8
        iaddi r21, r21, -1
        isetp.gt p2, r21, r20
        @p2 bra wloop
        st [r2+16], r8
        exit

.fill 0x80000 800 11 3
.fill 0x88000 288 5 7

.launch wg=0 size=24 mask=0xffff pc=group count=24
.launch wg=1 size=8 mask=0xffff pc=woken count=8
