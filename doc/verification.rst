Verification
============

The frame encoder is checked against one transaction-level reference model, the C
encoder in ``dv/model``. The model and the tests are written from the specification
(``encoder.rst``, ``interface.rst`` and ``design.rst``) without reading the RTL. Where a
test and the RTL disagree, the specification decides which one is fixed.

The model encodes the same input with the same decisions and gives the byte stream, the
reconstruction, a per-macroblock trace, the CPB trace and, on request, the contents of
every channel between the units for every macroblock (its stage traces). Its pieces are
reachable over DPI-C (``kul_dpi.svh``) for the unit testbenches.

Top-level cases
---------------

``tb_enc_top`` is a module-based SystemVerilog testbench around ``kul_enc_top`` with an
APB master, an AXI4 memory model (random latency, backpressure on every channel,
reordering across IDs, error injection, dropping outstanding transactions on reset),
AXI4 and APB protocol checkers and a cycle watchdog. It starts from random initial state.
A case file in ``dv/tests/cases`` names the picture size, the ffmpeg lavfi source and the
encoder settings, and ``scripts/run_case.sh`` runs it:

#. ffmpeg generates the NV12 input from the lavfi source.
#. The model encodes it, and the testbench loads it into memory, programs the registers,
   pushes one command per picture, drains the bitstream ring and reads back every
   reconstruction from the macroblock-column layout.
#. The case passes when the byte stream equals the model's, the reconstruction equals
   the model's, ffmpeg's decoder output equals the reconstruction, no start code is
   emulated in any NAL payload (``kul_stream_check``), and the testbench's own CPB
   checker, which works from the received bytes alone, sees no underflow or overflow.

The stream checker's CPB model runs on across IDR pictures and starts again only at the
first picture and after a stop, as the encoder's does, and it recomputes the
``initial_cpb_removal_delay`` of every buffering period from its own fullness. A case
with ``perf_target`` holds the target for every P picture, and ``run_case.sh`` prints the
worst picture and the average. The case keys ``axi_ready`` and ``axi_gap`` set the
memory model's backpressure, also together with a fixed read latency (``rdlat``).

A picture stopped by an abort or an AXI error is checked against the model too. The
model codes that picture first as the testbench pushed it and records, for every
macroblock, the size and the last 16 bytes of the picture cut after that macroblock. In
the cases that set ``stopped_check``, the bytes received for the stopped picture must
equal one of these cuts (only their beginning when the ring was full at the stop). The
picture is then coded again as the recovery IDR picture of the expected stream. A
case can place an abort in the cycle of a slice restart. The testbench watches the top's
restart strobe by hierarchical reference only for this timing. A first run with the same
seed finds the cycle of the restart, and a second run completes the CTRL write in that
cycle and fails if the strobe is not high there.

The case ``stall_counters`` checks the stall counters one picture at a time. In picture
1 the testbench withholds the source rows for 20,000 cycles, and PERF_SRC_STALL must be
at most that and short of it by no more than 2% and 100 cycles. In picture 2 it leaves
the ring full, and PERF_RING_STALL must be within 2% and 100 cycles of the time the ring
writes stood still. Pictures 3 and 4 run at the lowest read latency and at 200 cycles.
The window counter of every picture must equal the testbench's own count of cycles in
which a lock request of either window client waited, taken from the two lock channels
with the counter's clear and read timing, and picture 4 must count more than picture 3,
because the window waits for its strips from memory. In every picture with all its rows
in memory PERF_SRC_STALL stays at 16 or less at both latencies, because a wait for the
memory is not a source stall.

With ``KUL_STAGES=1`` the stage monitor (``kul_stage_monitor``) compares every channel
between the units with the model's stage traces and names the first unit that
diverges, with the picture, the macroblock and the field. The model codes a stopped
picture twice but traces only the recovery IDR picture, under the stopped picture's
number, and its ``stops.txt`` names that picture. The monitor therefore leaves the first
start of that picture uncompared and gives its number to the next start. A stop that
does not come in that start, or one in any other picture, fails ``stage_pic``.

