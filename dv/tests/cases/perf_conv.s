; =============================================================================
; perf_conv.s
; 3x3 convolution, one output pixel per thread
; =============================================================================

; The output is 64 columns by 128 rows. The 32 warps split it into four
; column strips of 16 lanes and eight bands of 16 rows. Each thread walks
; down its column, four pixels per loop pass. Two rows of the 3x3 window
; carry over between pixels, so each pixel loads one new row and runs a
; chain of nine multiply-adds.

.equ W       66
.equ BAND    16
.equ PASSES  4
.equ IN      0x100000
.equ OUT     0x200000
.equ WEIGHTS 0x0f0000

.knob lsu_latency_min=20
.knob lsu_latency_max=40
.knob ic_latency_min=1
.knob ic_latency_max=3
.knob launch_gap=0
.knob max_cycles=100000
.knob target_min_warps=8
.knob.a target_ipc_pct=90
.knob.b target_ipc_pct=170

.include perf_conv_kernel.inc

.launch wg=0 size=8 mask=0xffff pc=start count=8
.launch wg=1 size=8 mask=0xffff pc=start count=8
.launch wg=2 size=8 mask=0xffff pc=start count=8
.launch wg=3 size=8 mask=0xffff pc=start count=8
