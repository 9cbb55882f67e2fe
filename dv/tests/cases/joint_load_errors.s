; =============================================================================
; joint_load_errors.s
; Load errors on global lines, with shared lanes beside them
; =============================================================================

.knob lsu_latency_min=20
.knob lsu_latency_max=120
.knob max_cycles=40000

; The LSU window is at 0x60000. Word 0x70005 is poisoned, so a load fails
; when lane 5 of line 0x70000 is in its mask and not otherwise.
.equ SHARED 0x60000
.equ GLOBAL 0x70000

; Whole line: fails
whole:  s2r r0, lane
        movi r1, GLOBAL
        iadd r1, r1, r0
        ld r2, [r1+0]
        iaddi r3, r0, 1
        exit

; Upper lanes only, lane 5 left out: no error
upper:  s2r r0, lane
        movi r1, GLOBAL
        iadd r1, r1, r0
        movi r4, 8
        isetp.ge p1, r0, r4
        @p1 ld r2, [r1+0]
        @p1 iaddi r3, r2, 1
        exit

; Even lanes in the window and odd lanes on a global line. Word 0x70115 is
; poisoned, so the second load fails while its shared part succeeds.
mixed:  s2r r0, lane
        movi r1, SHARED
        iadd r1, r1, r0
        movi r5, 1
        and r6, r0, r5
        movi r7, 0x10100
        imul r6, r6, r7
        iadd r1, r1, r6
        st [r1+0], r0
        ld r2, [r1+16]
        ld r3, [r1+0]
        exit

; Shared lanes and a clean global line
clean:  s2r r0, lane
        movi r1, SHARED
        iadd r1, r1, r0
        movi r5, 1
        and r6, r0, r5
        movi r7, 0x10100
        imul r6, r6, r7
        iadd r1, r1, r6
        st [r1+64], r0
        ld r2, [r1+64]
        iaddi r3, r2, 3
        exit

.poison_load 0x70005
.poison_load 0x70115

.launch wg=0 size=1 mask=0xffff pc=whole
.launch wg=1 size=1 mask=0xffff pc=upper
.launch wg=2 size=1 mask=0xffff pc=mixed
.launch wg=3 size=1 mask=0xffff pc=clean
.launch wg=4 size=1 mask=0x00ff pc=whole
