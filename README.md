# Malvasia-WS

Malvasia-WS is the warp scheduler and operand-collection engine of one 16-lane
shader core. It holds 32 resident warps of 16 threads in a two-level
active/pending pool, fetches their 64-bit instructions, tracks register
hazards, issues one instruction per cycle (two in variant B), collects operands
from a banked 128 KiB vector register file and dispatches to external ALU, SFU
and LSU pipes. Divergence is handled by predication alone, and a non-uniform
branch, exit or barrier raises a precise fault.

Both variants are built from one source tree.

| Variant | Top         | Schedulers | Collectors | Banks          | ALU ports |
|---------|-------------|-----------:|-----------:|----------------|----------:|
| A       | `mws_top_a` |          1 |          4 | 4 x 512 x 512b |         1 |
| B       | `mws_top_b` |          2 |          8 | 8 x 256 x 512b |         2 |

## Block diagram

```
              launch / done            instruction cache            APB4, irq
                   |                          |                         |
             +-----v------+   +---------------v--+                +-----v-----+
             | lifecycle  |   | fetch + decode   |                |    csr    |
             | barriers   |   +--------+---------+                | counters  |
             | fault recs +-->         |                          +-----^-----+
             +-----+------+   +--------v---------+                      |
                   |          | instruction bufs |                fault queue
                   |          +--------+---------+
                   |                   | heads
        +----------v------+   +--------v---------+   +-------------+
        | warp pool       +--> issue (per sched) <---+ scoreboard  |
        | active/pending  |   | greedy-then-old  |   | predicates  |
        +-----------------+   +--------+---------+   +------^------+
                                       |                    |
                              +--------v---------+   +------+------+
                              | operand          |   | writeback   |
                              | collectors +     <---+ result bufs |
                              | bank arbiter     |   | write arb   |
                              +---+----------^---+   +--^---^---^--+
                                  |          |          |   |   |
                              +---v----------+---+      |   |   |
                              | register file    <------+   |   |
                              | 1R1W macro banks |          |   |
                              +------------------+          |   |
                              +------------------+          |   |
                              | dispatch regs    +--> ALU --+   |
                              | load tags        +--> SFU ------+
                              |                  +--> LSU ------+
                              +------------------+
```

## Features

- Two variants from one tree: variant A issues one instruction per cycle, variant B two (even and odd warps).
- Per-warp PC, two-entry decoded instruction buffers and fetch arbitration to a 128-bit instruction cache port.
- Scoreboard for 64 vector and 8 predicate registers per warp, with long-latency producers kept apart, ALU result forwarding into collectors and chained accumulation.
- Two-level scheduler: 8 active slots per scheduler picked greedy-then-oldest with a starvation override, demotion on long-latency waits and barriers, oldest-first promotion with an aged-candidate rule.
- Operand collectors (3 slots each) with oldest-first bank arbitration and a bounded wait, over 1R1W banks tiled from ASAP7 `fakeregfile_128x64` macros; registers map to bank (register + warp) mod banks.
- Predication: launch masks, 8 predicate registers per warp, guarded compares merged under the guard, per-lane write masks, elision of fully false instructions.
- Dispatch over valid/ready ports to a 4-cycle ALU (never stalled), a 12-cycle SFU and an out-of-order LSU with 32 load tags; per-bank write arbitration of the result buffers.
- Warp lifecycle: launch, barriers for 8 workgroups, exit with loads outstanding, drain, workgroup completion, a lossless 8-entry fault queue and precise divergent-branch faults.
- APB4 control and status registers with 48-bit issue and stall counters. The register map is in `sw/mws_regs.h`.

## Documents

The documents are in `doc/`: the interface specification (`interface.rst`),
the microarchitecture (`architecture.rst`), the design review table
(`design_review.rst`) and the test plan (`verification.rst`).

## Building and testing

The test command is `.ci/run`, which runs the following make targets.

