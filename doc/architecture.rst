===================================
Dziggetai-TDEC microarchitecture
===================================

The decoder is built from NW identical SISO workers that run in lock step,
one memory row per cycle, around an in-place extrinsic memory reached through
a pipelined permutation crossbar. The build size NW is a compile-time define
(``DZG_NW``): 32 for the product and for synthesis, 8 for layout and 4 for the
formal harnesses. Every memory is sized for K = 6,144 whatever NW is. The
decoding arithmetic is specified in the interface specification, section 4.

1. Block diagram
================

The units and their main connections are shown below.

::

              +-------------+     +-------------------+
   s_axis --->| ingress     |---->| llrbuf            |----- sys, par --------+
   128 b      | checks,pack |     | 2 halves x NW     |                       |
              +------+------+     +-------------------+                       v
                     | descriptor                                    +-----------------+
                     v                                               | siso x NW       |
              +-------------+  hi_cfg, step  +----------+  lanes     | BMU, 3 x ACSO,  |
   s_axil <-->| regs        |   +----------->| qpp      |-------+    | alpha LIFO, LLR |
   32 b       +-------------+   |            +----------+       |    +--+-----------+--+
                     ^          |                               v       |  ext word | NII
                     |    +-----+------+                   +---------+  |           v
                     +----| iterctl,   |                   | xbar    |<-+     +-----------+
                          | sched      |                   | rd + wr |        | nii_store |
                          +-----+------+                   +----+----+        +-----------+
                                | status                        |
                                v                               v
              +-------------+                            +-------------+
   m_axis <---| egress      |<------ hard bits ----------| extmem      |
   64 b       | hard bits,  |                            | NW lanes    |
              | pack, CRC   |                            | 1R1W        |
              +-------------+                            +-------------+

2. Memory organization
======================

A natural position k = bW + r (logical bank b, row r < W) is stored in lane
(r div R) N + b at lane row r mod R, where R = 6144 / NW. The quotient
r div R is the fold. Folds exist only for N = 8 and 16 at NW = 32, and only
where W > R. The fold and the lane row are kept by counters, never divided.

In D1 all workers touch row r = t at step t. In D2 they touch
r(t) = (f1 t + f2 t^2) mod W in N distinct banks, because the QPP is
contention-free for every divisor of K. Every cycle therefore has one lane row
and one fold, shared by all workers, for reads and one for writes.

The following table lists the memories at NW = 32.

================  ==========================================  ============
Memory            Organization                                Bits
================  ==========================================  ============
LLR buffer        2 halves x NW lanes x 36 words of 96 bits   221,184
                  (16 rows of one stream), single port
Tail LLRs         2 halves x 12 x 6 bits, flops               144
Extrinsic memory  NW lanes x R rows x 14 bits (E, Ls, hard),  86,016
                  1R1W, groups of 8 lanes with own enables
NII store         NW lanes x 24 rows x 49 bits, 1R1W,         37,632
                  groups of 8 lanes
Hard-bit buffer   2 halves x NW lanes x R bits, flops         12,288
Alpha LIFO        per worker, 2 segments x 2 x 16 entries     per worker
================  ==========================================  ============

A write enables only the lane groups of the addressed fold (``fold_groups``
in the package). A group is at most 8 lanes, so a write never touches
another fold of the same job. When N is below 8 there is one fold and the
unused lanes of group 0 take don't-care data.

The extrinsic word holds the extrinsic E, the channel systematic LLR and the
latest hard decision of its position. The first D1 of a job writes the
channel systematic LLR into the word, and every later half-iteration takes it
from there and writes it back unchanged.

3. Schedule
===========

3.1 Step control
----------------

Both segments of a worker start at the middle of its sub-block and move
outward. Segment 1 reads upward from step S0 and segment 0 downward from step
S0 - 1, so the streams of both end at the worker's outer boundaries in the
same slot, where the neighbours take over each other's fresh stream ends
(section 3.4).

