=====================================
Dziggetai-TDEC verification plan
=====================================

The block is verified against one transaction-level reference model, written
in NumPy from the interface specification by engineers who did not read the
RTL. A job goes in, and the model returns the hard bits, the number of
half-iterations run, the CRC verdict and the error code. The model, the LTE
encoder and the AWGN channel generate every test input at test time from
fixed seeds. Where the model and the RTL disagree, the specification decides
which one is fixed.

1. Reference model
==================

The following table lists the model files in ``dv/model``.

========================  ===========================================================
File                      Content
========================  ===========================================================
``lte.py``                QPP coefficients for every legal K, LTE encoder with
                          termination, CRC, BPSK over AWGN and LLR quantization
``dzg_model.py``          Bit-exact model of the decoder, vectorized over workers,
                          with the worker-level function used by the SISO testbench
``dzg_float.py``          Floating-point Log-MAP decoder over the whole block, the
                          accuracy reference
``dzg_sched_float.py``    Floating-point arithmetic for the model's schedule core,
                          which splits the accuracy gap into the schedule's part
                          and the arithmetic's part
``accuracy.py``           Block error rate of the fixed-point model against the
                          floating-point reference on five seed sets, and with
                          ``--study`` the boundary schedules of the architecture,
                          section 3.6
``vectors.py``            Input and expected output beats of a job list
``test_model.py``         Self-checks: a scalar loop-by-loop model that the
                          vectorized model must match at every half-iteration, the
                          worker function chained over all workers against the
                          block model, and the opposite schedule on one worker with
                          whole-segment windows against the full-block float
                          decoder
========================  ===========================================================

2. Testbenches
==============

All testbenches are module-based SystemVerilog with tasks and bus-functional
models. They run in the simulator and in Verilator. Every run ends with one
verdict line, and a run that checked nothing fails. ``dv/run_tests.py`` runs
the lists ``dv/tests/units.txt`` and ``dv/tests/tests.txt`` and counts the
verdicts. A test listed in ``dv/tests/known_issues.txt`` fails on a known
design fault, is reported on every run and does not fail the run.

2.1 Unit testbenches
--------------------

The following table lists the unit testbenches. Each takes its expected values
from the model, from a script written from the specification, or from a
testbench-side model, never from the design.

==================  ======================================  ========================================
Unit                Testbench                               Expected values
==================  ======================================  ========================================
dzg_siso            ``dv/siso/tb_dzg_siso.sv``              ``worker_pass`` of the model, every E,
                                                            hard bit, stored vector and handed
                                                            stream end, with the neighbour ports
                                                            driven at a real neighbour's cycle
dzg_tail            ``dv/siso/tb_dzg_tail.sv``              tail vectors of the model
dzg_ingress         ``dv/ingress/tb_dzg_ingress.sv``        word image built from the stream mapping
dzg_llrbuf          ``dv/llrbuf/tb_dzg_llrbuf.sv``          LLR of every worker and step, segment 0
                                                            descending, from the step contract
dzg_qpp             ``dv/qpp/tb_qpp.sv``                    Pi(j) computed directly in Python
dzg_sched           ``dv/sched/tb_sched.sv``                step streams from the schedule rules
dzg_iterctl         ``dv/sched/tb_iterctl.sv``              job order, halves and handshakes
dzg_crc_loop        ``dv/crc/tb_crc_loop.sv``               bit-serial CRC of the natural-order bits
dzg_hb_delay        ``dv/crc/tb_hb_delay.sv``               queue model with drops
dzg_xbar            ``dv/xbar/dzg_xbar_tb.sv``              lane and worker permutations
dzg_extmem          ``dv/xbar/dzg_extmem_tb.sv``            associative-array memory model
RAM wrappers        ``dv/xbar/dzg_ram_tb.sv``               associative-array memory model
dzg_egress          ``dv/egress/tb_egress.sv``              natural-order packing and bit-serial CRC
dzg_regs            ``dv/regs/tb_regs.sv``                  register map and the C header's offsets
==================  ======================================  ========================================

The CRC testbench also runs with ``+SETUP_IN_COMBINE`` (``crc_setup_nw32`` and
``crc_setup_nw8``). Each job there stops after a D1 that holds a codeword, as a
job stopped by agreement does, and the next job's setup lands a set number of
cycles after the last D1 output. The jobs sweep that number from 1 to N + 8 at
K = 48, 416, 1,088 and 6,144, so the setup lands in every cycle of the combine
and in the cycle of the verdict, which is due N + 4 cycles after that output.
A verdict must come when the setup lands after the verdict's cycle and none
when it lands before. The pass must never be high without the verdict, and the
verdicts of the next job must be right.