| Target      | What it does                                                                 |
|-------------|------------------------------------------------------------------------------|
| `lint`      | Verilator `-Wall` and slang on each variant, waivers in `rtl/lint.vlt`        |
| `elab`      | Synthesis elaboration checks: no latch, loop, undriven or multiply driven net |
| `test`      | Reference-model self-test, unit testbenches and all top-level tests on the simulator |
| `formal`    | SymbiYosys proofs of collectors, load tags, result buffers and fault queue    |
| `mutants`   | The mutant table of `dv/mutants`, each fault on a scratch copy                |
| `synth`     | Synthesis of one variant at the slow corner (`make synth VARIANT=a`)          |
| `pnr`       | Layout of one unit (`UNIT=`) under OpenROAD-flow-scripts, not run in CI       |
| `pnr-units` | Layout of every unit and of the glue between them, in turn, not run in CI     |
| `pnr-check` | Sign-off checks on the reports of finished layouts (`syn/check_layout.py`)    |
| `equiv`     | Equivalence of the routed netlist to the RTL, through the synthesized netlist |
| `gls`       | Netlist simulation of the smoke test from unknown values, beside an RTL copy  |

On 8 cores, run alone in a clean clone, `.ci/run` took 21 minutes:
lint, elab, test and formal 13 minutes, `make coverage` 4 minutes and
`make mutants` under 2 minutes.

`make test ONLY='regex' VARIANT=a` runs a subset. The tool commands and
versions behind these targets are in `tools/`, described in
`tools/README.rst`.

## Measured results

The following figures were measured by `make test` on the simulator (seed 1
unless stated). The targets are those of the requirements.

| Figure (test)                                              | Target      | Variant A    | Variant B     |
|------------------------------------------------------------|-------------|--------------|---------------|
| Convolution, 8 warps resident (`perf_conv8`)               | 0.9 / 1.7   | 0.953 IPC    | 1.697 IPC (missed) |
| Convolution, 16 warps (`perf_conv16`)                      | 0.9 / 1.7   | 0.955 IPC    | 1.801 IPC     |
| Convolution, 32 warps (`perf_conv32`)                      | 0.9 / 1.7   | 0.949 IPC    | 1.762 IPC     |
| ALU busy, 24 warps, 300-cycle loads (`random_loads`, 2 seeds) | 85 %     | 91.0 to 91.5 % | 85.4 to 85.6 % |
| Bank-conflict stall, random mix (`perf_random_mix`, 4 seeds) | 8 % maximum | 1.3 to 1.5 % | 0.6 to 1.5 %  |
| Wake to eligible, slot free (wake-bound checker)           | 4 cycles    | checked      | checked       |

Synthesis at the ASAP7 slow corner (`make synth`) gives the following figures
for both variants. The 13 units of the core stay
modules of the netlist, so that each can be laid out and proved on its own.

| Figure (`make synth`, slow corner, 3.0 ns)       | Variant A        | Variant B        |
|--------------------------------------------------|------------------|------------------|
| Cells, macros included                           | 297,955          | 432,106          |
| Flip-flops                                       | 45,936           | 61,878           |
| Area, of which 128 register file macros          | 75,599 um2, 35,224 um2 | 95,331 um2, 35,224 um2 |
| Period by the layout estimate of synthesis       | 1,480 ps         | 1,485 ps         |
| Worst slack, path report before buffering        | +775.2 ps        | +770.2 ps        |
| Worst register-to-register slack, same report    | +1,082.2 ps      | +918.5 ps        |

The following table gives the figures of each unit from the same runs (the
cell report by module and the unit summary of `make synth`). The worst slack is
that of the path report over the unit's register, macro and output ends. The
outputs of the top have +778.3 ps (A) and +781.6 ps (B). Synthesis gives its
layout estimate for the whole design only.

