======================================
Dziggetai-TDEC interface specification
======================================

Dziggetai-TDEC (``dzg_tdec``) decodes LTE turbo code blocks of K = 40 to
6,144 bits. A job enters on a 128-bit AXI4-Stream port as one header beat
followed by the channel LLRs, and leaves on a 64-bit AXI4-Stream port as the
decoded bits in natural order followed by one status beat. Jobs leave in the
order they arrived. A 32-bit AXI4-Lite port holds the configuration, the two
CRC polynomials, the error status and the job counters.

This document specifies everything that is visible at the ports, including
the decoding arithmetic to the bit, so that a reference model and a testbench
can be written from it alone.

1. Ports
========

1.1 Clock and reset
-------------------

The block has one clock and one reset, listed in the following table.

=============  =====  ====  ==================================================
Signal         Dir    Bits  Description
=============  =====  ====  ==================================================
``aclk``       in     1     Clock, 384 MHz nominal. Every port is sampled on
                            its rising edge.
``aresetn``    in     1     Asynchronous reset, active low. Release is
                            synchronized inside the block.
=============  =====  ====  ==================================================

1.2 Input stream
----------------

The input port is an AXI4-Stream slave with the signals below. ``tkeep``,
``tstrb``, ``tid``, ``tdest`` and ``tuser`` are not used.

=====================  =====  ====  ===========================================
Signal                 Dir    Bits  Description
=====================  =====  ====  ===========================================
``s_axis_tvalid``      in     1     Beat valid
``s_axis_tready``      out    1     Beat accepted when both are high
``s_axis_tdata``       in     128   Header or sixteen 8-bit LLRs
``s_axis_tlast``       in     1     Last beat of a job
=====================  =====  ====  ===========================================

1.3 Output stream
-----------------

The output port is an AXI4-Stream master with the signals below.

=====================  =====  ====  ===========================================
Signal                 Dir    Bits  Description
=====================  =====  ====  ===========================================
``m_axis_tvalid``      out    1     Beat valid
``m_axis_tready``      in     1     Beat accepted when both are high
``m_axis_tdata``       out    64    Hard bits or status
``m_axis_tlast``       out    1     Last beat of a job (the status beat)
``m_axis_tuser``       out    1     High on the status beat only
=====================  =====  ====  ===========================================

Once ``m_axis_tvalid`` is high it stays high, with ``tdata``, ``tlast`` and
``tuser`` unchanged, until the beat is accepted.

1.4 Register port
-----------------

The register port is an AXI4-Lite slave with 12-bit byte addresses and 32-bit
data. ``awprot`` and ``arprot`` are accepted and ignored.

=======================  =====  ====  =========================================
Signal                   Dir    Bits  Description
=======================  =====  ====  =========================================
``s_axil_awvalid``       in     1     Write address valid
``s_axil_awready``       out    1     Write address ready
``s_axil_awaddr``        in     12    Write byte address
``s_axil_awprot``        in     3     Ignored
``s_axil_wvalid``        in     1     Write data valid
``s_axil_wready``        out    1     Write data ready
``s_axil_wdata``         in     32    Write data
``s_axil_wstrb``         in     4     Byte enables
``s_axil_bvalid``        out    1     Write response valid
``s_axil_bready``        in     1     Write response ready
``s_axil_bresp``         out    2     Write response
``s_axil_arvalid``       in     1     Read address valid
``s_axil_arready``       out    1     Read address ready
``s_axil_araddr``        in     12    Read byte address
``s_axil_arprot``        in     3     Ignored
``s_axil_rvalid``        out    1     Read data valid
``s_axil_rready``        in     1     Read data ready
``s_axil_rdata``         out    32    Read data
``s_axil_rresp``         out    2     Read response
=======================  =====  ====  =========================================

The write address and write data channels are accepted independently, in
either order or in the same cycle. The port holds one write at a time. Once a
channel has taken its transfer, its ready stays low until the write response
has been accepted, so a write presented before the previous response is taken
waits for it. A write takes effect when ``s_axil_bvalid`` rises. A read whose
address is accepted before that cycle returns the value before the write, and
a read accepted in that cycle or later returns the value after it. Reads are
served one at a time, independently of writes.

2. Input job format
===================

2.1 Header beat
---------------

