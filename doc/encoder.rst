Encoder specification
=====================

This document fixes what Kullu-AVC writes and every choice it makes, so that the C
reference model and the RTL produce the same bytes for the same input. Where it says "as
the standard", the clause of ITU-T H.264 named there applies without change. Where it
gives a formula, both implementations compute exactly that formula in integers.

Notation
--------

``ue_len(k)`` is the length of the Exp-Golomb code of ``k``, ``2 * floor(log2(k + 1)) + 1``.
``se_len(v)`` is ``ue_len(2v - 1)`` for ``v > 0`` and ``ue_len(-2v)`` otherwise.
``bitlen(v)`` is the number of bits of a non-negative ``v`` without leading zeros
(``bitlen(0) = 0``). ``>>>`` is an arithmetic shift right, which rounds towards minus
infinity. ``clip3(a, b, v)`` limits ``v`` to ``[a, b]``. Vectors are in quarter luma
samples. ``QP`` of a macroblock is the QP in its token, and ``lambda`` is the table of
the package ``kul_pkg::lambda`` (a function of ``QP``):

=========  ======  =========  ======  =========  ======
QP         lambda  QP         lambda  QP         lambda
=========  ======  =========  ======  =========  ======
0 to 16    1       33         10      43         33
17 to 20   2       34         12      44         37
21 to 23   3       35         13      45         42
24, 25     4       36         15      46         47
26, 27     5       37         17      47         53
28         6       38         19      48         59
29, 30     7       39         21      49         66
31         8       40         23      50         74
32         9       41, 42     26, 30  51         83
=========  ======  =========  ======  =========  ======

The table is ``round(sqrt(0.85 * 2^((QP - 12) / 3)))``, at least 1.

Coded subset
------------

Kullu-AVC writes the High profile at level 5.1 with this subset: I and P slices, one
reference frame, frame coding, CAVLC, the 4x4 and 8x8 transforms with flat scaling,
partitions of 16x16, 16x8, 8x16 and 8x8 (every ``sub_mb_type`` is ``P_L0_8x8``), P_Skip,
Intra4x4, Intra8x8, Intra16x16, I_PCM and the deblocking filter. Every picture is a
reference picture. An I picture is always an IDR picture. A P picture can hold every
macroblock type, intra types included.

The sequence parameter set always gives level 5.1, but the registers accept any picture
rate, BITRATE and CPB_SIZE, and the block does not check them against the level. The
stream conforms to level 5.1 only when the picture size and rate, BITRATE and CPB_SIZE
are within the limits of ITU-T H.264, Table A-1. For example, 4096x2304 at 30 pictures
a second already exceeds the level's macroblock rate.

Byte stream
-----------

Every NAL unit starts with the four-byte start code ``00 00 00 01``, and emulation
prevention is applied to every NAL unit payload as the standard. An access unit holds, in
this order:

==============================  ======================  ============  =============
NAL unit                        When                    nal_ref_idc   nal_unit_type
==============================  ======================  ============  =============
Sequence parameter set          IDR                     3             7
Picture parameter set           IDR                     3             8
SEI (buffering period, timing)  IDR, rate control on    0             6
SEI (picture timing)            P, rate control on      0             6
Slices                          every picture           3             5 (IDR), 1 (P)
Filler data                     when rate control asks  0             12
==============================  ======================  ============  =============

Sequence parameter set
~~~~~~~~~~~~~~~~~~~~~~

``W`` and ``H`` are the coded width and height in macroblocks, the picture width and
height rounded up to 16.

======================================  ==========================================
Field                                   Value
======================================  ==========================================
profile_idc                             100
constraint_set flags, reserved bits     0 (eight bits)
level_idc                               51
seq_parameter_set_id                    0
chroma_format_idc                       1
bit_depth_luma_minus8, chroma           0, 0
qpprime_y_zero_transform_bypass_flag    0
seq_scaling_matrix_present_flag         0
log2_max_frame_num_minus4               0
pic_order_cnt_type                      2
max_num_ref_frames                      1
gaps_in_frame_num_value_allowed_flag    0
pic_width_in_mbs_minus1                 W - 1
pic_height_in_map_units_minus1          H - 1
frame_mbs_only_flag                     1
direct_8x8_inference_flag               1
frame_cropping_flag                     1 when the width or height is not a multiple of 16
frame_crop_left, top_offset             0, 0
frame_crop_right_offset                 (16W - width) / 2
frame_crop_bottom_offset                (16H - height) / 2
vui_parameters_present_flag             1
======================================  ==========================================

The VUI has ``aspect_ratio_info_present_flag``, ``overscan_info_present_flag``,
``video_signal_type_present_flag`` and ``chroma_loc_info_present_flag`` at 0, then
``timing_info_present_flag`` 1 with ``num_units_in_tick`` = FPS_DEN, ``time_scale`` =
2 x FPS_NUM and ``fixed_frame_rate_flag`` 1. ``nal_hrd_parameters_present_flag`` equals
the rate-control enable. With it set, the HRD parameters are ``cpb_cnt_minus1`` 0,
``bit_rate_scale`` 0, ``cpb_size_scale`` 0, ``bit_rate_value_minus1`` = BITRATE / 64 - 1,
``cpb_size_value_minus1`` = CPB_SIZE / 16 - 1, ``cbr_flag`` 1, the three delay lengths
minus one at 23 each and ``time_offset_length`` 24. Then
``vcl_hrd_parameters_present_flag`` is 0, ``low_delay_hrd_flag`` 0 follows when the NAL
HRD parameters are present, and ``pic_struct_present_flag`` and
``bitstream_restriction_flag`` are 0.

Picture parameter set
~~~~~~~~~~~~~~~~~~~~~