2.2 Top-level tests
-------------------

The top-level testbench ``dv/tb/tb_dzg_tdec.sv`` drives the input through a
source with random gaps, takes the output through a sink with random
backpressure, issues register traffic through an AXI4-Lite master, and
compares every output beat with the model. Protocol checkers are bound to the
three ports, and a cycle watchdog fails a hung run. The following table lists
the tests.

==============================  ==========================================================
Test                            Purpose
==============================  ==========================================================
``k6144_it1``                   K = 6,144 at one iteration, both algorithms
``k6144_it6``                   K = 6,144 at six iterations, both algorithms
``workers``                     Every worker count, K = 40 to 6,144, including 6,128 and 6,136
``fillers``                     Filler bits, K = 40 on one worker
``k40_after_6144``              A small job right after a large one
``k40_first``                   K = 40 as the first job after reset
``iterations``                  K = 1,024, 2,048 and 6,144 at several iterations
``throughput``                  Back-to-back K = 6,144 at six iterations, output ready 50%
``bad_headers``                 Every header error and both length errors among good jobs
``stop_agree``                  Early stop by agreement
``stop_never``                  CRC that never passes
``stop_crc``                    CRC early stop
``crc_odd_w``                   CRC early stop at K = 6,136, 1,048 and 4,088
``crc_k1088``                   CRC early stop with a one-step first window
``crc_each_poly``               CRC passing after one iteration and never, each polynomial
``crc_poly``                    Polynomial writes while jobs wait and decode
``mixed``                       Random mix of sizes, modes and algorithms
``mixed_out_stall``             The mix with the output mostly stalled
``mixed_in_starve``             The mix with the input mostly idle
``alt_backpressure``            Alternating 40 and 6,144 with the output held until the
                                input is refused
``input_rate``                  Accepted input beats per cycle over a long job
``hard_reset``                  Hard reset in a half-iteration, an input packet and an
                                output packet, each followed by a first-cycle access
``soft_reset_alone``            Soft reset in each phase with one job in the block
``soft_reset_traffic``          Soft reset in each phase under traffic
``soft_reset_header_edge``      Soft resets of the idle block with one header offered
                                from 6 cycles before to 6 cycles after the CTRL write,
                                one of them taken at the edge after which
                                ``s_axil_bvalid`` is high
``soft_reset_isolation``        32 soft resets at random places in busy traffic, each
                                held a random time, output ready 50%, with the
                                datapath reset checks
``soft_reset_isolation_stall``  The same with output ready 20%
``power_up_*``                  The block reset alone from a random initial state on
                                seeds 141 to 156, ``aresetn`` low for five cycles,
                                assertions on from the third edge after the release,
                                then one K = 40 job
``regs_reset``                  Register reset values
``regs_access``                 Register access types, byte writes, SLVERR, counters
``axil_overlap``                Overlapping register writes and reads with held and
                                random responses, reads around each write taking effect
``halfiter_sweep``              Half-iteration length at every legal K (``make sweep``)
==============================  ==========================================================

Every soft reset waits for the output to come to rest, after the beat held
when the reset took effect and any aborted status beat have been accepted. The
testbench then reads JOBS_IN, JOBS_OUT and JOBS_ABORTED before it writes CTRL
back to 0.
JOBS_IN must equal the headers taken, a header taken at the edge after which
``s_axil_bvalid`` of the write is high included. JOBS_ABORTED must equal the
jobs dropped plus the aborted status beats sent, and JOBS_OUT + JOBS_ABORTED
must equal JOBS_IN plus the aborted status beats, because a job closed by an
aborted status beat counts in both. The header-edge test fails unless at least
one header lands on that edge.

The isolation tests write CTRL with address and data together and leave the
output flowing. A monitor bound to the top watches ``rst_n``, the output of
the datapath reset synchronizer, and at each fall with ``aresetn`` high it
checks that the fall comes at a clock edge, that ``s_axis_tready`` was low in
the cycle before that edge, and that the output after the edge holds the beat
that was waiting before it or no beat at all. The fall must come within three
edges after the rise of ``s_axil_bvalid``, and the scoreboard takes the beat
on the bus after that edge as the one the reset keeps. A test fails unless
every soft reset gave one checked fall.

3. Assertions
=============

Concurrent assertions sit in checker modules bound to the units
(``dv/checkers``) and to the ports (``dv/tb``). The following table lists the
invariants they hold.

==========================  ===================================================
Checker                     Invariants
==========================  ===================================================
``dzg_qpp_checker``         Active lanes distinct and inside the fold, every
                            address read once and written once per
                            half-iteration, each write after its own read
