=========================================
Dziggetai-TDEC LDPC decoder architecture
=========================================

The LDPC decoder is a layered offset-normalized min-sum decoder with Z_MAX
lanes. One edge of the lifted graph, a circulant of Z checks, passes the
datapath per cycle. Posterior (APP) values are kept per column in one word of
Z_MAX lanes, stored in the rotation of the last layer that wrote the column,
so that a single shifter on the read side serves every edge and the write side
has none. A pending-write scoreboard per bank is the only hazard rule. Two APP
banks let the next job load while the current one decodes, and two hard-bit
halves let output backpressure stand without stalling decoding.

The ports, job format and arithmetic are those of the interface
specification. Z_MAX is 384 for the product and for synthesis, 96 for layout,
and a small value (8 or 12) for unit tests and proofs.

1. Block diagram
================

The units and the main paths between them are drawn below.

::

                 descriptor                     edge stream
   s_axis --> ingress -------> ctrl <-------------------- graph
    128 b        |             |  ^  delta, tag             (table, V mod Z)
                 | columns     |  |  write and layer events
                 v             v  |
              appmem ------> shift ------> cnu ---------+
              2 banks  read   Z_MAX lanes   V2C, min,    |
              68 x Z_MAX                    record, FIFO |
                 ^   ^                      update       |
                 |   +------------------ APP writes -----+
                 |  sign bits
                 +--------> egress ------> m_axis  64 b
                            rotator, halves, packer, CRC

   s_axil <--> regs (identification, control, soft reset, counters)

2. Units
========

The following table lists the units in build order. Every unit is prefixed
``dzg_ldpc_``.

==========  ==================================================================
Unit        Function
==========  ==================================================================
ingress     Header checks, descriptor queue, LLR saturation, fillers forced to
            +31, packing of the dense stream into Z-lane column words, one
            written per cycle from column 2 on
appmem      Two APP banks of 68 columns, each on 1R1W register files, with the
            port multiplexing between ingress, ctrl, cnu and egress, and the
            two punctured columns of each bank read as zero until written
graph       Generated constant table of both base graphs, edges of each layer
            in the searched schedule order, and the shift P = V mod Z by a
            pipelined conditional-subtract chain
ctrl        Job start, layer and edge issue, one pending-write scoreboard and
            one set of rotation registers per bank, per-bank job context,
            iteration count, stop verdict, job end and handover to egress
shift       Cyclic rotation of a Z_MAX-lane word by any amount below Z, two
            stages
cnu         V2C, min1, min2, index and sign accumulation per lane, scaled and
            offset record, C2V record memory, V2C FIFO, update and write-back,
            parity and hard-decision change for the stop test
egress      Readout of the information columns through a one-bit rotator, two
            hard-bit halves, packing into 64-bit beats, CRC, status beats in
            job order
regs        Identification and Z_MAX, control and soft reset, sticky error
            status, job, iteration, non-converged and CRC-failure counters
==========  ==================================================================

3. Decoding
===========

3.1 Layered schedule
--------------------

One iteration processes layers 0 to M - 1 in natural order, and within a
layer one edge per cycle. Row r < M of either base graph touches only columns
below kb + M, so the first M layers decode the M-row code exactly. A layer's
result depends on the set of its inputs only, so the generator orders the
edges of each layer to cut stalls (section 3.4) and the reference model does
not know that order.

3.2 Relative rotation
---------------------

A column stored in rotation r holds the natural bit (i + r) mod Z in lane i.
Columns are loaded in rotation 0, and ctrl clears the bank's rotation
registers when a job starts in it. An edge of shift P reads its column through
the shifter by delta = (P - r) mod Z, formed by one subtract and a conditional
add of Z, so that lane i of the rotated word belongs to check i of the layer.
The update writes the column back in rotation P, so the write path has no
shifter. Each bank has a rotation register per column (68 x 9 bits), which
takes P when the write is done. P travels with the edge. Because the
scoreboard forbids a read between an edge's read and its write, the next read
always sees the rotation of the data it reads, and a dropped write (section
3.5) leaves register and memory agreeing. At job end egress reads the kb
information columns and rotates their sign bits back by (Z - r) mod Z in a
one-bit instance of the same shifter.

