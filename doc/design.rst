Kullu-AVC design
================

Kullu-AVC is one macroblock pipeline on a single clock. This document describes the
units, the channels between them and the state they share. The port-level behaviour is
in the interface specification (``interface.rst``) and every coding decision is in the
encoder specification (``encoder.rst``).

Pipeline
--------

.. code-block:: text

   kul_regs -> kul_mb_ctrl -> kul_fetch -+-> kul_ime -> kul_fme -+-> kul_rec -+-> kul_ec -> kul_nal -> DMA (bitstream)
                   ^   ^                 +-> kul_ipe ------------+             +-> kul_dbf -> DMA (reconstruction)
                   |   +-- kul_rc <------------------- commits ------------------------+
                   +------ final bus from kul_rec (interlock)
   kul_refwin feeds kul_ime (search copy) and kul_fme (refine copy) from the reference picture

=============  ===================================================================
Unit           Job
=============  ===================================================================
kul_regs       APB registers, command queue, done queue, interrupts, ring pointers
kul_mb_ctrl    Picture start and end, macroblock issue with the row interlock
kul_rc         CPB model, picture and macroblock QP, filler requests
kul_fetch      NV12 source reads, padding, source macroblocks with their upper row
kul_refwin     Reference strips, search and refine window copies
kul_ime        Integer full search and partition choice
kul_ipe        Intra estimation on source pixels
kul_fme        Half and quarter refinement, inter prediction, skip candidate
kul_rec        Mode decision, transforms, quantization, reconstruction, record
kul_ec         Macroblock syntax and CAVLC
kul_nal        Parameter sets, SEI, slice headers, emulation prevention, ring writes
kul_dbf        Deblocking filter and reconstruction write-back
kul_dma        AXI4 master shared by two read and two write clients
=============  ===================================================================

Both builds take ``kul_regs``, ``kul_mb_ctrl`` and ``kul_rc`` together through
``kul_ctrl``, which holds only their wiring. The intra-only build ties off the ring,
DMA and stall ports of ``kul_ctrl`` and reports every picture as deblocked.

Pictures do not overlap. ``kul_mb_ctrl`` pulses ``pic_start`` with the picture context
``pic_t`` and holds the context stable until the picture's done record is written. A
unit clears its per-picture state on ``pic_start``. The next picture starts only after
the bitstream and every reconstruction write of this one have their write responses, so
the reference read of a picture never races the write-back of the one before.

Restart and stop
~~~~~~~~~~~~~~~~

Every token carries an epoch, and ``kul_mb_ctrl`` broadcasts the current one. A slice
restart or a stop (abort or AXI error) increments it. We do not flush the stages in
front of the coder. Macroblocks already issued drain through fetch, search, refine and
reconstruction in order and are processed as normal, so every row store, line store and
left-neighbour state is written again in the same order before a macroblock of the new
epoch reads it. ``kul_ec`` and ``kul_nal`` drop every input of an older epoch, so nothing
of a dropped macroblock is committed, and ``kul_rc``, ``kul_dbf`` and the done record
never see it. The interlock ignores finish notices of older epochs.

After a restart at macroblock ``n``, issue resumes at ``n`` with ``slice_first = n``. The
fetch and the reference window accept a token stream that goes back, and fetch again
what they no longer hold. A restart costs the time of the macroblocks in flight. At
176x144 that is 2,500 to 3,200 cycles, taken as the difference between P pictures with
one restart and without one in the ``slice_640`` and ``slice_700`` cases.

After a stop, issue ends, ``kul_nal`` closes the open slice after the last committed
macroblock and ends the picture, and the record is written once every issued AXI
transaction has completed. ``kul_rc`` drops whatever it still computes for the stopped
picture, because its sequence set-up can outlast a short picture and the next command's
context is loaded two cycles before that command starts. The next picture waits only for
those write responses, so macroblocks of the stopped picture can still be draining
through the stages in front of the coder when it starts. A record can then reach
``kul_ec`` before the picture start and its coefficient blocks after it. They arrive
ahead of every macroblock of the new picture, and ``kul_ec`` drops both by the record's
epoch. In the same way ``kul_dbf`` can be part-way through the 24 beats of a macroblock
when the picture starts. Its beat count runs on across the start and the rest of that
macroblock is dropped, so the tail is never taken for a new macroblock.

