Verification
============

The frame encoder is checked against one transaction-level reference model, the C
encoder in ``dv/model``. The model and the top-level tests are written from the
specification (the encoder specification, the interface specification and the design
document) without reading the RTL. Where a test and the RTL disagree, the specification
decides which one is fixed.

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
#. The done records after the last reset match the model's pictures one by one, in
   order: status, DONE_OFFSET, DONE_BYTES, AVG_QP and CPB_UNDERFLOW, and SLICE_COUNT in
   the cases that read it after each record. A stopped picture must give exactly one
   record of status 1 (an AXI error, also when an abort follows) or 2 (an abort) ahead
   of the record of its recovery picture, and its DONE_BYTES must be the size of one of
   the model's cuts of that picture (described below), except when the ring was full at
   the stop. Its AVG_QP must be 0 and its CPB_UNDERFLOW clear. The fields of a discarded
   record (status 3) are checked by the testbench.

The stream checker's CPB model runs on across IDR pictures and starts again only at the
first picture and after a stop, as the encoder's does. A filler that takes its fullness
below zero fails. The first buffering period of a sequence must carry ``ceil(90000 *
(CPB_SIZE >> 1) / BITRATE)``, and later ones are checked on the HRD timeline below.

The checker also runs the HRD of H.264 Annex C on every rate-controlled stream, from the
bit rate, CPB size and clock tick of its SPS and the delays of its SEI. With ``cbr_flag``
1 the bits of the sequence, filler included, arrive at the bit rate with no gap from its
first bit. The first picture leaves at ``initial_cpb_removal_delay`` / 90,000 s, and every
later one ``cpb_removal_delay`` ticks after the first picture of the previous buffering
period. The case fails when a picture leaves no later than the one before it, when the last
bit of an access unit arrives after its removal, or when the buffer holds more than
CPB_SIZE bits. Times are compared exactly in integers. Because the initial delay is
rounded up, the HRD can hold more than the CPB model at a removal, by less than
BITRATE / 90,000 bits plus the fraction of a bit that the model keeps in ``acc``. This is
not an error. In ``intra_cpb_bound`` the HRD peaks at 8,193 bits and the model at 8,192.
Every later buffering period, at an access unit ``n > 0`` of the sequence, must carry an
``initial_cpb_removal_delay`` between the floor and the ceiling of ``dtg90(n) = 90000 *
(tr,n(n) - taf(n - 1))`` of H.264 C.3. ``tr,n(n)`` comes from the first delay and the
``cpb_removal_delay`` values, and ``taf(n - 1)`` from the bits of the stream so far at the
HRD bit rate, both in the same exact integers, so the checker does not repeat the
encoder's running sums. In ``intra_rc_bp_delay`` picture 1 must carry 17,263 or 17,264.
``cpb_removal_delay`` itself must be 0 at the first picture of a sequence and otherwise
twice the pictures since the last IDR picture, so the second IDR picture of IDR, P, IDR
carries 4. A case with ``perf_target`` holds the target for every P picture, and
``run_case.sh`` prints the worst picture and the average. With ``abort_in_stop`` the
testbench writes CTRL.ABORT as soon as it sees the first error response, while the error
still stops the picture (HALTED must still be clear after the write). The error then
sets the record status, and DMA_ERROR and ABORTED must both be set.

A directed case states what its content must reach, and ``run_case.sh`` reads it from
the model's trace, which holds one line per macroblock. Since the stream must equal the
model's, the RTL coded the same macroblocks. A line ``expect_mb PICTURE MACROBLOCK``
lists a type (``MbPSkip``), trace fields (``forced=1``, ``restart=1``, ``slice=75``) or
the neighbour keys of Intra macroblocks in P pictures that the macroblock holds (the
trace's ``nb=`` field), and a line ``expect_slices PICTURE N`` asks for at least ``N``
slices. A missing macroblock, field or key fails the case.

A picture stopped by an abort or an AXI error is checked against the model too. The model
codes that picture first as the testbench pushed it and records, for every macroblock,
the size and the last 16 bytes of the picture cut after that macroblock. In the cases
that set ``stopped_check``, the bytes received for the stopped picture must equal one of
these cuts (only their beginning when the ring was full at the stop). A stop once the
filler has started leaves the last cut, which is the whole picture, and then a filler NAL
unit of at least 6 bytes and no longer than the model's. Its bytes must be the model's
filler up to its last byte, which must be 0x80. For example, ``abort_in_filler`` receives
the whole picture of 523 bytes and 1,440 bytes of the 4,810-byte filler of the model's
attempt. The done record of every stopped picture must have the size of a cut or of such
a filler ending. The picture is then coded again as the recovery IDR picture of the
expected stream. A case can place an abort in the cycle of a slice restart. The testbench
watches the top's restart strobe by hierarchical reference only for this timing. A first
run with the same seed finds the cycle of the restart, and a second run completes the
CTRL write in that cycle and fails if the strobe is not high there.

Besides the comparisons with the model, the frame encoder's testbench checks the
registers and the memory traffic itself:

- After every reset ID must read 0x4B410100, STATUS 0x4 and RING_WR_PTR 0, and the first
  access, started in the first cycle after the reset release, must complete without wait
  states (see ``early_access`` for the other case).
- Every read must lie inside the source pictures or the three reconstruction buffers, and
  every write inside the ring or the reconstruction buffers.
- Each record must have the status that the case expects, the DONE_OFFSET where the
  previous record ended, and no more DONE_BYTES than were read from the ring.
- After a stopped picture's record, HALTED and IDR_REQUIRED must be set. ABORTED must be
  set after an abort and DMA_ERROR after an error response, and neither without its cause
  (``abort_in_stop`` and ``error_after_abort`` set both). Every command queued behind the
  stop must give a discarded record with every field 0, both queues must then be empty,
  a P command must be refused with ERROR NOT_IDR (0x10) and not queued, and HALTED must
  be clear after RESUME.
- An abort's record must come within 20,000 cycles of the CTRL write, with no AXI read or
  write outstanding when ``irq_o`` rises for it, and the bytes of an aborted picture must
  begin with a start code (unless ``error_after_abort`` keeps them out of memory). Every
  NAL unit in them must end with a nonzero byte, its stop bit. A filler NAL unit may only
  come last, with a four-byte start code, bytes 0xFF after its header and the trailing
  byte 0x80, at least 6 bytes in all. The end of the last unit is exempt when the ring was
  full at the stop.
- At the end PIC_DONE must be set, DMA_ERROR and CMD_ERROR clear, ERROR 0, the encoder
  idle with both queues empty, ``irq_o`` high and no byte left in the ring. The bytes read
  from the ring must equal the sum of DONE_BYTES, and PERF_MBS must equal the macroblocks
  of the records of status 0 to 2 after the last reset.

A run ends at its watchdog after 2,000,000 cycles plus 2,000 a macroblock of every
picture, or after 500,000 cycles plus 2,000 a macroblock of one picture without a record
or ring data.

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

The case ``ring_resume`` runs the same five pictures with holds of 2,000 cycles and the
checks above, and also checks how the ring stall ends. Once the 2 KB ring of picture 2
has been full for the hold, the testbench reads PERF_RING_STALL, takes every byte, writes
RING_RD_PTR, and reads the counter again 20 cycles after that write and 40 cycles after
that read. A read returns the count up to two cycles before its setup phase, and the
interface specification lets the encoder take bytes up to three cycles after the freeing
write. The counter may therefore grow between the first two reads by at most the cycles
from the start of the first read to the end of the write, plus two, plus three, and the
third read must equal the second. The cycles from the RING_RD_PTR write to the next write
address inside the ring are logged and not checked, because the writer gathers a burst
first. The case fails if no such address comes.

With ``KUL_STAGES=1`` the stage monitor (``kul_stage_monitor``) compares every channel
between the units with the model's stage traces and names the first unit that
diverges, with the picture, the macroblock and the field. The model codes a stopped
picture twice but traces only the recovery IDR picture, under the stopped picture's
number, and its ``stops.txt`` names that picture. The monitor therefore leaves the first
start of that picture uncompared and gives its number to the next start. A stop that
does not come in that start, or one in any other picture, fails ``stage_pic``.

Coefficient blocks carry neither an address nor an epoch, so the monitor gives each group
of blocks to the next record on the ``kul_ec`` record channel that has blocks, in order.
It keeps this pairing through the uncompared attempt and across picture starts, because
the blocks of a macroblock dropped by a stop can still reach ``kul_ec`` after the
recovery picture has started. A group whose record came before the current picture
started is counted as dropped and not compared. An entry ``stages CASE`` in the test list
runs a case with ``KUL_STAGES=1`` under the name ``CASE_stages``, and every channel that
carried traffic must then pass.

The intra-only build has its own testbench, ``tb_enc_intra_top`` in ``dv/tb_intra``, with
the same APB master, an AXI4-Stream pixel source that sends the NV12 lines in stream
order with random gaps, and a bitstream sink with random backpressure. A case with the
key ``build intra`` runs this testbench, and ``run_case.sh`` compares the received bytes
with the model's (``kul_model --intra``) and the decoder's output with the model's
reconstruction.

The bitstream monitor (``kul_bs_monitor``) checks the stream rules on every beat:

- a packet starts with a whole beat of start code (``00 00 00 01``, ``tkeep`` all ones
  and no ``tlast``)
- ``tuser`` is set on the first beat of exactly the packets that hold an SPS, and the
  first packet after reset has it
- ``tkeep`` is all ones before the final beat and a run from byte 0 on it
- no ``00 00 00``, ``00 00 01`` or ``00 00 02`` appears inside a NAL unit, because that
  would be a NAL unit end without ``tlast``
- a NAL unit holds at least two bytes and does not end in a zero byte
- an empty final beat (``tkeep`` 0) comes only after an abort, and a packet that is still
  open eight beats after the abort fails

``kul_axis_rules`` checks both links: a beat is held until it is taken, and the device
side (pixel ``tready``, bitstream ``tvalid``) stays low in reset and for the two edges of
the reset release.

The testbench reads the done records one by one. A record of status 0 takes its
DONE_BYTES from the monitor, with ``tuser`` only on the first byte of the access unit, and
each slice end is paired with the last input beat of its row. A picture must have exactly
one slice per macroblock row, no slice may end before the last beat of its row, and the
latency must stay within two row times (2 x 395 cycles per macroblock of width) unless the
case sets ``latency_check 0``. Status 2 is allowed only for the aborted picture, and a
record with CPB_UNDERFLOW set only with ``underflow_expected``. ``run_case.sh`` then
requires as many records of status 0 after the last reset as the model has pictures, each
with the model's DONE_BYTES, AVG_QP and CPB_UNDERFLOW. The stream checker requires every
picture to be an IDR picture and checks the row slices: each picture has one slice per
macroblock row, and slice ``n`` starts at macroblock ``n`` times the width in macroblocks.
The pictures with CPB_UNDERFLOW set must be exactly those that the checker finds below
zero (not checked in a case with an abort), and ``underflow_expected`` needs at least one.

After every reset ID must read 0x4B410180 and STATUS 0x4, under the same rule for the
first access as in the frame encoder's testbench. At the end of a run, 20 cycles after
the last record, PIC_DONE must be set, DMA_ERROR and
CMD_ERROR clear, CPB_UNDERFLOW set exactly when a record reported an underflow, ERROR 0,
the encoder idle with both queues empty, ``irq_o`` high, no byte received after the last
record, no packet open and every pixel beat taken. A run ends at its watchdog after
1,000,000 cycles plus 4,000 a macroblock of every picture (plus the row pacing), or after
200,000 cycles plus 4,000 a macroblock of one picture without a record.

After an abort the intra-only testbench requires HALTED and IDR_REQUIRED, a discarded
record with every field 0 for each queued command, both queues empty and ABORTED set. A
push with IDR clear must then be refused with NOT_IDR or INVALID_CMD, and HALTED must be
clear after RESUME. A picture whose first beats were taken before the abort is lost with
them, and ``run_case.sh`` runs the model again on the input without it.

The model also stops with an error after a picture where a claim that rate control
rests on fails: a slice closed early with fewer than ``D`` macroblocks, more than ``(N -
1) / D`` early closes in a picture, a slice ended by a close or a restart with at most
``8 * SLICE_MAX / 9`` macroblock bits at a SLICE_MAX of 800 or more, a picture that has
committed no more than its target before its last ``D`` macroblocks and is still forced
at its last macroblock (unless the floor ``fb_q >> 2`` lifted the target above the cap),
and a filler larger than the fullness. These checks run in every top-level case.

``dv/model/selfcheck.sh BUILD`` runs ffmpeg's decoder on every stream of a set of model
runs and the stream checker on the rate-controlled ones. ``selfcheck.sh BUILD hd`` runs
60 pictures of 1920x1080 at 20 Mbit/s. ``selfcheck.sh BUILD uhd`` runs 60 pictures of
3840x2160 at 1, 20 and 100 Mbit/s on two contents, a pan and the same pan cut at picture
20 to a zooming fractal, and fails a rate window off by more than 3%. Arguments after
``uhd`` pick contents (``pan``, ``cut``) or rates. The CPB is half a second, except at
1 Mbit/s, where the IDR command needs at least 1,558,272 bits at this size and the run uses
1,600,000.

Case keys
~~~~~~~~~

A case file holds one key and its value on a line, and ``#`` starts a comment. A key
that a reader does not know is ignored. These keys are read by both testbenches, by
``run_case.sh`` or by the stream checker:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Key
     - Meaning
   * - ``width``, ``height``, ``frames``
     - Picture size in pixels and the number of pictures. The frame encoder's testbench
       needs even sizes of at least 16, and the intra-only one a width of at least 32 that
       is a multiple of 4.
   * - ``source``
     - The ffmpeg lavfi graph of the content (``testsrc2`` by default). Its first source
       gets the picture size and rate unless it names a size of its own.
   * - ``qp``
     - The picture QP in FRAME_CTRL (26 by default)
   * - ``rc``, ``bitrate``, ``cpb_size``, ``qp_min``, ``qp_max``, ``qp_step``
     - RC_CTRL, BITRATE and CPB_SIZE. The defaults are rate control off, 1,000,000 bit/s,
       1,000,000 bits and the QP range 0 to 51 with a step of 4.
   * - ``fps_num``, ``fps_den``
     - FRAME_RATE and the rate of the content (30/1 by default)
   * - ``deblock_disable``, ``alpha_div2``, ``beta_div2``, ``chroma_qp_offset``
     - The fields of DEBLOCK
   * - ``build``
     - ``intra`` runs the intra-only testbench and the model with ``--intra``
   * - ``reset_at``
     - A reset this many cycles after the setup, after which the whole sequence starts
       again. Only what comes after the last reset is checked.
   * - ``early_access``
     - The first write after each reset (IRQ_ENABLE) starts while the release of
       ``rst_ni`` is still synchronized. It must take at least one wait state, complete
       without PSLVERR and read back.
   * - ``abort_picture``
     - The picture that the testbench aborts. The frame encoder's testbench takes it from
       1 to the last picture, the intra-only one from 0 to the picture before the last.
   * - ``restart_cpb_size``
     - With ``abort_picture`` in the intra-only build, the command after RESUME and the
       pictures after it have this CPB_SIZE
   * - ``rate_target``
     - The stream checker fails a 30-picture window whose rate is off by more than this
       many percent
   * - ``apb_noise``
     - The APB requester drives random PADDR, PWRITE, PWDATA, PSTRB and PPROT in every
       cycle with PSEL low and random PWDATA in every read. Before each push every register
       from 0x020 to 0x060 is read twice and must return the value last written (or its
       reset value) with its reserved bits 0.
   * - ``underflow_expected``
     - Pictures may underflow the CPB. The stream checker lists them instead of failing,
       and the intra-only testbench accepts records with CPB_UNDERFLOW set. A picture that
       underflows the HRD must be one of them.

The frame encoder's testbench reads these keys as well:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Key
     - Meaning
   * - ``idr_period``
     - Every picture whose number is a multiple of it is an IDR picture. The attempt of a
       stopped picture is pushed as P unless the period makes it IDR, as the model codes it.
   * - ``slice_max``
     - SLICE_MAX (0 by default). The stream checker fails a slice NAL unit longer than it.
   * - ``ring_size``
     - RING_SIZE (65,536 by default)
   * - ``ring_drain_delay``
     - The ring is read at most once in this many cycles
   * - ``rows_paced``
     - The source rows of each picture are written into memory two at a time, and
       ``src_rows_i`` counts each pair this many cycles per macroblock of width after it is
       written
   * - ``rdlat``
     - Read data comes this many cycles after the address, with every channel ready
   * - ``axi_ready``, ``axi_gap``
     - The memory model is ready in this percentage of cycles and leaves gaps between
       responses in this percentage, also with ``rdlat``
   * - ``perf_target``
     - Every P picture and their average must take at most this many cycles per
       macroblock
   * - ``recon_offset``
     - Bytes added to the base of every reconstruction and reference buffer
   * - ``error_picture``, ``error_row``
     - The first 64 bytes of this picture's luma source, from row ``error_row`` (0 by
       default), are answered with an error response. The pictures before it must equal
       the model's, and the reconstruction after it must equal a second model run over the
       remaining pictures.
   * - ``stream_error_picture``
     - From the restart of this picture that ``abort_restart`` names, every write into the
       ring is answered with an error response. It needs ``slice_max``.
   * - ``error_resp``
     - 2 (SLVERR, the default) or 3 (DECERR). The first error response must carry it.
   * - ``abort_on``
     - What the abort waits for. With ``rows`` (the default) the picture waits on its
       source rows. With ``ring_full`` the ring is no longer read from the start of the
       picture, and the abort is written once the ring writes have stalled with fewer than
       16 bytes free. With ``restart`` the CTRL write completes in the cycle of a restart,
       as described above. With ``bytes`` the abort is written once ``abort_bytes`` of the
       picture have their write responses (RING_WR_PTR), and the picture's bytes up to
       that pointer must already hold a filler NAL header, or the case fails. The stopped
       picture must then end in a whole filler NAL unit.
   * - ``abort_rows``
     - With ``abort_on rows``, the rows raised for the aborted picture, a multiple of 16
       no larger than the height less 16. Commands queued behind it keep the camera on its
       tag, and the abort is written 1,000 cycles per macroblock after the pushes, when
       STATUS must still show it busy with no record.
   * - ``abort_restart``
     - The restart of the stopped picture on which the abort or the bitstream error is
       placed (1 by default)
   * - ``abort_in_stop``
     - CTRL.ABORT is written at the first error response of ``error_picture`` or
       ``stream_error_picture`` (described above)
   * - ``error_after_abort``
     - Every ring write from the abort on is answered with an error response. At least
       one must come, and DMA_ERROR must be set besides ABORTED.
   * - ``abort_halted``
     - After the stop, the recovery IDR command is pushed while HALTED. STATUS must read
       0x012 2,000 cycles later, and 2,000 cycles after an abort in that state it must read
       0x016 with nothing in IRQ_STATUS. A P push must then be refused with NOT_IDR with
       the IDR still queued, and RESUME starts it.
   * - ``abort_tag_behind``
     - The camera tag of the aborted picture stays this many pictures behind its SRC_TAG
       with ``src_rows_i`` at the full height, so that with 8 none of its rows count
   * - ``resume_at_once``
     - The registers of the recovery IDR are written before the stop. Once HALTED reads
       set after the stopped record, PUSH and RESUME are written at once and the rows of
       the new command raised. After an abort the RESUME must complete within 40 cycles of
       ``irq_o`` rising for the record. After an error the error range is removed before
       the PUSH, because the recovery reads the same source. STATUS must then show BUSY
       with nothing queued. The case needs ``abort_on rows`` or ``error_picture`` on the
       last picture.
   * - ``expect_dbf_split``
     - With ``resume_at_once``, the recovery picture must start while a macroblock is
       part-way into ``kul_dbf``, with some of its beats taken and not the last. The
       testbench reads the beats into ``kul_dbf`` and the picture start by hierarchical
       reference.
   * - ``aborted_read``
     - IRQ_STATUS is read back to back (two cycles a read) from the abort until ABORTED
       reads set, and STATUS is read in the next two cycles. The first read must show
       ABORTED clear, STATUS must then read HALTED and IDR_REQUIRED with BUSY clear,
       nothing queued and the stopped and discarded records in the done queue, and a
       RESUME written next must clear HALTED.
   * - ``abort_bytes``, ``ring_read_chunk``
     - The bytes for ``abort_on bytes``, and the most bytes software takes from the ring
       at a time (every byte written by default)
   * - ``abort_at_record``
     - A first run codes pictures 0 and 1, pushed back to back, and times ``irq_o`` for
       the record of picture 0. The block is then reset, the same accesses are made
       again, and the CTRL write with ABORT completes at the edge that pushed that record
       in the first run (two cycles before ``irq_o`` is sampled high). The AXI bursts
       issued up to that edge must equal the first run's. Picture 0 must keep its record
       of status 0 and picture 1 must come back discarded, with HALTED, IDR_REQUIRED and
       ABORTED set, and picture 1 is then pushed again as IDR. The case needs two
       pictures and no other stop.
   * - ``zero_ring``
     - Before the case, the block is reset with RING_SIZE left at 0 and the first picture
       pushed. For 20,000 cycles there must be no write outside the reconstruction
       buffers, STATUS must show it busy with no record and PERF_RING_STALL must count at
       least half of those cycles. A RING_RD_PTR write of the ring size must be refused
       with INVALID_CMD, and after an abort the record must have status 2 with DONE_BYTES
       and DONE_OFFSET 0, STATUS 0x006 and ABORTED set. The same is done with RING_SIZE
       16, and then the case runs after a third reset. It needs one picture.
   * - ``refuse_width``
     - One line for each width that an IDR push of 16 rows must be refused for with
       exactly INVALID_CMD and CMD_ERROR, leaving STATUS at 0x004. The pushes are made
       after reset, before the case.
   * - ``stopped_check``
     - The bytes of the stopped picture must be one of the model's cuts of it, or the
       whole picture and a filler closed with 0x80 (see above)
   * - ``refuse_cpb_size``
     - Before the first picture, an IDR push with rate control and this CPB_SIZE must be
       refused with INVALID_CMD and CMD_ERROR and leave the queue empty. A size below the
       lower limit is followed by a push at that limit minus 16, where the limit is the
       larger of 3 x (16 x N + 1024) bits for N macroblocks and the rate bound, rounded up
       to a multiple of 16. A size above the upper limit, the largest multiple of 16 with
       90,000 x CPB_SIZE <= 16,777,215 x BITRATE, is followed by a push at that limit plus
       16 instead. The write-one-to-clear of ERROR and IRQ_STATUS is checked after each.
   * - ``no_forced_from``
     - No macroblock of the model's trace from this picture on may be forced. The stream
       equals the model's, so the RTL forced none either. The intra-only cases read it too.
   * - ``ring_rebase``
     - Before this picture is pushed, a RING_SIZE write while the previous picture is
       coded must be refused with RING_BUSY. Once the encoder is idle the ring moves to a
       new RING_BASE, both pointers must read 0, and the next record must start at offset 0.
   * - ``slice_irq``
     - Pictures are pushed one at a time, and the ring is read on SLICE_DONE up to
       SLICE_END_PTR, which must not lie beyond RING_WR_PTR. A start code must follow
       every slice end that is not a picture end, at least one slice must be read while
       BUSY, a picture with several slices must have bytes read before its record, and
       SLICE_COUNT must equal the model's slices.
   * - ``ring_threshold``
     - RING_THRESHOLD. The ring is read only on RING_LEVEL (and at each record), the level
       must be at least the threshold then, and RING_LEVEL must be set at least once.
   * - ``stall_rows``, ``stall_ring``
     - Both together run the stall counter pictures of ``stall_counters`` with these holds
       in cycles. The case needs five pictures.
   * - ``ring_resume``
     - The end of the ring stall is checked as described for ``ring_resume``
   * - ``tag_hold``
     - Picture 1 waits this many cycles with the camera tag eight pictures ahead and
       ``src_rows_i`` at the full height. STATUS must show it busy with no record and no
       read of its source. The tag then goes to seven ahead with ``src_rows_i`` at 0, and
       the picture must be coded.
   * - ``overlap``
     - 1 points the reference at the buffer that each picture writes, and 2 places a ring
       over the first reconstruction buffer. The content is then undefined, so the model
       does not run, and every picture must end with status 0 and pass the testbench's
       own checks.
   * - ``expect_mb``, ``expect_slices``
     - Macroblocks and slice counts that the model's trace must show (described above)

