======================================
Dziggetai-TDEC LDPC decoder review
======================================

The plan of the LDPC decoder was reviewed before design work by reviewers who
had no part in it and worked concrete cases through it (findings L1 to L8).
The detailed microarchitecture of the architecture document, with its stage
table and timing rules, was reviewed the same way by a reviewer with no part
in it (findings R1 to R4). The punctured columns read as zero from a flag
per bank (architecture, section 4), which replaced their zero writes, were
reviewed the same way before the change landed (findings P1 and P2). The
reviewer found no case of a wrong read, output bit or stop decision, and both
findings concern the verification around the change. The retiming of the
check-node unit for the full size kept the stage table, and was not reviewed
again. The soft-reset isolation, which the three decoders share, was
reviewed the same way before its RTL (findings S1 to S3). Each finding below
was shown with a failing case,
and the design was changed as stated. The last column
names the test, assertion or run that covers the case. A test named there
that does not pass, or does not exist yet, is listed among the known issues
of the README.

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
   * - L1
     - Base graph 1, Z = 384, M = 46, syndrome stop after iteration 2. The
       speculative layer 0 of iteration 3 reads column 2 (last written with
       P = 8) with P = 50. A rotation register that took P at the read keeps
       50 after the write is dropped, so egress rotates the column back by
       334 instead of 376.
     - serious
     - The rotation register takes P when the write is done, and P travels
       with the edge. A dropped write leaves it unchanged.
     - test ``early_stop`` (stops at iteration 2 or later on both graphs,
       hard bits checked)
   * - L2
     - The same job. The speculative layer sets 19 scoreboard bits whose
       writes are dropped. If a dropped write does not clear its bit, the next
       job in that bank waits forever on column 0.
     - serious
     - A dropped write clears its bit as a write does. One scoreboard per
       bank. A job ends only when its bank has no pending bit.
     - test ``early_stop`` (each stop followed at once by another job),
       scoreboard-empty assertion in ``dzg_ldpc_ctrl_checker``
   * - L3
     - Base graph 1, Z = 384, M = 46, alpha 12 and beta 1, followed directly
       by base graph 2, Z = 2, M = 4, alpha 16 and beta 0. With one job
       context the first job's last record is scaled with the second job's
       alpha and beta and its verdict masks lanes above 2.
     - serious
     - Every job field the datapath reads and the verdict accumulators are
       held per bank and selected by the edge's bank at every stage.
     - test ``overlap``
   * - L4
     - Base graph 1, Z = 384, M = 46, noiseless, one iteration. The punctured
       columns start at zero and are corrected in the first iteration, so a
       bit named "every check satisfied" reads 0 for a correct block whose
       CRC passes.
     - medium
     - The status bit is named converged and defined as the stop test on
       the job's last iteration. The CRC verdict is the check of the data.
     - test ``early_stop`` (a codeword with zero punctured bits converges in
       iteration 1, a one-iteration job is not converged while its CRC
       passes), model self-checks
   * - L5
     - Soft reset after beat 800 of a 1,585-beat input while the output is
       stalled mid packet. Ingress would parse beat 801 as a header and
       egress would drop a valid beat and never send tlast.
     - serious
     - Ingress discards through the tlast of the job it was inside. Egress
       holds its valid beat until taken and closes the packet with an
       aborted status beat.
     - tests ``soft_reset_input`` and ``soft_reset_output``
   * - L6
     - Base graph 2, Z = 2, F = 15 (K' = 5) with CRC16, or F = 0 (K' = 20)
       with CRC24A. Every other check passes and the CRC is longer than the
       block.
     - medium
     - Such a header is rejected with error code 7.
     - test ``bad_headers``, model self-checks
   * - L7
     - Base graph 1, Z = 384, M = 46, eight iterations, back to back.
       Recomputed 3,487, 3,727, 3,974 and 4,221 cycles per block at a
       read-to-write latency of 6, 7, 8 and 9 cycles, against the 4,000-cycle
       target.
     - serious
     - The read-to-write latency is a budget of at most 7 cycles beyond the
       accumulation. The stages are listed in the architecture, section 3.3
       (6 cycles). The generator searches the edge order by simulating the
       pipeline.
     - test ``throughput`` and the generator's cycle report for every M
   * - L8
     - The layout at Z_MAX = 96 is estimated at 55,000 to 65,000 cells, past
       the 40,000 cells above which a reduced size is allowed.
     - none
     - No change. The requirements allow a reduced size and set no cap. The
       README states the layout's cell count and size.
     - layout run at Z_MAX = 96
   * - R1
     - Base graph 1, Z = 384, M = 46, syndrome mode, a codeword that passes
       in iteration 2. Layer 45 (four edges) ends in cycle t, its writes land
       in t + 6 to t + 9 and the verdict follows. The speculative layer 0 has
       issued about 8 of its 19 edges by then. Stopping the issue leaves 8
       pending bits and 8 V2C entries with no record, so the job never ends.
     - serious
     - ctrl decides at E0 of the layer's first edge. A layer whose first edge
       issues before the verdict is issued whole with the speculative mark,
       and on stop its last edge is the job's last. A verdict known before
       the first edge skips the layer on stop and sends no verdict to cnu.
       cnu latches the verdict whenever it comes.
     - ctrl unit test ``ctrl_stop``, cnu unit tests, top-level test
       ``early_stop``
   * - R2
     - Soft reset with ``m_axis_tready`` low while a status beat, a first
       hard-bit beat, or the status beat of a rejected job is valid. The
       rule "jobs whose output has not started are dropped" conflicts with
       the rule that a valid beat stays valid until accepted.
     - medium
     - A beat valid when the soft reset takes effect is always completed. A
       status beat completes its job normally. A hard-bit beat is followed by
       an aborted status beat. The specification states the window in which
       either outcome is accepted.
     - test ``soft_reset_output``
   * - R3
     - Three jobs back to back, so bank 0 is reused. Column 0 was left in
       rotation 80 by the first job. The third job loads it in rotation 0 but
       reads it with delta = P - 80, so every lane is 80 places off.
     - medium
     - ctrl clears the bank's rotation registers when it accepts a good
       descriptor for that bank, before the job's first issue.
     - every top-level test with more than two decoded jobs, ctrl unit tests
   * - R4
     - Output stalled with one decoded job waiting in a hard-bit half: ingress
       is idle, ctrl holds no job and egress has not started the packet, so
       a busy bit formed from their flags reads 0. A soft reset that drops
       queued jobs has no count for JOBS_ABORTED.
     - minor
     - regs keeps the number of jobs between header and status beat. busy is
       that number not zero, and a soft reset adds the jobs it drops to
       JOBS_ABORTED.
     - test ``regs_access`` and the soft-reset tests
   * - P1
     - The zero-column writes of ingress left the design, and with them the
       line of mutant M28. The mutant table then held 29 rows that could run
       and still listed M28 as killed.
     - minor
     - M28 left the table with a note, and M32, the first control row of a
       third draw, took its place.
     - ``make ldpc-mutants`` (M32 killed)
   * - P2
     - Test ``input_rate_sizes`` at Z_MAX = 96: the first job after a block
       reset was charged for the cycles before the input port may take a
       beat, and read 986.4 per mille against a minimum of 990.
     - minor
     - The rate count starts at the first edge at which the input port can
       take a beat after reset, as the interface specification states it.
     - test ``input_rate_sizes``, and the reset tests that check that edge
   * - S1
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
     - tests ``soft_reset_isolation``, ``soft_reset_isolation_stall`` and
       ``soft_reset_status_edge``, ``dzg_soft_reset_checker``
   * - S2
     - A header taken at the commit edge of the CTRL write of 1: masking
       every register input from the datapath from that edge on would lose
       its header pulse, so JOBS_IN and JOBS_ABORTED would each be one short.
     - minor
     - The header pulse is a hard-reset flop, and the input port is closed by
       the soft-reset request from the cycle after the commit edge, so the
       pulse of that header still counts.
     - test ``soft_reset_header_edge``
   * - S3
     - The proposed test drove the datapath reset to an unknown value for the
       cycle of the clear. A flop whose asynchronous reset is unknown takes
       its clocked branch, so nothing goes unknown and the test could not
       fail.
     - minor
     - No such test. Bound checker properties and soft-reset sweeps check
       from the ports and the datapath reset that the clear lands only after
       the input port has closed and that no beat is loaded at that edge.
     - tests ``soft_reset_isolation`` and ``soft_reset_isolation_stall``
