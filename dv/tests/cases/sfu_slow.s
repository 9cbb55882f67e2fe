; =============================================================================
; sfu_slow.s
; Eight warps of RCPs on a 40-cycle SFU
; =============================================================================

; Each SFU result comes back 40 cycles after its request, so the four SFU
; result entries serve four RCPs in 40 cycles. RCPs then wait in their
; collectors for a free entry and keep both SFU places of the scheduler,
; although the SFU port is almost never stalled. Variant B runs sfu_slow16
; instead, with eight warps on each scheduler.
.knob sfu_latency=40
.knob max_cycles=40000

.include sfu_slow_kernel.inc

.launch wg=0 size=8 mask=0xffff pc=start count=8
