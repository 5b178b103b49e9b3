Interface specification
=======================

Software drives Kullu-AVC through APB registers. It fills the sequence and picture
registers, pushes them as a command, and collects one done record per picture. The frame
encoder reads the source and the reference picture and writes the reconstruction and
the bitstream over one AXI4 master. The intra-only build takes pixels and gives the
bitstream on AXI4-Stream instead. Both builds run on one clock.

Ports
-----

Frame encoder, ``kul_enc_top``:

=============  =========  ==============================================================
Port           Direction  Description
=============  =========  ==============================================================
clk_i          in         Clock for all logic and all ports
rst_ni         in         Asynchronous reset, active low
apb_req_i      in         APB requester signals (``kul_pkg::apb_req_t``, 12-bit address)
apb_rsp_o      out        APB completer signals (``kul_pkg::apb_rsp_t``)
axi_req_o      out        AXI4 manager signals (``kul_pkg::axi_req_t``, 40-bit address,
                          128-bit data, 4-bit IDs)
axi_rsp_i      in         AXI4 subordinate signals (``kul_pkg::axi_rsp_t``)
src_rows_i     in         Source rows of the picture named by ``src_tag_i`` in memory
src_tag_i      in         Tag of the picture that ``src_rows_i`` counts (4 bits)
irq_o          out        Interrupt, level, active high
=============  =========  ==============================================================

Intra-only encoder, ``kul_enc_intra_top``:

=============  =========  ==============================================================
Port           Direction  Description
=============  =========  ==============================================================
clk_i          in         Clock for all logic and all ports
rst_ni         in         Asynchronous reset, active low
apb_req_i      in         APB requester signals
apb_rsp_o      out        APB completer signals
pix_req_i      in         Pixel stream in (``kul_pkg::axis_pix_req_t``, 4 samples a beat)
pix_rsp_o      out        Pixel stream ready (``kul_pkg::axis_pix_rsp_t``)
bs_req_o       out        Bitstream out (``kul_pkg::axis_bs_req_t``, 4 bytes a beat)
bs_rsp_i       in         Bitstream ready (``kul_pkg::axis_bs_rsp_t``)
irq_o          out        Interrupt, level, active high
=============  =========  ==============================================================

The struct types are type parameters of both tops, with the ``kul_pkg`` types as
defaults. The AXI port carries no user, region or atomic signals. ``AxLOCK``,
``AxCACHE``, ``AxPROT`` and ``AxQOS`` are driven 0, 0011, 000 and 0.

Clock and reset
---------------

The block has one clock domain. ``rst_ni`` resets all of it. Its assertion takes effect
at once and its release is synchronized inside the block, so the block leaves reset two
clock edges after ``rst_ni`` rises. While the block is in reset, ``pready`` is low, every
valid it drives is low, and ``rready``, ``bready`` and ``tready`` are low, so no port
accepts a transfer. The first APB access may start in the first cycle after reset ends
and then completes normally. An access must not start earlier.

Every input port must settle within half the clock period after the rising edge, the
APB request within 30 % of it, and must hold its value for 80 ps after the edge. Every
output port settles by half the period, the APB response by 70 % of it, and holds for
80 ps. These are the port budgets of the synthesis notes (Constraints).

Reset empties both queues, sets every register to its reset value, sets both ring
pointers to 0 and makes the next command an IDR command. AXI transactions that were
outstanding when reset was asserted are abandoned, so the interconnect port must be reset
together with the block. The pixel source and the bitstream sink of the intra-only
build must be reset together with the block as well. A reset in mid-packet drops
``tvalid`` without ``tlast``, and the next packet is the SPS of the next IDR picture, so
a sink that frames NAL units by ``tlast`` would otherwise join the two.

Registers
---------

Registers are 32 bits wide at word addresses. ``pstrb`` is ignored (every write is a
full word), ``pprot`` is ignored, and every access takes two cycles (no wait states). An
access to an address not in the table, a write to a read-only register and the refused
writes below complete with ``pslverr`` and set an ERROR bit. The first two set UNMAPPED,
and a refused write sets the bit named with its case. A write that completes with
``pslverr`` changes no register.

