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

==================  ===========================================================
File                Content
==================  ===========================================================
``lte.py``          QPP coefficients for every legal K, LTE encoder with
                    termination, CRC, BPSK over AWGN and LLR quantization
``dzg_model.py``    Bit-exact model of the decoder, vectorized over workers,
                    with the worker-level function used by the SISO testbench
``dzg_float.py``    Floating-point Log-MAP decoder over the whole block, the
                    accuracy reference
``accuracy.py``     Block error rate study of the fixed-point model against
                    the floating-point reference
``vectors.py``      Input and expected output beats of a job list
``test_model.py``   Self-checks, including a scalar loop-by-loop model that
                    the vectorized model must match at every half-iteration
==================  ===========================================================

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
                                                            hard bit and boundary vector
dzg_tail            ``dv/siso/tb_dzg_tail.sv``              tail vectors of the model
dzg_ingress         ``dv/ingress/tb_dzg_ingress.sv``        word image built from the stream mapping
dzg_llrbuf          ``dv/llrbuf/tb_dzg_llrbuf.sv``          LLR of every worker and step
dzg_qpp             ``dv/qpp/tb_qpp.sv``                    Pi(j) computed directly in Python
dzg_sched           ``dv/sched/tb_sched.sv``                step streams from the schedule rules
dzg_iterctl         ``dv/sched/tb_iterctl.sv``              job order, halves and handshakes
dzg_xbar            ``dv/xbar/dzg_xbar_tb.sv``              lane and worker permutations
dzg_extmem          ``dv/xbar/dzg_extmem_tb.sv``            associative-array memory model
RAM wrappers        ``dv/xbar/dzg_ram_tb.sv``               associative-array memory model
dzg_egress          ``dv/egress/tb_egress.sv``              natural-order packing and bit-serial CRC
dzg_regs            ``dv/regs/tb_regs.sv``                  register map and the C header's offsets
==================  ======================================  ========================================

2.2 Top-level tests
-------------------

The top-level testbench ``dv/tb/tb_dzg_tdec.sv`` drives the input through a
source with random gaps, takes the output through a sink with random
backpressure, issues register traffic through an AXI4-Lite master, and
compares every output beat with the model. Protocol checkers are bound to the
three ports, and a cycle watchdog fails a hung run. The following table lists
the tests.

======================  ==========================================================
Test                    Purpose
======================  ==========================================================
``k6144_it1``           K = 6,144 at one iteration, both algorithms
``k6144_it6``           K = 6,144 at six iterations, both algorithms
``workers``             Every worker count, K = 40 to 6,144, including 6,128 and 6,136
``fillers``             Filler bits, K = 40 on one worker
``k40_after_6144``      A small job right after a large one
``k40_first``           K = 40 as the first job after reset
``iterations``          K = 1,024, 2,048 and 6,144 at several iterations
``throughput``          Back-to-back K = 6,144 at six iterations, output ready 50%
``bad_headers``         Every header error and both length errors among good jobs
``stop_agree``          Early stop by agreement
``stop_never``          CRC that never passes
``stop_crc``            CRC early stop
``crc_odd_w``           CRC early stop at K = 6,136, 1,048 and 4,088
``crc_k1088``           CRC early stop with a one-step first window
``crc_each_poly``       CRC passing after one iteration and never, each polynomial
``crc_poly``            Polynomial writes while jobs wait and decode
``mixed``               Random mix of sizes, modes and algorithms
``mixed_out_stall``     The mix with the output mostly stalled
``mixed_in_starve``     The mix with the input mostly idle
``alt_backpressure``    Alternating 40 and 6,144 with the output held until the
                        input is refused
``input_rate``          Accepted input beats per cycle over a long job
``hard_reset``          Hard reset in a half-iteration, an input packet and an
                        output packet, each followed by a first-cycle access
``soft_reset_alone``    Soft reset in each phase with one job in the block
``soft_reset_traffic``  Soft reset in each phase under traffic
``regs_reset``          Register reset values
``regs_access``         Register access types, byte writes, SLVERR, counters
``halfiter_sweep``      Half-iteration length at every legal K (``make sweep``)
======================  ==========================================================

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
                            half-iteration
``dzg_xbar_checker``        Write permutation a bijection, enabled groups
                            inside the fold, fixed latencies
``dzg_siso_checker``        State-metric spread below 512, alpha pushed before
                            popped, LIFO bounds, output pattern
``dzg_nii_store_checker``   Write queue, read and write rows, fold geometry
``dzg_iterctl_checker``     Descriptor and half handshakes, done after landing,
                            halves of each job
``dzg_ingress_checker``     Stream handshake, one write a cycle, claims
``dzg_llrbuf_checker``      One access per macro a cycle, reads of the
                            decoding half only
``dzg_egress_checker``      Output held until accepted, order, no write into a
                            draining half
``dzg_regs_checker``        AXI4-Lite channel rules
``dzg_tdec_checker``        Half-iteration length at most K/N + 48, decoder
                            alternation, job constants
==========================  ===================================================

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
reason each: two unreachable state codes, and five functions whose arms end
in a ``return``, which this Verilator release does not count.

5. Formal
=========

The harnesses in ``dv/formal`` run at NW = 4 with every legal QPP pair for
the K under proof. Each property has a one-expression form for SymbiYosys and
a concurrent form that ``tb_formal_sva.sv`` runs in simulation with random
stimulus, and exhaustively over every legal K, f1 and f2 up to 128 for the
addressing harness.

The following table lists the proofs and their results.

==================  ===============================================  ======================
Task                Properties                                       Result
==================  ===============================================  ======================
``addr d2_k40``     Active lanes distinct and inside the fold,       bounded, depth 132
                    every (lane, row) read once and written once,
                    write after read, no access outside the
                    half-iteration
``addr d2_k48``     As above, K = 48                                 bounded, depth 144
``addr d2_k56``     As above, K = 56                                 bounded, depth 156
``addr d2_k64``     As above, K = 64 (N = 2)                         bounded, depth 120
``order abs_smt``   Status tags in acceptance order, nothing lost    bounded, about 20
                    or duplicated, hard-bit half handover            cycles
==================  ===============================================  ======================

The depths cover job setup, a whole half-iteration and its closing check. The
ordering harness abstracts the hard-bit content, the CRC verdict and the
scheduler's events, and uses K of 40 or 128. No engine closed an unbounded
proof. ``make formal-ci`` runs the simulation twin and the K = 40 proof.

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

7. Sign-off runs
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

``make pnr`` places and routes that netlist at the slow (WC) and fast (BC)
corners with the unit modules and their ports kept. It starts again from the
netlist when the netlist, the layout settings or the constraints change.

``make pnr-timing`` times the routed design at both corners on extracted
wires, with the separate minimum and maximum port delays of the constraints.
It fails on any router DRC violation, unrouted net or open wire, and on
negative setup or hold slack at either corner. It also writes the routed
netlist for the equivalence check.

``make equiv`` proves the routed netlist equal to the RTL with one
equivalence job for each unit and parameter set and one for the top's own
logic, with the memory macros compared at their pins. Every job has a
wall-clock budget, and a job that ends without a proof, including one that
runs out of time, fails the target. A unit missing from the netlist, or a
netlist module that no job covers, also fails it.
