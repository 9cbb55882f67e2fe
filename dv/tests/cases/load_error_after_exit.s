; =============================================================================
; load_error_after_exit.s
; Load errors that return after the warp has exited
; =============================================================================

.knob lsu_latency_min=100
.knob lsu_latency_max=250
.knob max_cycles=40000

; One failing load before the exit
single: s2r r0, lane
        movi r1, 0x80000
        iadd r1, r1, r0
        ld r2, [r1+0]
        ld r3, [r1+16]
        exit

; Two failing loads: the record holds either one and sets more
double: s2r r0, lane
        movi r1, 0x80100
        iadd r1, r1, r0
        ld r2, [r1+0]
        ld r3, [r1+16]
        ld r4, [r1+32]
        exit

; Lane 3 fails but is outside the launch mask
clean:  s2r r0, lane
        movi r1, 0x80000
        iadd r1, r1, r0
        ld r2, [r1+0]
        exit

.poison_load 0x80003
.poison_load 0x80105
.poison_load 0x8012c

.launch wg=0 size=1 mask=0xffff pc=single
.launch wg=1 size=2 mask=0xffff pc=double
.launch wg=1 size=2 mask=0xfff7 pc=clean
.launch wg=2 size=1 mask=0x0007 pc=clean
