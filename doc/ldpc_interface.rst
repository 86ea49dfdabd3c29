=========================================
Dziggetai-TDEC LDPC decoder interface
=========================================

The LDPC decoder (``dzg_ldpc``) decodes 5G NR LDPC code blocks of either base
graph at any lifting size Z of 3GPP TS 38.212, Table 5.3.2-1, up to the build
parameter Z_MAX, with layered offset-normalized min-sum. A job enters on a
128-bit AXI4-Stream port as one header beat followed by the channel LLRs, and
leaves on a 64-bit AXI4-Stream port as the decoded information bits in natural
order followed by one status beat. Jobs leave in the order they arrived. A
32-bit AXI4-Lite port holds the identification, control, error status and job
counters.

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

The build parameter Z_MAX (384 for the product) is the number of lanes. A build
accepts every lifting size up to Z_MAX and rejects larger ones. It is readable
in the CONFIG register.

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
31:16       Z           One of the 51 lifting sizes of Table 5.3.2-1, at most
                        Z_MAX
47:32       F           Filler count, below K - 2Z
55:48       M           Layers decoded, 4 to 46 (base graph 1) or 4 to 42
                        (base graph 2)
63:56       max_iter    Maximum iterations, 1 to 31
71:64       alpha       Scaling factor in sixteenths, 1 to 16
79:72       beta        Offset, 0 to 15
80          bg          0 base graph 1, 1 base graph 2
81          stop        0 off, 1 syndrome early stop
83:82       crc_sel     0 none, 1 CRC24A, 2 CRC24B, 3 CRC16
127:84      reserved    Must be zero
==========  ==========  ========================================================

The code block has K = kb Z bits, with kb = 22 for base graph 1 and 10 for
base graph 2, of which the last F are filler bits, so K' = K - F information
bits are output. The code decoded is the one formed by the first M rows of the
base graph and its first kb + M columns, lifted by Z with the shifts of the
set that contains Z (3GPP TS 38.212, section 5.3.2). Base-graph entry (row,
column) with value V becomes a Z x Z circulant with shift P = V mod Z, whose
row i has its one in column (i + P) mod Z.

With a CRC selected, K' must exceed the CRC length (24 for CRC24A and CRC24B,
16 for CRC16).

The recommended defaults are alpha = 13 and beta = 1, with which the accuracy
results of the architecture document are measured. Any legal pair is decoded
exactly as section 4 gives.

2.2 LLR beats
-------------

After the header come the N_L = (kb + M - 2) Z channel LLRs of codeword bits
2Z to (kb + M) Z - 1, sixteen per beat. LLR number n (counted from 0) belongs
to codeword bit 2Z + n, that is column 2 + floor(n / Z), position n mod Z of
the lifted graph. It is in beat 1 + floor(n / 16), bits 8 (n mod 16) + 7 to
8 (n mod 16). A beat may hold the end of one column and the start of the
next. Unused bytes of the last beat must be zero and are ignored. A job
therefore has 1 + ceil(N_L / 16) beats, and ``tlast`` must be high on its last
beat only.

