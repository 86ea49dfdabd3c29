=============================================
Dziggetai-TDEC polar decoder architecture
=============================================

The polar decoder decodes one job at a time through a tree walker that issues
one operation per cycle to L_MAX paths in lock step. Each path has P
processing elements for the large stages and elements of its own for each
small stage, so that a node of up to P values is computed in one cycle. Path
copies at a fork are lazy for the stage LLRs, through a pointer table, and
eager for the partial sums and the path registers. Around the decoder, a job
passes four stages, each behind its own buffers, so a job loads and is
constructed while earlier ones decode, and is traced back and sent while later
ones decode.

1. Units
========

The following table lists the units. Every file is prefixed ``dzg_polar_``
except the two generic leaves.

================  ==============================================================
Unit              Content
================  ==============================================================
dzg_polar         Top level, wiring and the two reset synchronizers only
ingress           Header checks, derived code parameters, descriptor queue, LLR
                  saturation and forcing of unsent positions, channel bank
                  writes, input framing
chmem             Two channel banks of two half arrays each, in flops
construct         Per-N reliability tables, map construction in two streaming
                  passes, three map buffers with their read ports
sched             Tree walk, operation issue, rate-0 skips, stalls of the
                  information leaves, job start and end, buffer allocation
pe                Stage LLR storage, pointer table, crossbars, processing
                  elements, leaf LLRs and rate-0 penalty sums
psum              Partial sums of every slot, their update and copy
list              Path metrics, CRC and PC registers, candidate selection, slot
                  assignment, traceback rows, choice of the path
egress            Three traceback buffers with result records, traceback, two
                  payload halves, beat packing and status beats
regs              Registers, counters and soft reset
dzg_axil_slave    Generic AXI4-Lite front end with the overlap rules of the
                  interface specification, section 1.4
dzg_beat_packer   Generic output beat register with the hold rule
================  ==============================================================

2. Job flow
===========

2.1 Buffers and their owners
----------------------------

The following table gives the buffers between the stages. Each kind is
allocated in job order, round robin, by the unit named, and freed in job order.

================  =====  ==============  =======================================
Buffer            Count  Allocated by    Freed when
================  =====  ==============  =======================================
Descriptor entry  4      ingress         construct takes the descriptor
Channel bank      2      ingress         the job's decode ends, or a length-error
                                         job reaches the decode stage
Map buffer        3      construct       as the channel bank
Traceback buffer  3      sched           egress has traced the job back
Payload half      2      egress          the job's last payload beat is sent
================  =====  ==============  =======================================

A job with a header error takes no buffer. It passes construct and sched as a
descriptor only, so its status beat keeps its place.

2.2 Stage hand-offs
-------------------

The following table gives the unit interfaces of the job flow. A valid/ready
pair transfers when both are high. A pulse is high for one cycle.

======================================  =====  ==================================
Signal                                  Kind   Content
======================================  =====  ==================================
ingress_construct_desc_valid, _ready    pair   Descriptor (``polar_desc_t``) with
                                               the bank set, map unset
ingress_chmem_wr_*                      port   valid, bank, half, beat (16 values
                                               at offset 16 beat of the half),
                                               data
ingress_sched_load_valid                pulse  The load of the oldest loading job
                                               ended: bank, err (NONE, SHORT or
                                               LONG)
sched_ingress_bank_free_valid           pulse  Channel bank freed: bank
construct_sched_job_valid, _ready       pair   Descriptor with the map set
sched_construct_map_free_valid          pulse  Map buffer freed: index
sched_construct_*, construct_sched_*    read   Leaf type of (map, leaf) and
                                               rate-0 flag of (map, stage, node),
                                               both combinational
sched_egress_token_valid, _ready        pair   Job token (``polar_token_t``) in
                                               job order, pushed when the job
                                               starts its decode or passes as
                                               status-only
egress_sched_tbuf_free_valid            pulse  Traceback buffer freed: index
list_egress_tb_wr_*                     port   valid, buffer, row, data: one row
                                               per information leaf
list_egress_result_*                    port   valid, buffer, result record
                                               (``polar_result_t``)
======================================  =====  ==================================

A load ends when the job's last expected beat is taken (with or without
``tlast``), or at an early ``tlast``. A LONG job's remaining beats are then
discarded by ingress without delaying the load report. sched starts the job at
the head of the construct queue when its load has ended, its map is built and
a traceback buffer is free. A length-error job frees its bank and map at once
and passes as a status-only token.

3. Decoder core
===============

3.1 Operations
--------------

sched issues at most one operation (``polar_op_t``) per cycle on
``sched_core_op``, with ``sched_core_op_valid``, from a register. The walk is
the one of the interface specification, section 4.4. With i the next leaf to
decode, the walk starts at stage st = n - 1 with f when i = 0, and otherwise at
st = ctz(i) with g, and descends from there:

#. At stage s >= 1, when the node (s, i >> s) is rate-0, a rate-0 operation
   is issued for it and i advances by 2^s.
#. Otherwise a stage operation is issued for it (f below st, the start kind at
   st) and the walk goes on at s - 1.
#. At stage 0, a leaf operation is issued with the leaf's type and i advances
   by one.

An operation at stage s takes R = max(1, 2^s / P) consecutive cycles, one row
each, with ``row`` counting 0 to R - 1 and ``last`` on the final row. A leaf
operation takes one cycle, and after an information leaf sched issues nothing
for two cycles. After the last operation of a job, sched waits three cycles
(job end) before the next job's first operation. ``root`` marks operations
whose source is the channel (stage n - 1).

3.2 Pipeline of one operation
-----------------------------

With X the issue cycle, the following table gives what each unit does in each
cycle. Every result is written at the end of the cycle named.

=======  ===============================================================
Cycle    Work
=======  ===============================================================
X - 1    sched drives ``sched_chmem_rd_bank`` and ``sched_chmem_rd_row``
         of a root operation. chmem registers row ``row`` of both halves.
X        pe reads stage s + 1 of the copy that each slot's pointer names
         (the channel rows for root), computes f or g with beta from
         ``psum_pe_beta``, writes stage s row ``row`` of each slot's own
         copy and sets each slot's stage-s pointer to itself (stage
         operations), and registers the outputs of leaf and rate-0
         operations. For frozen and PC leaves and the last row of a
         rate-0 operation, list drives the psum update, list rotates the
         PC registers (and clears y0 at a PC leaf), and psum applies the
         update.
X + 1    Leaf LLRs on ``pe_list_leaf_llr``. list adds the penalty of a
         frozen or PC leaf to PM. For an information leaf list forms the
         candidates and ranks them, and registers the survivors. pe sums
         the negative magnitudes of a rate-0 row.
X + 2    Rate-0 penalty on ``pe_list_rate0_pen`` (zero in every other
         cycle). list adds it to PM. For an information leaf list commits:
         slots, metrics, CRC and PC registers, the psum update with copy
         (``list_psum_upd_*``), the pointer copy (``list_pe_fork_*``) and
         the traceback row.
=======  ===============================================================

The walk guarantees that every metric an information leaf compares is
complete. A leaf follows a stage-1 operation or its sibling leaf, never a
rate-0 operation, so at the selection (X + 1) of an information leaf issued at
X every penalty of an earlier operation has been added. PM takes a leaf
penalty and a rate-0 penalty in the same cycle when both arrive.

3.3 Unit interfaces of the core
-------------------------------

The following table gives the signals between sched, pe, psum and list.

===========================  =========  =======================================
Signal                       Valid      Content
===========================  =========  =======================================
sched_core_op_valid, _op     X          The operation (``polar_op_t``), to pe,
                                        psum and list
sched_core_ctx               job        Job context (``polar_ctx_t``), stable
                                        from job start to job end
sched_list_job_start         pulse      list resets the paths at the end of
                                        this cycle: one active slot (0), PM,
                                        CRC and PC zero
sched_list_job_end           pulse      Third cycle of job end. list takes the
                                        metrics and CRC flags for the choice
sched_chmem_rd_bank, _row    X - 1      Channel read address of a root row
chmem_pe_rd_a, _b            X          Row of half 0 and half 1, P values of
                                        CH_W bits
psum_pe_beta[L_MAX]          X          P bits per slot: bits P row to
                                        P row + P - 1 of the slot's stage-s
                                        partial sums (low bits when 2^s < P)
pe_list_leaf_llr[L_MAX]      X + 1      Leaf LLR per slot
pe_list_rate0_pen[L_MAX]     X + 2      Rate-0 row penalty per slot, PEN_W
list_pe_fork_valid, _parent  X + 2      Each slot c takes the pointer row of
                                        slot parent[c]
list_psum_upd_valid, _upd,   X or X+2   Completed node (``polar_psum_upd_t``),
_bits, _parent                          its bit per slot (0 for rate-0), and
                                        with copy each slot's parent
===========================  =========  =======================================

3.4 Partial sums
----------------

psum keeps, per slot and stage s = 0 to n - 1, the 2^s-bit partial sums PS[s]
of the last completed left child at that stage, 1,023 bits per slot at
N_MAX = 1,024. An update for a node at stage s whose first leaf is i, with bit
vector Y_s (the leaf bit, or zero for a rate-0 node), works upward: while bit
k of i is one, Y_(k+1) = [PS[k] xor Y_k, Y_k] and k grows by one; at the first
zero bit k, PS[k] takes Y_k. With copy, each slot first takes the whole PS of
its parent, in the same cycle. The partial sums are copied eagerly, by
register, at every stage.