All workers, the QPP generators, the LLR buffer and the NII store follow one
step control stream (``step_t``) from the scheduler in ``dzg_iterctl``. Let c0
be the first cycle of a half-iteration. Slot q (q = 0 to S0 - 1) carries step
S0 - 1 - q of segment 0 in cycle c0 + 2q and step S0 + q - (S0 - S1) of
segment 1 in cycle c0 + 2q + 1, so the two segments end together and
segment 1 idles in slot 0 when S1 = S0 - 1. The control of a step is
presented in its slot cycle, called its control time, and each unit adds its
own fixed latency from the package.

Windows are laid out in read order from the middle, the short one first, as
the interface specification, section 4.3, gives them. The first and last
step of a window are named in read order, so the last step of a segment 0
window is its lowest.

The step control names the segment, the step's sub-block position and its
place in the segment and window. A step that starts a window other than the
first carries the location of that window's NII entry.

The configuration of a half-iteration (``hi_cfg_t``) is announced by a pulse
PRE_LEAD cycles before c0 and holds until the next announcement. A unit whose
pipeline runs past the next announcement keeps its own copy.

The agreement verdict of a half-iteration is known only in the last cycle
before c0', after the next half-iteration has been announced. When the job
stops there, the announced half-iteration is withdrawn: no step control
follows its announcement, and the next announcement starts a new job. Every
unit must therefore accept an announcement without steps. A new job's first
announcement never comes before the previous job's last write has landed.

3.2 Timing contract
-------------------

The following table gives the cycle of every event of a step with control
time c = c0 + 2q + s (segment s, slot q). For a step in a window whose last
step has slot e, its write slot is p = 2e + 1 - q, and its write control time
is c' = c0 + 2p + s. A window's steps are therefore written in the reverse of
their read order, starting in the slot after the window's last read:
descending in segment 1 and ascending in segment 0.

=====================================  =============================================
Event                                  Cycle
=====================================  =============================================
Read row and lanes at extmem, xbar     c + QPP_RD_LAT
Read data at the xbar input            c + QPP_RD_LAT + EXT_RD_LAT
Worker input ports (ext word, Ls, Lp)  c + IN_LAT
Write step control to qpp              c' + IN_LAT + SISO_LAT - QPP_WR_LAT
Worker output and write lanes at xbar  c' + IN_LAT + SISO_LAT
Write at extmem and hard-bit buffer    c' + IN_LAT + SISO_LAT + XBAR_WR_LAT
=====================================  =============================================

The last write of a half-iteration is that of the first step of segment 1's
last window, so the next half-iteration can begin at

  c0' = c0 + 2 S0 + 15 * 2 + 1 + IN_LAT + SISO_LAT + XBAR_WR_LAT - QPP_RD_LAT + 1

which is c0 + 2 S0 + 46 with the package latencies: W + 46 cycles for even W
and W + 47 for odd W, within the K/N + 48 target.

3.3 Worker pipeline
-------------------

A worker retires one trellis step per cycle, alternating segments. Each of its
four recursions (stream, acquisition, window pass, start) is a two-stage
add-compare-select-offset pipeline that holds one step of each segment and
computes alpha or beta as the segment of the cycle asks. The direction is
fixed per segment, so the select costs one multiplexer ahead of the adders.

=================  ===========================  ===========================
Recursion          Segment 0 (down)             Segment 1 (up)
=================  ===========================  ===========================
Stream             beta, from beta(S0)          alpha, from alpha(S0)
Acquisition step   alpha, over step lo - 1      beta, over step b
Window pass        alpha, ascending in window   beta, descending in window
Start              beta, dummy over S0 + 5 to   alpha, dummy over S0 - 6 to
                   S0, then fix-up downward     S0 - 1, then fix-up upward
=================  ===========================  ===========================

* The stream runs as the steps arrive and pushes its metric with the step
  inputs on the LIFO of its segment: alpha(k) with step k in segment 1 and
  beta(k + 1) with step k in segment 0.
* The acquisition step runs on the first step of each window other than the
  first, from the NII entry of that window boundary.
* The window pass of a window starts in the slot after the window's last
  read, pops the LIFO in reverse read order and feeds the LLR pipeline, which
  takes alpha(k) and beta(k + 1) from the LIFO entry and the window pass
  (swapped in segment 0) and produces E, the pass-through systematic LLR and
  the hard decision.