Only the access phase of a write (``psel``, ``penable`` and ``pwrite`` high) writes a
register. A setup phase and every cycle with ``psel`` low change no register, whatever
``paddr``, ``pwrite``, ``pwdata``, ``pstrb`` and ``pprot`` hold then, so a requester may
leave any value on them between transfers. A read writes nothing, whatever ``pwdata``
holds. Its only effects are the pop of DONE_INFO and the error bits of a refused read.

==========  ===============  ======  ===========  ===============================================
Address     Name             Access  Reset        Fields
==========  ===============  ======  ===========  ===============================================
0x000       ID               RO      0x4B410100   Block identifier (0x4B410180 in the intra build)
0x004       CTRL             WO      0            0 PUSH, 1 ABORT, 2 RESUME (reads as 0)
0x008       STATUS           RO      0x00000004   0 BUSY, 1 HALTED, 2 IDR_REQUIRED,
                                                  6:4 CMD_COUNT, 10:8 DONE_COUNT
0x00C       IRQ_STATUS       W1C     0            0 PIC_DONE, 1 CPB_UNDERFLOW, 2 DMA_ERROR,
                                                  3 CMD_ERROR, 4 ABORTED, 5 SLICE_DONE,
                                                  6 RING_LEVEL
0x010       IRQ_ENABLE       RW      0            Same bits as IRQ_STATUS
0x014       ERROR            W1C     0            0 UNMAPPED, 1 QUEUE_FULL, 2 INVALID_CMD,
                                                  3 SEQ_CHANGE, 4 NOT_IDR, 5 RING_BUSY
0x020       PIC_SIZE         RW      0            12:0 WIDTH, 27:16 HEIGHT (pixels)
0x024       SRC_PITCH        RW      0            15:0 LUMA, 31:16 CHROMA (bytes)
0x028       RC_CTRL          RW      0x04330000   0 ENABLE, 13:8 QP_MIN, 21:16 QP_MAX,
                                                  27:24 QP_STEP
0x02C       BITRATE          RW      0            Bits per second
0x030       CPB_SIZE         RW      0            Bits
0x034       FRAME_RATE       RW      0x0001001E   15:0 FPS_NUM, 31:16 FPS_DEN
0x038       SLICE_MAX        RW      0            15:0 Slice size limit in bytes, 0 for none
0x03C       DEBLOCK          RW      0            0 DISABLE, 7:4 ALPHA_DIV2, 11:8 BETA_DIV2,
                                                  20:16 CHROMA_QP_OFFSET (all signed)
0x040       SRC_LUMA_LO      RW      0            Source luma base, bits 31:0
0x044       SRC_LUMA_HI      RW      0            7:0 Source luma base, bits 39:32
0x048       SRC_CHROMA_LO    RW      0            Source chroma base, bits 31:0
0x04C       SRC_CHROMA_HI    RW      0            7:0 bits 39:32
0x050       RECON_LO         RW      0            Reconstruction base, bits 31:0
0x054       RECON_HI         RW      0            7:0 bits 39:32
0x058       REF_LO           RW      0            Reference base, bits 31:0
0x05C       REF_HI           RW      0            7:0 bits 39:32
0x060       FRAME_CTRL       RW      0x00001A00   0 IDR, 13:8 QP, 19:16 SRC_TAG
0x070       RING_BASE_LO     RW      0            Bitstream ring base, bits 31:0
0x074       RING_BASE_HI     RW      0            7:0 bits 39:32
0x078       RING_SIZE        RW      0            Ring size in bytes
0x07C       RING_WR_PTR      RO      0            Offset after the last byte written
0x080       RING_RD_PTR      RW      0            Offset of the first byte not yet read
0x090       DONE_BYTES       RO      0            Head of the done queue: bytes of the picture
0x094       DONE_OFFSET      RO      0            Head: ring offset of the picture's first byte
0x098       DONE_INFO        RO      0            31 VALID, 1:0 STATUS, 2 CPB_UNDERFLOW,
                                                  13:8 AVG_QP. A read pops the head.
