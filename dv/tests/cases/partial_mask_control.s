; =============================================================================
; partial_mask_control.s
; Control flow under launch mask 0x0fff
; =============================================================================

.knob max_cycles=20000

; p1 is true and p2 false on every launched lane, the opposite on lanes 12 to
; 15. Guards on p1 therefore take effect and guards on p2 are elided.
start:  s2r r0, lane
        movi r1, 12
        isetp.lt p1, r0, r1
        isetp.ge p2, r0, r1
        bar
        @p1 bar
        @p2 bar
        @!p2 bra skip
        movi r5, 1
skip:   @p2 bra skip2
        movi r6, 7
skip2:  @p2 exit
        nop
        @p1 nop
        @p2 nop
        movi r7, 3
        bra fin
        movi r7, 4
fin:    iadd r8, r7, r6
        movi r9, 3
        movi r10, 0
loop:   iaddi r9, r9, -1
        isetp.gt p3, r9, r10
        @p3 bra loop
        @!p1 bra loop
        @p1 exit
        exit

.launch wg=0 size=3 mask=0x0fff pc=start count=3
.launch wg=1 size=1 mask=0x0fff pc=start
