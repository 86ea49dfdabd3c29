==============================================
Dziggetai-TDEC polar decoder design review
==============================================

The plan of the polar decoder was reviewed before any design work by reviewers
who had no part in it and had only the requirements, the plan and a statement
of the standard's rules. Each hunted one kind of failure across the whole
design (ordinary operation, limits and errors, budgets) and reported only
faults shown with a failing case. The plan was fixed before the specification
and the RTL were written. The soft-reset isolation, which the three decoders
share, was reviewed the same way before its RTL (findings S1 to S3).

1. Findings
===========

The following table lists the findings, their fixes and the test or run that
covers each. Test names are those of the top-level test list and the unit test
list, and runs are make targets.

====  ========  ===========================================  ===========================================  ===========================
#     Severity  Failing case                                 Fix                                          Covered by
====  ========  ===========================================  ===========================================  ===========================
PR1   High      The PC register was updated only at          The register follows the standard's loop at  Model self-check
                information leaves and rotated only at       every leaf index: one rotation at each       (noise-free PC jobs at
                rate-0 skips. At A = 12, E = 32 (PC leaves   visited leaf, the bit added at information   every list size);
                10, 12, 18) leaf 6 is frozen but visited,    and PC leaves, 2^s mod 5 rotations at a      ``pc_noise_free``
                so by leaf 12 the decoder had rotated 10     skipped rate-0 node (interface
                times where the encoder rotated 13, and the  specification, section 4.4).
                correct path was forced onto a wrong PC bit
                in 75% of noise-free blocks.
PR2   Medium    The choice at job end had no per-job         A result record beside each traceback        ``held_results``
                storage. With the output stalled, a later    buffer, written at job end and freed with
                job that ended first overwrote the earlier   the buffer (architecture, section 2.1).
                job's chosen slot and verdict.
PR3   Medium    A normalized metric made the status metric   Absolute metrics of 17 bits, at most         ``noise_only``,
                useless: the best path reported 0 for a      N x 127, never normalized (interface         ``max_llr``
                codeword and for pure noise alike, and       specification, sections 4.2 and 4.5).
                about 12% of noise-only CRC6 jobs pass the
                CRC at list size 8.
PR4   Medium    Construction from the single 1,024-entry     A generated reliability table per code       ``construct_*`` unit tests
                sequence could not meet N/4 + 16 cycles,     length, two streaming passes, headers        (cycles at every N);
                and the alternation of A = 501 list 8 with   taken ahead of a free bank, three map and    ``tput_alt``            
                A = 12 E = 32 list 1 idled decode on         three traceback buffers in job order.
                construction and on traceback halves.
PR5   Medium    Soft-reset framing stated per packet         A per-beat rule: a valid beat stays valid    ``soft_held_status``,
                dropped a held status-only beat, sent a      and unchanged until taken, and one aborted   ``soft_held_payload``,
                second status for a job whose status beat    status beat follows only a payload beat      ``soft_held_last``; output
                                                                                                          hold assertion in the top
                                                                                                          checker
                was held, and left a held first payload      (interface specification, section 8.4).
                beat undefined.
PR6   Medium    A length-error job kept its channel bank     A length-error job frees its bank and map    ``two_early_tlasts``;
                and map buffer until a decode end that       when it reaches the decode stage; every      freeing assertions in the
                never came. Two early tlasts in a row took   allocation is freed once (architecture,      sched checker
                both banks and the input stalled for good.   section 2).
PR7   High      The one-cycle stage operation and the        Small-stage elements of their own, one-hot   ``make polar-synth-pe``,
                information leaf had no margin at            pointer flops as crossbar selects, the       ``make polar-synth-list``,
                2,604 ps: the leaf chain was estimated at    selection and the commit in separate         ``make polar-synth``;
                5.5 ns against two cycles and a stage        cycles (architecture, section 3.2), pe and   both throughput tests
                operation through a source-stage             list synthesized alone first.
                multiplexer at 2.9 ns.
