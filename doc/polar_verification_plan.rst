===========================================
Dziggetai-TDEC polar decoder verification
===========================================

The polar decoder is verified against one transaction-level reference model,
written in NumPy from the interface specification by engineers who did not
read the RTL. A job goes in, and the model returns the payload bits of the
chosen path, the CRC verdict, the absolute path metric, the rank, the error
code, the output beats and the decode time of the cost table. The model, the
NR UCI encoder and the AWGN channel generate every test input at test time
from fixed seeds. Where the model and the RTL disagree, the specification
decides which one is fixed.

1. Reference model
==================

The following table lists the model files in ``dv/polar/model``.

=======================  ==========================================================
File                     Content
=======================  ==========================================================
``nr_polar.py``          Tables from the project's data file with their checks,
                         derived code parameters, sub-block interleaver,
                         construction, CRC6 and CRC11, PC-bit encoding, polar
                         transform, rate matching and the matching dematcher
``polar_model.py``       Header rules, input and output beats, the bit-exact
                         list decoder of the specification with its decode time,
                         and the transaction model of a stream of jobs
``polar_float.py``       Floating-point decoders: the same algorithm without
                         quantization, and an exact CA-SCL decoder
``polar_vectors.py``     Jobs and their input and expected output beats, written
                         as the files the testbench reads
``accuracy.py``          Accuracy study and width sweep (``make polar-accuracy``),
                         and the blocks of ``accuracy40``
``test_polar_model.py``  Self-checks, run by ``make polar-test-model``
=======================  ==========================================================

Tables 5.3.1.2-1 and 5.4.1.1-1 of 3GPP TS 38.212 are typed into
``dv/tests/fixtures/nr_polar_tables.txt``, and the check fails unless the
sequence is a permutation of 0 to 1,023 and the pattern of 0 to 31. The
self-checks compare the construction with a straightforward implementation of
the standard's rules on a sweep of (A, E) pairs that crosses every rule's
boundary (CRC6 to CRC11, n_PC^wm, 16K = 7E, E = 3N/4, E = N and N - 1,
N = 32 and 1,024, E = 8,192), decode every swept pair noise-free at list sizes
1, 2, 4 and 8, compare the decoder with a scalar list decoder written
separately on noisy, tied and saturating inputs, count the decode time of the
two throughput points by hand, and check every header error. The table
generator of the RTL runs with ``--check`` (``make polar-table``), which fails
when the committed table differs from what the data file gives.

2. Testbenches
==============

All testbenches are module-based SystemVerilog with tasks and bus-functional
models, and print one verdict line. ``dv/run_tests.py`` runs the lists
``dv/tests/polar_units.txt`` and ``dv/tests/polar_tests.txt``. A test listed
in ``dv/tests/polar_known_issues.txt`` fails on a known design fault, is
reported on every run and does not fail the run. The list is empty.

2.1 Unit testbenches
--------------------

The following table lists the unit testbenches. Each takes its expected
values from a reference written from the specification, never from the
design, and runs at several build sizes.

=========  ==================================  ===============================================
Unit       Testbench                           Expected values
=========  ==================================  ===============================================
pe         ``dv/polar/pe/tb_dzg_polar_pe.sv``  ``pe_ref.py``: every slot with a private copy
                                               of every stage, forks copying all of them, on
                                               walks of random trees with rate-0 nodes at
                                               every stage, killed parents and reused slots
list       ``dv/polar/list``                   ``list_ref.py``: list rules of the
                                               specification, ties, every list size, PC and
                                               rate-0 rotations, metrics near the maximum;
                                               every psum update, fork, traceback row, beta
                                               and result record
construct  ``dv/polar/construct``              ``gen_construct_vectors.py``: construction from
                                               the standard's rules on a boundary sweep, every
                                               leaf type and rate-0 flag, construction cycles
                                               at every N
sched      ``dv/polar/sched``                  ``sched_ref.py``: the walk of every issued row,
                                               decode time, token order, buffer frees
