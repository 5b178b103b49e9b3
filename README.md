# Kullu-AVC

Kullu-AVC is an H.264 High-profile CAVLC video encoder for 4:2:0 8-bit video, written in
SystemVerilog. The frame encoder `kul_enc_top` codes I and P pictures from NV12 frames in
memory into an Annex B byte stream, with full-search quarter-sample motion estimation over
±64 by ±32, the 4x4 and 8x8 transforms, the deblocking filter and CBR rate control. It is
one macroblock pipeline on a single clock, with a 128-bit AXI4 master for memory and APB
for control. The intra-only build `kul_enc_intra_top` takes pixels on AXI4-Stream, codes
every picture as an IDR picture with one slice per macroblock row and sends the byte
stream on AXI4-Stream, with no frame memory.

```
            APB                                                    AXI4 (128-bit)
             |                                                          ^
         kul_regs --> kul_mb_ctrl --> kul_fetch --+--> kul_ime --> kul_fme --+--> kul_rec --+--> kul_ec --> kul_nal --+
             ^            |   ^                   +--> kul_ipe -------------+               +--> kul_dbf ----------+  |
             |          kul_rc <----- commits ---------------------------------------------------------------+    |  |
             |                                    kul_refwin (reference window) feeds kul_ime and kul_fme       |  |
             +-- done records, ring pointer       kul_dma: source, reference, reconstruction, bitstream <-------+--+
```

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with the file lists `kul_enc.f` (frame encoder) and `kul_enc_intra.f` (intra-only build) |
| `dv/` | C reference model (`model/`), testbenches of both builds (`tb/`, `tb_intra/`), unit testbenches (`unit/`), test list and cases (`tests/`), netlist testbenches (`gate/`), cover points (`cover/`) and the planted-fault table (`mutants/`) |
| `formal/` | SymbiYosys proofs |
| `doc/` | Interface specification, encoder specification, design, design review and verification plan |
| `syn/` | Synthesis and layout setup for ASAP7, with the synthesis, layout and netlist-check results in `syn/README.rst` |
| `sw/` | Register header `kul_regs.h` |
| `scripts/` | Lint, elaboration, test, proof, mutant, coverage and synthesis scripts |

## Features

These work and are tested at the top level against the reference model and ffmpeg's
decoder:

- I (IDR) and P pictures, 16 to 4096 by 16 to 2304 pixels, with cropping of sizes that
  are not multiples of 16 (1920x1080 is coded as 1088 rows)
- Full integer search over -64..+63 by -32..+31 with 32 candidates a cycle, partitions
  16x16, 16x8, 8x16 and 8x8, half- and quarter-sample refinement with SATD costs, the
  P_Skip candidate and the P_Skip conversion against final neighbours
- Intra4x4, Intra8x8 and Intra16x16 with the four chroma modes, estimated on source pixels
  on every picture
- Intra macroblocks in P pictures: every macroblock of a P picture takes the cheapest of
  the P_Skip candidate, the refined inter mode and the intra estimate, and an intra
  macroblock is predicted from its reconstructed neighbours, inter ones included
- The 4x4 and 8x8 transforms, the DC transforms, dead-zone quantization and reconstruction
  exact to the standard at every QP from 0 to 51, and the I_PCM fallback
- The deblocking filter with its offsets, or disabled
- CAVLC with the High-profile level escapes, Exp-Golomb macroblock syntax, SPS, PPS,
  slice headers, emulation prevention and the Annex B byte stream into a ring buffer
- The slice size limit (SLICE_MAX), which ends a slice at the last macroblock that fits
  and codes the next one again as the first of a new slice
- Rate control with the CPB model carried across the IDR pictures of a sequence,
  buffering-period and picture-timing SEI, filler at sixteen bytes a cycle, and the
  underflow guard, which forces the cheapest coding of the rest of a picture once its bit
  reserve is reached, with IDR commands refused when the CPB is too small for a forced
  picture
- Abort and AXI error handling: macroblocks in flight are dropped by epoch, the open slice
  is closed after the last committed macroblock and the done record is written
