; =============================================================================
; perf_conv8.s
; 3x3 convolution on 8 resident warps
; =============================================================================

; The same 64 by 128 output as perf_conv, split among 8 warps: four column
; strips of 16 lanes and 2 bands of 64 rows, four pixels per loop pass.
; Instructions per cycle are measured while all 8 warps are resident.

.equ W       66
.equ BAND    64
.equ PASSES  16
.equ IN      0x100000
.equ OUT     0x200000
.equ WEIGHTS 0x0f0000

.knob lsu_latency_min=20
.knob lsu_latency_max=40
.knob ic_latency_min=1
.knob ic_latency_max=3
.knob launch_gap=0
.knob max_cycles=200000
.knob target_min_warps=8
.knob.a target_ipc_pct=90
.knob.b target_ipc_pct=170

.include perf_conv_kernel.inc

.launch wg=0 size=8 mask=0xffff pc=start count=8