ingress    ``dv/polar/ingress``                ``ingress_ref.py``: header checks and derived
                                               parameters on a boundary sweep, forcing of
                                               unsent positions, bank contents through chmem
egress     ``dv/polar/egress``                 Traceback in the testbench, payload and status
                                               beats, soft resets with held beats
regs       ``dv/polar/regs``                   Register map, counters, W1C, clear and read
                                               overlap in the testbench
=========  ==================================  ===============================================

2.2 Top-level tests
-------------------

The top-level testbench ``dv/polar/tb/tb_dzg_polar.sv`` reuses the shared
stream source with random gaps, sink with random backpressure, AXI4-Lite
master and port checkers. Its scoreboard compares every output beat with the
model, a cycle watchdog fails a hung run, and the register counters and error
status are checked at the end against the jobs' outcomes. Every test starts
from a random initial state of the design. The following table lists the
tests.

=========================  =======================================================
Test                       Purpose
=========================  =======================================================
``a501_e1024_l8``          A = 501, E = 1,024 (N = 1,024, CRC11), list 8, noisy
``a19_e64_l8``             A = 19, E = 64 (N = 64, CRC6, three PC bits), list 8
``pc_noise_free``          A = 12 E = 32, A = 19 E = 64 and A = 16 E = 240 at
                           every list size, noise-free
``rate_modes``             Repetition, puncturing on both sides of E = 3N/4,
                           shortening
``code_edges``             A = 12, 19, 20 and 1,012, N = 32 and 1,024, 16K = 7E,
                           E = N and N - 1, E = 8,192
``pc_wm``                  n_PC^wm of 0 and 1
``lists``                  Every list size
``all_zero``               All LLRs zero, every candidate tied
``max_llr``                Largest magnitudes on every position
``noise_only``             Noise without a codeword, status metric checked
``crc_rank``               A CRC passing only at rank above 0, and none passing
``held_results``           Jobs with different results held behind a stalled
                           output
``alt_stall``              A = 501 list 8 and A = 12 E = 32 list 1 alternating,
                           output held until the input is refused
``tput_a501``              Cycles per block, A = 501 E = 1,024 list 8, output
                           ready 50% (``tput_a501_ready100``: 100%)
``tput_a19``               The same at A = 19, E = 64 (``tput_a19_ready100``)
``tput_alt``               Cycles per pair of the alternation, output ready 50%
``latency``                One A = 501 job alone, header to status
``input_rate``             Beats taken per cycle with a bank free, every N
``bad_headers``            Every header error, both length errors, two early
                           tlasts in a row
``regs_access``            Register access types, SLVERR, W1C, clear_counters
``axil_overlap``           Overlapping register writes and reads
``hard_reset``             Block reset in decode, an input packet and an output
                           packet, with accesses at the first allowed edge
``soft_reset_input``       Soft reset inside an input packet
``soft_reset_output``      Soft reset inside an output packet
``soft_reset_decode``      Soft reset while decoding
``soft_held_status``       Soft reset with a status-only beat held valid
``soft_held_payload``      Soft reset with a first payload beat held valid
``soft_held_last``         Soft reset with the last status beat held valid
``soft_open_packet``       Soft reset in an open packet with no beat held
``status_backlog``         More than eleven status-only jobs behind a stalled
                           output, then good jobs
``reset_first_edges``      Both resets under traffic with accesses from the
                           first cycle
``reset_mid_construct``    Both resets during a construction
``reset_mid_traceback``    Both resets during a traceback
``a1012_e8192``            A = 1,012 and A = 12 at E = 8,192
``list_sizes_mixed_1`` to  Random mixes of every list size, mode and N on three
``_3``                     seeds
``two_early_tlasts``       Early tlasts in a row, one on a header, and long jobs,
                           each followed by good jobs
