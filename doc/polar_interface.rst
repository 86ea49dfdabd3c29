==========================================
Dziggetai-TDEC polar decoder interface
==========================================

The polar decoder (``dzg_polar``) decodes the polar-coded code blocks of NR
uplink control information on PUCCH and PUSCH, as 3GPP TS 38.212 defines them
in clauses 5.3.1, 5.4.1 and 6.3.1, by CRC-aided successive-cancellation list
decoding with up to L_MAX paths. A job enters on a 128-bit AXI4-Stream port as
one header beat followed by the N soft values of the codeword, and leaves on a
64-bit AXI4-Stream port as the A payload bits of the chosen path followed by
one status beat. Jobs leave in the order they arrived. A 32-bit AXI4-Lite port
holds the identification, control, error status and job counters.

This document specifies everything that is visible at the ports, including the
code construction and the decoding arithmetic to the bit, so that a reference
model and a testbench can be written from it alone.

1. Ports
========

1.1 Clock, reset and build parameters
-------------------------------------

The block has one clock and one reset, listed in the following table.

=============  =====  ====  ==================================================
Signal         Dir    Bits  Description
=============  =====  ====  ==================================================
``aclk``       in     1     Clock, 384 MHz nominal. Every port is sampled on
                            its rising edge.
``aresetn``    in     1     Asynchronous reset, active low. Release is
                            synchronized inside the block.
=============  =====  ====  ==================================================

The build parameters are given in the following table. They are readable in
the CONFIG register. Builds with a smaller N_MAX serve the formal proofs only.
They clamp n to log2 N_MAX, and a code whose K + n_PC exceeds the positions
left is outside their scope.

=========  =======  ==========================================================
Parameter  Product  Meaning
=========  =======  ==========================================================
N_MAX      1,024    Largest code length, fixed by the standard
L_MAX      8        Number of paths. A build with L_MAX = 4 serves the layout.
P          32       LLR processing elements per path
=========  =======  ==========================================================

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
``m_axis_tdata``       out    64    Payload bits or status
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

==========  ========  =========================================================
Bits        Field     Legal values
==========  ========  =========================================================
15:0        tag       Any. Returned in the status beat.
31:16       A         Payload bits, 12 to 1,012
47:32       E         Rate-matched length, K + n_PC to 8,192 (section 3.1)
55:48       list      List size L_job: 1, 2, 4 or 8, at most L_MAX
127:56      reserved  Must be zero
==========  ========  =========================================================

Every other code parameter is derived from A and E as section 3 gives, so
software cannot describe an inconsistent code. A is the payload of one code
block. A UCI payload that the standard segments into two code blocks is sent
as two jobs, each with its own A, E and CRC, and the filler bit that the
standard places ahead of the first block of an odd payload counts in that
block's A.

2.2 LLR beats
-------------

After the header come the N soft values of the codeword d_0 to d_(N-1) in
natural order, sixteen per beat, where N is the code length of section 3.1.
LLR number m belongs to d_m. It is in beat 1 + floor(m / 16), bits
8 (m mod 16) + 7 to 8 (m mod 16). A job therefore has 1 + N / 16 beats, and
``tlast`` must be high on its last beat only.

Every LLR is a two's complement byte. A positive LLR favours bit 0. Upstream
has undone the coded-bit interleaver, bit selection and sub-block interleaver
of 3GPP TS 38.212, clause 5.4.1, and combined repetitions, so the stream holds
one value per codeword bit. The values at positions that rate matching did not
send are ignored (section 4.1). The recommended scaling, with which the
accuracy results of the architecture document are measured, is given in
section 4.2.

3. Code parameters and construction
===================================

3.1 Derived parameters
----------------------

The block derives the parameters of the following table from A and E with the
rules of 3GPP TS 38.212, clauses 5.3.1 and 6.3.1. Every comparison is made on
integers.

==============  ==============================================================
Parameter       Rule
==============  ==============================================================
L_CRC           6 when A <= 19 (CRC6), else 11 (CRC11)
K               A + L_CRC
n_PC            3 when A <= 19, else 0
n_PC^wm         1 when A <= 19 and E - K + 3 > 192, else 0
n1              c - 1 when 8 E <= 9 * 2^(c - 1) and 16 K < 9 E, else c,
                where c = ceil(log2 E)
