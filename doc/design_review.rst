=============================
Dziggetai-TDEC design review
=============================

The plan was reviewed before design work by reviewers who had no part in it
and worked concrete cases through it. Each finding below was shown with a
failing case, and the plan was changed as stated. The last column names the
test, assertion or run that covers the case. A test named there that does
not pass yet is listed among the known issues of the README.

1. Findings
===========

The following table lists the findings.

==  ======================================  ========  ======================================  ================================
#   Failing case                            Severity  Fix                                     Covered by
==  ======================================  ========  ======================================  ================================
1   K = 40 right after K = 6,144: the first serious   The first half-iteration of a job      tests ``k40_after_6144`` and
    D1 of the small job reads the big                 forces the a priori to zero and skips  ``k40_first``
    job's extrinsics as a priori.                     the hard-bit comparison.
2   K = 40 and K = 264: a short first       serious   No padding. The short window comes     checker ``dzg_tdec_checker``
    window padded to a full window makes              first and the segments end together.   (half-iteration length), test
    the half-iteration 92 cycles against                                                     ``hi_sweep``
    the limit of 88 and 81.
3   K = 6,136 (N = 8, W = 767): a whole-row serious   Lane groups of at most 8 lanes with    tests ``k6136`` and ``k6128``,
    write through a wider lane group                  their own write enables. A write       fold assertion in
    overwrites rows of other folds.                   enables only the groups of its fold.   ``dzg_xbar_checker``
4   Soft reset in mid output packet drops   serious   An in-packet bit per port survives     planned: soft reset tests
    tvalid without tlast, and in mid input            soft reset. Ingress discards through
    packet makes ingress parse LLRs as a              the next tlast. Egress holds its beat
    header.                                           and closes the packet as aborted.
5   A polynomial write while jobs wait      serious   The selected polynomial is copied      planned: polynomial change test
    changes the verdict of jobs already               into the job descriptor at header
    accepted.                                         acceptance.
6   K = 2,048: segment 0's last window      serious   Segment-boundary values keep a         tests ``k1024``, ``k2048``,
    reads its end beta in the slot in                 previous and a current copy per        ``k6144_*`` against the model
    which segment 1 rewrites it, so the               decoder, swapped at the end of the
    result depends on pipeline depth.                 decoder's half-iteration.
7   Reverse reading with 8-step windows     serious   Forward read stream, 16-step windows   checker ``dzg_tdec_checker``,
    per segment drops the required 32-step            per segment, one acquisition step      LIFO assertions in
    window.                                           from NII, backward pass one window     ``dzg_siso_checker``
                                                      behind, writes in reverse window
                                                      order (W + 46 to W + 47 cycles).
8   The forward pass could start late and   minor     Superseded by 7, the forward pass      LIFO assertions in
    overrun the input buffer.                         runs at a fixed offset.                ``dzg_siso_checker``
9   K = 6,136 (S0 = 384, S1 = 383): shifting minor   The combined remainder shifts segment  planned: CRC early-stop tests at
    segment 0's remainder by its own                  0 by S1.                               K = 6,136 and another odd W
    length gives a wrong CRC.
10  Ingress with 8-row words takes one      serious   16-row words of 96 bits, one write     ingress unit test (rate),
    beat every two cycles.                            per cycle.                             throughput test
11  LLR and NII lanes below 4,096 bits      serious   The RAM wrappers instantiate platform  planned: synthesis report check
    would be built as flops.                          macros explicitly.
12  K = 1,088 with CRC early stop: the      serious   Not built yet. The rule is that no     planned: CRC early stop at
    first window is 1 step, so D2's first             worker stalls and a D1 that passes     K = 1,088
    hard bits are due about 15 cycles into            the CRC is output unchanged.
    D2, before a one-worker-per-cycle CRC
    combine finishes.
==  ======================================  ========  ======================================  ================================