``mixed``                  Random mix of sizes, modes and list sizes
``mixed_out_stall``        The mix with the output mostly stalled
``mixed_in_starve``        The mix with the input mostly idle
``accuracy40``             Ten blocks of each accuracy point near its 10% figure
``soft_status_handover``   64 pairs of a decoded job and a job rejected on its
                           header, output ready 30%, each cut by a soft reset
                           written 0 to 7 cycles after the decoded job's first
                           beat. At some commit edges the decoded job's status
                           beat is taken as the rejected job's is loaded, and
                           the test fails unless that happens at least once.
                           Counters at rest after each pair.
``soft_isolation``         24 soft resets under full input and output ready
                           60%, half of them a swept 0 to 5 cycles after an
                           output beat is presented. Port rules at the fall of
                           the datapath reset, counters in each soft reset.
``power_up_121`` to        Block reset alone from 32 random initial states,
``_152``                   then one short job
=========================  =======================================================

The cycles per block of a throughput test are the intervals between status
beats after two warm-up jobs. The input rate of a job is the number of its
beats taken divided by the number of cycles in which one of its beats was
offered while a bank was free.

In ``soft_status_handover`` and ``soft_isolation`` the expected counters come
from the ports. JOBS_IN counts the headers taken, JOBS_OUT the status beats
sent, and JOBS_ABORTED every job whose own status beat was not sent, so a job
closed by an aborted status beat counts in both. Four cycles after the write
response of the soft reset, only the beat then valid and one aborted status
beat may leave until the release. ``soft_isolation`` also watches the
datapath reset ``rst_n`` of the top. At the edge after which it falls,
``s_axis_tready`` must have been low in the cycle before, and no beat may
enter the output register other than one already presented and not taken.

The power-up tests hold ``aresetn`` high at time 0, pull it low before the
first clock edge for five cycles, and turn assertions on at the third edge
after the release.

3. Assertions
=============

Every unit has a checker bound to it in ``dv/polar/checkers``, compiled into
every top-level test. The following table lists what they check.

=========  ====================================================================
Checker    Properties
=========  ====================================================================
top        Output valid and data held while stalled, tlast with tuser, ports
           quiet in reset, ready low before the first allowed edges
ingress    Header take only with a free entry, one load report per good job,
           no write to a bank not freed, every beat written once, no needless
           stall
chmem      Every read lane equals the value last written there
construct  Descriptors in order, map written only while owned, allocation of a
           free map only, construction within N/4 + 16 cycles
sched      Every leaf visited or skipped once in increasing order, K
           information and n_PC PC leaves per job, two idle cycles after an
           information leaf, job end, frees in job order, tokens in order,
           decode time equal to the cost table
pe         Stage pointer names its own copy after a stage operation, pointers
           one-hot, fork copies, no fork in an operation cycle, fields in range
psum       Fields in range, one stage written per update, copy equality
list       Active slots min(2^i, L_job), survivors distinct and a prefix of
           active parents, no commit in an operation cycle, one result per job,
           metrics within N_MAX x LLR_MAX during a job, traceback rows in
           order
egress     Statuses in token order, no traceback buffer read before its record
           or while written, each buffer freed once, output hold
regs       AXI4-Lite channel rules and register behaviour
=========  ====================================================================

A checker starts its checks after a reset that it has seen, because under a
random initial state the datapath reset can read high at the first clock edge,
before its synchronizer has cleared. The path metrics have no reset and are
loaded at job start, so their bound is checked only while a job is in the
list.


4. Coverage
===========

``make polar-coverage`` builds the unit testbenches and the top-level
testbench in Verilator with line and branch coverage of the polar RTL, runs
the lists and reports each file, with the exclusions of
``dv/coverage/polar_exclusions.txt``, each with its reason. The cover points
of the test plan are in ``dv/coverage/dzg_polar_cover.sv``: every list size,
rate-matching mode and code length class, CRC6 with n_PC^wm 0 and 1 and
CRC11, a PC leaf, a candidate tie, a fork that kills a parent and reuses its
slot, rate-0 nodes at stages 1 to 8 (no legal code has one at stage 9), all
map and traceback buffers in use, the token queue full, every error code, a
soft reset in each state and with each held beat, and a path chosen at a rank
above 0.

