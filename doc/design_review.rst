Design review
=============

The architecture was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was found later by reading the plan
against the requirements. Each row below is a case that failed on the plan, the fix now in
the design, and the test or run that covers it. A test marked "open" is not yet in the
suite and stands in the known-issues list of the README.

First review
------------

===  ========  ==============================================================  ==============================================================  ================================
#    Severity  Failing case                                                    Fix                                                             Covered by
===  ========  ==============================================================  ==============================================================  ================================
1    High      An I_PCM macroblock at QP 24 followed by a coded one: QP        I_PCM keeps the predicted QP and deblocks at QP 0 (the record   ``pcm_noise``, ``qp_sweep_qp0``
               prediction from 0 sent mb_qp_delta +24, and nC next to it       carries both). I_PCM blocks count 16 for nC.
               counted 0 instead of 16.
2    High      A macroblock chosen Intra4x4 then turned I_PCM: the next row    Final state is published when ``kul_rec`` finishes a            ``pcm_noise``, ``qp_sweep_qp0``
               predicted its modes from the discarded choice, and a skip       macroblock, after the I_PCM and P_Skip decisions. Earlier
               vector used the discarded vector.                               stages use estimates only.
3    High      In the right column the predictor's D neighbour was             Every row and line store keeps the upper-left entry until the   ``qp_sweep_*``, ``pan_p``,
               overwritten by the macroblock to the left before it was read,   macroblock to its right has read it.                            unit ``kul_fme``
               for vectors and for the upper-left reconstructed pixel.
4    High      The CAVLC notes swap the one-neighbour nC cases and omit the    The standard wins. Both rules are stated in the encoder         unit ``kul_ec``
               suffixLength start at 1 for more than ten coefficients with     specification.
               fewer than three trailing ones.
5    High      The issue interlock waited on the macroblock itself at width    Wait on m - W + 1 when x < W - 1, on m - W when x = W - 1,      ``width1``, ``width2``,
               1, and on the first of the same row in the last column.         and on nothing in row 0.                                        ``width3``
6    High      A coder of one coefficient a cycle took 365 to 415 cycles for   Two coefficients a cycle in ``kul_ec`` and four bytes a cycle   unit ``kul_ec`` (cycle count),
               dense P macroblocks at 720p and 100 Mbit/s.                     in ``kul_nal``.                                                 ``p720_perf``
7    Medium    At 200 cycles of read latency, 16 reads in flight and one       32 read bursts in flight, 64-byte source pieces, three strips   unit ``kul_dma``, ``p720_perf``
               strip of lookahead could not keep up.                           of window lookahead.
8    Medium    About 298 slices a 720p picture, each ended by a restart,       New slices start at issue from the committed size at lag D,     unit ``kul_mb_ctrl`` (early close),
               cost about 107 cycles a macroblock.                             with the restart as the fallback.                               ``slice_*``, unit ``kul_nal``
9    Medium    An abort with the next P picture queued predicted from a        Abort and AXI errors drop macroblocks by epoch, complete the    ``axi_error``, ``abort_mid``,
               half-written reference, and an abort hung on a full ring or     issued transactions, write a record and require IDR next.       ``abort_ring_full``,
               a stuck row count.                                                                                                              ``abort_rows_zero``,
                                                                                                                                               ``abort_restart``, unit ``kul_nal``
10   Medium    Truncating the frame period's bits lost 10 bits a second at     The remainder accumulates from picture to picture.              ``static_1mbps``, unit
               1 Mbit/s and overflowed the real buffer after 24 pictures.                                                                      ``kul_rc``
11   Low       720p pictures take minutes in simulation.                       The per-landing run has one I and two P 720p pictures, and      CI run time
                                                                               the 60-picture rate run at 176x144.
12   Low       At width 1 the intra-only target of two rows is 790 cycles      The intra-only build needs at least two macroblocks of width.   ``intra_width2``, unit ``kul_regs``
               against about 1,000 of pipeline.
===  ========  ==============================================================  ==============================================================  ================================

One claim was rejected: that rate control could need an mb_qp_delta outside -26 to +25
after a run of skipped macroblocks. mb_qp_delta wraps modulo 52, so any QP follows any
other. ``qp_jump`` codes QP changes across skipped macroblocks, but none of more than 3 QP,
so no top-level case codes a jump that wraps.

