==========================================
Dziggetai-TDEC LDPC decoder verification
==========================================

The LDPC decoder is verified against one transaction-level reference model,
written in NumPy from the interface specification by engineers who did not
read the RTL. A job goes in, and the model returns the hard bits, the number
of iterations run, the converged bit, the CRC verdict and the error code. The
model, the NR LDPC encoder and the AWGN channel generate every test input at
test time from fixed seeds. Where the model and the RTL disagree, the
specification decides which one is fixed.

1. Reference model
==================

The following table lists the model files in ``dv/ldpc/model``.

======================  ===========================================================
File                    Content
======================  ===========================================================
``nr_ldpc.py``          Base graphs from the project's data file with their
                        structural check, lifting sets, encoder for both graphs,
                        CRC24A, CRC24B and CRC16, BPSK over AWGN and LLR
                        quantization
``ldpc_model.py``       Header fields and error rules, input and output beats,
                        the bit-exact layered decoder with the stop test, and the
                        transaction model of a stream of jobs
``ldpc_float.py``       Floating-point offset-normalized min-sum and layered
                        sum-product decoders on the same schedule
``ldpc_vectors.py``     Jobs and their input and expected output beats, written as
                        the files the testbench reads
``accuracy.py``         Block error rate study of the fixed-point model against
                        both floating-point decoders (``make ldpc-accuracy``)
``test_ldpc_model.py``  Self-checks, run by ``make ldpc-test-model``
======================  ===========================================================

The base graphs are typed from 3GPP TS 38.212, Tables 5.3.2-2 and 5.3.2-3,
into ``dv/tests/fixtures/nr_ldpc_base_graphs.txt``. The check fails unless it
finds 316 and 197 entries, the row degrees, the dual-diagonal core and the
identity extension columns. The self-checks encode one Z of every set on both
graphs and test every check of the lifted matrix, compare the CRCs with their
known check values, exercise every header rule, decode noiseless blocks, test
both halves of the stop test against a check-at-a-time scalar decoder, and
compare the fixed-point and floating-point decoders at high SNR. The graph
table generator also runs with ``--check``, which fails when the committed
RTL table differs from what the data file and the search give.

2. Testbenches
==============

All testbenches are module-based SystemVerilog with tasks and bus-functional
models, and print one verdict line. ``dv/run_tests.py`` runs the lists
``dv/tests/ldpc_units.txt`` and ``dv/tests/ldpc_tests.txt``. A test listed in
``dv/tests/ldpc_known_issues.txt`` fails on a known design fault, is reported
on every run and does not fail the run. It holds ``input_rate_sizes``
(section 2.2).

2.1 Unit testbenches
--------------------

The following table lists the unit testbenches. Each takes its expected
values from a reference written from the specification, never from the
design.

==============  ======================================  ==========================================
Unit            Testbench                               Expected values
==============  ======================================  ==========================================
shift           ``dv/ldpc/shift/tb_dzg_ldpc_shift.sv``  Rotation loop in the testbench, every Z and
                                                        delta at 8 and 12 lanes, random at 384 lanes
                                                        of 8 bits and of 1 bit
cnu             ``dv/ldpc/cnu/tb_dzg_ldpc_cnu.sv``      ``cnu_ref.py``: layered updates of random
                                                        layers, two banks, speculative layers with
                                                        both verdicts, every write at its cycle
ctrl            ``dv/ldpc/ctrl/tb_dzg_ldpc_ctrl.sv``    Rotation and scoreboard model in the
                                                        testbench, hazard rule, deltas, job order,
                                                        and the cycles per block of both targets
graph           ``dv/ldpc/graph/tb_dzg_ldpc_graph.sv``  Every edge of both graphs at all 51 lifting
                                                        sizes, V mod Z in Python
==============  ======================================  ==========================================

2.2 Top-level tests
-------------------