The intra-only build has its own testbench, ``tb_enc_intra_top`` in ``dv/tb_intra``, with
the same APB master, an AXI4-Stream pixel source that sends the NV12 lines in stream
order with random gaps, and a bitstream sink with random backpressure. The sink checks
the stream rules (``tkeep`` only on a final beat, ``tlast`` at every NAL unit end, a start
code after every ``tlast``, ``tuser`` on the first beat of each access unit) and measures,
for every row, the cycles from its last input beat to its slice's ``tlast``, which must
stay within two row times. A case with the key ``build intra`` runs this testbench, and
``run_case.sh`` compares the received bytes with the model's (``kul_model --intra``) and
the decoder's output with the model's reconstruction.

``dv/model/selfcheck.sh BUILD`` runs ffmpeg's decoder on every stream of a set of model
runs and the stream checker on the rate-controlled ones. ``selfcheck.sh BUILD hd`` runs
60 pictures of 1920x1080 at 20 Mbit/s. ``selfcheck.sh BUILD uhd`` runs 60 pictures of
3840x2160, a pan with a cut at picture 20 to a zooming fractal, at 1, 20 and 100 Mbit/s,
and fails a rate window off by more than 3%. The CPB is half a second, except at 1 Mbit/s,
where the IDR command needs at least 1,558,272 bits at this size and the run uses
1,600,000.

Intra macroblocks in P pictures
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A P picture can hold every macroblock type, so we need cases that show the intra
candidate winning beside inter and skipped macroblocks, and show the neighbour rules
that an intra macroblock changes. The model writes ``counts.txt`` beside its trace with
one line per picture (and one marked ``stopped=1`` for the attempt of a stopped picture).
It counts the macroblock types, the Intra4x4, Intra8x8, Intra16x16 and chroma modes of
the intra macroblocks that were not forced, the intra macroblocks that fell back to
I_PCM, the forced macroblocks after the first intra one of the picture, the slice
restarts and slice starts next to an intra macroblock, and for each direction (left, up,
up-right, up-left) the inter macroblocks beside an intra one and the intra macroblocks
beside an inter one. The remaining keys count only what a misreading of the rules would
change, so a case that shows them tells the right reading from the wrong one:

=====================  ================================================================
Key                    Counts
=====================  ================================================================
``skip_b_intra``       P_Skip macroblocks with an inter A, an intra B and an inter C and
                       a nonzero skip vector
``c_intra_d``          Inter macroblocks with an intra C and an inter D whose vector is
                       not zero
``skip_moved``         P_Skip macroblocks whose skip vector changes when intra neighbours
                       are taken as unavailable
``mvp_moved``          Coded inter macroblocks with a vector predictor that changes under
                       the same misreading
``i4_left_inter_up0``  Intra4x4 macroblocks with an inter left neighbour and mode 0 in
                       the upper block above block 0
``mode_moved``         Intra4x4 and Intra8x8 blocks whose ``predMode`` changes when an
                       available neighbour that is not Intra4x4 or Intra8x8 forces DC
``est_mode_moved``     The same for the upper neighbour of the estimate in ``kul_ipe``
=====================  ================================================================

The cases of the feature and what the model counts in their P pictures (all P pictures
of the case unless a picture is named):

=========================  ==========================================================================
Case                       Content and counts
=========================  ==========================================================================
``p_intra_cut``            176x144, cut after picture 0. Picture 1: 79 of 99 intra (36 Intra4x4, 26
                           Intra8x8, 17 Intra16x16), every Intra4x4, Intra8x8, Intra16x16 and chroma
                           mode present, 15 P_Skip and 5 inter
``p_intra_cut_cif``        352x288, the same cut. Picture 1: 336 of 396 intra, every mode present
``p_intra_pan_cells``      Pan with noise cells: 111 of 297 intra, ``skip_b_intra`` 3, ``c_intra_d``
                           18, ``skip_moved`` 6, ``mvp_moved`` 7, ``i4_left_inter_up0`` 9,
                           ``mode_moved`` 131