``dzg_xbar_checker``        Write permutation a bijection, enabled groups
                            inside the fold, fixed latencies
``dzg_siso_checker``        State-metric spread below 512, stream metric pushed
                            before popped in each segment, pop order per
                            segment direction, last window never before the
                            neighbour's stream end, output pattern
``dzg_nii_store_checker``   Write queue, read and write rows, fold geometry,
                            each entry read before its rewrite
``dzg_iterctl_checker``     Descriptor and half handshakes, done after landing,
                            halves of each job, step and write-step order of
                            both segment directions
``dzg_crc_loop_checker``    Fold columns ready at every window fold, segment 0
                            folded from the middle window first
``dzg_ingress_checker``     Stream handshake, one write a cycle, claims
``dzg_llrbuf_checker``      One access per macro a cycle, reads of the
                            decoding half only, every delivered row in the
                            buffered word or the tail of its direction
``dzg_egress_checker``      Output held until accepted, order, no write into a
                            draining half
``dzg_regs_checker``        AXI4-Lite channel rules
``dzg_tdec_checker``        Half-iteration length at most K/N + 48, decoder
                            alternation, job constants
==========================  ===================================================

A unit checker starts its checks one cycle after the release of a reset that
it has seen, and its shadow queues, counts and scoreboards are cleared by that
reset. Under a random initial state the datapath reset can read high at the
first clock edge, before its synchronizer has cleared, so a checker that
trusted its own reset flop would compare random state there.

4. Coverage
===========

``make coverage`` builds every unit testbench and the top-level testbench in
Verilator with line and branch coverage, runs the CI lists, merges the data
and reports the files under ``rtl/`` only. It fails below 90% for any file or
the total, on unparsable data, on an exclusion that no longer matches, and on
a cover point of ``dv/coverage/dzg_cover.sv`` that is never hit. The test plan's
cover points there include both algorithms, every stop mode and CRC select,
K = 40 and 6,144, every worker count, CRC pass and fail, 1, 2 and 30
half-iterations, every error code, output stalls, full buffers and soft reset
during decoding. The exclusions in ``dv/coverage/exclusions.txt`` carry one
reason each, and only two are left: the unreachable state codes of egress
and iterctl. The checkers' own cover points are reported but do not fail the
run. One of them, ``c_both_done`` of the egress checker (both hard-bit halves
finished and waiting), has never been hit.

5. Formal
=========

The harnesses in ``dv/formal`` run at NW = 4. Each property has a
one-expression form for SymbiYosys and a concurrent form that
``tb_formal_sva.sv`` runs in the simulator and in Verilator with random
stimulus, and exhaustively over every legal K, f1 and f2 up to 128 for the
addressing harness. ``make formal`` runs every task below, and ``make
formal-ci`` runs the simulation twin, ``addr d2_k40`` and ``order prove`` in
about 6 minutes. A task that ends in anything but a pass, including an unknown
result or a time-out, fails its target. The run times were measured on 8
cores with other jobs loading the machine.

5.1 Addressing
--------------

The addressing harness drives the scheduler and the QPP unit through one
half-iteration from reset with every legal QPP pair of the K under proof. The
following table lists its properties and how far each is proved.

=========================================  ==============================================  ===================
Property                                   Meaning                                         Result
=========================================  ==============================================  ===================
``f_rd_valid``, ``f_wr_valid``             QPP read and write lanes are valid exactly      unbounded
                                           when their step controls are
``f_start_step``                           A half-iteration starts at step S0 - 1 of       unbounded
                                           segment 0
``f_rd_lanes``, ``f_wr_lanes``             Active lanes are the first N, distinct and      bounded
                                           inside the fold, at a row of the job
``f_rd_once``, ``f_wr_once``               Every (lane, row) is read once and written      bounded
                                           once
``f_wr_after_rd``                          Every write follows the read of its place       bounded
``f_rd_in_hi``, ``f_wr_in_hi``             No access outside the half-iteration            bounded
``f_rd_place``, ``f_wr_place``             D1 lanes and rows follow the step               bounded
``f_rd_step_once``, ``f_wr_step_once``     Every step is read once and written once        bounded
``f_wr_step_paired``                       A step is written where it was read             bounded
``f_close_complete``                       At the close every position and step has        bounded
                                           been read and written
=========================================  ==============================================  ===================