3.3 Edge pipeline
-----------------

The following table gives the stages of an edge issued in cycle t. Stages E0
to E4 run for every edge in issue order and never stall once an edge has
issued. The update stages U0 to U2 run a layer's edges in issue order once its
record is formed.

=====  ======  ======  ========================================================
Stage  Cycle   Unit    Work
=====  ======  ======  ========================================================
E0     t       ctrl    Scoreboard check and set, delta. The APP word of the
                       edge is read, as requested in cycle t - 1
E1     t + 1   shift   APP word of the edge's bank, first shifter stage. ctrl
                       presents the edge tag early, and cnu sets up the C2V
                       record port for the next cycle
E2     t + 2   shift   Second shifter stage. cnu reads the layer's C2V record
                       for its first edge (not in iteration 1)
E3     t + 3   cnu     Old C2V from the record on the macro output, V2C with
                       saturation, FIFO push of V2C and the hard decision read,
                       min1, min2, index, sign and parity accumulation
E4     t + 4   cnu     Last edge only: scaled and offset record, record queued
                       for update and for the C2V memory write. The FIFO read of
                       the layer's first edge is issued (U0)
U1             cnu     New C2V, APP = sat(V2C + C2V), hard-decision change
U2     w       cnu     APP write in rotation P, write event to ctrl, which
                       clears the pending bit and sets the rotation register
=====  ======  ======  ========================================================

The first write of a layer whose last edge issued in cycle t_last comes in
cycle t_last + 6 at the earliest (P_PIPE = 6, within the budget of 7), the
following writes in consecutive cycles. A layer's writes start only after the
previous layer's last write and, for a speculative layer, after the verdict.
A column written in cycle w may be issued again in cycle w + 1.

ctrl holds an edge at E0 when its column is pending in its bank, when 64
edges are issued and not written (the V2C FIFO depth), or when the edge is a
layer's last and three layers have formed or are forming their record without
having finished their writes (the update record queue depth).

The memory controls of the edge pipeline come from flops. ctrl decides in
cycle t - 1, from the next state of the edge at the head of its queue, that
the APP word of that edge is read in cycle t. The word is read in every cycle
where the head is valid and its column is not pending, whether or not the
edge issues, because a read that is not followed by an issue is never used
and its column is not written in that cycle. ctrl also presents the tag of
E1, which equals the E2 tag of the next cycle, so that cnu can register the
address and enable of the C2V record port and the choice between a read and
a buffered write. appmem registers the read request once for every 512 bits
of the APP word.

The E3 tag reaches every lane, so cnu registers the fields that the lanes
read (edge index and its one-hot form, first edge, first iteration) once for
every eight lanes, and U1 holds its queue select, edge index and bank once
for every 16 lanes. E3 compares the V2C before saturation with min1 and min2,
which gives the same result as the saturated magnitude because neither
exceeds 127, so the compares do not wait for the saturation.

The record at E4 is scaled with the alpha and beta of the layer's own bank.
Each lane group takes them with the E3 tag, and each lane holds its own copy
from the layer's last edge, because the edge at E3 in the same cycle can
belong to the other bank's job. The push valid of the V2C FIFO is registered
from the E2 valid once more for the tag entries, the one-hot write pointer,
the head register and every group of FIFO macros, so that no flop drives all
of them.

3.4 Edge order
--------------

The generator of the graph table searches the order of the edges in each
layer by simulating the timing of section 3.3 cycle by cycle, over eight
iterations, for every M of both graphs with most weight on base graph 1 at
M = 46 and M = 4. The order is one per layer for every M. Its report of
cycles per iteration for every M is reproduced in section 6.

3.5 Iterations and early stop
-----------------------------

Each layer forms, per lane, the parity of the hard decisions of the values it
reads, and every write compares the new hard decision with the one read. An
iteration passes the stop test when every layer's parity is zero in every
lane below Z and no write changed a hard decision. cnu reports one layer event
per layer with its last write, and ctrl ANDs the M events of an iteration
into its verdict, per bank.