- APB registers with the command and done queues, interrupts, the ring pointers, the
  SLICE_DONE interrupt with SLICE_END_PTR and SLICE_COUNT, the ring-level interrupt with
  RING_THRESHOLD, and stall counters for source rows, ring space and the reference window
- An AXI4 master with 32 read and 8 write bursts in flight, and the source row count with
  its picture tag
- The intra-only build, with row slices, the stream input with its two-row line buffer,
  the stream output with `tlast` on every NAL unit, and an abort that ends the open
  output packet and the stopped picture

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Icarus, gcc,
ffmpeg (Debian's `ffmpeg` package for the decoder and the lavfi test sources) and the
OpenROAD flow scripts in `$FLOW_HOME`. `ccache` is used for the testbench builds when it
is installed.

The test command is `make ci`. It runs the work of `make lint`, `make elab`, `make test`,
`make formal` and the planted faults of the units whose own tests pass as one pool of
`nproc` jobs, with the testbenches built with the coverage counters, then the coverage
report, and ends with a line `N passed, N failed`. Cases that repeat a CI measurement on
further rates, longer runs or larger pictures are marked `regress` in
`dv/tests/tests.list` and run only in `make regress`, which also runs the netlist checks
before a release. `doc/verification.rst` lists the cases that moved there and the CI case
that covers the same ground.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build and checks for latches, loops and driver faults |
| `make test` | Every entry of `dv/tests/tests.list` not marked `regress`, in parallel |
| `make ci` | The test command above |
| `make regress` | `make ci` with the `regress` cases and the netlist checks |
| `make unit U=kul_dma` | One unit testbench |
| `make top`, `make top_intra` | The testbench binaries of the two builds |
| `make model` | The reference model's command-line encoder |
| `make formal` | The SymbiYosys proofs |
| `make mutants` | The planted-fault table, each fault on a copy of the RTL |
| `make coverage` | Line, branch and cover-point report of the last `make ci`, `make regress` or `make test COVERAGE=1` |
| `make synth` | Synthesis and timing on ASAP7 (`make synth U=<unit>` for one unit) |
| `make pnr U=<unit>` | Layout of one unit with the OpenROAD flow |
| `make gate` | Netlist checks of both builds at the reduced configuration |

## Measured results

Targets are those of the requirements, and the stage budgets (330 cycles) and the 720p
figure (370) are those of the design specification. Every figure is from the fixed seeds of the test
list. A commit is given where the run recorded one, and the `make ci` rows are from one
`.ci/run` of 8cbd41d. The cycle figures give the worst
picture and the average, and the rate figures give the two 30-picture windows of a
60-picture run. A rate marked "model" is measured on the reference model's stream of the
case, which the top-level stream must equal byte for byte. The `make regress` rows come
from single runs of their cases with `scripts/run_case.sh`, not from one whole run.

| Figure | Target | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| Cycles per macroblock, 1280x720 P pictures, full search, 200-cycle read latency (`p720_fixed_qp`) | at most 370 | 331.2 and 331.2 | `make ci` | 8cbd41d |
| The same, P picture after a scene cut, 3,590 of 3,600 macroblocks intra (`p_intra_cut_720p`) | at most 370 | 331.2 and 331.2 | `make ci` | 8cbd41d |
| The same, two more P pictures of the new scene (`p_intra_cut_720p_perf`) | at most 370 | 331.2 and 331.2 | `make regress` | d98b007 |
| The same at 100 Mbit/s (`p720_perf`) | at most 370 | 337.6 and 337.5 | `make regress` | d98b007 |
| The same, vectors at the search limits, backpressure on every AXI channel (`p720_pan_limits`) | at most 370 | 332.0 and 332.0 | `make regress` | d98b007 |
| The same at 1 Mbit/s with backpressure (`p720_1mbps`) | at most 370 | 332.0 and 332.0 | `make regress` | d98b007 |
| Cycles per macroblock, 1920x1080 P picture (`hd_1080`) | | 328.1 | `make regress` | d98b007 |
| CBR rate, 176x144 at 1 Mbit/s (`rc_1mbps`) | within 3% | +0.35% and +0.11% | `make ci` | 8cbd41d |
| The same, `static_1mbps`, `rc_20mbps`, `rc_100mbps` and `rc_61440_pan` (model) | within 3% | 0.00% and 0.00% each | `make regress` | |
| The same, `rc_61440_cut` (model) | within 3% | 0.00% and +0.09% | `make regress` | |
| The same, `rc_306048_pan` (model) | within 3% | +0.71% and +0.27% | `make regress` | |
| The same, `rc_306048_cut` | within 3% | +1.36% and -0.48% | `make regress` | |
| The same, 3,072 bit/s (`rc_3072_pan` and `rc_3072_cut`, model) | within 3% | +133.85% and +95.31%, missed | `make regress` | |
| CBR rate, 3840x2160 pan at 100, 20 and 1 Mbit/s (model) | within 3% | +0.94% and -0.40%, +0.90% and +0.05%, 0.00% and 0.00% | `make regress` (`model uhd`) | 81e325c |
| The same pan cut at picture 20 to a zooming fractal (model) | within 3% | +0.55% and +0.32%, +0.52% and +0.14%, 0.00% and 0.00% | `make regress` (`model uhd`) | 81e325c, 8d34d09, 4105b57 |
| CBR rate, intra-only build at 733,312 bit/s and 122,880 bit/s (`intra_rc_733k`, `intra_rc_122k`, model) | within 3% | +0.71% and +0.31%, 0.00% and +0.55% | `make regress` | |
| Average cycles per macroblock, 176x144 with rate control (`rc_1mbps`) | | 369.1 | `make ci` | 8cbd41d |
| The same, `static_1mbps`, `rc_20mbps` (filler included), `rc_61440_pan`, `rc_306048_pan` | | 370.9, 439.3, 367.7, 368.4 | `make regress` | d98b007 |
| Intra-only latency, row's last input beat to its slice's last byte, 176x144 (`intra_rc_low`, `intra_rc_high`) | at most 8,690 | 5,591 and 5,333 | `make ci` | 8cbd41d |
| The same over 60 pictures (`intra_rc_733k`, `intra_rc_122k`) | at most 8,690 | 5,689 and 4,540 | `make regress` | d98b007 |
| The same, sink ready in 25% of cycles, the specified bound, at 32x48, 48x48 and 176x144 (`intra_latency_*_sink25`) | 1,580, 2,370 and 8,690 | 837, 1,178 and 4,348 | `make ci` | 8cbd41d |
| The same, sink ready in 30% and 50% of cycles (`intra_latency_*_sink30`, `_sink50`) | 1,580, 2,370 and 8,690 | 760 and 740, 1,056 and 1,013, 3,811 and 3,811 | `make ci` | 8cbd41d |
| The same, sink ready in 2% of cycles (`intra_latency_*_sink2`, known) | | 7,251, 10,152 and 119,872 | `make ci` | 8cbd41d |
| The same, 32x48 at fixed QP 22, sink ready in 30% of cycles (`intra_width2_slow`, known) | 1,580 | 1,624, missed | `make ci` | 8cbd41d |
| Slice restart cost, 176x144, SLICE_MAX 640 and 700 (`slice_640`, `slice_700`) | | about 2,500 to 3,200 cycles | `make test` | |
| Slice restart cost, 1280x720, SLICE_MAX 1500 (`slice_720p_1500`) | | at most 3,350 cycles (P picture), 1,680 (I picture) | `make regress` | d98b007 |
| Integer search, cycles per macroblock, 32 lanes | 330 | 321 | `make unit U=kul_ime` | 080a463 |
| The same with the 4 lanes of the reduced configuration | | 2,533 | `make unit U=kul_ime_small` | 080a463 |
| Refinement, cycles per macroblock (16x16 to 8x8) | 330 | 242 to 317 | `make unit U=kul_fme` | 475212d |
| Reconstruction, cycles per macroblock (worst) | 330 | 256 | `make unit U=kul_rec` | e0068ed |
| Intra estimation, cycles per macroblock | 330 | 237 to 245 | `make unit U=kul_ipe` | b65083c |
| Deblocking, cycles per macroblock | 330 | 103 to 123 | `make unit U=kul_dbf` | |
| Coder, densest macroblock (384 coefficients) | about 230 | 229 | `make unit U=kul_ec` | |
| Read bursts in flight at 200 cycles of latency | at least 32 | 32 | `make unit U=kul_dma` | |
| CI run with coverage, eight cores, `.ci/run` on a clean clone | half an hour | 24.6 minutes in the test pool (1,477 s), 593 passed, 0 failed (the four known intra-only latency cases apart); 11,173 CPU-seconds: planted faults 4,216, cases 2,268 (and 154 with the stage monitor), testbench builds 1,845, unit entries 1,699, proofs 642, elaboration 158, initial-value entries 103, model 50, lint 31, coverage 6 | `make ci` | 8cbd41d |
| The same on two cores (`taskset -c 0,1`), other cores idle, at an earlier commit | 120 minutes at most | 100.0 minutes (6,001 s for `.ci/run`, 5,997 s in the test pool), 557 passed, 0 failed; 11,822 CPU-seconds: planted faults 4,380, cases 2,616, testbench builds 2,011, unit entries 1,908, proofs 646, elaboration 158, model 56, lint 42, coverage 5 | `make ci` | 1451b75 |
| Proofs | all pass | 43 of 43 entries pass | `make formal` (in `make ci`) | 8cbd41d |
| Planted faults | killed or proved equivalent, at most two waived | 64 rows: 50 killed, 12 proved equivalent, 2 waived | `make mutants` (in `make ci`) | 8cbd41d |
| Coverage of the whole RTL | 90% of lines and branches, every cover point | 98.9% of 7,356 lines, 96.7% of 3,014 branches, 105 of 105 cover points | `make ci` | 8cbd41d |
| Worst setup slack after buffering, slow corner, of `kul_rec` (by parts) | no negative slack | +15.2 ps, inside `kul_rec_xform` | `make synth U=kul_rec` | 2b8da56 |
| The same, `kul_ime` (by parts), `kul_ipe` and `kul_fme` (linked) | no negative slack | +321.9, +680.1 and +603.1 ps | `make synth U=<unit>` | 87cdca3, b65083c, 475212d |
| The same, every other unit and part timed | no negative slack | all positive, the smallest `kul_rec_nbr` (+18.7 ps); rows at several commits, see `syn/README.rst` | `make synth U=<unit>` | see `syn/README.rst` |
| The same, both tops | no negative slack | not timed | `make synth` | |
| Layouts, every net routed, no DRC violation, setup and hold at both corners | no negative slack | `kul_mb_ctrl`, `kul_stream_pass`, `kul_regs` and the parts `kul_fme_address`, `kul_rec_mvp`, `kul_ipe_decide` and `kul_ipe_satd` pass; the other units and parts have no layout | `make pnr U=<unit>` | 37bc0e1, 074ea38, 87cdca3, b65083c |
| Netlists from unknown state, control outputs after reset, both builds | all known | pass | `make gate` | netlists of 669997d, checks of 442903a |
| Intra-only netlist, case `intra_gate` | passes | pass | `make gate` | netlist of 669997d, checks of 442903a |
| Frame encoder netlist (1,400,051 cells), case `width2_short` | passes | pass | `make gate` | netlist of 669997d, checks of 5e1c249 |

The verification plan (`doc/verification.rst`) has the coverage per unit and the outcome
of every planted fault, and `syn/README.rst` has the synthesis of every unit, the layouts
and the netlist checks.

## Known issues

- The two-core time of `.ci/run` was last measured at 1451b75 (6,001 s for 11,822 CPU-seconds); the eight-core run of 8cbd41d took 11,173 CPU-seconds, which puts two cores near 95 minutes, not measured.
- `rc_3072_pan` and `rc_3072_cut` miss the 3% window, because at 3,072 bit/s the smallest P access unit (200 bits) exceeds the 102 bits a picture and the CPB underflows from picture 26.
- At 61,440 bit/s with a CPB of one second or less the underflow guard forces about 95% of the macroblocks, because eight macroblocks in flight at 3,300 bits each exceed two thirds of the fullness.
- `intra_width2_slow` misses the intra-only latency by 44 cycles, because a picture starts only once the previous one has been written and reported, which `kul_nal` alone cannot change.
- The `intra_latency_*_sink2` cases miss the latency with a sink below the specified bound, because rate control lets the first pictures through at several times the average and such a sink drains a picture only within the CPB delay.
- Neither top has been timed after two attempts, because mapping the frame encoder's own logic and timing it by parts takes about two hours on a shared machine and did not fit; the units are timed alone.
- The timing table mixes commits: `kul_rec` is timed at 2b8da56, `kul_ime` and `kul_ipe` by parts at 87cdca3, and `kul_dma`, `kul_fetch`, `kul_refwin`, `kul_nal`, `kul_nal_stream`, `kul_dbf`, `kul_stream_in`, `kul_stream_pass` and the parts of `kul_fme` at older commits, several of whose RTL has changed since; `kul_fme_region` and `kul_fme_address` have not been timed alone.
- The thinnest margins after buffering are `kul_rec_xform` (+15.2 ps, a buffer chain on the high-fanout step select of its inverse 8x8 pass) and `kul_rec_nbr` (+18.7 ps), which a layout may not hold.
- Nine units (`kul_fetch`, `kul_rc`, `kul_ec`, `kul_ime_lane`, `kul_dma`, `kul_stream_in`, `kul_nal`, `kul_refwin`, `kul_dbf`) and the parts of 24,000 cells and more have no layout, because detailed routing needs some hours and more than 5 GB each on a machine of their own; `kul_rec_dc` and `kul_rec_tsize` reached detailed routing with positive slack after global routing.
- `kul_nal_stream` has no layout after two attempts: the router clears its M2 end-of-line violations at the pins of its many multi-input cells slowly (best 1,024 violations in the third pass, +653.7 / +40.2 ps after global routing).
- Five parts (`kul_fme_search`, `kul_rec_xform`, `kul_rec_pix`, `kul_fme_out`, `kul_rec_result`) and `kul_ime` at the reduced configuration are above 60,000 cells, take no size parameter and have no layout.
- The netlist checks ran on netlists of 669997d, before the timing fixes of `kul_ipe_decide`, `kul_fme` and `kul_rec`, and `make gate` was not run whole in one go; the frame encoder's netlist case is `width2_short` (an I and a P picture at 32x32), because `width2` would take about 2.5 hours at 5.7 cycles a second, and its done records were checked by the testbench but not yet against the model.
- The `kul_refwin` release bound (43 cycles) is proved only at 4 slots for a DMA that takes a command within 2 cycles and ends each within 2 cycles of the one before, and the testbench checks a looser bound (3,491 cycles, waits of 16 and 192 cycles) but skips the fetches during which its memory was slower still (44 of 331 on seed 1).
- The `kul_dma` read path is proved for routing and order only, and its command-level checks are bounded at 12 cycles.
- The 15 faults placed by hand outside the planted-fault table are not run again.
- Planted faults M36 and M38 are waived and not proved, because the values they plant are overwritten before any read, which was checked by reading the RTL.
- The unit testbenches were written by the units' designers, with expected values from the model over DPI-C or from the standard (apart from `kul_fifo` and the older `kul_regs` tests), so only the model and the top-level cases were written without the RTL.
- Many slices cannot come near the smallest CPB that an IDR command accepts, because the underflow guard also reserves the macroblocks in flight and the slice allowance and so forces from the first macroblock there; `slice_rc_many_slices` covers many slices at the guard with a CPB of 1,000,000 bits.
- The `kul_fetch` testbench checks its stall output only in the cycles that its ports decide, so 784 cycles of seed 1 stay unchecked.
- Parameter sets and SEI are written four bytes a cycle, against sixteen for filler.
- On P pictures the mode decision notice of `kul_rec` waits for the intra estimate, so a late estimate delays the next skip candidate, though no case has shown a cycle cost.