0x0A0       PERF_CYCLES      RO      0            Cycles with BUSY set, wrapping
0x0A4       PERF_MBS         RO      0            Every macroblock of each picture ended with
                                                  status 0 to 2, coded or not, wrapping
0x0AC       PERF_SRC_STALL   WC      0            Cycles waiting for source rows, wrapping
0x0B0       PERF_RING_STALL  WC      0            Cycles waiting for ring space, wrapping
0x0B4       PERF_WIN_STALL   WC      0            Cycles waiting for the reference window, wrapping
0x0C0       RING_THRESHOLD   RW      0            Ring level in bytes that sets RING_LEVEL, 0 for never
0x0C4       SLICE_END_PTR    RO      0            Ring offset after the last byte of the latest slice
0x0C8       SLICE_COUNT      RO      0            15:0 Slices finished in the current picture
==========  ===============  ======  ===========  ===============================================

Registers 0x020 to 0x03C are the sequence registers, and 0x040 to 0x060 the picture
registers. Reserved bits read as 0 and are ignored on write. A write of any value to a
WC register sets it to 0.

The intra build has no ring, fetch or window, so it keeps none of the registers from
0x0AC to 0x0C8. They read as 0 and a write changes nothing, with the same access rules
as in the frame encoder (SLICE_END_PTR and SLICE_COUNT refuse writes). DONE_OFFSET
reads 0. SLICE_DONE and RING_LEVEL are never set there, but their IRQ_ENABLE bits can be
written.

Stall counters
~~~~~~~~~~~~~~

The stall counters show where macroblock issue waits. Each one counts the clock cycles in
which its unit reports the condition below, whether BUSY is set or not.

===============  ==========================================================================
Counter          A cycle is counted when
===============  ==========================================================================
PERF_SRC_STALL   An issued macroblock waits at the head of ``kul_fetch``, it is not in the
                 fetch buffers, its picture is not stopped and its source rows are not
                 available (see the source row count)
PERF_RING_STALL  The ring writer has bytes ready to write and the ring has no free space
PERF_WIN_STALL   A window lock request of the search or the refine client is pending
                 (``lock_valid`` high and ``lock_ready`` low)
===============  ==========================================================================

The conditions are registered before they are counted. A read therefore returns the
cycles up to two cycles before its setup phase. A write clears the counter and counting
starts again with the write's access phase, so a stall in that cycle is counted and one
in the cycle before it is not.

Commands
--------

A write of 1 to CTRL.PUSH copies every sequence and picture register into the tail of
the four-entry command queue. Later register writes change only later commands. The
encoder pops a command when it starts the picture, which it does when it is idle, not
halted, and the done queue has room for one more record. A push is refused with
``pslverr`` (and the command is not queued) in these cases, checked in this order:

=================  ===========================================================================
ERROR bit          Case
=================  ===========================================================================
QUEUE_FULL         The command queue holds four commands
INVALID_CMD        A field is out of range (table below)
NOT_IDR            IDR is 0 and the next command must be IDR (after reset, an error or an abort)
SEQ_CHANGE         IDR is 0 and a sequence register differs from the last accepted command's
=================  ===========================================================================

=========================  ==================================================================
Field                      Valid range
=========================  ==================================================================
WIDTH, HEIGHT              Even, 16 to 4096 and 16 to 2304
Size in macroblocks        At most 256 wide, 144 high and 36,864 in all (4 wide, 144 high
                           and 576 in all in ``EncSmallCfg`` and ``IntraSmallCfg``)