PR8   Medium    A rate-0 penalty sum over 32 values and the  The sum is pipelined over two cycles after   ``make polar-synth-pe``;
                metric add take about 3.4 ns, too long for   the operation; no metric is read before it   the list unit tests
                one cycle.                                   lands, because a leaf never follows a
                                                             rate-0 operation.
PR9   Medium    A channel bank as one single-port macro      Each bank is two half arrays in flops with   ``input_rate``
                with both root halves in a row could not     an enable per beat, so one beat per cycle
                load one beat per cycle.                     is written at every N.
PR10  Medium    The 0.1 dB quantization target was not       Paired noise for every comparison, SNR       ``make polar-accuracy``
                measurable at 400 blocks on the short        steps of 0.05 dB, interpolation in the
                codes: a decoder with no loss would fail     logarithm of the block error rate, 1,000
                about 30% of runs.                           blocks at the two short points.
====  ========  ===========================================  ===========================================  ===========================

The reviewers also found sound: the lazy pointer scheme across forks that kill
a parent and reuse its slot and while fewer than L paths are active, the copies
of partial sums and path registers at a fork, the rate-0 penalty against
leaf-by-leaf decoding, the traceback row layout, the derived code parameters at
every legal header, the absence of deadlock with the output stalled, and the
cycle budgets.

2. Review of the microarchitecture
==================================

The per-cycle pipeline of the decoder core, the decode-time rule, the job flow
and the arithmetic contract (architecture, sections 2 and 3, and the interface
specification, section 4) were reviewed before integration by a reviewer with
no part in them, who replayed the pipeline cycle by cycle over 5,080 (A, E)
pairs and read the RTL behind each claim. The following table lists the
findings.

====  ========  ===========================================  ===========================================  ===========================
#     Severity  Failing case                                 Fix                                          Covered by
====  ========  ===========================================  ===========================================  ===========================
R1    Low       With the output stalled, a dozen             The specification states that every job      ``status_backlog``
                header-error jobs ahead of a good job fill   holds an entry of the output job queue,
                the output job queue, so the good job does   status-only jobs included, and that
                not start its decode although every          decoding waits when eleven status-only
                traceback buffer and payload half is free,   jobs fill it (interface specification,
                against the stall rule then stated.          section 8.2).
R2    Low       The specification referred to an input       The factor 3 is stated in the interface      ``accuracy40``,
                scaling factor that no document gave, so     specification, section 4.2, and the study    ``make polar-accuracy``
                the accuracy inputs could not be rebuilt     is in the architecture, section 5.
                from the specification alone.
S1    High      A soft reset while the output register       The flag is a hard-reset flop in             soft_isolation,
                holds a payload beat and another job waits:  dzg_soft_reset that falls at the edge at     dzg_soft_reset_checker
                the flag that tells the register unit and    which the clear asserts and rises at the
                the beat packer that the datapath was reset  edge at which the datapath synchronizer
                was a flop on the datapath reset, changed    releases. The packer is flushed by the
                by the clear through an untimed clear-to-Q   soft-reset request.
                arc and sampled at the next edge.
S2    Low       A header taken at the commit edge of the     The header pulse stays a hard-reset flop,    soft_reset_header_edge
                CTRL write of 1: masking every register      and the input port is closed by the soft-
                input from the datapath from that edge on    reset request from the cycle after the
                would lose its header pulse.                 commit edge.
S3    Low       The proposed test drove the datapath reset   No such test. Checker properties and a       soft_isolation
                to an unknown value for the cycle of the     soft-reset sweep check from the ports and
                clear. A flop whose asynchronous reset is    the datapath reset that the clear lands
                unknown takes its clocked branch, so the     after the input port has closed and that no
                test could not fail.                         beat is loaded at that edge.
====  ========  ===========================================  ===========================================  ===========================

The reviewer found the rest sound: no operation reads a partial sum, a PC
register or a metric before its update lands (the tightest case is a rate-0
node at stage 1 whose penalty lands in the issue cycle of the information
leaf that follows its sibling, at leaves 370, 422 and 654 of A = 501,
E = 1,024), the decode time equals the cost table whatever operation ends a
job, the job flow frees every buffer once and in order, and the arithmetic,
slot assignment, PC and CRC registers and choice match the specification.