The intra-only testbench reads these keys as well:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Key
     - Meaning
   * - ``pix_gap``
     - The source offers no beat in this percentage of cycles (20 by default)
   * - ``bs_ready``
     - The sink is ready in this percentage of cycles (70 by default)
   * - ``row_cycles``
     - The input lines are paced so that a macroblock row (16 luma and 8 chroma lines)
       takes this many cycles. With 0, the default, the source keeps about two lines queued.
   * - ``latency_check``
     - 0 measures the row latency without checking it (1 by default)
   * - ``bs_stall_at``, ``bs_stall_cycles``
     - The sink stops at this cycle for this many cycles
   * - ``abort_line``, ``abort_beat``
     - The abort is requested when this many lines of ``abort_picture`` have been taken,
       or this many beats into that line. A picture has 1.5 lines per luma row, with a
       chroma line after every second luma line.
   * - ``abort_when``
     - When the requested abort is written: ``open`` (the default) once an output packet
       is open or after 20,000 cycles, ``row_end`` right after a slice's last beat (which
       must come within 20,000 cycles), or ``now``
   * - ``abort_twice``
     - A second abort while HALTED must leave STATUS as it was
   * - ``feed_through_abort``
     - The pixels of the following pictures are sent on through the abort instead of
       waiting for the recovery
   * - ``abort_push_cycles``
     - The abort of ``abort_picture`` completes this many clock edges after the push of its
       command, with the same IDR command pushed again in between. The stopped record must
       hold only the parameter sets and, with rate control, the SEI.
   * - ``record_abort_picture``
     - The abort completes at the clock edge that pushes this picture's done record, which
       ``irq_o`` shows one edge later. A first pass without the abort finds that edge,
       counted from the first push, and after a reset the same stimulus runs again with the
       abort placed on it. ``irq_o`` must confirm the edge, the record must keep status 0,
       the queued command must get status 3, and HALTED, IDR_REQUIRED and ABORTED must be
       set. The case needs a sink that is always ready, no input gaps and two pictures
       after this one.
   * - ``drop_line``
     - This line of ``abort_picture`` is not sent
   * - ``malform``, ``malform_line``
     - This line of ``abort_picture`` ends after half its beats (``early``), after one and
       a half times its beats (``late``), or starts with ``tuser`` (``tuser``). The picture
       must give a record within four picture times (4 x 395 cycles per macroblock) of that
       line, its bytes are not compared, and an abort while idle and RESUME must give a
       clean start at the next picture.
   * - ``untagged_picture``
     - This picture is sent without ``tuser``. Its command must give no record for 395
       cycles per macroblock after the input has gone, and the next picture must then be
       coded as the model codes the input without it.
   * - ``idle_abort``
     - Before this picture is pushed, with every earlier record read, an abort must leave
       STATUS at IDR_REQUIRED alone and ERROR at 0
   * - ``pixels_first``
     - Picture 0 is sent from the reset release, and its command is pushed 2,000 cycles
       later
   * - ``refusals``
     - After reset, a push with a width of one macroblock and a push with a nonzero
       SLICE_MAX must be refused with INVALID_CMD and leave the queue empty
   * - ``command_checks``
     - After reset, pushes with widths of 20, 24, 28 and 34 must be refused with exactly
       INVALID_CMD, CMD_ERROR set and CMD_COUNT not raised. After the first push, a push
       with IDR clear must be refused in the same way.
   * - ``cpb_check``
     - After reset, a push with a CPB_SIZE 16 bits below the smallest accepted one must be
       refused with exactly INVALID_CMD, and so must one 16 bits above the largest. The
       smallest is the larger of 3 x (16 x N + 1024 + 256 x (R - 1)) bits for N
       macroblocks in R rows and the rate bound, rounded up to a multiple of 16, and the
       largest the delay bound, 16,777,215 x BITRATE / 90,000 rounded down to a multiple
       of 16.
   * - ``register_checks``
     - The register checks of the intra-only build, after reset and after the last
       picture (described below)
   * - ``queue_checks``
     - Five commands are pushed with their pixels held, so that one is popped and four
       wait. A push with a width of 16 and a valid push must both be refused with exactly
       QUEUE_FULL, with CMD_COUNT staying at 4. The case needs six pictures.
   * - ``done_hold``
     - With ``queue_checks``, four records are left unread for 20,000 cycles. DONE_COUNT
       must stay at 4 with the other commands queued, and exactly four access units must
       have been sent with no packet open.

