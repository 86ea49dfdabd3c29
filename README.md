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
- Early stop by hard-decision agreement, and the output CRC verdict in every
  status beat.
- Header checks with error codes, and rejected jobs answered in order.
- AXI4-Lite registers with soft reset, two CRC polynomials, sticky error
  status and job counters. The C register header is `sw/dzg_tdec_regs.h`.

## Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, stream formats, registers, errors, decoding arithmetic |
| `doc/architecture.rst` | Microarchitecture and timing contract |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/verification_plan.rst` | Testbenches, tests, checkers, mutants and formal |

## Running

The test command is `make ci`, which runs `lint`, `test` and `elab`.

| Target | What it runs |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the 32- and 8-worker builds |
| `make test` | Model self-checks, unit testbenches and top-level tests |
| `make elab` | Elaboration with latch, loop and driver checks on both builds |
| `make sweep` | Half-iteration length at every legal K (long, not in CI) |
| `make mutants` | The mutant table against its tests |
| `make accuracy` | The accuracy study of the reference model |

The tools behind each step, and their versions, are listed in
`tools/README.rst`. The simulator and synthesis command lines live in `tools/`.

## Measured results

The following table lists the measured figures and the targets.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Half-iteration length, every legal K | K/N + 48 | K/N + 47 at worst | `make sweep` |
| K = 6,144 jobs at 6 iterations, output ready 50% | 3,100 cycles per job | 2,875 cycles (821 Mbps) | `make test-top` (throughput) |

## Known issues

- The in-loop CRC early stop (stop modes 1 and 3) is not built yet. Mode 1
  runs every half-iteration and mode 3 stops on agreement only. The tests
  `stop_crc`, `mixed`, `mixed_out_stall` and `mixed_in_starve` fail for this
  reason and are listed in `dv/tests/known_issues.txt`.