| Unit              | Cells A | Flip-flops A | Area A (um2) | Worst slack A | Cells B | Flip-flops B | Area B (um2) | Worst slack B |
|-------------------|--------:|-------------:|-------------:|--------------:|--------:|-------------:|-------------:|--------------:|
| `mws_fetch`       | 8,379 | 1,239 | 1,083 | +960.2 ps | 8,324 | 1,294 | 1,135 | +872.8 ps |
| `mws_ibuffer`     | 23,038 | 6,656 | 3,463 | +814.8 ps | 24,974 | 6,656 | 3,619 | +803.9 ps |
| `mws_predicate`   | 26,585 | 4,608 | 3,679 | +1,113.8 ps | 34,110 | 4,608 | 4,600 | +958.2 ps |
| `mws_scoreboard`  | 64,732 | 4,576 | 8,194 | +775.2 ps | 68,173 | 4,576 | 8,704 | +770.2 ps |
| `mws_pool`        | 9,063 | 784 | 1,074 | +1,174.2 ps | 5,066 | 528 | 616 | +1,324.9 ps |
| `mws_issue`       | 24,710 | 333 | 2,754 | +1,376.7 ps | 20,073 | 344 | 2,213 | +1,286.9 ps |
| `mws_opc`         | 34,224 | 6,752 | 5,077 | +904.7 ps | 92,410 | 13,537 | 13,702 | +887.0 ps |
| `mws_rf`          | 11,477 | 2,356 | 36,855 | +782.1 ps | 17,746 | 4,432 | 37,769 | +1,158.0 ps |
| `mws_dispatch`    | 23,083 | 4,963 | 3,499 | +958.3 ps | 36,233 | 6,591 | 5,484 | +914.4 ps |
| `mws_writeback`   | 45,673 | 9,413 | 6,472 | +1,068.0 ps | 93,997 | 14,390 | 13,481 | +1,001.3 ps |
| `mws_lifecycle`   | 19,677 | 3,101 | 2,619 | +903.6 ps | 19,527 | 3,101 | 2,624 | +918.5 ps |
| `mws_fault_queue` | 1,543 | 426 | 228 | +1,501.2 ps | 1,539 | 426 | 228 | +1,527.0 ps |
| `mws_csr`         | 3,335 | 729 | 474 | +1,126.4 ps | 6,233 | 1,395 | 897 | +1,051.8 ps |
| Outside the units (`mws_glue`) | 2,436 | 0 | 127 | | 3,701 | 0 | 257 | |

Synthesis builds for speed by default, at a period of its own, and the layout
estimate (wires, clock tree, buffers at the ports) puts that period at about
half the 3.0 ns clock in both variants. The path report takes ideal clocks and
unbuffered nets and has no failing end in any group (register to register,
inputs, outputs, macro pins and macro outputs). Its worst path runs from an
input into the scoreboard in both variants. The longest estimated paths run
from a warp register of the collector unit through the lifecycle unit's arrival
count (A) and from the instruction buffer heads into the scoreboard's chain
registers (B). The counters, the fetch request outputs and the register file
write mask, which failed in earlier runs, are driven from registers.

Keeping the units cost little. The flat netlist of variant A from the same tree
had 301,704 cells, 76,001 um2, a layout estimate of 1,454 ps and a worst slack
of +697.4 ps in the path report. The netlist with the units kept has 297,955
cells and 75,599 um2, and its layout estimate is 26 ps longer. Two runs of
`make synth` on the same tree gave the same netlist, byte for byte, in each
variant.

With `SYN_GOAL=balanced` synthesis of the flat netlists, before the units were
kept, gave the spare time back for area: 262,966
and 385,761 cells, 71,464 and 89,480 um2, a layout estimate that meets the clock
by 4.7 ps and 2.0 ps, and a path report before buffering that fails by
411.0 ps (4,744 ends) and 220.4 ps (896 ends). Every failing end there loads the
outcome of the select loop in the selection cycle: the scoreboard's chain and
pending state, the lifecycle fault records, the instruction buffer shift, the
load tag table and, in variant A, 18 bits of the fetch unit's buffer-empty
copy.

### Layout, equivalence and netlist simulation

The synthesis figures above and the layout, equivalence and netlist simulation
figures of this section were taken on the RTL before the last scheduling
changes (review cases S18, S24 and S25 and the order at the top wait count,
in the pool, scoreboard, issue and fetch units). They have not been taken
again on the RTL of this tree.