* The start recursion (``dzg_siso_start``) computes the acquired stream
  starts of the interface specification, section 4.8. Each segment keeps the
  branch metrics of its first eight reads in a buffer. The other segment's
  six-step dummy pass starts with the sixth of them, taken from the step
  input, and replays the rest from the buffer. The segment's own eight
  fix-up steps then replay the buffer from entry 0. The acquired start and
  the eight fix-up results go to a side buffer of nine normalized metrics
  per segment, which the LLR pipeline reads in place of the LIFO entry's
  stream metric for the steps that the rule names. The two segments issue in
  cycles of opposite parity.

SISO_LAT is the number of cycles from the input of the first step of window
w + 1 (the acquisition step) to the output of window w's last step. The same
offset holds for the last window of a segment, which has no acquisition step.

The following table gives the start recursion's schedule in cycles at the
recursion input, with cycle 0 the input of segment 0's first step. Segment 0
reads in even cycles and segment 1 in odd cycles, one slot later for odd W.

==========================================  =========  ======================
Event                                       Segment 1  Segment 0 (even / odd
                                                       W)
==========================================  =========  ======================
Dummy pass starts                           10         11 / 13
Acquired start in side entry 0              23         24 / 26
Side entry 8 written                        42         43 / 45
First read of entry 8, full first window    48 / 50    47
==========================================  =========  ======================

The tightest case is segment 0 at odd W with a full first window, two cycles
ahead of its read. A first window of fewer than 16 steps would be read
earlier than its entries are ready, which is why the specification does not
use the fix-up for its steps.

3.4 Boundary values and NII
---------------------------

The stream of a segment starts from the previous iteration's value at the
middle: alpha(S0) for segment 1 and beta(S0) for segment 0. These two vectors
are kept per decoder in one copy inside each worker. They are loaded into the
stream start registers on the segment's first step and rewritten by the
window passes of the two first windows, which end after the last load.

The window pass of a segment's last window starts from the neighbour's fresh
stream end of the same half-iteration: segment 0 of worker i from the alpha
at the end of worker i - 1's segment 1 stream, and segment 1 from the beta at
the end of worker i + 1's segment 0 stream. Each worker captures its two
stream ends as boundary vectors in registers that the neighbours read on
dedicated ports. The segment 1 stream end is captured in the cycle before the
neighbour's first pop of its last window and read by that pop, with no cycle
to spare, while the segment 0 end is ready two cycles early. The handover
therefore adds no cycle to the half-iteration.
Worker 0 uses the known-state vector and worker N - 1 the tail vector
instead.

Inner-window values sit in the NII store, one entry per inner window and
decoder, folded across the lanes of the worker like the other memories.
Segment 1 stores beta(b + 1), one step into the window above the boundary,
and segment 0 stores alpha(lo - 1), one step into the window below it, each
from the window pass over that window. One copy is enough because each entry
is read by the acquisition step one window before the window pass rewrites
it. In the first half-iteration of each decoder the workers use the uniform
vector instead of any stored value.

The dummy passes start from alpha(S0 - 6) and beta(S0 + 6), kept per decoder
in one copy inside each worker beside alpha(S0) and beta(S0). The window
passes capture them at their steps over S0 - 7 and S0 + 6. The dummy pass
reads its value by cycle 13, and the window pass rewrites it at cycle 18 at
the earliest (a first window of seven steps), so one copy is enough.

3.5 CRC early stop
------------------

The in-loop CRC keeps one remainder per worker and segment, so that the
workers need no common bit order. A window's hard decisions are gathered into
a 16-bit word and folded into the remainder at the window's last write.
Segment 1 writes its windows from the middle upward, each from its top step
down, and folds as R x^16 + w mod g. A short first window is padded with
leading zeros, which is exact because it comes first.

Segment 0 writes its windows from the middle downward, each from its lowest
step up, so its bit weights grow as the windows arrive. Window m (m = 0 at
the middle) adds w_m P_m mod g to the remainder, where w_m is the window's
own value, P_0 = 1, P_1 = x^f0 for a first window of f0 steps, and
P_(m+1) = P_m x^16. This needs no inverse of x, so the generator can be any
24-bit value, also one without the x^0 term. The workers' windows are in lock
step, so one serial walk serves all of them. It produces the 16 columns
x^j P_(m+1) one per cycle after each window end, and it is done long before
the next window end, which comes at least 32 cycles later.