The following table lists the tasks. The D2 tasks start the job and announce
the half-iteration as early as allowed, and their depths cover job setup, the
whole half-iteration and its closing check (K = 64 runs on N = 2).
``free_pdr`` keeps only the three unbounded properties and allows any start
and announcement delays and K of 40 to 64. The other properties closed
neither by pdr nor by induction within 20 minutes on ``d2_k40``.

==================  ===============  ===============================  ==========
Task                Engine           Result                           Run time
==================  ===============  ===============================  ==========
``addr d2_k40``     smtbmc yices     every property, bounded, 132     8 min
``addr d2_k48``     smtbmc yices     every property, bounded, 144     15 min
``addr d2_k56``     smtbmc yices     every property, bounded, 156     13 min
``addr d2_k64``     smtbmc yices     every property, bounded, 120     18 min
``addr free_pdr``   abc pdr          three properties, unbounded      10 s
==================  ===============  ===============================  ==========

The four D2 tasks ran in parallel.

5.2 Ordering
------------

The ordering harness holds ``dzg_iterctl`` and ``dzg_egress`` with the
decode core cut out. The scheduler events are cut points, so a job spends any
number of cycles between its start and its landing, and its done follows
after the real delay of iterctl. Hard-bit writes, QPP and tail readiness and
the CRC verdict are free inputs, and the hard-bit content and the CRC
remainder are cut. Decoded jobs have K of 40 or 128 and one iteration.
Rejected jobs carry any K and any header error code. A scoreboard of the
accepted descriptors gives the tag, K, error code, CRC selection and beat
count that each job must leave with. The following table lists the
properties.

=====================  ========================================================
Property               Meaning
=====================  ========================================================
``f_status_known``     A status beat leaves only while a job is pending
``f_status_tag``       Its tag is that of the oldest pending job
``f_status_fields``    K, error code and CRC flags match that job, a decoded
                       job's halves lie from 1 to twice its iteration limit,
                       and the reserved bits and ``aborted`` are zero
``f_status_beats``     It follows exactly (K - F) / 64 hard-bit beats,
                       rounded up, of its job
``f_data_known``       A hard-bit beat leaves only while a job is pending
``f_data_count``       No job sends more hard-bit beats than its count
``f_last_user``        ``tlast`` equals ``tuser``
``f_inflight``         The four-entry scoreboard never overflows
``f_hold``             A beat that is not accepted is held unchanged
``f_claim``            A job claims a hard-bit half only when one is free
``f_done_half``        Each done names the half that its job claimed, in
                       claim order
``f_done_spacing``     No job ends while the done of the job ahead is
                       delayed (assumed in the proof)
``f_progress``         A pending job's status beat leaves within 500 ready
                       cycles
=====================  ========================================================

Twelve auxiliary invariants (``f_inv_*``) make the properties inductive. They
tie each owned hard-bit half to the scoreboard slot of its job and to exactly
one position in iterctl or egress, keep the older of two jobs ahead of the
younger, and count every job's hard-bit beats as accepted, queued in the
output FIFO or still to come from the walk. They hold from reset on, are
proved with the properties and run in simulation as well. They name internal
registers of ``dzg_iterctl``, ``dzg_egress`` and ``dzg_egress_out``, so a
change to those units must be carried into them.

The proof assumes ``f_done_spacing``, which depends on the real scheduler,
and leaves out ``f_progress``, which needs its timing. Both are checked in
simulation only. The following table lists the tasks.

==================  ================  =====================================  ==========
Task                Engine            Result                                 Run time
==================  ================  =====================================  ==========
``order prove``     smtbmc bitwuzla   unbounded (1-induction), every         40 s
                                      property and invariant above
``order cover``     smtbmc bitwuzla   three status beats, the third from a   2 min
                                      decoded job with two hard-bit beats,
                                      reached at step 32
==================  ================  =====================================  ==========

The cover task cuts the done delay of iterctl to 2 cycles, so that decoded
jobs reach egress within a shallow depth, and shows that the assumptions of
the proof leave whole jobs reachable.

6. Mutants
==========

Thirty one-line faults were drawn with ``shuf`` under a fixed seed by
``dv/mutants/draw.py``, 15 in control logic and 15 in the datapath, across
nine units, and recorded in ``dv/mutants/mutants.csv`` with the test expected
to catch each before any was run. These are deliberate test bugs. ``make
mutants`` applies each one to a copy of the tree and runs its test. A build
error or a wall-clock time-out is not a kill, while a testbench cycle
watchdog or a checker assertion is. One row left the table when its line was
rewritten, and the first datapath row of a second draw took its place.
Twenty-six are killed, two are proved
equivalent with eqy (``make mutants-equiv``), and two are waived with their
reasons in the table: a bubble after every output beat that no requirement
measures, and a beat count that differs only for K values the header check
rejects.

