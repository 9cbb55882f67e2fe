; =============================================================================
; joint_barrier.s
; Stores before a barrier read by partner warps after it
; =============================================================================

.knob max_cycles=60000

; Each workgroup owns 0x800 words of each area. The shared area lies in the
; LSU window at 0x60000 and the global area at 0x70000. Odd lanes of the
; mixed access move 0x20000 up, out of the window.
.equ SHARED  0x60000
.equ GLOBAL  0x70000
.equ MIXED   0x60200
.equ CONFLICT 0x60400
.equ OUTSIDE 0x20000

start:  s2r r0, lane
        s2r r1, rank
        s2r r2, wg
        movi r3, 0x800
        imul r4, r2, r3
        movi r5, 16
        movi r6, 4
        xor r7, r1, r6

; Own addresses
        imad r10, r1, r5, r0
        iadd r10, r10, r4
        movi r11, SHARED
        iadd r11, r11, r10
        movi r12, GLOBAL
        iadd r12, r12, r10
        movi r13, 1
        and r14, r0, r13
        movi r15, OUTSIDE
        imul r14, r14, r15
        movi r16, MIXED
        iadd r16, r16, r10
        iadd r16, r16, r14
        imad r17, r0, r5, r1
        iadd r17, r17, r4
        movi r18, CONFLICT
        iadd r17, r17, r18

; Partner addresses, rank xor 4
        imad r20, r7, r5, r0
        iadd r20, r20, r4
        movi r21, SHARED
        iadd r21, r21, r20
        movi r22, GLOBAL
        iadd r22, r22, r20
        movi r23, MIXED
        iadd r23, r23, r20
        iadd r23, r23, r14
        imad r24, r0, r5, r7
        iadd r24, r24, r4
        iadd r24, r24, r18

; Values
        movi r30, 1000
        imad r31, r2, r30, r10
        iaddi r32, r31, 0x111
        iaddi r33, r31, 0x222
        iaddi r34, r31, 0x333
        iaddi r35, r31, 0x444

        st [r11+0], r32
        st [r12+0], r33
        st [r16+0], r34
        st [r17+0], r35
        bar

        ld r40, [r21+0]
        ld r41, [r22+0]
        ld r42, [r23+0]
        ld r43, [r24+0]
        iadd r44, r40, r41
        iadd r45, r42, r43
        st [r11+256], r44
        st [r12+256], r45
        bar

        ld r46, [r21+256]
        ld r47, [r22+256]
        iadd r48, r46, r47
        exit

.launch wg=0 size=8 mask=0xffff pc=start count=8
.launch wg=1 size=8 mask=0xffff pc=start count=8
.launch wg=2 size=8 mask=0x0fff pc=start count=8