``p_intra_width1``         16x96: 5 of 24 intra, an inter macroblock below an intra one 4 times and
                           the reverse 3 times (the only direction at this width)
``p_intra_width2``         32x96: 12 of 48 intra, intra and inter beside each other in all four
                           directions both ways, ``i4_left_inter_up0`` 2
``p_intra_width3``         48x48: 14 of 36 intra, all four directions both ways
``p_intra_qp0``            QP 0: 70 of 198 intra, 4 intra macroblocks fall back to I_PCM, 19 I_PCM
                           in all
``p_intra_qp51``           QP 51: 143 of 198 intra
``p_intra_slice_640``      QP 16, SLICE_MAX 640: 3 restarts and 4 slice starts next to an intra
                           macroblock
``p_intra_cut_1mbps``      1 Mbit/s, CPB 176,000 bits, cut after picture 1. Picture 2: 91 intra,
                           then the underflow guard forces the last 7
``p_intra_abort``          Abort of picture 1, the cut picture (all 99 macroblocks intra in the
                           attempt), while it waits on its source rows. ``run_case.sh`` prints the
                           type of the first macroblock dropped after the cut (with seed 1 the cut
                           falls after macroblock 43, and macroblock 44 is Intra8x8).
``p_intra_cut_720p``       1280x720, one P picture after the cut: 3,590 of 3,600 intra, cycles per
                           macroblock at 200 cycles of read latency, target 370
``p_intra_cut_720p_perf``  The same with two more P pictures of the new scene (``make regress``)
=========================  ==========================================================================

``selfcheck.sh`` runs the cut and the noise cells through ffmpeg's decoder too, and
fails when ``counts.txt`` lacks a picture with each of the configurations above.

Unit testbenches
----------------

Each unit has a testbench in ``dv/unit/<unit>``, run by ``make unit U=<unit>``. The
expected values come from the model's DPI-C functions or from an implementation of the
standard inside the testbench. Each prints one ``TEST`` line per case.

Checks that run in CI
---------------------

``make ci`` runs lint and elaboration of both builds, every entry of
``dv/tests/tests.list``, the SymbiYosys proofs of ``scripts/formal.sh`` and the mutants
of the units whose own tests pass, as one pool of ``nproc`` jobs started longest first.
A unit's mutants start only after its own testbench has passed. A test that cannot run
is a failure. Entries marked ``known`` stand in the known-issues list of the README; they
run and are reported, and are not counted. Testbench builds go through ``ccache`` when it
is installed, which the many mutant copies share.

Cases marked ``regress`` in the test list repeat a measurement that CI already makes, on
more rate settings or longer runs. They run in ``make regress``, which adds them to the
same pool and is run before every release. A case of the known-issues list is stopped
after 15 minutes in CI, any other case after 40 minutes. A planted-fault run passes
``+stop_on_fail`` to its unit testbench, and the ``kul_rec`` and ``kul_fme`` testbenches
then end at their first mismatch.

Proofs
------

``make formal`` runs the SymbiYosys proofs of ``formal/`` at small sizes. Each property
is written once in a checker module as a clocked ``assert property`` of one expression,
which SymbiYosys proves and Verilator runs as a concurrent assertion. The checkers of
``kul_nal_hold``, ``kul_mb_ctrl``, ``kul_dma_rd`` and ``kul_nal_stream`` are bound into
those units' testbenches. A checker follows one item that a free input picks, so a
proof covers every item. An undecided proof fails.

