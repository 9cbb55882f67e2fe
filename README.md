# Malvasia-WS and Malvasia-LSU

This repository holds two blocks of one 16-lane shader core, each usable
alone: Malvasia-WS, the warp scheduler and operand-collection engine, and
Malvasia-LSU, the coalescing load-store unit that connects to the LSU port of
Malvasia-WS signal for signal. Malvasia-LSU is described from the section of
its own name on.

Malvasia-WS is the warp scheduler and operand-collection engine of one 16-lane
shader core. It holds 32 resident warps of 16 threads in a two-level
active/pending pool, fetches their 64-bit instructions, tracks register
hazards, issues one instruction per cycle (two in variant B), collects operands
from a banked 128 KiB vector register file and dispatches to external ALU, SFU
and LSU pipes. Divergence is handled by predication alone, and a non-uniform
branch, exit or barrier raises a precise fault.

Both variants are built from one source tree, with the following sizes.

| Variant | Top         | Schedulers | Collectors | Banks          | ALU ports |
|---------|-------------|-----------:|-----------:|----------------|----------:|
| A       | `mws_top_a` |          1 |          4 | 4 x 512 x 512b |         1 |
| B       | `mws_top_b` |          2 |          8 | 8 x 256 x 512b |         2 |

## Release

This tree is release 1.2. It holds Malvasia-WS, changed since release 1.1 in
the rules listed below, and Malvasia-LSU, whose RTL is that of its first
release in 1.1. Each block has its RTL (`rtl/`, the LSU in `rtl/lsu/`),
testbench, reference model, proofs and mutant table (`dv/`), constraints and
layout settings (`syn/`), register header (`sw/`) and documents (`doc/`), and
both share the tool flow (`tools/`). The results, what was run on which RTL,
what was not run and the known issues of each block follow.

Malvasia-WS changed in the following rules since release 1.1. Each was
reviewed by a reviewer who had no part in it (Design Review, cases S31 to
S40).

- Fetch park order: when both parked instruction cache responses can be written, the one parked earlier is written first, so a parked response is written within two cycles. In release 1.1 slot 0 always went first, and in variant B a response in slot 1 could wait for as long as responses kept arriving (`fetch_saturation`).
- Load tag reservation, variant B: the reservation keeps tags only from the other warps of its own scheduler, so reservations taken in turn on one scheduler no longer hold back a load of the other.
- Issue bound: a pipe whose places are at the limits of section 9.2 of the Interface Specification (2 collectors per pipe, 3 for the SFU and the LSU together) counts as saturated for a warp that needs one of its places. The 16-cycle bound and its assertion now hold with an SFU that answers after 40 cycles (`sfu_slow`) and with every active warp at a load or store after a barrier (`lsu_place_barrier`), where the assertion of release 1.1 stopped legal runs. A further bound, counted over the cycles in which a warp is ready in every respect, has no exemption and is asserted in every test.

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
- Two-level scheduler: 8 active slots per scheduler picked greedy-then-oldest with a starvation override, demotion on long-latency waits and barriers, promotion of woken warps within 4 cycles and of the longest-waiting aged candidate first.
- Operand collectors (3 slots each) with oldest-first bank arbitration and a bounded wait, over 1R1W banks tiled from ASAP7 `fakeregfile_128x64` macros. Registers map to bank (register + warp) mod banks.
- Predication: launch masks, 8 predicate registers per warp, guarded compares merged under the guard, per-lane write masks, elision of fully false instructions.
- Dispatch over valid/ready ports to a 4-cycle ALU (never stalled), a 12-cycle SFU and an out-of-order LSU with 32 load tags, and per-bank write arbitration of the result buffers.
- Warp lifecycle: launch, barriers for 8 workgroups, exit with loads outstanding, drain, workgroup completion, a lossless 8-entry fault queue and precise divergent-branch faults.
- APB4 control and status registers with 48-bit issue and stall counters. The register map is in `sw/mws_regs.h`.

## Documents

The documents are in `doc/`, in reStructuredText.

- Malvasia-WS Interface Specification: ports, registers, instruction set and ordering rules.
- Malvasia-WS Microarchitecture: units, pipeline and timing of the block as built.
- Malvasia-WS and Malvasia-LSU Design Review: the failing cases found in review of both blocks, their fixes and tests.
- Malvasia-WS Verification Plan: the test plan, with testbench, checkers, cover points and results.
- Malvasia-WS Synthesis and Layout Report: synthesis, layout, equivalence and netlist simulation.
- Malvasia-LSU Interface Specification, Microarchitecture, Verification Plan and Synthesis and Layout Report (`doc/lsu_*.rst`).

