; =============================================================================
; elided_two_writes.s
; Elided head demoting a warp with a load and an RCP outstanding
; =============================================================================

; Each of 24 warps loops on a load, then an RCP and an elided instruction that
; reads both in the next pair, then an instruction at the pair after that
; reads the load only. Fetch takes 30 cycles, so the elided head issues about
; 31 cycles after the load with both results outstanding, and the warp leaves
; the active pool without a head. The RCP lands about 14 cycles later and
; makes the warp a wake candidate. A load of 46 to 60 cycles then lands before
; the next pair arrives, and the wake bound is judged from that second write.
; The loops run 8 to 31 times by rank, so warp slots free throughout the run,
; and the short warps launched into them wait as launch candidates and turn
; aged while the active slots churn.
.knob ic_latency_min=30
.knob ic_latency_max=30
.knob lsu_latency_min=36
.knob lsu_latency_max=66
.knob max_cycles=200000

.org 0
start:  s2r r0, lane
        s2r r1, rank
        movi r2, 0x70000
        movi r3, 32
        imad r2, r1, r3, r2
        iadd r2, r2, r0
        isetp.ne p1, r0, r0
        movi r4, 1
        i2f r4, r4
        movi r7, 0
        movi r20, 0
        movi r21, 8
        iadd r21, r21, r1
        movi r9, 0              ; puts the loop at an even address
loop:   ld r5, [r2+0]
        iadd r8, r0, r0
        rcp r6, r4
        @p1 iadd r9, r5, r6
        iadd r7, r5, r7
        iadd r10, r6, r6
        iaddi r21, r21, -1
        isetp.gt p2, r21, r20
        @p2 bra loop
        st [r2+16], r7
        exit

.org 64
late:   s2r r0, lane
        movi r20, 0
        movi r21, 20
        movi r22, 1
lloop:  iadd r22, r22, r0
        iaddi r21, r21, -1
        isetp.gt p2, r21, r20
        @p2 bra lloop
        exit

.fill 0x70000 800 3 1

.launch wg=0 size=24 mask=0xffff pc=start count=24
.launch wg=1 size=8 mask=0xffff pc=late count=8
.launch wg=2 size=8 mask=0xffff pc=late count=8