All identifiers are 0, ``entropy_coding_mode_flag`` 0,
``bottom_field_pic_order_in_frame_present_flag`` 0, ``num_slice_groups_minus1`` 0, both
``num_ref_idx_default_active_minus1`` 0, ``weighted_pred_flag`` 0,
``weighted_bipred_idc`` 0, ``pic_init_qp_minus26`` 0, ``pic_init_qs_minus26`` 0,
``chroma_qp_index_offset`` from the DEBLOCK register,
``deblocking_filter_control_present_flag`` 1, ``constrained_intra_pred_flag`` 0,
``redundant_pic_cnt_present_flag`` 0, ``transform_8x8_mode_flag`` 1,
``pic_scaling_matrix_present_flag`` 0 and ``second_chroma_qp_index_offset`` equal to
``chroma_qp_index_offset``.

SEI
~~~

With rate control on, an IDR access unit has one SEI NAL unit holding a buffering-period
message and then a picture-timing message, and a P access unit has one holding only the
picture-timing message. The buffering period (payload type 0, 7 bytes) is
``seq_parameter_set_id`` 0, ``initial_cpb_removal_delay`` as rate control gives it, and
``initial_cpb_removal_delay_offset`` 0, followed by the payload alignment bits (a one and
zeros). The picture timing (payload type 1, 6 bytes) is ``cpb_removal_delay`` =
``2 * n mod 2^24`` and ``dpb_output_delay`` 0. ``n`` counts the pictures since the
previous picture that carries a buffering period, which is the last IDR picture before
this one, and it is 0 only at the first picture of a sequence. For example, in IDR, P,
IDR of one sequence the second IDR picture carries 4 and a P picture after it carries 2.
In the intra-only build every picture after the first of a sequence carries 2.

Slice header
~~~~~~~~~~~~

========================================  =============================================
Field                                     Value
========================================  =============================================
first_mb_in_slice                         address of the slice's first macroblock
slice_type                                2 (I) or 0 (P)
pic_parameter_set_id                      0
frame_num                                 0 at an IDR picture, then +1 modulo 16
idr_pic_id (IDR)                          0 after reset, +1 modulo 65536 at each IDR
num_ref_idx_active_override_flag (P)      0
ref_pic_list_modification_flag_l0 (P)     0
no_output_of_prior_pics_flag (IDR)        0
long_term_reference_flag (IDR)            0
adaptive_ref_pic_marking_mode (P)         0
slice_qp_delta                            SliceQP - 26
disable_deblocking_filter_idc             DEBLOCK.disable (0 or 1)
slice_alpha_c0_offset_div2                DEBLOCK register, when the filter is on
slice_beta_offset_div2                    DEBLOCK register, when the filter is on
========================================  =============================================

SliceQP is the QP in the token of the slice's first macroblock. An IDR picture that a
stop ends counts for ``idr_pic_id``, so the IDR picture that recovery pushes takes the
next value.

Slice data follows the standard's syntax for CAVLC. A P slice writes ``mb_skip_run``
before every coded macroblock and, when the slice ends in skipped macroblocks, once more
before the trailing bits. ``mb_type`` of an intra macroblock in a P slice is offset by 5.
Every P_8x8 macroblock has four ``sub_mb_type`` 0. ``transform_size_8x8_flag`` is written
for I_NxN and for inter macroblocks with luma coefficients. ``coded_block_pattern`` uses
the standard's mapping for chroma format 1 (the intra column for I_NxN, the inter column
for inter macroblocks). ``mb_qp_delta`` is written when the coded block pattern is
nonzero or the macroblock is Intra16x16, as ``((QP - QPpred + 26) mod 52) - 26``.

Filler data
~~~~~~~~~~~

A filler NAL unit of ``S`` bytes (``S >= 6``) is the start code, the header byte
``0x0C``, ``S - 6`` bytes of ``0xFF`` and the trailing byte ``0x80``.

Costs
-----

``mvbits(v, p) = se_len(v.x - p.x) + se_len(v.y - p.y)``.

``SATD4(D)`` of a 4x4 block of differences is ``(sum |H D H^T|) >> 1`` with
``H = [[1,1,1,1],[1,1,-1,-1],[1,-1,-1,1],[1,-1,1,-1]]``. The SATD of a larger block is the
sum of the ``SATD4`` of its 4x4 blocks.

``SA8D(D)`` of an 8x8 block is ``(sum |H8 D H8^T| + 2) >> 2`` with ``H8`` the 8x8
Hadamard matrix of Sylvester order (``H8[i][j] = (-1)^popcount(i & j)``).

The mode bits of an inter macroblock are 1 for 16x16, 3 for 16x8 and 8x16, and 9 for
8x8.

Neighbours and predictors
-------------------------

A neighbouring macroblock is available when it is inside the picture and its address is
at least the address of the first macroblock of the current slice (the functions
``avail_left``, ``avail_up``, ``avail_up_right`` and ``avail_up_left`` of ``kul_pkg``).
Every stage that reads a neighbour reads one of three things:

* Final state: the record of a finished macroblock as ``kul_rec`` publishes it.
* The left estimate: a result of the same stage for the left macroblock, whatever
  ``kul_rec`` later decides for it.
* The current macroblock's own earlier partitions or blocks, in decoding order.

The quadrant vectors ``Q[0..3]`` (8x8 quadrants in raster order) of a partition result
are ``mv[0]`` everywhere for 16x16, ``mv[0], mv[0], mv[1], mv[1]`` for 16x8,
``mv[0], mv[1], mv[0], mv[1]`` for 8x16 and ``mv[0..3]`` for 8x8. For motion vector
prediction and the P_Skip rule an intra macroblock (including I_PCM) is available, with
reference index -1 and a zero vector (8.4.1.3.2). Availability comes from the address
and the slice alone, so an intra C is never replaced by D, and an intra A or B never
sets the skip vector to zero as an unavailable one would.

Integer search
--------------