## Building and testing

The tools, their versions and the step each one runs are described in
`tools/README.rst` (Malvasia-WS and Malvasia-LSU tool flow), and their command lines are in `tools/flow.mk`. The
checks also need gcc (the reference models), Python 3, Verilator, slang and
SymbiYosys with the yices and bitwuzla solvers. Synthesis, layout, equivalence
and netlist simulation also need `FLOW_HOME` set to an OpenROAD-flow-scripts
tree with the ASAP7 platform.

A first run on a new clone is `make lint`, `make elab` and then the tests of
one block, `make test BLOCK=lsu` (about two minutes on 2 jobs) or a few core
tests, `make test BLOCK=ws ONLY='^(smoke|perf_conv8)$'`. A bare `make` runs
lint, elaboration and every test of both blocks. The runs use every core
unless told otherwise: `TEST_JOBS` and `COVERAGE_JOBS` default to the number of
cores, `FORMAL_JOBS` and `MUTANTS_JOBS` to 4 and `SYN_THREADS` to 8. The
self-test of the core's reference model prints `MODEL: FAILED` for each error
it plants on purpose, and passes when every planted error is caught.

The CI command `.ci/run` runs `lint`, `elab`, `test`, `formal`, `coverage` and
`mutants`. The following table lists the make targets.

| Target                            | What it does                                                                |
|-----------------------------------|-----------------------------------------------------------------------------|
| `lint`                            | Verilator `-Wall` and slang on each variant and on the LSU, waivers in `rtl/lint.vlt` and the `Makefile` |
| `elab`                            | Elaboration checks: no latch, loop, undriven or multiply driven net          |
| `test`                            | Reference-model self-tests, unit testbenches, every top-level test of both blocks and the joint tests of the two |
| `coverage`                        | Line, branch and cover point figures of both blocks with Verilator          |
| `formal`, `formal-planted`        | SymbiYosys proofs of four units of the core and four of the LSU, then each proof with a planted fault |
| `mutants`                         | Each row of `dv/mutants/mutants.tsv`, then of `dv/mutants/lsu_mutants.tsv` for the LSU units enabled in `dv/mutants/lsu_enabled_units.txt`, on a scratch copy of the RTL |
| `mutants-prove`, `mutants-draw`   | Proofs of surviving mutants with eqy, and the draw of new rows              |
| `synth`                           | Synthesis at the slow corner of both variants and the LSU, or of one (`make synth VARIANT=a`) |
| `pnr`                             | Layout of every unit and glue block, then `pnr-check`, `equiv` and `gls` of each block, or of one unit (`VARIANT=a UNIT=mws_fetch`) with its check and routed proof |
| `pnr-check`                       | Sign-off checks of finished layouts, their recorded inputs and final constraints (`syn/check_layout.py`) |
| `equiv-rtl`                       | Proof of the synthesized netlist against the RTL                            |
| `equiv-glue`                      | Proof of the top module against the glue and the units as black boxes      |
| `equiv-pnr`                       | Proof of each routed block against its synthesized module                   |
| `equiv`                           | `equiv-rtl`, `equiv-glue` and `equiv-pnr` in turn                            |
| `equiv-planted`                   | Unit or glue proof on a copy with one planted AND-to-OR fault, which must fail |
| `gls`                             | Simulation of the synthesized netlist from unknown values (the smoke test by default) |
| `model`                           | Protocol models of the LSU (not in CI, needs the Debian package rumur)      |