SRC_PITCH LUMA, CHROMA     Multiples of 64, at least the width rounded up to 64 (frame encoder)
Source bases               Multiples of 64 (frame encoder)
Reconstruction, reference  Multiples of 16 (frame encoder)
QP, QP_MIN, QP_MAX         At most 51, and QP_MIN at most QP_MAX
BITRATE, CPB_SIZE          With ENABLE set: nonzero, multiples of 64 and 16
FPS_NUM, FPS_DEN           Nonzero
ALPHA_DIV2, BETA_DIV2      -6 to 6
CHROMA_QP_OFFSET           -12 to 12
SLICE_MAX                  0, or 640 to 65535 (0 in the intra build)
CPB_SIZE with ENABLE, IDR  3 * (16 * N + 1024 + 256 * X0) <= 2 * (CPB_SIZE >> 1) (below)
CPB_SIZE with ENABLE, IDR  CPB_SIZE * FPS_NUM >= BITRATE * FPS_DEN + M * FPS_NUM, where
                           M = 48 + (BITRATE >> 16) (below)
CPB_SIZE with ENABLE, IDR  90000 * CPB_SIZE <= 16,777,215 * BITRATE (below)
WIDTH (intra build)        A multiple of 4, at least 32
FRAME_CTRL.IDR (intra)     1 in every command
=========================  ==================================================================

The size in macroblocks is that of the coded picture (WIDTH and HEIGHT rounded up to 16),
checked against ``max_width_mbs``, ``max_height_mbs`` and ``max_mbs`` of the
configuration. The reduced configurations are built for the netlist checks, so they take
pictures of at most 64 pixels wide. The smallest slice limit leaves room for the largest
macroblock with its emulation-prevention bytes and a slice header. The first CPB bound
makes sure that an IDR picture coded entirely in the forced form of rate control
(encoder specification, Rate control) cannot underflow the buffer. ``N`` is the number of
macroblocks of a picture, and ``X0`` bounds the slices beyond the first: 0 with
SLICE_MAX 0 in the frame encoder, the number of macroblock rows minus one in the intra
build, and ``N >> 7`` with a nonzero SLICE_MAX.
The second CPB bound makes sure that the CPB can take the bits of one picture (BITRATE *
FPS_DEN / FPS_NUM, rounded up) on top of a margin of ``M`` bits, so a constant-rate CPB
does not overflow. With the margin, the highest fullness that rate control aims at lies
at least 47 bits above one picture's bits, so a filler always fits in what a picture
leaves, and the CPB keeps room for the bits that the buffer of the standard's
hypothetical reference decoder holds beyond the rate-control fullness (encoder
specification, Sequence state and After the picture). It is evaluated on whole numbers without wrap, which
is the same as ``(CPB_SIZE - M) * FPS_NUM >= BITRATE * FPS_DEN``. The third bound keeps
the CPB within 16,777,215 ticks of 90 kHz at the rate (186.4 seconds), so that every
``initial_cpb_removal_delay`` fits its 24 bits. For example, at 64 bit/s the CPB_SIZE
may be at most 11,920 bits (11,930 rounded down to a multiple of 16). The three bounds
are checked on IDR commands only. A P command carries the
sequence registers of the IDR command before it, because a P command with a changed
sequence register is refused with SEQ_CHANGE.
For example, 176x144 with SLICE_MAX 0 at 64,000 bit/s and 30 pictures a second needs a
CPB_SIZE of at least 7,824 bits by the first bound, while the second asks for only
2,134 + 48 bits. At 1,000,000 bit/s the second bound decides, and the least CPB_SIZE is
33,408 bits (33,334 + 48 + 15 = 33,397, rounded up to a multiple of 16). The intra build
at 176x144 and 64,000 bit/s needs 13,968.

Every refused push also sets IRQ_STATUS.CMD_ERROR. Software sets one of PUSH, ABORT and
RESUME in a CTRL write, and the outcome of a write with more than one of them set is not
specified, except that a write whose push is refused changes nothing at all.

IDR_REQUIRED clears when an IDR command is accepted. An accepted command starts a new
sequence when it is the first accepted after reset or after a stop (IDR_REQUIRED was
set), or when a sequence register differs from the last
accepted command's. The encoder marks such a command (``seq_start`` in its frame
parameters) and the rate control starts its buffer model again for it.