The first beat of every job is the header, laid out as follows. Bit 0 is the
least significant bit of ``s_axis_tdata``.

==========  ==========  ========================================================
Bits        Field       Legal values
==========  ==========  ========================================================
15:0        tag         Any. Returned in the status beat.
31:16       K           Multiple of 8, 40 to 6,144
47:32       F           Filler count, 0 to 63 and less than K
63:48       f1          QPP coefficient, odd and less than K
79:64       f2          QPP coefficient, even and less than K
83:80       max_iter    Maximum full iterations, 1 to 15
84          alg         0 Log-MAP, 1 scaled max-log-MAP
86:85       crc_sel     0 none, 1 polynomial A, 2 polynomial B, 3 illegal
88:87       stop_mode   0 off, 1 CRC, 2 agreement, 3 CRC or agreement
127:89      reserved    Must be zero
==========  ==========  ========================================================

The coefficients must make Pi(j) = (f1 j + f2 j^2) mod K a permutation of
0 to K - 1. The block checks only the ranges and parities above. A pair that
passes these checks but is not a permutation decodes to unspecified bits,
with unspecified iterations and CRC verdict, and never affects another job.

2.2 LLR beats
-------------

After the header come the 3K + 12 channel LLRs, sixteen per beat. LLR number
n (counted from 0) is in beat 1 + floor(n / 16), bits 8 (n mod 16) + 7 to
8 (n mod 16). Unused bytes of the last beat must be zero and are ignored.
A job therefore has 1 + ceil((3K + 12) / 16) beats, and ``tlast`` must be high
on its last beat only.

The LLRs come in the following order.

==================  =========================================================
LLR numbers         Content
==================  =========================================================
0 to K - 1          Systematic x(k), k = 0 to K - 1
K to 2K - 1         First parity z(k), k = 0 to K - 1
2K to 3K - 1        Second parity z'(j), j = 0 to K - 1, in interleaved order
3K to 3K + 5        Tails of encoder 1: x(K), z(K), x(K+1), z(K+1), x(K+2), z(K+2)
3K + 6 to 3K + 11   Tails of encoder 2: x'(K), z'(K), x'(K+1), z'(K+1), x'(K+2), z'(K+2)
==================  =========================================================

Every LLR is a two's complement byte with two fractional bits, so the value
4 stands for 1.0. A positive LLR favours bit 0, so an ideal LLR is
2 y / sigma^2 for a received BPSK value y = 1 - 2b plus noise of variance
sigma^2.

2.3 Filler bits
---------------

The first F bits of the code block are filler bits, known to be 0. The block
replaces the systematic and first-parity LLRs of positions 0 to F - 1 by +31
whatever the stream carries. The second parity is used as received.

3. Output job format
====================

3.1 Hard-bit beats
------------------

A decoded job produces K - F hard bits, for natural positions F to K - 1.
Output bit number m (m = 0 to K - F - 1, position F + m) is bit m mod 64 of
beat floor(m / 64). Bits past the last one in the last hard-bit beat are
zero. ``tuser`` and ``tlast`` are low on hard-bit beats.

3.2 Status beat
---------------

Every job ends with one status beat, with ``tuser`` and ``tlast`` high, laid
out as follows. A job that was rejected has the status beat only.

==========  =============  ====================================================
Bits        Field          Description
==========  =============  ====================================================
15:0        tag            Tag of the header
20:16       halves         Half-iterations run, 1 to 30; 0 for a rejected job
21          crc_checked    1 when the header selected a CRC polynomial and
                           the job was decoded
22          crc_pass       1 when crc_checked and the output bits pass the CRC
23          aborted        1 when the job was cut short by a soft reset
27:24       err            Error code (section 6)
31:28       reserved       Zero
47:32       K              K of the header
63:48       reserved       Zero
==========  =============  ====================================================

4. Decoding
===========

This section fixes the decoding arithmetic. A model that follows it gives
the same hard bits, half-iteration count and CRC verdict as the block for
every job.

4.1 Constituent code
--------------------

Both constituent encoders are the LTE recursive systematic encoder with
feedback 1 + D^2 + D^3 and feedforward 1 + D + D^3. Its state is three bits
(s1, s2, s3), numbered s = 4 s1 + 2 s2 + s3. For input bit u the encoder
computes the feedback a = u xor s2 xor s3 and the parity z = a xor s1 xor s3,
then moves to state (a, s1, s2). During termination the input is
u = s2 xor s3, which makes a = 0.