With ``register_checks`` the testbench writes the memory and ring registers after reset.
They must read back, except the low four bits of RING_BASE_LO and RING_SIZE, which read 0,
and RING_WR_PTR must stay 0. PERF_SRC_STALL, PERF_RING_STALL, PERF_WIN_STALL and
RING_THRESHOLD must take a write and read 0, and SLICE_END_PTR and SLICE_COUNT must refuse
a write with an ERROR bit and CMD_ERROR and read 0. A read of 0x0B8 and a write to 0x0A8
must be refused with UNMAPPED, and IRQ_ENABLE must take 0x7F. After the last picture
SLICE_DONE and RING_LEVEL must never have been set, those six registers must read 0,
PERF_MBS must equal the macroblocks of the pictures coded (in a case without an abort),
and PERF_CYCLES must be nonzero and no more than the cycles since reset. ``irq_o`` must
follow IRQ_ENABLE and IRQ_STATUS within two cycles of each write.

Cases
~~~~~

Every case of the test list is below, in the groups of the list. A case runs in
``make ci`` unless it is marked ``regress``, and a case marked ``known`` stands in the
known-issues list of the README. Every case passes only with the checks of the sections
above, so the table gives the content and what the case adds to them. The cases of intra
macroblocks in P pictures (``p_intra_*``) are given in their own section below.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Content and what it checks
   * - ``p720_fixed_qp``
     - One I and two P pictures of 1280x720 at a fixed QP, with reads 200 cycles after the
       address, against ``perf_target`` 370
   * - ``p720_perf`` (regress)
     - The same at 100 Mbit/s with rate control
   * - ``static_1mbps`` (regress)
     - 60 still pictures at 1 Mbit/s with a CPB of 1,000,000 bits, where the remainder of
       the frame period matters, against ``rate_target`` 3
   * - ``rc_1mbps``
     - 60 pictures at 1 Mbit/s with a half-second CPB, against ``rate_target`` 3
   * - ``rc_20mbps``, ``rc_100mbps`` (regress)
     - The same at 20 and 100 Mbit/s
   * - ``rc_61440_pan``, ``rc_306048_pan`` (regress)
     - 60 pictures of a steady pan at 61,440 and 306,048 bit/s (the bits a macroblock of 20
       and 100 Mbit/s at 3840x2160) with a half-second CPB, against ``rate_target`` 3
   * - ``rc_61440_cut``, ``rc_306048_cut`` (regress)
     - The same with a cut from the test pattern to the pan at picture 20
   * - ``rc_3072_pan``, ``rc_3072_cut`` (regress, known)
     - The pan and the cut at 3,072 bit/s (1 Mbit/s at 3840x2160) with the smallest CPB
       that an IDR command accepts, 7,824 bits. Both miss the rate window.
   * - ``intra_rc_733k``, ``intra_rc_122k`` (regress)
     - Intra-only build, 60 pictures of a pan at 733,312 and 122,880 bit/s (the top rate
       and a sixth of it) with a half-second CPB, against ``rate_target`` 3
   * - ``p720_pan_limits`` (regress)
     - A 1280x720 pan of 64 by 32 samples into the second picture and back, so that vectors
       reach both ends of the search range, with reads at 200 cycles, ``axi_ready`` 70,
       ``axi_gap`` 20 and ``perf_target`` 370
   * - ``p720_1mbps`` (regress)
     - 1280x720 at 1 Mbit/s with a half-second CPB and the memory timing of
       ``p720_pan_limits``, against ``perf_target`` 370
   * - ``hd_1080`` (regress)
     - One I and one P picture of a 1920x1080 pan, coded as 1088 rows with cropping
   * - ``cif`` (regress)
     - Three pictures at 352x288
   * - ``qp_sweep_qp0``, ``qp_sweep_qp10``, ``qp_sweep_qp22``, ``qp_sweep_qp30``,
       ``qp_sweep_qp40``, ``qp_sweep_qp51``
     - One I and two P pictures at QP 0, 10, 22, 30, 40 and 51
   * - ``width1``, ``width2``, ``width3``
     - A pan 1, 2 and 3 macroblocks wide and 64 rows high, for the row interlock at narrow
       widths
   * - ``crop_176x136``
     - A height that is not a multiple of 16, which the SPS crops and the fetch pads
   * - ``crop_170x134``
     - Width and height both cropped
   * - ``hd_1080_i``
     - One I picture of 1920x1080, coded as 1088 rows with a crop of 8 rows
   * - ``pan_p``
     - A steady pan over five pictures, so that P macroblocks carry distinct vectors up to
       the right column
   * - ``zoom_p``
     - A zoom, so that the vectors differ across the picture
   * - ``window_skip_top``
     - 352x288 content moving up by 32.5 samples a picture, so that refined and skip
       vectors reach the top of the vertical range and the skip region starts above the
       window strip
   * - ``noise_p``
     - Uncorrelated noise
   * - ``pcm_noise``
     - Noisy texture at QP 4, for I_PCM macroblocks next to coded ones in I and P pictures
   * - ``static_p``
     - A still picture, for P pictures of P_Skip macroblocks
   * - ``idr_period``
     - An IDR picture every third picture
   * - ``deblock_off``
     - The deblocking filter disabled
   * - ``deblock_offsets``
     - ``alpha_div2`` 3, ``beta_div2`` -2 and a chroma QP offset of -5
   * - ``chroma_offset_high``
     - A chroma QP offset of 12 at QP 45, with ``alpha_div2`` -6 and ``beta_div2`` 6
   * - ``ring_small``
     - A 4 KB ring read at most once in 3,000 cycles, so that the ring wraps and the
       encoder stalls on it
   * - ``rows_paced``
     - Source rows raised two at a time, about as fast as the encoder takes them
       (``rows_paced`` 40)
   * - ``tag_window``
     - ``tag_hold`` 20,000 at 64x48
   * - ``recon_unaligned``
     - Reconstruction and reference buffers at a base that is 16-byte aligned but not
       4 KB aligned (``recon_offset`` 4,656)
   * - ``overlap_ref``
     - ``overlap 1`` at 64x48, so that every P picture reads the buffer that it writes
   * - ``overlap_ring``
     - ``overlap 2`` at 64x48 with a 4 KB ring over the first reconstruction buffer
   * - ``reset_mid``
     - A reset 20,000 cycles into the first picture with AXI traffic outstanding, then the
       whole sequence again
   * - ``reset_early_access``
     - The same with ``early_access``
   * - ``qp_jump``
     - Rate control at 320,000 bit/s with a QP step of 15 on content that is half still,
       for QP jumps across skipped macroblocks
   * - ``axi_error``
     - An error response on the source of picture 2, then the recovery IDR picture
   * - ``abort_mid``
     - An abort of P picture 2 while it waits with 64 of its rows, with the next command
       queued, then the recovery IDR picture
   * - ``cpb_underflow``
     - A cut from still bars to noise at 128,000 bit/s with a CPB of 200,000 bits and an
       IDR period of 4, so that the underflow guard forces macroblocks in a P picture and
       in the IDR picture after it
   * - ``cpb_refused``
     - ``refuse_cpb_size`` 7,808 at 176x144, then four pictures at 64,000 bit/s with the
       smallest accepted CPB, 7,824 bits
   * - ``rc_cpb_delay_bound``
     - ``refuse_cpb_size`` 3,200,000 at 48x32, 64 bit/s and one picture in two seconds,
       which only the delay bound refuses, then two pictures at the largest accepted CPB,
       11,920 bits
   * - ``rc_aim_low_delay``
     - A zooming fractal at 80x64 and 1,810,752 bit/s with a CPB of 90,528 bits, one and
       a half pictures. The filler holds the fullness at ``aim`` (75,443), and
       ``no_forced_from 1`` asks that no macroblock after picture 0 be forced.
   * - ``rc_slice_low_delay``
     - The same fractal at 1,906,752 bit/s with a CPB of 95,328 bits (1.5 pictures) and
       SLICE_MAX 1,173. ``G`` leaves room for 23 slice headers (19,650 at ``aim``, where
       the target is the floor, 15,889), and ``no_forced_from 1`` asks that the guard
       force no picture on its target.
   * - ``rc_slice_two_pictures``
     - The same at 1,592,960 bit/s with a CPB of two pictures, 106,192 bits, and
       SLICE_MAX 1,349 (``G`` 19,784 and ``L`` 14,838), with ``no_forced_from 1``
   * - ``rc_slice_700_low_delay``
     - The same at 1,810,752 bit/s with a CPB of 108,640 bits (1.8 pictures) and
       SLICE_MAX 700, where ``G`` counts ``N - 1`` restarts because SLICE_MAX is below
       800. A picture restarts up to four slices, and ``no_forced_from 1`` holds as above.
   * - ``rc_low_delay_pan``
     - A texture panning by a fraction of a sample a picture, at 176x144 and 3,088,768 bit/s
       with a CPB of 154,432 bits (1.5 pictures) and SLICE_MAX 0. At ``aim`` (128,695) the
       target is ``L``, 43,779, a quarter below ``G`` (58,372), and the bits of a picture
       move by more than a QP step from picture to picture. ``no_forced_from 1`` asks that
       the guard force no picture under the QP control.
   * - ``rc_forced_after_pcm``
     - Noise at 64x48 with QP_MIN and QP_MAX 6 and a CPB of 60,000 bits at 320,000 bit/s.
       In the first P picture macroblock 4 falls back to I_PCM after an inter decision and
       the guard forces the picture from macroblock 5, which is coded as Intra16x16. Its
       intra notice lets macroblock 6 be coded as P_Skip.
   * - ``p_intra_*`` (16 cases)
     - See Intra macroblocks in P pictures. ``p_intra_cut_720p_perf`` runs in ``make
       regress``.
   * - ``slice_640``, ``slice_700``, ``slice_1000``, ``slice_1500``
     - Still bars with moving noise patches at SLICE_MAX 640 (QP 16), 700, 1,000 and 1,500
       (QP 22), so that skip runs end in large macroblocks and, at 640, both the early
       close and the restart happen
   * - ``slice_cif_640`` (regress)
     - A zoom that starts from a still picture at 352x288 with SLICE_MAX 640
   * - ``slice_cif_1500`` (regress)
     - Still bars with noise patches at 352x288 with SLICE_MAX 1,500
   * - ``slice_720p_1500`` (regress)
     - 1280x720 with SLICE_MAX 1,500 and reads at 200 cycles, against ``p720_fixed_qp``
       for the cost of a restart
   * - ``slice_skip_runs``
     - Noise patches at SLICE_MAX 700 and QP 24, chosen so that skip runs are ended by a
       macroblock that does not fit inside a row, across a row end and after eight skipped
       macroblocks. The positions are not checked by the case.
   * - ``slice_restart_rows``
     - SLICE_MAX 676 at QP 12, chosen so that restarts fall in row 0 of the IDR picture
       and at the first macroblock of a row. The positions are not checked by the case.
   * - ``slice_qp0_noise``
     - Weaker noise at QP 0 with SLICE_MAX 640, for slices of one or two macroblocks near
       the I_PCM bound
   * - ``slice_pcm_every_mb``
     - Strong noise at QP 0 with SLICE_MAX 640, for I_PCM macroblocks in slices of their
       own
   * - ``slice_rc_guard``
     - A cut from still bars to noise at 1 Mbit/s with a CPB of 120,000 bits and
       SLICE_MAX 700, for restarts of I_PCM macroblocks ahead of the underflow guard
   * - ``slice_rc_cpb_limit``
     - Noise at 1 Mbit/s with SLICE_MAX 640 and the smallest accepted CPB, 33,408 bits,
       which the rate bound sets
   * - ``slice_rc_many_slices``
     - See Slices at the underflow guard
   * - ``abort_ring_full``
     - ``abort_on ring_full`` for P picture 2 with a 2 KB ring at QP 8, with
       ``stopped_check`` on the bytes that reached the ring
   * - ``abort_rows_zero``
     - An abort of picture 1 with none of its rows raised, so nothing of it is committed,
       with ``stopped_check``
   * - ``abort_restart``
     - ``abort_on restart`` on the first restart of picture 2 at SLICE_MAX 700, with
       ``stopped_check``
   * - ``stream_error_restart``
     - ``stream_error_picture`` 2 at SLICE_MAX 700, so that the stop meets the restart
   * - ``ring_rebase``
     - ``ring_rebase`` 2 with an IDR period of 2
   * - ``axi_error_decerr``, ``stream_error_decerr``
     - ``axi_error`` and ``stream_error_restart`` with ``error_resp`` 3
   * - ``error_then_abort``
     - ``abort_in_stop`` on the source error of picture 2 at 200 cycles of read latency
   * - ``abort_halted``
     - An abort of picture 2, the last one, while it waits with 64 of its rows, with
       ``abort_halted``
   * - ``abort_then_error``
     - An abort of picture 2 while it waits with 64 of its rows, with
       ``error_after_abort``. The record has status 2.
   * - ``ring_size_zero``
     - ``zero_ring`` on one 16x16 IDR picture
   * - ``abort_drain_restart``
     - IDR pictures of 32x32, picture 1 aborted with ``abort_tag_behind`` 8 and recovered
       with ``resume_at_once``, with ``stopped_check``. The deblocking filter's assertion
       on 24 beats a macroblock must hold while the stopped macroblocks drain.
   * - ``error_drain_restart``
     - Two pictures of 64x64, picture 1 stopped by an error response on luma row 48 and
       recovered with ``resume_at_once`` and ``expect_dbf_split``. The recovery starts
       with 6 beats of a stopped macroblock in ``kul_dbf``.
   * - ``abort_in_filler``
     - IDR pictures of 32x32 at 1,280,000 bit/s with a CPB of 96,000 bits, where the
       filler is 4,852 bytes, and a 1 KB ring read 64 bytes at a time. Picture 1 is
       aborted with ``abort_on bytes`` at 1,500 bytes, with ``stopped_check``.
   * - ``abort_at_record``
     - ``abort_at_record`` on two IDR pictures of 32x16 with a 1 MB ring and reads 2
       cycles after the address
   * - ``abort_aborted_read``
     - ``aborted_read`` on an abort of picture 1 of four at 32x32, waiting with 16 of
       its rows, with pictures 2 and 3 queued
   * - ``forced_notice_intra``
     - Noise at 64x48 with rate control at QP 6, 480,000 bit/s and a CPB of 60,000 bits.
       In P picture 1 macroblocks 0 to 4 are I_PCM and the guard forces the rest, so
       forced macroblock 5 is Intra16x16 and forced macroblock 6 must be P_Skip
       (``expect_mb``).
   * - ``small_width_limit`` (``xinit_small``)
     - The reduced configuration with ``refuse_width`` 66, 80 and 96, then two pictures
       of 64x32
   * - ``slice_done_cif``
     - ``slice_irq`` at 352x288 with SLICE_MAX 1,500
   * - ``ring_level``
     - ``ring_threshold`` 1,024 with a 4 KB ring at QP 12
   * - ``stall_counters``, ``ring_resume``
     - See above
   * - ``apb_noise``
     - Five pictures of 80x64 (IDR period 3) under rate control at 960,000 bit/s and
       30000/1001 pictures a second, with QP limits 12 and 44, SLICE_MAX 800 and deblocking
       offsets. With ``apb_noise`` the APB master puts random address, direction, data,
       strobes and protection on the bus whenever PSEL is low, and random PWDATA in every
       read. Before each push every register from 0x020 to 0x060 must read back twice as
       written, with reserved bits 0, and at least a quarter of the cycles of the run must
       carry noise.
   * - ``intra_qcif``
     - Intra-only build at 176x144 with ``refusals``
   * - ``intra_cif``
     - 352x288, 22 macroblocks a row
   * - ``intra_width2``
     - The smallest width of 32 pixels, 64 rows high, with rows at 790 cycles
   * - ``intra_width3``
     - 48x48 at QP 22 with ``bs_ready`` 30 and ``pix_gap`` 50
   * - ``intra_gate``
     - One picture of 32x32, the case that also runs on the netlist
   * - ``intra_width2_slow`` (known)
     - 32x48 at QP 22 with ``bs_ready`` 30 and ``pix_gap`` 50. It misses the row latency.
   * - ``intra_latency_w2_sink25``, ``intra_latency_w3_sink25``,
       ``intra_latency_qcif_sink25``
     - Strong noise at QP 10 under rate control at the top rate (44,416, 66,624 and
       733,312 bit/s at 32x48, 48x48 and 176x144) with a half-second CPB, rows at 395
       cycles per macroblock of width and the sink ready in 25% of cycles
   * - ``intra_latency_w2_sink30``, ``intra_latency_w3_sink30``,
       ``intra_latency_qcif_sink30``, ``intra_latency_w2_sink50``,
       ``intra_latency_w3_sink50``, ``intra_latency_qcif_sink50``
     - The same with the sink ready in 30% and 50% of cycles
   * - ``intra_latency_w2_sink2``, ``intra_latency_w3_sink2``,
       ``intra_latency_qcif_sink2`` (known)
     - The same with the sink ready in 2% of cycles, the sink of the specified limit. They
       miss the row latency, as the interface specification states.
   * - ``intra_crop_172x134``
     - Both directions cropped, with a width that is a multiple of 4 but not of 16
   * - ``intra_qp0``
     - Noisy macroblocks at QP 0, for I_PCM next to coded neighbours
   * - ``intra_qp51``
     - QP 51
   * - ``intra_rc_low``
     - 1 Mbit/s with a CPB of 120,000 bits, for the underflow guard
   * - ``intra_rc_low_delay``
     - A zooming fractal at 3,041,280 bit/s with a CPB of two pictures, 202,752 bits. At
       ``aim`` (152,064) ``G`` is 71,904 and the target is ``L``, 53,928, and the pictures
       settle at about 60,000 bits. ``no_forced_from 0`` asks that no macroblock be forced.
       The rate is above the build's top rate, so ``latency_check`` is 0.
   * - ``intra_rc_high``
     - 4 Mbit/s with filler after the slices and rows at 4,345 cycles
   * - ``intra_abort``
     - An abort of picture 1 at line 36 once a slice is leaving, with ``bs_ready`` 30
   * - ``intra_abort_row_end``
     - The same with ``abort_when row_end``, so that no packet is open
   * - ``intra_abort_mid_row``
     - An abort at line 60 of picture 1, while row 1 is coded
   * - ``intra_reset_mid``
     - A reset 20,000 cycles into the first picture with both streams busy, then the whole
       sequence again
   * - ``intra_reset_early_access``
     - The same with ``early_access``
   * - ``intra_one_row``
     - The smallest picture, one row of two macroblocks, with rows at 790 cycles
   * - ``intra_width_max``
     - The largest width, 4096x32
   * - ``intra_hd_1080``
     - One picture of 1920x1080, coded as 1088 rows with a crop of 8 rows in 68 row slices
   * - ``intra_max_size`` (regress)
     - One picture of 4096x2304, 144 row slices
   * - ``intra_deblock_offsets``
     - ``alpha_div2`` -3, ``beta_div2`` 5 and a chroma QP offset of -7
   * - ``intra_deblock_off``
     - The filter disabled, with a chroma QP offset of 12 at QP 45
   * - ``intra_rc_ntsc``
     - Rate control at 30000/1001 pictures a second with QP from 24 to 38 in steps of 2, so
       that the fullness carries a remainder and the limits clip
   * - ``intra_cpb_bound``
     - ``cpb_check``, then three pictures at the smallest CPB, 13,968 bits
   * - ``intra_rc_bp_delay``, ``intra_rc_bp_delay_long``
     - Two and twelve pictures of a pan at 64x48, 44,928 bit/s and a CPB of 18,352 bits,
       whose later buffering periods the stream checker holds to ``dtg90`` of C.3
   * - ``intra_cpb_underflow``
     - The smallest CPB at 19,200 bit/s, less than a forced picture costs, with
       ``underflow_expected``
   * - ``intra_registers``
     - ``register_checks`` at 32x32
   * - ``intra_commands``
     - ``command_checks`` at 32x32
   * - ``intra_queues``
     - ``queue_checks`` and ``done_hold`` at 32x32, with the latency measured and not
       checked
   * - ``intra_abort_idle``
     - ``idle_abort`` 2 at 32x32
   * - ``intra_abort_last_line``
     - An abort as soon as the last beat of picture 1 is taken
   * - ``intra_short_picture``
     - Line 100 of picture 1 dropped, so that the picture never completes, and an abort
       once its last beat is taken
   * - ``intra_abort_mid_line``
     - An abort three beats into line 50 of picture 1, so that the input stops inside a
       line
   * - ``intra_abort_feed_through``
     - An abort at line 100 of picture 1 with ``feed_through_abort``, so that the rest of
       picture 1 is discarded after RESUME up to the ``tuser`` of picture 2
   * - ``intra_sink_stall``
     - The sink stopped for 100,000 cycles from cycle 30,000, longer than a picture takes,
       with the latency measured and not checked. No byte may be lost.
   * - ``intra_pixels_first``
     - ``pixels_first``
   * - ``intra_abort_twice``
     - An abort at line 60 of picture 1 with ``abort_twice``
   * - ``intra_reset_stalled``
     - The sink stopped from cycle 15,000 and a reset at cycle 20,000 while a beat waits on
       it, with the latency measured and not checked
   * - ``intra_abort_last_line_feed_through``
     - An abort after the last beat of picture 1 with ``feed_through_abort``. Picture 2 is
       lost, and the command after RESUME must code picture 3 as the model does.
   * - ``intra_malformed_early``, ``intra_malformed_late``
     - ``malform early`` and ``malform late`` on line 40 of picture 1
   * - ``intra_malformed_tuser`` (known)
     - ``malform tuser`` on line 40 of picture 1. It fails, because the lines after the
       ``tuser`` are coded into the next picture, while the case expects a clean start.
   * - ``intra_malformed_no_tuser``
     - ``untagged_picture`` 1
   * - ``intra_abort_rc``
     - An abort at line 120 of picture 1 under rate control at the top rate, so that the
       recovery picture starts a new CPB model and buffering period
   * - ``intra_apb_noise``
     - ``apb_noise`` on four pictures of 64x48 under rate control at 96,000 bit/s with a
       CPB of 48,000 bits, ``alpha_div2`` 2, ``beta_div2`` -4 and a chroma QP offset of 3.
       The requester drives random values on the unselected bus and on PWDATA of each
       read, parameter writes set random reserved bits, and the memory bases take random
       values. Before each push the registers from 0x020 to 0x060 are read twice and must
       return the value written with its reserved bits 0. The noise must have covered all
       cycles outside the transfers, less four cycles a transfer.
   * - ``intra_back_to_back_w2`` (known), ``intra_back_to_back_one_row`` (known)
     - Pictures of 32x32 and 32x16 sent back to back with no row pacing and ``pix_gap`` 0,
       against the row latency. Both miss it at the start of every picture after the first.
   * - ``intra_back_to_back_qcif``
     - The same at 176x144