The top-level testbench ``dv/ldpc/tb/tb_dzg_ldpc.sv`` reuses the turbo
decoder's stream source with random gaps, sink with random backpressure,
AXI4-Lite master and port checkers. Its scoreboard compares every output beat
with the model, a cycle watchdog fails a hung run, and the register counters
are checked at the end against the jobs' outcomes. The following table lists
the tests.

==============================  ==========================================================
Test                            Purpose
==============================  ==========================================================
``bg1_z384_m46``                Base graph 1, Z = 384, M = 46, fixed iterations
``bg2_z104_m42``                Base graph 2, Z = 104, M = 42, fixed iterations
``z2_both``                     Z = 2 on both graphs
``sets``                        One Z of every set on both graphs
``m_range``                     M = 4 and the largest M of each graph
``max_filler``                  The largest legal F
``shifts``                      Shifts of 0 and Z - 1 and rotations that wrap
``one_iteration``               One iteration
``packer_edges``                Z of 56 to 128, on both sides of the 64-bit beat
``gaps_backpressure``           Input gaps 50%, output ready 30%
``accuracy40``                  20 blocks of each accuracy point at its 10% crossing
``early_stop``                  Stops at iteration 2 or later followed at once by another
                                job, a codeword converging in iteration 1, a one-iteration
                                job not converged with its CRC passing, a job that never
                                converges
``overlap``                     Back-to-back jobs alternating graph, Z, alpha and beta with
                                early stop on
``throughput``                  Base graph 1, Z = 384, M = 46, eight iterations, back to
                                back, output ready 50%, at most 4,000 cycles per block
``throughput_m4``               The same at M = 4, at most 1,000 cycles per block
``input_rate``                  Accepted input beats per cycle at Z = 384, at least 990 per
                                mille per job
``input_rate_sizes``            The same at every lifting size from 16 up on both graphs,
                                two pairs of M = 4 jobs of one iteration per size, each
                                pair loaded back to back into two free banks
``bad_headers``                 Every header error code and both length errors among good
                                jobs
``alt_stall``                   Alternating large and small jobs with the output held
                                until the input is refused
``regs_access``                 Register access types, SLVERR, W1C, clear_counters, under
                                traffic
``axil_overlap``                Overlapping register writes and reads with held and
                                random responses, reads around each write taking effect
``hard_reset``                  Block reset in decoding, an input packet and an output
                                packet, each followed by an access on every port, taken
                                at the first edge the reset rule allows
``soft_reset_input``            Soft reset inside an input packet
``soft_reset_output``           Soft reset inside an output packet
``soft_reset_decode``           Soft reset while decoding
``soft_reset_header_edge``      Soft resets of the idle block with one header offered
                                from 6 cycles before to 6 cycles after the CTRL write,
                                one of them taken at the edge after which
                                ``s_axil_bvalid`` is high
``soft_reset_status_edge``      80 pairs of a one-iteration job of base graph 2, Z = 2,
                                M = 4 and a rejected job right behind it, output ready
                                30%, each pair cut by a soft reset written 0 to 7
                                cycles after the first output beat of the decoded job.
                                At least one pair must have the decoded job's status
                                beat taken and the rejected job's loaded at the edge
                                after which ``s_axil_bvalid`` is high.
``soft_reset_isolation``        32 soft resets at random places in busy traffic, each
                                held a random time, output ready 50%, with the
                                datapath reset checks
``soft_reset_isolation_stall``  The same with output ready 20%
``mixed``                       Random mix of graphs, sizes, modes and CRCs
``mixed_out_stall``             The mix with the output mostly stalled
``mixed_in_starve``             The mix with the input mostly idle
``*_random``                    Two tests repeated from a random initial state
``ldpc_sweep``                  Cycles per block for every M of both graphs
                                (``make ldpc-sweep``)
==============================  ==========================================================

Soft resets end with the job counters read at rest and the datapath reset
checks of the isolation tests, as in the Dziggetai-TDEC verification plan,
section 2.2. A status beat valid on the output when the soft reset takes
effect counts as sent, so the rejected job of ``soft_reset_status_edge`` must
be counted once, in JOBS_OUT.

