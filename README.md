# Dziggetai-TDEC

Dziggetai-TDEC is an LTE turbo decoder for code blocks of 40 to 6,144 bits.
Up to 32 SISO workers decode the sub-blocks of a block in lock step, reaching
an in-place extrinsic memory through a pipelined 32 x 32 crossbar that also
performs the QPP interleaving. Jobs arrive on a 128-bit AXI4-Stream port and
leave as hard bits and a status beat on a 64-bit AXI4-Stream port. A 32-bit
AXI4-Lite port holds the CRC polynomials, error status and counters. The
design is hand-written SystemVerilog for one 384 MHz clock in ASAP7.

This is release 1.0. Every feature below is built and tested at the top
level, and no data corruption or hang is known. The measured results and the
known issues follow.

```
             +-------------+     +-------------------+
  s_axis --->| ingress     |---->| llrbuf            |----- sys, par ------+
  128 b      | checks,pack |     | 2 halves x 32     |                     |
             +------+------+     +-------------------+                     v
                    | descriptor                                  +-----------------+
                    v                                             | siso x 32       |
             +-------------+  hi_cfg, step  +----------+  lanes   | BMU, 3 x ACSO,  |
  s_axil <-->| regs        |   +----------->| qpp      |------+   | LIFO, LLR       |
  32 b       +-------------+   |            +----------+      |   +--+-----------+--+
                    ^          |                              v      |  ext word | NII
                    |    +-----+------+                  +---------+ |           v
                    +----| iterctl,   |                  | xbar    |<+     +-----------+
                         | sched, CRC |                  | rd + wr |       | nii_store |
                         +-----+------+                  +----+----+       +-----------+
                               | status                       |
                               v                              v
             +-------------+                           +-------------+
  m_axis <---| egress      |<------ hard bits ---------| extmem      |
  64 b       | pack, CRC   |                           | 32 lanes    |
             +-------------+                           +-------------+
```

## Features

- Every K that is a multiple of 8 from 40 to 6,144, with 1 to 32 workers
  chosen per block, filler bits and per-block QPP coefficients f1 and f2.
- Log-MAP or scaled max-log-MAP chosen per block, with the arithmetic fixed
  to the bit in the interface specification.
- Two trellis segments per worker in a two-stage add-compare-select-offset
  pipeline, decoded outward from the middle of the sub-block: segment 0
  streams beta downward and segment 1 alpha upward, each with a windowed
  recursion of the other direction one 16-step window behind, so that the
  worker boundaries start from the neighbours' values of the same
  half-iteration. Next-iteration initialization with a one-step acquisition
  serves the middle and the inner windows.
- Ping-pong LLR buffer, so the next block loads while the current one decodes,
  and two hard-bit halves, so output backpressure does not stall decoding.
- Early stop by in-loop CRC, by hard-decision agreement, or by either, and the
  output CRC verdict in every status beat.
- Header and length checks with error codes, and rejected jobs answered in
  order with their whole header K field.
- AXI4-Lite registers with soft reset, two CRC polynomials, sticky error
  status and job counters. The C register header is `sw/dzg_tdec_regs.h`.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, stream formats, registers, errors, decoding arithmetic |