Done queue
----------

At the end of every picture the encoder pushes a record into the four-entry done queue
and sets IRQ_STATUS.PIC_DONE. DONE_BYTES, DONE_OFFSET and DONE_INFO show the oldest
record, and a read of DONE_INFO returns it and pops it. When the queue is empty, all three
read as 0 (VALID clear) and a read of DONE_INFO pops nothing.

===========  ==============================================================
STATUS code  Meaning
===========  ==============================================================
0            Picture encoded
1            Stopped by an AXI error response
2            Stopped by an abort
3            Discarded: popped from the queue by an error or abort, not encoded
===========  ==============================================================

DONE_BYTES counts every byte of the access unit, filler included. AVG_QP is the average
QP of the picture by the rate-control formula of the encoder specification. Rate control
does not finish a stopped picture, so a record of status 1 or 2 has AVG_QP 0 and
CPB_UNDERFLOW clear, and a record of status 3 has DONE_BYTES, DONE_OFFSET, AVG_QP and
CPB_UNDERFLOW all 0.

Interrupts
----------

An event sets its IRQ_STATUS bit. A write of 1 clears a bit, and when an event sets a
bit in the same cycle as software clears it, the bit stays set. ``irq_o`` is the OR of
the IRQ_STATUS bits whose IRQ_ENABLE bits are set, registered, so it follows a change one
cycle later.

===============  ================================================================
Bit              Event
===============  ================================================================
PIC_DONE         A done record was pushed
CPB_UNDERFLOW    A picture made the CPB model underflow (also in its done record)
DMA_ERROR        An AXI read or write response was SLVERR or DECERR. For a read, the
                 bit is set after the last beat of the burst that had the error
CMD_ERROR        An APB access completed with ``pslverr``
ABORTED          An abort finished, one clock edge after its stop set HALTED
SLICE_DONE       The last byte of a slice has its write response
RING_LEVEL       The ring level reached RING_THRESHOLD (see the bitstream ring)
===============  ================================================================

Bitstream ring
--------------

The bitstream is written as one contiguous byte stream into the ring of RING_SIZE bytes
at RING_BASE. Both are multiples of 16: their low four bits read as 0 and ignore
writes. RING_SIZE must be at least 32, because the encoder needs 16 free bytes for a beat
and a full ring holds RING_SIZE - 1 bytes. A smaller ring, the reset value 0 included,
counts as having no free byte, so a pushed picture writes nothing and waits until an
abort. RING_WR_PTR is the offset after the last byte whose
write has its response (an error response included, so such bytes also count in
DONE_BYTES), and software advances RING_RD_PTR as it consumes bytes. RING_WR_PTR moves
to the end of a ring write (up to eight beats) once every AXI burst of that write has its
response. A write that crosses a 4 KB boundary goes as two bursts. The
encoder never writes a byte unless it is free, and ``(RING_RD_PTR - RING_WR_PTR - 1) mod
RING_SIZE`` bytes are free, so a full ring holds RING_SIZE - 1 bytes. When the ring is
full the encoder stalls and takes bytes again within three cycles after a RING_RD_PTR
write frees space, so PERF_RING_STALL stops counting then. Its next write burst leaves
once it holds eight beats, reaches the ring end or is flushed. It moves the stream in 16-byte beats, so it stalls with fewer than 16 bytes free, and by then every
byte before the stalled beat has been written and counts in RING_WR_PTR. While it writes
the body of a filler NAL unit, a beat also waits for one spare byte, so a whole beat of
filler needs 17 free bytes. A
picture that ends inside a 16-byte beat is written with byte strobes, and the next
picture continues in the same beat.

A write to RING_BASE_LO, RING_BASE_HI or RING_SIZE sets both pointers and SLICE_END_PTR
to 0. Such a write, while BUSY is set or a command is queued, is refused with ``pslverr``
and RING_BUSY, and then changes neither pointer, so a picture in progress goes on writing
at its own position in the old ring. After an accepted write the next picture starts at
offset 0 of the new ring, and no bytes of the last beat of the previous picture are
written again. A RING_RD_PTR write of a value not below RING_SIZE is refused with
``pslverr`` and INVALID_CMD.