No minimum time lies between a stop and the next picture start, so ``kul_ec`` can still
hold fields of the stopped epoch on its output when the picture starts. Of these, only a
``FieldSliceStart`` or a ``FieldMbEnd`` may reach ``kul_nal`` after the start, and
``kul_nal`` drops it by the epoch it carries. A data field and a ``FieldSliceEnd`` carry
no epoch, so ``kul_ec`` sends none of an older epoch once the picture has started. Its
packer clears at the end of the picture start cycle, and ``kul_ec`` withdraws its output
valid during that cycle, so a field the packer still holds is never handed over.

Slice size check
~~~~~~~~~~~~~~~~

``kul_nal`` checks the size of the slice at every ``FieldMbEnd``. Each item it builds
goes to the size tracker ``kul_nal_size`` and to the item queue ``kul_nal_hold`` (256
items in a RAM) in front of the packer. The tracker runs the packer's byte and
emulation-prevention count on the items as they arrive, four bytes a cycle. The queue
hands the packer only items that a check has accepted, so the packer and the ring writer
never see a byte that may still be taken back, and the ring position needs no
checkpoint of its own.
``kul_nal_items`` builds the header and field items, and ``kul_nal_check`` holds the
tracker, the queue and the packer. ``kul_nal_out`` holds the ring writer and the filler
body, which bypasses the packer at sixteen bytes a cycle once the filler's header bytes
have left it. The filler start is registered, so the queue's empty flag never reaches
the ring writer's pointers. The body therefore starts one cycle after the sequencer finds
the queue and the packer empty, which adds one cycle to each filler NAL unit and leaves
the bytes as they are. The first chunk of the body is cut at the end of the ring
writer's current beat, so every later chunk fills one beat and every pushed filler beat
leaves no filler byte behind in the window. The ring writer pushes a filler beat only if
one more ring byte stays free. These two rules let a stop close the filler with its
trailing byte without waiting for the reader.

At ``FieldMbEnd`` the tracker packs out the whole bytes and builds the closing bits of
the slice: the partial byte, the pending ``mb_skip_run`` when the macroblock is skipped,
and the trailing bits. These are at most five bytes. Their emulation-prevention bytes
are counted against the two bytes before them, which gives the size of the slice NAL unit
as if the slice ended after the macroblock. The check takes about six cycles, and
``kul_nal`` takes no field meanwhile.

A macroblock that fits is accepted. The tracker saves its state as the checkpoint, the
queue moves its accepted pointer up to its write pointer, and the macroblock is committed.
The checkpoint holds:

========================  ==============================================================
State                     Content
========================  ==============================================================
Partial byte              The bits after the last whole byte (0 to 7) and their count,
                          which is also the bit position for the trailing bits
Zero count                How many zero bytes end the output (0 to 2)
NAL bytes                 Bytes of the slice NAL unit so far, header byte and
                          emulation-prevention bytes included
Skip run                  The pending ``mb_skip_run``, kept by the sequencer
Held commit               The address of a skipped macroblock whose commit waits
========================  ==============================================================

A macroblock that does not fit is rejected. The tracker goes back to the checkpoint, the
queue drops its items by moving the write pointer back to the accepted pointer, and
``kul_nal`` writes the pending ``mb_skip_run``, the trailing bits and a slice-end mark.
It then pulses ``restart_valid`` with the macroblock's address and drops every field
until a ``FieldSliceStart`` of the next epoch. A slice header is held in the queue until
its first macroblock is accepted, which never fails because the first macroblock of a
slice is never restarted.

After a stop, ``kul_nal`` waits for the item in flight, rolls the queue back to the last
accepted item and closes the slice as for a restart. A slice that has no accepted
macroblock yet disappears with its header. The picture is then flushed without the
picture bit count for ``kul_rc`` and without filler. A stop after the picture bit count
leaves out a filler whose header has not been sent. Once the header is sent, the filler
body ends at the stop, because its chunk in that cycle is not taken, and ``kul_nal``
writes the trailing byte and flushes. The window is empty after a pushed filler beat, so
the trailing byte needs only the byte kept free. A stop between the filler header and the
first pushed filler beat, or after the last one, has no such room and falls under the
rule below. The ring writer writes what it can.
Once the stop is seen, the first beat that finds no ring space is dropped together with
every byte after it, so the record counts exactly the bytes that were written. Every
field that reaches ``kul_nal`` from then on is dropped, and a picture start clears the
field packer of ``kul_ec``.

Channels
--------

Every channel between stages is valid/ready. Valid never waits for ready, and data is
stable while valid is high and ready is low. A stage channel carries one macroblock as a
run of 128-bit beats. The header struct of the channel (a token or a result) is held
constant on every beat of the macroblock, and ``last`` marks its final beat. A
consumer's ready never depends on its own valid.