The input rate of a job is the number of its beats taken divided by the
number of cycles in which one of its beats was offered while a bank was free.
The testbench keeps its own count of free banks: a good header takes one, and
the bank-free event of egress, read by name, gives one back from the next
cycle. A header that waits for a bank is therefore not counted against the
rate. With +LOAD_GROUP=2 the source offers the jobs two at a time, each pair
once every earlier job has sent its status beat. The rate is printed per job
with its graph and Z, and the lowest per graph. In ``make ldpc-test-top``,
``input_rate_sizes`` reads 1000.0 per mille at every size from 16 to 384 on
both graphs. The cycles after the block reset before the edge at which the
input port can first take a beat (interface specification, section 7.4) are
not counted.

2.3 In-flight limits
--------------------

ctrl holds an edge when 64 edges are issued and not written, and holds a
layer's last edge when three layers are in flight (LDPC decoder
architecture, section 3.3). The control unit's testbench reaches both limits
with a check-node model that delays writes. No legal traffic reaches either
limit at the top level, for the reasons below, so no top-level test requires
a hold. The top-level testbench reads the issue stage's hold flags
and counts by name and prints in every test the peak number of edges in
flight, the cycles held at each limit and the closest approach to the layer
limit (``INFLIGHT`` line).

The argument uses the rules of that section with the read-to-write latency
P = 6: a layer whose last edge issues in cycle t writes first in cycle t + P
at the earliest, its writes follow in consecutive cycles in issue order, and
they start only after the previous layer's last write. An edge counts as in
flight from the cycle after its issue through its write, and a layer from the
cycle after its last issue through its last write.

*Edge limit.* Once a layer's writes start, one edge is written per cycle and
at most one issued, so the count of edges in flight rises only in cycles
without a write. When writes resume after such a gap, in cycle t + P of a
layer of degree d, every earlier layer is written, and at most P - 1 later
edges have issued. At most d + P - 1 edges are therefore in flight: 24 on
base graph 1 (d = 19) and 15 on base graph 2 (d = 10). A job in the other
bank changes nothing, because the bound depends only on the write order, and
layer 1 of the next iteration is not issued while the speculative layer
waits for the verdict. The measured peak is 24 in ``make ldpc-test-top``,
``early_stop`` and ``overlap`` included, and in ``make ldpc-sweep``.

*Layer limit.* Let H be the layer whose last edge is due in cycle T, and A, B
and C the three layers issued before it, all of which must be in flight for a
hold. B and C have written nothing while A is in flight, so in one bank no
edge of C or H may read a column of B, and no edge of H a column of C: rows
B, C and H must share no column. On base graph 1 no three consecutive rows
are disjoint in this way, and on both graphs no row is disjoint from row 0,
which rules out the iteration boundary and the speculative layer. Two cases
are left: on base graph 2 the disjoint triples that start at rows 29, 31, 33,
35, 36, 37 and 38, and a job boundary where the last two rows of one job are
disjoint and H is row 0 of the next job in the other bank.

Timing rules out both. H's last edge issues at T >= t_A + d_B + d_C + d_H,
with t_A the last issue of A and d the degrees, and A is in flight only while
T <= e_A, its last write. The lag e - t of a layer is at most P - 1 + d when
its writes follow a gap, at most the larger of P - 1 + d and the previous
lag when the previous row is disjoint from it, and at most the larger of
P - 1 + d and d_prev + d - 2 when the previous row shares a column with it.
The following table gives the bound for every remaining case.

=====================  ==========  =====================  ====================
Case                   Rows of A   Lag of A at P = 6      d_B + d_C + d_H
=====================  ==========  =====================  ====================
BG2 triples            28 to 37    10 (rows 20 to 40      11 or more
                                   of degree 5 at most,
                                   rows 19 and 20 share)
