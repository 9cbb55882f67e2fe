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
| `formal`    | SymbiYosys proof of the operand collectors at 2 warps and 2 banks             |
| `mutants`   | The mutant table of `dv/mutants`, each fault on a scratch copy                |
| `synth`     | Synthesis of one variant at the slow corner (`make synth VARIANT=a`)          |
| `pnr`       | Layout under OpenROAD-flow-scripts, not run in CI                             |
| `pnr-check` | Sign-off checks on the reports of a finished layout (`syn/check_layout.py`)   |
| `equiv`     | Equivalence of the routed netlist to the RTL, through the synthesized netlist |
| `gls`       | Netlist simulation of the smoke test from unknown values, beside an RTL copy  |

`make test ONLY='regex' VARIANT=a` runs a subset. The tool commands and
versions behind these targets are in `tools/`, described in
`tools/README.rst`.

## Measured results

The following figures were measured by `make test` on the simulator (seed 1
unless stated). The targets are those of the requirements.

| Figure (test)                                              | Target      | Variant A    | Variant B     |
|------------------------------------------------------------|-------------|--------------|---------------|
| Convolution, 8 warps resident (`perf_conv8`)               | 0.9 / 1.7   | 0.953 IPC    | 1.711 IPC     |
| Convolution, 16 warps (`perf_conv16`)                      | 0.9 / 1.7   | 0.955 IPC    | 1.820 IPC     |
| Convolution, 32 warps (`perf_conv32`)                      | 0.9 / 1.7   | 0.965 IPC    | 1.775 IPC     |
| ALU busy, 24 warps, 300-cycle loads (`random_loads`)       | 85 %        | 91.5 %       | 85.8 %        |
| Bank-conflict stall, random mix (`perf_random_mix`, 4 seeds) | 8 % maximum | 1.3 to 1.5 % | 0.7 to 1.5 %  |
| Wake to eligible, slot free (wake-bound checker)           | 4 cycles    | checked      | checked       |

Synthesis at the ASAP7 slow corner (`make synth`) gives the following figures.

| Figure (`make synth`, slow corner, 3.0 ns)       | Variant A        | Variant B        |
|--------------------------------------------------|------------------|------------------|
| Cells, macros included                           | 249,861          | 363,970          |
| Flip-flops                                       | 42,841           | 55,934           |
| Area, of which 128 register file macros          | 69,643 um2, 35,224 um2 | 86,837 um2, 35,224 um2 |
| Worst slack, layout estimate of synthesis        | +0.6 ps          | +7.7 ps          |
| Worst slack, path report before buffering        | -241.9 ps        | -873.1 ps        |

The layout estimate counts wires, the clock tree and buffering and meets the
clock in both variants, by very little in variant A. The path report takes
ideal clocks and unbuffered nets. In variant A it fails on the carry chain of
the 48-bit issue counters behind the select loop and on the fetch request
outputs. In variant B it fails where one net drives the 64 write-mask pins of a
macro, which layout buffers.

### Layout, equivalence and netlist simulation

Each variant is laid out whole (`make pnr`), from `syn/config.mk` and
`syn/mws.sdc`, at 3.0 ns with the WC and BC corners. From clock tree synthesis
on, the port delays of the constraints count from a register's clock pin
(`syn/port_reference.tcl`), because the system's registers at the ports sit on
a tree balanced to the block's own. The first layout of variant A timed the
ports against the ideal clock at the port. Its tree reaches the registers
512 to 543 ps after the clock pin at WC, so hold failed by 485 ps on 36,920
ends (the reset input reaches every flip-flop), and hold repair stopped at its
buffer limit.

The second layout of variant A did not finish within the session. Detailed
route was stopped during its sixth iteration, after 57 minutes, to leave the
machine to the equivalence proofs. The following table gives the figures up to
that point.