Pixel beats hold 16 bytes, byte 0 in bits 7:0 and the leftmost pixel first.

============  ==============================================================
Beats         Content
============  ==============================================================
0 to 15       Luma rows 0 to 15 of the macroblock
16 to 23      Chroma rows 0 to 7, Cb and Cr interleaved (Cb in byte 0)
24            Source luma row above, pixels 0 to 15
25            Bytes 0 to 7: luma row above, pixels 16 to 23. Byte 8: luma pixel
              above-left. Bytes 9 to 15: zero
26            Source chroma row above, 8 Cb/Cr pairs
27            Bytes 0 and 1: chroma above-left Cb and Cr. Bytes 2 to 15: zero
============  ==============================================================

The fetch output carries all 28 beats. Beats 24 to 27 hold source pixels whenever the
macroblock is not in row 0 (replicated into the padding like every source pixel), and
zero in row 0. Which of them may be used is decided by availability, never by content.
``kul_ime`` forwards beats 0 to 23 only. ``kul_fme`` sends 72 beats on P pictures
(source 0 to 23, inter prediction 24 to 47, skip prediction 48 to 71, each in the source
beat layout) and the 24 source beats alone on I pictures. The skip beats are don't-care
when ``skip_valid`` is low. ``kul_rec`` sends ``kul_dbf`` 24 beats of unfiltered
reconstruction in the same layout.

The fetch output forks in lock-step into ``kul_ime`` and ``kul_ipe``: a beat moves when
both are ready. ``kul_ipe`` sends one result header per macroblock and no beats, and
``kul_rec`` joins it with the refine channel by order. ``kul_ipe`` estimates every
macroblock of every picture, because ``kul_rec`` weighs the intra candidate on P pictures
as well, and it writes its upper mode store on every picture.

``kul_rec`` sends ``kul_ec`` a record on one channel and the coefficient blocks on
another. The blocks are exactly those that the syntax codes, in syntax order, each as a
``coef_blk_t`` of 16 levels in scan order (15 for an AC block in entries 0 to 14, 4 for
chroma DC in entries 0 to 3). A block of an 8x8 transform goes as its four interleaved
4x4 blocks, ``level[k]`` of block ``i`` being coefficient ``4k + i`` of the 8x8 scan.
An I_PCM macroblock goes as 24 ``BlkPcm`` blocks of 16 samples in ``pcm_sample`` order.
``index`` is the luma4x4BlkIdx of a luma block, the component (0 for Cb, 1 for Cr) of a
chroma DC block, and four times the component plus the block of a chroma AC block.
Record arrays of 16 entries are indexed by luma4x4BlkIdx, and an Intra8x8 macroblock
keeps its four prediction-mode flags and remainders in entries 0 to 3.
``last`` marks the macroblock's final block. A macroblock without blocks sends none.

``kul_ec`` sends ``kul_nal`` bit fields of up to 32 bits, right-aligned. A
``FieldSliceStart`` field (length 0) opens a slice with ``first_mb_in_slice`` in bits
15:0, the slice QP in bits 21:16 and the epoch in bits 24:22. Data fields follow. ``FieldMbEnd`` (length 0, the
macroblock address in bits 15:0 and its epoch in bits 18:16) closes each macroblock,
including each skipped one, so ``kul_nal`` can commit it. ``kul_ec`` holds back the
``FieldMbEnd`` of a skipped macroblock until it knows whether the slice ends there, and
writes the final ``mb_skip_run`` before it when it does. A data field of length 0 with
bit 0 set asks ``kul_nal`` for the I_PCM alignment bits, which are zeros up to the next
byte boundary of the slice data. ``FieldSliceEnd`` closes the slice after any pending
``mb_skip_run``, and ``kul_nal`` adds the trailing bits.

The final bus
-------------

``kul_rec`` pulses ``final_valid`` with the record of each macroblock when it is
finished, after the I_PCM and P_Skip decisions. The bus has no ready. Each reader keeps
what it needs in its own row store: ``kul_ime`` and ``kul_fme`` the bottom vectors,
``kul_ipe`` the bottom intra modes, ``kul_mb_ctrl`` the finished address for the issue
interlock. Every store keeps the entry of the upper-left macroblock until the macroblock
to its right has read it, so a store indexed by column holds ``W + 1`` entries.

Vectors in a record and in an ``md_notice_t`` are per 8x8 quadrant in raster order, so
a 16x16 or P_Skip macroblock has the same vector in all four entries. ``kul_rec`` also
pulses ``md_valid`` with an ``md_notice_t`` when mode decision of a macroblock is done. ``kul_fme`` waits for the notice of the left macroblock before it
builds the skip candidate.