BG2 job end, M >= 22   19 to 39    10                     15 or more
BG2 job end, M 13, 19  10, 16      10                     17
BG1 job end, M >= 22   19 to 43    11 (degree 6 at        17 or more
                                   most from row 20)
BG1 job end, M 18, 19  15, 16      12                     20
=====================  ==========  =====================  ====================

The closest approach measured is 2 cycles, on base graph 2 between rows 30
and 33 (``make ldpc-sweep``, which runs every M of both graphs, and the
``mixed`` tests of ``make ldpc-test-top``).

At P = 7 every lag bound grows by one at most. The edge bound becomes 25 and the job
boundaries keep a margin of 4 cycles or more. The base graph 2 triples,
however, are no longer excluded by the arithmetic (a lag of 11 against a
degree sum of 11), and whether the limit is then reached depends on the edge
order of the graph table. The ``INFLIGHT`` line of ``make ldpc-sweep`` shows
the outcome after such a change: any cycle held at the layer limit means the
limit is reachable, and a top-level test on base graph 2 with M of 32 or more
should then require it.

3. Assertions
=============

Concurrent assertions sit in checker modules bound to the units
(``dv/ldpc/checkers``) and to the ports. The following table lists the main
properties of each checker.

==============  ==============================================================
Checker         Properties
==============  ==============================================================
ingress         Stream rules, no accept in reset or for two cycles after it,
                descriptor queue bounds, every column of a job but the two
                punctured ones written once before its descriptor, loads only
                into free banks
appmem          At most one reader and one writer per bank and cycle, no read
                of a row written in the same cycle, read data against a shadow
                copy of both banks whose punctured columns read as zero until
                cnu writes them, no egress read of such a column
graph           Shift below Z and equal to V mod Z, degrees, fixed latency
ctrl            No issue of a column with a pending write, scoreboards empty at
                job start, each edge issued and written or dropped once per
                iteration, in-flight limits, job order and tags to egress
shift           Range of Z and delta, latency, the rotated word
cnu             V2C FIFO never overflows or underflows, record queue bound,
                one write event per edge in issue order, verdict only for a
                waiting speculative layer
egress          Output held until accepted, one status beat per job in order,
                banks freed once and in order, readout below kb
regs            Handshakes, SLVERR offsets, W1C and clear rules, no header
                accepted in reset
==============  ==============================================================

A unit checker starts its checks after a reset that it has seen, and its
shadow queues and counts are cleared by that reset. Under a random initial
state the datapath reset can read high at the first clock edge, before its
synchronizer has cleared.

4. Coverage
===========

``make ldpc-coverage`` builds the unit testbenches and the top-level
testbench in Verilator with line and branch coverage and runs every test of
both lists except the sweep, all at Z_MAX = 384. It counts the LDPC decoder's
own RTL files, not the turbo decoder's leaves. The cover points of this plan
are in ``dv/coverage/dzg_ldpc_cover.sv``: every header error code and both
length errors, the aborted status, both graphs and every CRC, Z below 16, at
or above 64 and at Z_MAX, early stop in the first iteration and later, the
speculative layer committed and dropped, two banks in flight, scoreboard
stalls, the layer and edge limits, descriptors waiting, the output held in a
soft reset and both hard-bit halves full. Exclusions are listed with their
reasons in ``dv/coverage/ldpc_exclusions.txt``. The run fails below 90% of
lines or branches or with a cover point not hit.

A verdict that arrives before the speculative layer's first edge issues is
not a cover point of the top level, because the last write of an iteration
releases that edge no later than the verdict is registered. The checker's
cover point ``c_verdict_first`` is hit by the ctrl unit test
``ctrl_verdict_first`` (section 5).

5. Formal
=========

