; =============================================================================
; reserve_halt.s
; Load error on the warp a reservation is held for
; =============================================================================

; The first warp loads a poisoned word, then waits on an RCP for the address
; of its second load. Four fillers take the other 31 tags meanwhile,
; so the first warp's second load finds no tag and the warp starves alone,
; holding the tag reservation, until its first load returns an error and
; halts it. The fillers come back for 32 more tags after their first loads
; return, and must get them. Two ALU warps keep the scheduler issuing.

; The SFU takes no request until all 32 tags are in use, so the RCP that the
; second load's address waits for cannot bring that load to the head before
; the fillers hold their tags.
.knob sfu_hold_loads=32
.knob lsu_latency_min=600
.knob lsu_latency_max=600
.knob idle_limit=5000
.knob max_cycles=40000

halted: s2r r0, lane
        movi r2, 0x98000
        iadd r2, r2, r0
        ld r4, [r2+0]
        movi r6, 1
        i2f r6, r6
        rcp r7, r6
        f2i r11, r7
        iadd r12, r2, r11
        ld r5, [r12+16]
        iadd r13, r4, r5
        exit

filler: s2r r0, lane
        s2r r1, rank
        movi r3, 3
        isetp.lt p1, r1, r3
        movi r2, 0x99000
        movi r3, 256
        imad r2, r1, r3, r2
        iadd r2, r2, r0
        movi r20, 0
        movi r21, 0
        movi r22, 2
floop:  ld r4, [r2+0]
        ld r5, [r2+16]
        ld r6, [r2+32]
        ld r7, [r2+48]
        ld r8, [r2+64]
        ld r9, [r2+80]
        ld r10, [r2+96]
        @p1 ld r11, [r2+112]
        iadd r13, r4, r5
        iadd r13, r13, r6
        iadd r13, r13, r7
        iadd r13, r13, r8
        iadd r13, r13, r9
        iadd r13, r13, r10
        iadd r20, r20, r13
        iaddi r22, r22, -1
        isetp.gt p2, r22, r21
        @p2 bra floop
        st [r2+160], r20
        exit

alu:    s2r r0, lane
        movi r9, 0
        movi r2, 300
        i2f r3, r0
aloop:  ffma r3, r3, r3, r3
        fmin r3, r3, r3
        iaddi r2, r2, -1
        isetp.gt p1, r2, r9
        @p1 bra aloop
        exit

.poison_load 0x98000

.launch wg=0 size=1 mask=0xffff pc=halted
.launch wg=1 size=4 mask=0xffff pc=filler count=4
.launch wg=2 size=2 mask=0xffff pc=alu count=2