At the end of D1 the remainders are combined by Horner's rule over the
workers, one worker per cycle, as the sum over i of
x^((N - 1 - i) W) (R_i0 x^S1 + R_i1). The other powers of x that the folds
and the combine need are made by a serial walk at job start, which ends
before the first D1 does. The verdict is known N + 4 cycles after the last
D1 output.

The workers never stall for the verdict. Every hard-bit write to egress
passes a delay queue of HB_LAT = 34 cycles. The verdict must come before the
first hard-bit write of the following D2 leaves the queue. That write is
earliest when N = 32 and the first window of segment 0 has one step, as at
K = 1,088. The following table gives the verdict time at that size and at
K = 6,144, in cycles after the last D1 output and after the first hard-bit
write of the following D2 (negative when the verdict comes first).

=======  ==  ===  ============  ===============  ====================
K        N   W    First window  After D1 output  After D2 first write
=======  ==  ===  ============  ===============  ====================
1,088    32  34   1 step        36               17
6,144    32  192  16 steps      36               -13
=======  ==  ===  ============  ===============  ====================

On a pass the queued writes of that D2 are dropped, the D2 runs to its end so
that no stale extrinsic write reaches the next job, and the job's done goes
to egress HB_LAT cycles after its last write has landed. The extrinsic write
itself is not delayed.

3.6 Boundary schedule study
---------------------------

At K = 1,024 with 32 workers every segment is one 16-step window, so the
accuracy loss sits at the 63 segment boundaries. The schedules below were
modelled as options of the reference model. The specified decoder is the
mirror schedule with acquired stream starts (interface specification,
sections 4.3 and 4.8), and the others are study schedules that are not built.
A segment is up when it streams alpha from its start with windowed beta
passes one window behind, and down when it streams beta from its end with
windowed alpha passes popping betas from the LIFO. The schedules are:

* mirror: segment 0 down from the middle and segment 1 up from the middle, so
  the worker boundaries start both windowed passes from the neighbours' fresh
  stream ends of the same half-iteration. The two streams still start at S0
  from the previous iteration's alpha(S0) and beta(S0).
* specified: the mirror schedule, where each stream start is also acquired by
  a 6-step dummy pass over the first six steps that the other segment reads,
  from the previous iteration's value six steps away. The acquired start
  comes too late for the stream, so the first nine stream metrics are
  recomputed from it into a side buffer, which the LLR unit reads in place of
  the LIFO.
* previous: both segments up, the schedule this block had before the mirror
  schedule.
* opposite, acquired starts (6, 9): segment 0 up and segment 1 down, so the
  middle of every worker is fresh, with the stream starts at the worker
  boundaries acquired as in the specified schedule over the neighbour's first
  steps. Its windows are laid out with the short window last in stream order,
  so that the first window read is always 16 steps (at K = 1,024 both layouts
  are the same).

Every handed vector, fresh or stored, is a boundary vector as in the
interface specification, section 4.7. The half-iteration lengths assume that
a windowed pass takes its start value at the time it would take the result
of an acquisition step, and that a stream metric or dummy result is ready
two cycles after the input of its last step, plus one register when it
crosses to a neighbour.

The deadlines of the fix-up are given in section 3.3. At K = 1,024 every
first window is full at 1, 8, 16 and 32 workers, so the first-window
exception does not act in the study.

The following table gives the results of the study run of the accuracy
script (``make accuracy-study``) at K = 1,024, rate 1/3, six iterations,
Log-MAP and 32 workers unless stated. Each row was run on the five seed sets
of ``make accuracy`` (sets 1 to 5, 400 blocks per point). The Eb/N0 of 10%
BLER of each set is interpolated log-linearly between the two points of the
0.2 dB grid around it, which the study run finds by walking the grid from
0.6 dB. The gap is taken per set to the floating-point full-block decoder of
the same set (mean 0.528 dB, sets from 0.482 to 0.544 dB). The table gives
the mean Eb/N0 and the mean gap over the five sets, and the smallest and
largest gap. The float rows run the same schedule with exact max*,
unquantized channel LLRs and no saturation. The half-iteration length is
given for W = 32, W = 33 and K = 40 (N = 1, W = 40), against limits of 80,
81 and 88 cycles.