Every LLR is a two's complement byte with two fractional bits, so the value 4
stands for 1.0. A positive LLR favours bit 0, so an ideal LLR is 2 y / sigma^2
for a received BPSK value y = 1 - 2b plus noise of variance sigma^2. Upstream
places zeros where nothing was received. The LLRs of the filler bits (numbers
K' - 2Z to K - 2Z - 1) are present and ignored. The two punctured columns
0 and 1 are not sent.

3. Output job format
====================

3.1 Hard-bit beats
------------------

A decoded job produces the K' hard bits of codeword bits 0 to K' - 1.
Output bit number m is bit m mod 64 of beat floor(m / 64). Bits past the last
one in the last hard-bit beat are zero. ``tuser`` and ``tlast`` are low on
hard-bit beats.

3.2 Status beat
---------------

Every job ends with one status beat, with ``tuser`` and ``tlast`` high, laid
out as follows. A job that was rejected has the status beat only.

==========  =============  ====================================================
Bits        Field          Description
==========  =============  ====================================================
15:0        tag            Tag of the header
20:16       iterations     Iterations run, 1 to 31; 0 for a rejected or
                           aborted job
21          crc_checked    1 when the header selected a CRC and the job was
                           decoded
22          crc_pass       1 when crc_checked and the K' output bits pass the
                           CRC
23          aborted        1 when the job was cut short by a soft reset
27:24       err            Error code (section 6)
28          converged      1 when the stop test of section 4.6 held on the
                           job's last iteration
31:29       reserved       Zero
47:32       Z              Z field of the header
63:48       F              F field of the header
==========  =============  ====================================================

4. Decoding
===========

4.1 Channel values
------------------

Each received LLR x is saturated to the channel value ch = min(max(x, -31),
+31). The channel value of every filler bit is +31. The channel value of the
punctured codeword bits 0 to 2Z - 1 is 0.

4.2 Values and widths
---------------------

The decoder keeps one posterior value APP(j) per codeword bit j < (kb + M) Z
and, for every edge of the lifted graph, a check-to-variable value C2V. The
following table gives the ranges. Every saturation below is symmetric.

=============  ========  ======================================================
Quantity       Bits      Range
=============  ========  ======================================================
ch             6         -31 to +31
APP            8         -127 to +127
V2C            8         -127 to +127
C2V            6         -31 to +31 (sign and 5-bit magnitude)
alpha          5         1 to 16, in sixteenths
beta           4         0 to 15
=============  ========  ======================================================

sat(x, L) below is min(max(x, -L), +L).

4.3 Schedule
------------

Before the first iteration APP(j) = ch(j) and every C2V is 0. One iteration
processes layers 0 to M - 1 in this order. A layer is one row r of the base
graph, lifted into Z checks. For check i of row r (i = 0 to Z - 1), the
edges are the entries (r, c) of the row, and edge e = (r, c) connects check i
to codeword bit j = c Z + (i + P) mod Z. The order of the edges within a row
does not change any result.

For every check of the layer, with the APP values as left by the previous
layer:

#. V2C(e) = sat(APP(j_e) - C2V(e), 127) for every edge e of the check.
#. min1 is the smallest magnitude abs(V2C(e)), min2 the second smallest
   (equal to min1 when two edges share the smallest magnitude), and e1 an
   edge whose magnitude is min1. S is the exclusive or of the signs s(e) of all V2C(e), where s(e) is
   1 when V2C(e) < 0.
#. The scaled and offset magnitudes are m1 = g(min1) and m2 = g(min2), with
   g(m) = min(max(floor((alpha m + 8) / 16) - beta, 0), 31).
#. The new value of each edge is C2V(e) = (-1)^(S xor s(e)) times m2 for
   e = e1 and times m1 for every other edge.
#. APP(j_e) = sat(V2C(e) + C2V(e), 127) for every edge e of the check.

The checks of one layer touch distinct codeword bits, so their order does not
matter. A job runs at most max_iter iterations.

4.4 Hard decisions
------------------

The hard decision of a value v is 1 when v < 0 and 0 otherwise. The output
bits are the hard decisions of APP(0) to APP(K' - 1) after the job's last
iteration.

4.5 CRC
-------

The CRC of the K' output bits is the remainder of their polynomial division by
the selected generator of 3GPP TS 38.212, section 5.1, with the first output
bit as the highest power and a zero initial remainder. The bits pass when the
remainder is zero. The generators are given below as the coefficients of
D^(L-1) down to D^0 of a generator whose D^L coefficient is 1.

=========  ==  ==========
CRC        L   Generator
=========  ==  ==========
CRC24A     24  0x864CFB
CRC24B     24  0x800063
CRC16      16  0x1021
=========  ==  ==========

4.6 Stop test and early stop
----------------------------

An iteration passes the stop test when both of the following hold for every
layer, over all its Z checks:

* the exclusive or of the hard decisions of the APP values read in step 1
  (APP(j_e) before the layer's update) over the edges of each check is 0;
* no step 5 changes the hard decision of an APP value, compared with the hard
  decision of the same APP(j_e) read in step 1.

Filler and punctured bits take part like every other bit. An iteration that
passes leaves a codeword of the M-row code in the hard decisions. The test is
sufficient, not necessary. In the first iteration the punctured bits are
usually corrected, so a first iteration seldom passes.

With stop = 1 the job ends after the first iteration that passes, or after
max_iter iterations. With stop = 0 it runs max_iter iterations. The status
field iterations is the number of iterations run, and converged is 1 when the
job's last iteration passed the test, in either mode.

5. Registers
============

The registers are 32 bits wide at the byte offsets below. Reads of reserved
bits return zero. Writes use ``wstrb`` byte by byte.

===========  ==============  ======  ==========  ===============================
Offset       Name            Access  Reset       Description
===========  ==============  ======  ==========  ===============================
0x000        ID              RO      0x445A4C44  Block identifier
0x004        VERSION         RO      0x00000001  Version 0.1
0x008        CONFIG          RO      Z_MAX       Bits 8:0 Z_MAX
0x00C        CTRL            RW      0x00000000  Bit 0 soft_reset, bit 1
                                                 clear_counters (reads 0)
0x010        STATUS          RO      0x00000000  Bit 0 busy, bit 1 in soft
                                                 reset, bit 2 input in packet,
                                                 bit 3 output in packet
0x014        ERR_STATUS      W1C     0x00000000  Bit e set when a status beat
                                                 with error code e is sent,
                                                 e = 1 to 11
0x018        JOBS_IN         RO      0x00000000  Headers accepted
0x01C        JOBS_OUT        RO      0x00000000  Status beats sent
0x020        JOBS_ERR        RO      0x00000000  Status beats with error codes
                                                 1 to 10
0x024        JOBS_ABORTED    RO      0x00000000  Jobs aborted or dropped by a
                                                 soft reset
0x028        ITERATIONS      RO      0x00000000  Sum of the iterations fields
                                                 of the status beats sent
0x02C        NOT_CONVERGED   RO      0x00000000  Status beats with err 0,
                                                 aborted 0 and converged 0
0x030        CRC_FAILS       RO      0x00000000  Status beats with crc_checked
                                                 and not crc_pass
===========  ==============  ======  ==========  ===============================

The counters are 32 bits and wrap. Writing 1 to CTRL.clear_counters clears
all seven in the cycle after the write. STATUS.busy is high while any job is
between its header and its status beat. STATUS bit 2 is high while the input
is inside a job, after its header and before its ``tlast``. STATUS bit 3 is
high from the cycle after the first beat of a job is presented on the output
until its status beat is accepted.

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
1      Z             Z not a lifting size, or above Z_MAX
2      M             M outside 4 to 46 (base graph 1) or 4 to 42 (base graph 2)
3      FILLER        F not below K - 2Z
4      ITER          max_iter outside 1 to 31
5      ALPHA         alpha outside 1 to 16
6      BETA          beta above 15
7      CRC           CRC selected and K' not above its length
8      RESERVED      Reserved header bits not zero
9      SHORT         ``tlast`` before the expected last beat
10     LONG          No ``tlast`` on the expected last beat. The job is consumed
                     through the next ``tlast``.
11     ABORTED       Cut short by a soft reset
=====  ============  ============================================================

Every check uses the whole header field, so Z = 0x0102 is rejected although
its low byte reads 2. Code 3 is checked only when codes 1 and 2 do not apply,
and code 7 only when codes 1 to 3 do not apply. A job with a header error
(codes 1 to 8) is not checked for length. The status beat of a rejected job
has iterations 0, crc_checked 0, crc_pass 0 and converged 0, and carries the
Z and F fields of its header.

7. Ordering, concurrency and reset
==================================

7.1 Ordering
------------

Jobs leave in the order their headers were accepted, each with its own tag.
Rejected and aborted jobs keep their place in that order.

7.2 Throughput
--------------

The input port accepts one beat per cycle while a bank is free, for Z of 16
and above. For Z below 16 the LLRs are written one column of Z LLRs per
cycle, so the LLR beats of a job take at least kb + M - 2 cycles, and the
cycle of each beat is otherwise free. A job that follows one with Z below 16
can wait until the last column of that job is written (a Z = 96 job behind a
Z = 3 job waits 6 cycles after its first LLR beat). The next job loads while
the current one decodes.

Output backpressure does not stall decoding until two decoded jobs wait for
the output. Rejected jobs that wait for the output also fill the block. With
``m_axis_tready`` held low the block takes 18 rejected jobs and then holds
``s_axis_tready`` low. Decoded jobs waiting for the output lower that number.
Behind one decoded job of B beats (hard-bit beats and status beat) it takes
18 - min(B, 6) rejected jobs. Each further decoded job ahead can lower the
number again, down to none behind four decoded jobs, and the block always
takes at least four jobs of any kind.

7.3 Concurrent requests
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
  as section 7.4 gives, whatever its progress.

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
``s_axis_tready``   Edge 6       Edge 6
==================  ===========  ==========

A soft reset keeps both streams framed, because their neighbours are not
reset with the block.

* If the input was inside a job (after its header, before its ``tlast``), the
  block discards the input beats after the soft reset ends through the next
  ``tlast``. That job produces no output.
* A beat that is valid on the output when the soft reset takes effect stays
  valid until it is accepted, whatever it is. If it is a status beat, its job
  is complete and counts as sent, not aborted. If it is a hard-bit beat, or a
  hard-bit beat of the job was already sent, the packet is then closed by a
  status beat with aborted = 1 and err = 11, with the tag, Z and F fields of
  the job and iterations 0, crc_checked, crc_pass and converged 0. That job
  counts in JOBS_ABORTED.

The soft reset takes effect at most three cycles after ``s_axil_bvalid`` of
the CTRL write rises. A testbench must accept either outcome for a beat that is
presented or accepted in those cycles, and for a register read whose address
is accepted up to four cycles after that rise (the job counters and
STATUS.busy).