7. Gate-level simulation
========================

``make gls`` synthesizes the 8-worker build and runs one top-level test on
the netlist, with the ASAP7 RVT cell models and the macro models of
``dv/macros``. Timing is off, and no flop or memory is given a start value,
so the netlist leaves reset from unknown state. The shell
``dv/gls/dzg_tdec.sv`` takes the name and ports of ``dzg_tdec``, so the
top-level testbench, its checkers and the model run unchanged at NW = 8. The
shell moves every output 100 ps after the clock edge, because the cell
models have no delay and the testbench must sample the value before the
edge, as it does with the RTL.

The test ``gls_mix`` of ``dv/gls/tests.txt`` sends two K = 40 jobs with
fillers, a K = 1,024 job that stops early on its CRC, a K = 6,144 job at two
iterations and a third K = 40 job with fillers, with input gaps of 10% and the
output ready 40% of cycles. Every output beat and the closing register
reads are compared with the model. The half-iteration checker is held idle,
because the nets it reads are flattened away, so half-iteration length is
checked on the RTL only.

``dzg_gls_reset_checker`` samples the control outputs in the middle of every
cycle from the first assertion of ``aresetn``. The following table lists its
checks, which fail on X or Z.

=================================  ==========================================  ==============
Phase                              Outputs                                     Rule
=================================  ==========================================  ==============
``aresetn`` low, and the two       ``s_axis_tready``, ``m_axis_tvalid``,       known and low
cycles after it rises              ``s_axil_awready``, ``s_axil_wready``,
                                   ``s_axil_arready``, ``s_axil_bvalid``,
                                   ``s_axil_rvalid``
From the first cycle after the     the seven above, ``m_axis_tlast`` and       known
reset synchronizer releases        ``m_axis_tuser``
=================================  ==========================================  ==============

The run fails on a mismatch, a checker error, a watchdog, a checker phase
that never ran, or a missing netlist. It runs outside CI.

8. Sign-off runs
================

Sign-off runs on the 8-worker build outside the per-landing CI, and is
repeated on the final RTL. Each target exits non-zero when its result is not
a clean pass, and a check that cannot run counts as a failure.
The command lines and the tools behind them are described in the tools
README.

``make synth-nw8`` synthesizes the 8-worker build with every unit kept as a
module with the ports of its RTL. It fails when the clock is missed by the
layout estimate, or when a memory of the LLR buffer, extrinsic memory, NII
store or alpha LIFO is not built from macros.

``make pnr-nw8`` places and routes that netlist at the slow (WC) and fast
(BC) corners with the unit modules and their ports kept. It starts again from
the netlist when the netlist, the layout settings or the constraints change.

``make pnr-timing`` times the routed design at both corners on extracted
wires, with the separate minimum and maximum port delays of the constraints.
It fails on any router DRC violation, unrouted net or open wire, and on
negative setup or hold slack at either corner. It also writes the routed
netlist for the equivalence check.

Each of these targets first runs the ones before it, so ``make equiv`` alone
synthesizes, lays out and times the build. ``make pnr`` runs ``make equiv``
and ``make gls`` of this block and the same runs of the LDPC and polar
decoders, and fails at the first check that is not met.

``make equiv`` proves the routed netlist equal to the RTL with one
equivalence job for each unit and parameter set and one for the top's own
logic, with the memory macros compared at their pins. Every job has a
wall-clock budget, and a job that ends without a proof, including one that
runs out of time, fails the target. A unit missing from the netlist, or a
netlist module that no job covers, also fails it.

9. Release 1.0
==============

Release 1.0 was verified on its own RTL with the runs in the following
table. Their figures are in the README.

==========================  ===================================================
Run                         Scope
==========================  ===================================================
``make ci``                 Lint, model self-checks, unit and top-level tests,
                            elaboration, coverage, ``formal-ci`` and mutants,
                            on a clean clone
``make sweep``              Half-iteration length at every legal K
``make accuracy``           The accuracy target on five seed sets, 400 blocks
                            per point
``make formal``             Every addressing and ordering task of section 5
``make synth-nw32``         Synthesis and timing at 32 workers
``make synth-nw8``          Synthesis and timing at 8 workers
``make pnr-timing``         Layout at 8 workers (``make pnr-nw8``), both
                            corners
``make equiv``              The routed 8-worker netlist against the RTL
``make gls``                The synthesized 8-worker netlist, from unknown state
==========================  ===================================================

The 32-worker build is not laid out, because the layout is specified at eight
workers, and it has no equivalence check. The routed netlist is not
simulated.
