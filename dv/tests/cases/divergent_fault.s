; =============================================================================
; divergent_fault.s
; Divergent control while three pipes hold the warp's results
; =============================================================================

.knob lsu_latency_min=120
.knob lsu_latency_max=160
.knob max_cycles=40000

; A load, an SFU op and an ALU op are in flight at the divergent branch. Their
; results must still be written, nothing younger may issue.
branch: s2r r0, lane
        movi r1, 0x30000
        iadd r1, r1, r0
        movi r2, 8
        isetp.lt p1, r0, r2
        movi r3, 2
        i2f r3, r3
        ld r4, [r1+0]
        rsq r5, r3
        iadd r6, r0, r2
        @p1 bra target
        iadd r7, r0, r0
target: exit

exit_f: s2r r0, lane
        movi r1, 0x30100
        iadd r1, r1, r0
        movi r2, 3
        isetp.lt p1, r0, r2
        ld r4, [r1+0]
        ex2 r5, r2
        imul r6, r0, r2
        @!p1 exit
        iadd r7, r0, r0
        exit

bar_f:  s2r r0, lane
        movi r1, 0x30200
        iadd r1, r1, r0
        movi r2, 15
        isetp.lt p1, r0, r2
        ld r4, [r1+0]
        lg2 r5, r2
        fadd r6, r2, r2
        @p1 bar
        iadd r7, r0, r0
        exit

; Healthy warps keep running
worker: s2r r0, lane
        s2r r1, rank
        movi r9, 0
        movi r2, 40
        iadd r3, r0, r1
loop:   imad r3, r3, r3, r0
        iadd r4, r3, r1
        xor r3, r4, r3
        iaddi r2, r2, -1
        isetp.gt p1, r2, r9
        @p1 bra loop
        exit

.launch wg=0 size=1 mask=0xffff pc=branch
.launch wg=1 size=4 mask=0xffff pc=worker count=4
.launch wg=2 size=1 mask=0xffff pc=exit_f
.launch wg=3 size=2 mask=0xffff pc=bar_f
.launch wg=3 size=2 mask=0xffff pc=worker
; Same branch under launch mask 0x00ff is uniform and does not fault
.launch wg=4 size=1 mask=0x00ff pc=branch