``kul_ime`` runs on P pictures. Every candidate ``d = (dx, dy)`` with
``-64 <= dx <= 63`` and ``-32 <= dy <= 31`` (integer samples) places the reference
block at ``(16x + dx, 16y + dy)``. Reference samples outside the coded picture take the
value of the nearest sample inside it.

The estimated predictor ``p_est`` is the standard's 16x16 motion vector predictor
(8.4.1.3 with its rule for B and C unavailable) with these neighbours: A is ``Q[1]`` of
the left macroblock's search result (reference index 0, vector ``4 * d``) when the left
macroblock is available. B is ``Q[2]`` of the upper macroblock's final record. C is
``Q[2]`` of the upper-right macroblock's final record, or when that macroblock is not
available, D is ``Q[3]`` of the upper-left macroblock's final record.

For each of the nine partitions (16x16, two 16x8, two 8x16 and four 8x8) the cost of a
candidate is ``SAD(d) + lambda * mvbits(4d, p_est)``, and the partition keeps the
candidate of lowest cost. Ties go to the smallest ``|dx| + |dy|``, then the smallest
``dy``, then the smallest ``dx``. The mode cost is the sum of its partitions' costs plus
``lambda`` times its mode bits. The mode of lowest cost is chosen, and ties go to the
order 16x16, 16x8, 8x16, 8x8. The result is the mode, its vectors ``4d`` and its cost.

Refinement
----------

``kul_fme`` refines the partitions of the chosen mode in partition order. The predictor
``p_i`` of partition ``i`` is the standard's (8.4.1.3, with the directional rules for
16x8 and 8x16 and the neighbour partitions of 6.4.11.7), using the refined vectors of the
earlier partitions of this macroblock, the refine result of the left macroblock as its
estimate (reference index 0), and final records for the upper row.

The candidates of the half-sample step are ``c + (hx, hy)`` for
``hx, hy in {-2, 0, 2}``, where ``c`` is the search vector. The candidates of the
quarter-sample step are ``h + (qx, qy)`` for ``qx, qy in {-1, 0, 1}``, where ``h`` is the
best half-sample candidate. A candidate is evaluated only when
``-259 <= v.x <= 255`` and ``-131 <= v.y <= 127``. The cost is
``SATD(src - pred(v)) + lambda * mvbits(v, p_i)`` over the partition, where ``pred`` is
the standard's luma sample interpolation (8.4.2.2.1) with the reference clamped at the
picture edge. Ties go to the smallest ``|v.x| + |v.y|``, then the smallest ``v.y``, then
the smallest ``v.x``. The inter cost ``J_inter`` is the sum of the partitions' final
costs plus ``lambda`` times the mode bits. The inter prediction of the macroblock is
built from the final vectors, luma by 8.4.2.2.1 and chroma by 8.4.2.2.2.

Skip candidate
~~~~~~~~~~~~~~

Once the mode decision of the left macroblock is known (``md_notice``), or at once when
the left macroblock is not available, the stage derives the skip vector by the standard's
P_Skip rule (8.4.1.1). A is ``Q[1]`` of the left macroblock's mode decision (reference
index -1 when it chose intra), and B, C and D come from final records as in the integer
search. The skip candidate exists when ``-259 <= x <= 255`` and ``-131 <= y <= 127`` for
the skip vector. Its cost ``J_skip`` is the SATD of the 16x16 luma difference against
its prediction, and its prediction is built like the inter prediction.

Intra estimation
----------------