4.2 Channel values
------------------

Every input LLR v is saturated to -31 to +31. Filler positions are then
forced as in section 2.3. In what follows Ls(k) is the systematic LLR,
Lp1(k) and Lp2(j) the parities and T1(0..5), T2(0..5) the tails, all in the
range -31 to +31.

4.3 Geometry and windows
------------------------

The number of workers N is the largest power of two, at most 32, that divides
K and gives K / N >= 32. A reduced build with NW workers (section 5, CONFIG)
takes N at most NW instead of 32. The sub-block length is W = K / N. Worker i
(i = 0 to N - 1) owns trellis steps iW to iW + W - 1 of the code it decodes,
numbered t = 0 to W - 1 within the sub-block. Boundary t lies before step t,
so boundaries 0 and W are the worker boundaries.

The middle boundary S0 = ceil(W / 2) splits the sub-block into segment 0
(steps 0 to S0 - 1) and segment 1 (steps S0 to W - 1, S1 = floor(W / 2)
steps). Both segments are decoded outward from S0. Each segment runs a stream
recursion over all its steps in read order and a windowed recursion in the
opposite direction, one window behind. The following table gives the
recursions of each segment.

=======  ==================  =================  ==================  ============
Segment  Read order          Stream recursion   Windowed recursion  Output order
                                                                    in a window
=======  ==================  =================  ==================  ============
0        S0 - 1 down to 0    beta from S0       alpha               Ascending
1        S0 up to W - 1      alpha from S0      beta                Descending
=======  ==================  =================  ==================  ============

The outputs of a step (section 4.10) take alpha(t) from the windowed pass and
beta(t + 1) from the stream in segment 0, and alpha(t) from the stream and
beta(t + 1) from the windowed pass in segment 1. Up to nine steps of each
segment next to S0 take the stream's metric from the acquired stream start
instead (section 4.8).

A segment of S steps is divided into ceil(S / 16) windows, laid out in read
order from S0. The first window, which touches S0, has
f = S - 16 (ceil(S / 16) - 1) steps and every other window has 16 steps. The
windows of segment 1 are steps S0 to S0 + f - 1, then S0 + f to S0 + f + 15
and so on up to W - 1. The windows of segment 0 are steps S0 - f to S0 - 1,
then S0 - f - 16 to S0 - f - 1 and so on down to step 0.

For example, W = 33 gives S0 = 17, so segment 0 has 17 steps in the two
windows listed below in read order.

======  =====  ===============================  ===============  ================
Window  Steps  Alpha pass starts from           Alpha pass ends  Stored by the
                                                                 alpha pass
======  =====  ===============================  ===============  ================
First   16     alpha(16), acquisition over      alpha(17)        alpha(17), which
               step 15 from the stored                           is alpha(S0)
               alpha(15)
Second  0-15   alpha(0), fresh from worker      alpha(16)        alpha(15)
               i - 1 (section 4.8)
======  =====  ===============================  ===============  ================

The beta stream of this segment starts from beta(17), runs over steps 16 down
to 0 and ends with beta(0), which is handed to worker i - 1.

4.4 Half-iterations
-------------------

Decoding alternates between decoder 1 (D1), which decodes the first code on
the natural order, and decoder 2 (D2), which decodes the second code on the
interleaved order. Half-iterations are numbered h = 1, 2, 3 and so on; odd h is
D1 and even h is D2. Without early stop a job runs 2 max_iter half-iterations.

In D1, step t of worker i is natural position k = iW + t. It uses
Ls(k), Lp1(k) and the a priori La(k) = E(k), and writes E(k).

In D2, step t of worker i is interleaved position j = iW + t, which stands for
natural position k = Pi(j). It uses Ls(Pi(j)), Lp2(j) and La = E(Pi(j)),
and writes E(Pi(j)).

E is the extrinsic memory, one value per natural position. In half-iteration
1 every La is 0.

4.5 Branch metrics
------------------

For step k with inputs Ls, Lp and La, the branch from state s with input
u and parity z has the metric

  gamma(s, u) = (u == 0 ? Ls + La : 0) + (z == 0 ? Lp : 0)

and its partial metric, used for the LLR, is

  gp(s, u) = (z == 0 ? Lp : 0).