``kul_ec`` and ``kul_dbf`` take their neighbour state from the records they receive in
order and keep their own stores.

``kul_fme`` and ``kul_rec`` share one availability register, ``kul_neighbour_avail``. It
holds the four flags (left, upper, upper-right and upper-left) that ``avail_left``,
``avail_up``, ``avail_up_right`` and ``avail_up_left`` of ``kul_pkg`` give for the
token and the picture width, and loads them when the stage starts a macroblock. That is
the first neighbour step in ``kul_fme`` and the take cycle in ``kul_rec``. The flags stay
constant for the whole macroblock, and no vector predictor, skip vector or intra
neighbour selection waits on the slice and width compares. For example, at 11
macroblocks a row in a slice that starts at macroblock 13, macroblock 24 (x = 2, y = 2)
gets left, upper and upper-right but not upper-left, because macroblock 12 lies in the
slice before.

Commits
-------

``kul_nal`` pulses ``commit_valid`` with a ``commit_t`` when a macroblock's bits are
accepted into the slice. ``bits`` counts the bits that ``kul_ec`` emitted for that
macroblock (a pending ``mb_skip_run`` is counted with the macroblock that writes it,
slice headers and trailing bits are not counted). ``kul_rc`` uses commits for the QP
feedback and ``kul_dbf`` filters only committed macroblocks.

With a slice limit, the commit of a skipped macroblock that came without bits waits for
the check of the next macroblock, because a restart there makes ``kul_nal`` write the
final ``mb_skip_run``, whose bits then belong to the skipped macroblock. So a check can
send two commits in consecutive cycles, the held one first. Without a slice limit every
macroblock commits at its own check. Commits are always in address order.

Source fetch
------------

``kul_fetch`` reads the source in groups of four macroblocks of a row, once the rows of
the group are in memory, into two group buffers. An issued macroblock waits at the head
of the fetch until its group has a buffer and every read of the group has returned, and
its output starts from there.

``src_stall_o`` is high in a cycle in which the head macroblock's group has no buffer,
the picture is not stopped, and its source rows are not available. A macroblock reaches
the head one cycle after its issue handshake at the earliest and leaves it when its
output starts, a few cycles before its first beat is on ``out_valid_o``. The rows are
judged by ``src_rows_i`` and ``src_tag_i`` of the cycle before, because the fetch
registers them, and a macroblock of row ``y`` needs ``16 y + 16`` rows or every row of
the picture. For example, with a 48-row picture and ``src_rows_i`` at 20 for its tag, a
head macroblock of row 1 stalls up to and including the cycle in which ``src_rows_i``
becomes 32. A wait for the memory or for a free buffer is never a stall, because the rows
are available by then.

Reference window
----------------

The reference picture is read by 16-column strips. A strip holds luma rows
``16y - 35`` to ``16y + 50`` and chroma rows ``8y - 17`` to ``8y + 24`` of one
macroblock column, and rows outside the picture read as the nearest picture row. Columns
outside the picture read as the nearest picture column, so a strip left of column 0
holds copies of pixel column 0.

A client locks the window for macroblock ``(x, y)`` with ``lock_valid`` and waits for
``lock_ready``. The lock handshake also releases the client's previous lock. While
locked, the search client may read strips ``x - 4`` to ``x + 4`` and the refine client
strips ``x - 5`` to ``x + 5``. A read names the leftmost of three strips (``col``) and a
picture row (``row``, chroma rows when ``chroma`` is set), and the 48 bytes return
``WinRdLatency`` cycles later, leftmost first. A chroma read returns 24 Cb/Cr pairs.
Reads have no backpressure.

A read must also stay inside the strip rows of the locked macroblock row. The refine
stage loads 22 luma rows for a 16-row partition, starting three rows above the integer
part of the vector, so a search vector of -32 samples starts at row ``16y - 35``. A skip
vector goes down to -131 quarter samples, whose integer part is -33. The skip pass uses
the region only from its second row on, so we start the skip load there and it never
reads above the strip.

The fetch gives a strip a slot only when the slot is empty or holds a complete strip
that no held lock, lock request or lookahead strip covers, so a strip is never replaced
while a client may read it. It then sends the luma and chroma read commands of the strip,
and the strip is released to the clients when the last beat of its chroma command
arrives. Read commands wait in a 16-entry tracking queue, so the release comes at most
``3 + 2 (A + B) + 16 B`` cycles after the slot is picked, where the DMA accepts a command
within ``A`` cycles and ends the oldest command within ``B`` cycles of the one before it.
A picture start empties the window first. With ``A`` and ``B`` of 2 the bound is 43
cycles.

