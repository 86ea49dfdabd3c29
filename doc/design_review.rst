=============================
Dziggetai-TDEC design review
=============================

The plan was reviewed before design work by reviewers who had no part in it
and worked concrete cases through it. The change to the mirrored boundary
schedule (architecture, section 3) was reviewed the same way before its RTL,
and finding 13 comes from that review. The acquired stream starts
(architecture, sections 3.3 and 3.6) were reviewed the same way before their
RTL, and the reviewer found no fault, checking the deadlines of the fix-up
against the LIFO and LLR latencies at every first-window length and odd and
even W. The soft-reset isolation, which the three decoders share, was
reviewed the same way, and findings 14 to 16 come from that review. Each finding below was shown with a
failing case, and the plan was changed as stated. The last column names the
test, assertion or run that covers the case. A test named there that does
not pass is listed among the known issues of the README.

1. Findings
===========

The following table lists the findings.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - K = 40 right after K = 6,144: the first D1 of the small job reads the
       big job's extrinsics as a priori.
     - serious
     - The first half-iteration of a job forces the a priori to zero and skips
       the hard-bit comparison.
     - tests ``k40_after_6144`` and ``k40_first``
   * - 2
     - K = 40 and K = 264: a short first window padded to a full window makes
       the half-iteration 92 cycles against the limit of 88 and 81.
     - serious
     - No padding. The short window comes first and the segments end
       together.
     - ``dzg_tdec_checker`` in every test, ``halfiter_sweep``
   * - 3
     - K = 6,136 (N = 8, W = 767): a whole-row write through a lane group
       wider than 8 lanes overwrites the rows of other folds.
     - serious
     - Lane groups of at most 8 lanes with their own write enables. A write
       enables only the groups of its fold.
     - test ``workers`` (K = 6,128 and 6,136), fold assertions in
       ``dzg_xbar_checker`` and ``dzg_qpp_checker``
   * - 4
     - Soft reset in mid output packet drops tvalid without tlast, and in mid
       input packet makes ingress parse LLRs as a header.
     - serious
     - An in-packet bit per port survives soft reset. Ingress discards
       through the next tlast. Egress holds its beat and closes the packet
       with an aborted status beat.
     - tests ``soft_reset_alone`` and ``soft_reset_traffic``
   * - 5
     - A polynomial write while jobs wait changes the verdict of jobs
       already accepted.
     - serious
     - The selected polynomial is copied into the job descriptor when the
       header is accepted.
     - test ``crc_poly``
   * - 6
     - K = 2,048: segment 0's last window reads its end beta in the slot in
       which segment 1 rewrites it, so the result depends on pipeline depth.
     - serious
     - Boundary values are taken from the previous iteration. As built, all
       start values of a segment are loaded on its first step, before any is
       rewritten, which needs one stored copy per decoder.
     - tests ``iterations`` (K = 1,024, 2,048, 6,144), ``workers``, SISO
       unit tests against the model
   * - 7
     - Reverse reading with 8-step windows per segment drops the required
       32-step window.
     - serious
     - Forward read stream, 16-step windows per segment, one acquisition step
       from NII, backward pass one window behind, writes in reverse window
       order (W + 46 to W + 47 cycles).
     - ``dzg_tdec_checker``, ``halfiter_sweep``, LIFO assertions in
       ``dzg_siso_checker``
   * - 8
     - The forward pass could start late and overrun the input buffer.
     - minor
     - Superseded by 7. The forward pass runs at a fixed offset.
     - LIFO assertions in ``dzg_siso_checker``
   * - 9
     - K = 6,136 (S0 = 384, S1 = 383): shifting segment 0's remainder by its
       own length gives a wrong CRC.
     - minor
     - The combined remainder shifts segment 0 by S1.
     - test ``crc_odd_w`` (K = 6,136, 1,048 and 4,088)
   * - 10
     - Ingress packing 8-row words takes one beat every two cycles.
     - serious
     - 16-row words of 96 bits, one write per cycle.
     - tests ``input_rate`` and ``throughput``
   * - 11
     - LLR and NII lanes below 4,096 bits would be built as flops.
     - serious
     - The RAM wrappers instantiate platform macros explicitly.
     - ``make synth-nw32`` report check
   * - 12
     - K = 1,088 with CRC early stop: the first window has one step, so D2's
       first hard bits are due about 15 cycles into D2, before a combine of
       one worker per cycle has finished.
     - serious
     - No worker stalls. Hard-bit writes pass a fixed delay queue longer
       than the verdict latency, and the queued D2 writes are dropped on a
       pass.
     - test ``crc_k1088``
   * - 13
     - K = 40 (N = 1, W = 40, S0 = 20) under the mirrored schedule: segment
       0's first window is steps 16 to 19, rows 0 to 3 of the LLR word that
       also holds segment 1's steps 20 to 31. Keeping only row 0 of the word
       above as a tail leaves steps 19 to 17 without Ls and Lp, and at
       K = 6,136 (S0 = 384) the word above holds no segment 0 step at all.
     - serious
     - Segment 0's first word is the one that holds row S0 - 1, shared with
       segment 1 when S0 is not a multiple of 16. The words below are then
       fetched ahead, and no tail row is kept at segment 0's end.
     - ``llrbuf`` unit test (K = 40, 264, 1,088, 6,136, descending), tests
       ``k40_first``, ``fillers`` and ``workers``
   * - 14
     - A soft reset while the output register holds a hard-bit beat and
       another job waits: the flag that tells the register unit and the
       output register that the datapath was reset was a flop on the datapath
       reset. The clear lands and changes it through an untimed clear-to-Q
       arc, and the job counters and the packet close sample it at the next
       edge.
     - serious
     - The flag is a hard-reset flop in ``dzg_soft_reset`` that falls at the
       edge at which the clear asserts and rises at the edge at which the
       datapath synchronizer releases. Only datapath logic reads the datapath
       reset.
     - tests ``soft_reset_isolation`` and ``soft_reset_isolation_stall``,
       ``dzg_soft_reset_checker``
   * - 15
     - A header taken at the commit edge of the CTRL write of 1: masking
       every register input from the datapath from that edge on would lose
       its header pulse, so JOBS_IN and JOBS_ABORTED would each be one short.
     - minor
     - The header pulse is a hard-reset flop, and the input port is closed by
       the soft-reset request from the cycle after the commit edge, so the
       pulse of that header still counts.
     - test ``soft_reset_header_edge``
   * - 16
     - The proposed test drove the datapath reset to an unknown value for the
       cycle of the clear. A flop whose asynchronous reset is unknown takes
       its clocked branch, so nothing goes unknown and the test could not
       fail.
     - minor
     - No such test. Bound checker properties and soft-reset sweeps check
       from the ports and the datapath reset that the clear lands only after
       the input port has closed and that no beat is loaded at that edge.
     - tests ``soft_reset_isolation`` and ``soft_reset_isolation_stall``