``dv/ldpc/formal`` holds two SymbiYosys harnesses at Z_MAX = 4. The control
harness wraps dzg_ldpc_ctrl with an abstract graph (or the real table) and an
abstract check-node unit that returns write and layer events in issue order,
each at least 4 cycles after its layer's last edge left E2 and with any stall
after that, so no control property depends on the pipeline latency. Its
properties are the scoreboard rule, empty scoreboards at job start, each edge
issued and written or dropped once per iteration, the in-flight limits, the
early APP read and record tag, and job order with tags. The check-node
harness drives the whole dzg_ldpc_cnu from an abstract issuer within the
control unit's limits and checks that the V2C FIFO never overflows or
underflows, the record queue and write buffer bounds, and the path of one
chosen edge from E2 to its write event. The following table lists the tasks.

=========================  ====================  =====  ==========================================
Task                       Engine                Depth  Scope
=========================  ====================  =====  ==========================================
ctrl ``abs_ci``            smtbmc bitwuzla       12     Every property, in ``make ldpc-formal-ci``
ctrl ``ci_*_prove``        smtbmc bitwuzla       1      Five inductions at the sizes of ``abs_ci``,
                                                        in ``make ldpc-formal-ci``
cnu ``bmc_ci``             smtbmc bitwuzla       14     Every property, in ``make ldpc-formal-ci``
cnu ``prove``              smtbmc bitwuzla       1      FIFO, queue and order properties,
                                                        unbounded, in ``make ldpc-formal-ci``
ctrl ``abs_*_prove``       smtbmc bitwuzla       1      Five inductions at every size, in
                                                        ``make ldpc-formal``
ctrl ``abs_deep``          abc bmc3              33     The properties left bounded, one whole job,
                                                        in ``make ldpc-formal``
ctrl ``real_ci``           smtbmc bitwuzla       10     The real graph table, in ``make ldpc-formal``
cnu ``prove_spec``         smtbmc bitwuzla       1      Every property but the record read,
                                                        unbounded, in ``make ldpc-formal``
cnu ``bmc_job``            smtbmc bitwuzla       34     The record read against a pending write,
                                                        in ``make ldpc-formal``
cnu ``job_cover``          smtbmc bitwuzla       40     Covers: the eighth layer event at step 33,
                                                        in ``make ldpc-formal``
ctrl ``abs_cover``         smtbmc yices          33     Covers: a whole good job reaches egress at
                                                        step 32
=========================  ====================  =====  ==========================================

5.1 Control proofs
------------------

The ``abs_*_prove`` tasks run at every M up to 46, max_iter up to 31 and
degree from 3 to 19, the ``ci_*_prove`` tasks at M up to 4, max_iter up to 2
and degree up to 4. Both have 64 edges in the abstract check-node unit, so
the edge limit and not the harness bounds the edges in flight. Each task
closes by 1-induction with helper invariants that are assertions of the
harness, and a later task takes the properties of an earlier one as proved.
Each group of the following table is proved by ``abs_<group>_prove`` and by
``ci_<group>_prove``. The table gives the helper invariants of each group.

==================  ============================================================
Group               Helper invariants
==================  ============================================================
``sb``              One watched column, free but fixed over the trace, stands for
                    every column. Its pending bit is set exactly when one edge at
                    E1, at E2 or in the check-node unit holds it, and a harness
                    bit tells whether that edge is the last of its layer
``count``           Each bank's edges and layers out equal the count of its
                    pending and last-edge bits, summed by a balanced adder tree
``order``           The job order queue equals the harness copy of every accepted
                    descriptor
``job``             A bank has edges between the request sequencer and the head
                    only while its slot waits or runs, its oldest edge opens the
                    job and nothing follows its last
``edge``            Every edge from the request sequencer to E2 carries its
                    iteration in a harness copy. Adjacent edges of a bank follow
                    the job's order, a new job opens at its first edge after a
                    job end or a stop, the oldest edge is the one the E2 sequence
                    expects, the issue mode and the speculative marks match the
                    position after the last issued edge, and one speculative
                    layer is alive from its issue to its verdict pulse