Twelve cases also run under the stage monitor (``stages`` entries): ``abort_mid``,
``axi_error``, ``abort_rows_zero``, ``abort_ring_full``, ``stream_error_restart``,
``p_intra_abort``, ``error_then_abort``, ``abort_restart``, ``reset_mid`` and the three
directed neighbour cases. ``width2_short`` (an I and a P picture of 32x32) is not in the
test list. It is the frame encoder's netlist case of ``make gate``.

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

=============================  ==========================================================================
Case                           Content and counts
=============================  ==========================================================================
``p_intra_cut``                176x144, cut after picture 0. Picture 1: 79 of 99 intra (36 Intra4x4, 26
                               Intra8x8, 17 Intra16x16), every Intra4x4, Intra8x8, Intra16x16 and chroma
                               mode present, 15 P_Skip and 5 inter
``p_intra_cut_cif``            352x288, the same cut. Picture 1: 336 of 396 intra, every mode present
``p_intra_pan_cells``          Pan with noise cells: 111 of 297 intra, ``skip_b_intra`` 3, ``c_intra_d``
                               18, ``skip_moved`` 6, ``mvp_moved`` 7, ``i4_left_inter_up0`` 9,
                               ``mode_moved`` 131
``p_intra_skip_b_intra``       64x32, a texture panned 16 pixels a picture with an intra cell at
                               macroblock 1 of picture 1. Macroblock 5 below it is P_Skip with the pan
                               as its skip vector, ``skip_b_intra`` and ``skip_moved``
``p_intra_c_intra_d``          64x32, the upper row panned 16 pixels a picture and the lower one 8, an
                               intra cell at macroblock 2. Macroblock 5 is P_L0_16x16 at the slow pan,
                               ``c_intra_d`` and ``mvp_moved`` (the misreading predicts the fast pan)
``p_intra_i4_left_inter_up0``  64x32, the pan with vertical stripes at macroblock 1 and flat 4x4
                               blocks at macroblock 5 below. Macroblock 5 is Intra4x4 beside an inter
                               macroblock 4, ``i4_left_inter_up0`` and ``mode_moved``
``p_intra_width1``             16x96: 5 of 24 intra, an inter macroblock below an intra one 4 times and
                               the reverse 3 times (the only direction at this width)
``p_intra_width2``             32x96: 12 of 48 intra, intra and inter beside each other in all four
                               directions both ways, ``i4_left_inter_up0`` 2
``p_intra_width3``             48x48: 14 of 36 intra, all four directions both ways
``p_intra_qp0``                QP 0: 70 of 198 intra, 4 intra macroblocks fall back to I_PCM, 19 I_PCM
                               in all
``p_intra_qp51``               QP 51: 143 of 198 intra
``p_intra_slice_640``          QP 16, SLICE_MAX 640: 3 restarts and 4 slice starts next to an intra
                               macroblock
``p_intra_cut_1mbps``          1 Mbit/s, CPB 176,000 bits, cut after picture 1. Picture 2: all 99
                               intra, none forced
``p_intra_abort``              Abort of picture 1, the cut picture (all 99 macroblocks intra in the
                               attempt), while it waits on its source rows. ``run_case.sh`` prints the
                               type of the first macroblock dropped after the cut (with seed 1 the cut
                               falls after macroblock 43, and macroblock 44 is Intra8x8).
``p_intra_cut_720p``           1280x720, one P picture after the cut: 3,590 of 3,600 intra, cycles per
                               macroblock at 200 cycles of read latency, target 370
``p_intra_cut_720p_perf``      The same with two more P pictures of the new scene (``make regress``)
=============================  ==========================================================================

``selfcheck.sh`` runs the cut and the noise cells through ffmpeg's decoder too, and
fails when ``counts.txt`` lacks a picture with each of the configurations above.

The three configurations of the design review (a skipped macroblock below an intra B,
an intra C beside an inter D, and an Intra4x4 macroblock with an inter left neighbour
below mode 0) each have a directed case of one I and one P picture, whose ``expect_mb``
lines name the macroblock that must hold the configuration and the key that shows the
misreading would code it differently. Each also runs under the stage monitor
(``stages`` entries), which names the unit that misreads a neighbour.

Slices at the underflow guard
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The underflow guard reserves bits for every slice that a picture has restarted and may
still open, so we need pictures with many slices that the guard forces part way.
``slice_rc_many_slices`` codes noise at 1 Mbit/s with SLICE_MAX 640 and a CPB of
700,000 bits. A noise macroblock takes 2,000 to 3,100 bits, so its P pictures restart
a slice at nearly every macroblock. Picture 1 starts from a fullness of 349,997 bits and
is forced from macroblock 80 after 56 slices, and picture 2 starts from 172,442 bits and
is forced from macroblock 42 after 23 slices. Its ``expect_slices`` lines require at
least 50 and 20 slices, and its ``expect_mb`` lines the forcing points.

Such a picture cannot come near the forced-picture bound of an IDR command's CPB. That
bound covers a picture forced from its first macroblock, while the guard codes macroblock
``n`` normally only when the CPB also holds the macroblocks in flight at 3,300 bits each
and the slice allowance of the early-close term. At 176x144 with SLICE_MAX 640 the bound
is 7,824 bits, the first picture codes macroblock 0 normally only from a CPB_SIZE of
26,896 and its first eight macroblocks from 97,392, and the noise of
``slice_rc_many_slices`` opens 15, 47 and 56 slices in picture 1 before forcing at
200,000, 600,000 and 700,000 bits (runs of the reference model). At 1,000,000 bits
picture 1 is not forced.

Unit testbenches
----------------

Each unit has a testbench in ``dv/unit/<unit>``, run by ``make unit U=<unit>``. The
unit testbenches were written by the units' designers. Their expected values come from
the model's DPI-C functions or from an implementation of the standard inside the
testbench, except in the ``kul_fifo`` testbench and the older tests of the ``kul_regs``
testbench. Each prints one ``TEST`` line per case. The ``kul_ime`` testbench also runs
as ``kul_ime_small``, with the four search lanes of ``EncSmallCfg`` and the picture width
of ``EncCfg``, so that the search in several passes is checked against the same model
vectors as the 32-lane search. ``kul_stream_pass`` has no testbench of its own.