``kul_refwin`` asserts ``win_stall_o`` in every cycle in which a lock request of either
client waits for ``lock_ready``. A register can count these cycles to show how long the
window holds back the search and refine stages.

DMA clients
-----------

A DMA command names a 16-byte aligned address and ``len + 1`` beats. Read data returns
in command order for each client with ``data_last`` on the final beat of a command and
``data_err`` on every beat of a burst that had an error response. A write client sends a
command and then its beats in order, and receives one response for each command after
every burst of it has its write response. ``kul_dma`` splits commands into INCR bursts of
at most 16 beats that never cross a 4 KB boundary.

Intra-only build
----------------

``kul_enc_intra_top`` reuses ``kul_regs``, ``kul_mb_ctrl``, ``kul_rc``, ``kul_ipe``,
``kul_rec``, ``kul_ec`` and ``kul_nal`` with ``IntraCfg``, whose ``intra_only`` field
changes four things. ``kul_mb_ctrl`` starts a slice at every row and never waits on the
interlock, because upper neighbours always lie in an earlier slice. ``kul_ec`` closes a
row's slice as soon as its last macroblock is coded, and the slice-end item of ``kul_nal``
closes the slice's packet at once, so a slice never waits for the next row to arrive.
``kul_nal_out`` instantiates ``kul_nal_stream`` in place of the ring writer, and
``kul_nal`` accepts every item as it is written. The intra build has no slice limit,
and the stream writer drops all bytes after a stop, so nothing has to be taken back. A
macroblock's bytes then leave while the macroblock is still being coded, instead of
waiting in the item queue for its check while a slow sink stands idle.

``kul_stream_in`` writes the pixel lines into a line buffer of two macroblock rows
(192 KB at 4096 wide), so row ``r`` is coded while row ``r + 1`` arrives, and answers
every issued token with the 28 beats that ``kul_fetch`` would give, with the last column
and line replicated. Its upper-row beats are zero. The line buffer is split by lines
into banks of ``kul_ram_1r1w`` of at most 1,024 words, which gives twelve banks of four
lines and 16 macros each at 4096 wide. Each bank has its own register for the read
address, because a single address net to all 192 macros would not close in a layout.
The copies are loaded with the address of the next read step, so a read takes no extra
cycle. ``tready`` comes from flops and a one-beat skid register. ``kul_stream_pass``
stands in for ``kul_fme`` on I pictures: it buffers two macroblocks and hands ``kul_rec``
the source beats and a result without an inter candidate. Each kept beat is registered
first, and its RAM is written from a copy of that register taken on the falling clock
edge. The RAM macros need about 50 ps of hold after their clock, which an input or a
rising-edge flop could give only with a delay buffer on every data bit, while the half
cycle gives it with room to spare. The register is also the head while the prefetch
queue in front of the RAM is empty, so the ports see exactly the timing of a plain
48-entry FIFO. ``kul_nal_stream`` cuts the
byte stream into NAL units at each start code, at every slice end and at every flush,
four bytes a beat.

A stop empties the line buffer of ``kul_stream_in``. On the first cycle of ``stopped_i``
it clears both slots, the reader's slot and the skid register, drops the beat taken in
that cycle and then holds ``tready`` low until RESUME, after which it seeks the next
``tuser``. An abort while ``kul_mb_ctrl`` is idle and not halted stops nothing, so it
would leave the line buffer as it was. ``kul_mb_ctrl`` therefore passes such an abort on
as ``idle_abort_o``, a cycle later so that it lands where a stop would, and it reaches
``flush_i`` of ``kul_stream_in``. The flush clears the same state as a stop but goes
straight to seeking the next ``tuser``, because no RESUME will follow. We take idle from
the ``StIdle`` state alone. An abort from ``StSetup`` to ``StRun`` stops the picture, and
one in ``StStop`` or ``StDiscard`` comes while a stop is already ending it, so both take
the stop path. An abort in ``StDone`` stops the encoder too, although the picture is
coded and its record waits for the push. It raises ``stopped_o`` like any stop, so the
stream input drops what it holds, while the record keeps status 0 (``cut_short_q`` is set
only by a stop before ``StDone``). ``kul_nal``, ``kul_dbf`` and ``kul_fetch`` have
finished the picture by then and ignore the late stop. The frame encoder leaves
``idle_abort_o`` open.