All metrics are integers in units of 0.25.

4.6 The max* operator
---------------------

For Log-MAP, max*(a, b) = max(a, b) + T(d) with d = abs(a - b), and the
correction table below. For max-log-MAP, T is zero everywhere.

=============  ===  ===  ===  ===  ===  ===  ===  ===  ===  ======
d              0    1    2    3    4    5    6    7    8    9 up
=============  ===  ===  ===  ===  ===  ===  ===  ===  ===  ======
T              3    2    2    2    1    1    1    1    1    0
=============  ===  ===  ===  ===  ===  ===  ===  ===  ===  ======

The table is round(4 ln(1 + exp(-d / 4))) for d in units of 0.25.

4.7 Recursions
--------------

Forward and backward metrics are vectors of 8 integers, one per state.
alpha(k) belongs to the boundary before step k and beta(k) to the boundary
before step k, so step k joins alpha(k) to alpha(k + 1) and beta(k + 1) to
beta(k).

  alpha(k + 1)(s') = max* over the two pairs (s, u) that lead to s' of
  alpha(k)(s) + gamma_k(s, u)

  beta(k)(s) = max*( beta(k + 1)(next(s, 0)) + gamma_k(s, 0),
  beta(k + 1)(next(s, 1)) + gamma_k(s, 1) )

Since max* is symmetric, the order of its two operands does not matter. Only
differences between the entries of a vector matter, because every output
below is a difference. The block keeps the vectors modulo 1,024, which gives
the same results as unbounded integers.

A boundary vector is a vector normalized to state 0 and saturated: entry s is
sat(v(s) - v(0), -64, +63) for s = 1 to 7, and entry 0 is 0. The uniform
vector is all zero. The known-state vector is 0 for state 0 and -64 for the
others.

4.8 Initial values
------------------

Every recursion of a segment starts from a boundary vector. A stored value
comes from the previous half-iteration of the same decoder (the "previous
iteration" below). A fresh value is computed by a neighbour in the same
half-iteration and is handed over as a boundary vector.

The following table gives the start of each recursion of worker i.

===========================================  ===================================
Start                                        Value
===========================================  ===================================
Segment 0 stream, beta(S0)                   Stored beta(S0) of worker i
Segment 1 stream, alpha(S0)                  Stored alpha(S0) of worker i
Segment 0 alpha pass, last window, alpha(0)  Fresh alpha(W) of worker i - 1,
                                             the end of its segment 1 stream.
                                             The known-state vector for i = 0.
Segment 1 beta pass, last window, beta(W)    Fresh beta(0) of worker i + 1,
                                             the end of its segment 0 stream.
                                             The tail vector of the decoder
                                             for i = N - 1.
Segment 0 alpha pass, other windows          Acquisition step (below)
Segment 1 beta pass, other windows           Acquisition step (below)
===========================================  ===================================

For a window other than the last of its segment, let b be the first step read
of the next window in read order. The acquisition step runs one recursion step
over step b, with the branch metrics of the current half-iteration, from a
stored value:

* segment 1: beta(b) = the backward step over b from the stored beta(b + 1);
* segment 0: alpha(b + 1) = the forward step over b from the stored alpha(b).

The windowed pass of the window then starts from the result.

Each stream also has an acquired start. It is computed from a stored value
over the first six steps that the other segment reads, and the first nine
metrics of the stream are recomputed from it. These fixed-up metrics replace
the stream's metrics in the step outputs (section 4.10), while the stream
itself runs on from the start given in the table above.

* segment 1: alpha'(S0) is the boundary vector of the result of six forward
  steps over steps S0 - 6 to S0 - 1 (ascending), with the branch metrics of
  the current half-iteration, from the stored alpha(S0 - 6). Then
  alpha'(t + 1) is the forward step over t from alpha'(t), for t = S0 to
  S0 + 7. The outputs of step t = S0 + j (j = 0 to 8) use alpha'(t) as
  alpha(t).
* segment 0: beta'(S0) is the boundary vector of the result of six backward
  steps over steps S0 + 5 down to S0 from the stored beta(S0 + 6). Then
  beta'(t) is the backward step over t from beta'(t + 1), for t = S0 - 1
  down to S0 - 8. The outputs of step t = S0 - 1 - j (j = 0 to 8) use
  beta'(t + 1) as beta(t + 1).

Only alpha'(S0) and beta'(S0) are boundary vectors. The fix-up steps are
ordinary recursion steps (section 4.7).

When the first window of a segment has fewer than 16 steps, the steps of
that window keep the stream's metrics. The other steps among the nine still
use the fixed-up metrics, which are computed through all nine steps as
above.

The following table lists the values stored for the next iteration of the
same decoder. Each is a boundary vector, kept per worker and decoder.

=======================  ====================================================
Stored value             Produced by
=======================  ====================================================
alpha(S0)                Segment 0 alpha pass over its first window, at its
                         last step (S0 - 1)
beta(S0)                 Segment 1 beta pass over its first window, at its
                         last step (S0)
alpha(b), segment 0      The alpha pass over every window other than the
                         first, one step before it ends, with b the highest
                         step of that window
beta(b + 1), segment 1   The beta pass over every window other than the
                         first, one step before it ends, with b the lowest
                         step of that window
alpha(S0 - 6)            Segment 0 alpha pass, at its step over step S0 - 7
beta(S0 + 6)             Segment 1 beta pass, at its step over step S0 + 6
=======================  ====================================================

When a first window has 5 steps, alpha(S0 - 6) or beta(S0 + 6) is the same
value as the inner-window entry stored at that position.

The stream ends alpha(W) and beta(0) are handed to the neighbours within the
half-iteration and are not stored. Worker N - 1's alpha(W) and worker 0's
beta(0) are not used.

In the first half-iteration of each decoder (h = 1 and h = 2) every stored
value reads as the uniform vector. Fresh values, the known-state vector and
the tail vector are used as computed in every half-iteration.

With K = 40 there is one worker (N = 1, W = 40, S0 = S1 = 20), which is both
worker 0 and worker N - 1. Segment 0 has windows 16 to 19 and 0 to 15, segment
1 has windows 20 to 23 and 24 to 39. The alpha pass of window 0 to 15 starts
from the known-state vector and the beta pass of window 24 to 39 from the tail
vector. Both first windows have 4 steps, so steps 20 to 23 and 19 down to 16
use the stream's metrics, steps 24 to 28 use alpha'(24) to alpha'(28), and
steps 15 down to 11 use beta'(16) down to beta'(12). The worker stores
alpha(20), beta(20), alpha(15), beta(25), alpha(14) and beta(26).

4.9 Tail vectors
----------------

The tail vector of decoder 1 is computed once per job from T1. Starting from
the known-state vector at boundary K + 3, three backward steps run over tail
steps K + 2, K + 1 and K with Ls = T1(2m), Lp = T1(2m + 1) for step K + m
and La = 0. Each state has one branch in termination (u = s2 xor s3), so a
step is beta(k)(s) = beta(k + 1)(next(s, u)) + gamma_k(s, u) with no max*.
The result at boundary K, taken as a boundary vector, is the tail vector.
Decoder 2 does the same with T2.

4.10 Outputs of a step
----------------------

For step k, with alpha(k) and beta(k + 1) each normalized to state 0
(subtract entry 0, no saturation), let

  M(u) = max*-tree over s = 0 to 7 of alpha(k)(s) + gp(s, u) + beta(k + 1)(next(s, u))

where the tree is ((t0, t1), (t2, t3)), ((t4, t5), (t6, t7)) with t_s the term of
state s, each pair combined by max*. Then

* Le = M(0) - M(1), the raw extrinsic;
* Lapp = Le + Ls + La, and the hard decision is 1 when Lapp < 0, else 0;
* for Log-MAP, E = sat(Le, -63, +63);
* for max-log-MAP, E = sat(floor((3 Le + 2) / 4), -63, +63).

E is written to the extrinsic memory at the step's natural position, and the
hard decision is the output bit of that position for this half-iteration.

4.11 Early stop
---------------

The CRC of a bit sequence is the remainder of its polynomial division by the
selected 24-bit generator, with the first bit of the sequence as the highest
power and a zero initial remainder. A sequence passes when the remainder is
zero. Polynomial register format is in section 5.

The early-stop mode acts as follows.

* CRC (modes 1 and 3): after every D1 half-iteration the K hard decisions of
  that half-iteration, positions 0 to K - 1, are checked. On a pass the job
  stops with that half-iteration's bits.
* Agreement (modes 2 and 3): after every half-iteration from h = 2 on, the
  hard decisions are compared with those of half-iteration h - 1 at all K
  positions. When all agree the job stops with half-iteration h's bits.
* Otherwise the job stops after half-iteration 2 max_iter.

The status field halves is the number of the half-iteration whose bits are
output. crc_pass is computed over the K - F output bits with the polynomial
the header selected, independently of the early-stop mode.

5. Registers
============

The registers are 32 bits wide at the byte offsets below. Reads of reserved
bits return zero. Writes use ``wstrb`` byte by byte.

===========  =============  ======  ==========  ================================
Offset       Name           Access  Reset       Description
===========  =============  ======  ==========  ================================
0x000        ID             RO      0x445A4754  Block identifier
0x004        VERSION        RO      0x00010000  Version 1.0
0x008        CONFIG         RO      NW          Bits 5:0 physical workers
0x00C        CTRL           RW      0x00000000  Bit 0 soft_reset, bit 1
                                                clear_counters (reads 0)
0x010        STATUS         RO      0x00000000  Bit 0 busy, bit 1 in soft
                                                reset, bit 2 input in packet,
                                                bit 3 output in packet
0x014        CRC_POLY_A     RW      0x00864CFB  Bits 23:0 polynomial A
0x018        CRC_POLY_B     RW      0x00800063  Bits 23:0 polynomial B
0x01C        ERR_STATUS     W1C     0x00000000  Bit e set when a status beat
                                                with error code e is sent,
                                                e = 1 to 11
0x020        JOBS_IN        RO      0x00000000  Headers accepted
0x024        JOBS_OUT       RO      0x00000000  Status beats sent
0x028        JOBS_ERR       RO      0x00000000  Jobs rejected with codes 1 to 10
0x02C        JOBS_ABORTED   RO      0x00000000  Jobs aborted or dropped by soft
                                                reset
0x030        CRC_FAILS      RO      0x00000000  Status beats with crc_checked
                                                and not crc_pass
===========  =============  ======  ==========  ================================

A polynomial register holds the coefficients of D^23 (bit 23) down to D^0
(bit 0) of a generator whose D^24 coefficient is 1. The reset values are
the LTE CRC24A and CRC24B generators.

The counters are 32 bits and wrap. Writing 1 to CTRL.clear_counters clears
all five in the cycle after the write. A job dropped by a soft reset without
a status beat sets no ERR_STATUS bit.

STATUS.busy is high while the decoder holds a job or has one ready to start,
and low while a job only loads, waits for the output or is being sent.
STATUS bit 2 is high while the input is inside a job, after its header and
before its ``tlast``. STATUS bit 3 is high from the cycle after the first beat
of a job is presented on the output until its status beat is accepted.

A read or write of an offset not in the table answers SLVERR, and a read
returns zero. A write to a read-only register answers OKAY and changes
nothing. The two low address bits are ignored.

6. Errors
=========

The header is checked when it is accepted. A job with a bad header, or whose
``tlast`` does not come with the expected last beat, is consumed through its
``tlast`` beat and answered by a status-only output packet, in order with the
other jobs. When several checks fail, the lowest code is reported.

=====  ============  ============================================================
Code   Name          Cause
=====  ============  ============================================================
0      NONE          Job decoded
1      K             K not a multiple of 8 or outside 40 to 6,144
2      FILLER        F above 63 or not below K
3      F1            f1 even or not below K
4      F2            f2 odd or not below K
5      ITER          max_iter zero
6      CRC_SEL       crc_sel 3
7      STOP          stop_mode 1 or 3 with crc_sel 0
8      RESERVED      Reserved header bits not zero
9      SHORT         ``tlast`` before the expected last beat
10     LONG          No ``tlast`` on the expected last beat; the job is consumed
                     through the next ``tlast``
11     ABORTED       Cut short by a soft reset
=====  ============  ============================================================

Every check uses the whole header field, so K = 8,232 (0x2028) is rejected
with code 1 although its low 13 bits read 40. A job with a header error
(codes 1 to 8) is not checked for length. The status beat of a rejected job
carries the 16-bit K field of its header.

7. Ordering, concurrency and reset
==================================

7.1 Ordering
------------

Jobs leave in the order their headers were accepted, each with its own tag.
Rejected and aborted jobs keep their place in that order.

7.2 Throughput
--------------

The input port takes a header while a half of the LLR buffer is free. The
job's LLRs are then written into that half one word of up to 16 LLRs per
cycle: ceil(W / 16) words for each worker in each of the three streams, the
last of them short when W is not a multiple of 16, and one word of tail LLRs.
The port takes one beat per cycle while these writes keep up and holds
``s_axis_tready`` low while they catch up. A job whose W is a multiple of 16
has as many words as LLR beats and loads at one beat per cycle. Any other job
has 3N ceil(W / 16) + 1 - ceil((3K + 12) / 16) more words than LLR beats,
about 3N (16 - (W mod 16)) / 16, and waits about that many cycles while it
loads. A job whose header follows the previous job's last beat at once also
waits a few cycles near its start while the last words of that job are
written: one cycle behind a job whose W is a multiple of 16, so two K = 6,144
jobs take their 2,308 beats in 2,309 cycles.

The next job loads while the current one decodes. Every job, a rejected one
included, holds a hard-bit half until its status beat is sent, so output
backpressure stalls decoding once two jobs of any kind wait for the output. With
``m_axis_tready`` held low the block takes four jobs of any kind and then
holds ``s_axis_tready`` low.

7.3 Concurrent requests
-----------------------

The following rules settle requests that meet on one resource.

* A polynomial register write and a header acceptance: a header accepted
  before the cycle in which ``s_axil_bvalid`` of the write rises takes the
  old polynomial, and a header accepted in that cycle or later takes the new
  one, as for reads (section 1.4). A header keeps its polynomial for both its
  in-loop check and its status verdict, whatever is written later.
* An AXI4-Lite write and a read of the same register: the read returns the
  value before the write when its address is accepted before
  ``s_axil_bvalid`` of the write rises, and the value after it otherwise
  (section 1.4).
* Counter events and a clear_counters write in the same cycle: the clear
  wins and the events of that cycle are not counted.
* ERR_STATUS: a set and a write-one-to-clear of the same bit in the same cycle
  leave the bit set.

7.4 Reset
---------

While ``aresetn`` is low every port is in reset: ``s_axis_tready``,
``m_axis_tvalid``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axil_bvalid`` and ``s_axil_rvalid`` are low, and no transfer is accepted.
Every register takes its reset value and every job in the block is lost.

Writing 1 to CTRL.soft_reset holds the decoder in reset until 0 is written.
The registers keep their contents and the register port works normally.
During soft reset ``s_axis_tready`` is low. Jobs whose output has not started
are dropped and counted in JOBS_ABORTED.

The release of ``aresetn`` is synchronized to ``aclk``, and the decoder's own
reset, which the soft reset also drives, is synchronized again behind it, so
the register port leaves reset before the input port. The following table
gives the first rising edge of ``aclk`` at which each port can take a
transfer. After a block reset, edge 0 is the first rising edge that samples
``aresetn`` high. After a soft reset, edge 0 is the edge that takes the CTRL
write of 0 to soft_reset, that is the later of its address and data transfers.
The ready signals are low at every earlier edge and high at the given edge, so
a transfer presented before that edge is taken at it.

==================  ===========  ==========
Ready signal        Block reset  Soft reset
==================  ===========  ==========
``s_axil_awready``  Edge 3       Not reset
``s_axil_wready``   Edge 3       Not reset
``s_axil_arready``  Edge 3       Not reset
``s_axis_tready``   Edge 5       Edge 5
==================  ===========  ==========

A soft reset keeps both streams framed, because their neighbours are not
reset with the block.

* If the input was inside a job (after its header, before its ``tlast``), the
  block discards the input beats after the soft reset ends through the next
  ``tlast``. That job produces no output.
* If the output was inside a job (a hard-bit beat sent, the status beat not),
  a beat that is valid stays valid until it is accepted, and the packet is
  then closed by a status beat with aborted = 1 and err = 11, with the tag of
  the job and halves 0. That job counts in JOBS_ABORTED.

The soft reset takes effect at most three cycles after ``s_axil_bvalid`` of
the CTRL write rises. A testbench must accept either outcome for a beat that is
presented or accepted in those cycles, and for a register read whose address
is accepted up to four cycles after that rise (the job counters and
STATUS.busy).