When the last byte of a slice has its write response, SLICE_END_PTR takes the ring
offset after that byte, SLICE_COUNT counts the slice and SLICE_DONE is set, all at the
same clock edge. SLICE_COUNT goes back to 0 when the encoder pops the next command, so
it counts the slices of the picture in progress (or of the last picture, until the next
one starts). A transmitter that sends whole slices should use SLICE_END_PTR, because
every byte before it belongs to complete NAL units. RING_WR_PTR suits a transmitter
that streams bytes as they arrive. It is at or past SLICE_END_PTR by the time software
reads both after SLICE_DONE, and it can be ahead, because bytes of the next slice may
already have their responses. Filler data that ends a picture lies after the picture's
last slice end, so the done record (DONE_OFFSET plus DONE_BYTES) marks the end of the
access unit.

The ring level is ``(RING_WR_PTR - RING_RD_PTR) mod RING_SIZE``, the bytes written and
not yet read. RING_LEVEL is set when the level goes from below RING_THRESHOLD to at or
above it, so a transmitter can sleep until enough bytes are waiting rather than wake
for every slice. The bit is set once per crossing. If software clears it while the
level stays at or above the threshold, it is set again only after the level has gone
below the threshold and back, or after a RING_THRESHOLD write. The comparison follows
the pointers three cycles late, so RING_LEVEL is set at the third clock edge after the
one at which a pointer change brings the level to the threshold.

A RING_THRESHOLD write re-arms the comparison as if the level had been below the
threshold. When the level is already at or above the new value, RING_LEVEL is set one
clock edge after the edge that completes the write. For example, with 5,000 bytes in the
ring, a write of 4,096 sets RING_LEVEL at once, and a later write of 6,000 waits for
1,000 more bytes. A threshold of 0 turns the interrupt off, and a threshold of
RING_SIZE or more is never reached because a full ring holds RING_SIZE - 1 bytes.

Memory formats
--------------

The source is NV12. Luma pixel ``(x, y)`` is at ``SRC_LUMA + y * LUMA_PITCH + x``, and
the chroma pair of chroma pixel ``(cx, cy)`` at ``SRC_CHROMA + cy * CHROMA_PITCH + 2 cx``
(Cb) and the next byte (Cr). The encoder codes the picture at its size rounded up to 16
in each direction and repeats the last column and row of the source into the extra
pixels. It reads source bytes only within the rows of the picture and within the first
WIDTH bytes of each row rounded up to 64, so the reads may reach past the width into the
pitch. Reads of the rows inside a macroblock row start at a 64-byte boundary. A read of
the row above a macroblock row starts 16 bytes before one, except at the left edge, to
pick up the corner pixels.

The reconstruction and the reference are stored as macroblock columns. For a coded
picture of ``W`` by ``H`` macroblocks, the luma of macroblock column ``c`` takes
``256 H`` bytes at ``BASE + c * 256 H``, with luma row ``r`` of the column at offset
``16 r``. The chroma follows the luma, column ``c`` at
``BASE + 256 W H + c * 128 H``, chroma row ``r`` at offset ``16 r`` holding 8 Cb/Cr
pairs. A picture takes ``384 W H`` bytes. Each picture's reconstruction is the next
picture's reference, so software alternates two buffers.

The source row count
--------------------

``src_rows_i`` says how many source rows of one picture are in memory, and ``src_tag_i``
names that picture. Each command carries its own SRC_TAG. For the picture being encoded
the rows available are ``src_rows_i`` when ``src_tag_i`` equals its tag, every row when
``(src_tag_i - SRC_TAG) mod 16`` is 1 to 7 (the camera is already on a later picture),
and none when it is 8 to 15. Macroblock row ``y`` is fetched once ``16 y + 16`` rows, or
every row of the picture, are available. Chroma rows follow the luma rows.