In syndrome mode the first layer of iteration i + 1 may be issued before the
verdict of iteration i is known. ctrl decides at E0 of the layer's first edge:
if the verdict is not known in that cycle, the whole layer is issued with the
speculative mark, whatever verdict arrives while its later edges issue, and
the layer's last edge is then the job's last edge on stop. If the verdict is
known first, the layer is issued normally on continue and skipped on stop,
and no verdict is sent to cnu. cnu latches the verdict when it comes, which
can be before the speculative record is formed. Its writes, APP and C2V,
wait in cnu for the verdict. On stop they are dropped: the pending bits are
cleared, the rotation registers and the C2V record keep their values, so the
hard bits are those of the iteration that passed. Layer 1 of iteration i + 1
is not issued before the verdict, so at most one speculative layer is
outstanding.

Fillers and punctured columns take part in the stop test like every other
column. The test is then a check of the whole M-row codeword, and fillers,
which start at +31, do not need a lane mask that would follow the rotation.

3.6 Job overlap
---------------

The first edge of the next job may issue in the cycle after the last edge of
the previous one, because the two jobs use different banks and every edge
carries its bank. Every job field the datapath reads (Z, alpha, beta) is held
per bank in ctrl and selected by the edge's bank at every stage, and the
verdict is accumulated per bank, so the tail of one job and the head of the
next never share a context.

4. Memories
===========

The following table gives the memories at Z_MAX = 384.

=================  ===========================  ============================  ========
Memory             Shape                        Wrapper and macro             Macros
=================  ===========================  ============================  ========
APP, two banks     68 x 3,072 each              dzg_ram_1r1w, 64 x 64         192
C2V records        46 x 13,440                  dzg_ram_sp_wide, 64 x 256     53
V2C FIFO           64 x 3,456                   dzg_ldpc_cnu_fifo, 64 x 64    54
Hard-bit halves    64 x 384 (two halves of 22)  dzg_ram_1r1w, 64 x 64         6
Rotation regs      2 x 68 x 9                   flops                         0
Scoreboards        2 x 68                       flops                         0
Update records     3 x 384 x 16                 flops                         0
=================  ===========================  ============================  ========

At Z_MAX = 96 the same memories take 48, 14, 14 and 2 macros.

A C2V record holds per lane the scaled and offset min1 and min2 (5 bits each),
the index of min1 (5 bits), the sign of every V2C of the layer (19 bits) and
the product of these signs (1 bit). The sign of an edge's old C2V is the
product sign XOR the edge's own sign, which E3 selects by the edge index
instead of reducing the other 18 signs.

The record memory is single-ported. It is read once per layer at E2 of the
layer's first edge, so that the record appears on the macro output at E3 and
is held there for the whole layer, and written once per layer from a
single-entry write buffer whenever no read is due. Layers have at least three
edges, so consecutive reads are three cycles apart and the buffer empties
before the next record is formed. The first iteration of a job reads no
record. The port is set up one cycle ahead from the E1 tag and the next state
of the write buffer, with a copy of its controls for every four macros.

The V2C FIFO is read at the row of its head in every cycle where it holds an
entry, so its read enable is a flop. That row is never the one being written,
and the word is used only after the head issues at U0. Its wrapper splits the
word into groups of four macros (256 bits), each an instance of dzg_ram_1r1w
with its own copy of the read enable and both pointers, registered from their
next values.

The update side needs per lane only min1, min2, the index and the product of
the signs, because the sign of each V2C comes back from the FIFO. Its queue of
three such records is the reason for the in-flight layer limit of section 3.3.

The punctured columns 0 and 1 are not loaded. appmem keeps one flag per bank
for each of them, set by every ingress write to the bank and cleared by the
first cnu write of that column. A ctrl read of a flagged column returns zero in
every lane, which is what a loaded zero column would hold in any rotation.
The flag is sampled with the bank when the macros are read, into one pair of
bank-select flops per group of eight macros, and a cleared select gives the
zero. The read data thus passes the same flop-driven AND-OR select as without
the flags. No write cycle is spent on the punctured columns, so the input
takes one beat per cycle also at Z = 16, where every beat after the header
fills exactly one column. ctrl issues the first read of the new job's bank
only after its last column is written, and cnu writes both columns in layer 0
of the first iteration, before egress reads the bank.

