# Dziggetai-TDEC

Dziggetai-TDEC is an LTE turbo decoder for code blocks of 40 to 6,144 bits.
Up to 32 SISO workers decode the sub-blocks of a block in lock step, reaching
an in-place extrinsic memory through a pipelined 32 x 32 crossbar that also
performs the QPP interleaving. Jobs arrive on a 128-bit AXI4-Stream port and
leave as hard bits and a status beat on a 64-bit AXI4-Stream port. A 32-bit
AXI4-Lite port holds the CRC polynomials, error status and counters. The
design is hand-written SystemVerilog for one 384 MHz clock in ASAP7.

```
             +-------------+     +-------------------+
  s_axis --->| ingress     |---->| llrbuf            |----- sys, par ------+
  128 b      | checks,pack |     | 2 halves x 32     |                     |
             +------+------+     +-------------------+                     v
                    | descriptor                                  +-----------------+
                    v                                             | siso x 32       |
             +-------------+  hi_cfg, step  +----------+  lanes   | BMU, 3 x ACSO,  |
  s_axil <-->| regs        |   +----------->| qpp      |------+   | alpha LIFO, LLR |
  32 b       +-------------+   |            +----------+      |   +--+-----------+--+
                    ^          |                              v      |  ext word | NII
                    |    +-----+------+                  +---------+ |           v
                    +----| iterctl,   |                  | xbar    |<+     +-----------+
                         | sched      |                  | rd + wr |       | nii_store |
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
  pipeline, 32-step windows, next-iteration initialization with a one-step
  acquisition, and writes in reverse window order.
- Ping-pong LLR buffer, so the next block loads while the current one decodes,
  and two hard-bit halves, so output backpressure does not stall decoding.
- Early stop by in-loop CRC, by hard-decision agreement, or by either, and the
  output CRC verdict in every status beat.
- Header and length checks with error codes, and rejected jobs answered in
  order.
- AXI4-Lite registers with soft reset, two CRC polynomials, sticky error
  status and job counters. The C register header is `sw/dzg_tdec_regs.h`.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, stream formats, registers, errors, decoding arithmetic |
| `doc/architecture.rst` | Microarchitecture and timing contract |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/verification_plan.rst` | Model, testbenches, assertions, coverage, formal, mutants |

## Running

The test command is `make ci`. It runs `lint`, `test`, `elab`, `coverage`,
`formal-ci` and `mutants`. The other targets run outside CI.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 32- and 8-worker builds |
| `make test` | Model self-checks, unit testbenches and top-level tests |
| `make elab` | Elaboration with latch, loop and driver checks on both builds |
| `make coverage` | Line, branch and cover-point coverage in Verilator |
| `make formal-ci` | The formal properties in simulation and the K = 40 addressing proof |
| `make mutants` | The 30 mutants of `dv/mutants/mutants.csv` against their tests |
| `make sweep` | Half-iteration length at every legal K |
| `make formal` | All addressing and ordering proofs (about an hour) |
| `make accuracy` | The accuracy study of the reference model |
| `make synth` | Synthesis and timing of the 32-worker build |
| `make pnr`, `make pnr-timing` | Layout of the 8-worker build and its routed timing |

The tools behind each step, and their versions, are listed in
`tools/README.rst`. The simulator and synthesis command lines live in `tools/`.

## Measured results

The following table lists the measured figures against the targets.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Half-iteration length, every legal K | K/N + 48 | K/N + 47 at worst (W = 33) | `make sweep` |
| K = 6,144 at 6 iterations, back to back, output ready 50% | 3,100 cycles per job | 2,870 cycles per job (822 Mbps) | `make test-top` (`throughput`) |
| Input rate, K = 6,144 | one beat per cycle | 1.00 beat per cycle | `make test-top` (`input_rate`) |
| Log-MAP at K = 1,024, gap to floating-point Log-MAP at 10% BLER | 0.2 dB | 0.464 dB (32 workers) | `make accuracy` |
| RTL against the model on 40 blocks of the accuracy run | bit-exact | bit-exact | `make test-top` (`accuracy40`) |
| Line and branch coverage of the RTL | 90% | 100% of lines and branches after 7 listed exclusions, 45 of 45 cover points | `make coverage` |
| Mutants | every one killed or proved equivalent, at most 2 of 30 waived | 26 killed, 2 equivalent, 2 waived | `make mutants` |
| Synthesis, 32 workers, slow corner, 384 MHz | no negative slack | 583,605 cells, +112 ps with the layout estimate, -289 ps with ideal clocks before repair | `make synth` |
| Synthesis, 8 workers, slow corner, 384 MHz | no negative slack | 203,804 cells, +119 ps with the layout estimate, +224 ps with ideal clocks | `make synth-nw8` |
| Layout, 8 workers, both corners | routed, no DRC, no negative slack | 0 DRC, setup +756 ps, hold +7.4 ps (run before the last change to the ingress beat count) | `make pnr`, `make pnr-timing` |

At K = 1,024 the accuracy study gives 0.544 dB for the floating-point
decoder and 1.008 dB for the fixed-point model with 32 workers, 0.758 dB with
8 workers and 0.703 dB with one worker.

## Known issues

- The 32-worker synthesis meets 384 MHz only with the layout estimate's
  repair. Timed with ideal clocks and no repair it misses by 289 ps in the
  egress CRC table build (high fan-out of the seed register) and by 144 ps in
  the ingress descriptor queue. The 8-worker build meets both.
- The accuracy target is missed. With the product's 32 workers, K = 1,024
  splits into 64 segments of 16 steps that exchange boundary values only
  through the previous iteration, and the fixed-point model reaches 10% BLER
  0.464 dB behind the floating-point decoder. The best of three attempts in
  the model, a six-step acquisition at every segment end, gives 0.268 dB and
  is not built. `make accuracy` fails for this reason.
- Equivalence of the routed 8-worker netlist to the RTL is unproven. The
  checker gave no answer within its 3,000-second budget.
- The synthesized netlist has not been simulated with a top-level test, and
  the start from unknown state in gate-level simulation has not been run.
- The ordering proofs are bounded at about 20 cycles, which does not reach a
  decoded job's status beat. Ordering rests on simulation and the ordering
  harness's random run. No addressing proof is unbounded; the bounded depths
  are in the verification plan.
- A rejected header whose K field is 8,192 or more reports its K modulo 8,192
  in the status beat.