| Figure (`make pnr VARIANT=a`, second layout)           | Value                          |
|--------------------------------------------------------|--------------------------------|
| Die, utilization after global route                    | 423 x 423 um, 44 %             |
| Hold buffers inserted (clock tree, global route)       | 29,232 and 2,366               |
| Setup worst slack after global route, WC and BC        | +124.1 ps, +639.0 ps           |
| Hold worst slack after global route, WC and BC         | +18.7 ps, -0.05 ps (one end)   |
| Maximum slew violations after global route             | 9 (hold buffer inputs)         |
| Router DRC violations, detailed route                  | 10,864 after iteration 5       |
| Wall time to the start of detailed route (4 threads)   | 50 min                         |

The per-corner slacks were read by `syn/signoff.tcl` on the global route
database of the run. After the second router iteration 10,012 of the
violations were of the type Fixed Spacing, most on M4, and a sample of 400 of
them all lie within 3 um of a register file macro. The macro placer spread the
128 macros over the die with the 2 um halo of `syn/config.mk`. Variant B was synthesized
(`make synth VARIANT=b`) but not laid out, for lack of time.

`make equiv` proves the routed netlist in two steps. The global route netlist
of the second layout of variant A (written from `5_1_grt.odb`, before detailed
route, which changes no logic) was proved equal to the synthesized netlist,
register by register with the 128 macros compared at their pins, with the
settings of `make equiv-pnr` (35 min wall). The following table gives the
proofs of the synthesized netlists against the RTL (`make equiv-rtl`), on 4
threads. The wall times differ mostly by the load of the machine.

| Proof (`make equiv-rtl`)            | Variant A  | Variant B  |
|-------------------------------------|------------|------------|
| Result                              | equivalent | equivalent |
| Output bits compared                | 3,372      | 5,000      |
| Macro pins compared                 | 18,688     | 18,688     |
| CPU time, wall time                 | 954 s, 50 min | 939 s, 7 min |

The final routed netlist of variant A has not been proved, because detailed
route did not finish.

`make gls` runs the smoke test (seeds 1 and 2) on the synthesized netlist of
each variant from unknown values, beside an RTL copy on the same inputs. Both
variants pass, with no output bit of the netlist differing from a known RTL bit
(234 and 283 cycles compared, seed 1) and all 11 control outputs known when
reset is released. The global route netlist of variant A (322,261 cells with
31,598 hold buffers) passes the same two runs, given to `make gls` as
`SYN_NETLIST`.

Coverage (`make coverage`, Verilator, both variants merged) reached 99.9 % of
the RTL's lines (1342 of 1344) and 99.8 % of its branches (458 of 459), with
two exclusions whose reasons are in `dv/coverage/exclusions.txt`, and every
cover point of the test plan. The collector proof (`make formal`) passes in
full by PDR, with a bounded check to depth 24 and its covers. Of the 30
mutants of `make mutants`, 24 are killed by their tests, four survivors are
proved equivalent with eqy (`make mutants-prove`) and two are waived with
their reasons in `dv/mutants/waivers.txt`.


## Known issues

Each line names the failing test or the missed target and its figure. The
tests stay in the suite and are listed in `dv/known_issues.txt`.

- `perf_conv` and `perf_conv32`, variant B, seed 1: two warps stay dependency-ready for 17 cycles, one over the 16-cycle bound, in the convolution's opening load burst. The load tag reservation passes from one starving load warp to the next while tags are free, so loads go one at a time between the schedulers. The instruction rates meet the target.
- Open review case S16 (design review table): with the LSU stalled and the SFU busy, the SFU and LSU quotas can hold all four collectors of a scheduler, and an ALU warp can then wait 18 to 24 cycles, over the 16-cycle bound. No test covers it yet.
- Open review case S18: a warp released from a barrier after its load returned ranks as a wake candidate, so several such warps can delay a warp woken in the same cycle past the 4-cycle bound. No test covers it yet.
- Timing: variant A meets 3.0 ns by only 0.6 ps in the layout estimate of synthesis, and the path report before buffering fails by 241.9 ps on the 48-bit issue counters behind the select loop.
- Layout: the second whole layout of variant A was stopped in detailed route (10,864 router violations after iteration 5, at the register file macros), so `make pnr-check` and `make equiv-pnr` on its final netlist have not been run. Variant B has not been laid out, and no unit-by-unit or reduced-size layout has been run. The release checks of the requirements are not met yet.