`lint`, `elab`, `test`, `coverage`, `formal`, `mutants` and `mutants-draw`
take `BLOCK=ws` or `BLOCK=lsu` to work on one block, and both blocks without
it. The joint tests run with the core's tests (`make test BLOCK=ws
ONLY='^joint_'`). The targets from `synth` to `gls` take variant A, variant B
and Malvasia-LSU in turn (`make pnr` lays out their units in one queue), or
one of them with `VARIANT=a`, `VARIANT=b` or `BLOCK=lsu` (`make synth
BLOCK=lsu`, `make pnr BLOCK=lsu UNIT=mws_lsu_tracker`), and `BLOCK=ws` takes
both variants. Every block is far above 40,000 cells, above which layout runs
unit by unit (Malvasia-WS Microarchitecture, section 15). Each unit of a top
module is therefore laid out on its own, and the cells of the top module
outside the units as one more block (`mws_glue`, `mws_lsu_glue`), all from
one configuration (`syn/config.mk`) and one set of constraints
(`syn/mws.sdc`). `make pnr` runs `PNR_JOBS` layouts at a time, largest netlist
first, each on `PNR_CORES` threads and with its log in `build/pnr/logs`. The
defaults are 3 layouts and 2 threads. It then runs, for each block, the
sign-off checks of `make pnr-check` on every layout, `make equiv` and `make
gls`, and fails if any layout, check, proof or simulation fails. It needs the
netlists of `make synth`.

`make test ONLY='regex' VARIANT=a` runs the tests whose names match, in one
variant, and `TEST_JOBS=2` limits the parallel runs. On the release 1.2
commit, in a clean clone with an empty home folder, `.ci/run` passed in
16 min 37 s on 8 cores. On this tree it passed in 19 min 10 s on 8 cores.

## Measured results

The following table gives the performance figures of the requirements,
measured by `make test` on the simulator (seed 1 unless stated).

| Figure (test)                                                 | Target      | Variant A      | Variant B          |
|---------------------------------------------------------------|-------------|----------------|--------------------|
| Convolution, 8 warps resident (`perf_conv8`)                  | 0.9 / 1.7   | 0.953 IPC      | 1.708 IPC          |
| Convolution, 16 warps (`perf_conv16`)                         | 0.9 / 1.7   | 0.954 IPC      | 1.786 IPC          |
| Convolution, 32 warps (`perf_conv32`)                         | 0.9 / 1.7   | 0.964 IPC      | 1.739 IPC          |
| ALU busy, 24 warps, 300-cycle loads (`random_loads`, 2 seeds) | 85 %        | 91.2 to 91.4 % | 85.4 to 85.5 %     |
| The same with Malvasia-LSU and AXI memory (`joint_loads`, 2 seeds) | 85 %   | 91.2 to 91.4 % | 85.4 to 85.5 %     |
| Bank-conflict stall, random mix (`perf_random_mix`, 4 seeds)  | 8 % maximum | 1.2 to 1.5 %   | 0.7 to 1.5 %       |
| Wake to eligible, slot free (wake-bound checker)              | 4 cycles    | checked        | checked            |

ALU busy in variant B is the mean of its two ALU ports. The convolution kernel
runs two interleaved accumulate chains per warp at a time, four output pixels
per loop pass, with the loads of the next input rows ahead of each pair of
chains. In `random_loads` each loaded register is read in the middle of the
next block of 16 ALU instructions. Section 4 of the Verification Plan
describes both programs.

In `joint_loads` every load took 300 cycles from request transfer to response
transfer at the LSU port, with an AXI latency of 294 cycles from AR to R. The
longest wait of a promotion candidate, which `make test` prints for every
test, was 14,303 cycles in `fetch_saturation`, 11,815 cycles in
`starvation_intermittent` and 7,131 cycles in `perf_conv32` (variant A). These
are late launches waiting for active warps to leave, and every aged candidate
took the first free slot.

The synthesis, layout, equivalence and netlist simulation figures below were
taken on the RTL of release 1.2. The following table summarizes synthesis at
the ASAP7 slow corner for the 3.0 ns clock.

| Figure (`make synth`)                          | Variant A   | Variant B   |
|------------------------------------------------|-------------|-------------|
| Cells, macros included                         | 304,265     | 438,792     |
| Flip-flops                                     | 46,495      | 62,181      |
| Area, of which 35,224 um2 register file macros | 76,379 um2  | 96,126 um2  |
| Period by the layout estimate of synthesis     | 1,455 ps    | 1,534 ps    |
| Worst slack, path report before buffering      | +699.1 ps   | +635.7 ps   |

The following table summarizes the other checks. The Synthesis and Layout
Report gives the figures of each unit and block, and the Verification Plan
gives those of the tests, coverage and mutants.

| Check (target)                      | Result                                                                                                  |
|-------------------------------------|---------------------------------------------------------------------------------------------------------|
| Layout (`make pnr`, `make pnr-check`) | Laid out unit by unit, the 13 units and the glue between them in each variant, 28 blocks, each from the current netlists at the 20 ps hold margin of `syn/config.mk`. Each block passes every sign-off check, with no router DRC violation, every signal net routed and no negative setup or hold slack at WC and BC. Tightest setup slack +22.6 ps (A) and +117.5 ps (B) at WC, in `mws_issue`, tightest hold slack +11.2 ps (`mws_dispatch` of B, BC) |
| Equivalence (`make equiv-rtl`, `make equiv-glue`, `make equiv-pnr`) | Both synthesized netlists equivalent to the RTL (every output bit and all 18,688 macro pins compared), both top modules equal to their glue and units, and all 28 routed blocks equal to their modules of the current netlists. `make equiv-planted` showed a counterexample for a planted fault in a unit and in the glue, on the current netlist of variant A |
| Netlist simulation (`make gls`)     | `smoke` seeds 1 and 2 pass on the synthesized netlists of both variants, with all 11 control outputs known at the end of reset |
| Coverage (`make coverage`)          | 100 % of lines (1455 of 1455) and branches (496 of 496), both variants merged, with the exclusions whose reasons are in `dv/coverage/exclusions.txt`, and every cover point of the Verification Plan |
| Formal (`make formal`)              | Every proof passes with its covers: the collectors by PDR (and a bounded check to depth 24), the write arbiter at 8 entries by PDR, and the load tag table (32 tags), the result buffers (both variants' sizes) and the fault queue (8 records) by k-induction |
| Mutants (`make mutants`)            | Of 32 rows (16 in control logic, 16 in data), 25 killed, five proved equivalent (`make mutants-prove`) and two waived with their reasons in `dv/mutants/waivers.txt` |

## Not run

Synthesis, layout, equivalence and netlist simulation are not part of CI. They
were run with the make targets above on the RTL of this tree. Plain `make
synth` and then plain `make pnr` passed in a clean clone of this tree with an
empty home folder, on 8 cores, in 13 and 75 minutes. Every unit and glue block
of both variants and of Malvasia-LSU was laid out and passed its sign-off
checks and the proof of its routed netlist, and each of the three blocks
passed its proofs against the RTL and its netlist simulation. After that run
only documents and comments changed. The following were not run or made:

- A layout of the whole block in either variant, with the wires between the units, a floorplan and a GDS of the whole block.
- A proof or simulation of a whole routed netlist, since there is none.
- A planted fault in the whole netlist shown by `make equiv-rtl` (an earlier try ended without an answer after 1,200 s).
- `make equiv-planted` on variant B.
- A byte comparison of the first two synthesis runs of this release, whose figures, proofs and netlist simulations agree (the netlists of the first run were not kept). Two later runs gave the same netlists byte for byte.
- The synthesis of the flat netlists and at the balanced goal, which were run on RTL before release 1.0 only (Synthesis and Layout Report, sections 2.4 and 2.5).

## Known issues

The failing tests stay in the suite and are listed in `dv/known_issues.txt`.

- `elided_two_writes` (both variants, seeds 1 and 4) fails its own situation check and no check of the design. With the overdue candidate promoted first, a wake judged from a restarting write while an aged candidate waits needs two slots freed in one cycle, and its program no longer reaches that. Two rewritten programs did not reach it either. The list excuses these four runs only while the situation check is their sole failure, so a failure of any design check in them fails `make test` and CI.
- Review case S30: the 4-cycle wake bound does not count a slot that the overdue candidate takes as free for the woken warp (Malvasia-WS Interface Specification, section 9.4), so a woken warp can wait longer than 4 cycles while single slots free and aged candidates wait. This is narrower than the requirement's wording, and it is what bounds the wait of aged candidates.
- Review case S28: a warp without an instruction buffer head is restarted as a wake candidate by each of its load or SFU writes, because the pool cannot tell which result its head reads. Its 4-cycle wake bound therefore runs from its last write before the head arrives (section 9.4), not from the write its head reads, and a wake candidate that entered between the two writes can take a freed slot first (`release_restart_order`, variant A, seed 2).
- The 16-cycle issue bound of section 9.4 is exempt in every cycle in which no collector of the warp's scheduler is free or the place limits leave no place of its pipe. A place turns over no faster than a collector, so warps that need places can wait longer than 16 cycles: up to 18 in `cap_load_share` (variant A), 17 in `lsu_place_barrier` and 138 in `sfu_slow` (variant B), where 16 warps share an SFU that answers after 40 cycles. Such waits are bounded by the ready-cycle bound instead, which counts only the cycles in which the warp is ready in every respect and has no exemption.
- `lsu_place_barrier` checks that its situation is reached by counting waits longer than 16 cycles that only the place limits exempt, and the longest is 17 cycles. A change of timing elsewhere can make the test miss its situation and fail, although the design is right.
- The bound on the wait of a promotion candidate is counted in cycles with a free slot of its scheduler, not in cycles. Launch candidates still wait up to 14,303 cycles (`fetch_saturation`, A) while the active warps keep their slots. Every warp completes once the warps ahead of it leave.
- The write bound of the result buffers (section 13) is proved only at 8 entries. At the sizes of the variants the proofs did not close, and the bound is checked by assertion in simulation.
- Timing: `make synth` meets 3.0 ns at its default speed goal. At the balanced goal, run on the RTL of release 1.0 only, the path report before buffering failed by 411.0 ps (A) and 220.4 ps (B), on the outcome of the select loop loaded in the selection cycle by the scoreboard, lifecycle, instruction buffer, load tag and fetch units.
- Layout: the units and the glue are laid out each on its own (`make pnr`), but the wires between them, a floorplan of the whole block and its GDS have not been made, so the setup timing between the units rests on the synthesis estimate. The port delays give each unit-to-unit wire its hold budget. Variant A did not close when laid out whole (RTL before release 1.0), and variant B has not been laid out whole.

## Malvasia-LSU

Malvasia-LSU is the coalescing load-store unit of the same core. It takes
loads and stores from the LSU port of Malvasia-WS (top `mws_lsu_top`, the
same signals and widths), serves lanes inside a 32 KiB shared-memory window
from 16 banks with bank-conflict replay, coalesces the other lanes into
64-byte line transfers on an AXI4 manager port, and answers loads out of
order. It performs requests in the order it takes them, so a load sees every
store taken before it.

Release 1.1 is the first release of this block. Its reference model and
tests were written from its specification by engineers who did not read the
RTL, and its ordering protocol was model-checked in Murphi before the RTL of
the line tracker and the load assembly was written.

### Block diagram

```
      core request                                   APB4   irq  idle
           |                                           |      ^    ^
   +-------v--------+                              +---v------+----+---+
   | request stage  |  address adds, window split  |   csr, counters   |
   | input register |  lane-pair matrices          |   error log       |
   +---+--------+---+                              +-------------------+
       |        |
 shared queue  global queue
       |        |
