; =============================================================================
; bank_collision.s
; Writebacks meeting four collector reads on one bank
; =============================================================================

.knob max_cycles=20000

; Register r of the warp in slot w sits in bank (r + w) mod banks. The first
; four launches take slots 0 to 3 in both variants, so each program below uses
; only registers with r + w a multiple of 8: every read and write goes to bank 0.

w0:     s2r r8, lane
        movi r16, 3
        movi r24, 5
        iadd r16, r16, r8
        imad r32, r8, r16, r24
        imad r40, r16, r24, r32
        imad r8, r24, r32, r40
        imad r16, r32, r40, r8
        imad r24, r40, r8, r16
        imad r32, r8, r16, r24
        imad r40, r16, r24, r32
        imad r48, r24, r32, r40
        imad r56, r32, r40, r48
        exit

w1:     s2r r7, lane
        movi r15, 3
        movi r23, 5
        iadd r15, r15, r7
        imad r31, r7, r15, r23
        imad r39, r15, r23, r31
        imad r7, r23, r31, r39
        imad r15, r31, r39, r7
        imad r23, r39, r7, r15
        imad r31, r7, r15, r23
        imad r39, r15, r23, r31
        imad r47, r23, r31, r39
        imad r55, r31, r39, r47
        exit

w2:     s2r r6, lane
        movi r14, 3
        movi r22, 5
        iadd r14, r14, r6
        imad r30, r6, r14, r22
        imad r38, r14, r22, r30
        imad r6, r22, r30, r38
        imad r14, r30, r38, r6
        imad r22, r38, r6, r14
        imad r30, r6, r14, r22
        imad r38, r14, r22, r30
        imad r46, r22, r30, r38
        imad r54, r30, r38, r46
        exit

w3:     s2r r5, lane
        movi r13, 3
        movi r21, 5
        iadd r13, r13, r5
        imad r29, r5, r13, r21
        imad r37, r13, r21, r29
        imad r5, r21, r29, r37
        imad r13, r29, r37, r5
        imad r21, r37, r5, r13
        imad r29, r5, r13, r21
        imad r37, r13, r21, r29
        imad r45, r21, r29, r37
        imad r53, r29, r37, r45
        exit

.launch wg=0 size=4 mask=0xffff pc=w0
.launch wg=0 size=4 mask=0xffff pc=w1
.launch wg=0 size=4 mask=0xffff pc=w2
.launch wg=0 size=4 mask=0xffff pc=w3
