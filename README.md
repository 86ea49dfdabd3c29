# Dziggetai-TDEC

Dziggetai-TDEC holds three channel decoders for a multi-mode 4G/5G small-cell
and O-RAN baseband SoC, each usable alone: the LTE turbo decoder `dzg_tdec`,
the 5G NR LDPC decoder `dzg_ldpc` and the NR polar decoder of uplink control
information `dzg_polar`. Each takes jobs on a 128-bit AXI4-Stream port,
returns decoded bits and a status beat on a 64-bit AXI4-Stream port, and has
a 32-bit AXI4-Lite register port. The design is hand-written SystemVerilog for
one 384 MHz clock in ASAP7.

The test command is `make ci`, which runs the checks of the three blocks (the
turbo decoder's under Running below, the LDPC decoder's as `ldpc-ci` and the
polar decoder's as `polar-ci`). The turbo decoder's addressing proof, which
is single-threaded and the longest step, and the polar decoder's checks run
beside the other checks, which run one after another. On a clean clone
`.ci/run` of the three blocks took 1,339 seconds on 8 cores. The tools
behind each step, and their versions, are listed in `tools/README.rst`, and
their command lines live in `tools/`.

Synthesis and layout run outside CI. `make synth` synthesizes every block at
full size and times it at the slow corner. `make pnr` takes every block
through layout sign-off at a reduced size, because each block at full size
is far beyond 40,000 cells: the turbo decoder at 8 workers, the LDPC decoder
at Z_MAX = 96 and the polar decoder at L_MAX = 4. Each is laid out whole,
with every one of its units, from one flow settings file and one SDC of its
own in `syn/`. The layout sizes are still past 40,000 cells (322,049,
171,961 and 305,540 cells with a signal pin), and each meets the clock and
routes whole. For each block `make pnr` synthesizes the layout size, lays
it out, times the routed layout at the WC and BC corners with its routing,
DRC and constraint checks, proves the routed netlist equal to the RTL and
runs the gate-level test, and it fails at the first check that is not met.
The figures are in each block's table below and in `tools/README.rst`.

## Turbo decoder

`dzg_tdec` is an LTE turbo decoder for code blocks of 40 to 6,144 bits.
Up to 32 SISO workers decode the sub-blocks of a block in lock step, reaching
an in-place extrinsic memory through a pipelined 32 x 32 crossbar that also
performs the QPP interleaving. A 32-bit AXI4-Lite port holds the CRC
polynomials, error status and counters.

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

### Features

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
  serves the inner windows. The stream starts at the middle are acquired
  again in every half-iteration by a fourth recursion over six steps of the
  other segment, and the first nine stream metrics are recomputed from
  them.
- Ping-pong LLR buffer, so the next block loads while the current one decodes,
  and two hard-bit halves, so output backpressure stalls decoding only once
  two jobs, decoded or rejected, wait for the output.
- Early stop by in-loop CRC, by hard-decision agreement, or by either, and the
  output CRC verdict in every status beat.
- Header and length checks with error codes, and rejected jobs answered in
  order with their whole header K field.
- AXI4-Lite registers with soft reset, two CRC polynomials, sticky error
  status and job counters. The C register header is `sw/dzg_tdec_regs.h`.

### Documents

| Document | Content |
|---|---|
| `doc/interface.rst` | Ports, stream formats, registers, errors, decoding arithmetic |
| `doc/architecture.rst` | Microarchitecture, timing contract and the boundary schedule study |
| `doc/design_review.rst` | Review findings and the tests that cover them |
| `doc/verification_plan.rst` | Model, testbenches, assertions, coverage, formal, mutants, sign-off runs |

### Running

For this block `make ci` runs `lint`, `test`, `elab`, `coverage`,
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
| `make accuracy` | The accuracy target of the reference model on five seed sets |
| `make accuracy-study` | The boundary schedule study of the architecture, section 3.6 |
| `make synth-nw32`, `make synth-nw8` | Synthesis and timing of the 32- and 8-worker builds |
| `make pnr-nw8`, `make pnr-timing` | Layout of the 8-worker build and its routed timing and checks at both corners |
| `make equiv` | Equivalence of the routed 8-worker netlist to the RTL, unit by unit |
| `make gls` | A top-level test and a reset check on the synthesized 8-worker netlist |

### Measured results

The following table lists the measured figures against the targets. Every
figure was measured on the RTL of this release with the make target named.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Half-iteration length, every legal K | K/N + 48 | K/N + 47 at worst (W = 33 and W = 383) | `make sweep` |
| K = 6,144 at 6 iterations, back to back, output ready 50% | 3,100 cycles per job | 2,869.8 cycles per job on average, 2,894 at most (822 Mbps) | `make test-top` (`throughput`) |
| Input rate, K = 6,144 | one beat per cycle while an LLR buffer half is free, but for the waits of the interface specification, section 7.2 | 1.00 beat per cycle over the middle half of the job's beats | `make test-top` (`input_rate`) |
| Log-MAP at K = 1,024, gap to floating-point Log-MAP at 10% BLER, 32 workers, five seed sets of 400 blocks per point | 0.2 dB on every set | 0.149 dB on the worst set, 0.117 dB on average (0.111, 0.111, 0.149, 0.120 and 0.096 dB) | `make accuracy` |
| RTL against the model on 40 blocks of the accuracy run | bit-exact | bit-exact | `make test-top` (`accuracy40`) |
| Line and branch coverage of the RTL | 90% | 100% of 2,525 lines and 720 branches after 2 listed exclusions, 45 of 45 cover points | `make coverage` |
| Mutants | every one killed or proved equivalent, at most 2 of 30 waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Synthesis, 32 workers, slow corner, 384 MHz | no negative slack | 910,449 cells, +11 ps with the layout estimate, +143.9 ps with ideal clocks | `make synth-nw32` |
| Synthesis, 8 workers, slow corner, 384 MHz | no negative slack | 289,470 cells, +165 ps with the layout estimate, +107.1 ps with ideal clocks | `make synth-nw8` |
| Layout, 8 workers, WC and BC corners | every net routed, no DRC violation, no negative slack | 0 unrouted nets, 0 DRC violations, setup +558.8 ps (WC) and +1,390.3 ps (BC), hold +40.7 ps (WC) and +8.1 ps (BC), 322,049 cells, 103 macros, core 141,499 um2 | `make pnr-nw8`, `make pnr-timing` |
| Equivalence of the routed 8-worker netlist to the RTL | proved | 23 of 23 unit jobs proved | `make equiv` |
| Synthesized 8-worker netlist, one top-level test from unknown state | bit-exact, control outputs known after reset | bit-exact on the mix of K = 40, 1,024 and 6,144, every control output known | `make gls` |
| Job order, formal | proved | unbounded (induction) at four workers | `make formal` |

`make accuracy` runs the fixed-point model and the floating-point full-block
decoder on five seed sets of 400 blocks at each of nine points from 0.2 to
1.8 dB, and fails if the gap of any set exceeds 0.2 dB. Over the five sets
the floating-point decoder reaches 10% BLER at 0.528 dB on average and the
fixed-point model with 32 workers at 0.645 dB. The mean gap of the same
schedule is 0.159 dB with 16 workers, 0.181 dB with 8 and 0.197 dB with one
(one set at 0.212 dB), where the target is stated for 32 workers. Without the
acquired stream starts the gap is 0.255 dB on average with 32 workers. The
architecture, section 3.6, has the whole study.

### Release 1.0

Release 1.0 now holds the acquired stream starts, the gated pass of the
in-loop CRC, the header count at a soft reset and the soft-reset isolation.
The following were run on the RTL of this release: `make ci` within
`.ci/run` on a clean clone, `make accuracy`, `make accuracy-study`,
`make synth-nw32`, `make synth-nw8`, `make pnr-nw8`, `make pnr-timing`,
`make equiv` and `make gls`, the last five again within `make pnr` on a
clean clone after the synthesis and layout targets were regrouped, with the
same figures. `make sweep` was run on the new worker before the soft-reset
changes, which do not touch the decoder's schedule. Of `make formal`, only
the parts in `make ci` were run again (the K = 40 addressing proof and the
unbounded ordering proof), because the addressing units are unchanged. The
32-worker build is synthesized and timed but not laid out, as the layout is
specified at eight workers. The routed netlist is proved equivalent but not
simulated; the gate-level test runs on the synthesized netlist.

### Known issues

- The accuracy figures are measured at K = 1,024, where every first window
  is full, so the rule that keeps the stream's metrics in a first window
  shorter than 16 steps is exercised by the model checks and the top-level
  tests but not by any accuracy figure.
- The soft-reset isolation is checked in RTL simulation by the checkers and
  the soft-reset tests. The clear-to-output arcs of the datapath reset are
  still not timed, because the isolation makes the hard-reset side ignore
  them, and the gate-level test has no datapath reset net for the isolation
  monitor.
- Most addressing properties are proved only to a bounded depth: every
  property at K = 40, 48, 56 and 64 to the depths in the verification plan,
  and three of them unbounded. The ordering proof is unbounded, but it
  assumes that no job ends while the previous job's done is still delayed,
  which the scheduler ensures and only simulation checks. Soft reset and
  aborted jobs are outside the ordering harness, and the progress bound is
  checked in simulation only.
- The equivalence jobs let an unknown value of the RTL match any value of
  the netlist and compare coarse cells, as the reference needs, which leaves
  some checks off. Before the top-level job is checked, 44 floating nets
  that the layout left on unit inputs, none of them read by its unit, are
  joined to the outputs that drive them in the RTL.
- Hold slack at the fast corner is +8.1 ps. The timer skips some XOR and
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

## LDPC decoder

`dzg_ldpc` is a layered 5G NR LDPC decoder with offset-normalized min-sum. It
decodes either base graph of 3GPP TS 38.212 at any of the 51 lifting sizes up
to the build parameter Z_MAX (384 for the product), chosen per job with the
number of layers, fillers, iterations, scaling and offset. One circulant of
Z_MAX lanes passes the datapath per cycle. Columns are stored in the rotation
of the layer that last wrote them, so one shifter on the read side serves
every edge, and a pending-write scoreboard per bank is the only hazard rule.

This is release 1.0. Every feature of the interface specification is built
and tested at the top level against the model, and no data corruption or hang
is known. The full size (Z_MAX = 384) is synthesized and timed. The layout,
its equivalence check and the gate-level test are built at Z_MAX = 96 from the
same RTL, because the 3,072-bit APP word and 305 macros of the full size are
beyond what the layout flow takes in the time of a run. The measured results
and the known issues follow.

```
                 descriptor                     edge stream
   s_axis --> ingress -------> ctrl <-------------------- graph
    128 b        |             |  ^  delta, tag             (table, V mod Z)
                 | columns     |  |  write and layer events
                 v             v  |
              appmem ------> shift ------> cnu ---------+
              2 banks  read   Z_MAX lanes   V2C, min,    |
              68 x Z_MAX                    record, FIFO |
                 ^   ^                      update       |
                 |   +------------------ APP writes -----+
                 |  sign bits
                 +--------> egress ------> m_axis  64 b
                            rotator, halves, packer, CRC

   s_axil <--> regs (identification, control, soft reset, counters)
```

### Features

- Base graph 1 (M = 4 to 46 layers) and base graph 2 (M = 4 to 42), every
  lifting size of the standard up to Z_MAX, fillers, per-job alpha in
  sixteenths and offset beta, 1 to 31 iterations, with the arithmetic fixed
  to the bit in the interface specification.
- Layered schedule with the edge order of every layer searched by a
  generator that simulates the edge pipeline. The constant table is
  generated by `rtl/gen/dzg_ldpc_graph_gen.py` from the base graphs in
  `dv/tests/fixtures/nr_ldpc_base_graphs.txt`.
- Syndrome early stop with a speculative first layer of the next iteration,
  whose writes are dropped on stop, and a converged bit in every status beat.
- Two APP banks, so the next job loads while the current one decodes and
  its first edges follow the last edges of the previous job. The punctured
  columns are read as zero from a flag per bank instead of being loaded, so
  the input takes one beat per cycle at every lifting size from 16 up. Two
  hard-bit halves, so output backpressure does not stall decoding until two
  decoded jobs wait for the output (or 18 rejected ones, fewer behind decoded
  jobs, as the interface specification, section 7.2, gives).
- CRC24A, CRC24B or CRC16 check of the output bits, header and length checks
  with error codes, jobs in order with their tags.
- AXI4-Lite registers with soft reset, sticky error status and job,
  iteration, non-converged and CRC-failure counters. The C register header
  is `sw/dzg_ldpc_regs.h`.

### Documents

| Document | Content |
|---|---|
| `doc/ldpc_interface.rst` | Ports, stream formats, registers, errors, decoding arithmetic |
| `doc/ldpc_architecture.rst` | Units, edge pipeline, rotation, early stop, memories, accuracy study |
| `doc/ldpc_design_review.rst` | Review findings and the tests that cover them |
| `doc/ldpc_verification_plan.rst` | Model, testbenches, assertions, formal, mutants |

### Running

`make ldpc-ci` runs `ldpc-lint`, `ldpc-test`, `ldpc-elab`, `ldpc-coverage`,
`ldpc-formal-ci` and `ldpc-mutants`, and `make ci` includes it. The other
targets run outside CI. `ONLY="name ..."` runs a subset of `ldpc-test-top` or
`ldpc-test-units`.

| Target | What it runs |
|---|---|
| `make ldpc-lint` | Verilator `-Wall` and slang on the Z_MAX = 384 and 96 builds |
| `make ldpc-test` | Table and model self-checks, unit testbenches and top-level tests |
| `make ldpc-elab` | Elaboration with latch, loop and driver checks on both builds |
| `make ldpc-coverage` | Line, branch and cover-point coverage in Verilator |
| `make ldpc-mutants` | The 30 mutants of `dv/mutants/ldpc_mutants.csv` against their tests |
| `make ldpc-sweep` | Cycles per block for every M of both graphs |
| `make ldpc-formal-ci` | The control and check-node proofs at their smallest sizes |
| `make ldpc-formal` | Every control and check-node proof, the deep bounded runs and the cover of a whole job |
| `make ldpc-accuracy` | The accuracy study of the reference model |
| `make ldpc-synth`, `make ldpc-synth-z96` | Synthesis and timing at Z_MAX = 384 and 96 |
| `make ldpc-pnr`, `make ldpc-pnr-timing` | Layout at Z_MAX = 96 and its routed timing and checks at both corners |
| `make ldpc-equiv`, `make ldpc-equiv-synth` | Equivalence of the routed (or synthesized) Z_MAX = 96 netlist to the RTL, unit by unit |
| `make ldpc-gls` | A top-level test and a reset check on the synthesized Z_MAX = 96 netlist |

### Measured results

The following table lists the measured figures against the block's targets.
Every figure was measured on the RTL of this release with the make target
named.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Base graph 1, Z = 384, M = 46, 8 iterations, back to back, output ready 50% | 4,000 cycles per block | 3,331 cycles per block on average, 3,354 at most (974 Mbps of information) | `make ldpc-test-top` (`throughput`) |
| Base graph 1, Z = 384, M = 4, same conditions | 1,000 cycles per block | 794.7 on average, 814 at most | `make ldpc-test-top` (`throughput_m4`) |
| Input rate, Z = 384 | one beat per cycle | 1.00 beat per cycle | `make ldpc-test-top` (`input_rate`) |
| Input rate, every Z from 16 to 384, both graphs | one beat per cycle while a bank is free | 1.00 beat per cycle at every size | `make ldpc-test-top` (`input_rate_sizes`) |
| Cycles per block at 8 iterations, every M of both graphs | reported | base graph 1: 790 (M = 4) to 3,350 (M = 46); base graph 2: 402 (M = 4) to 2,287 (M = 42) | `make ldpc-sweep` |
| Quantization loss at 10% BLER, default alpha 13 and beta 1 | 0.1 dB | 0.03 dB (base graph 1, Z = 384, M = 46), 0.04 dB (base graph 2, Z = 104, M = 42) | `make ldpc-accuracy` |
| Loss against layered sum-product at 10% BLER | 0.3 dB at base graph 1 | 0.27 dB (base graph 2: 0.37 dB, reported) | `make ldpc-accuracy` |
| RTL against the model on 40 blocks of the accuracy runs | bit-exact | bit-exact | `make ldpc-test-top` (`accuracy40`) |
| Line and branch coverage of the RTL | 90% | 100% of 1,554 lines, 99.6% of 500 branches after 6 listed exclusions, 50 of 50 plan cover points | `make ldpc-coverage` |
| ctrl properties (scoreboard, pending bits, limits, edge order, speculative layer, job order and tags), formal at Z_MAX = 4 | proved, or a stated depth that carries a whole job | every property unbounded by induction but one, `f_good_iterations`, bounded at depth 33 (a whole job reaches egress at step 32) | `make ldpc-formal` |
| cnu properties (V2C FIFO, record queue, write order), formal at Z_MAX = 4 | proved, or a stated depth that carries a whole job | every property unbounded by induction but one, `f_read_not_pending`, bounded at depth 34 (two iterations of the smallest graph from the first issue to the last write event) | `make ldpc-formal` |
| Mutants | every one killed or proved equivalent, at most 2 of 30 waived | 29 killed, 1 waived as equivalent (M20) | `make ldpc-mutants` |
| Synthesis, Z_MAX = 384, slow corner, 384 MHz | no negative slack | 504,393 cells and 305 macros, +326 ps with the layout estimate, +166.7 ps with ideal clocks | `make ldpc-synth` |
| Synthesis, Z_MAX = 96 (units kept apart), slow corner, 384 MHz | no negative slack | 147,383 cells and 78 macros, +379 ps with the layout estimate, +270.9 ps with ideal clocks | `make ldpc-synth-z96` |
| Layout, Z_MAX = 96, WC and BC corners | every net routed, no DRC violation, no negative slack | 0 unrouted nets, 0 DRC violations, setup +777.0 ps (WC) and +1,471.7 ps (BC), hold +43.7 ps (WC) and +8.1 ps (BC); 171,961 cells, 78 macros, core 103,685 um2 | `make ldpc-pnr`, `make ldpc-pnr-timing` |
| Equivalence of the routed Z_MAX = 96 netlist to the RTL | proved | 11 of 11 unit jobs proved | `make ldpc-equiv` |
| Synthesized Z_MAX = 96 netlist, one top-level test from unknown state | bit-exact, control outputs known after reset | bit-exact on six jobs of both graphs with early stop on and off, every control output known | `make ldpc-gls` |

The accuracy study, with the sweep that chose alpha and beta, is in the
architecture, section 6. The cycles per block of the sweep equal those that
the table generator predicts from the pipeline's timing rules.

### Release 1.0

Release 1.0 now holds the job counts at a soft reset and the soft-reset
isolation. The following were run on the RTL of this release:
`make ldpc-ci` within `.ci/run` on a clean clone, `make ldpc-synth`,
`make ldpc-synth-z96`, `make ldpc-pnr`, `make ldpc-pnr-timing`,
`make ldpc-equiv` and `make ldpc-gls`. `make ldpc-sweep`, `make ldpc-formal`
beyond its CI part and `make ldpc-accuracy` were not run again, because the
control, check-node and graph units and the arithmetic are unchanged since
they were measured (the 40 blocks of `accuracy40` stay bit-exact). The routed netlist is proved
equivalent but not simulated; the gate-level test runs on the synthesized
netlist.

### Known issues

- Hold slack at the fast corner of the Z_MAX = 96 layout is +8.1 ps. The
  timer skips some XOR and XNOR arcs of the fast-corner cell library, as for
  the turbo decoder.
- The layout gives the two reset synchronizers modules of their own that
  differ only in their tie cells. Each gets its own equivalence job.
- The equivalence jobs leave the registers free rather than paired, let an
  unknown value of the RTL take any value and compare the memory macros at
  their pins, as the tools README states with the reasons.
- `f_good_iterations` of ctrl is proved only to depth 33, one whole job, and
  `f_read_not_pending` of cnu only to depth 34. The inductions use the
  abstract graph at Z_MAX = 4, and the generated table is checked by a
  bounded run of depth 10 only. The cnu harness assumes that ctrl sends a
  verdict in the window the architecture gives, which the ctrl proofs do not
  cover.
- A stop verdict that arrives before the speculative layer's first edge is
  handled by skipping the layer. At the top level the last write of an
  iteration releases that edge no later than the verdict, so the order is
  reached only in the ctrl unit test, whose check-node model holds the last
  layer's writes back behind its layer event. Its unreachability at the top
  level is argued, not proved.
- The layer and edge in-flight limits cannot be reached by legal traffic at
  the top level (at most 24 of 64 edges, no layer hold, in every test and
  the sweep). The verification plan, section 2.3, gives the arithmetic, and
  the limits are reached in the ctrl unit tests.
- The searched edge order of base graph 2 runs 13% to 17% above a simple
  per-iteration bound. No better order was found.
- The gate-level test runs one mix on one seed, without the unit checkers
  and the testbench's unit probes, whose nets are not in the netlist.

## Polar decoder

`dzg_polar` is a CRC-aided successive-cancellation list decoder for the
polar-coded uplink control information of NR (PUCCH and PUSCH, 3GPP TS
38.212, clauses 5.3.1, 5.4.1 and 6.3.1). A job names its payload A (12 to
1,012 bits), its rate-matched length E (up to 8,192) and a list size of 1, 2,
4 or 8, and the block derives the CRC (CRC6 with three parity-check bits, or
CRC11), the code length N (32 to 1,024), the rate-matching mode and the
frozen, information and parity-check positions as the standard does. A tree
walker issues one operation per cycle to eight paths in lock step, each with
32 processing elements for the large stages and elements of its own for each
small stage. Path copies are lazy for the stage LLRs, through a one-hot
pointer table, and eager for the partial sums and the path registers.
Rate-0 nodes are not descended. The chosen path is the best one whose CRC
passes, and its absolute metric is reported for the detection of
discontinuous transmission.

The block is built and tested end to end at its final microarchitecture, and
the throughput, latency, input-rate and accuracy targets are met. The layout
at L_MAX = 4 meets the clock at both corners, its routed netlist is proved
equal to the RTL, and the synthesized netlist passes the gate-level test. No
data corruption or hang is known. The measured results and the known issues
follow.

```
            header, LLRs                 descriptors
  s_axis --> ingress --------------------------> construct
   128 b       |  checks, parameters,             |  reliability tables,
               |  saturation, forcing             |  two passes, 3 maps
               v                                  v
             chmem ---- root rows ----+        sched (tree walk, rate-0
             2 banks x 2 halves       |          skips, job start and end)
                                      v           | operation
                              +------------+      |
                psum -- beta->| pe x 8     |<-----+-----> list
                 ^            | 63 + 32 PE,|   leaf LLRs,  | metrics, CRC, PC,
                 |  updates   | pointers,  |-- penalties ->| selection, slots,
                 +------------| stages     |<-- forks -----| choice
                              +------------+               |
                                                           | rows, result
                                                           v
  m_axis <--------------------------------------------- egress
   64 b          3 traceback buffers, traceback, 2 payload halves, packer

  s_axil <--> regs (identification, control, soft reset, counters)
```

### Features

- Every legal (A, E) of a UCI code block: CRC6 with three parity-check bits
  (n_PC^wm of 0 or 1) or CRC11, N of 32 to 1,024, repetition, puncturing and
  shortening, with the construction and the arithmetic fixed to the bit in
  the interface specification.
- List size 1, 2, 4 or 8 per job, with a stated tie rule and slot
  assignment, absolute path metrics of 16 bits, the rank of the chosen path
  and its CRC verdict in every status beat.
- Reliability order of every code length in a constant table generated by
  `rtl/gen/dzg_polar_table_gen.py` from the standard's tables in
  `dv/tests/fixtures/nr_polar_tables.txt`; construction in two streaming
  passes of eight entries a cycle, within N/4 + 5 cycles.
- A job pipeline of two channel banks, three map buffers, three traceback
  buffers with result records and two payload halves, allocated and freed in
  job order, so a job loads and is constructed while earlier ones decode and
  is traced back and sent while later ones decode.
- Header and length checks with error codes, jobs in order with their tags,
  and a per-beat soft-reset rule on the output.
- AXI4-Lite registers with soft reset, sticky error status and job, error,
  abort and CRC-failure counters. The C register header is
  `sw/dzg_polar_regs.h`. The register front end `dzg_axil_slave` and the
  output beat register `dzg_beat_packer` are generic leaves.

### Documents

| Document | Content |
|---|---|
| `doc/polar_interface.rst` | Ports, formats, code construction, decoding arithmetic, decode time, registers, errors, resets |
| `doc/polar_architecture.rst` | Units, job flow, decoder pipeline and unit interfaces, memories, accuracy study |
| `doc/polar_design_review.rst` | Review findings and the tests that cover them |
| `doc/polar_verification_plan.rst` | Model, testbenches, tests, assertions, coverage, formal proofs, mutants |

### Running

`make polar-ci` runs `polar-lint`, `polar-test`, `polar-elab`,
`polar-formal-ci`, `polar-coverage` and `polar-mutants`, and `make ci` runs
it beside the other two blocks. The other targets run outside CI. `ONLY="name ..."` runs a subset
of `polar-test-top` or `polar-test-units`.

| Target | What it runs |
|---|---|
| `make polar-lint` | Verilator `-Wall` and slang on the L_MAX = 8 and 4 builds |
| `make polar-test` | Table check, model self-checks, unit testbenches and top-level tests |
| `make polar-elab` | Elaboration with latch, loop and driver checks on both builds |
| `make polar-coverage` | Line, branch and cover-point coverage in Verilator |
| `make polar-formal-ci`, `make polar-formal` | The proofs of the verification plan, section 5 |
| `make polar-mutants` | The 30 mutants of `dv/mutants/polar_mutants.csv` against their tests |
| `make polar-accuracy` | The accuracy study of the reference model |
| `make polar-synth`, `make polar-synth-l4` | Synthesis and timing at full size and at L_MAX = 4 |
| `make polar-synth-pe`, `make polar-synth-list` | Synthesis of the pe and list units alone |
| `make polar-pnr`, `make polar-pnr-timing` | Layout at L_MAX = 4 and its routed timing and checks at both corners |
| `make polar-equiv`, `make polar-equiv-synth` | Equivalence of the routed (or synthesized) L_MAX = 4 netlist to the RTL |
| `make polar-gls` | A top-level test and a reset check on the synthesized L_MAX = 4 netlist |

### Measured results

The following table lists the measured figures against the block's targets.
Every figure was measured on the RTL of this landing with the make target
named.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| A = 501, E = 1,024, list 8, back to back, output ready 50% | 3,072 cycles per block | 2,389.7 cycles per block on average, 2,394 at most | `make polar-test-top` (`tput_a501`) |
| A = 19, E = 64, list 8, same conditions | 192 cycles per block | 137.2 on average, 140 at most | `make polar-test-top` (`tput_a19`) |
| A = 501 E = 1,024 list 8 alternating with A = 12 E = 32 list 1, same conditions | 3,264 cycles per pair | 2,479.7 on average, 2,483 at most | `make polar-test-top` (`tput_alt`) |
| Latency, A = 501, E = 1,024, list 8, alone, output always ready | 4,096 cycles | 3,185 cycles from header to status | `make polar-test-top` (`latency`) |
| Input rate, every N from 32 to 1,024 | one beat per cycle while a bank is free | 1.00 beat per cycle at every N | `make polar-test-top` (`input_rate`) |
| Quantization loss at 10% BLER, list 8, four points | 0.1 dB | 0.01 to 0.02 dB | `make polar-accuracy` |
| Loss to exact CA-SCL at 10% BLER, A = 501 E = 1,024 and A = 200 E = 400 | 0.2 dB | 0.04 dB at both | `make polar-accuracy` |
| RTL against the model on 40 blocks of the accuracy runs | bit-exact | bit-exact | `make polar-test-top` (`accuracy40`) |
| Synthesis, full size (L_MAX = 8, P = 32), slow corner, 384 MHz | no negative slack | 505,955 cells and 12 macros, +5 ps with the layout estimate, +35.9 ps with ideal clocks | `make polar-synth` |
| Synthesis, L_MAX = 4 (units kept apart), slow corner, 384 MHz | no negative slack by the layout estimate, the netlist of the layout | 278,019 cells and 12 macros, +520 ps with the layout estimate; -142.7 ps with ideal clocks on the operation bus into pe, which the layout buffers (next row) | `make polar-synth-l4` |
| Layout, L_MAX = 4, WC and BC corners | every net routed, no DRC violation, no negative slack | 0 unrouted nets, 0 DRC violations, setup +195.0 ps (WC) and +1,176.8 ps (BC), hold +47.5 ps (WC) and +11.5 ps (BC); 305,540 cells, 12 macros, core 87,665 um2 | `make polar-pnr`, `make polar-pnr-timing` |
| Equivalence of the routed L_MAX = 4 netlist to the RTL | proved | 12 of 12 jobs proved: the glue, every unit but pe, and the whole block, which covers pe |  `make polar-equiv` |
| Synthesized L_MAX = 4 netlist, one top-level test from unknown state | bit-exact, control outputs known after reset | bit-exact on 17 jobs of both CRCs, every rate-matching mode, N = 32 to 1,024 and lists of 1, 2 and 4, with three rejected jobs and register traffic; every control output known | `make polar-gls` |
| Line and branch coverage of the RTL | 90% | 100% of 1,537 lines and 516 branches after 4 listed exclusions, 49 of 49 plan cover points | `make polar-coverage` |
| Job order and tags, leaf walk, stage pointers, active slots and survivors, output hold, formal at N_MAX = 32 | proved, or a stated depth that carries a whole job | unbounded by induction (list at L_MAX = 2 in CI and 4 in the full run) | `make polar-formal` |
| Map buffer ownership in construct, traceback buffer, payload half, bank and map freed within their bounds, formal at N_MAX = 32 | proved | unbounded by induction (K + 2, ceil(A/64) and D cycles) | `make polar-formal` |
| Channel bank ownership, formal at N_MAX = 32 | proved, or a stated depth that carries a whole job | bounded at depth 24, several whole jobs | `make polar-formal` |
| Mutants | every one killed or proved equivalent, at most 2 of 30 waived | 27 killed, 2 proved equivalent, 1 waived as equivalent (M23) | `make polar-mutants` |

The cycles per block equal the decode time of the interface specification's
cost table (2,391 cycles at A = 501, E = 1,024, 137 at A = 19, E = 64), which
the reference model computes for every job and the sched checker asserts.
The accuracy study and the sweep that chose the 5-bit channel and 7-bit stage
widths are in the architecture, section 5.

### What was run

The following were run on the RTL of this landing: `make polar-ci` (in
`.ci/run` on a clean clone), `make polar-synth`, `make polar-synth-l4`,
`make polar-pnr`, `make polar-pnr-timing`, `make polar-equiv` and
`make polar-gls` (within `make pnr` on a clean clone), `make polar-equiv-synth`, and the order, bank,
release and packer proofs of `make polar-formal`. The unit-alone synthesis
runs, `make polar-accuracy` and the other tasks of `make polar-formal` were
run on the RTL of the first landing, and the units they cover are unchanged
since. The full size is synthesized and timed but not laid out; the layout
is built at L_MAX = 4. The routed netlist is proved equivalent but not
simulated; the gate-level test runs on the synthesized netlist.

### Known issues

- pe has no equivalence job of its own. Its 32-term penalty sums stay open
  there after the budget of 1,800 s, so pe is proved within one job of the
  whole block that the synthesis stages guide, and that job runs with the
  checker's control rule off. The other units and the top's glue are proved
  in their own jobs with the rule on. The tools README, section 5, gives
  the reasons.
- Timing margin is small at full size. The whole block meets 2,604 ps with
  +5 ps by the layout estimate (synthesis trades spare time for area) and
  +35.9 ps with ideal clocks. pe alone, with a fifth of the period budgeted on each port,
  meets it with 0 ps and +2.2 ps. The latest path of the block runs from the
  list's survivor registers through the slot assignment into the partial sums.
- The coverage run in Verilator builds neither the bound checkers nor the
  sched, pe, egress, ingress and register unit testbenches, for the
  simulator limits given in the verification plan, section 4. They run in
  every run of `make polar-test`.
- Formal gaps: the channel-bank ownership property is bounded at depth 24,
  the bound on the frees of a length-error job's bank and map is not proved
  (the bound checkers check it in simulation), soft reset is not part of the
  order proof, and the data paths (payload bit values, psum, the pe LLR path,
  chmem, regs) are left to simulation. The proofs run at N_MAX = 32, P = 4
  and L_MAX = 2 or 4.
- Mutant M23 is waived as equivalent: the changed default of the partial-sum
  read is selected only for a stage that sched never issues, which the sched
  checker asserts in every cycle.
- The decoder waits when eleven status-only jobs wait for a stalled output,
  as the interface specification, section 8.2, states.