==================  ============================================================

The following table gives the result of each property of the control
harness.

=============================  ===================================  ======================
Properties                     Rule                                 Result
=============================  ===================================  ======================
``f_issue_not_pending``,       No read of a pending column, no      Unbounded
``f_write_was_pending``,       write of a free one, pending set by  (``sb``, ``count``)
``f_issue_sets_pending``,      the issue and cleared by the write,
``f_write_clears_pending``,    one pending bit per edge in flight
``f_pending_count``
``f_early_read``,              The APP read requested a cycle       Unbounded
``f_early_read_free``,         ahead of the issue, on a free        (``count``)
``f_early_tag``                column, and the early record tag
``f_edges_limit``,             At most 64 edges and 3 layers in     Unbounded
``f_layers_limit``,            flight, per-bank counts add up, no   (``sb``, ``count``)
``f_edges_per_bank``,          issue at the edge limit
``f_layers_per_bank``,
``f_edges_full_holds``
``f_start_empty``,             Scoreboard and counts of a bank      Unbounded
``f_accept_free``,             empty at accept, job start and job   (``job``)
``f_good_job_drained``,        end, job end held until taken
``f_egress_hold``
``f_egress_order``,            Jobs and tags to egress in accept    Unbounded
``f_shadow_room``,             order, no fields on rejected jobs,   (``order``)
``f_rejected_fields``,         busy while a job is held
``f_busy``
``f_edge_order``,              Each layer's edges once per          Unbounded
``f_edge_last``,               iteration in order, first and last   (``edge``)
``f_iterations_bounded``,      flags, at most max_iter iterations,
``f_job_whole_layers``,        whole layers, nothing after a stop
``f_after_stop``
``f_spec_layer0``,             Speculative layer 0 only, whole,     Unbounded
``f_spec_whole_layer``,        one at a time, and one verdict       (``edge``)
``f_one_spec_layer``,          pulse for it after its last edge
``f_verdict_for_spec``,
``f_verdict_after_layer``
``f_good_iterations``          Iterations of a good job from 1 to   Bounded, 33 steps
                               max_iter                             (``abs_deep``)
=============================  ===================================  ======================

``f_good_iterations`` needs the verdict count of a bank tied to the
iterations issued, and no such invariant is written yet. Depth 33 carries one
whole job, which reaches egress at step 32 at the earliest. ``f_flight_room``
is proved with 64 entries and is checked by ``abs_deep`` for the 16 entries
of the bounded tasks.

The order of a stop verdict ahead of the speculative layer's first edge
(``c_verdict_first``) is left out of the cover task. While write and layer
events keep issue order, the last write of an iteration leaves the bank's
scoreboard empty and the edge FIFO holds the speculative layer's first edge
by then, so that edge issues no later than the verdict. The unit test
``ctrl_verdict_first`` reaches the order with a check-node model that sends
the layer event of an iteration's last layer ahead of its writes.

Every property is also a concurrent assertion in the checkers run in
simulation, and the ctrl checker repeats the cheap helper invariants.

5.2 Check-node proofs
---------------------

In the check-node harness every property but one is proved unbounded by
one-step induction. The helper invariants count edges and layers stage by
stage, mark the FIFO rows that hold last edges against the records waiting at
U0, follow the chosen edge through every stage, and hold the lane group
copies of the E3 tag, the U1 tag and the FIFO pointers equal to their
sources. ``prove`` covers the FIFO, record queue, event and write order
properties in about one minute. ``prove_spec`` adds the single verdict and
the write buffer bound, with helpers that number the layers in flight, tie
the spec flag of every edge and record to the live speculative layers and a
kept verdict to a layer still ahead of U0, and hold a buffered record clear
of the next load. It takes about six minutes. The tag FIFO is mapped to
flops for both, because the solver does not close them on an array.