The block is laid out unit by unit. Each of the 13 units that `mws_core`
instantiates is held once in the synthesized netlist of each variant, under its
own name. `make pnr VARIANT=a UNIT=mws_fetch` takes the unit's module out of
that netlist (`syn/unit_netlist.py`) and lays it out with the stock flow, from
`syn/config.mk` and `syn/mws.sdc`, at 3.0 ns with the WC and BC corners, in
`build/pnr/a/mws_fetch`. `make pnr-units` runs every unit in turn. The register
file unit (`mws_rf`) has a macro placement of its own (`syn/macro_place.tcl`),
set in the register file section of `syn/config.mk`.

Every unit port takes the delays of the constraints, 900 ps on each input and
each output, so a path from a port to a register or from a register to a port
has 2,100 ps, and a path from a unit input to a unit output has 1,200 ps less
the 50 ps clock uncertainty. No port budget was derived from the whole design,
and the constraints hold no timing exception. From clock tree synthesis on, the
port delays count from a register's clock pin (`syn/port_reference.tcl`),
because the registers at the far end of a port sit on a tree balanced to the
unit's own. Pins are placed on every track of M4 and M6 on the left and right
edges and of M5 and M7 on the top and bottom edges, because the ports of
several units outnumber the tracks of one layer at the default core size.
For the same reason `mws_dispatch` (12,793 port bits in A, 21,364 in B) is
placed at a core utilization of 14 %, `mws_glue` at 15 % and `mws_opc` at
35 %, against 40 % for the others. Hold is repaired with a margin of 20 ps (see below).