| `doc/architecture.rst` | Microarchitecture, timing contract and the boundary schedule study |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/verification_plan.rst` | Model, testbenches, assertions, coverage, formal, mutants, sign-off runs |

## Running

The test command is `make ci`. It runs `lint`, `test`, `elab`, `coverage`,
`formal-ci` and `mutants`. The other targets run outside CI. `ONLY="name ..."`
runs a subset of `test-top` or `test-units`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 32- and 8-worker builds |
| `make test` | Model self-checks, unit testbenches and top-level tests |
| `make elab` | Elaboration with latch, loop and driver checks on both builds |
| `make coverage` | Line, branch and cover-point coverage in Verilator |
| `make formal-ci` | The formal properties in simulation, the K = 40 addressing proof and the unbounded ordering proof |
| `make mutants` | The 30 mutants of `dv/mutants/mutants.csv` against their tests |
| `make sweep` | Half-iteration length at every legal K |
| `make formal` | All addressing and ordering proofs |
| `make accuracy` | The accuracy study of the reference model |
| `make synth`, `make synth-nw8` | Synthesis and timing of the 32- and 8-worker builds |
| `make pnr`, `make pnr-timing` | Layout of the 8-worker build and its routed timing at both corners |
| `make equiv` | Equivalence of the routed 8-worker netlist to the RTL, unit by unit |
| `make gls` | A top-level test and a reset check on the synthesized 8-worker netlist |

The tools behind each step, and their versions, are listed in
`tools/README.rst`, and their command lines live in `tools/`.

## Measured results

The following table lists the measured figures against the targets. Every
figure was measured on the RTL of this release with the make target named.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Half-iteration length, every legal K | K/N + 48 | K/N + 47 at worst (W = 33 and W = 383) | `make sweep` |
| K = 6,144 at 6 iterations, back to back, output ready 50% | 3,100 cycles per job | 2,869.8 cycles per job on average, 2,894 at most (822 Mbps) | `make test-top` (`throughput`) |
| Input rate, K = 6,144 | one beat per cycle | 1.00 beat per cycle | `make test-top` (`input_rate`) |
| Log-MAP at K = 1,024, gap to floating-point Log-MAP at 10% BLER, 32 workers | 0.2 dB | 0.190 dB | `make accuracy` |
| RTL against the model on 40 blocks of the accuracy run | bit-exact | bit-exact | `make test-top` (`accuracy40`) |
| Line and branch coverage of the RTL | 90% | 100% of 2,392 lines and 672 branches after 2 listed exclusions, 45 of 45 cover points | `make coverage` |
| Mutants | every one killed or proved equivalent, at most 2 of 30 waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Synthesis, 32 workers, slow corner, 384 MHz | no negative slack | 605,279 cells, +35 ps with the layout estimate, +118 ps with ideal clocks | `make synth` |
| Synthesis, 8 workers, slow corner, 384 MHz | no negative slack | 212,750 cells, +209 ps with the layout estimate, +218 ps with ideal clocks | `make synth-nw8` |
| Layout, 8 workers, WC and BC corners | every net routed, no DRC violation, no negative slack | 0 unrouted nets, 0 DRC violations, setup +919 ps (WC) and +1,543 ps (BC), hold +38.9 ps (WC) and +8.3 ps (BC), core 119,327 um2 | `make pnr`, `make pnr-timing` |
| Equivalence of the routed 8-worker netlist to the RTL | proved | 23 of 23 unit jobs proved | `make equiv` |
| Synthesized 8-worker netlist, one top-level test from unknown state | bit-exact, control outputs known after reset | bit-exact on the mix of K = 40, 1,024 and 6,144, every control output known | `make gls` |
| Job order, formal | proved | unbounded (induction) at four workers | `make formal` |

At K = 1,024 the floating-point full-block decoder reaches 10% BLER at
0.544 dB and the fixed-point model with 32 workers at 0.734 dB. The same
schedule gives 0.146 dB with one worker, 0.179 dB with 8 and 0.205 dB with
16. The previous schedule, with both segments of a worker streaming upward,
gave 0.464 dB with 32 workers. The architecture, section 3.6, has the whole
study.

## Release 1.0

The following were run on the RTL of this release: `make ci` on a clean
clone (lint, test, elab, coverage, formal-ci and mutants, 29 minutes on 8
cores with other runs loading the machine), `make sweep`,
`make accuracy`, `make synth`, `make synth-nw8`, `make pnr`,
`make pnr-timing`, `make equiv`, `make gls` and `make formal`. The 32-worker
build is synthesized and timed but not laid out, as the layout is specified
at eight workers. The routed netlist is proved equivalent but not
simulated; the gate-level test runs on the synthesized netlist.

## Known issues

- The accuracy target is met with a small margin. Near 10% BLER a point of
  400 blocks holds about 40 block errors, so figures that differ by less
  than about 0.03 dB are not distinguishable, and 0.190 dB lies within that
  distance of the 0.2 dB limit. With 16 workers the same schedule measures
  0.205 dB (the target is stated for 32). A stronger schedule, opposite
  streams with acquired stream starts at 0.102 dB in the model, is described
  in the architecture, section 3.6, and is not built.
- Most addressing properties are proved only to a bounded depth: every
  property at K = 40, 48, 56 and 64 to the depths in the verification plan,
  and three of them unbounded. The ordering proof is unbounded, but it
  assumes that no job ends while the previous job's done is still delayed,
  which the scheduler ensures and only simulation checks. Soft reset and
  aborted jobs are outside the ordering harness, and the progress bound is
  checked in simulation only.
- The equivalence jobs let an unknown value of the RTL match any value of
  the netlist and compare coarse cells, as the reference needs, which leaves
  some checks off. Before the top-level job is checked, 14 unit inputs that
  the layout left on floating nets, none of them read by its unit, are joined
  to the outputs that drive them in the RTL.
- Hold slack at the fast corner is +8.3 ps. The timer skips some XOR and
  XNOR arcs of the fast-corner cell library, and one maximum-slew violation
  is reported but not checked.
- The gate-level test runs one short mix on one seed. The half-iteration
  checker is idle on the netlist, because the nets it reads are flattened.
- The egress checker's cover point for both hard-bit halves finished at once
  has never been hit. Egress's completion-order queue probably never holds
  two entries, which has not been proved.
- The NII store has no testbench of its own and is checked by its assertions
  and the top-level tests. The in-loop CRC testbench builds the write-step
  stream from the step contract instead of running the scheduler.