3.5 Lazy stage copies
---------------------

Each slot owns one physical copy of stages 1 to n - 1. The pointer table holds,
per slot and stage, the copy that holds that slot's LLRs, in one-hot form, so
each crossbar select comes straight from a flop. A stage operation at stage s
reads stage s + 1 of the copy its pointer names and writes stage s of its own
copy, then points stage s at itself. A fork copies the parent's pointer row to
the child's slot. No operation reads the stage it writes, and every slot
writes stage s in the same operation, so a copy that another slot still names
is overwritten only when no slot names it any more.

Stages below P_LOG = log2 P have processing elements of their own per slot,
reading stage s + 1 through that stage's own crossbar, so no source-stage
multiplexer sits in the path. Stages P_LOG to n - 1 are held in rows of P
values and computed by the P row elements, which also compute the root
operation from the channel. Rate-0 operations compute the node's LLRs like
stage operations but do not write them.

4. Memories
===========

The following table gives the memories at N_MAX = 1,024, L_MAX = 8 and P = 32.

==========================  ===============================  ==================
Memory                      Shape                            Kind
==========================  ===============================  ==================
Channel LLRs                2 banks x 2 halves x 512 x 5     Flops, write
                                                             enable per beat
Stage LLRs, stages 5 to 9   8 copies x 31 rows x 224         Flops
Stage LLRs, stages 1 to 4   8 copies x 30 x 7                Flops
Pointer table               8 slots x 9 stages x 8, one-hot  Flops
Partial sums                8 slots x 1,023                  Flops
Maps                        3 x (1,024 x 2 + 1,022)          Flops
Traceback buffers           3 x 1,024 x 32                   Single-port macros
                                                             (4 x 256 x 32
                                                             each)
Payload halves              2 x 1,024                        Flops
==========================  ===============================  ==================

5. Accuracy study
=================

The accuracy study (``make polar-accuracy``) decodes BPSK over AWGN at list
size 8 with the fixed-point model and two floating-point decoders: one of the
same algorithm (min-sum f, hardware path metric, rate-0 skipping and the same
tie rule) and an exact CA-SCL decoder (exact f and path metric, leaf by leaf).
Every decoder decodes the same noisy blocks, the SNR (Es/N0 per sent bit)
steps by 0.05 dB, and the 10% block error point is interpolated linearly in
the logarithm of the block error rate. The two long points use 400 blocks per
SNR and the two short points 1,000.

The widths were chosen smallest first by a sweep of channel width, stage
width and input scale (``accuracy.py --sweep``, 0.1 dB steps). The following
table gives the worst loss to the floating-point decoder of the same
algorithm over the four points, in dB, where "none" means that a curve did
not cross 10% on the grid.

==============  =======  =======  =======  =======  =======
CH_W / LLR_W    Scale 2  Scale 3  Scale 4  Scale 6  Scale 8
==============  =======  =======  =======  =======  =======
5 / 6           0.26     0.24     none     none     none
5 / 7           0.26     0.05     0.13     none     none
6 / 7           0.26     0.05     0.02     0.14     none
5 / 8           0.26     0.05     0.13     0.41     none
6 / 8           0.26     0.05     0.02     0.03     0.10
7 / 8           0.26     0.05     0.02     0.01     0.02
==============  =======  =======  =======  =======  =======

Scale 2 is too coarse for the short code at A = 16, E = 240, and large scales
saturate the long codes. The smallest pair within 0.1 dB is CH_W = 5 and
LLR_W = 7 at scale 3, which the interface specification fixes. The following
table gives its 10% points at 0.05 dB steps, in dB of Es/N0, against the
targets of 0.1 dB to the decoder of the same algorithm and 0.2 dB to the exact
decoder at the two long points.

==================  ===========  =========  ==========  ==============  ===========
Point               Fixed point  Min-sum    Exact       Loss, min-sum   Loss, exact
==================  ===========  =========  ==========  ==============  ===========
A = 501, E = 1,024  -1.81        -1.83      -1.85       0.02            0.04
A = 200, E = 400    -1.30        -1.32      -1.34       0.02            0.04
A = 40, E = 200     -5.56        -5.57      -5.58       0.01            0.02
A = 16, E = 240     -10.75       -10.78     -10.78      0.02            0.03
==================  ===========  =========  ==========  ==============  ===========

The losses are computed before the figures are rounded to the hundredth of a
dB. A 10% figure of one run is good to a few hundredths of a dB at these block
counts. Forty blocks of the study, ten per point near each point's 10% figure,
are decoded by the RTL bit for bit in the top-level test ``accuracy40``.