+------v-----+ +v--------------+      +---------------------+
| bank       | | coalescer     |      | AXI manager         |
| scheduler  | | line register |      | AR, AW, W registers |---> AXI4
+------+-----+ +-------+-------+      | R, B intake         |<---
       |               |              +----^-----------+----+
+------v-----+ +-------v-------+           |           |
| shared     | | line tracker  +-----------+           |
| memory     | | 64 reads,     |<----------------------+
| 32 macros  | | 16 writes     |
+------+-----+ +-------+-------+
       |               |
       +-------+-------+
               |
      +--------v---------+
      | load assembly    |
      | 32 tags,         |---> core response
      | completion queue |
      +------------------+
```

### Features

- Request port and response port equal to the LSU port of Malvasia-WS: 32 load tags, out-of-order responses, tag reuse in the cycle after the response.
- Shared memory of 16 banks of 512 x 32 bits, each tiled from two ASAP7 `fakeram7_256x32` macros, one pass per cycle with broadcast reads and the highest lane winning on a store.
- Coalescing of global lanes into one 64-byte line per cycle, with word strobes and merged store data.
- Line tracker of 64 reads (read ID = entry) and 16 in-order writes on one ID, with read-after-write and write-after-read holds by line. R and B are never held off.
- Load assembly per tag from both paths, with one completion check per tag and a 32-entry completion queue.
- Errors: failing reads answered with the error bit, failing writes logged with line, warp and PC, stray R and B dropped and flagged, interrupt.
- APB4 registers with the window, 9 counters of 48 bits and the `idle` output for a distributor.

### Measured results

The following table gives the figures of the specification, measured by
`make test BLOCK=lsu` (`perf_targets`, seed 1) with a fixed-latency AXI and
ready high.

| Figure                                          | Target            | Measured        |
|-------------------------------------------------|-------------------|-----------------|
| Global, all lanes in one line                   | 1 per cycle       | 1.00            |
| Shared, conflict-free                           | 1 per cycle       | 1.00            |
| Global with *k* lines, shared with *k* rows     | *k* cycles        | *k* (2 to 16)   |
| Mixed instruction                               | larger part + 1   | larger part     |
| Shared load, take to response                   | 6 cycles          | 6               |
| Take to AR or AW                                | 4 cycles          | 4               |
| Last R to response                              | 2 cycles          | 2               |
| Reads and writes outstanding (`read_tables_full`) | 64 and 16       | 64 and 16       |

With ten shared and ten global loads completing together
(`latency_contention`) the worst take-to-response of a shared load was 15
cycles and the worst last-R-to-response 12 cycles.

The following table summarizes the other checks of the LSU.

| Check (target)                         | Result |
|----------------------------------------|--------|
| Lint and elaboration (`make lint BLOCK=lsu`, `make elab BLOCK=lsu`) | Clean with Verilator `-Wall`, slang and the elaboration checks |
| Tests (`make test BLOCK=lsu`)          | All 74 runs pass: 71 top-level runs of 34 tests and the bank scheduler unit testbench, with every bound checker on |
| Joint test (`make test BLOCK=ws ONLY='^joint_'`) | All 11 runs pass, in both variants of Malvasia-WS (`joint_random_faults` in variant A only), with the core's reference model and checks and the LSU's bound checkers on: random programs over shared and global memory, barriers between storing and loading warps, load errors from AXI and the ALU-busy condition above |
| Coverage (`make coverage BLOCK=lsu`)   | 100 % of lines (506 of 506) and branches (185 of 185) of the LSU units with no exclusion, and all 46 cover points of the LSU Verification Plan, among them each meeting of the ordering table, every table full and each error kind |
| Formal (`make formal BLOCK=lsu`)       | The bank scheduler serves every active lane exactly once, one whole row of each bank that still has lanes per pass (k-induction, lanes 0 to 5 active), from which the bound of as many passes as the busiest bank has rows follows on paper; the pass count itself is checked by assertion in simulation. The hazard rule, read ID ownership (line tracker and AXI manager) and the load assembly (every load answered exactly once after all its parts) are bounded proofs to depth 8, on 4 read IDs and 4 tags. `make formal-planted BLOCK=lsu` catches a planted fault in each. The same properties run as checker assertions in every test |
| Protocol models (`make model`)         | The message model (132,832 states) and the cycle model (1,534,708 states) pass with no error or deadlock, and 8 planted copies each give a counterexample |
| Mutants (`make mutants BLOCK=lsu`)     | Of 30 rows (15 in control logic, 15 in data), 27 killed and three (m018, m022, m023) proved equivalent by `make mutants-prove BLOCK=lsu`, with none waived. The rows of every unit run in CI |
| Synthesis (`make synth BLOCK=lsu`)     | Meets 3.0 ns at the slow corner: 162,004 cells with the 32 macros, 34,648 flip-flops, 35,283 um2 of which 11,008 um2 of macros, period by the layout estimate 1,436 ps, worst slack +605.5 ps before buffering |
| Layout (`make pnr BLOCK=lsu`, `make pnr-check BLOCK=lsu`) | Laid out unit by unit, because the block is far above 40,000 cells: the 8 units and the glue each pass every sign-off check at the 20 ps hold margin, with no router DRC violation, every signal net routed and no negative setup or hold slack at WC and BC. Tightest setup slack +394.8 ps (WC), tightest hold slack +7.6 ps (BC) |
| Equivalence (`make equiv-rtl BLOCK=lsu`, `make equiv-glue BLOCK=lsu`, `make equiv-pnr BLOCK=lsu`) | The synthesized netlist is equivalent to the RTL (all 1,268 output bits and 1,376 macro pins compared), the top module equal to its glue and units, and all 9 routed blocks equal to their synthesized modules. `make equiv-planted BLOCK=lsu` shows a counterexample for a planted fault |
| Netlist simulation (`make gls BLOCK=lsu`) | `smoke` (seeds 1 and 2), `random_mix`, `reset_mid`, `read_error`, `stray_responses` and `apb_regs` (seed 1) pass on the synthesized netlist from unknown values, with all 11 control outputs known at the end of reset |

### Not run

Synthesis, layout, equivalence and netlist simulation are not part of CI. They
were run with the make targets above on the RTL of this release. The LSU has
not been laid out whole, so the wires between its units and a GDS of the
whole block have not been made, and there is no routed netlist of the whole
block to simulate (Malvasia-LSU Synthesis and Layout Report, section 7). The
Murphi models (`make model`) are not run in CI.

### Known issues

- No LSU test fails, and no target of the LSU specification is missed in simulation.
- The proofs of the line tracker with the AXI manager and of the load assembly are bounded (depth 8 from reset, 4 read IDs and 4 tags in use). k-induction did not close on them within ten minutes.
- The timing between the units rests on the synthesis estimate, because the block is laid out unit by unit.
- A load whose tag is still outstanding is a protocol violation that the load assembly ignores, apart from an assertion; the specification only forbids it.