Second review
-------------

===  ========  ==============================================================  ==============================================================  ================================
#    Severity  Failing case                                                    Fix                                                             Covered by
===  ========  ==============================================================  ==============================================================  ================================
13   High      After an error in P1, the P commands already queued ran and     An error or abort discards every queued command with a record   ``axi_error``
               predicted from a broken reference, and the required IDR         of status 3, and only an IDR command is accepted next.
               could not be pushed into the full queue.
14   High      The source row count did not say which picture it counted, so   A tag port beside the row count. An older tag means no rows,    unit ``kul_fetch``, ``rows_paced``
               a count left at the full height let the next picture read       a newer one all rows.
               stale rows.
15   High      At 1 Mbit/s a scene cut in a 4K P picture needs more bits       Bits are reserved for the rest of the picture, and from the     ``cpb_underflow``, ``cpb_refused``,
               than the CPB holds even at QP 51, and QP is the only control.   reserve on every macroblock is forced to P_Skip or a zero       unit ``kul_rc``, unit ``kul_rec``
                                                                               Intra16x16. An IDR with a CPB too small for a forced picture
                                                                               is refused.
16   Medium    A slice closed at the size limit dropped a pending              The pending run is part of the checkpointed slice state and     ``slice_skip_runs``, unit ``kul_nal``
               mb_skip_run, or wrote it without counting its bits.             its code is counted in every size check.
17   Medium    An abort in the intra-only build left both streams in the       The open output packet ends with ``tlast``, the line buffer     unit ``kul_stream_in``, unit
               middle of a packet and kept stale input lines.                  is dropped, and input is discarded up to the next ``tuser``.    ``kul_nal_stream``, ``intra_abort``,
                                                                                                                                               ``intra_abort_row_end``,
                                                                                                                                               ``intra_abort_mid_row``
===  ========  ==============================================================  ==============================================================  ================================

Intra macroblocks in P pictures
-------------------------------

The change that lets mode decision choose an intra type on a P picture was reviewed the
same way.

===  ========  ==============================================================  ==============================================================  ================================
#    Severity  Failing case                                                    Fix                                                             Covered by
===  ========  ==============================================================  ==============================================================  ================================
18   High      An intra neighbour was read as unavailable for vector           Availability comes from the address and the slice alone. An     ``p_intra_pan_cells``,
               prediction. A static macroblock below an intra B, with inter    intra neighbour, I_PCM included, is available with reference    ``p_intra_cut_cif``,
               A and C, became P_Skip with a zero vector where the decoder     index -1 and a zero vector (8.4.1.3.2) in ``kul_ime``,          ``p_intra_qp0``, model
               takes the median of A, B and C, and an intra C was replaced     ``kul_fme`` and ``kul_rec``, and the mode decision notice of    self-check ``p_intra_cells``,
               by D.                                                           an intra macroblock says intra.                                 ``p_intra_skip_b_intra``,
                                                                                                                                               ``p_intra_c_intra_d``
19   High      An inter neighbour was read as forcing DC in intra mode         An available neighbour that is not Intra4x4 or Intra8x8         ``p_intra_pan_cells``,
               prediction. An Intra4x4 block with an inter left neighbour      counts as mode 2 in the minimum of 8.3.1.1, and only an         ``p_intra_cut``,
               and an upper neighbour in mode 0 was coded against predMode 2,  unavailable one forces DC, for the estimate's upper             ``p_intra_width2``, model
               so a chosen mode 0 was decoded as mode 1.                       neighbour in ``kul_ipe`` and for the final neighbours in        self-check ``p_intra_cells``,
                                                                               ``kul_rec``.                                                    ``p_intra_i4_left_inter_up0``
20   Low       The cycle budget of ``kul_rec`` for an intra macroblock of a    The worst case is counted in the design from the Intra4x4       ``p_intra_cut_720p``,
               P picture was quoted from one measurement, not derived as a     loop, chroma, decision, bit count and record, with the inter    ``p_intra_cut_720p_perf``,
               bound, and the inter beats that arrive beside it were left      beats arriving beside it, against the 330-cycle stage budget.   unit ``kul_rec``
               out.
===  ========  ==============================================================  ==============================================================  ================================