.. list-table::
   :header-rows: 1

   * - Entry
     - Property
     - Size
     - Engine
     - Depth
   * - ``fifo_*_prove``, ``fifo_equiv*_prove``
     - ``kul_fifo`` order and occupancy, flops against RAM cycle by cycle
     - depth 3 to 6
     - abc pdr
     - unbounded
   * - ``dma_split_prove``
     - bursts of at most 16 beats inside a 4 KB page that add up to the command
     - one command
     - abc pdr
     - unbounded
   * - ``dma_read_bmc12``, ``dma_write_bmc12``
     - ``kul_dma`` beats, last flags and responses per command
     - 2 bursts in flight a side, 14 address bits
     - abc bmc3
     - 12 cycles
   * - ``dma_rd_route4_prove``
     - every R beat reaches the client of its ID, in order, once, with any R traffic
     - 4 bursts in flight, 1 data bit
     - abc pdr
     - unbounded
   * - ``nal_hold_prove``
     - ``kul_nal_hold`` items leave in order, only accepted ones, each once, a rollback
       returns to the last accepted item, no overflow
     - 4 items, 2 data bits
     - abc pdr
     - unbounded
   * - ``mb_ctrl_done_prove``
     - one done record per command, in order, aborted for a stopped picture and
       discarded (status 3) for every command queued behind it
     - the full unit
     - abc pdr
     - unbounded
   * - ``nal_stream_prove`` (known)
     - ``kul_nal_stream`` bytes leave in order, once, with ``tlast`` on the last beat of
       every NAL unit, and a packet cut by a stop is closed before the next picture
     - the full unit, 1 data bit
     - abc pdr
     - fails
   * - ``mutant_m16_prove``, ``mutant_m17_prove``, ``mutant_m29_prove``
     - mutant equivalence (see Mutants)
     - the unit, with free submodule outputs for M17 and M29
     - abc pdr
     - unbounded

The ``*_cover*`` entries show that the assumptions leave the interesting traffic
possible, for example a full queue behind a rollback or four bursts in flight on both
IDs, within the depth in their name.

``nal_stream_prove`` finds a beat that is lost when a pending cut beat and a data beat
load in the same cycle. This happens when a picture starts while the cut beat of an
abort still waits at the port, or when a second stop comes in the cycle the first cut
beat leaves. It is in the known-issues list.

The ``kul_mb_ctrl`` proof covers the records at their source. The command and done
queues of ``kul_regs`` between CTRL.PUSH, that source and DONE_INFO are ``kul_fifo``
instances, which the FIFO proofs cover. The command-level checks of the ``kul_dma_rd``
checker (bursts asked for, beats owed, ``data_last`` on the last beat of each command)
run in the ``kul_dma`` testbench and are covered formally only by the bounded
``dma_read_bmc12``. The reference window (``kul_refwin``) has no proof. Its checker
(``formal/kul_refwin_checker.sv``, a completed strip is never replaced or written while a
held lock or a granted request covers it) runs only in the ``kul_refwin`` testbench, and
no bound on the release of a fetched strip is checked.

Mutants
-------

``dv/mutants/table.tsv`` lists one-line faults planted on purpose to measure the tests.
They are deliberate test bugs. ``scripts/mutants.sh run`` applies each to a copy of the
repository, never to the product, and runs the unit test named in its row. A mutant is
killed when that test fails or its watchdog fires. A mutant that does not build counts
as no kill. The rows were drawn once with ``shuf`` over the RTL lines of all units that
contain an operator of the fixed list in the script, half on control lines and half on
data lines, and later draws only add rows. A later draw can be limited to a list of files
(``scripts/mutants.sh draw SEED COUNT LIST``). It then takes one line from each listed
file, still half control and half data where the files allow it.

Of the mutants that survived their unit test, M21 and M22 are now killed by the
``kul_fme`` lane-count and reset-timing tests, M23 by the ``kul_rec`` macroblock runs and
M09 by the fetch bound of the ``kul_refwin`` testbench. Four are proved equivalent, as
``dv/mutants/equivalent.tsv`` records. M29 (``mutant_m29_prove``, unbounded) is
overwritten before every read. M16 (``mutant_m16_prove``, unbounded) is the reset value
of ``pair_y_q`` in ``kul_fme_search``, and the miter shows that the step sequencers of the
original and the mutant agree from reset, with ``pair_y_q`` equal whenever a step issues.
The lane registers that it feeds are loaded every cycle and read only with their valid
bit, so they are not part of the miter. M03 (``mutant_m03_same_netlist``) writes past the
end of an array in its extra loop step, which the language ignores, and Yosys elaborates
it to the original's netlist. M17 (``mutant_m17_prove``, unbounded) is the reset value of
``up_q`` in ``kul_rec``. The proof runs ``kul_rec`` with its submodules and RAMs as black
boxes and a copy of ``up_q`` that resets as in the mutant. It shows that the sequencer
passes no state after ``StRowUpRight`` before ``up_q`` is first loaded there, and that
the copy equals ``up_q`` from then on. That the readers of ``up_q`` use it only in those
later states was checked by reading the RTL.