The ``kul_regs`` testbench drives the frame encoder's register file and the intra-only
one side by side with their own APB masters. Every access it makes must give the
PSLVERR that the test expects and complete without wait states, and a final test fails
on any APB protocol error. These tests check the bus rules of the register file:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``regs_first_access_after_reset``
     - ID read in the first cycle after the reset release, without wait states
   * - ``regs_access``, ``regs_unmapped``
     - Read-write registers keep exactly their implemented bits, read-only registers refuse
       a write with an ERROR bit and CMD_ERROR and keep their value, and an unmapped
       address is refused with UNMAPPED and changes no register. The read-only registers
       are written with the done queue empty, and DONE_INFO, whose read pops it, is not
       written.
   * - ``regs_strobe_prot``
     - PSTRB and PPROT are ignored, so every write takes the whole word, also a
       write-one-to-clear of IRQ_STATUS, a push and a counter clear with no strobe set.
       Reserved CTRL bits neither push, abort nor resume.
   * - ``regs_unaligned``
     - An address with either of its low two bits set is refused with UNMAPPED, and a
       refused CTRL write neither pushes nor aborts
   * - ``regs_w1c_bits``
     - A 1 clears only its own bit of IRQ_STATUS or ERROR, zeros and reserved bits clear
       nothing, and ``irq_o`` stays high until the last enabled bit is cleared
   * - ``regs_refusal_order``
     - NOT_IDR comes before SEQ_CHANGE, QUEUE_FULL before SEQ_CHANGE, a ring write with
       commands queued gives RING_BUSY, a RING_RD_PTR of RING_SIZE gives INVALID_CMD, and
       every refusal sets CMD_ERROR
   * - ``regs_level_meets_threshold_write``
     - A crossing of the old threshold at the edge that completes a RING_THRESHOLD write,
       or one edge before it, still sets RING_LEVEL
   * - ``regs_new_regs_reset``
     - Reset clears the stall counters, RING_THRESHOLD, SLICE_END_PTR, SLICE_COUNT and the
       SLICE_DONE and RING_LEVEL events, ``irq_o`` is low in reset, and the first access
       after it has no wait states
   * - ``regs_reset_mid_traffic``
     - A reset in the middle of a write with both queues holding entries. The outputs are
       quiet in reset, the cut write leaves no trace, both queues are empty, and the first
       access after it has no wait states.
   * - ``regs_intra_new_regs``
     - The intra-only register file reads the stall counters, RING_THRESHOLD, SLICE_END_PTR
       and SLICE_COUNT as 0 and sets neither SLICE_DONE nor RING_LEVEL, while the frame
       encoder's counts the same events
   * - ``regs_bus_noise``
     - Each build takes an IDR command and holds non-reset values in every read-write
       register. The frame encoder also sees an error response, a picture record with
       CPB_UNDERFLOW (popped again), a slice end, an unmapped read, refused RING_RD_PTR and
       RING_SIZE writes, 100 busy cycles and stalls on all three taps. The intra build sees
       a push into its full command queue and an unmapped write. So IRQ_STATUS and ERROR of
       both builds, and PERF_CYCLES, PERF_MBS, the stall counters, SLICE_END_PTR and
       SLICE_COUNT of the frame encoder, hold nonzero values. Each APB master then drives
       random requests with PSEL low for at least 3,000 idle cycles, between three rounds
       of two reads of every mapped register with random PWDATA. Every register keeps its
       value, no flag or counter is set or cleared, and nothing is pushed, aborted or
       resumed. IRQ_ENABLE passes only DMA_ERROR of the set bits in the frame encoder and
       only CMD_ERROR in the intra build, and ``irq_o`` of both stays high in every cycle.

The ``kul_nal`` testbench reads the ring back through a reader of its own and parses
every NAL unit. Its stop tests cover the cases below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - Checks
   * - ``ring_size_zero``, ``ring_size_16``
     - On a ring of 0 bytes (an IDR picture with its parameter sets) and of 16 bytes (a P
       picture of 8 bytes), no write command leaves for 3,000 cycles and the ring stall
       output is high. A stop then ends the picture with no byte written.
   * - ``stop_before_filler``
     - A stop just after the picture bit count, and one while the sequencer is about to
       send the filler header, leave the filler out.
   * - ``stop_inside_filler``
     - A stop once 40 to 490 bytes of a 1,200-byte filler have been read from a 256-byte
       ring, behind readers that take a byte in 100%, 40%, 15% and 5% of cycles. The
       filler ends whole with its ``0x80`` byte and is shorter than asked.
   * - ``filler_after_stops``
     - The next picture's filler is whole and of the size asked.

Initial values
--------------

No flop or RAM word may matter before it is written or reset, because the netlist starts
from unknown values and the flow drops declared initial values. Every testbench therefore
starts from random values (``--x-initial unique`` and ``+verilator+rand+reset+2``), and
the explicit X assignments of the RTL take random values too (``--x-assign unique``).
Both come from Verilator's seed. The stimulus has seeds of its own, so we can draw new
initial values and keep the stimulus exactly as it was:

- ``tb_enc_top`` draws the memory latencies and backpressure from ``+seed``, and
  ``tb_enc_intra_top`` draws the pixel gaps and the sink backpressure from
  ``+axis_seed``. Neither calls ``$urandom``.
- The unit testbenches seed ``$urandom`` at time 0 with a constant of their own, or with
  ``+seed`` (1 by default) in the ``kul_regs`` testbench.

Two details of Verilator matter here. ``$urandom(seed)`` reseeds the generator of the
thread, which the ``always`` blocks use, but a process that forks has a generator of its
own, seeded from Verilator's seed, so the ``kul_nal_stream`` testbench also calls
``process::self().srandom()``. A clock that starts at a random 1 and is then set to 0 in
an ``initial`` block falls at time 0 and adds a draw to every ``always @(negedge clk)``
block, so the testbench clocks are set where they are declared.

``INIT_SEED=init_b scripts/run_case.sh CASE`` runs a case with the stimulus of ``SEED``
and initial values from the named seed (a hash of the name), under the name
``CASE_init_b``. ``KUL_SMALL=1`` runs it on the testbench built at the reduced
configuration (``top_intra_small`` or ``top_small`` in the build folder, with its C++
not optimized). For a unit testbench, ``make unit U=<unit> SEED=<n>`` changes only the
initial values.

A test list entry ``xinit CASE`` runs the case at ``init_a``, ``init_b`` and ``init_c``
(``KUL_INIT_SEEDS`` sets others). Every run must pass as the case does, against the
model byte for byte, and the runs must give the same stream, the same reconstruction
and the same testbench log. The log holds every done record with its cycle count (for
the intra-only build, the cycle it was read in) and the cycle at which the run ended, so
a picture that takes one cycle longer at one seed fails the entry even when its bytes
are right. ``xinit_small CASE`` builds the reduced configuration first and runs the
case on it, as the netlist check runs ``intra_gate``.

Reset in simulation
~~~~~~~~~~~~~~~~~~~

In silicon the asynchronous reset is level-sensitive and acts at once. In an event
simulation the output of ``kul_reset_sync`` can start at 0, and then the core's reset
net has no falling edge when ``rst_ni`` falls. Its flops keep their initial values up to
the first rising clock edge, where the reset branch runs. The protocol checkers (APB,
AXI and the AXI4-Stream rules) therefore apply their rules for the time in reset from
the first rising edge after ``rst_ni`` falls, and they sample the ports at the falling
edge after it. The ports are therefore not checked between the fall of ``rst_ni`` and
that edge, where a random start can show ``pready``, pixel ``tready`` or bitstream
``tvalid`` high. For the same reason the RAM and DMA assertions that check addresses and
quiet outputs in reset skip the first clock edge of a simulation, because before it a
core reset that starts low has not reset their drivers.

Limits
~~~~~~

A random start gives every bit a 0 or a 1, never X. A run therefore shows only a
dependence that changes the outcome at one of its seeds, and a few seeds are a sample.
It cannot see a dependence on a declared initial value either, because Verilator applies
it. For those we read each build with Yosys as the elaboration does, run ``proc`` and
``opt_clean`` and list the wires that still carry an initial value (``select -list
a:init``). None is left in either build or in ``kul_ime_lane`` read on its own (on
9edbcea).

Results
~~~~~~~

The ``xinit`` entries of the test list in the ``make ci`` of 8cbd41d:

.. csv-table::
   :header-rows: 1

   Entry, init_a, init_b, init_c, CPU-seconds
   ``xinit intra_gate``, pass, pass, pass, 2
   ``xinit_small intra_gate``, pass, pass, pass, "79, most of them the build"
   ``xinit width2``, pass, pass, pass, 7
   ``xinit p_intra_width2``, pass, pass, pass, 11
   ``xinit intra_latency_w2_sink25``, pass, pass, pass, 4

By hand, with ``scripts/run_case.sh`` as above, ``intra_gate`` passes at the 15 seeds
``init_a`` to ``init_o`` at both configurations, and the stream and the whole testbench
log are the same at all of them. The unit testbenches of the units on the intra-only
data path, run at ``init_a``, ``init_b`` and ``init_c`` (``+verilator+seed`` of the
hashed name), print the same lines and end at the same time. The commit of these runs by
hand was not recorded.

====================  ==========  ==========================
Unit testbench        TEST lines  End time (testbench units)
====================  ==========  ==========================
``kul_stream_in``     6 pass      82,166
``kul_nal_stream``    6 pass      13,764
``kul_nal``           15 pass     59,304
``kul_mb_ctrl``       32 pass     597,885
``kul_regs``          25 pass     101,690
====================  ==========  ==========================

Checks that run in CI
---------------------

``make ci`` runs lint and elaboration of both builds, every entry of
``dv/tests/tests.list``, the SymbiYosys proofs of ``scripts/formal.sh`` and the mutants
of the units whose own tests pass, as one pool of ``nproc`` jobs started longest first,
and then the coverage report over the data of the passing entries (see Coverage).
A mutant starts only after the test named in its row has passed. A test that cannot run
is a failure. Entries marked ``known`` stand in the known-issues list of the README. They
run and are reported, and are not counted. Testbench builds go through ``ccache`` when it
is installed. The unit testbenches are built with one C++ file for every file that
Verilator writes (``--output-groups 0``), so a mutant copy compiles again only the files
that its fault changes and takes every other object from the cache of the unit build.
For that the copy is built with the unit build's flags, the coverage counters included,
in a ``build`` folder of its own with the same ``-Mdir`` names, and with the copy as the
cache's base folder (``CCACHE_BASEDIR``), so the paths that the cache compares are the
same as the unit build's. A cache hit needs the default build folder ``build``. Each
mutant's result notes how many of the copy's compiles the cache served.

The elaboration reads each build with Yosys, turns its processes into cells, counts the
latches and runs ``check`` for combinational loops and for nets with no driver or more
than one. The 32 search lanes of ``kul_ime_sad`` are one module without parameters, so we
check it once on its own and keep it as a black box in the frame encoder. A loop cannot
pass through a lane, because the lane's own run asserts that no path from its inputs
reaches its outputs through combinational cells alone, and that the same cone does reach
them once it may pass through flops. Before ``check``, wide muxes and the indexed reads and
writes of register arrays are cut into narrower cells with the same connections bit for
bit, because the time ``check`` spends on a cell grows with the square of its port width.
A wide read mux becomes a ``$pmux``, which ``check`` models as every input driving every
output, so a loop reported through one may be false, but none is missed.
An undriven variable reaches Yosys with its unknown initial value as its driver, so
``check`` finds undriven nets only. Verilator's lint reports both (``UNDRIVEN``).

Cases marked ``regress`` in the test list repeat a measurement that CI already makes, on
more rate settings or longer runs. They run in ``make regress``, which adds them to the
same pool and is run before every release. A case of the known-issues list is stopped
after 15 minutes in CI, any other case after 40 minutes. A planted-fault run passes
``+stop_on_fail`` to its unit testbench, and the ``kul_rec`` and ``kul_fme`` testbenches
then end at their first mismatch. The other testbenches end with the first test that
reports a failure, because the copy stops reading their output there and the next line
they print ends the run.

Three cases run only in ``make regress``, because CI cases cover their ground and a
two-core ``make ci`` must stay within its time with the coverage counters:

==================  ===================================================================
Case                Covered in ``make ci`` by
==================  ===================================================================
``cif``             ``slice_done_cif``, the same ``testsrc2`` content at 352x288 with a
                    slice limit, and ``p_intra_cut_cif``
``slice_cif_640``   ``slice_640``, the 640-byte limit with the early close and the
                    restart, and ``p_intra_slice_640``
``slice_cif_1500``  ``slice_done_cif``, the 1500-byte limit at 352x288, and
                    ``slice_1500`` on the same bars with noise patches
==================  ===================================================================

None of them is in ``dv/cover/cases.txt``, so the coverage data does not depend on them.

Measured figures
----------------

The cases measure the targets as they check the stream. Every figure below comes from
the fixed seeds of the test list. The ``make ci`` figures are from one run of ``.ci/run``
on a clean clone of 77fef94. The ``make regress`` figures come from single runs of their
cases with ``scripts/run_case.sh`` at the commit given, and "model" marks a figure taken
from the reference model's stream of the case, which the stream of the RTL must equal
byte for byte.

Cycles per macroblock
~~~~~~~~~~~~~~~~~~~~~

The target is an average of at most 370 cycles per macroblock over every 1280x720 P
picture with full search. ``run_case.sh`` prints the worst P picture and the average. In
the 720p cases the memory model returns read data 200 cycles after the address. The
176x144 rows have no target.

.. csv-table::
   :header-rows: 1

   Case, Content, "Worst, average", Make target, Commit
   ``p720_fixed_qp``, "1280x720, fixed QP", "331.2, 331.2", ``make ci``, 77fef94
   ``p_intra_cut_720p``, "1280x720, P picture after a cut, 3,590 of 3,600 macroblocks intra", "331.2, 331.2", ``make ci``, 77fef94
   ``p_intra_cut_720p_perf``, "The same with two more P pictures of the new scene", "331.2, 331.2", ``make regress``, d98b007
   ``p720_perf``, "1280x720 at 100 Mbit/s", "337.6, 337.5", ``make regress``, d98b007
   ``p720_pan_limits``, "1280x720, vectors at the search limits, backpressure on every AXI channel", "332.0, 332.0", ``make regress``, d98b007
   ``p720_1mbps``, "1280x720 at 1 Mbit/s with backpressure", "332.0, 332.0", ``make regress``, d98b007
   ``hd_1080``, "1920x1080, one P picture", "328.1", ``make regress``, d98b007
   ``rc_1mbps``, "176x144 at 1 Mbit/s, average only", 368.6, ``make ci``, 77fef94
   "``static_1mbps``, ``rc_20mbps``, ``rc_61440_pan``", "176x144, average only (filler included at 20 Mbit/s)", "370.9, 439.3, 367.7", ``make regress``, d98b007
   ``rc_306048_pan``, "176x144, average only", 369.3, ``make regress``, 445b43f

