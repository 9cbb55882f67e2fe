; =============================================================================
; illegal_opcode.s
; Illegal opcodes, taken and skipped
; =============================================================================

.knob lsu_latency_min=100
.knob lsu_latency_max=100
.knob max_cycles=20000

; Older ALU work completes before the fault
after_alu:
        s2r r0, lane
        iadd r1, r0, r0
        imul r2, r1, r1
        .word 0x7f00000000000000
        exit

; First instruction illegal
first:  .word 0x0400000000000000
        exit

; Load outstanding at the fault
after_load:
        s2r r0, lane
        movi r1, 0xa0000
        iadd r1, r1, r0
        ld r2, [r1+0]
        .word 0x2f00000000000000
        exit

; Illegal word fetched with its pair but skipped by a branch
skipped:
        s2r r0, lane
        bra over
        .word 0xff00000000000000
over:   iadd r1, r0, r0
        exit

.launch wg=0 size=1 mask=0xffff pc=after_alu
.launch wg=1 size=1 mask=0x0f0f pc=first
.launch wg=2 size=2 mask=0xffff pc=after_load
.launch wg=2 size=2 mask=0xffff pc=skipped
.launch wg=3 size=1 mask=0xffff pc=skipped