Errors and abort
----------------

A write of 1 to CTRL.ABORT while BUSY is set, or an AXI error response, stops macroblock
issue at once. The abort counts as made while busy when the access phase of its write
completes in a cycle in which BUSY is set. The encoder drops the macroblocks in
flight without waiting on a full ring or on the source row count, lets every issued AXI
transaction complete and writes the record of the picture (status 1 or 2 with the bytes
written). IDR_REQUIRED is set at the clock edge that pushes this record. The encoder then
writes a record of status 3 for every queued command and empties the queue. At the clock
edge after the last of these records, BUSY clears and HALTED is set, and ABORTED is set
one clock edge later. So when software sees ABORTED set, HALTED reads as set, BUSY reads
as clear and a RESUME is taken. A write of 1 to CTRL.RESUME clears HALTED. The next
command must be IDR.

An abort also stops the encoder when the picture has been coded completely and its
record is pushed in the cycle of the access phase, or waits for room in the done queue.
That picture keeps its record of status 0 with its AVG_QP and CPB_UNDERFLOW, and the
rest follows as above: records of status 3 for the queued commands, IDR_REQUIRED, HALTED
and ABORTED. In the intra-only build the pixel input is dropped as for any abort while
busy. An abort in the next cycle, after the record of a picture that was not stopped, finds
BUSY clear.

An abort while idle (BUSY clear) sets IDR_REQUIRED and nothing else in the registers.
Commands already queued then stay queued, and the encoder starts them as usual once it
is not halted and the done queue has room.

The bytes of a stopped picture start at its DONE_OFFSET like those of any picture. They
hold the parameter sets and slices that were complete when the stop came, and the open
slice is closed after the last committed macroblock with its ``rbsp_trailing_bits``, so
every NAL unit in them is whole. A slice without a committed macroblock is left out. A
stop before the picture's filler has started leaves the filler out. Filler bytes that
have been written cannot be taken back, so a stop once the filler has started ends it at
once with its trailing byte ``0x80``. The picture then ends in a whole filler NAL unit of
at least 6 bytes, shorter than the one rate control asked for. That trailing byte always
finds ring space when the stop comes during the filler body, because the encoder keeps a
ring byte free while it writes the body. When the ring is full after the stop, the
encoder does not wait. The
first 16-byte beat that finds no free space is dropped together with every byte after
it, DONE_BYTES counts only the bytes written, and the next picture starts right after
them. The slices of the stopped picture that had no write response when bytes were
dropped do not set SLICE_DONE.

The rules above are for the ring of the frame encoder. The intra-only build has already sent
the bytes of a stopped picture on ``bs_req_o``, so they can end inside a NAL unit (the SPS
included), and the output marks that cut as described under "Pixel and bitstream
streams".

Requests that meet
------------------

==========================================================  ==========================================================
Case                                                        Outcome
==========================================================  ==========================================================
An event and its write-one-to-clear in the same cycle       The bit stays set (every IRQ_STATUS and ERROR bit,
                                                            SLICE_DONE and RING_LEVEL included)
A slice end in the cycle the encoder pops a command         SLICE_COUNT restarts and counts the slice, so it reads 1
A RING_THRESHOLD write with the level at or above it        RING_LEVEL is set one clock edge after the edge that
                                                            completes the write
A level crossing in a RING_THRESHOLD write's access phase   RING_LEVEL is set, and the comparison is re-armed with
                                                            the new threshold
A stall counter write in a stall cycle                      The counter restarts at 0 and counts the stall of the
                                                            access phase, not of the cycle before it
A push into a full command queue                            Refused with ``pslverr``, the queue is unchanged
A push in the cycle the encoder pops a command               Both happen
A push into a full queue as the encoder pops a command      Refused with ``pslverr`` and QUEUE_FULL
A register write after a push                               Affects only later pushes
A DONE_INFO read when the done queue is empty               Returns 0, no pop, no error
A done push in the cycle software pops                      Both happen
A RING_RD_PTR write while the ring is full                  Accepted, and the encoder resumes with the new free space
A ring register write while busy                            Refused with ``pslverr``
Reconstruction overlapping the reference, source or ring    The picture completes without a hang, its content is
                                                            undefined