Integer search stage
--------------------

``kul_ime_sad`` holds the last 16 window rows in a shift array ``L + 15`` pixels wide,
where ``L`` is the lane count, ``ime_candidates`` of the configuration. Every cycle one
window row moves in, and the ``L`` instances of ``kul_ime_lane`` sum the nine partition
SADs of ``L`` horizontally adjacent candidates. The 128 candidate columns form four bands
of 32, the columns that one read of three strips covers, and each band is searched in
``32 / L`` passes. A pass streams 79 window rows. The first 15 fill the array and each of
the other 64 completes one candidate row, from ``dy = -32`` to ``dy = 31``. Pass ``p`` of
a band keeps bytes ``p L`` to ``p L + L + 14`` of the 48 that each read returns.

With an immediate lock and no backpressure, a macroblock takes ``316 * 32 / L`` window
rows plus 5 cycles: the lock, three cycles in which the last reads return, and one
cycle back in idle.

====================  ===========  ===========  ============================
Configuration         Lanes        Window rows  Cycles a macroblock
====================  ===========  ===========  ============================
``EncCfg``            32           316          321
``EncSmallCfg``       4            2528         2533
====================  ===========  ===========  ============================

The unit testbench measures the first figure (``make unit U=kul_ime``) against the stage
budget of 330 and the second one (``make unit U=kul_ime_small``) against 330 times the
pass count. With fewer lanes the stages behind the search simply wait on its output
handshake, and the fetch waits on its input. The reduced configuration exists for the
netlist checks, so its rate is not a target.

The running minimum compares keys of cost, ``|dx| + |dy|``, ``dy`` and ``dx``. No two
candidates share a key, so the minimum does not depend on the order in which the
candidates arrive, and a search with fewer lanes picks exactly the vectors and costs of
the 32-lane search, ties included. The minimum tree keeps its three stages at every lane
count (32 to 8 to 2 to 1 at 32 lanes, 4 to 1 in its first stage at 4 lanes), so the
pipeline depth, and with it the overlap of one macroblock's drain with the next one's
feed, does not change.


Intra estimation stage
----------------------

``kul_ipe`` captures the 28 beats of a macroblock and then issues two 4x4 jobs a cycle,
one to each pair of prediction front end (``kul_ipe_pred``, three stages) and SATD engine
(``kul_ipe_satd``, three stages). ``kul_ipe_decide`` takes the two results of a cycle and
keeps the cheapest mode of each block. The next macroblock is captured only after the
result has been queued, so a macroblock takes:

===================================================================  ======
Step                                                                 Cycles
===================================================================  ======
Capture, one beat a cycle                                            28
Intra4x4, 16 blocks of nine modes in five pairs                      80
Intra8x8, 4 blocks of nine modes, four 4x4 blocks each in two pairs  72
Intra16x16, 4 modes of sixteen 4x4 blocks in eight pairs             32
Chroma, 4 modes of eight 4x4 blocks in four pairs                    16
Drain: prediction 3, SATD 3, cost step 1, decision step 1            8
Result into the queue                                                1
Total                                                                237
===================================================================  ======

The unit testbench (``make unit U=kul_ipe`` at b65083c) reports 237 to 245 cycles a
macroblock, the higher figures in the runs with gaps between input beats and a slow
consumer. Its run with a consumer that takes nothing for 2,000 cycles is not counted.