n2              ceil(log2 (8 K))
n               max(min(n1, n2, 10), 5), and N = 2^n
mode            repetition when E >= N, puncturing when E < N and
                16 K <= 7 E, shortening otherwise
==============  ==============================================================

E must be at least K + n_PC, because the standard does not configure a code
with more information and parity-check bits than coded bits.

3.2 Sub-block interleaver
-------------------------

The sub-block interleaver of 3GPP TS 38.212, clause 5.4.1.1, maps position n
of the interleaved sequence to position J(n) of the codeword, with

    J(n) = P(i) * (N / 32) + (n mod (N / 32)),  i = floor(32 n / N)

and P(i) from Table 5.4.1.1-1 of the standard. The inverse J^-1(d) of a
codeword position d follows from the inverse pattern the same way.

3.3 Unsent positions
--------------------

The positions that rate matching did not send are the following.

* Puncturing: the codeword positions J(n) for n = 0 to N - E - 1. Their LLRs
  are forced to zero.
* Shortening: the codeword positions J(n) for n = E to N - 1. Their LLRs are
  forced to +CH_MAX (full confidence for bit 0).
* Repetition: none.

3.4 Frozen, information and parity-check positions
--------------------------------------------------

The construction follows 3GPP TS 38.212, clause 5.3.1.2, with I_IL = 0.

#. Q^N is the subsequence of Table 5.3.1.2-1 of the standard holding the
   indices below N, in the table's order of ascending reliability.
#. The set Q_F,tmp of positions frozen by rate matching is empty for
   repetition. For shortening it holds J(n) for n = E to N - 1. For
   puncturing it holds J(n) for n = 0 to N - E - 1, and in addition the
   positions 0 to T - 1, where T = ceil(3N/4 - E/2) when E >= 3N/4 and
   T = ceil(9N/16 - E/4) otherwise. In integers, T = floor((3N - 2E + 3) / 4)
   and T = floor((9N - 4E + 15) / 16).
#. Q_I holds the K + n_PC most reliable positions of Q^N that are not in
   Q_F,tmp. Every other position is frozen.
#. When n_PC = 3, the n_PC - n_PC^wm least reliable positions of Q_I are
   parity-check (PC) positions. When n_PC^wm = 1, one more PC position is
   taken from the K most reliable positions of Q_I: the one whose index has
   the fewest ones in binary (the row weight of G_N is 2 to that number), and
   among several with equally few, the most reliable.
#. The remaining K positions of Q_I carry the information bits c_0 to
   c_(K-1) in increasing order of position.

A node of the code tree at stage s (section 4.3) is rate-0 when all of its
2^s leaves are frozen.

3.5 Information bits
--------------------

The information bits are the payload a_0 to a_(A-1) followed by the L_CRC
parity bits of 3GPP TS 38.212, clause 5.1, with a_0 as the highest power and a
zero initial remainder. The generators are given below as the coefficients of
D^(L-1) down to D^0 of a generator whose D^L coefficient is 1.

======  ==  =========
CRC     L   Generator
======  ==  =========
CRC6    6   0x21
CRC11   11  0x621
======  ==  =========

The PC bits and the codeword follow the encoding loop of clause 5.3.1.2 and
d = u G_N, where G_N is the n-th Kronecker power of [[1, 0], [1, 1]].

3.6 Worked examples
-------------------

The following table gives the derived parameters of five jobs: one for each
rate-matching case, puncturing on both sides of E = 3N/4, and one with the
extra parity-check bit. D is the decode time of section 4.6 with P = 32.

====  ====  ====  ====  ====  =======  ==========  ====  ====
A     E     N     K     n_PC  n_PC^wm  Mode        T     D
====  ====  ====  ====  ====  =======  ==========  ====  ====
12    72    64    18    3     0        repetition  --    107
24    100   128   35    0     0        puncturing  46    193
12    44    64    18    3     0        puncturing  25    107
20    44    64    31    0     0        shortening  --    145
16    240   256   22    3     1        puncturing  72    161
====  ====  ====  ====  ====  =======  ==========  ====  ====

The position sets of these jobs are given in the following table. Positions
are codeword indices, and Q_F,tmp is the set frozen by rate matching.