Verilator 5.052 cannot build every testbench of the block, so the coverage
run differs from the runs of ``make polar-test`` as follows. The bound checkers are left out of
the Verilator builds, because the sched and psum checkers use ``$past`` of a
variable index, which the simulator folds to an unknown, and the options that
avoid it break ``inside`` with enumeration items in the pe and sched checkers.
The sched, pe, egress, ingress and regs unit testbenches are skipped, each
with its reason printed in every run. The checkers and the skipped
testbenches run in every run of ``make polar-test``.

5. Formal proofs
================

``make polar-formal-ci`` runs the harness properties in simulation and every
induction below, and ``make polar-formal`` adds the longer runs. Every proof
builds the RTL at N_MAX = 32 and P = 4, and every property is also written as
concurrent SVA and run in simulation by the harness
``dv/polar/formal/tb_polar_formal_sva.sv``, which drives every harness at
random for 20,000 cycles. The following table lists the proofs.

=================  =============================================  ==========================
Proof              Properties                                     Result
=================  =============================================  ==========================
``order.sby``      sched and egress: status beats in job order    Unbounded (1-induction),
                   with their tags, codes, list sizes and result  L_MAX = 2 and 4
                   records, one payload beat per decoded job,
                   traceback buffers not written while egress
                   holds them
``walk.sby``       sched: every leaf visited or skipped once in   Unbounded (1-induction),
                   increasing order, rate-0 operations exactly    L_MAX = 2
                   at all-frozen nodes, two idle cycles after an
                   information leaf, K and n_PC leaves per job,
                   decode time of the cost table, banks, maps
                   and traceback buffers in job order
``ptr.sby``        pe pointer table: one-hot pointers, own copy   Unbounded (1-induction),
                   after a stage operation, equal to a reference  L_MAX = 2 and 4
                   of the slot that wrote each copy
``list.sby``       list: active slots min(2^i, L_job), distinct   Unbounded (1-induction),
                   survivors with active parents, survivor        L_MAX = 2 in CI, 4 in
                   metrics, survivor set equal to a reference     ``make polar-formal``
                   ranking
``packer.sby``     Output beat held until taken, no source beat   Unbounded (1-induction
                   during a flush, an open packet closed          and PDR)