``kul_ipe`` runs on every picture and evaluates the intra modes on source samples. Its
neighbouring samples are source samples too: the row above with its upper-left and
upper-right samples from the fetch, the left macroblock's right column, and the blocks of
the current macroblock. A mode is evaluated only when the standard allows it with the
availability of the reconstruction (picture and slice edges, and inside the macroblock
the standard's availability of the upper-right blocks), and upper-right samples that are
not available are substituted as the standard does.

Intra4x4 blocks are taken in decoding order. The cost of mode ``m`` of a block is
``SATD4(src - pred_m) + lambda * (m == predMode ? 1 : 4)``, where ``predMode`` follows
8.3.1.1 with these neighbour modes: earlier blocks of this macroblock as chosen here,
the left macroblock as Intra4x4 with its estimated Intra4x4 modes, the upper macroblock
from its final record. The block keeps the mode of lowest cost, ties to the lower mode
number. ``J_I4`` is the sum of the block costs plus ``6 * lambda``.

An upper macroblock that is available but not Intra4x4 or Intra8x8 (inter, P_Skip,
Intra16x16 or I_PCM) counts as mode 2 in the minimum of 8.3.1.1, since
``constrained_intra_pred_flag`` is 0. Only an unavailable neighbour makes ``predMode``
2 outright. For example, a block whose left neighbour is an inter macroblock and whose
upper neighbour is in mode 0 has ``predMode`` 0. The same rule holds for the final
neighbours of the coded macroblock in ``kul_rec``.

Intra8x8 works the same on the four 8x8 blocks, with the reference sample filtering of
8.3.2.2.1 applied to the source neighbours, ``SATD`` over the four 4x4 blocks of the
block, the left macroblock taken as Intra8x8 with its estimated Intra8x8 modes, and
``predMode`` by 8.3.2.1. ``J_I8`` is the sum plus ``6 * lambda``.

``J_I16`` is the lowest ``SATD`` over the 16x16 block among the allowed Intra16x16 modes,
ties to the lower mode number. The chroma mode is the allowed mode of lowest ``SATD``
over the eight chroma 4x4 blocks of both components, ties to the lower mode number.

Mode decision
-------------

On an I picture the intra type of lowest cost among ``J_I16``, ``J_I8`` and ``J_I4`` is
chosen, ties in that order, with the modes of the estimate.

On a P picture three candidates compete. The skip candidate costs ``J_skip`` when it
exists, the refined mode costs ``J_inter``, and the intra candidate is the intra type
that an I picture would choose, with the modes of the estimate, at the cost

``J_intra = min(J_I16, J_I8, J_I4) + 4 * lambda``

The four bits are what ``mb_type`` of I_NxN grows by in a P slice (``ue(5)`` against
``ue(0)``). An Intra16x16 type grows by 0 to 2 bits, and we charge the same constant for
every intra type. The candidate of lowest cost is chosen, and ties go to skip, then the
refined mode, then intra. A chosen skip candidate makes the macroblock a 16x16 inter
macroblock with the skip vector and the skip prediction. A chosen intra candidate is
predicted, transformed and reconstructed exactly as on an I picture, from the
unfiltered reconstruction of its neighbours, inter neighbours included. Its mode
decision notice is intra, so the skip candidate of the macroblock to its right takes A
with reference index -1. The notice of a forced macroblock follows how it is coded
(section Rate control).

The I_PCM fallback (section I_PCM), the P_Skip conversion below and forced coding
(section Rate control) apply after this choice.

An inter macroblock uses the 8x8 transform when the sum of ``SA8D`` over its four luma
8x8 residual blocks is lower than the sum of ``SATD4`` over its sixteen luma 4x4 residual
blocks. ``transform_size_8x8_flag`` is coded, and recorded, as 0 when no luma
coefficient remains.

The motion vector predictors and differences of the coded macroblock come from final
neighbours (8.4.1.3). A 16x16 inter macroblock whose vector equals the P_Skip vector
from final neighbours (8.4.1.1) and whose coded block pattern is zero becomes P_Skip.

Transform and quantization
--------------------------

The residual is the source minus the prediction. The forward 4x4 transform is
``Cf X Cf^T`` with ``Cf = [[1,1,1,1],[2,1,-1,-2],[1,-1,-1,1],[1,-2,2,-1]]``. The forward
8x8 transform applies this one-dimensional transform to each row and then to each column
of the result::

   s07 = x0 + x7   s16 = x1 + x6   s25 = x2 + x5   s34 = x3 + x4
   a0 = s07 + s34  a1 = s16 + s25  a2 = s07 - s34  a3 = s16 - s25
   d07 = x0 - x7   d16 = x1 - x6   d25 = x2 - x5   d34 = x3 - x4
   a4 = d16 + d25 + (d07 + (d07 >>> 1))
   a5 = d07 - d34 - (d25 + (d25 >>> 1))
   a6 = d07 + d34 - (d16 + (d16 >>> 1))
   a7 = d16 - d25 + (d34 + (d34 >>> 1))
   y0 = a0 + a1          y1 = a4 + (a7 >>> 2)  y2 = a2 + (a3 >>> 1)  y3 = a5 + (a6 >>> 2)
   y4 = a0 - a1          y5 = a6 - (a5 >>> 2)  y6 = (a2 >>> 1) - a3  y7 = (a4 >>> 2) - a7

The quantized level of a coefficient ``w`` is ``sign(w) * ((|w| * MF + f) >> qbits)``.
For 4x4 blocks ``qbits = 15 + QP / 6`` and for 8x8 blocks ``qbits = 16 + QP / 6``. The
rounding offset ``f`` is ``floor(2^qbits / 3)`` in intra macroblocks and
``floor(2^qbits / 6)`` in inter macroblocks. ``MF`` depends on ``QP mod 6`` and on the
position class:

====  =====  =====  =====  =====  =====  =====  =====  =====  =====
QP%6  4x4 0  4x4 1  4x4 2  8x8 0  8x8 1  8x8 2  8x8 3  8x8 4  8x8 5
====  =====  =====  =====  =====  =====  =====  =====  =====  =====
0     13107  5243   8066   13107  11428  20972  12222  16777  15481
1     11916  4660   7490   11916  10826  19174  11058  14980  14290
2     10082  4194   6554   10082  8943   15978  9675   12710  11985
3     9362   3647   5825   9362   8228   14913  8931   11984  11259
4     8192   3355   5243   8192   7346   13159  7740   10486  9777
5     7282   2893   4559   7282   6428   11570  6830   9118   8640
====  =====  =====  =====  =====  =====  =====  =====  =====  =====

For a 4x4 block at row ``i`` and column ``j``, class 0 has ``i`` and ``j`` even, class 1
has both odd, and class 2 the rest. For an 8x8 block, class 0 has ``i mod 4 = 0`` and
``j mod 4 = 0``, class 1 has ``i`` and ``j`` odd, class 2 has ``i mod 4 = 2`` and
``j mod 4 = 2``, class 3 has ``i mod 4 = 0`` with ``j`` odd or ``i`` odd with
``j mod 4 = 0``, class 4 has ``i mod 4 = 0`` with ``j mod 4 = 2`` or ``i mod 4 = 2`` with
``j mod 4 = 0``, and class 5 the rest. These are the classes of the standard's
normAdjust8x8.

Intra16x16 takes the DC coefficients of its sixteen 4x4 blocks into a 4x4 matrix ``X``
(by block position), computes ``Y = H X H`` with the matrix ``H`` of the costs and then
``(y + 1) >>> 1`` for each entry, and quantizes each with ``MF`` of class 0,
``qbits + 1`` and ``2f``. Chroma takes the four DC coefficients of each component into a
2x2 Hadamard transform (unscaled) and quantizes them the same way with the chroma QP.
The AC levels of these blocks use the 4x4 rule at positions 1 to 15.

The chroma QP is the standard's ``QPc`` for ``clip3(0, 51, QP + chroma_qp_index_offset)``.
Dequantization, the inverse transforms and the reconstruction are exactly the standard's
(8.5) with flat scaling.

The coded block pattern follows from the levels: bit ``b`` of the luma pattern is set
when the 8x8 block ``b`` has a nonzero level, and the chroma pattern is 2 when any chroma
AC level is nonzero, 1 when only DC levels are, and 0 otherwise. An Intra16x16
macroblock has luma pattern 15 when any AC level is nonzero and 0 otherwise.

QP of a macroblock
~~~~~~~~~~~~~~~~~~

``QPpred`` is the QP of the previous macroblock of the slice in decoding order, or
SliceQP for the first. A macroblock that writes ``mb_qp_delta`` has the QP of its token.
A macroblock that does not (P_Skip, I_PCM, or a zero coded block pattern outside
Intra16x16) keeps ``QPpred``, and that is the QP the next macroblock predicts from and
the QP of deblocking. An I_PCM macroblock deblocks with QP 0.

I_PCM
~~~~~

After quantization, ``kul_rec`` counts the bits of the macroblock's
``macroblock_layer()`` exactly as it would be coded (without ``mb_skip_run``). When the
count exceeds 3,200 the macroblock is coded as I_PCM: its reconstruction is its source,
every 4x4 block counts 16 coefficients for nC, it is intra for deblocking and for the
neighbours' mode prediction, and it keeps ``QPpred``.

Entropy coding
--------------

The residual is coded by CAVLC as the standard (9.2), which the reference notes of the
project describe. Where the notes and the standard differ the standard wins. When only
one of the left and upper blocks is available, nC is that block's count. suffixLength
starts at 1 when TotalCoeff exceeds 10 and there are fewer than three trailing ones. nC
of a block next to an I_PCM macroblock counts 16, a P_Skip neighbour counts 0, and chroma
DC uses nC = -1.

Rate control
------------

With rate control off, every macroblock has the QP of the command, and there is no HRD,
SEI or filler. With it on, ``kul_rc`` runs the model below in integers. ``N`` is the
number of macroblocks of a picture and ``D`` is 8.

Sequence state
~~~~~~~~~~~~~~

A command that starts a sequence (``seq_start``, see the interface's "Commands") is
always an IDR command, and at it the sequence state is set::

   fb_q, fb_r = divmod(BITRATE * FPS_DEN, FPS_NUM)
   recip      = ceil(2^24 / N)
   tq, tr     = divmod(90000 * fb_r, FPS_NUM)
   res        = min(N, D) * 3300 + 1024 + 256 * X0
   top        = CPB_SIZE - 1 - (BITRATE >> 16)
   s          = fb_q + res
   want       = min(s + ((s + 1) >> 1), (CPB_SIZE >> 1) + (fb_q >> 1))
   aim        = max(CPB_SIZE >> 1, min(top, max(fb_q + 48, want)))
   F          = CPB_SIZE >> 1
   acc, z, zr = 0, 0, 0
   K          = 0

``X0`` bounds the slices of a picture beyond the first, as in the IDR command check: 0
with SLICE_MAX 0 in the frame encoder, ``H - 1`` in the intra build with ``H`` macroblock
rows, and ``N >> 7`` with a nonzero SLICE_MAX. ``res`` is what the underflow guard below
reserves at the last macroblock of a picture besides the committed bits and, with a
nonzero SLICE_MAX, the slices that those bits can close (``XS`` of Picture target and QP),
and ``aim`` is the fullness that the filler brings the CPB back to (After the picture).

Every other picture, IDR or P, continues the sequence. The CPB model runs on across IDR
pictures, so ``F``, ``acc``, ``z``, ``zr``, ``K`` and the history that the picture QP
below is derived from are carried, in the frame encoder and the intra-only build alike.
An IDR picture inside a sequence only resets ``frame_num`` and starts the count of
``cpb_removal_delay`` for the pictures after it.

Before every picture except the first of the sequence, the fullness rises::

   F   = F + fb_q
   acc = acc + fb_r
   z   = z + tq
   zr  = zr + tr
   if zr >= FPS_NUM:  z = z + 1, zr = zr - FPS_NUM
   if acc >= FPS_NUM: F = F + 1, acc = acc - FPS_NUM, z = z - 90000

``F`` is the fullness at the picture's removal in whole bits. ``acc / FPS_NUM`` is the
fraction of a bit that the rise has not yet counted, and ``z + zr / FPS_NUM`` is that
fraction in 90 kHz ticks times BITRATE (``90000 * acc = FPS_NUM * z + zr`` holds after
every step).

Every IDR picture writes a buffering period::

   initial_cpb_removal_delay = min(2^24 - 1,
       ceil((90000 * max(F, 0) + K + z + (zr != 0 ? 1 : 0)) / BITRATE))

and the first picture of the sequence then sets ``K = BITRATE *
initial_cpb_removal_delay - 90000 * F``, the part of a tick times BITRATE by which the
rounded-up first delay exceeds ``F`` (``0 <= K < BITRATE``). At the first picture ``F``
is half the CPB and ``K``, ``z`` and ``zr`` are 0, so the delay is ``ceil(90000 * F /
BITRATE)``: the HRD of Annex C has received at least ``F`` bits by the first removal,
and an access unit of ``F`` bits does not underflow it. The IDR command check
(interface specification, Commands) keeps ``90000 * CPB_SIZE`` within ``(2^24 - 1) *
BITRATE``, so this first delay never saturates.

With ``cbr_flag`` 1 the bits arrive without a gap, so the CPB of the standard holds
``F + (K + 90000 * acc / FPS_NUM) / 90000`` bits at every removal, and the delay of a
later buffering period is that fullness in ticks, ``dtg90(n) = 90000 * (tr,n(n) -
taf(n - 1))`` of H.264 C.3, rounded up. The sum is exact: the rounding of the tick
fraction up (``zr != 0``) does not change the rounded-up quotient. For example, at
44,928 bit/s and 30 pictures a second with a CPB_SIZE of 18,352, the first IDR picture
carries 18,382 and sets ``K = 26,496``. If it takes 1,648 bits with no filler, the second
picture starts from ``F = 9,025`` with ``z = 54,000``, and an IDR picture there carries
``ceil(812,330,496 / 44,928) = 18,081``, inside the range 18,080 to 18,081 of C.3. The
fullness alone would give 18,079. The delay saturates only where ``dtg90`` is above
``2^24 - 1``, and the floor of ``dtg90`` is then ``2^24 - 1`` itself.

Picture target and QP
~~~~~~~~~~~~~~~~~~~~~

The picture target and QP are::

   T0  = fb_q + ((F - aim) >>> 2)
   T0  = max(T0, fb_q >> 2)
   T1  = T0 << 1 for an IDR picture that starts the sequence or follows a P picture,
         otherwise T0
   Y   = floor(2 * max(F, 0) / 3)
   G   = Y - res - 256 * XS
   L   = G - (max(G, 0) >> 2)
   T   = max(min(T1, L), fb_q >> 2)
   t_mb = (T * recip) >> 24
   QPpic = the command QP for the first picture of the sequence, otherwise
           clip3(QP_MIN, QP_MAX, QPpic_prev + clip3(-2, 4, (b_prev - T_prev) >>> s_prev))
           with s_prev = max(0, bitlen(T_prev) - 4)

``XS`` is 0 with SLICE_MAX 0 and in the intra build. With a nonzero SLICE_MAX it counts the
slices that the underflow guard below can reserve for at the last macroblock of a picture
that has not committed more than ``Y``::

   c   = (9 * Y) >> (bitlen(SLICE_MAX) + 2)
   XS  = 2 + min(c, (N - 1) / D) + (SLICE_MAX >= 800 ? min(c, N - 1) : N - 1)

where ``b_prev``, ``T_prev`` and ``QPpic_prev`` belong to the previous picture for a P
picture, and to the previous IDR picture of the sequence for an IDR picture. An IDR picture
costs several P pictures at the same QP, so we start it from how the last IDR picture
went rather than from the P picture just before it. In the intra-only build the two are
the same picture. An IDR picture that follows another IDR picture gets a single
picture's share, so a run of them, as in the intra-only build, spends the rate rather
than twice the rate. The shift makes one QP step of the picture a miss of between a
sixteenth and an eighth of the target, which is fine enough that the fullness settles
close to ``aim``. QP may rise by 4 but fall only by 2 from picture to picture, because an
overspend drains the CPB and must be repaid by later pictures, while an underspend is
only topped up with filler.

``G`` is the most that the underflow guard below lets a picture commit: a picture that
has committed at most ``G`` before its last ``D`` macroblocks passes the guard's test at
its last macroblock, ``3 * (C + res + 256 * X) <= 2 * F`` with ``X`` the slices that it
counts beyond those of ``res``. ``XS`` bounds that
``X``: there ``B`` is at most ``Y``, the early-close term is at most ``min(c, (N - 1) /
D)``, and the restarts ``R`` are at most ``N - 1``, and at most ``c`` from SLICE_MAX 800
on (Underflow guard). At an earlier macroblock ``n`` the test counts 16 bits for each
later macroblock in place of its bits, so it passes there too unless the macroblocks
from ``n - D + 1`` to ``N - 1 - D`` commit fewer than 16 bits each on average, as in a
picture whose last part is skipped. We accept that rather than reserve 16 bits a
macroblock in ``G``, which at 3840x2160 would take 518,272 bits from every picture.

The cap ``L`` lies a quarter of ``G`` below it, because the QP control holds a picture
around its target, not under it. The picture QP holds only while a picture ends between
``T`` and ``T + 2^s``, with ``2^s`` between a sixteenth and an eighth of ``T``. A picture
below ``T`` lowers it by one, and each further ``2^s`` above ``T`` raises it by one, so
pictures of steady content settle in that band and often end above ``T``. One QP step
also changes a picture's bits by about an eighth, and the bits of a pan by a fraction of
a pixel at one QP can change by more than that from picture to picture. With ``T = L`` a
picture can commit a third more than ``T`` before its last ``D`` macroblocks and still
pass the guard at its last macroblock. So the guard forces a picture of steady content
only when it spends more than a third beyond its target, when the floor below lifts its
target above ``L``, or when its last part is skipped as above.

At ``aim`` the cap decides below about ``4 + 3 * (res + 256 * XS) / fb_q`` pictures' bits
of CPB, which is four pictures for large pictures and more for small ones. Below about ``3
+ 3 * res / fb_q`` pictures, ``aim`` lies above half the CPB, toward the fullness where
``G`` reaches ``fb_q``, and there the target is at most about three quarters of a
picture's share, with the rest of the rate spent as filler. The fullness climbs to ``aim``
from half the CPB by spending less than the rate, so ``aim`` is at most about half a
picture's bits above half the CPB, and the first window of 30 pictures then misses the
rate by about a sixtieth at most. ``aim`` is never below ``fb_q + 48`` either, so that a
filler always fits (After the picture), nor above ``top``.

For example, at 80x64 with 1,810,752 bit/s and 30 pictures a second with a CPB_SIZE of
90,528 (1.5 pictures), ``res`` is 27,424 and ``aim`` is half the CPB and half a picture,
75,443. A picture that starts there has ``G = 22,871`` and ``T = L = 17,154`` of the
60,358 bits of a picture, and the rest of the rate is filler. At 176x144 with 3,088,768
bit/s and a CPB_SIZE of 154,432, ``aim`` is 128,695, and there ``G = 58,372`` and ``T = L
= 43,779`` of the 102,958 bits of a picture. At 80x64 with a SLICE_MAX of 1,173 at
1,906,752 bit/s and a CPB_SIZE of 95,328, ``aim`` is 79,443, and a picture that starts
there has ``Y = 52,962``, ``c = 58`` and ``XS = 2 + 2 + 19 = 23``, so ``G = 19,650`` and
``L = 14,738``, and its target is the floor, 15,889, of the 63,558 bits of a picture. The
floor ``fb_q >> 2`` applies last: when ``L`` is less than a quarter picture at ``aim``,
the guard's reserve of macroblocks in flight decides where a picture is forced, whatever
its target.

The picture QP is carried, not the average of the macroblock QPs. The macroblock loop
below lowers QP over the cheap part of a picture and raises it over the expensive part,
and when the detail sits low in the picture the average ends well below ``QPpic``. Carried
on, that offset adds to the picture step every time. For example, after a cut to a
zooming fractal at 306,048 bit/s (176x144), an average-based controller went from QP 25
to QP 8 in six pictures while filler held the CPB at half, and then drained 14,000 bits
in the rest of the 30-picture window, 4.7% over the rate.

The QP of macroblock ``n`` is ``QPpic`` for ``n < D``. For ``n >= D`` it waits for the
commit of macroblock ``n - D`` and is::

   C    = bits committed for macroblocks 0 to n - D of this picture
   diff = C - (n - D + 1) * t_mb
   QP(n) = clip3(QP_MIN, QP_MAX, QPpic + clip3(-QP_STEP, QP_STEP, diff >>> max(0, bitlen(T) - 4)))

The bits committed for a macroblock are the bits of its syntax in the slice data,
including the ``mb_skip_run`` written before it and the I_PCM alignment bits. A skipped
macroblock commits 0 bits, except the last one of a slice, which commits the final
``mb_skip_run``.

After the picture
~~~~~~~~~~~~~~~~~

After the picture's slices, ``b`` is eight times the bytes of all its NAL units with
their start codes, without filler. Then::

   F = F - b                 (underflow is reported when F < 0, and F is not clamped)
   R = fb_q + (acc + fb_r >= FPS_NUM ? 1 : 0)
   E = F + R - aim
   if E > 0: a filler NAL unit of S = 6 + max(0, ((E + 7) >> 3) - 6) bytes is appended
             and F = F - 8 * S
   avgQP = (sum of QP(n) over the picture * recip) >> 24

Filler holds the fullness at ``aim``, so content that needs fewer
bits than the rate still spends the rate in every window of pictures. The done
record reports ``avgQP`` with rate control on or off, and nothing else uses it.

The filler belongs to the picture's access unit and leaves the CPB with it, so it can
take at most the fullness that the picture left, and it always fits. The rate bound of
the IDR command check gives ``top >= R + 47``, and ``fb_q + 48`` is at least ``R + 47``,
so ``aim >= R + 47`` and ``E <= F - 47``. A filler of six bytes then needs ``F
>= 48``, and a larger one takes at most ``E + 7`` bits. The next picture starts from at
most ``aim``, which is not above ``top``. The HRD of the standard holds less than ``BITRATE / 90000 + 1`` bits more than
``F`` at a removal, and ``BITRATE >> 16`` is never less than ``BITRATE / 90000``, so the
CPB does not overflow. For example, at 640,000 bit/s and 30 pictures a second the least
CPB_SIZE that an IDR command accepts is 21,392 (21,334 + 48 + 9 = 21,391, rounded up to a
multiple of 16), and there ``aim`` is ``fb_q + 48``, 21,381.

Budget forcing
~~~~~~~~~~~~~~

At a few tens of bits a macroblock, moving content overspends even at QP_MAX, and with a
large CPB the fullness could fall for many pictures before the underflow guard below
acts, so the rate over a window would miss. We therefore stop a picture at its budget
once QP has run out. Macroblock ``n >= D`` is forced when ``QP(n) = QP_MAX`` and::

   C + D * t_mb >= T - 256

where ``C`` is the committed bits of macroblocks 0 to ``n - D``. This counts the ``D``
macroblocks from ``n - D + 1`` to ``n`` at the macroblock target, and 256 bits for the
SEI and slice header of a P picture. Every later macroblock of the picture is forced
too, as with the guard.

Underflow guard
~~~~~~~~~~~~~~~

QP alone cannot keep a hard picture inside the buffer, because even QP 51 leaves a few
bits in every macroblock. We therefore reserve bits for the rest of the picture and force
the cheapest coding once the reserve is reached. Before macroblock ``n`` is issued,
``kul_rc`` computes the bits the picture can still reach when ``n`` is coded normally and
every later macroblock is forced::

   B(n)    = C + min(n + 1, D) * 3300 + (N - n - 1) * 16
   need(n) = B(n) + 1024 + 256 * X(n)

where ``C`` is the committed bits of macroblocks 0 to ``n - D`` (0 when ``n < D``) and
``X(n)`` bounds the slices of the picture beyond the first:

=========================================  ==================================================
Slices                                     ``X(n)``
=========================================  ==================================================
SLICE_MAX 0 (frame encoder)                0
One slice a macroblock row (intra build)   ``H - 1``, with ``H`` macroblock rows
SLICE_MAX nonzero                          ``R(n) + 2 + ((N - n - 1) >> 7) + min(c(n), (N - 1) / D)``
=========================================  ==================================================

with ``c(n) = (9 * B(n)) >> (bitlen(SLICE_MAX) + 2)``. ``R(n)`` is the number of slice
restarts of this picture at macroblocks below ``n``.
Macroblock ``n`` is forced when ``3 * need(n) > 2 * F``, with ``F`` the fullness the
picture's target was computed from, and every later macroblock of the picture is forced
too.

The constants are bounds. 3300 bits cover a macroblock in flight or the macroblock
``n`` itself with its skip run, and 16 bits a forced macroblock. 1024 bits cover the
parameter sets, the SEI and the first slice's start code, header byte, slice header,
final skip run and trailing bits. 256 bits cover the same for each further slice, whose
largest case is 181 bits (a 31-bit ``first_mb_in_slice``, a 33-bit ``idr_pic_id`` and a
31-bit final skip run). The factor 3/2 covers emulation-prevention bytes.

The slice count with a nonzero SLICE_MAX is derived like this, and it needs no divide. A
slice closed early at ``m`` holds ``k >= 1`` committed macroblocks with
``S * (k + D) > 8 * SLICE_MAX * k``, so more than ``8 * SLICE_MAX / 9`` bits, and those
closes are at most ``9 * B(n) / (8 * SLICE_MAX)``. Since ``SLICE_MAX >= 2^(bitlen - 1)``,
the shift gives a bound of that. The slice also holds ``m - D`` and every macroblock after
it up to ``m - 1``, so at least ``D`` macroblocks, and a slice follows it, so a picture
has at most ``(N - 1) / D`` early closes. Restarts below ``n`` are counted as they happen. One
more restart can come at ``n`` and one can close the slice that is open when forcing
starts. A slice that starts at a forced macroblock holds at most 16 bits a macroblock,
and with SLICE_MAX at least 640 it can only be closed after more than 190 macroblocks,
so such slices add at most ``(N - n - 1) >> 7``. Note that the early-close term is
pessimistic by about a factor of two for typical content, which only moves the forcing
point of a picture that is already close to underflow.

The picture target counts the restarts in advance (``XS``), so it needs a bound of them.
Each restart starts a slice at a different macroblock other than 0, so a picture has at
most ``N - 1``. A restart ends a slice whose NAL unit with the macroblock that did not
fit is longer than SLICE_MAX bytes. With at most one emulation-prevention byte for two
bytes, it has more than ``2 * SLICE_MAX / 3`` bytes before emulation prevention, and the
header byte, slice header, final skip run and trailing bits (181 bits) and that
macroblock (3,300 bits) take at most 3,488 bits of them, rounding to bytes included. The
slice therefore holds more than ``16 * SLICE_MAX / 3 - 3,488`` bits of macroblocks, which
is more than ``8 * SLICE_MAX / 9`` from SLICE_MAX 785 on. From SLICE_MAX 800 on, every
slice that a close or a restart ends thus holds more than ``8 * SLICE_MAX / 9`` bits, and
early closes and restarts together are at most ``c(n)``. Below that a restart can end a
slice of a few bits, as when a macroblock of nearly 3,300 bits with many
emulation-prevention bytes does not fit.

A picture forced from its first macroblock costs at most ``16 * N + 1024 + 256 * X0``
bits before emulation prevention, with ``X0`` 0 for SLICE_MAX 0 in the frame encoder,
``H - 1`` in the intra build and ``N >> 7`` with a nonzero SLICE_MAX. The IDR command
check of the CPB size (interface, "Commands") uses this figure, so the first picture of
a sequence cannot underflow. Later pictures, IDR or P, start from the carried fullness,
and after a run of expensive pictures they can still underflow, which is reported.

A forced macroblock keeps ``QP(n)`` for ``avgQP``. In a P picture it is coded as P_Skip
when the refine stage has a skip candidate for it and the candidate's vector equals the
P_Skip vector from final neighbours. The two differ only when the left macroblock became
I_PCM after its mode decision. Otherwise, and in every I picture, it is coded as
Intra16x16 with DC prediction, chroma DC prediction, ``mb_qp_delta`` 0 and no
coefficients (the luma DC block is sent with TotalCoeff 0), and its reconstruction is the
prediction. A forced macroblock is never I_PCM. Its mode decision notice names what it is
coded as: the skip vector when it is coded as P_Skip, and intra when it is coded as
Intra16x16. For example, a forced macroblock whose left neighbour fell back to I_PCM and
whose two vectors differ is coded as Intra16x16 with an intra notice. The skip candidate
of the forced macroblock to its right then takes A with reference index -1 and equals its
final P_Skip vector, so that macroblock is coded as P_Skip. ``avgQP`` sums ``QP(n)`` of
the committed macroblocks, so a macroblock that a slice restart codes again counts once.

Deblocking
----------

The filter is the standard's (8.7) for frames, with ``disable_deblocking_filter_idc`` 0
or 1 from the DEBLOCK register and the offsets of the slice header. Slice edges are
filtered like any other edge when the filter is on.

Slices
------

A picture is one slice when SLICE_MAX is 0. A nonzero SLICE_MAX limits the bytes of
every slice NAL unit (from its header byte to its trailing bits, with
emulation-prevention bytes). Before macroblock ``m`` is issued, ``kul_mb_ctrl`` starts a
new slice at ``m`` when ``m - D`` is in the current slice and ``S * (k + D) > 8 *
SLICE_MAX * k``, where ``k`` macroblocks of the slice through ``m - D`` are committed
with ``S`` bits. This is the committed size plus ``D`` times its average.
With SLICE_MAX set, issue of ``m`` waits for the commit of ``m - D`` also when rate
control is off. When a macroblock would still make the slice too long, ``kul_nal`` ends
the slice before it and the macroblock is coded again as the first of a new slice. The size of the slice
NAL unit counts its header byte to its trailing bits with emulation-prevention bytes and
without the start code, as if the slice were closed right after the macroblock (with a
final ``mb_skip_run`` when that macroblock is skipped). The first macroblock of a slice
is never restarted.

A pending ``mb_skip_run`` belongs to the slice state. ``kul_nal`` keeps it in the
checkpoint of every macroblock boundary, and the size check of every macroblock, a
skipped one included, counts the bits of the pending run's code and of the trailing
bits. A slice that ends at the limit therefore still holds its skipped macroblocks, and
the next slice starts at the macroblock that did not fit.

The final ``mb_skip_run`` of a slice that a restart ends is committed with the last
skipped macroblock, as at any other slice end, so its bits count for rate control. For
example, with macroblocks 40 to 42 skipped and macroblock 43 restarted, macroblock 42
commits ``ue_len(3) = 5`` bits, and 40 and 41 commit none.