=========  =============================  ===========================================  ==============
A, E       Q_F,tmp                        Information positions                        PC positions
=========  =============================  ===========================================  ==============
12, 72     none                           29 to 31, 43, 45 to 47, 51, 53 to 55,        27, 39, 56
                                          57 to 63
24, 100    0 to 45                        47, 55, 59, 61 to 63, 79, 87, 91 to 95,      none
                                          103, 106 to 111, 113 to 127
12, 44     0 to 24, 32, 33                29 to 31, 43, 45 to 47, 51, 53 to 55,        27, 39, 56
                                          57 to 63
20, 44     30, 31, 46 to 63               7, 11 to 15, 18 to 29, 33 to 45              none
16, 240    0 to 71                        127, 190, 191, 221 to 223, 231, 235,         215, 219, 248
                                          237 to 239, 243, 245 to 247, 249 to 255
=========  =============================  ===========================================  ==============

The cases are derived as follows.

* A = 12, E = 72. N = 64 because 8E = 576 <= 9 x 2^6 and 16K = 288 < 9E.
  Since E > N, the first E - N = 8 interleaved bits y_0 to y_7 are sent twice
  and their two LLRs are added upstream. No position is frozen by rate
  matching.
* A = 24, E = 100. 16K = 560 <= 7E = 700 gives puncturing, and 4E = 400 >=
  3N = 384 gives T = ceil(96 - 50) = 46. The punctured bits n = 0 to 27 are
  the positions 0 to 27, all inside 0 to T - 1 = 45.
* A = 12, E = 44. 4E = 176 < 3N = 192 gives T = ceil(36 - 11) = 25. The
  punctured bits n = 0 to N - E - 1 = 19 are the positions 0 to 17 and, from
  P(9) = 16, the positions J(18) = 32 and J(19) = 33. Both lie above T - 1
  = 24, so a loop that stops one short, or a low range that ends one short,
  gives a different code.
* A = 20, E = 44. 16K = 496 > 7E = 308 gives shortening. The shortened bits
  n = 44 to 63 are the positions 30 and 31 (from P(22) = 15), 46 and 47 (from
  P(23) = 23) and 48 to 63.
* A = 16, E = 240. E - K + 3 = 221 > 192 gives n_PC^wm = 1. Q_I holds 25
  positions, which in ascending reliability begin 215, 219, 231, 248, 190.
  The two least reliable, 215 and 219, are PC positions. The K = 22 most
  reliable begin at 248, which has five ones (row weight 32), fewer than any
  other of them, so 248 is the third PC position. Position 231 is neither
  among the two least reliable nor among the K most reliable, and carries an
  information bit.

4. Decoding
===========

4.1 Channel values
------------------

Each LLR of the stream is saturated to the channel range
[-CH_MAX, +CH_MAX], so -128 becomes -CH_MAX. Then the unsent positions of
section 3.3 are forced, whatever the stream holds there.

4.2 Values and widths
---------------------

The following table gives the widths of the decoder. Every value is two's
complement unless marked unsigned.

=============  ==========  ====================================================
Value          Width       Range
=============  ==========  ====================================================
Channel        CH_W = 5    [-15, +15], CH_MAX = 15
Stage LLR      LLR_W = 7   [-63, +63], LLR_MAX = 63
Path metric    16          Unsigned, at most N x 63 = 64,512
=============  ==========  ====================================================

The recommended input scaling is an LLR of 3 x 2 y / sigma^2, rounded to the
nearest integer and saturated to a byte, for a received BPSK value
y = 1 - 2b plus noise of variance sigma^2. The widths and the factor were
chosen by the accuracy study of the architecture document, smallest first.

4.3 Code tree and partial sums
------------------------------

The code tree of a job has stages 0 to n. The node at stage s with index v
(0 <= v < 2^(n-s)) covers the leaves v 2^s to (v + 1) 2^s - 1 and has 2^s
LLRs lambda_(s,v)[0 .. 2^s - 1]. The root is the stage-n node, whose LLRs are
the channel values of section 4.1 in natural order. Its children are the nodes
2v (left) and 2v + 1 (right) at stage s - 1. With h = 2^(s-1), a = lambda[m]
and b = lambda[m + h] of the parent, for m = 0 to h - 1:

* left child: f(a, b) = sgn(a) sgn(b) min(abs(a), abs(b)), where the sign is
  negative when exactly one of a and b is negative;