5. Job flow and reset
=====================

ingress loads good jobs alternately into the two banks and hands a descriptor
to ctrl through a queue once the last column is written. ctrl starts the
oldest loaded job as soon as the previous job has issued its last edge. When a
job's bank has no pending write and all its layer events are in, ctrl hands
egress the bank, the rotation registers of its information columns and the
status fields. egress reads the bank out into a free hard-bit half and frees
the bank for ingress. A rejected job takes no bank, and its descriptor passes
ctrl in order behind the jobs before it.

The block reset and the soft reset drop every job in flight. The state that
keeps the two streams framed is reset only by the block reset: after a soft
reset ingress discards the rest of a job it was inside through its tlast,
and egress holds a valid beat until it is taken and closes the packet with an
aborted status beat.

6. Accuracy study
=================

The widths of the interface specification (channel 6, APP 8, V2C 8 and C2V 6
bits) and the default alpha and beta were chosen with the reference model
(``make ldpc-accuracy``). Every point decodes 400 blocks of random data with
BPSK over AWGN at eight iterations, noise set from Eb/N0 with the rate
K'/((kb + M - 2) Z), and the 10% block-error crossing is interpolated between
points 0.1 dB apart. The floating-point min-sum decoder uses the same layered
schedule with alpha/16 and beta/4 LLR. The sum-product decoder uses the same
schedule.

The first run, at alpha 12 and beta 0, missed the quantization target by
0.07 dB (base graph 1) and 0.11 dB (base graph 2). APP of 9 bits and C2V of
7 bits gave the same error rates at every point, so the loss comes from the
rounding of the scaled magnitude, which at alpha 12 scales by more than 0.75.
The sweep of the fixed-point decoder at base graph 1 below chose the default.

=====  ===========  ===========
alpha  beta 0 (dB)  beta 1 (dB)
=====  ===========  ===========
10     1.32         1.52
11     1.29         1.31
12     1.50         1.13
13     1.56         1.09
14     1.87         1.16
=====  ===========  ===========

The following table gives the crossings at the default alpha 13 and beta 1.

=====================  ========  ==============  ==============  ============  ============
Code                   Fixed     Float min-sum   Sum-product     Quantization  Algorithm
=====================  ========  ==============  ==============  ============  ============
BG1, Z = 384, M = 46   1.09 dB   1.06 dB         0.82 dB         0.03 dB       0.27 dB
BG2, Z = 104, M = 42   0.99 dB   0.95 dB         0.62 dB         0.04 dB       0.37 dB
=====================  ========  ==============  ==============  ============  ============

The quantization loss is within 0.1 dB on both codes, and the algorithm loss
at base graph 1 within 0.3 dB. Base graph 2 is reported only. Near 10% a
point of 400 blocks holds about 40 block errors, so differences under about
0.03 dB are not resolved.

7. Layout
=========

The layout is specified at Z_MAX = 96 and built from the same RTL. The full
size is synthesized and timed by ``make ldpc-synth``, but its APP word of
3,072 bits and its 305 macros are beyond what the layout flow takes in the
time of a per-landing run. At Z_MAX = 96 the memories of section 4 take 78
macros. The units of section 2 and the reset synchronizer are kept as
modules through synthesis and layout, so that the routed netlist can be
proved unit by unit.

The layout is placed and routed by ``make ldpc-pnr`` at the slow (WC) and
fast (BC) corners, and timed from the extracted wires by
``make ldpc-pnr-timing``, at 384 MHz (2,604 ps) with minimum and maximum
delays on every port. The following table gives its figures.

==============================  ==========================================
Figure                          Value
==============================  ==========================================
Cells with a signal pin         171,961
Cells with taps and fillers     407,528
Macros                          78 (64 of 64 x 64, 14 of 64 x 256)
Core area                       103,686 um2
Setup slack, WC and BC          +777.0 ps and +1,471.7 ps
Hold slack, WC and BC           +43.7 ps and +8.1 ps
Unrouted nets                   0
Router DRC violations           0
==============================  ==========================================

8. Measured figures
===================

The figures of this block are collected in the README with the make target
that measured each.