Rows M31 to M43 come from a second draw, limited to the files added since the first one
(``dv/mutants/draw_added.txt``, seed 20261221, one row a file, six on control lines).
Nine are killed by their unit tests. Four survived:

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Outcome
   * - M31
     - ``kul_regs_monitor`` reset loop runs one element past the stall counters
     - proved equivalent, ``mutant_m31_same_netlist`` (the extra write is ignored and the
       netlist is the original's)
   * - M33
     - ``kul_nal_size`` subtracts an emulation-prevention byte of the closing bits
     - killed by ``slice_limit_tail_emulation`` in the ``kul_nal`` testbench
   * - M34
     - ``kul_dbf_chain`` builds a fifth luma stage
     - proved equivalent, ``mutant_m34_equiv_netlist``
   * - M38
     - ``kul_fme_neighbours`` resets ``left_mv_q`` to ones
     - waived

``slice_limit_tail_emulation`` ends every macroblock in ``1`` and zeros up to the seventh
bit of a byte, so the closed slice ends in ``00 00 01`` and the size check must count an
emulation-prevention byte in the closing bits. It also found that ``kul_nal_size``
counted those bytes on the wrong bytes of its accumulator when it flushed at a check,
which made a slice restart one macroblock early. That is fixed.

The M34 mutant indexes past the stage arrays with constants. Verilator only warns about
this, while slang rejects it, so ``mutant_m34_equiv_netlist`` reads both versions with
that error turned off. Their netlists differ in the numbering of internal nets, and
a Yosys ``sat -tempinduct`` over a miter of the two proves the outputs equal from any
register contents.

M38 is waived because its reset value cannot be seen. ``left_mv_q`` reaches the motion
vector predictor only through the left neighbour, which is used when it is available in
the same slice. ``kul_fme`` writes ``left_mv_q`` at the end of every macroblock of a P
picture, and every picture starts at macroblock 0, so the left neighbour has always
written it first. A proof would need a model of the token order into ``kul_fme``, and
none was written. The reasons of every waiver are in ``dv/mutants/waivers.tsv``. A
survivor with a proof or a waiver is reported as a note, neither passed nor failed.

Coverage
--------

Coverage comes from the test builds themselves. With ``COVERAGE=1`` the testbenches are
built with Verilator's line and user coverage (``--coverage-line --coverage-user
--coverage-per-instance``), every unit run and case writes its own data file
(``coverage.dat`` in its unit build folder or in the case's ``rtl`` folder), and
``scripts/run_tests.sh`` copies them to ``tests/coverage`` of the build. ``make coverage``
merges them with ``verilator_coverage``, writes the lcov file and annotated sources to
``coverage/`` of the build, and prints line and branch figures for the whole RTL and per
unit and the count of every cover point. The testbench and model files are not
instrumented (``dv/cover/coverage.vlt``).

Verilator 5.052 has no separate branch coverage. It counts each arm of an ``if``, a
``case`` and a ``?:`` as its own point, and we take these arms as the branches. A line
counts as hit when any point on it is hit. The target is 90% of lines and 90% of branches
of the whole RTL. An exclusion is allowed only for code that cannot be reached, and each
one is a row of ``dv/cover/exclusions.tsv`` with the file, the line, the text that must
still stand on that line, and the reason. A row whose text has moved fails the report.
Code that ends in ``$error`` or ``$fatal`` and the concurrent assertions carry no points.

The cover points are ``cover property`` statements in modules bound into the RTL
(``dv/cover/kul_cover_bind.sv``), which read internal signals through the bind
connections, so the RTL itself is unchanged. A cover point that no test hits fails the
report, except the points of ``dv/cover/known.tsv``, which are reported as known failures
with their reason.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cover point
     - Hit when
   * - ``cavlc.sixteen_coefficients``
     - A block with TotalCoeff 16 reaches coeff_token, so total_zeros is absent
   * - ``cavlc.level_prefix_14_suffix_0``
     - A level with levelCode 14 to 29 at suffixLength 0
   * - ``cavlc.level_prefix_15_suffix_0``
     - A level with levelCode 30 to 4125 at suffixLength 0 (the escape with level_prefix 15)
   * - ``cavlc.first_level_ones_N``
     - The first level of a block with N trailing ones, N = 0, 1, 2
   * - ``cavlc.nc_0_to_1``
     - coeff_token from the table of nC 0 to 1, and likewise ``nc_2_to_3``, ``nc_4_to_7``, ``nc_8_up``
   * - ``cavlc.nc_chroma_dc``
     - coeff_token of a chroma DC block (nC = -1)
   * - ``mb.nbr_X_picture_edge``
     - Neighbour X (A, B, C or D) of a macroblock is outside the picture
   * - ``mb.g_slice.nbr_X_slice_edge``
     - Neighbour X is inside the picture but in an earlier slice (frame encoder)
   * - ``mb.g_row_slice.nbr_X_row_slice``
     - The same at the row slices of the intra-only build
   * - ``mb.g_intra4x4[M].in_i_picture``
     - An Intra4x4 macroblock uses mode M (0 to 8) in an I picture, and ``in_p_picture`` in a P picture
   * - ``mb.g_intra8x8[M]``
     - The same for Intra8x8
   * - ``mb.g_intra16x16[M]``
     - Intra16x16 with mode M (0 to 3), in I and in P pictures
   * - ``mb.g_chroma[M]``
     - An intra macroblock with chroma mode M (0 to 3), in I and in P pictures
   * - ``mb.p_16x16``, ``p_16x8``, ``p_8x16``, ``p_8x8``, ``p_skip``
     - The partition or P_Skip is coded
   * - ``mb.i_pcm_in_i_picture``
     - I_PCM in an I picture, and ``i_pcm_in_p_picture`` in a P picture
   * - ``mb.qp_0``, ``mb.qp_51``
     - A coded macroblock at QP 0 or 51
   * - ``mb.skip_run_picture_end``
     - A skip run is written because the picture ends in P_Skip
   * - ``mb.skip_run_slice_end``
     - A skip run is written because a new slice starts after it
   * - ``nal.skip_run_restart``
     - A skip run closes a slice that ends at a restart
   * - ``nal.hd_1080_cropped``
     - A 1920x1080 picture starts, coded as 1088 rows with a crop of 8 rows
   * - ``ring.ring_full``
     - The ring writer stalls on a full ring
   * - ``ring.ring_full_after_stop``
     - A stopped picture drops its bytes at a full ring
   * - ``regs.abort_while_busy``
     - CTRL.ABORT while a picture is encoded, and ``abort_while_idle``, ``abort_while_stopping``
   * - ``regs.error_stop``
     - An AXI error response stops the encoder
   * - ``regs.irq_NAME``
     - The event of each IRQ_STATUS bit (PIC_DONE, CPB_UNDERFLOW, DMA_ERROR, CMD_ERROR, ABORTED, SLICE_DONE, RING_LEVEL)
   * - ``dma.read_slverr``
     - A read response with SLVERR, and ``read_decerr``, ``write_slverr``, ``write_decerr``

The ``in_p_picture`` points of the intra modes wait for intra macroblocks in P pictures
and stand in ``dv/cover/known.tsv`` until then.

Not yet run
-----------

Coverage is not part of ``make ci``. The instrumented ``kul_ec`` testbench fails
``random_pictures`` and takes 231 cycles for the densest macroblock, where the plain build
passes with 229, so the counters change what Verilator simulates there. Until that is
resolved the test builds stay uninstrumented by default, and line, branch and cover-point
figures of the whole test list have not been measured. The layout target is not part of
the per-landing run either.