A slice restart costs the time of the macroblocks in flight. At 176x144 with SLICE_MAX
640 and 700 (``slice_640``, ``slice_700``) that is about 2,500 to 3,200 cycles, taken as
the difference between P pictures with one restart and without one (``make test``,
commit not recorded). At 1280x720 with SLICE_MAX 1500 (``slice_720p_1500``) a restart
costs at most 3,350 cycles in a P picture and 1,680 in an I picture (``make regress``,
d98b007).

Rate windows
~~~~~~~~~~~~

The target is a rate within 3% of the set rate over each 30-picture window of a
60-picture run. The table gives the two windows. The -1.67% of the first window at
61,440 and 122,880 bit/s is the climb of the fullness from half the CPB to ``aim``, half a
picture's bits (encoder specification, Picture target and QP). The regress cases code 176x144 at the
bits a macroblock that 1, 20 and 100 Mbit/s give at 3840x2160 (3,072, 61,440 and
306,048 bit/s), and the model runs of ``selfcheck.sh BUILD uhd`` code 3840x2160 itself.

.. csv-table::
   :header-rows: 1

   Case, Rate, Windows, Make target, Commit
   ``rc_1mbps``, 1 Mbit/s, "+0.35%, +0.11%", ``make ci``, 77fef94
   "``static_1mbps``, ``rc_20mbps``, ``rc_100mbps``", "1, 20 and 100 Mbit/s", "0.00%, 0.00% each", ``make regress``, e567d53
   "``rc_61440_pan``, ``rc_61440_cut``", "61,440 bit/s", "-1.67%, 0.00% each", ``make regress``, e567d53
   ``rc_306048_pan``, "306,048 bit/s", "+0.79%, +0.01%", ``make regress``, 445b43f
   ``rc_306048_cut``, "306,048 bit/s", "+1.46%, -0.82%", ``make regress``, 445b43f
   "``rc_3072_pan`` and ``rc_3072_cut`` (known)", "3,072 bit/s", "+134.11%, +95.31% each, missed", ``make regress``, e567d53
   "``intra_rc_733k``, ``intra_rc_122k`` (intra-only build)", "733,312 and 122,880 bit/s", "+0.96%, -0.15% and -1.67%, 0.00%", ``make regress``, e567d53
   "Pan at 3840x2160 (model)", "100, 20 and 1 Mbit/s", "+0.94%, -0.40%; +0.90%, +0.05%; 0.00%, 0.00%", "``make regress`` (``model uhd``)", 81e325c
   "The pan cut at picture 20 to a zooming fractal (model)", "100, 20 and 1 Mbit/s", "+0.55%, +0.32%; +0.52%, +0.14%; 0.00%, 0.00%", "``make regress`` (``model uhd``)", "81e325c, 8d34d09, 4105b57"

Intra-only latency
~~~~~~~~~~~~~~~~~~

The bound is two row times from a row's last input beat to its slice's last byte, given
in the interface specification for a sink that is ready in at least 2% of cycles. It is
1,580 cycles at 32 pixels wide, 2,370 at 48 and 8,690 at 176x144. The block misses it at
that sink and stays within it in the cases whose sink is ready in 25% of cycles or more.
Every intra-only case of ``make ci`` that the table leaves out stays within its bound,
apart from the known ``intra_back_to_back_w2`` and ``intra_back_to_back_one_row`` (1,885
and 1,786 cycles against 1,580).

The pixel source of the testbench waits while the encoder holds ``tready`` low. With a
slow sink the rows therefore arrive later than the row rate, and the ``sink2`` figures
are lower than a camera that cannot wait would see. At 176x144 the last input beat of the
three pictures is taken after cycle 300,000 of the run, although at the row rate it would
come 117,315 cycles after the first.

.. csv-table::
   :header-rows: 1

   Case, "Picture, sink", Worst (cycles), Bound, Make target, Commit
   ``intra_rc_low``, "176x144 with rate control", "5,075", "8,690", ``make ci``, 77fef94
   ``intra_rc_high``, "176x144 with rate control", "5,360", "8,690", ``make ci``, 77fef94
   ``intra_one_row``, "32x16, one macroblock row", "1,388", "1,580", ``make ci``, 77fef94
   ``intra_width3``, "48x48", "2,032", "2,370", ``make ci``, 77fef94
   "``intra_latency_w2_sink25``, ``_w3_``, ``_qcif_``", "32x48, 48x48 and 176x144, ready in 25% of cycles", "809, 1,178, 4,348", "1,580, 2,370, 8,690", ``make ci``, 77fef94
   "The same at ``sink30``", "ready in 30% of cycles", "755, 1,056, 3,811", "1,580, 2,370, 8,690", ``make ci``, 77fef94
   "The same at ``sink50``", "ready in 50% of cycles", "744, 1,013, 3,811", "1,580, 2,370, 8,690", ``make ci``, 77fef94
   "``intra_rc_733k``, ``intra_rc_122k``", "176x144, 60 pictures", "5,906, 4,587", "8,690", ``make regress``, 4019ff6
   "The same at ``sink2`` (known)", "ready in 2% of cycles, the bound's sink", "6,906, 10,152, 119,872, missed", "1,580, 2,370, 8,690", ``make ci``, 77fef94
   ``intra_width2_slow`` (known), "32x48 at QP 22, ready in 30% of cycles", "1,624, missed", "1,580", ``make ci``, 77fef94

Stage figures
~~~~~~~~~~~~~

The design gives every stage a budget of 330 cycles per macroblock. The unit
testbenches measure the stages, and a testbench with a limit in the table fails when its
stage goes over it. All the figures below are from the ``make ci`` of 8cbd41d.

.. csv-table::
   :header-rows: 1

   Stage, Figure, Limit checked, Make target
   "Integer search, 32 lanes", 321 cycles per macroblock, 330, ``make unit U=kul_ime``
   "Integer search, the 4 lanes of ``EncSmallCfg``", "2,533 cycles per macroblock", "2,640", ``make unit U=kul_ime_small``
   "Refinement, partitionings 16x16 to 8x8", "242, 259, 275 and 317 cycles per macroblock", 330, ``make unit U=kul_fme``
   "Reconstruction, worst macroblock", 256 cycles, 330, ``make unit U=kul_rec``
   "Intra estimation, consumer always ready", 237 to 245 cycles per macroblock, none, ``make unit U=kul_ipe``
   "Deblocking, ``dbf_throughput`` (6 by 5 macroblocks)", 104 cycles per macroblock, none, ``make unit U=kul_dbf``
   "Coder, densest macroblock (384 coefficients)", 229 cycles, 240, ``make unit U=kul_ec``
   "DMA, bursts in flight at 200 cycles of latency", "32 read, 8 write", "32 read, 8 write", ``make unit U=kul_dma``

Proofs
------

``make formal`` runs the SymbiYosys proofs of ``formal/`` at small sizes. Each property
is written once in a checker module as a clocked ``assert property`` of one expression,
which SymbiYosys proves and Verilator runs as a concurrent assertion. The checkers of
``kul_nal_hold``, ``kul_mb_ctrl``, ``kul_regs``, ``kul_dma_rd``, ``kul_refwin`` and
``kul_nal_stream`` are bound into those units' testbenches. A checker follows one item
that a free input picks, so a proof covers every item. An undecided proof fails.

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
     - one done record per command, in order, aborted for a picture stopped while it is
       coded, discarded (status 3) for every command queued behind a stop, also one that
       meets a coded picture in ``StDone``, and HALTED set when the flush ends
     - the full unit
     - abc pdr
     - unbounded
   * - ``nal_stream_prove``
     - ``kul_nal_stream`` bytes leave in order, once, with ``tlast`` on the last beat of
       every NAL unit, and a packet cut by a stop is closed before the next picture
     - the full unit, 1 data bit
     - k-induction (yices), depth 3
     - unbounded
   * - ``regs_done_prove``
     - every accepted CTRL.PUSH is queued, popped and answered by exactly one record that
       DONE_INFO returns once and in order, with status 1 for a stop started by an AXI
       error and status 3 for every command queued behind a stop, and ABORTED set only
       while HALTED is set and BUSY clear
     - ``kul_regs`` with ``kul_mb_ctrl``, shipped queue depths
     - abc pdr
     - unbounded
   * - ``refwin_owned_prove``
     - a completed strip is never replaced while a held lock or a granted request covers it
     - 4 slots, free picture, locks and DMA
     - k-induction (yices), depth 2
     - unbounded
   * - ``refwin_written_prove``
     - no read beat is written into a completed slot
     - 4 slots, free picture, locks and DMA
     - k-induction (yices), depth 2
     - unbounded
   * - ``refwin_release_prove``
     - a strip is complete within 43 cycles of the fetch picking its slot, or the window
       is emptied, with a DMA that takes a command within 2 cycles and ends the oldest
       command within 2 cycles of the one before
     - 4 slots, 16 commands in flight
     - k-induction (yices), depth 5
     - unbounded
   * - ``mutant_m16_prove``, ``mutant_m17_prove``, ``mutant_m29_prove``
     - mutant equivalence (see Mutants)
     - the unit, with free submodule outputs for M17 and M29
     - abc pdr
     - unbounded
   * - ``mutant_m45_prove``, ``mutant_m55_prove``, ``mutant_m56_prove``
     - mutant equivalence (see Mutants)
     - ``kul_rc_mb`` for M45, ``kul_cavlc_scan`` for M55, ``kul_fme_region`` for M56
     - abc pdr
     - unbounded
   * - ``mutant_m48_prove``
     - mutant equivalence (see Mutants)
     - ``kul_rec_bits`` and two ``kul_cavlc_scan``
     - smtbmc, induction of depth 4
     - unbounded
   * - ``mutant_m44_prove``
     - mutant equivalence (see Mutants)
     - ``kul_rec`` with the sequencer, the engine control, ``kul_rec_result`` and
       ``kul_rec_out``, with the other submodules, the RAMs, the levels and the walk of
       the output buffer free
     - smtbmc, induction of depth 4
     - unbounded

The ``*_cover*`` entries show that the assumptions leave the interesting traffic
possible, for example a full queue behind a rollback or four bursts in flight on both
IDs, within the depth in their name.

Besides these 38 SymbiYosys entries, ``make formal`` runs the four netlist comparisons
and the eqy proof of planted faults (see Mutants) and ``sim_dma``, which runs the ``kul_dma`` properties as
concurrent assertions in Verilator under random legal inputs. All 43 entries passed in
the ``make ci`` of 8cbd41d.

The writer's byte buffer is too deep for ``abc pdr`` to find its invariant alone, so
``formal/kul_nal_stream_props.sv`` states it as lemmas, each proved with the properties:
the checker's byte count equals the buffer fill plus the bytes of the output beat, the
tracked byte and its end mark sit at the position that count gives, the newest byte of an
open unit never leaves without ``tlast``, and a pending cut goes with an open packet. With
them the proof closes by induction over three cycles.

``kul_nal_stream`` is the only writer of AXI4-Stream packets in the intra-only build.
``kul_stream_pass`` moves source beats into ``kul_rec`` and is covered by its own
assertions on the entry count, the head and the RAM pointers and by the intra cases.

``regs_done_prove`` runs ``kul_regs`` against the real ``kul_mb_ctrl``, whose command
input is left free because no property reads command contents. Besides the
``kul_regs_done_checker`` properties it proves that every accepted push is in exactly
one place (queued, running or waiting in the done queue) until DONE_INFO returns it. An
abort write and an AXI error in the same cycle may give status 1 or 2, because the
interface specification only orders them when one comes first. ``kul_regs_done_checker``
is bound into the ``kul_regs`` testbench, where the records come from the testbench
instead of ``kul_mb_ctrl``.

The command-level checks of the ``kul_dma_rd`` checker (bursts asked for, beats owed,
``data_last`` on the last beat of each command) run in the ``kul_dma`` testbench and are
covered formally only by the bounded ``dma_read_bmc12``.

The ``kul_refwin`` proofs leave the picture, the lock positions and the DMA free, apart
from a lock request that is held until granted and no read beat without a command in
flight. The strip multipliers of the lock requests are cut to free values, because the
properties hold for any lock range. ``refwin_written_prove`` needs lemmas on the read
tracking queue: a live entry (neither stale nor discarded) belongs to a slot being
filled, only a strip's luma and chroma commands share a slot, in that order, and the
strip being set up has no chroma command in flight. ``refwin_release_prove`` takes the
other properties and these lemmas as assumptions, and adds lemmas that bound the cycles
left to the tracked fetch in each phase (setting up, waiting for room and for the DMA at
each command, then one end wait for each command ahead of its chroma command). It also
leaves out a reset after the first, which ends the tracking anyway. These lemmas are
immediate assertions, so each constrains the cycle it describes.
``kul_refwin_release_checker`` also runs in the ``kul_refwin`` testbench with a command
wait of 16 and an end wait of 192 cycles, and skips a fetch during which the test memory
was slower.

Mutants
-------

``dv/mutants/table.tsv`` lists one-line faults planted on purpose to measure the tests.
``scripts/mutants.sh run`` applies each to a copy of the repository, never to the
product, and runs the test named in its row. That is the unit testbench of the file, or
a top-level case for a file that no unit testbench compiles. A mutant is killed when that
test fails or its watchdog fires. A mutant that does not build, or a case stopped by the
wall clock, counts as no kill. The rows were drawn once with ``shuf`` over the RTL lines
of all units that contain an operator of the fixed list in the script, half on control
lines and half on data lines, and later draws only add rows. A later draw can be limited
to a list of files (``scripts/mutants.sh draw SEED COUNT LIST``). It then takes one line
from each listed file, still half control and half data where the files allow it.

The table holds 65 rows. M01 to M57 come from four draws, M58 to M63 and M67 were placed
by hand (see Faults placed by hand), and M64 to M66 come from two more draws. Two rows left
the table because their lines are gone: M13 from ``kul_ipe_decide``, whose cost and
decision steps were rebuilt, and M62 from ``kul_ime_sad``, whose minimum stages moved
into ``kul_ime_min``. M64 was drawn from the rebuilt ``kul_ipe_decide``, and M65 and
M66 from the two modules split out of units after the last draw. The three draws after
the first use seed 20261221, the last two seed 20261222, and each takes one row a file
from a list in ``dv/mutants``:

.. csv-table::
   :header-rows: 1

   Rows, Drawn from, Killed, Proved equivalent, Waived
   "M01 to M30, without M13", every unit, 25, "M03, M16, M17, M29", none
   M31 to M43, the files added since the first draw (``draw_added.txt``), 9, "M31, M34", "M36, M38"
   M44 to M55, the files that still had no row (``draw_remaining.txt``), 7, "M44, M45, M47, M48, M55", none
   M56 and M57, the files of the ``kul_fme`` and ``kul_nal`` splits (``draw_split.txt``), 1, M56, none
   "M58 to M63, without M62", placed by hand in the modules rebuilt for 384 MHz, 5, none, none
   M64, the rebuilt ``kul_ipe_decide`` (``draw_rebuilt.txt``), 1, none, none
   M65 and M66, ``kul_ime_min`` and ``kul_dma_arb`` (``draw_moved.txt``), 2, none, none
   M67, placed by hand in ``kul_regs_params``, 1, none, none

Every row runs in ``make ci`` once the test of its row has passed, and in the ``make ci``
of 77fef94 the 65 rows gave 51 kills, 12 proved equivalent and 2 waived. A survivor with
a proof in ``dv/mutants/equivalent.tsv`` or a reason in ``dv/mutants/waivers.tsv`` is
reported as a note, neither passed nor failed. Of the 65 rows, 31 are on control lines and
34 on data lines.

``kul_stream_pass`` is compiled by no unit testbench, so its row M53 runs the intra-only
case ``intra_width2``, which builds the top-level testbench in the copy. The rows of
``kul_nal_stream`` run its own testbench.

M21 and M22 are killed by the ``kul_fme`` lane-count and reset-timing tests, M23 by the
``kul_rec`` macroblock runs, M09 by the fetch bound of the ``kul_refwin`` testbench and
M33 by ``slice_limit_tail_emulation`` in the ``kul_nal`` testbench. That test ends every
macroblock in ``1`` and zeros up to the seventh bit of a byte, so the closed slice ends
in ``00 00 01`` and the size check must count an emulation-prevention byte in the
closing bits.

The rows that no test kills:

.. list-table::
   :header-rows: 1
   :widths: 8 57 35

   * - Row
     - Fault
     - Outcome
   * - M03
     - ``kul_rec_issue`` runs its residual loop one step past the array
     - proved equivalent, ``mutant_m03_same_netlist``
   * - M16
     - ``kul_fme_search`` resets ``pair_y_q`` to ones
     - proved equivalent, ``mutant_m16_prove``
   * - M17
     - ``kul_rec_seq`` resets ``up_q`` to ones
     - proved equivalent, ``mutant_m17_prove``
   * - M29
     - ``kul_dbf`` resets ``commit_epoch_q`` to ones
     - proved equivalent, ``mutant_m29_prove``
   * - M31
     - ``kul_regs_monitor`` reset loop runs one element past the stall counters
     - proved equivalent, ``mutant_m31_eqy``
   * - M34
     - ``kul_dbf_chain`` builds a fifth luma stage
     - proved equivalent, ``mutant_m34_equiv_netlist``
   * - M36
     - ``kul_rec_seq`` loads ``count_q`` with ones when it takes a macroblock
     - waived
   * - M38
     - ``kul_fme_neighbours`` resets ``left_mv_q`` to ones
     - waived
   * - M44
     - ``kul_rec_result`` writes one level too many
     - proved equivalent, ``mutant_m44_prove``
   * - M45
     - ``kul_rc_mb`` resets ``fixed_need_q`` to ones
     - proved equivalent, ``mutant_m45_prove``
   * - M47
     - ``kul_rec_nbr`` copies a ninth chroma sample from past the row
     - proved equivalent, ``mutant_m47_same_netlist``
   * - M48
     - ``kul_rec_bits`` fills the levels above a chroma DC block with ones
     - proved equivalent, ``mutant_m48_prove``
   * - M55
     - the default arm of the chroma DC total_zeros table returns ones
     - proved equivalent, ``mutant_m55_prove``
   * - M56
     - ``kul_fme_region`` resets ``ret_frac_x_q`` to ones
     - proved equivalent, ``mutant_m56_prove``

M03, M31 and M47 write one element past the end of an array in an extra loop step,
which the language ignores, and Yosys elaborates each of them to the original's netlist.
For M31, ``mutant_m31_eqy`` also runs eqy on ``kul_regs_monitor`` and its mutant, and
the entry passes only when eqy proves every partition equivalent. An eqy run of M03 was
stopped after ten minutes with its partitions still being proved one by one, so M03 and
the other rows keep the proofs named in the table.
The M34 mutant indexes past the stage arrays with constants. Verilator only warns about
this, while slang rejects it, so ``mutant_m34_equiv_netlist`` reads both versions with
that error turned off. Their netlists differ in the numbering of internal nets, and a
Yosys ``sat -tempinduct`` over a miter of the two proves the outputs equal from any
register contents.

M29 is overwritten before every read. M16 is the reset value of ``pair_y_q``, and the
miter shows that the step sequencers of the original and the mutant agree from reset,
with ``pair_y_q`` equal whenever a step issues. The lane registers that it feeds are
loaded every cycle and read only with their valid bit, so they are not part of the
miter. M17 is the reset value of ``up_q``. The proof runs ``kul_rec`` with its
submodules and RAMs as black boxes and a copy of ``up_q`` that resets as in the mutant.
It shows that the sequencer passes no state after ``StRowUpRight`` before ``up_q`` is
first loaded there, and that the copy equals ``up_q`` from then on. That the readers of
``up_q`` use it only in those later states was checked by reading the RTL.

M44 also writes level entry 25 at count 24 of an I_PCM macroblock, one past its 24
sample blocks. ``lvl_we`` drives only the write enable of the level RAM, so the mutant
differs from the original only in that entry until it is written again. The coded mask
of an I_PCM macroblock holds entries 1 to 24, and a later macroblock in the same slot
codes entry 25 only when its chroma AC blocks are coded, which needs its own chroma AC
pass, where all eight chroma AC blocks are written. ``mutant_m44_prove`` runs ``kul_rec``
with ``kul_rec_lvl_checker``, which marks the entry of a slot at the extra write and
clears the mark at the next write of it, and proves that ``kul_rec_out`` never reads a
marked entry, through resets too. Its lemmas follow the Cr AC block 2 from its issue in
the chroma AC pass through the engine to its write. The checker also runs in the
``kul_rec`` testbench.

M45 is a reset value that no state reads. ``mutant_m45_prove`` runs ``kul_rc_mb`` with a
copy of ``fixed_need_q`` that resets to ones and loads where the register loads, and
shows that the two agree whenever the sequencer is in ``MbDiff``, the only state that
reads it. M48 writes ones above the four levels of the second chroma DC block.
``mutant_m48_prove`` shows that a copy of ``dc_level_q`` that loads as in the mutant
equals the register on every block that enters the DC length pipeline, apart from those
twelve levels of a chroma block, and that ``kul_cavlc_scan`` at maxNumCoeff 4 does not
read them. M55 changes a table arm that is never selected. ``mutant_m55_prove`` shows
that a block scanned at maxNumCoeff 4 with TotalCoeff from 1 to 3 always has one of the
nine pairs of the table. That both callers (``kul_cavlc_len`` and ``kul_ec_block``) ask
for the chroma DC table only in that case was checked by reading the RTL. M56 is the
reset value of a tag pipeline that loads every cycle. ``mutant_m56_prove`` shows that a
copy resetting to ones equals ``ret_frac_x_q`` whenever a chroma read returns, and
``kul_fme_chroma`` takes the fraction only with that valid.

M36 and M38 are the two waivers that the table allows, and neither is proved. M36 loads
``count_q`` with ones when ``kul_rec_seq`` takes a macroblock. ``StDecide`` clears it
three states later, and the states in between (``StRowUp``, ``StRowUpRight`` and
``StRowWait``) go on without reading it. Every reader of the count (``kul_rec_issue``,
``kul_rec_pix``, ``kul_rec_result``, the forced DC flag, and the registers of
``kul_rec_ipred16``, which load every cycle) uses it only in states after ``StDecide``,
as a reading of the RTL shows. M38 cannot be seen either. ``left_mv_q`` reaches the
motion vector predictor only through the left neighbour, which is used when it is
available in the same slice. ``kul_fme`` writes ``left_mv_q`` at the end of every
macroblock of a P picture, and every picture starts at macroblock 0, so the left
neighbour has always written it first. A proof would need a model of the token order
into ``kul_fme``, and none was written.

A kill of a ``kul_rec`` row relies on the ``kul_rec`` testbench passing the unchanged
design under ``+stop_on_fail``, where it ends at its first mismatch, as well as in its
normal run. Both pass.

A copy compiles again only the files that its fault changes (see Checks that run in CI).
Each copy is built with the coverage counters. In the ``make ci`` of 77fef94 the 65 rows
took 3,741 of its 10,267 CPU-seconds:

.. csv-table::
   :header-rows: 1

   Rows, CPU-seconds a copy, CPU-seconds in all
   ``kul_rec`` (13 rows), 84 to 564, "1,842"
   ``kul_fme`` (11 rows), 13 to 46, 212
   ``kul_dbf`` (5 rows), 31 to 187, 383
   ``kul_nal`` (9 rows), 20 to 65, 359
   ``kul_ime`` (2 rows), 72 and 165, 237
   The other units (25 rows), 5 to 91, 708

Faults placed by hand
~~~~~~~~~~~~~~~~~~~~~

M58 to M63 were not drawn. They are placed in modules rebuilt for the 384 MHz clock
after the last draw: the five-stage length pipeline of ``kul_cavlc_len``, the registered
neighbour selection of ``kul_rec_nbr``, the registered ready of ``kul_rec_xform``, the
line-buffer banks of ``kul_stream_in``, the search passes of ``kul_ime`` and
``kul_ime_sad``, and the registered filler start of ``kul_nal_out``. Like every other
row, they are applied by ``scripts/mutants.sh`` to copies only. All 21 faults planted by
hand in these modules were killed by the unit tests when run by hand (commit not
recorded). The table took the six that are killed in about a minute of CPU or less, and
left out the faults of ``kul_rec_nbr`` and ``kul_rec_xform``, because a ``kul_rec`` copy
takes 84 to 564 CPU-seconds (table above). M62 has left the table with its line (see above), and the 15 faults
outside the table are not run again.

.. list-table::
   :header-rows: 1
   :widths: 8 57 35

   * - Row
     - Fault
     - Killed by
   * - M58
     - ``kul_cavlc_len`` adds the two bits of each level_prefix from 16 up one levelCode
       late
     - ``block_length_escapes`` (``kul_ec``)
   * - M59
     - ``kul_cavlc_len`` raises suffixLength at a level equal to the threshold
     - ``block_length`` (``kul_ec``)
   * - M60
     - ``kul_stream_in`` starts a macroblock read at the column of the previous macroblock
     - ``stream_in_widths``
   * - M61
     - ``kul_stream_in`` selects the bank of the next read address instead of the current one
     - ``stream_in_widths``
   * - M63
     - ``kul_nal`` starts the filler body before the packer has sent the filler header
     - the ``fill_after_drain`` assertion in ``filler_behind_full_ring`` (``kul_nal``)
   * - M67
     - ``kul_regs_params`` takes a write in every cycle without a write access
     - ``regs_bus_noise`` (``kul_regs``)

The other tests of their units do not kill M58 and M63. The random blocks of
``block_length`` almost never give a levelCode exactly at the first code of a prefix, so
``block_length_escapes`` sends 108 blocks through the length stage alone, with the last
level one below, at and one above the first code of every escape prefix. Those are
prefixes 14 to 19 at suffixLength 0 and 15 to 19 at suffixLength 1 to 6. Leading levels
of 100 raise suffixLength by one each, the test checks with its own walk that the last
level meets the intended suffixLength, and the expected lengths come from the model.

The filler header of M63 waits in the packer only when the ring writer cannot take it,
which needs a full ring and a header that crosses a 16-byte beat. ``filler_behind_full_ring``
codes ten pictures with fillers of 7 to 70 bytes behind a reader that takes a byte in
about one cycle in twenty. It fails unless a header waited at least once (for 605
cycles in all with seed 1). With the two filler assertions of ``kul_nal_out`` and
``kul_nal_ring`` taken out, its stream check still fails on three of the ten fillers.

Two of the faults outside the table make the ready of ``kul_rec_xform`` wrong, and the
module's own assertions kill them (``ready_matches_engine``, and ``inverse_own_s6`` once
that one is taken out). With every assertion of the module taken out, a ready one cycle
early lets a 4x4 block overwrite the op that tags the residual of the 8x8 block ahead of
it. The transform test of the ``kul_rec`` testbench checks that each residual carries the
op it was issued with, so it kills that fault without the assertions.

In the ``make ci`` of 77fef94 the five rows took 159 CPU-seconds (M58 42, M59 36, M60 10,
M61 7, M63 64) and M67 took 46. ``block_length_escapes`` and ``filler_behind_full_ring`` add about 4
CPU-seconds to the ``kul_ec`` and ``kul_nal`` entries (commit not recorded). The tag check
of the transform test was not timed on its own.

M67 is placed in the parameter registers of ``kul_regs_params``, which it writes in every
cycle without a write access. On a quiet bus, where the APB requester holds PADDR and
PWDATA after a transfer and drives PWDATA 0 in a read, the fault only moves each write
into its setup phase and repeats it on the idle bus, and a read of a parameter register
clears it only after the read data was taken. The requester's noise mode shows it. That
mode drives random PADDR, PWRITE, PWDATA, PSTRB and PPROT while PSEL is low and random
PWDATA in a read. ``regs_bus_noise`` kills M67, and the top-level cases ``apb_noise`` and
``intra_apb_noise`` fail on it as well (run by hand on a copy with the fault, not in CI).
Both cases read every parameter register twice before each push, because a stray write
in the setup phase of a read shows only in the next read of the same register.

Coverage
--------