``bank.sby``       ingress: channel-bank writes only to the       Bounded, depth 24 (several
                   loading job's bank, never to a bank a loaded   whole jobs of N = 32)
                   job still holds
``construct.sby``  construct: a map written only while it is      Unbounded (1-induction),
                   built, never while sched owns it, allocated    L_MAX = 2
                   again only after its free, round robin in job
                   order, descriptors in order
``release.sby``    sched and egress with the output ready: a      Unbounded (1-induction),
                   traceback buffer freed K + 2 cycles after its  L_MAX = 2
                   trace starts, a payload half ceil(A/64)
                   cycles after its first payload beat
``decode_free``    sched: the bank and map of a decoded job       Unbounded (1-induction),
``.sby``           freed no later than D cycles after its decode  L_MAX = 2, in
                   starts                                         ``make polar-formal`` only
=================  =============================================  ==========================

6. Mutants
==========

``dv/mutants/polar_mutants.csv`` holds 30 deliberate test bugs, 15 in control
logic and 15 in the datapath, drawn once by
``python3 dv/mutants/draw.py --block polar --seed dziggetai-polar-mutants-1``
across the units and committed before any run. ``make polar-mutants``
applies each to a copy of the RTL and runs the test named in its row, and the
table records each outcome. The first run left six survivors. Three were
killed by checks added to the bound checkers, which require construct to take
a descriptor and sched to start a job or pass a status-only job in the first
cycle it can (M03, M26, M27). Two were proved equivalent from reset with the
proofs of ``dv/mutants/proofs.txt`` (M11, M22). One is waived as equivalent
with its reason in the table (M23), and the sched checker asserts the premise
of that reason in every cycle of every test.

7. Gate-level simulation and equivalence
========================================

The synthesized L_MAX = 4 netlist runs one top-level test, ``gls_mix``, in
``make polar-gls``. The netlist takes the place of dzg_polar inside a shell
in ``dv/polar/gls``, which delays its outputs by 100 ps because the cell
models have no delay. Every cell starts at X, with no random initial state.
The reset checker of the other two blocks' gate-level runs requires the
control outputs of the reset rule in the interface specification to be low
during reset and for two cycles after it, and every control output to be
known from then on. The unit checkers are not bound, because their nets are
gone from the netlist. The testbench reads no net inside the netlist, and
the soft-reset isolation sweep, which needs the datapath reset net, ends
with a failure if it is asked for in this build.

The recipe holds 17 jobs. Fourteen decode, with lists of 1, 2 and 4, and
three are rejected. Every output beat, the status beats of the rejected
jobs included, is checked bit-exact against the model, so each decoded job
is checked with its rank, metric and CRC verdict. The jobs cover the items
in the following table.

==========================  =================================================
Item                        Jobs
==========================  =================================================
CRC6 with PC bits, CRC11    A = 19 E = 64 (n_PC^wm = 0), A = 16 E = 240
                            (n_PC^wm = 1), A = 30 E = 100, A = 100 E = 256
Rate matching               Repetition (A = 40 E = 700), puncturing,
                            shortening (A = 12 E = 31, A = 200 E = 400)
Code lengths                N = 32 to 1,024, with A = 501 E = 1,024 and
                            A = 1,012 E = 1,023
CRC verdict and rank        A failure on each CRC, a pass on a path of rank
                            above 0
Rejected jobs               A list of 8, above L_MAX, a tlast one beat early
                            and a missing tlast
Registers                   Reset values, reserved and unmapped offsets,
                            CONFIG and STATUS while a job decodes, error
                            status and counters cleared at the end
==========================  =================================================

``make polar-gls`` passed with 311 input beats, 57 output beats and 38
register checks, no mismatch, in 11,357 cycles, the same count as the RTL
of the L_MAX = 4 build gives for this test. The reset checker saw 9 cycles
in reset and 11,348 after release. Copies of the netlist with one output
inverter changed to a buffer, one inverter of the list unit changed, and the
reset of the ``s_axil_bvalid`` flop tied off each failed the test.

``make polar-equiv`` proves the routed netlist equal to the RTL of the
L_MAX = 4 build, and ``make polar-equiv-synth`` the synthesized one, with
one job for each unit but pe, one for the top's own logic and one for the
whole block. The whole-block job reads the stages that synthesis wrote as
hints, and it covers pe, whose penalty sums stay open in a job of their
own. It runs with the checker's control rule off, which the other jobs keep
(tools README, section 5). The following table gives the jobs of
``make polar-equiv`` on the routed netlist of the present RTL, run within
``make pnr`` on a clean clone with four jobs of two threads at once. The layout gives the two reset synchronizers
modules of their own, and each has its own job.

=======================================  ========  ======  =======
Job                                      Cells     Result  Seconds
=======================================  ========  ======  =======
top                                      1,693     proved  1
dzg_polar_chmem                          40,037    proved  15
dzg_polar_construct                      46,056    proved  25
dzg_polar_egress                         17,822    proved  4
dzg_polar_ingress                        5,851     proved  8
dzg_polar_list                           3,753     proved  2
dzg_polar_psum                           40,032    proved  9
dzg_polar_regs                           1,930     proved  1
dzg_polar_sched                          955       proved  1
dzg_reset_sync                           10        proved  1
dzg_reset_sync (soft reset copy)         15        proved  1
whole block                              305,540   proved  239
=======================================  ========  ======  =======

Before the top's job is checked, five floating nets that the layout left
on unit inputs, none of them read by its unit, are joined to the outputs
that drive them in the RTL. ``make polar-equiv-synth`` proved the
synthesized netlist with the same jobs. That netlist holds one reset
synchronizer module for both instances, so it has 11 jobs, and the whole
block took 185 s.