* right child: g(a, b, beta) = sat(b + a) when beta = 0 and sat(b - a) when
  beta = 1, with sat() saturating to [-LLR_MAX, +LLR_MAX], and beta = x_L[m]
  the partial sum of the left child.

The channel values enter f and g sign-extended to LLR_W bits. The partial sums
x of a node are its 2^s codeword bits: a leaf's is its bit, a rate-0 node's
are all zero, and a node whose children have x_L and x_R has
x[m] = x_L[m] xor x_R[m] and x[m + h] = x_R[m].

4.4 Successive-cancellation list decoding
-----------------------------------------

The decoder walks the tree depth first, left child first, with L_job paths at
most. A path is held in a slot 0 to L_job - 1, with an absolute metric PM, an
L_CRC-bit CRC register, a 5-bit PC register y0 to y4 and its partial sums. A
job starts with one active path in slot 0 with every register zero. The
decoder does not descend into a rate-0 node. Each leaf and each rate-0 node is
handled in the order of its first leaf as follows, for every active path.

*Hard decision.* The hard decision of an LLR lambda is 1 when lambda < 0 and
0 otherwise. The penalty of a known bit b at a leaf with LLR lambda is
abs(lambda) when b differs from the hard decision, and 0 otherwise.

*Rate-0 node at stage s.* PM grows by the sum of abs(lambda[m]) over the
node's LLRs with lambda[m] < 0. The node's partial sums are zero. The PC
register rotates 2^s mod 5 times. Without saturation this equals the sum of
the frozen leaves' penalties, but it can differ from leaf-by-leaf decoding
when a g inside the node would saturate, so a model must skip the node as
given here.

*Frozen leaf.* The bit is 0. PM grows by its penalty. The PC register rotates
once.

*PC leaf.* The PC register rotates once, then the bit is y0, then y0 becomes
y0 xor bit, which is 0. PM grows by the penalty of the bit.

*Information leaf.* Each active path l makes two candidates, (l, 0) and
(l, 1), with index 2l + u. The candidate whose bit u equals the hard decision
keeps PM_l. The other has metric PM_l + abs(lambda). The candidates are ranked
by metric, and equal metrics by candidate index, lower first. The first
min(2 x active, L_job) candidates survive, so while 2 x active <= L_job every
candidate survives.

*Slots after an information leaf.* A path with both candidates surviving keeps
(l, 0) in slot l and gives (l, 1) to a free slot. A path with one surviving
candidate keeps it in slot l. A path with none frees slot l. The free slots
are the freed slots and the slots not active before the leaf. The k-th path
that gives a candidate away, counted in increasing slot order, gives it to the
k-th free slot in increasing order. The active slots are therefore always
slots 0 to active - 1, and active = min(2^i, L_job) after i information
leaves. A surviving candidate takes its parent's partial sums, CRC and PC
registers, and then:

* its metric is the candidate's metric;
* its PC register rotates once, then y0 becomes y0 xor u;
* its CRC register r shifts in u: with f = r[L_CRC - 1] xor u,
  r becomes (r << 1) xor (f ? generator : 0), truncated to L_CRC bits;
* its partial sums take u as the leaf's bit.

After the last leaf, the CRC register of a path is zero exactly when its K
information bits pass the CRC of section 3.5.

4.5 Choice of the path
----------------------

At the end of a job every slot 0 to L_job - 1 holds an active path, because
2^K exceeds L_MAX. The paths are ordered by PM, and equal metrics by slot,
lower first. The chosen path is the first in that order whose CRC register is
zero, and crc_pass is 1. If no register is zero, the chosen path is the first
in that order and crc_pass is 0. The rank of the chosen path is the number of
paths before it in that order. The status beat reports its absolute PM,
which is never normalized, so software can compare it with a threshold to
detect discontinuous transmission.

The payload bits are the bits c_0 to c_(A-1) that the chosen path decided at
its information leaves.

4.6 Decode time
---------------

Decode time is specified so that a reference model can predict it. The
decoder issues one operation per cycle, in the walk order of section 4.4. The
operations and their cycles are given in the following table, with R = max(1,
2^s / P).

=====================================  ======  ================================
Operation                              Cycles  Work
=====================================  ======  ================================
Node LLRs at stage s >= 1, f or g      R       One row of P LLRs per cycle, or
                                               the whole node when 2^s <= P