Coverage comes from the test builds themselves. With ``COVERAGE=1`` the testbenches are
built with Verilator's line and user coverage (``--coverage-line --coverage-user
--coverage-per-instance``), every unit run and case writes its own data file
(``coverage.dat`` in its unit build folder or in the case's ``rtl`` folder), and
``scripts/run_tests.sh`` copies the files of the entries that passed to ``tests/coverage``
of the build. ``make coverage`` merges them with ``verilator_coverage``, writes the lcov
file and annotated sources to ``coverage/`` of the build, and prints line and branch
figures for the whole RTL and per unit and build, and the count of every cover point.
``coverage/files.txt`` lists every file with its unreached line numbers. The testbench
and model files are not instrumented (``dv/cover/coverage.vlt``).

``make ci``, ``make regress`` and ``make test COVERAGE=1`` build the unit testbenches and
the intra-only testbench with the counters, and the frame encoder's testbench twice, plain
and with the counters (in ``top_cov``). The counters make a frame encoder case three to
four times slower (the ``p720_fixed_qp`` entry takes 1,388 CPU-seconds against 346,
commit not recorded), so only the frame encoder cases of ``dv/cover/cases.txt`` run on the
counted build and the others on the plain one. Every counted entry that passes leaves its
data file, and the last entry, ``coverage``, merges them and prints the report of ``make coverage``. It fails in any of these cases:

- less than 90% of the lines or of the branches of the whole RTL are reached
- a cover point of the plan is not hit, or has no point in the data
- a data file is missing or empty, or holds a line that cannot be read
- a unit, or the testbench of either build, left no data
- the text of an exclusion no longer stands on its line

``--coverage-per-instance`` is needed because without it Verilator merges the points of
every pass of a generate loop into one, so the ``g_intra4x4[M]`` family and the other
per-mode points could no longer be told apart. Note that the counters can change the
order in which Verilator evaluates logic, so a result that depends on that order shows
up as a difference between a counted run and a plain one (``make test``).

Verilator 5.052 has no separate branch coverage. It counts each arm of an ``if``, a
``case`` and a ``?:`` as its own point, and we take these arms as the branches. A line
counts as hit when any point on it is hit. The target is 90% of lines and 90% of branches
of the whole RTL. An exclusion is allowed only for code that cannot be reached, and each
one is a row of ``dv/cover/exclusions.tsv`` with the file, the line, the text that must
still stand on that line, and the reason. Its rows are the default arms of ``case``
statements over state types whose every value is named. Edits elsewhere in a file move
its lines, so the rows of one text in one file take the lines that now hold that text, in
order, when the file holds it exactly as many times as there are rows, and the report
notes the new lines. Otherwise each row's text must stand on its own line, and a row
whose text is gone fails the report. Code that ends in ``$error`` or ``$fatal`` and the
concurrent assertions carry no points.

Verilator gives no points to the functions of most packages (``kul_cavlc_pkg`` and
``kul_cavlc_tables_pkg``, for example, though ``kul_rec_pkg`` has them) or to files that
hold only instances and continuous assignments (``kul_enc_top``, ``kul_dma_bursts`` and
``kul_nal_check``, for example), so those lines are outside the figures. The package
functions are checked through the units that call them, against the model and, for the
code tables, against the ``kul_ec`` testbench's own tables. Verilator also shows 0 for a
``case`` arm of a function that ends in ``return``, even when the arm runs (``slot_code``
in ``kul_ec_block``, ``pick_tc0`` in ``kul_dbf_chain`` and ``strength`` in
``kul_dbf_params``), so such arms read as missed branches.

The cover points are ``cover property`` statements in modules bound into the RTL
(``dv/cover/kul_cover_bind.sv``), which read internal signals through the bind
connections, so the RTL itself is unchanged. Their names are listed in
``dv/cover/points.txt``. A cover point that no test hits fails the report, except the
points of ``dv/cover/known.tsv``, which are reported as known failures with their reason.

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

Coverage results
~~~~~~~~~~~~~~~~

The ``coverage`` entry of the ``make ci`` of 77fef94 passed with 98.9% of 7,571 lines
and 96.8% of 3,122 branches of the whole RTL and 105 of 105 cover points. It merged 99
data files: the 17 unit testbenches, the 18 frame encoder cases of ``dv/cover/cases.txt``
(with the first run of ``abort_restart``, which finds its restart cycle) and the 63
intra-only cases that passed. The cases of ``dv/cover/cases.txt`` are small frame encoder
cases that, with the unit testbenches and the intra-only cases, hit every cover point.
``hd_1080_i`` runs on the plain build, because ``nal.hd_1080_cropped`` is hit by the
``hd_1080_cropping`` test of the ``kul_nal`` testbench with an IDR picture of four
macroblocks.

.. csv-table::
   :header-rows: 1

   Unit, Lines, Branches
   "``kul_fifo``, the RAM wrappers and ``kul_reset_sync``", 104 of 104 (100.0%), 46 of 46 (100.0%)
   ``kul_dbf``, 506 of 511 (99.0%), 187 of 197 (94.9%)
   ``kul_dma``, 102 of 102 (100.0%), 52 of 52 (100.0%)
   ``kul_ec`` (with the CAVLC scan and length stage), 631 of 644 (98.0%), 228 of 239 (95.4%)
   ``kul_fetch``, 308 of 308 (100.0%), 121 of 121 (100.0%)
   ``kul_fme``, 658 of 663 (99.2%), 212 of 219 (96.8%)
   ``kul_ime`` (with its search lanes), 327 of 327 (100.0%), 96 of 96 (100.0%)
   ``kul_ipe``, 542 of 543 (99.8%), 179 of 180 (99.4%)
   ``kul_mb_ctrl`` (with ``kul_mb_slice``), 295 of 296 (99.7%), 147 of 148 (99.3%)
   ``kul_nal`` (with its stream writer), 747 of 747 (100.0%), 408 of 417 (97.8%)
   ``kul_rc``, 573 of 581 (98.6%), 229 of 238 (96.2%)
   ``kul_rec``, "1,826 of 1,868 (97.8%)", 744 of 787 (94.5%)
   ``kul_refwin``, 275 of 277 (99.3%), 94 of 97 (96.9%)
   ``kul_regs``, 339 of 339 (100.0%), 161 of 161 (100.0%)
   ``kul_stream_in`` (with ``kul_stream_pass``), 254 of 261 (97.3%), 119 of 124 (96.0%)
   Intra-only build (``rtl/kul_enc_intra.f``), "5,311 of 5,383 (98.7%)", "2,261 of 2,340 (96.6%)"
   Frame encoder build (``rtl/kul_enc.f``), "7,233 of 7,310 (98.9%)", "2,904 of 2,998 (96.9%)"
   Whole RTL, "7,487 of 7,571 (98.9%)", "3,023 of 3,122 (96.8%)"

Every one of the 105 cover points is hit, so ``dv/cover/known.tsv`` is empty. The table
groups the points as the list above does, with the lowest count of each group:

.. csv-table::
   :header-rows: 1

   Cover point, Points, Hit, Fewest hits
   ``cavlc.sixteen_coefficients``, 1, 1, "5,447"
   ``cavlc.level_prefix_14_suffix_0``, 1, 1, "8,116"
   ``cavlc.level_prefix_15_suffix_0``, 1, 1, "9,502"
   ``cavlc.first_level_ones_N``, 3, 3, "11,170"
   ``cavlc.nc_*`` (five coeff_token tables), 5, 5, "31,182"
   ``mb.nbr_X_picture_edge``, 4, 4, "1,921"
   ``mb.g_slice.nbr_X_slice_edge``, 4, 4, 194
   ``mb.g_row_slice.nbr_X_row_slice``, 4, 4, "1,216"
   ``mb.g_intra4x4[M].in_i_picture``, 9, 9, "1,110"
   ``mb.g_intra4x4[M].in_p_picture``, 9, 9, 118
   ``mb.g_intra8x8[M].in_i_picture``, 9, 9, 15
   ``mb.g_intra8x8[M].in_p_picture``, 9, 9, 6
   ``mb.g_intra16x16[M].in_i_picture``, 4, 4, 168
   ``mb.g_intra16x16[M].in_p_picture``, 4, 4, 22
   ``mb.g_chroma[M].in_i_picture``, 4, 4, 365
   ``mb.g_chroma[M].in_p_picture``, 4, 4, 183
   "``mb.p_16x16``, ``p_16x8``, ``p_8x16``, ``p_8x8``", 4, 4, 205
   ``mb.p_skip``, 1, 1, "1,894"
   ``mb.i_pcm_in_i_picture``, 1, 1, 118
   ``mb.i_pcm_in_p_picture``, 1, 1, 83
   ``mb.qp_0``, 1, 1, 396
   ``mb.qp_51``, 1, 1, 639
   ``mb.skip_run_picture_end``, 1, 1, 36
   ``mb.skip_run_slice_end``, 1, 1, 55
   ``nal.skip_run_restart``, 1, 1, 11
   ``nal.hd_1080_cropped``, 1, 1, 14
   ``ring.ring_full``, 1, 1, "66,970"
   ``ring.ring_full_after_stop``, 1, 1, 4
   "``regs.abort_while_busy``, ``_idle``, ``_stopping``", 3, 3, 1
   ``regs.error_stop``, 1, 1, 5
   ``regs.irq_*`` (seven IRQ_STATUS events), 7, 7, 4
   "``dma.read_slverr``, ``read_decerr``, ``write_slverr``, ``write_decerr``", 4, 4, 3

Netlist checks
--------------

The netlist checks of ``make gate`` are described with their results in the synthesis
document ("Synthesis and timing", section Netlist checks). The netlist cases start the
storage without a reset at 0, because with every flop and RAM output at X the
``intra_gate`` case meets unknowns on the intra-only netlist (from the RTL of 0e74138),
and we traced these to the pessimism of the cell models.

We replayed one unit's netlist at a time in Icarus with the port values of its instance
in the RTL run of ``intra_gate`` at ``IntraSmallCfg`` (Verilator, seed 1, 1,688 rising
edges), and compared its outputs with the RTL cycle by cycle. Cycles below count the
rising edges of that run. The units below the replayed one can be driven from the same
record, so the top's own logic (``kul_regs``,
``kul_stream_in`` and ``kul_nal``) and the own logic of ``kul_rec`` were replayed alone
too. Every flop output and RAM read port was dumped, and an unknown net was followed
back through the cells offline, with the functions of the ASAP7 cell models. To tell
pessimism from a real dependence, we set the unknown sources of the net to 64 random
binary values and evaluated the net again. A net that keeps one value under all of them
does not depend on those sources. The replay harness is not part of the repository.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Netlist replayed
     - Outcome with every flop and RAM output starting at X
   * - ``kul_mb_ctrl``, ``kul_rc``, ``kul_ec``
     - Outputs equal the RTL in every cycle
   * - Top's own logic, units from the record
     - Top outputs equal the RTL in every cycle
   * - ``kul_stream_pass``
     - X only in the result and beat payload while ``out_valid_o`` is 0
   * - Own logic of ``kul_rec``, parts from the record
     - X only in the upper-neighbour data read from its row store, which a row slice
       never writes
   * - ``kul_ipe``
     - The first result (cycle 526) and the later ones carry X in the Intra4x4, Intra8x8
       and Intra16x16 fields of ``out_o`` while ``out_valid_o`` is 1

In ``kul_ipe`` the first flops with a reset to turn X are ``best_cost_q`` of
``kul_ipe_decide``, at cycle 326. At cycle 325 the D input of ``best_cost_q[4]`` is X,
and its cone has eight unknown sources, all bits of ``u_row_store.rdata_o``. These are
the modes of the macroblock above, which the row store has never been written with. The
net is 1 under all 64 binary values of them, and the unknown becomes pessimistic at the
cell below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Pin
     - Net at cycle 325
   * - A1
     - X, from NAND3x1 ``_3943_`` with inputs 1, ``_0927_`` and 1, which is the inverse of
       ``_0927_``
   * - A2
     - X, from AO21x1 ``_3946_`` with inputs 1, ``_0927_`` and 0, which is ``_0927_``
   * - B
     - 0
   * - Y
     - X in the model, 1 for either value of ``_0927_``

The cell is AOI21x1 ``_4032_`` of ``kul_ipe_decide``. A1 and A2 are never 1 together,
because one is the inverse of the other, so Y is 1 whatever the upper modes are. The model
sees two unknown inputs and gives X. Net ``_0927_`` is unknown because it is derived from
the comparison of the left and upper modes for the predicted Intra4x4 mode. The upper
modes are selected only for the blocks in the top row of the macroblock, and there
``mb_up_i`` (0 in every macroblock of a row slice) makes the predicted mode 2 whatever the
row store holds, as the RTL states.

The netlist cases therefore start the storage without reset at 0. With ``KUL_GATE_INIT``
defined, the flop UDP of the unreset ASAP7 flops (``altos_dff``, behind ``DFFHQx4`` in
these netlists) starts at 0, and so do the RAM models. The flops with a reset have UDPs
of their own and still start at X. The reset checks are built without the define, so they
still start every flop and RAM output at X. With this start, the ``kul_ipe`` replay has
no X, and every result it marks valid equals the RTL. The replays of the other parts of
``kul_rec`` (all but the combinational ``kul_rec_issue``), of its own logic and of the
top's own logic have no X on any output either. Their data outputs differ from the RTL
where they come from storage that the RTL run starts at random values, and those
differences were not checked against the valids. The whole intra-only netlist then passes
``intra_gate`` with the same stream, done record and decoded picture as the model
(synthesis document, section Netlist checks). In RTL simulation at ``IntraSmallCfg``,
``intra_gate`` passes at seeds 1 and 2, each with its own initial values. The netlist has
not been run with Verilator, so its own initial values were not varied.

Not yet run
-----------

The layouts (``make pnr``) and the netlist checks (``make gate``) are not part of
``make ci``, and the netlist checks run in ``make regress``. The synthesis document
("Synthesis and timing", sections Layout and Netlist checks) gives their results.

These have not been run: a layout of the units and parts listed there without one, a
timing run of either top, the netlist checks on netlists of the RTL after the timing
fixes of ``kul_ipe_decide``, ``kul_fme`` and ``kul_rec``, ``width2`` on the frame
encoder's netlist and one whole ``make regress``. ``.ci/run`` on two cores (``taskset -c
0,1``, on a clean clone of e1574c7) took 82.6 minutes and passed 699 entries.
The figures of the ``regress`` cases come from single runs of those cases with
``scripts/run_case.sh``. One 3840x2160 model run of ``make regress`` (``selfcheck.sh BUILD
uhd``) takes 25 to 30 CPU-minutes of the model. At 1 Mbit/s the underflow guard forces
every picture of the pan and every P picture of the cut from its first macroblocks, so
those runs show the guard and the filler rather than the picture QP control.