Abort and AXI error in the same picture                     The first one sets the record status, both IRQ bits set
An abort in the cycle of a coded picture's record push      The record keeps status 0, and the encoder stops and
                                                            halts as for an abort while busy
==========================================================  ==========================================================

Pixel and bitstream streams
---------------------------

The intra-only build takes each picture on ``pix_req_i`` as its lines in order, four
samples a beat (the leftmost in bits 7:0). Each luma line is followed, after every second
luma line, by one chroma line of Cb/Cr pairs, Cb first. ``tuser`` marks the first beat of a
picture and ``tlast`` the last beat of every line. The width must be a multiple of 4.
The bitstream leaves on ``bs_req_o`` four bytes a beat with ``tkeep`` for a short final
beat, ``tlast`` on the last beat of each NAL unit and ``tuser`` on the first beat of each
access unit. The intra build ignores the source, reconstruction, reference and ring
registers, and every command must be IDR.

The last byte of each row's slice is taken on ``bs_req_o`` at most two row times after
the row's last input beat, the last beat of its last chroma line, is taken on
``pix_req_i``. A row time is 395 cycles per macroblock of picture width, so the limit is
1,580 cycles at 32 pixels wide and 8,690 cycles at 176x144. The limit is given for a
stream whose rate control is set to at most the build's top rate and for a sink that
holds ``tready`` high in at least 2% of cycles. The top rate is 240 Mbit/s at 3840x2160,
which is 247 bits a macroblock (733,312 bit/s at 176x144, 30 pictures a second). Such a
sink takes 0.08 bytes a cycle, against the 0.078 bytes a cycle of 240 Mbit/s at 384 MHz.

The block misses this limit. Rate control holds the rate over the CPB delay, not over a
row. The first picture of a sequence starts from the command QP with twice a picture's
share as its target and the CPB model half full, so it can take several times the
average size, and its bytes then wait for a sink that has little to spare over the top
rate. The bytes are fixed by the encoder specification, so the limit cannot be met by
the timing of the encoder alone. For example, at 176x144 with a half-second CPB and QP
10 in the command, strong noise gives a slice of 3,996 bytes for the first row of the
sequence. A sink ready in every 50th cycle needs 49,950 cycles for it, while with the
camera sending at the row rate the slice is due three row times (13,035 cycles) after
the first beat of its row.

On an abort the intra build ends an open output packet at once with a beat that has
``tlast`` set and ``tkeep`` all zero, so the receiver sees a cut NAL unit end before the
next access unit starts. It drops every beat it has taken, the first beats of a following
picture included, and after RESUME it accepts and discards input beats until the first
beat with ``tuser``, which starts the next picture. A camera that goes on sending through
the abort therefore loses the picture it had started, and the next command codes the
first picture that starts after RESUME.

An abort while idle and not halted (BUSY and HALTED clear) drops the input in the same way,
but HALTED stays clear and no RESUME is needed. Every beat taken up to the first clock edge
after the one that completes the CTRL write is dropped, and from then on input beats are
accepted and discarded until the first beat with ``tuser``. The next command codes the
picture that this beat starts. For example, a camera that has sent half a picture without a
command can be brought back to a clean start by an abort, and a command pushed afterwards
codes its next whole picture. An abort while halted leaves the input waiting for RESUME.

Beats that arrive before a picture's ``tuser`` beat are discarded, and a command waits for
a picture that starts with ``tuser``. A picture whose lines do not match PIC_SIZE (a line
with ``tlast`` early or late, or a ``tuser`` in mid-picture) is coded with undefined
content and reported within four picture times, and the encoder does not hang. An abort
after that picture is coded and before the next one is sent, with RESUME if the abort
found the encoder busy, brings the input back to a clean start, because the lines that followed a ``tuser`` in mid-picture are dropped with
the rest of the input.
