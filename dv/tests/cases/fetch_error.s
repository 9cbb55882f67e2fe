; =============================================================================
; fetch_error.s
; Instruction fetch errors, needed and not needed
; =============================================================================

.knob max_cycles=20000

; Runs straight into a poisoned pair: fault at its even word
.org 0x100
straight:
        s2r r0, lane
        iadd r1, r0, r0
        imul r2, r1, r1
        iadd r3, r2, r1
bad_a:  iadd r4, r3, r3
        iadd r5, r4, r4
        exit

; Branches to the odd word of a poisoned pair: fault at the odd word
.org 0x200
to_odd: s2r r0, lane
        iadd r1, r0, r0
        bra bad_b
        nop
        nop
bad_b:  iadd r2, r1, r1
        exit

; A poisoned pair that is branched over is never needed
.org 0x300
over:   bra over_end
        nop
        nop
        nop
over_end:
        s2r r0, lane
        iadd r1, r0, r0
        exit

; The branch sits on an odd word, so the following pair may be fetched ahead
; and its error response must be dropped
.org 0x400
over_odd:
        s2r r0, lane
        bra over_odd_end
        nop
        nop
over_odd_end:
        iadd r1, r0, r0
        exit

; The launch address itself is poisoned
.org 0x500
at_launch:
        s2r r0, lane
        exit

.poison_fetch bad_a
.poison_fetch bad_b
.poison_fetch over+2
.poison_fetch over_odd+2
.poison_fetch at_launch

.launch wg=0 size=1 mask=0xffff pc=straight
.launch wg=1 size=1 mask=0x00ff pc=to_odd
.launch wg=2 size=2 mask=0xffff pc=over count=2
.launch wg=3 size=1 mask=0xffff pc=over_odd
.launch wg=4 size=1 mask=0xffff pc=at_launch