Rate-0 node at stage s >= 1, f or g    R       As above, and the penalty sum
Frozen or PC leaf                      1       The leaf LLR and its bit
Information leaf                       3       The leaf LLR, the selection and
                                               the commit of the survivors
Job end                                3       Choice of the path
=====================================  ======  ================================

A job's decode takes D cycles, the sum of the cycles of its operations and of
its job end, so D = (sum of its operations' cycles) + 3. The first
operation of the next job can issue in the cycle after that, when its LLRs are
loaded, its construction is finished and a traceback buffer is free.
Construction takes at most N / 4 + 16 cycles from the cycle in which the
constructor takes the job's descriptor, which it does once the previous
construction has finished and one of the MAPS = 3 map buffers is free.
The traceback of a decoded job takes K + 8 cycles at most, and its payload
beats then leave at one per cycle while the output is ready.

5. Output job format
====================

5.1 Payload beats
-----------------

A decoded job produces the A payload bits. Payload bit m is bit m mod 64 of
beat floor(m / 64), so a job has ceil(A / 64) payload beats. Bits past the
last payload bit in the last beat are zero. ``tuser`` and ``tlast`` are low on
payload beats. The CRC bits are not sent.

5.2 Status beat
---------------

Every job ends with one status beat, with ``tuser`` and ``tlast`` high, laid
out as follows. A job that was rejected has the status beat only.

==========  ==========  =======================================================
Bits        Field       Description
==========  ==========  =======================================================
15:0        tag         Tag of the header
16          crc_pass    1 when the chosen path passes the CRC
17          aborted     1 when the job was cut short by a soft reset
21:18       err         Error code (section 7)
23:22       reserved    Zero
26:24       rank        Rank of the chosen path (section 4.5)
27          reserved    Zero
31:28       list        L_job of a decoded job
55:32       metric      Absolute path metric of the chosen path
63:56       reserved    Zero
==========  ==========  =======================================================

A status-only beat (a rejected or aborted job) has crc_pass, rank, list and
metric zero.

6. Registers
============

The registers are 32 bits wide at the byte offsets below. Reads of reserved
bits return zero. Writes use ``wstrb`` byte by byte.

===========  ==============  ======  ==========  ===============================
Offset       Name            Access  Reset       Description
===========  ==============  ======  ==========  ===============================
0x000        ID              RO      0x445A504C  Block identifier
0x004        VERSION         RO      0x00000001  Version 0.1
0x008        CONFIG          RO      build       Bits 3:0 L_MAX, bits 11:4
                                                 P, bits 15:12 log2 N_MAX
0x00C        CTRL            RW      0x00000000  Bit 0 soft_reset, bit 1
                                                 clear_counters (reads 0)
0x010        STATUS          RO      0x00000000  Bit 0 busy, bit 1 in soft
                                                 reset, bit 2 input in packet,
                                                 bit 3 output in packet
0x014        ERR_STATUS      W1C     0x00000000  Bit e set when a status beat
                                                 with error code e is sent,
                                                 e = 1 to 7
0x018        JOBS_IN         RO      0x00000000  Headers accepted
0x01C        JOBS_OUT        RO      0x00000000  Status beats sent
0x020        JOBS_ERR        RO      0x00000000  Status beats with error codes
                                                 1 to 6
0x024        JOBS_ABORTED    RO      0x00000000  Jobs aborted or dropped by a
                                                 soft reset
0x028        CRC_FAILS       RO      0x00000000  Status beats with err 0,
                                                 aborted 0 and crc_pass 0
===========  ==============  ======  ==========  ===============================

The counters are 32 bits and wrap. Writing 1 to CTRL.clear_counters clears
all five in the cycle after the write. STATUS.busy is high while any job is
between its header and its status beat. STATUS bit 2 is high while the input
is inside a job, after its header and before its ``tlast``. STATUS bit 3 is
high from the cycle after the first beat of a job is presented on the output
until its status beat is accepted.

A read or write of an offset not in the table answers SLVERR, and a read
returns zero. A write to a read-only register answers OKAY and changes
nothing. The two low address bits are ignored.

7. Errors
=========

The header is checked when it is accepted. A job with a bad header, or whose
``tlast`` does not come with the expected last beat, is consumed through its
``tlast`` beat and answered by a status-only output packet, in order with the
other jobs. When several checks fail, the lowest code is reported.

=====  ============  ============================================================
Code   Name          Cause
=====  ============  ============================================================
0      NONE          Job decoded
1      A             A outside 12 to 1,012
2      E             E below K + n_PC or above 8,192
3      LIST          list not 1, 2, 4 or 8, or above L_MAX
4      RESERVED      Reserved header bits not zero
5      SHORT         ``tlast`` before the expected last beat
6      LONG          No ``tlast`` on the expected last beat. The job is consumed
                     through the next ``tlast``.
7      ABORTED       Cut short by a soft reset
=====  ============  ============================================================

Every check uses the whole header field. Code 2 is checked only when code 1
does not apply. A job with a header error (codes 1 to 4) is not checked for
length and takes no buffer. A job with a length error (codes 5 and 6) keeps
its place in the job order, and its channel bank and map buffer are freed
when it reaches the decode stage.

8. Ordering, concurrency and reset
==================================

8.1 Ordering
------------

Jobs leave in the order their headers were accepted, each with its own tag.
Rejected and aborted jobs keep their place in that order.

8.2 Throughput
--------------

The input port takes a header whenever one of the DESC_DEPTH = 4 descriptor
entries is free, even while no channel bank is free, so that construction can
run ahead. It takes LLR beats at one per cycle while the job's channel bank is
free, at every N. A channel bank is free again when the decode of its job
ends, or when a job with a length error reaches the decoder. The next job
loads and is constructed while the current one
decodes, and a decoded job is traced back and sent while later ones decode.
Every job, a status-only one included, holds an entry of the output job queue
from the start of its decode (or its pass through the decoder) until its
status beat is sent. Output backpressure therefore stalls decoding when both
payload halves wait for the output and each of the TBUFS = 3 traceback buffers
holds a decoded job, or when the output job queue is full of status-only
jobs waiting for the output (eleven jobs).

8.3 Concurrent requests
-----------------------

The following rules settle requests that meet on one resource.

* An AXI4-Lite write and a read of the same register: the read returns the
  value before the write when its address is accepted before
  ``s_axil_bvalid`` of the write rises, and the value after it otherwise
  (section 1.4).
* Counter events and a clear_counters write in the same cycle: the clear
  wins and the events of that cycle are not counted.
* ERR_STATUS: a set and a write-one-to-clear of the same bit in the same cycle
  leave the bit set.
* A soft_reset write while a job is decoding: the job is dropped or aborted
  as section 8.4 gives, whatever its progress.

8.4 Reset
---------

While ``aresetn`` is low every port is in reset: ``s_axis_tready``,
``m_axis_tvalid``, ``s_axil_awready``, ``s_axil_wready``, ``s_axil_arready``,
``s_axil_bvalid`` and ``s_axil_rvalid`` are low, and no transfer is accepted.
Every register takes its reset value and every job in the block is lost.

Writing 1 to CTRL.soft_reset holds the decoder in reset until 0 is written.
The registers keep their contents and the register port works normally.
During soft reset ``s_axis_tready`` is low. Every job in the block is dropped.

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
``s_axis_tready``   Edge 6       Edge 6
==================  ===========  ==========

A soft reset keeps both streams framed, because their neighbours are not
reset with the block.

* If the input was inside a job (after its header, before its ``tlast``), the
  block discards the input beats after the soft reset ends through the next
  ``tlast``. That job produces no output.
* The output rule is per beat. A beat that is valid on the output when the
  soft reset takes effect stays valid, unchanged, until it is accepted. If it
  is a status beat, nothing follows. If it is a payload beat, or no beat is
  valid but a payload beat of the job was already sent, the packet is closed
  by one status beat with aborted = 1 and err = 7, the job's tag and every
  other field zero. No other beat of a dropped job is sent.
* Every job in the block whose status beat was not sent is counted once in
  JOBS_ABORTED, whether it is dropped or closed by an aborted status beat.

The soft reset takes effect at most three cycles after ``s_axil_bvalid`` of
the CTRL write rises. A testbench must accept either outcome for a beat that is
presented or accepted in those cycles, and for a register read whose address
is accepted up to four cycles after that rise (the job counters and
STATUS.busy).