The record read against a pending write is not proved unbounded. It is
checked to depth 34. The eighth layer event is reached at step 33 at the
earliest, so this depth carries two iterations of the smallest graph (four
layers of three edges) from the first issue to the last write event.

6. Mutants
==========

``dv/mutants/ldpc_mutants.csv`` holds 30 deliberate test bugs drawn once with
``dv/mutants/draw.py --block ldpc`` on lines chosen by shuf across the units,
15 in control logic and 15 in the datapath. Each is applied to a copy of the
repository and run against its test by ``make ldpc-mutants``. Tests added for
mutants that the drawn test did not kill are in
``dv/mutants/ldpc_extra_tests.csv`` with their reasons. A waived row carries
its reason in the table.

7. Gate-level simulation and equivalence
========================================

The synthesized Z_MAX = 96 netlist runs one top-level test, ``gls_mix``, in
``make ldpc-gls``. The netlist takes the place of dzg_ldpc inside a shell in
``dv/ldpc/gls``, which delays its outputs by 100 ps because the cell models
have no delay. Every cell starts at X, with no random initial state. The
reset checker of the turbo decoder's gate-level run requires the control
outputs of the reset rule in the interface specification to be low during
reset and for two cycles after it, and every control output to be known from
then on. The unit checkers are not bound, because their nets are gone from
the netlist.

The recipe holds the six jobs below, each checked bit-exact against the
model with its iteration count and status.

====  =====  ===  ===  ========  ====  =====  ==========================================
Job   Graph  Z    M    Max iter  Stop  CRC    Model result
====  =====  ===  ===  ========  ====  =====  ==========================================
1     BG1    96   6    4         on    24A    Stops after 3 iterations
2     BG2    96   8    2         off   16     Runs 2 iterations
3     BG1    52   5    3         off   none   Noiseless, 30 fillers, passes at 2, runs 3
4     BG1    96   46   2         off   24B    Runs 2 iterations on every row
5     BG2    96   42   3         on    16     Does not converge, runs 3
6     BG2    72   10   3         on    24B    Stops after 2 iterations
====  =====  ===  ===  ========  ====  =====  ==========================================

``make ldpc-gls`` passed with 1,117 input beats, 132 output beats and 13
register checks, no mismatch, in 3,504 cycles, the same count as the RTL
gives for this test. The reset checker saw 9 cycles in reset and 3,495 after
release. The testbench's unit probes (the bank count of the rate measurement
and the in-flight monitor) are left out of this run, because the netlist has
no unit names.

``make ldpc-equiv`` proves the routed netlist equal to the RTL of the
Z_MAX = 96 build, and ``make ldpc-equiv-synth`` the synthesized one, with one
job for each unit of the synthesis and one for the top's own logic. A
netlist is proved only against the RTL it was synthesized from, so both are
run again after every change to the RTL. The following table gives the jobs
of ``make ldpc-equiv`` on the routed netlist of the release RTL, run with two
jobs of two threads at once. The layout gives the two reset synchronizers
modules of their own, and each has its own job.

=======================================  ======  ======  =======
Job                                      Cells   Result  Seconds
=======================================  ======  ======  =======
Top                                      2,999   proved  1
dzg_ldpc_appmem                          8,523   proved  1
dzg_ldpc_cnu                             99,551  proved  49
dzg_ldpc_ctrl                            9,686   proved  4
dzg_ldpc_egress (with its rotator)       12,168  proved  2
dzg_ldpc_graph                           4,604   proved  6
dzg_ldpc_ingress                         16,589  proved  3
dzg_ldpc_regs                            2,431   proved  1
dzg_ldpc_shift (96 lanes of 8 bits)      15,448  proved  2
dzg_reset_sync (datapath)                6       proved  1
dzg_reset_sync (hard reset)              6       proved  0
=======================================  ======  ======  =======

The proof takes the memory macros at their pins, leaves the registers free
rather than paired, and lets an unknown value of the RTL take any value. The
reasons, and the steps that cover what is left off, are given in Tools,
section 5.