The predicted mode of a 4x4 or 8x8 block depends on the modes chosen for the blocks
before it, and the first pair of a block reaches the decision in the cycle after the
last pair of the block before. The decision therefore works in two steps. The cost step
sums the SATD of the pair (for Intra8x8, Intra16x16 and chroma it adds the running sum
of the mode's earlier 4x4 blocks) and registers each cost twice, once with the penalty
``lambda`` and once with ``4 * lambda``. The decision step finds the predicted mode from
the modes already chosen, picks one of the two costs of each engine, and updates the
running minimum of the block. Its three comparisons run side by side: engine 0 against
the kept cost, engine 1 against the kept cost, and engine 1 against engine 0. For
example, with ``lambda = 5`` and a SATD of 100 for mode 1, the cost step registers 105
and 120, and the decision step uses 105 if the predicted mode is 1. A block's cost
enters ``J_I4`` or ``J_I8`` a cycle after the block is decided, and both sums start at
``6 * lambda``, so the costs leave the part from registers.


Reconstruction stage
--------------------

``kul_rec_in`` collects the refine beats and the intra estimate of a macroblock while
``kul_rec_seq`` works on the one before it. The sequencer takes a macroblock only when
all of its beats, its estimate and its mode decision are in, and then runs it alone
through the transform engine. So the 72 beats of a P macroblock arrive beside the
schedule of its predecessor (73 cycles at one beat a cycle) and never lengthen it.

The intra candidate (the intra type of lowest cost and ``J_intra``) is registered one
cycle after the estimate arrives. On a P picture the mode decision notice waits for it
and for the first beat, whichever comes later, and the macroblock is taken only after
its notice. An I picture or a forced macroblock does not depend on the intra cost, so
its notice leaves the cycle after the first beat.

A forced macroblock with a skip candidate is the exception. Whether it is coded as P_Skip
depends on the final record of its left neighbour, which can still be in the sequencer
when its first beat arrives. We therefore take it without a notice, and ``kul_rec_in``
sends the notice in the cycle after ``StForceSkip``, which compares the candidate with
the P_Skip vector from final neighbours five cycles after the take. The notice carries the
skip vector when the two are equal and intra otherwise. ``kul_fme`` keeps only the latest
notice, so ``kul_rec_in`` holds off the first beat of the next macroblock until this one
has left.

The longest schedule is an Intra4x4 macroblock, on I and P pictures alike, because each
4x4 block is predicted from the reconstruction of the blocks before it and passes the
seven-stage engine alone. Counted from the take cycle, with the engine stages of
``kul_rec_xform`` and the DC unit of ``kul_rec_dc``:

==========================================================  ======
Step                                                        Cycles
==========================================================  ======
Take, upper and upper-right row store reads, decision       5
Sixteen 4x4 blocks: select, predict, issue, seven stages    160
Chroma prediction                                           10
Chroma DC pass, one block a cycle                           8
Chroma DC Hadamard, quantization and scaling                24
Chroma AC pass                                              8
Engine drain                                                8
Bit count for the I_PCM decision                            5
Record write                                                27
Commit                                                      1
Total, take to the next possible take                       256
==========================================================  ======

Every Intra4x4 and Intra8x8 block spends three cycles in front of the engine. In
``StBlockPred`` the upper, upper-right, left and corner samples of the block are taken
from the reconstruction and the neighbour entries, with the upper-right substitution.
The samples of an 8x8 block then pass the reference filter, and ``kul_rec_nbr``
registers the samples with their availability and the block's mode and position. In
``StBlockStore`` the predictors work from that register and ``kul_rec_pix`` stores the
prediction at the registered position. ``StBlockIssue`` issues the block. The
selection, the filter and the prediction together do not fit in one cycle. The filter
sits on the selection side of the register because the DC sum and the mode select of
the 8x8 predictor take most of the next cycle, while the selection leaves room for it.

The chroma DC step waits 4 cycles for the three forward stages of the last DC block to
drain, starts the DC unit, and takes 8 cycles each to quantize and to scale the eight
DC coefficients, plus a cycle each to register the forward and the inverse Hadamard
(so that neither adder tree lies in front of the quantizer or the scaling lane) and a
cycle for the done pulse. The next macroblock can be taken in the cycle in which the final record is published.

The bit count needs the residual size, which ``kul_rec_bits`` measures while the levels
leave the quantizer. Every block passes a CAVLC length pipeline (``kul_cavlc_len``) that
takes a block every cycle and gives its length five cycles later, in time for the count
step. The first stage scans the block. The second works out the levelCode of every level
and, for each of the seven suffixLength values, whether the level raises suffixLength,
together with the lengths of coeff_token, total_zeros and run_before. The third walks
suffixLength through the levels and picks each level's code length for the suffixLength
it meets, and the last two sum the lengths. The walk keeps suffixLength as a thermometer
code, so a level costs it one gate and no stage chains a length computation behind
another. For example, suffixLength 2 is ``000011``, and a level of magnitude 7 (above 6)
turns it into ``000111``. The header fields are measured from the frozen record.

An Intra8x8 macroblock needs 100 cycles for its luma blocks (select, predict and issue,
then 22 cycles in the engine for each 8x8 block) and an Intra16x16 macroblock 88. An
inter macroblock spends 16 cycles feeding the transform size check and waits 6 more for
its result. Its luma blocks then take 16 cycles as 4x4 blocks, or 68 cycles as 8x8
blocks until the chroma DC pass may start. These luma figures are counted from the RTL,
and every one of them leaves the macroblock below the Intra4x4 bound. The bound assumes
that the next macroblock's inputs and a free output buffer slot are waiting. The unit
testbench (``make unit U=kul_rec``) measures the same interval on every macroblock of its
runs, I and P pictures with intra candidates, and reports 256 cycles at most.

Transform engines
~~~~~~~~~~~~~~~~~

``kul_rec_xform`` takes a 4x4 block every cycle, because the Intra16x16, inter 4x4 and
chroma passes issue one block a cycle without waiting. Its 4x4 transforms and its 16
quantizer and 16 dequantizer lanes are therefore sized for a 4x4 block a cycle. An 8x8
block comes far less often (four per macroblock at most), so its four one-dimensional
passes share two forward and two inverse 8-point lines and take two rows or columns a
cycle. An 8x8 block moves through the engine as follows, counted from its issue cycle:

=======  ==================================================================
Cycles   Work
=======  ==================================================================
1-4      Forward rows of the issued residuals into ``row_q``
5-8      Forward columns of ``row_q`` into the quantizer register
9-12     Quantizer, one interleaved 4x4 block of the 8x8 scan a cycle
10-13    Levels out, dequantized coefficients into ``s5_deq_q``
14-17    Inverse rows of ``s5_deq_q`` into ``s6_deq_q``
18-21    Inverse columns of ``s6_deq_q``, rounded into the residual register
22       Residuals valid
=======  ==================================================================

Only one 8x8 block is in the engine at a time. ``in_ready_o`` is low from the issue of an
8x8 block until its inverse row pass takes its last pair of rows (cycle 17). A block
issued in that cycle reaches ``s5_deq_q``, ``s6_deq_q`` and the residual register just
after the 8x8 block has left each of them, so levels and residuals stay in issue order.
The ready does not depend on the kind of the waiting block, which lets an issuer test
it before choosing what to issue. It comes from a flop, driven by a count that is loaded
with 16 when an 8x8 block is issued, because the issuer turns the ready into the valid
that enables every input register of the engine. Two 8x8 blocks can follow each other
every 17 cycles.

``kul_rec_tsize`` sees each 8x8 luma residual block for four cycles, which
``kul_rec_seq`` gives it by counting the block index in ``count_q[1:0]`` and the step in
``count_q[3:2]``. Each step transforms columns ``2s`` and ``2s + 1``. Their rows of the
Sylvester matrix differ only in the sign of the odd inputs, so each row of the block
needs one signed sum of its even inputs and one of its odd inputs. The two 4x4 columns
of a step lie in one half of the block and are found the same way from four inputs. The
magnitudes of a step are summed per 8x8 block and per 4x4 quadrant, and the rounding of
``SA8D`` and ``SATD4`` is applied to each block's and each quadrant's own sum. The
decision is ready 21 cycles after the first step.

The arithmetic of each engine, against what the schedule uses:

=============================  ===========================  ======================================
Operator                       Held                         Used
=============================  ===========================  ======================================
4x4 forward, 4-point lines     8                            8 every cycle of a pass
Quantizer lanes (20x15 bits)   16                           16 every cycle of a pass
Dequantizer lanes (16x6 bits)  16                           16 every cycle of a pass
4x4 inverse, 4-point lines     8                            8 every cycle of a pass
8x8 forward, 8-point lines     2                            2 in 8 of every 17 cycles
8x8 inverse, 8-point lines     2                            2 in 8 of every 17 cycles
Residual rounding adders       16                           16 for a 4x4 block or 8x8 column pair
Size check, 8-point Hadamards  2 (and 8 row sums)           every step, 16 steps a macroblock
Size check, 4-point Hadamards  4 (and 8 row sums)           every step, 16 steps a macroblock
Size check, magnitude adders   32 magnitudes, 3 sum trees   every step, 16 steps a macroblock
=============================  ===========================  ======================================

The quantizer and dequantizer lanes are left at 16. Eight lanes would take two cycles
for every 4x4 block, which adds 32 cycles to an Intra4x4 macroblock (288 of the 330) and
48 to an Intra16x16 macroblock. It would also need every pass of ``kul_rec_issue`` and
``kul_rec_seq`` to wait on ``in_ready_o``, which the luma DC and AC passes and the chroma
AC pass do not do.

Budgets
-------

============================================  =============
Item                                          Figure
============================================  =============
Cycles per macroblock at 3840x2160, 30 fps    395
Average cycles per macroblock, 720p P         at most 370
Design budget of every stage                  330
Search stage, 32 lanes                        321
Coder, largest non-I_PCM macroblock           about 230
Reconstruction, Intra4x4 macroblock (bound)   256
Intra estimation, one macroblock              237
============================================  =============
