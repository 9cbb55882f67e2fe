; =============================================================================
; park_full_drop.s
; Early fetch responses overflowing the park while warps wait on loads
; =============================================================================

.knob ic_latency_min=1
.knob ic_latency_max=1
.knob lsu_latency_min=80
.knob lsu_latency_max=80
.knob launch_gap=0
.knob max_cycles=40000

.org 0x100
start:  s2r r0, lane
        movi r1, 0x70000
        iadd r1, r1, r0
        ld r5, [r1+0]
        iadd r2, r0, r0
        iadd r3, r5, r5
        iadd r4, r2, r2
        bra tgt
        iadd r6, r0, r0
        iadd r7, r0, r0
tgt:    iadd r8, r3, r2
        iadd r9, r8, r8
        exit

.org 0x200
serr:   s2r r0, lane
        movi r1, 0x70000
        iadd r1, r1, r0
        ld r5, [r1+0]
        iadd r2, r0, r0
        iadd r3, r5, r5
perr:   iadd r4, r2, r2
        exit

.org 0x300
skill:  s2r r0, lane
        movi r1, 0x80000
        iadd r1, r1, r0
        ld r5, [r1+0]
        iadd r2, r0, r0
        iadd r3, r5, r5
        iadd r4, r2, r2
        exit

.poison_load 0x80000
.poison_fetch perr

.launch wg=0 size=8 mask=0xffff pc=start count=8
.launch wg=1 size=4 mask=0xffff pc=serr count=4
.launch wg=2 size=8 mask=0x0ff0 pc=start count=8
.launch wg=3 size=4 mask=0xffff pc=skill count=4