The cells outside the units (2,436 in variant A and 3,701 in B, mostly
inverters and buffers on nets between units, the reset buffers and the OR of
the units' busy bits) sit in the top module itself. They are laid out as one
more block, `mws_glue` (`make pnr UNIT=mws_glue`), which `syn/unit_netlist.py`
writes from the top module with the unit instances taken out. Every net bit
that links a glue cell to a unit or to a port of the top becomes a port of the
block, with the same port delays as a unit. The glue has no register, so its
ports keep the ideal clock. The block is written by that script and is not
proved against the top module, but the whole synthesized netlist is proved
against the RTL by `make equiv-rtl`. The wires between the blocks are not part
of any layout figure here.

The following tables give the figures of each block. Cells (without tap and
fill cells), die, utilization and wall time are from `make pnr` (2
threads, on a machine shared with other jobs), slacks, the router DRC count and
routed nets from `make pnr-check`, and the proof of the routed netlist from
`make equiv-pnr`.

Variant A (`VARIANT=a`):

| Block | Cells | Die | Util. | Hold margin | Setup WC, BC (ps) | Hold WC, BC (ps) | DRC | Nets routed | Wall | `pnr-check` | `equiv-pnr` |
|---|--:|--:|--:|--:|--:|--:|--:|--:|--:|---|---|
| `mws_fetch` | 10,444 | 56 x 56 um | 47 % | 20 ps | +299.0, +733.5 | +50.9, +18.6 | 0 | 10,785 of 10,785 | 1.4 min | pass | equal |
| `mws_ibuffer` | 34,267 | 97 x 97 um | 51 % | 5 ps | +786.7, +968.5 | +35.0, +4.4 | 0 | 34,497 of 34,497 | 3.2 min | pass | equal |
| `mws_predicate` | 32,859 | 100 x 100 um | 45 % | 20 ps | +749.4, +949.8 | +68.0, +15.1 | 0 | 33,084 of 33,084 | 6.4 min | pass | equal |
| `mws_scoreboard` | 72,096 | 147 x 147 um | 42 % | 20 ps | +433.0, +792.5 | +86.9, +18.2 | 0 | 73,438 of 73,438 | 7.3 min | pass | equal |
| `mws_pool` | 11,362 | 56 x 56 um | 48 % | 0 ps | +862.3, +1009.6 | +23.1, +7.9 | 0 | 12,547 of 12,547 | 5.7 min | pass | equal |
| `mws_issue` | 31,823 | 87 x 87 um | 46 % | 20 ps | +59.8, +606.4 | +36.9, +19.3 | 0 | 37,962 of 37,962 | 8.1 min | pass | equal |
| `mws_opc` | 57,180 | 124 x 124 um | 48 % | 20 ps | +500.4, +827.4 | +30.1, +18.5 | 0 | 59,895 of 59,895 | 5.0 min | pass | equal |
| `mws_rf` | 29,576 | 316 x 300 um | 44 % | 20 ps | +1371.8, +1684.1 | +45.8, +12.4 | 0 | 39,962 of 39,962 | 10.8 min | pass | equal |
| `mws_dispatch` | 44,918 | 162 x 162 um | 21 % | 20 ps | +444.4, +803.2 | +42.4, +17.1 | 0 | 52,318 of 52,318 | 11.6 min | pass | equal |
| `mws_writeback` | 69,839 | 131 x 131 um | 53 % | 20 ps | +981.5, +1062.0 | +32.5, +18.7 | 0 | 71,558 of 71,558 | 9.4 min | pass | equal |
| `mws_lifecycle` | 24,793 | 85 x 85 um | 46 % | 0 ps | +344.7, +756.8 | +18.2, +7.6 | 0 | 26,418 of 26,418 | 7.8 min | pass | equal |
| `mws_fault_queue` | 2,120 | 28 x 28 um | 51 % | 0 ps | +1518.2, +1790.5 | +38.4, +7.3 | 0 | 2,176 of 2,176 | 2.1 min | pass | equal |
| `mws_csr` | 4,740 | 38 x 38 um | 51 % | 20 ps | +734.1, +959.0 | +45.0, +19.0 | 0 | 4,957 of 4,957 | 1.1 min | pass | equal |
| `mws_glue` | 2,387 | 33 x 33 um | 22 % | 20 ps | +1063.9, +1108.8 | +50.0, +50.0 | 0 | 3,629 of 3,629 | 1.2 min | pass | equal |

Variant B (`VARIANT=b`):

| Block | Cells | Die | Util. | Hold margin | Setup WC, BC (ps) | Hold WC, BC (ps) | DRC | Nets routed | Wall | `pnr-check` | `equiv-pnr` |
|---|--:|--:|--:|--:|--:|--:|--:|--:|--:|---|---|
| `mws_fetch` | 9,914 | 57 x 57 um | 46 % | 0 ps | +295.9, +728.7 | +26.9, +8.1 | 0 | 10,322 of 10,322 | 5.9 min | pass | equal |
| `mws_ibuffer` | 42,565 | 99 x 99 um | 56 % | 20 ps | +772.6, +967.9 | +38.6, +16.6 | 0 | 42,804 of 42,804 | 5.8 min | pass | equal |
| `mws_predicate` | 39,513 | 111 x 111 um | 42 % | 20 ps | +471.6, +827.2 | +46.5, +16.5 | 0 | 39,779 of 39,779 | 11.3 min | pass | equal |
| `mws_scoreboard` | 73,726 | 152 x 152 um | 41 % | 20 ps | +494.2, +828.2 | +87.3, +17.1 | 0 | 75,238 of 75,238 | 9.9 min | pass | equal |
| `mws_pool` | 6,482 | 43 x 43 um | 48 % | 0 ps | +890.8, +1023.5 | +25.5, +7.2 | 0 | 7,152 of 7,152 | 3.7 min | pass | equal |
| `mws_issue` | 24,853 | 78 x 78 um | 44 % | 0 ps | +119.9, +642.2 | +47.4, +19.1 | 0 | 30,502 of 30,502 | 9.2 min | pass | equal |
| `mws_opc` | 132,163 | 202 x 202 um | 44 % | 20 ps | +368.2, +734.7 | +31.3, +17.9 | 0 | 137,614 of 137,614 | 15.5 min | pass | equal |
| `mws_rf` | 47,076 | 316 x 300 um | 46 % | 20 ps | +1464.0, +1678.7 | +30.0, +10.7 | 0 | 59,638 of 59,638 | 6.3 min | pass | equal |
| `mws_dispatch` | 70,305 | 202 x 202 um | 21 % | 20 ps | +370.5, +765.5 | +45.9, +17.4 | 0 | 84,351 of 84,351 | 6.9 min | pass | equal |
| `mws_writeback` | 126,442 | 188 x 188 um | 48 % | 20 ps | +840.1, +1016.6 | +21.2, +15.5 | 0 | 128,744 of 128,744 | 11.5 min | pass | equal |
| `mws_lifecycle` | 25,039 | 85 x 85 um | 47 % | 0 ps | +319.8, +745.4 | +33.9, +7.2 | 0 | 26,728 of 26,728 | 7.4 min | pass | equal |
| `mws_fault_queue` | 2,126 | 28 x 28 um | 51 % | 0 ps | +1537.1, +1799.1 | +29.9, +7.5 | 0 | 2,182 of 2,182 | 3.1 min | pass | equal |
| `mws_csr` | 7,956 | 51 x 51 um | 47 % | 0 ps | +733.2, +959.5 | +22.8, +7.2 | 0 | 8,181 of 8,181 | 5.0 min | pass | equal |
| `mws_glue` | 3,230 | 45 x 45 um | 15 % | 20 ps | +1062.3, +1108.3 | +50.0, +50.0 | 0 | 4,814 of 4,814 | 0.9 min | pass | equal |

The hold margin column gives the margin of hold repair (`HOLD_SLACK_MARGIN`)
of each run. The blocks laid out before the 20 ps margin of `syn/config.mk`
was set ran at 0 ps and were not laid out again. The instruction buffer and the
fault queue of variant A hold nearly every register through a feedback mux. At
20 ps hold repair stopped at its cap of buffers (20 % of the cells) with those
loops short of the margin, and BC hold failed after detailed route by 1.07 ps
(`mws_ibuffer`) and 0.1 ps (`mws_fault_queue`). At 0 ps the instruction buffer
failed by 0.32 ps. Both were therefore laid out again with the margin given on
the command line (`HOLD_SLACK_MARGIN=5` and `0`), and both pass.

Every block of both variants reached the end of the flow and passes
`make pnr-check` and `make equiv-pnr`, with no router DRC violation, every
signal net routed and no negative setup or hold slack at WC and BC. The
tightest setup slack is that of `mws_issue` (+59.8 ps in A, +119.9 ps in B at
WC), on paths from the collectors' free flags (`coll.free`) to the issue
outputs (`issue.taken`, `issue.mask`, `issue.stall`). Such a path runs from a
unit input to a unit output. The register file rows use the macro placement of
`syn/macro_place.tcl`.

`make pnr-check` runs `syn/check_layout.py` over every unit of a variant, or
`UNIT` alone. For each layout it fails on a missing report or report section,
negative setup or hold slack at WC or BC, an unrouted signal net, a violation
left by the router (count of its log and its report), a violation found by a
design rule check of the final layout (`syn/signoff.tcl`), a clock other than
3.0 ns, a port without both a minimum and a maximum delay, and any timing
exception that is not in the constraints with its reason. The router leaves
its DRC report empty when it ends clean, so the check of the final layout
writes its own count line, and a report without that line fails.
`make equiv-pnr` proves the routed netlist of each unit (`6_final.v`) equal to
the unit's module of the synthesized netlist, register by register, with the
register file macros compared at their pins. Together with `make equiv-rtl`
this proves each routed unit against the RTL.

Before the units, variant A was laid out whole twice, on the RTL before the
registered fetch request port, counter events and register file write port,
synthesized flat at the balanced goal. The first layout timed the
ports against the ideal clock at the port. Its tree reaches the registers 512
to 543 ps after the clock pin at WC, so hold failed by 485 ps on 36,920 ends
(the reset input reaches every flip-flop), and hold repair stopped at its
buffer limit. The second layout, with the port delays counted from a register's
clock pin, met setup and hold after global route, but detailed route was
stopped during its sixth iteration, after 57 minutes, with violations left. The
following table gives its figures up to that point.

| Figure (`make pnr VARIANT=a`, second whole layout)     | Value                          |
|--------------------------------------------------------|--------------------------------|
| Die, utilization after global route                    | 423 x 423 um, 44 %             |
| Hold buffers inserted (clock tree, global route)       | 29,232 and 2,366               |
| Setup worst slack after global route, WC and BC        | +124.1 ps, +639.0 ps           |
| Hold worst slack after global route, WC and BC         | +18.7 ps, -0.05 ps (one end)   |
| Maximum slew violations after global route             | 9 (hold buffer inputs)         |
| Router DRC violations, detailed route                  | 10,864 after iteration 5       |
| Wall time to the start of detailed route (4 threads)   | 50 min                         |

After the second router iteration 10,012 of the violations were of the type
Fixed Spacing, most on M4, and a sample of 400 of them all lie within 3 um of a
register file macro, which the macro placer had spread over the die with a
2 um halo. Variant B was never laid out whole. The whole layout of variant A
had taken 50 minutes to reach detailed route and did not close there, and
variant B has 45 % more cells, so both variants are laid out unit by unit.

`make equiv` proves the routed netlist in two steps. The global route netlist
of the second layout of variant A (written from `5_1_grt.odb`, before detailed
route, which changes no logic) was proved equal to its flat synthesized netlist
of the earlier RTL, register by register with the 128 macros compared at their
pins, with the settings of `make equiv-pnr` (35 min wall).

`make equiv-rtl` proves the netlist of `make synth`, with the 13 units of the
core kept as modules, equal to the RTL. A pass needs exit 0 and a report that
compares every output bit of the RTL top and all 146 input pins of each of the
128 register file macros, with no compare point one-sided, open or skipped. The
following table gives the proofs on the RTL before the last scheduling changes, on 3 threads
(`EQUIV_THREADS=3`) within the default budget of 3,600 s wall. The two proofs
ran one after the other on a machine shared with other jobs, at a load average
of 25 to 60 during the proof of variant A and 10 to 30 during that of
variant B.

| Proof (`make equiv-rtl`)                      | Variant A        | Variant B        |
|-----------------------------------------------|------------------|------------------|
| Result                                        | equivalent       | equivalent       |
| Output bits compared                          | 3,372 of 3,372   | 5,000 of 5,000   |
| Macro pins compared                           | 18,688 of 18,688 | 18,688 of 18,688 |
| CPU time, wall time                           | 2,918 s, 3,225 s | 1,438 s, 839 s   |

A copy of the variant B netlist with the AND gate that drives `sfu_req_valid`
turned into an OR gate failed `make equiv-rtl` with a budget of 1,200 s. The
proof ended without an answer (exit 2) when the budget ran out, so the fault
was not shown by a counterexample.

The whole routed netlist of variant A was not proved, because its detailed
route did not finish.

`make gls` runs the smoke test (seeds 1 and 2) on the synthesized netlist of
each variant from unknown values, beside an RTL copy on the same inputs. A run
passes when the simulator exits 0, the testbench passes, no output bit of the
netlist differs from a known RTL bit, and all 11 control outputs (every valid
and ready output, `irq`, `apb_pready` and `apb_pslverr`) are known from the
first clock edge after reset is released. The netlist of `make synth`, with the
13 units of the core kept as modules, was run on the same RTL. The
following table gives the figures. Both variants pass both seeds.

| Run (`make gls`)                                     | Variant A            | Variant B                |
|------------------------------------------------------|----------------------|--------------------------|
| Result, seeds 1 and 2                                | pass and pass        | pass and pass            |
| Cycles compared, seeds 1 and 2                       | 227 and 233          | 288 and 283              |
| Known RTL output bits compared, seeds 1 and 2        | 463,039 and 478,798  | 1,204,176 and 1,014,824  |
| Netlist output bits unknown before the first clock   | 3,329 of 3,372       | 4,956 of 5,000           |
| Control outputs known at the end of reset            | 11 of 11             | 11 of 11                 |

The global route netlist of variant A from the earlier RTL (322,261 cells with
31,598 hold buffers) passed the same two runs, given to `make gls` as
`SYN_NETLIST`.

Coverage (`make coverage`, Verilator, both variants merged) reached 100 % of
the RTL's lines (1451 of 1451) and of its branches (493 of 493), with
two exclusions whose reasons are in `dv/coverage/exclusions.txt`, and every
cover point of the test plan. The proofs of `make formal` pass in full with
their covers: the collectors by PDR (and a bounded check to depth 24), the
write arbiter at 8 entries by PDR, and the load tag table (32 tags), the result
buffers (both variants' sizes) and the fault queue (8 records) by k-induction.
Of the 30 mutant rows of `make mutants` (15 in control logic, 15 in data), 23 are
killed by their tests, five survivors are proved equivalent with eqy
(`make mutants-prove`) and two are waived with their reasons in
`dv/mutants/waivers.txt`. Rows m011 and m024 left the table because the
fetch and register file timing changes removed their lines, and m034 and
m035 were drawn after them. The scripts behind `make test`, `make coverage`
and `make mutants` were rewritten earlier and run again, and they gave the
test results, coverage figures and mutant outcomes of the scripts they
replaced. The Python under `dv/` was then cut from 1,788 to 1,610 lines (the
mutant draw from 484 to 377, the coverage report from 287 to 216). On the
data of one `make coverage` run the old and the new report wrote the same
summary, line for line. The old and the new draw of `make mutants-draw`, run
on copies of the RTL of each of the three draws, both give the committed rows
from the committed seed, except the tests of m015, m031 and m032, which were
chosen by hand after their draws, and the line fields of eleven rows, set to
the lines their text moved to (see the test plan, section 8.1).


## Known issues

Each line names the failing test, the missed target or the open weakness. The
failing tests stay in the suite and are listed in `dv/known_issues.txt`.

- Review case S28, open: a candidate without a head is restarted by each of its load or SFU writes, also by one its head does not read. When that write lands 1 or 2 cycles after the one its head reads, the warp can lose the freed slot to a wake candidate that entered later, and it is not active 4 cycles after the write it needed (`release_restart_order`, variant A, seed 2). The slot always goes to another fresh wake candidate. The testbench judges the bound from the restarting write, which the Interface Specification (section 9.4) does not yet state.
- `perf_conv8`, variant B: 1.697 instructions per cycle against the 1.70 target (1.725 with the earlier combinational fetch port). Since the fetch request port is driven from registers, a warp that was not requested ahead of its last issue reaches the port one cycle later, and the two schedulers meet on the one request per cycle. Several fetch orders and park sizes were tried, and 1.697 is the best figure.
- The 16-cycle issue bound holds in the collector-bound tests (`cap_alu_share`, `bank_bound_alu`, `quota_cap` in variant B) only through the rule of the Interface Specification (section 9.4) that counts a cycle without a free collector as saturated. Six ALU warps that share the one collector left by the cap, or eight warps whose sources sit in one bank, wait up to 23 cycles.
- The place cap counts only pipes that refused a request in the previous cycle. The SFU shows ready in each cycle in which it accepts, so every fourth cycle the cap stops counting its places, and in `quota_cap` all four collectors of a scheduler hold SFU and LSU work in 94 cycles (A) and 373 cycles (B). No check fails.
- `lsu_stall_follower` and `reserve_halt` reach their situations through cycle-exact races at one seed, and a small change of fetch or selection timing can move them off it again (their situation checks then fail).
- The write bound of the result buffers (Interface Specification, section 13) is proved only at 8 entries. The proofs at the variants' sizes did not close, and the bound is checked there by assertion in simulation.
- Timing: `make synth` meets 3.0 ns at its default speed goal. At the balanced goal the path report before buffering fails by 411.0 ps (A) and 220.4 ps (B), on the select loop's outcome loaded in the selection cycle by the scoreboard, lifecycle, instruction buffer, load tags and fetch units.
- Layout: the block is laid out as 13 units and the glue between them, each on its own (`make pnr-units`), and every block passes `make pnr-check` and `make equiv-pnr`. The wires between the blocks, a floorplan of the whole block and its GDS have not been made, so the timing between the units rests on the synthesis estimate. `mws_ibuffer` and `mws_fault_queue` of variant A pass only with a hold margin below the 20 ps of `syn/config.mk` (5 ps and 0 ps), and several units were laid out before that margin was set. Variant A did not close when laid out whole (earlier RTL), and variant B has not been laid out whole. The synthesis, layout, equivalence and netlist simulation figures were taken on the RTL before the last scheduling changes and have not been repeated.
