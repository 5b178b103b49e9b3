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

With ``KUL_STAGES=1`` the stage monitor (``kul_stage_monitor``) compares every channel
between the units with the model's stage traces and names the first unit that
diverges, with the picture, the macroblock and the field.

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
60 pictures of 1920x1080 at 20 Mbit/s.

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
``p_intra_cut_1mbps``      1 Mbit/s, CPB 200,000 bits, cut after picture 1. Picture 2: 91 intra,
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
   * - ``mutant_m16_prove``, ``mutant_m29_prove``
     - mutant equivalence (see Mutants)
     - the full unit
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
``dma_read_bmc12``. The reference window (``kul_refwin``) has no proof.

Mutants
-------

``dv/mutants/table.tsv`` lists one-line faults planted on purpose to measure the tests.
They are deliberate test bugs. ``scripts/mutants.sh run`` applies each to a copy of the
repository, never to the product, and runs the unit test named in its row. A mutant is
killed when that test fails or its watchdog fires. A mutant that does not build counts
as no kill. The rows were drawn once with ``shuf`` over the RTL lines of all units that
contain an operator of the fixed list in the script, half on control lines and half on
data lines, and later draws only add rows.

Of the mutants that survived their unit test, M21 and M22 are now killed by the
``kul_fme`` lane-count and reset-timing tests, M23 by the ``kul_rec`` macroblock runs and
M09 by the fetch bound of the ``kul_refwin`` testbench. Three are proved equivalent, as
``dv/mutants/equivalent.tsv`` records. M29 (``mutant_m29_prove``, unbounded) is
overwritten before every read. M16 (``mutant_m16_prove``, unbounded) is the reset value
of ``pair_y_q`` in ``kul_fme_search``, and the miter shows that the step sequencers of the
original and the mutant agree from reset, with ``pair_y_q`` equal whenever a step issues.
The lane registers that it feeds are loaded every cycle and read only with their valid
bit, so they are not part of the miter. M03 (``mutant_m03_same_netlist``) writes past the
end of an array in its extra loop step, which the language ignores, and Yosys elaborates
it to the original's netlist. A survivor with a proof or a waiver is reported as a note,
neither passed nor failed. One is waived (``dv/mutants/waivers.tsv``). M17 (the reset
value of ``up_q`` in ``kul_rec``) is loaded in the state that precedes every read, and
no proof was run.

Not yet run
-----------

Line and branch coverage and the layout target are not part of the per-landing run.