===============================  =======  =========  ==============  ==========  ===========  ===============================
Schedule                         Fixed    Fixed gap  Fixed gap       Float gap   Cycles       Added per worker
                                 (dB)     (dB)       range (dB)      (dB)
===============================  =======  =========  ==============  ==========  ===========  ===============================
Specified, 32 workers            0.645    0.117      0.096 to 0.149  0.094       78, 80, 86   As mirror, with a start ACSO,
                                                                                              an 8 x 24-bit input buffer and
                                                                                              a 9 x 70-bit side buffer per
                                                                                              segment, and 4 x 49 bits of
                                                                                              stored vectors
Specified, 16 workers            0.687    0.159      0.128 to 0.180  \-          \-           \-
Specified, 8 workers             0.708    0.181      0.170 to 0.194  \-          \-           \-
Specified, 1 worker              0.725    0.197      0.184 to 0.212  \-          \-           \-
Mirror, 32 workers               0.782    0.255      0.223 to 0.280  0.239       78, 80, 86   Direction muxes on 3 ACSOs,
                                                                                              descending read and write
                                                                                              heads
Mirror, 8 workers                0.739    0.211      0.195 to 0.237  \-          \-           \-
Mirror, 1 worker                 0.725    0.197      0.168 to 0.223  \-          \-           \-
Previous, 32 workers             0.997    0.469      0.447 to 0.513  \-          78, 80, 86   None
Opposite, acquired starts 6, 9   0.638    0.110      0.095 to 0.122  \-          78, 80, 78   As mirror, dummy and fix-up
                                                                                              ACSOs, 9 x 80-bit side buffer
                                                                                              and 6 x 14-bit input buffer
                                                                                              per segment
===============================  =======  =========  ==============  ==========  ===========  ===============================

The specified row with 32 workers is the ``Log-MAP`` decoder of ``make
accuracy``, which runs it and the float reference on all nine points of the
five seed sets and fails when the gap of any set exceeds the 0.2 dB target.
Its gaps on sets 1 to 5 are 0.111, 0.111, 0.149, 0.120 and 0.096 dB. The
acquired stream starts take 0.14 dB off the mirror schedule at 32 workers
and 0.03 dB at 8 workers. With one worker only 18 of 1,024 steps change, the
two schedules have the same mean gap, and one set of the specified schedule
lies above 0.2 dB. A point near 10% BLER holds about 40 block errors per set,
so the gap of one schedule moves by up to about 0.07 dB between sets, and
differences between mean gaps under about 0.02 dB are not significant.

4. Units
========

The following table lists the units and their files.

==================  ==========================================================
Unit                Function
==================  ==========================================================
dzg_ingress         Header parse and checks, LLR saturation, filler forcing,
                    packing into 16-row words, tail capture, descriptors
dzg_llrbuf          Ping-pong LLR halves, half ownership, per-worker prefetch
                    and per-step delivery of Ls and Lp
dzg_iterctl         Job sequencing, geometry, half-iteration sequencing, early
                    stop; contains the scheduler dzg_sched
dzg_qpp             Per-job QPP setup, read head and write head for both
                    segments, lane and fold per worker
dzg_xbar            Pipelined NW x NW read and write permutation paths
dzg_extmem          Extrinsic memory in lane groups
dzg_siso            The worker, with its sub-modules
dzg_tail            Tail vectors of both decoders
dzg_nii_store       Inner-window NII entries
dzg_crc_loop        In-loop CRC of D1 hard decisions, per worker and
                    segment, combined at the end of D1
dzg_hb_delay        Fixed delay queue of the hard-bit writes to egress
dzg_egress          Hard-bit halves, natural-order packing, CRC, status
dzg_regs            AXI4-Lite registers and counters
dzg_ram_sp          Single-port RAM wrapper
dzg_ram_1r1w        1R1W RAM wrapper
dzg_reset_sync      Reset release synchronizer
==================  ==========================================================
