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

The documents in `doc/` describe the block: `interface.rst` (ports, registers, memory
formats, the behaviour software and the integrator see), `encoder.rst` (the coded subset
and every coding decision, exactly enough to reproduce the bitstream), `design.rst` (units,
channels and budgets), `design_review.rst` (review findings and their tests) and
`verification.rst` (the test plan). `sw/kul_regs.h` is the register header.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with `kul_enc.f` listing the frame encoder and `kul_enc_intra.f` the intra-only build |
| `dv/model/` | C reference model, command-line encoder and DPI-C functions |
| `dv/tb/` | Frame encoder testbench and bus-functional models |
| `dv/tb_intra/` | Intra-only build testbench |
| `dv/unit/` | Unit testbenches |
| `dv/tests/` | Test list and test cases |
| `dv/gate/` | Netlist testbenches for Icarus and models of the RAM macros |
| `dv/mutants/` | Planted-fault table (deliberate test bugs), its waivers and the files it draws from |
| `formal/` | SymbiYosys proofs |
| `doc/` | Specification and design documents |
| `syn/` | Synthesis and layout configuration for ASAP7 |
| `sw/` | Register header |
| `scripts/` | Lint, elaboration, test, proof, mutant and synthesis scripts |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, gcc and ffmpeg
(Debian's `ffmpeg` package for the decoder and the lavfi test sources). `ccache` is used
for the testbench builds when it is installed.

The test command is `make ci`. It runs the work of `make lint`, `make elab`, `make test`,
`make formal` and the mutants of the units whose own tests pass as one pool of `nproc`
jobs, prints each entry's wall and CPU seconds, and ends with a line
`N passed, N failed`. Coverage is not part of it (see "Coverage"), and runs in
`make regress`. Single targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build, and the search lane on its own, and checks for latches, loops and driver faults |
| `make test` | Every test of `dv/tests/tests.list` not marked `regress`, in parallel |
| `make regress` | `make ci`, the cases marked `regress` in the test list, the netlist checks and coverage, before a release |
| `make unit U=kul_dma` | One unit testbench |
| `make top`, `make top_intra` | The testbench binaries of the two builds |
| `make model` | The reference model's command-line encoder |
| `make formal` | The SymbiYosys proofs |
| `make mutants` | The planted-fault table on copies of the RTL |
| `make coverage` | Line, branch and cover-point report of the last `make test COVERAGE=1` or `make regress` run |
| `make synth` | Synthesis and timing on ASAP7 (`make synth U=<unit>` for one unit) |
| `make gate` | Netlist checks of both builds at the reduced configuration, outside CI (see "Netlist checks") |

`make ci` is the run of every landing, and it covers every target of the requirements with
at least one measurement. Cases that repeat a CI measurement on further rates, longer runs
or larger pictures are marked `regress` in `dv/tests/tests.list` and run in `make regress`,
which is the same pool with those cases added. In CI a case of the known-issues list is
stopped after 15 minutes and any other case after 40. An entry `stages CASE` runs a case
again with the stage monitor (`KUL_STAGES=1`), which compares every channel between the
units with the model's stage traces. The stop cases run this way in CI.

| Run | Top-level cases with a stated target |
| --- | --- |
| `make ci` | `p720_fixed_qp` and `p_intra_cut_720p` (cycles per macroblock at 1280x720, the second after a scene cut), `rc_1mbps` (rate window), `intra_rc_low`, `intra_rc_high` and the `intra_latency_*` cases (intra-only latency), and every other case not marked `regress` |
| `make regress` | All of the above, and `p720_perf`, `p720_pan_limits`, `p720_1mbps`, `hd_1080`, `slice_720p_1500`, `static_1mbps`, `rc_20mbps`, `rc_100mbps`, `rc_61440_pan`, `rc_61440_cut`, `rc_306048_pan`, `rc_306048_cut`, `intra_rc_733k`, `intra_rc_122k`, the known cases `rc_3072_pan` and `rc_3072_cut`, the 60-picture model runs at 1920x1080 (`model hd`) and 3840x2160 (`model uhd`), and the netlist checks of `make gate` |

## Features

These work and are tested at the top level against the reference model and ffmpeg's
decoder (see "Measured results" for the runs):

- I (IDR) and P pictures, 16 to 4096 by 16 to 2304 pixels, with cropping of sizes that
  are not multiples of 16 (1920x1080 is coded as 1088 rows)
- Full integer search over -64..+63 by -32..+31 with 32 candidates a cycle, partitions
  16x16, 16x8, 8x16 and 8x8, half- and quarter-sample refinement with SATD costs, the
  P_Skip candidate and the P_Skip conversion against final neighbours
- Intra4x4, Intra8x8 and Intra16x16 with the four chroma modes, estimated on source pixels
  on every picture
- Intra macroblocks in P pictures: every macroblock of a P picture takes the cheapest of
  the P_Skip candidate, the refined inter mode and the intra estimate (with four bits of
  `lambda` for the intra `mb_type` of a P slice), and an intra macroblock is predicted
  from its reconstructed neighbours, inter ones included, exactly as in an I picture
- The 4x4 and 8x8 transforms, the DC transforms, dead-zone quantization and reconstruction
  exact to the standard at every QP from 0 to 51, and the I_PCM fallback
- The deblocking filter with its offsets, or disabled
- CAVLC with the High-profile level escapes, Exp-Golomb macroblock syntax, SPS, PPS,
  slice headers, emulation prevention and the Annex B byte stream into a ring buffer
- The slice size limit (SLICE_MAX): new slices start at issue from the committed size,
  and `kul_nal` checks the exact size of every macroblock, pending `mb_skip_run`
  included, ends the slice at the last checkpoint and codes the macroblock again as the
  first of a new slice
- Rate control with the CPB model, which carries across the IDR pictures of a sequence,
  buffering-period and picture-timing SEI, filler at sixteen bytes a cycle, and the
  underflow guard, which forces the cheapest coding of the rest of a picture once its bit
  reserve is reached, with a header allowance that bounds every slice limit and IDR
  commands refused when the CPB is too small for a forced picture
- Abort and AXI error: macroblocks in flight are dropped by epoch, the open slice is
  closed after the last committed macroblock, and the record is written once the issued
  transactions are done, without waiting for ring space or source rows
- APB registers with the command and done queues, interrupts, the ring pointers (a
  RING_BASE or RING_SIZE write resets both), the SLICE_DONE interrupt with SLICE_END_PTR
  and SLICE_COUNT, the ring-level interrupt with RING_THRESHOLD, and stall counters for
  source rows, ring space and the reference window
- An AXI4 master with 32 read and 8 write bursts in flight, and the source row count with
  its picture tag
- The intra-only build, with row slices, the stream input with its two-row line buffer,
  the stream output with `tlast` on every NAL unit, and an abort that ends the open
  output packet and the stopped picture

## Measured results

Each figure names the make target that measured it, on the fixed seeds of the test list.
Targets are those of the requirements.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Cycles per macroblock, 1280x720 P pictures, full search, 200-cycle read latency, worst picture and average | at most 370 | 331.2 and 331.2 (`p720_fixed_qp`, fixed QP 26); 331.2 and 331.2 (`p_intra_cut_720p`, a P picture after a scene cut with 3,590 of its 3,600 macroblocks intra) | `make test` |
| The same, a scene cut and two more P pictures of the new scene | at most 370 | 331.2 and 331.2 (`p_intra_cut_720p_perf`) | `make regress` |
| Intra macroblocks in the P picture after a scene cut | | 176x144: 79 of 99 (36 Intra4x4, 26 Intra8x8, 17 Intra16x16, every mode present, `p_intra_cut`); 352x288: 336 of 396 (`p_intra_cut_cif`) | `make test` |
| The same, further 720p cases | at most 370 | 337.6 and 337.5 (`p720_perf`, 100 Mbit/s); 332.0 and 332.0 (`p720_pan_limits`, vectors at the search limits, backpressure on every AXI channel); 332.0 and 332.0 (`p720_1mbps`, 1 Mbit/s, backpressure) | `make regress` |
| Cycles per macroblock, 1920x1080 P picture | | 328.1 (`hd_1080`) | `make regress` |
| Average cycles per macroblock, 176x144 P pictures with rate control | | 368.4 (`rc_1mbps`) | `make test` |
| The same, further rates | | 370.9 (`static_1mbps`), 439.3 (`rc_20mbps`, filler included), 367.7 (`rc_61440_pan`), 368.4 (`rc_306048_pan`) | `make regress` |
| Integer search, cycles per macroblock | 330 | 321 | `make unit U=kul_ime` |
| Refinement, cycles per macroblock (16x16 to 8x8) | 330 | 242 to 317 | `make unit U=kul_fme` |
| Reconstruction, cycles per macroblock (worst) | 330 | 256 | `make unit U=kul_rec` |
| Intra estimation, cycles per macroblock (I and P pictures) | 330 | 236 to 246 | `make unit U=kul_ipe` |
| Deblocking, cycles per macroblock | 330 | 103 to 123 | `make unit U=kul_dbf` |
| Coder, densest macroblock (384 coefficients) | about 230 | 229 | `make unit U=kul_ec` |
| Read bursts in flight at 200 cycles of latency | at least 32 | 32 | `make unit U=kul_dma` |
| Proofs | all pass | `nal_stream_prove` (54 CPU-seconds), `nal_stream_cover24` (5), `regs_done_prove` (71), `regs_done_cover24` (33), `refwin_owned_prove` (3), `refwin_written_prove` (97), `refwin_release_prove` (31), `refwin_cover16` (8) and `mutant_m44_prove` (65) pass, each run alone. `nal_hold_prove`, `mb_ctrl_done_prove`, `dma_rd_route4_prove`, `mutant_m16_prove`, `mutant_m17_prove`, `mutant_m31_same_netlist`, `mutant_m34_equiv_netlist` and their cover entries pass, each run alone. The whole `make formal` last ran on 4b5315f, before the M31, M34, `kul_regs` and `kul_refwin` entries and the `kul_nal_stream` lemmas, and every entry passed there but `nal_stream_prove`, then still undecided. Unbounded: `kul_fifo`, `kul_dma_split`, `kul_dma_rd` routing at 4 bursts in flight, `kul_nal_hold`, `kul_mb_ctrl` done records, `kul_regs` with `kul_mb_ctrl` (command to DONE_INFO, status 1 and 3 records included, shipped queue depths), `kul_nal_stream` (one data bit, k-induction at depth 3), `kul_refwin` at 4 slots (slot ownership, no write into a complete slot, and release of a fetched strip within 43 cycles for a DMA that takes a command within 2 cycles and ends each command within 2 cycles of the one before), mutants M16, M17 and M29; bounded at 12 cycles: `kul_dma` per command | `make formal` |
| Planted faults M31 to M43, drawn from the files added since the first draw | each killed or proved equivalent, at most two waived in the whole table | 10 killed (M33 by the new `slice_limit_tail_emulation`), M31 and M34 proved equivalent, M38 waived | `make mutants` (these rows run one at a time) |
| Planted faults M44 to M57, drawn from the files without rows and the files of the `kul_fme` and `kul_nal` splits | each killed or proved equivalent, at most two waived in the whole table | 8 killed (M53 by the intra-only case `intra_width2`), M44, M45, M47, M48, M55 and M56 proved equivalent. M36 of the first draw survives the corrected testbench and is waived |  `make mutants` (each row as `scripts/mutants.sh one`, on 91f527f) and `make formal` |
| CPU seconds of one mutant copy, unit objects in the compiler cache | | `kul_rec`: M01 141 (224 with grouped files, commit 4105b57), M03 165 (349), M47 150, M48 153, M54 70; other units 4 to 96; M53 290, which builds the intra-only testbench | `scripts/mutants.sh one`, two at a time, on 91f527f |
| CPU seconds of the 15 unit testbenches that have rows, one C++ file per generated file | | 1,733 (1,488 with grouped files, commit 4105b57); `kul_rec` 567 (401) | `make unit`, one job each, on 91f527f |
| CBR rate over each 30-picture window, 60 pictures at 176x144 | within 3% | 1 Mbit/s: +0.35% and +0.11% (`rc_1mbps`, model) | `make test` |
| The same, further rates | within 3% | 1 Mbit/s: 0.00% and 0.00% (`static_1mbps`, model); 20 Mbit/s: 0.00% and 0.00% (`rc_20mbps`, model); 100 Mbit/s: 0.00% and 0.00% (`rc_100mbps`, model); the 4Kp30 bits a macroblock of 20 Mbit/s (61,440 bit/s): 0.00% and 0.00% (`rc_61440_pan`, model), 0.00% and +0.09% (`rc_61440_cut`, model); of 100 Mbit/s (306,048 bit/s): +0.71% and +0.27% (`rc_306048_pan`, model), +1.36% and -0.48% (`rc_306048_cut`); of 1 Mbit/s (3,072 bit/s): +133.85% and +95.31% (`rc_3072_pan` and `rc_3072_cut`, model, missed) | `make regress` |
| Intra-only build, CBR rate over each 30-picture window, 60 pictures at 176x144 | within 3% | 733,312 bit/s (240 Mbit/s at 3840x2160): +0.71% and +0.31% (`intra_rc_733k`, model); 122,880 bit/s: 0.00% and +0.55% (`intra_rc_122k`, model) | `make regress` |
| CBR rate over each 30-picture window, 60 pictures at 3840x2160, reference model | within 3% | A pan: 100 Mbit/s +0.94% and -0.40%; 20 Mbit/s +0.90% and +0.05%; 1 Mbit/s 0.00% and 0.00%, every picture forced from macroblock 0 or 4 and filler holding the rate. The same pan cut at picture 20 to a zooming fractal: 100 Mbit/s +0.55% and +0.32%; 20 Mbit/s +0.52% and +0.14%; 1 Mbit/s 0.00% and 0.00%, every P picture forced from macroblock 0 or 4 and filler holding the rate. In every run the decoder's output equals the model's reconstruction. | `make regress` (`model uhd`) |
| Intra-only build, worst cycles from a row's last input beat to its slice's last byte, 176x144 | at most two row times (8,690) | 5,541 (`intra_rc_low`), 5,287 (`intra_rc_high`) | `make test` |
| The same, strong noise under rate control at the top rate, sink ready in 30% and 50% of cycles | at most two row times (1,580, 2,370 and 8,690) | 32x48: 755 and 735; 48x48: 1,038 and 1,008; 176x144: 3,901 and 3,898 (`intra_latency_*_sink30`, `intra_latency_*_sink50`) | `make test` |
| The same, sink at the stated bound (ready in 25% of cycles) | at most two row times | 32x48: 837; 48x48: 1,134; 176x144: 4,287 (`intra_latency_*_sink25`) | `make test` |
| The same, sink ready in 2% of cycles, below the stated bound | | 32x48: 7,126; 48x48: 10,138; 176x144: 119,849 (`intra_latency_*_sink2`, over two row times) | `make test` |
| Intra-only build, the same over 60 pictures | at most 8,690 | 5,689 (`intra_rc_733k`), 4,540 (`intra_rc_122k`) | `make regress` |
| Slice restart cost, 176x144, SLICE_MAX 640 and 700 | | about 2,500 to 3,200 cycles, from the difference between P pictures with and without a restart | `make test` (`slice_640`, `slice_700`) |
| Slice restart cost, 1280x720, SLICE_MAX 1500, against the same pictures without a limit (`p720_fixed_qp`) | | P picture: 11 restarts and 36,860 more cycles (341.4 against 331.2 a macroblock), so at most 3,350 a restart; I picture: 15 restarts and 25,208 more cycles, at most 1,680 a restart. The difference also holds the wait of issue for the commit of m - D that a slice limit brings. | `make regress` (`slice_720p_1500`) |

The figures of `make regress` are from single runs of those cases with
`scripts/run_case.sh` on commit d98b007, not from one whole `make regress` run. Later
commits changed the ring writer's behaviour at a full ring and the intra-only build's
slice end, which those cases do not reach (their rings are never full) or do not use.

The rate controller changed after that: the next picture QP now follows the picture QP
rather than the average QP. Of the rate cases of `make regress`, only `rc_306048_cut` was
rerun at the top level since then. The rate windows marked "model" come from the
reference model's stream of the same case, which the top-level case must match byte for
byte, checked by the same stream checker. The release run replaces these figures with
top-level ones:

| Figure | Cases | Source |
| --- | --- | --- |
| Rate windows, 176x144 | `static_1mbps`, `rc_20mbps`, `rc_100mbps`, `rc_61440_pan`, `rc_61440_cut`, `rc_306048_pan`, `rc_3072_pan`, `rc_3072_cut` | reference model after the change |
| Rate windows, intra-only build, 176x144 | `intra_rc_733k`, `intra_rc_122k` | reference model after the change |
| Cycles per macroblock under rate control | `static_1mbps`, `rc_20mbps`, `rc_61440_pan`, `rc_306048_pan`, `p720_perf`, `p720_1mbps` | top level before the change |
| Intra-only latency over 60 pictures | `intra_rc_733k`, `intra_rc_122k` | top level before the change |

`rc_1mbps` runs at the top level in every `make ci`, and the run on 4105b57, after the
change, gave the same windows (+0.35% and +0.11%) and 368.7 cycles a macroblock against
the 368.4 of the table. The 3840x2160 runs of `model uhd` have no top-level case and stay
model runs.

### Coverage

`make regress` is the coverage run. `scripts/ci.sh` in its regression mode builds every
unit testbench and the intra-only testbench with Verilator's line and user coverage (`COVERAGE=1`, with
per-instance counters), and the frame encoder's testbench twice, plain and with the
counters (in `top_cov`). The counters make a frame encoder case three to four times
slower, so the frame encoder cases run on the plain build, except the 19 cases listed in
`dv/cover/cases.txt`, which run on the counted build. Every counted entry that passes
leaves its data file, and the last entry, `coverage`, merges them and prints the report
of `make coverage`. The report gives lines and branches for the whole RTL, per unit and
per build, and the count of every cover point
of the verification plan, whose names are listed in `dv/cover/points.txt`. The entry fails
in any of these cases:

- less than 90% of the lines or of the branches of the whole RTL are reached
- a cover point of the plan is not hit, or has no point in the data
- a data file is missing or empty, or holds a line that cannot be read
- a unit, or the testbench of either build, left no data
- the text of an exclusion no longer stands on its line

The planted-fault copies are built without the counters. `coverage/files.txt` in the
build folder lists every file with its unreached line numbers. Verilator gives no points
to the functions of most packages (`kul_cavlc_pkg` and `kul_cavlc_tables_pkg`, for
example, though `kul_rec_pkg` has them) or to files that hold only instances and
continuous assignments (`kul_enc_top`, `kul_dma_bursts` and `kul_nal_check`, for example),
so those lines are outside the figures. It also shows 0 for a `case` arm of a function that ends
in `return`, even when the arm runs (`slot_code` in `kul_ec_block`, `pick_tc0` in
`kul_dbf_chain` and `strength` in `kul_dbf_params`), so such arms read as missed branches.

One whole `.ci/run` ran with the counters, when `make ci` still built them (commit
cabb7d0, see the known issues), and its `coverage` entry passed with 98.9% of 7,228
lines, 96.8% of 2,991 branches and 105 of 105 cover points. The figures below are the
report of `make coverage` (`scripts/coverage.py`, as the `coverage` entry runs it) at
commit de130b2, over testbenches built with the counters from 074ea38 and run on their
own on this machine: the unit testbenches through `scripts/run_tests.sh` and the cases
through `scripts/run_case.sh`. The data comes from all 17 unit testbenches (`kul_rec` run again from its binary, see the
known issues), from every
intra-only case of `make ci` and from these frame encoder cases and stage runs:
`abort_mid`, `abort_mid_stages`, `abort_restart`, `abort_ring_full`, `abort_rows_zero_stages`, `axi_error_decerr`, `axi_error_stages`, `cif`, `cpb_underflow`, `crop_170x134`, `error_then_abort`, `hd_1080_i`, `idr_period`, `p720_fixed_qp`, `p_intra_cut`, `p_intra_cut_1mbps`, `p_intra_cut_cif`, `pan_p`, `pcm_noise`, `qp_jump`, `qp_sweep_qp0`, `qp_sweep_qp51`, `ring_small`, `slice_1500`, `slice_640`, `slice_700`, `slice_cif_1500`, `slice_cif_640`, `slice_done_cif`, `slice_rc_cpb_limit`, `slice_rc_guard`, `slice_restart_rows`, `slice_skip_runs`, `stall_counters`, `static_p`, `stream_error_decerr`, `stream_error_restart`, `width1`, `width2`, `width3`, `window_skip_top` and `zoom_p`. All of them passed with the counters, apart from the four known failures of the intra-only latency,
which were the same as without the counters (for example 7,126 cycles for
`intra_latency_w2_sink2`) and do not count. The other 35 frame encoder cases and stage
runs of `make ci` were not run with the counters. The target is 90% of lines and of branches of the whole RTL.

The cases of `dv/cover/cases.txt` were chosen from these runs as the small frame encoder
cases that, with the unit testbenches and the intra-only cases, hit every cover point.
The report over those data files alone (the 17 unit testbenches, the 23 passing
intra-only cases and the 19 listed cases, 59 files) gives the same figures as the table
below: 7,079 of 7,147 lines, 2,831 of 2,934 branches and 105 of 105 cover points.
`nal.hd_1080_cropped` is the one point that needs `hd_1080_i`.

| Unit | Lines | Branches |
| --- | --- | --- |
| `kul_fifo`, the RAM wrappers and `kul_reset_sync` | 85 of 85 (100.0%) | 43 of 43 (100.0%) |
| `kul_dbf` | 525 of 530 (99.1%) | 196 of 207 (94.7%) |
| `kul_dma` | 117 of 117 (100.0%) | 64 of 64 (100.0%) |
| `kul_ec` (with the CAVLC scan and length stage) | 583 of 595 (98.0%) | 220 of 229 (96.1%) |
| `kul_fetch` | 306 of 308 (99.4%) | 120 of 121 (99.2%) |
| `kul_fme` | 668 of 673 (99.3%) | 212 of 219 (96.8%) |
| `kul_ime` (with its search lanes) | 311 of 311 (100.0%) | 88 of 88 (100.0%) |
| `kul_ipe` | 492 of 493 (99.8%) | 165 of 167 (98.8%) |
| `kul_mb_ctrl` (with `kul_mb_slice`) | 281 of 282 (99.6%) | 138 of 140 (98.6%) |
| `kul_nal` (with its stream writer) | 740 of 740 (100.0%) | 400 of 411 (97.3%) |
| `kul_rc` | 452 of 462 (97.8%) | 166 of 176 (94.3%) |
| `kul_rec` | 1,750 of 1,778 (98.4%) | 687 of 732 (93.9%) |
| `kul_refwin` | 273 of 277 (98.6%) | 93 of 97 (95.9%) |
| `kul_regs` | 324 of 324 (100.0%) | 160 of 160 (100.0%) |
| `kul_stream_in` (with `kul_stream_pass`) | 172 of 172 (100.0%) | 79 of 80 (98.8%) |
| Intra-only build (`rtl/kul_enc_intra.f`) | 4,879 of 4,931 (98.9%) | 2,058 of 2,138 (96.3%) |
| Frame encoder build (`rtl/kul_enc.f`) | 6,907 of 6,975 (99.0%) | 2,752 of 2,854 (96.4%) |
| Whole RTL | 7,079 of 7,147 (99.0%) | 2,831 of 2,934 (96.5%) |

Every one of the 105 cover points of the plan is hit in these runs, so
`dv/cover/known.tsv` is empty. The table groups the points as the verification plan
lists them, with the lowest count of the group.

| Cover point | Points | Hit | Fewest hits |
| --- | --- | --- | --- |
| `cavlc.sixteen_coefficients` | 1 | 1 | 5,401 |
| `cavlc.level_prefix_14_suffix_0` | 1 | 1 | 3,944 |
| `cavlc.level_prefix_15_suffix_0` | 1 | 1 | 5,363 |
| `cavlc.first_level_ones_N` | 3 | 3 | 8,292 |
| `cavlc.nc_* (five coeff_token tables)` | 5 | 5 | 24,317 |
| `mb.nbr_X_picture_edge` | 4 | 4 | 2,080 |
| `mb.g_slice.nbr_X_slice_edge` | 4 | 4 | 315 |
| `mb.g_row_slice.nbr_X_row_slice` | 4 | 4 | 373 |
| `mb.g_intra4x4[M].in_i_picture` | 9 | 9 | 999 |
| `mb.g_intra4x4[M].in_p_picture` | 9 | 9 | 373 |
| `mb.g_intra8x8[M].in_i_picture` | 9 | 9 | 19 |
| `mb.g_intra8x8[M].in_p_picture` | 9 | 9 | 41 |
| `mb.g_intra16x16[M].in_i_picture` | 4 | 4 | 471 |
| `mb.g_intra16x16[M].in_p_picture` | 4 | 4 | 61 |
| `mb.g_chroma[M].in_i_picture` | 4 | 4 | 901 |
| `mb.g_chroma[M].in_p_picture` | 4 | 4 | 591 |
| `mb.p_16x16, p_16x8, p_8x16, p_8x8` | 4 | 4 | 414 |
| `mb.p_skip` | 1 | 1 | 10,322 |
| `mb.i_pcm_in_i_picture` | 1 | 1 | 92 |
| `mb.i_pcm_in_p_picture` | 1 | 1 | 101 |
| `mb.qp_0` | 1 | 1 | 397 |
| `mb.qp_51` | 1 | 1 | 578 |
| `mb.skip_run_picture_end` | 1 | 1 | 79 |
| `mb.skip_run_slice_end` | 1 | 1 | 106 |
| `nal.skip_run_restart` | 1 | 1 | 24 |
| `nal.hd_1080_cropped` | 1 | 1 | 1 |
| `ring.ring_full` | 1 | 1 | 31,447 |
| `ring.ring_full_after_stop` | 1 | 1 | 2 |
| `regs.abort_while_busy, _idle, _stopping` | 3 | 3 | 1 |
| `regs.error_stop` | 1 | 1 | 6 |
| `regs.irq_* (seven IRQ_STATUS events)` | 7 | 7 | 1 |
| `dma.read_slverr, read_decerr, write_slverr, write_decerr` | 4 | 4 | 3 |

The counters make the testbenches somewhat dearer to build and much slower to run. The
figures below are CPU-seconds on this eight-core machine at a load average of 30 to 40,
one build or run each, so the load inflates them and only the ratios carry over.

| Step | Without counters | With counters | Ratio |
| --- | --- | --- | --- |
| `make top` | 956 | 1,494 | 1.6 |
| `make top_intra` | 273 | 340 | 1.25 |
| `make unit U=kul_dma`, build only | 33 | 56 | 1.7 |
| `make unit U=kul_ec`, build only | 195 | 177 | 0.9 |
| The 23 passing intra-only cases of `make ci`, simulation only | 27 | 76 | 2.8 |
| The 27 intra-only case entries, model, decoder and checks included | 62 | 119 | 1.9 |
| `crop_170x134`, `p_intra_cut` and `slice_640`, simulation only | 47 | 133 | 2.8 |
| `slice_done_cif`, simulation only | 46 | 176 | 3.8 |
| `p720_fixed_qp` entry | 346 | 1,388 | 4.0 |

The unit builds scatter both ways on the loaded host, so they cost about the same with
the counters. Most of the cost is the line counters in the simulation, and no cheaper
set of flags was found. Without `--coverage-per-instance` the intra-only testbench took
396 CPU-seconds to build and 84 to simulate the same 23 cases, no less than with it, and
Verilator then merges the points of every pass of a generate loop into one, so the
`g_intra4x4[M]` family and the other per-mode points could no longer be told apart.

The uninstrumented figure of `p720_fixed_qp` comes from an uninstrumented `make ci` on
the same machine at the same time, whose entry times also give the rest of the estimate:
864 CPU-seconds for the top-level builds and the model, 1,869 for the unit entries and
2,770 for the cases. With the counters the cases take three to four times as long, and
the planted-fault copies add a little, because their unit builds no longer find the
unchanged objects of the unit testbench in the compiler cache. A `make ci` with the
counters should therefore take about 1.8 times the CPU time without them, about 13,000
CPU-seconds against about 7,400 on an otherwise idle machine. That is about 110 to 125
minutes on two cores, and about 30 to 35 minutes on eight cores, where the instrumented
top-level build followed by `p720_fixed_qp` (about 16 minutes alone) is the longest path.
These are estimates, since the whole run has not been timed with the counters.

### Synthesis

Each block was synthesized on its own at the shipped configuration (4096 pixels wide,
`max_width_mbs` 256, `win_slots` 20) with the flow's synthesis and timed by OpenSTA at the
slow corner with the 2604 ps clock, an ideal clock and no wire load. Port delays take 30%
of the period, so a path from an input port to an output port has 1042 ps. The RAM
wrappers map every array of more than 4096 bits to the platform's macros. Yosys leaves
some nets with a few hundred loads unbuffered, which placement buffers, so the timing run
also reports the worst slack after the resizer's pre-placement buffering, the better
guide to the layout. Every row was measured by `make synth U=<block>` at the commit
given, the rows of `kul_regs` and `kul_rc` by the same synthesis and timing run as the
first step of `make pnr U=<block>`; `syn/README.rst` has the memories one by one. The large units and the tops keep
the hierarchy at a few submodules (parts), which are synthesized on their own and linked
into one netlist before timing, so the paths between the parts are timed as well.

| Block | Cells | Area (um^2) | RAM macros | Worst slack (ps) | After buffering (ps) | Worst path, start to end | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `kul_regs` | 16,253 | 2,314 | none | +445 | +374 | `apb_req_i[45]` to `ring_reset_o` | 81e325c |
| `kul_mb_ctrl` | 11,262 | 1,531 | none | +1015 | +952 | `avg_qp_i[0]` to `done_o[0]` | 2b28102 |
| `kul_rc` | 24,831 | 3,388 | none | +521 | +440 | `pic_i[322]` to `offset_q[40]` | 81e325c |
| `kul_dma` | 38,139 | 5,210 | none | +1383 | +1337 | `axi_rsp_i[131]` to a read-tracking FIFO count | 2b28102 |
| `kul_fetch` | 16,406 | 3,136 | 4 fakeregfile_128x64 | +527 | +499 | `pic_i[430]` to `dma_req_o[1]` | 2b28102 |
| `kul_refwin` | 54,807 | 34,768 | 80 fakeram7_128x64 | +508 | +369 | `pic_i[65]` to `strip_q[254]` | 02b5d86 |
| `kul_ipe` | 125,589 | 15,722 | none | +485 | +297 | the job register of `g_engine[0].u_satd` to `u_decide.i4_sum_q[19]`, the Intra4x4 cost sum | 074ea38 |
| `kul_ec` | 24,840 | 3,713 | 2 fakeregfile_128x64 | +859 | +863 | `blk_i[210]` to `luma_tc_q[28]` | 2b28102 |
| `kul_nal` | 41,823 | 5,918 | 2 fakeregfile_128x64 | +436 | +301 | `u_out.g_ring.u_ring.push_ptr_q` to `free_q`, the ring writer's free-space sum (after buffering `ring_q` to an address in the command queue) | 2c1ba52 |
| `kul_dbf` | 64,704 | 17,481 | 30 fakeregfile_128x64, 2 fakeregfile_64x64 | +230 | +203 | `in_rec_i[512]` to `in_ready_o` | 2b28102 |
| `kul_nal_stream` | 8,462 | 951 | none | +592 | +457 | `fill_valid_i` to `fill_ready_o` | 2b28102 |
| `kul_stream_in` | 33,431 | 57,236 | 192 fakeregfile_128x64 | -6132 | +1014 | one column bit to the read address of all 192 line-buffer macros | 02b5d86 |
| `kul_stream_pass` | 2,729 | 1,059 | 3 fakeregfile_64x64 | +1395 | +1349 | `out_ready_i` to its beat buffer | 02b5d86 |
| `kul_ime` | 1,171,794 | 144,379 | 2 fakeregfile_128x64, 6 fakeregfile_32x46 | +493 | not finished | `pic_i[62]` to `pest_q[15]` | 01fea52 |
| `kul_fme` | 358,205 | 46,290 | 2 fakeregfile_128x64, 6 fakeregfile_32x46 | +263 | +69 | `pic_i[64]` to `rd_mv_q[17]`, the skip vector into the region read (after buffering `pic_i[65]` to `rd_mv_q[15]`) | 6e0c30f |
| `kul_rec` | 470,746 | 62,552 | 12 fakeregfile_128x64, 6 fakeregfile_64x64 | -901.1 | -1333.8 | `u_result/u_bits.dc_level_q[185]` to `u_result/u_bits.u_dc_len.walk_q[3]` (after buffering from `dc_level_q[192]`) | 590c62d |

`kul_fetch` was measured again after its last change at +363.8 ps.

The search array of `kul_ime` is 32 instances of `kul_ime_lane`, one a candidate. The
linked `kul_ime` netlist has 1,171,794 cells and 144,379 um^2, with 2 fakeregfile_128x64
and 6 fakeregfile_32x46 macros, and its worst setup slack is +492.7 ps, from the picture
parameters to the vector predictor (`pic_i[62]` to `pest_q[15]`, 01fea52). The worst
internal path is +1078.4 ps, from `slot_q` to the same register. The resizer's
buffering of this netlist had not finished when these figures were taken, so `kul_ime`
has no figure after buffering. The lane alone (its inputs with the 30% port delay)
times at +828.9 ps, +788.8 ps after buffering, from the source pixels through the
absolute differences to the row sums (`src_i[496]` to `row_sum_q[158]`). Both tops were
not measured (see the known issues).

`kul_fme` is linked from its candidate engine (`kul_fme_search`), its two luma regions
(`kul_fme_region`), its output buffers (`kul_fme_out`) and the window address
(`kul_fme_address`). Its worst path starts at the picture width, runs through the skip
vector of the neighbour logic and ends in the vector of the region read. The worst
register-to-register path has +956.9 ps and ends in the same register. After the
resizer's buffering that path keeps +69.0 ps, the smallest margin of the units timed so
far, so it should be watched in a layout.

`kul_rec` is linked from its nine parts, with the folded `kul_rec_xform` and
`kul_rec_tsize` of 1ad5706 (main at 590c62d, `make synth U=kul_rec`). It misses by
901.1 ps, and every path of the five worst, from a register or from the port `pic_i`, ends
in the level length walk of `kul_rec_bits` inside `kul_rec_result` (`u_dc_len` and
`u_ac_len`, 70 logic levels). The total negative slack is -324,232 ps. After the
resizer's buffering the same walk misses by 1333.8 ps (93 levels). The paths behind the
worst ones, such as those into the Intra8x8 predictor of `kul_rec_nbr`, are not yet
listed one by one.

`kul_ipe` is linked from its two prediction front ends, its two SATD engines and the
decision logic. Its worst path runs from the SATD result through the Intra4x4 sum into
the decision's cost register. Its slowest input path, from `in_token_i[12]` to
`mb_up_left_q`, has +790 ps, where the flat synthesis of 2b28102 (105,577 cells) had
+217 ps.

The submodules of `kul_rec` that finished were timed one by one with
`scripts/synth.sh OUTDIR <part> sta`, each with its inputs at the 30% port delay, so a
path that starts at a part's input is timed against a budget that the linked netlist
may not give it. These are not unit rows. `kul_rec_dc` registered too little before its
quantizer, at -521.2 ps (-853.2 ps after buffering, from `luma_in_q` to
`luma_level_o`). It now registers both Hadamard transforms, the QP and the rounding
offset before its lanes, which adds two cycles to a DC run and puts the Intra4x4 bound
at 256 cycles. `kul_rec_nbr` misses at an input port (see the known issues).

| Part | Cells | Area (um^2) | Worst slack (ps) | After buffering (ps) | Worst path, start to end | Commit |
| --- | --- | --- | --- | --- | --- | --- |
| `kul_rec_xform` | 140,210 | 17,035 | -0.6 | -262.4 | `inv8_step_q[1]` to `in_ready_o` (internal paths +286.4) | 1ad5706 |
| `kul_rec_tsize` | 51,127 | 6,852 | +844.8 | +749.3 | `in_res_i[281]` to `s1_row8_q[491]` | 1601d7f |
| `kul_rec_dc` | 23,992 | 3,241 | +401.1 | +144.3 | `index_q[1]` to `luma_level_o[111]` | 435ba0e |
| `kul_rec_nbr` | 32,258 | 3,884 | -138.3 | -320.7 | `block8_i` to `u_ipred8.pred_o` (internal paths +886.3) | 1601d7f |
| `kul_rec_in` | 24,687 | 4,017 | +963.0 | +939.3 | `fme_result_i[59]` to `md_o` | 1601d7f |
| `kul_rec_mvp` | 3,072 | 347 | +812.7 | +729.3 | `up_q2_i[3]` to `mvp_o[2]` (no register-to-register path) | 1601d7f |
| `kul_rec_issue` | 34,270 | 3,376 | +347.2 | +146.6 | `count_i[0]` to `eng_res_o[99]` (no clock, input to output) | 074ea38 |
| `kul_rec_pix` | 120,116 | 14,516 | +1047.8 | +907.4 | `resid_blk_i[0]` to `rec_o[1199]` | 074ea38 |
| `kul_fme_search` | 159,330 | 19,008 | +730.0 | +688.9 | `src_i[1760]` to `g_lane[0].u_satd.row_q[93]` (after buffering `pred_mv_i[12]` to `tab_bits_y_q[9]`) | 6e0c30f |
| `kul_fme_out` | 116,108 | 15,210 | +1235.0 | +1142.7 | `out_slot_q` to `out_beat_o[92]` | 6e0c30f |

`kul_rec_issue` has no clock, so all of its paths run from an input to an output and
are timed against the 1042 ps that the two port delays leave. `kul_rec_result` was not
timed. Apart from the beat FIFO of `kul_fme_out` (6 fakeregfile_32x46), none of these
parts holds a RAM macro.

The arithmetic of the large units was compared with its schedule by reading the RTL and
the budgets of `doc/design.rst`, not from a netlist count. `kul_rec_xform` held sixteen
forward and sixteen inverse 8-point lines and 64 rounding adders for an 8x8 block that
could enter at most every sixth cycle, and `kul_rec_tsize` transformed a whole 8x8 block
a cycle for four cycles a macroblock. Both are folded. The 8x8 passes of
`kul_rec_xform` share two forward and two inverse lines and 16 rounding adders, and
`kul_rec_tsize` takes two columns a cycle over 16 cycles (see "Transform engines" in
`doc/design.rst`). The Intra4x4 bound stays at 256 cycles, measured by
`make unit U=kul_rec`. The 16 quantizer and 16 dequantizer lanes of `kul_rec_xform` are
not folded, because the passes issue a 4x4 block every cycle without waiting for the
engine. Eight lanes would add 32 cycles to an Intra4x4 macroblock (288 of the 330) and
would need the issuer to wait. The two SATD engines of `kul_ipe`, the two lanes of
`kul_fme` and the 32 lanes of `kul_ime` are matched to their schedules.

The cells by submodule, from the linked netlist:

| Unit | Submodule | Instances | Cells each | Cells |
| --- | --- | --- | --- | --- |
| `kul_ime` | `kul_ime_lane` (differences to partition SADs) | 32 | 33,230 | 1,063,360 |
| `kul_ime` | own logic (reference array, vector costs, minimum) | 1 | 108,434 | 108,434 |
| `kul_rec` | `kul_rec_xform` (folded transforms, quantizer and dequantizer lanes) | 1 | 140,210 | 140,210 |
| `kul_rec` | `kul_rec_pix` (source, prediction and reconstruction pixels) | 1 | 120,116 | 120,116 |
| `kul_rec` | `kul_rec_result` (levels, records and outputs) | 1 | 62,545 | 62,545 |
| `kul_rec` | `kul_rec_issue` (residual blocks for the engines) | 1 | 34,270 | 34,270 |
| `kul_rec` | `kul_rec_nbr` (intra neighbours and predictors) | 1 | 32,258 | 32,258 |
| `kul_rec` | `kul_rec_in` (mode decision input) | 1 | 24,687 | 24,687 |
| `kul_rec` | `kul_rec_dc` (DC transforms and quantizer) | 1 | 23,992 | 23,992 |
| `kul_rec` | `kul_rec_tsize` (folded transform size decision) | 1 | 23,670 | 23,670 |
| `kul_rec` | `kul_rec_mvp` (vector prediction) | 1 | 3,072 | 3,072 |
| `kul_rec` | own logic (sequencer, row store, output records) | 1 | 5,926 | 5,926 |
| `kul_fme` | `kul_fme_search` (candidate issue, two interpolator and SATD lanes, costs) | 1 | 159,330 | 159,330 |
| `kul_fme` | `kul_fme_out` (prediction buffers, source beat FIFO) | 1 | 116,108 | 116,108 |
| `kul_fme` | `kul_fme_region` (two 22 by 22 luma regions) | 1 | 30,387 | 30,387 |
| `kul_fme` | `kul_fme_address` (window read address) | 1 | 711 | 711 |
| `kul_fme` | own logic (neighbours, chroma, sequencer) | 1 | 51,669 | 51,669 |
| `kul_ipe` | `kul_ipe_pred` (prediction front end) | 2 | 29,907 | 59,814 |
| `kul_ipe` | `kul_ipe_satd` (SATD engine) | 2 | 5,068 | 10,136 |
| `kul_ipe` | `kul_ipe_decide` (mode costs and decision) | 1 | 3,369 | 3,369 |
| `kul_ipe` | own logic (sample capture, DC and plane parameters, job sequencer, mode row store) | 1 | 52,270 | 52,270 |

The frame encoder is therefore given unit by unit. Counted from the elaborated design, it
holds 152 macros (80 fakeram7_128x64, 52 fakeregfile_128x64, 12 fakeregfile_32x46 and 8
fakeregfile_64x64). The intra-only build finished a flat synthesis once (619,547 cells,
135,702 um^2, 206 fakeregfile_128x64 and 7 fakeregfile_64x64) but not its timing run.

The reference window and the line buffers are the large memories. The window has
`win_slots` slots in each of its two ports and does not depend on the picture width:
547,840 bits in 80 fakeram7_128x64 at `win_slots` 20. The line buffers scale with
`max_width_mbs`: at 256 they hold 343,552 bits in 44 fakeregfile_128x64 in the frame
encoder, and 1,679,616 bits in 206 fakeregfile_128x64 in the intra-only build, where the
stream input's two-row line buffer alone is 1,572,864 bits in 192 macros.

### Netlist checks

`make gate` (`scripts/gate.sh`) synthesizes both tops at a reduced configuration and
simulates the netlists in Icarus with the platform's ASAP7 cell models (`*RVT*.v` and
`empty.v`) and our behavioral models of the RAM macros (`dv/gate/kul_fakeram_models.v`),
whose contents and read data start unknown. It runs in `make regress`, not in CI, and
prints one `TEST` line per check:

| Check | What passes |
| --- | --- |
| `gate_netlist_<top>` | The top is synthesized at its reduced configuration |
| `gate_reset_<top>` | From unknown state (every flop and RAM output X), 8 cycles of reset, then every control output is 0 or 1 in each of the 64 cycles from the 4th after the release. The same netlist run without reset must fail, which shows that the check sees X. |
| `gate_case_intra_gate` | The intra-only build's netlist codes `intra_gate` (one 32x32 picture, two row slices), and `scripts/run_case.sh` checks its stream and done record against the reference model byte for byte, decodes it with ffmpeg and runs the stream checker, as for the RTL |

The control outputs are `pready` and `pslverr` of APB, `irq_o`, the AXI `aw_valid`,
`w_valid`, `w.last`, `b_ready`, `ar_valid` and `r_ready` of the frame encoder, and the
pixel `tready` and bitstream `tvalid` and `tlast` of the intra-only build. The inputs are
held idle (valids low), and the bitstream sink is ready. Both reset testbenches use one
checker (`dv/gate/kul_gate_reset_check.sv`) for the clock, the reset and the X check.

The case testbench (`dv/gate/tb_gate_case_intra.sv`) is plain Verilog, so that Icarus
takes it, and writes the same `tb.log` and `stream.264` as the RTL testbench. It drives
and reads the ports one time unit after the falling edge, because the netlist's flops
change in the same time step as the rising edge. To keep a netlist failure apart from a
testbench fault, the testbench was also built with Verilator against the RTL of the
intra-only build at its shipped configuration and run through `scripts/run_case.sh` on
`intra_gate`. It passes there (388 bytes in 1,867 cycles, on 8a2324e).

The reduced configurations are `IntraSmallCfg` and `EncSmallCfg` in `kul_pkg`: 64 pixels
wide (`max_width_mbs` 4, `max_mbs` 576) and, in the frame encoder, 12 window slots, the
fewest that `kul_refwin` accepts (its refine client reaches 11 strips). Every unit keeps
its logic, and only the line buffers and the window shrink. `ime_candidates` is not read
by the RTL, so the frame encoder keeps its 32 search lanes (33,230 cells each). With
`TB_DEFINES=+define+KUL_SMALL_CFG` the top-level testbenches take the reduced
configurations, and in RTL simulation they pass `intra_gate`, `intra_width2` and
`intra_width3` (intra-only build) and `width2`, `width3` and `p_intra_width2` (frame
encoder). `intra_gate` is also in the test list at the shipped configuration.

The netlists keep the hierarchy at parts, as `make synth` does. With one configuration
for the whole netlist, a unit that takes only `Cfg` can be a part too (`KUL_CFG` names the
configuration for `scripts/synth.sh`), so the intra-only build is linked from `kul_rec`,
`kul_ipe`, `kul_ec`, `kul_rc`, `kul_mb_ctrl` and `kul_stream_pass`, with the parts of
`kul_rec` and `kul_ipe` below them. With `KUL_PART_CACHE` pointing at a shared folder,
the parts without parameters come from the same cache as `make synth`.

#### Memory

Icarus needs about 12 KB of memory per cell to compile a netlist with these models and
4.5 KB per cell to run it. We measured this on the netlists of `kul_stream_pass` and
`kul_regs` from their synthesis at 074ea38 (`iverilog -g2012`, peak resident size):

| Netlist | Cells | `iverilog` | `vvp` |
| --- | --- | --- | --- |
| `kul_stream_pass` | 2,726 | 48.7 MB | 16.8 MB |
| `kul_regs` | 16,253 | 209.6 MB | 77.8 MB |

The slope between the two is 11.9 KB a cell for the compile. The cell models without
their timing checks and `specify` blocks saved only 12%, so the checks use the models as
the platform ships them. `gate.sh` counts the cells of the linked netlist, takes 12 KB a
cell and 200 MB, and refuses a compile that would leave less than 3 GB of the machine's
free memory (`KUL_GATE_RESERVE_KB`), because running out of memory stops other jobs too.
A refused compile fails its check with the figures. The compile and the runs are also
limited to twice the estimate with `ulimit -v`.

The intra-only netlist holds 677,112 cells (see "Outcome"), so each of its two Icarus
compiles needs about 8.3 GB, and `gate.sh` starts one only with 11.3 GB free. In
the frame encoder, `kul_ime` alone is 1,171,794
cells at any width (its 32 lanes), and the parts of `kul_rec` in the part cache add
378,605 (without `kul_rec_tsize` and `kul_rec_result`). At 12 KB a cell these two units
alone need 18.8 GB for the compile, of the 23.5 GB of the whole machine, which a shared
machine does not have free, so the frame encoder's reset check cannot run here.

Verilator does not replace Icarus for the reset check, because it has no X. For the case
it was tried on the `kul_regs` netlist (`--binary --timing --x-initial unique
--x-assign unique`, `-O1`), whose C++ build had not finished after 10 minutes on the
loaded machine. A 40 times larger netlist was not tried.

#### Outcome

The last run of `make gate` took the intra-only build from e88e45e (the RTL of 0e74138),
with `KUL_PART_CACHE` set, on a loaded shared machine (`scripts/gate.sh` with
`KUL_GATE_TOPS=kul_enc_intra_top`, the netlist step first and the two checks after it).

| Check | Outcome |
| --- | --- |
| `gate_netlist_kul_enc_intra_top` | Pass. 677,112 cells (40,166 in the top's own units), no check problem and no latch. |
| `gate_reset_kul_enc_intra_top` | Pass, run again alone once memory was free (`scripts/gate.sh` reset step on the same netlist, with the scripts and testbenches of 711f541). Every control output is known in the 64 cycles after reset, and the run without reset fails as it must, with pixel `tready`, bitstream `tvalid` and `tlast` and `irq_o` unknown. Estimated compile 8.3 GB. |
| `gate_case_intra_gate` | Fail, stopped before the picture was done. The ID and STATUS reads after the reset were correct, but in the first 7 minutes of simulation the testbench saw bitstream `tvalid` unknown in 493 cycles, pixel `tready` unknown in 482 checks and unknown read data in 8 APB reads. |
| `gate_netlist_kul_enc_top` | Not run |
| `gate_reset_kul_enc_top` | Not run, the compile cannot fit in memory (see above) |

The cell counts are the standard-cell instances of each part's netlist at
`IntraSmallCfg`. The parts without parameters come from the part cache, where some were
mapped from the same sources before 7b8e68c removed an unused function of `kul_rec_pkg`
and are found by their elaborated design.

| Part | Cells |
| --- | --- |
| `kul_rec` with the parts below it (12,911 in its own logic) | 477,731 |
| `kul_rec_xform` | 140,210 |
| `kul_rec_pix` | 120,116 |
| `kul_rec_result` | 62,545 |
| `kul_rec_issue` | 34,270 |
| `kul_rec_nbr` | 32,258 |
| `kul_rec_in` | 24,687 |
| `kul_rec_dc` | 23,992 |
| `kul_rec_tsize` | 23,670 |
| `kul_rec_mvp` | 3,072 |
| `kul_ipe` with two `kul_ipe_pred` (29,907 each), two `kul_ipe_satd` (5,068 each) and `kul_ipe_decide` (3,369) | 102,445 |
| `kul_ec` | 25,530 |
| `kul_rc` | 23,318 |
| `kul_mb_ctrl` | 5,193 |
| `kul_stream_pass` | 2,729 |

### Layout

`make pnr U=<block>` takes a block through the stock OpenROAD flow on ASAP7 from the
same `syn/config.mk` and `syn/constraint.sdc`. Every input and output port has separate
minimum and maximum delays (inputs 10% and 30% of the period, outputs 0 and 30%), and the
reset input is a false path because `kul_reset_sync` retimes its release. After detailed
routing, `syn/sta_route.tcl` times the routed design at both corners from the extracted
parasitics and counts the instances and the cell area without filler cells. The area
includes the RAM macros and matches the design area the flow reports. `scripts/synth.sh`
then prints these figures with the router's DRC count as one row of the table below. It
fails when a report is missing or cannot be parsed, when a net is left unrouted, when the
router leaves a DRC violation or when any slack is negative. `scripts/synth.sh OUTDIR
<block> report` reads a finished layout again without rerunning the flow.

We lay out a block whole at the shipped configuration, with three threads, one at a time
or two together while their cells stay under 40,000.

| Block | Instances (no fill) | Area (um^2) | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | Router DRC violations | Commit |
| --- | --- | --- | --- | --- | --- | --- |
| `kul_mb_ctrl` | 14,236 | 1,708 | +803.9 / +991.7 | +82.7 / +37.9 | 0 | 37bc0e1 |
| `kul_stream_pass` | 3,675 | 1,107 | +1168.8 / +1512.6 | +104.9 / +13.7 | 0 | 074ea38 |

Both layouts meet the sign-off rule: every net routed, no router DRC violation and no
negative slack at either corner at 2604 ps. The `kul_stream_pass` row was measured by
`make pnr U=kul_stream_pass` on 074ea38, and its instance and area columns were read
from the same layout by `scripts/synth.sh OUTDIR kul_stream_pass report` on a5b2e2a. Its area holds three
fakeregfile_64x64 macros (702 um^2), and its fast-corner hold slack (+13.7 ps) is the
thinnest margin of the table. The run took 1 hour 43 minutes beside a layout of
`kul_regs` on a machine at a load average of 32 to 38, 83 minutes of it in detailed
routing, which had 0.4 of a core on average (680 violations after the first iteration,
0 after the fourth).

These blocks have no layout yet:

| Block | Cells after synthesis | Reason |
| --- | --- | --- |
| `kul_regs` | 16,253 | The layout of 074ea38 was stopped in its third optimization iteration of detailed routing, with 141 violations left, after 2 hours 11 minutes in that step and 5.7 GB, because the machine had run out of memory beside two CI runs. Its clock slack after global routing was +180.2 ps. It has no routed figures |
| `kul_nal_stream`, `kul_fetch`, `kul_ec` | 8,462, 16,406, 24,840 | Time |
| `kul_rc` | 24,831 | An earlier layout (81e325c) was stopped in detailed routing by the host's out-of-memory handler, and no second attempt has been made |
| `kul_stream_in`, `kul_dma`, `kul_nal`, `kul_refwin` | 33,431 (192 macros), 38,139, 41,823, 54,807 (80 macros) | Time |
| `kul_dbf`, `kul_ipe`, `kul_ime`, `kul_fme`, `kul_rec`, both tops | 64,704 and more | Above 60,000 cells, so they need reduced sizes or a layout by submodule, which has not been set up |

## Known issues

- Coverage is not part of `make ci`, against the requirement, because with the counters a
  two-core run would take far over its 100-minute aim and the 120-minute limit. One
  `.ci/run` with the counters (`make ci` then built the counted testbenches, commit
  cabb7d0) passed with 541 passed, 0 failed and the four known latency failures, and its
  `coverage` entry passed with 98.9% of 7,228 lines, 96.8% of 2,991 branches and 105 of
  105 cover points. It took 3,864 seconds on six cores (`taskset -c 2-7`, with a two-core
  CI run and a netlist simulation on the other cores) and 18,775 CPU-seconds, against
  7,440 without the counters: the planted-fault copies 7,886 (their unit objects no
  longer come from the compiler cache), the three testbench builds 3,356, the cases
  3,514 and the unit entries 2,533. At that CPU time two cores need about 170 minutes.
  `make regress` runs the same flow with coverage, and `make ci` runs without the
  counters as before.
- The instrumented `kul_ec` testbench used to fail `random_pictures` (231 cycles for the
  densest macroblock instead of 229). The cause was in `kul_ec_front`: the scan outputs
  drove some fields of the scanned block `scan` through port connections, and an
  `always_comb` wrote the other fields and read `scan.total` for the `full` flag.
  Verilator orders logic by whole variables, and with the line counters in place it ran
  that `always_comb` before the port assignments, so `full` came from the block before and
  total_zeros was sent or left out wrongly. No warning was printed. The uninstrumented
  build happened to order them correctly. The `always_comb` now writes every field from
  separate scan outputs, and the testbench passes with and without the counters (229
  cycles, 4,147 blocks against the model in both). `make ci` runs the testbenches without
  the counters and `make regress` with them, so both orderings are run.
- On a machine at a load average of 30 to 40 the instrumented `kul_rec` unit entry
  reached the one-hour wall limit of the test runner after 557 CPU-seconds, build
  included. Run again from its binary, it passed in 236 CPU-seconds.
- The 3840x2160 model runs (`model uhd`) were made one or two at a time with
  `dv/model/selfcheck.sh`, not in one `make regress`: both contents at 20 Mbit/s and
  the pan at 100 and 1 Mbit/s with the model of 81e325c, the cut at 100 and 1 Mbit/s
  with the models of 8d34d09 and 4105b57. The model has since changed only in the stop
  list of a stopped picture, which these runs do not write. One run takes 25 to 30
  CPU-minutes of the model (40 to 45 minutes on the shared machine), so the entry takes
  about two and a half hours on one core. At 1 Mbit/s the underflow guard forces every
  picture of the pan and every P picture of the cut from its first macroblocks, so those
  runs show the guard and the filler rather than the picture QP control.
- At 3,072 bit/s, the 4Kp30 bits a macroblock of 1 Mbit/s, no controller meets the 3%
  window at 176x144 (`rc_3072_pan`, `rc_3072_cut`: +133.85% and +95.31%). The smallest P
  access unit, a picture-timing SEI and one slice of skipped macroblocks, is 200 bits
  against 102 bits a picture, so the CPB underflows from picture 26. The IDR CPB bound
  forces a CPB of at least 7,824 bits there.
- With a CPB of one second or less at 61,440 bit/s the underflow guard forces about 95%
  of the macroblocks, because eight macroblocks in flight at 3,300 bits each exceed two
  thirds of the fullness. The rate then holds through filler.
- `kul_ime` is timed before buffering only (+492.7 ps), because the resizer had not
  finished on its 1,171,794 cells, and no run of it was made since. Timed alone, the
  submodules of `kul_rec` meet timing except `kul_rec_nbr` and
  the folded `kul_rec_xform` (below). `kul_rec_result` and the folded `kul_rec_tsize`
  were not timed alone. The
  arithmetic was compared with the schedule by reading only. The 8x8 passes of
  `kul_rec_xform` and `kul_rec_tsize` are folded, and the 16 quantizer and dequantizer
  lanes are not (see "Synthesis").
  Only `kul_mb_ctrl` and `kul_stream_pass` have been laid out (`make pnr`), and no other
  unit nor either top has a layout (see "Layout").
- Neither top has been timed, so the timing at 384 MHz is not measured as a whole.
  `make synth U=kul_enc_intra_top` links the intra-only build from its units at
  `IntraCfg`. Of these, `kul_mb_ctrl` (5,193 cells), `kul_stream_pass` (2,729), `kul_rc`
  (23,318), `kul_ec` (24,849) and `kul_ipe` (125,589) were mapped, but `kul_rec` at
  `IntraCfg` and the top's own logic (`kul_regs`, `kul_stream_in`, `kul_nal`) were not,
  because they had not been synthesized when these figures were taken, on a machine
  shared with other runs. Loading and timing the linked `kul_fme` (358,205 cells) in
  OpenROAD peaked at 2.06 GB, about 5.8 KB a cell. At that rate the intra-only build
  (619,547 cells flat) needs about 3.6 GB, which the machine can hold. The frame encoder
  has over two million cells by the unit rows (`kul_ime` alone 1,171,794), about 12 GB
  or more at that rate, which the shared machine could not spare, so it was not started.
- `kul_rec_xform` timed alone at 1ad5706 misses by 0.6 ps (262.4 ps after buffering) from
  the state of its 8x8 passes to its output `in_ready_o`, with the 30% port delay on that
  output. The ready was decoded from that state and also enabled every input register.
  The RTL now takes the ready from a flop, with an assertion that it equals the old
  expression in every cycle, and this version has not been synthesized.
- The linked `kul_rec` misses timing by 901.1 ps before buffering and 1333.8 ps after
  (590c62d, see "Synthesis"). The worst paths are the level length walks of `kul_rec_bits` in
  `kul_rec_result`, from the stored levels (`dc_level_q`, `ac_level_q`) to the walk
  registers, 70 logic levels in one cycle. The walk must be split over more cycles or
  its levels registered on the way, and no fix has been tried. The paths behind the
  worst five have not been listed.
- `kul_rec_nbr` timed alone misses by 138.3 ps (320.7 ps after buffering) from its input
  `block8_i` into the Intra8x8 predictor, with the 30% port delay on that input, and its
  internal paths have +886.3 ps. In `kul_rec` the paths into that predictor start at
  `kul_rec_seq` registers and run through the neighbour availability logic. A timing
  run of the same linked netlist with `kul_rec_result` left as an empty box, made with
  `syn/sta_synth.tcl` outside `make synth`, gives -313.2 ps before buffering from
  `u_seq.token_o[35]` to `u_nbr/u_ipred8.pred_o[318]` (51 logic levels), so the path is
  real before buffering. Whether it closes after buffering is not yet known. No fix has
  been tried.
- The intra-only netlist at `IntraSmallCfg` passes its reset check, but that netlist was
  synthesized from the RTL of 0e74138, before the registered ready of `kul_rec_xform`
  (80ba5b2) and the `kul_ec` output change (5efa1c4).
- The case `intra_gate` fails on the intra-only netlist: bitstream `tvalid`, pixel
  `tready` and some APB read data are unknown after the reset (see "Netlist checks").
  Whether a control flop without reset or the X pessimism of the cell models causes this
  is not known. The reset check of the same netlist passes with the inputs idle, so the
  unknowns come with the activity of the case. The run was stopped before the picture
  was done.
- The frame encoder's reset check cannot run on this machine: `kul_ime` and the parts of
  `kul_rec` alone are 1.55 million cells, at least 18.8 GB of Icarus compile of the
  machine's 23.5 GB, and `gate.sh` refuses such a compile. Its netlist was not
  synthesized.
- The `kul_refwin` proofs run at 4 slots, and the release bound is proved only for a DMA
  that takes a command within 2 cycles and ends the oldest command within 2 cycles of the
  one before (43 cycles). The `kul_refwin` testbench checks the same bound with waits of
  16 and 192 cycles (3,491 cycles) and skips a fetch during which its memory was slower
  (44 of 331 fetches on seed 1). The DMA read path is proved for routing and order only.
  Its command-level checks are bounded at 12 cycles.
- Mutants M38 (the reset value of `left_mv_q` in `kul_fme_neighbours`) and M36 (the count
  of `kul_rec_seq` loaded with ones when a macroblock is taken) are waived, the two places
  the table allows, because the value is overwritten before any read. Neither is proved. M03, M16, M17, M29, M31, M34, M44, M45, M47, M48, M55 and M56 are proved equivalent
  (`dv/mutants/equivalent.tsv`). For M16 and M17 the proofs cover the sequencer state,
  and that the registers fed from it are read only in later states was checked by
  reading the RTL. For M55, that both callers ask for the chroma DC total_zeros table only
  at maxNumCoeff 4 with TotalCoeff from 1 to 3 was checked by reading the RTL. The M34
  check reads the mutant with slang's out-of-range index error turned off.
- The `kul_rec` testbench stopped at cycle 559395 under `+stop_on_fail` on the unchanged
  design, because its end-of-run size count was added to the errors after they were
  reported (and an I_PCM macroblock of an I picture was counted twice), so the normal run
  never showed it. Every `kul_rec` mutant still alive at that cycle was reported killed:
  M03, M17 and M36 in the six-core CI run of 4105b57, M44 here. The testbench is
  corrected. With it M17, M36 and M44 survive (M17 and M44 are proved, M36 waived).
- M02 did not finish within the 30-minute limit of a copy on the loaded machine here (its
  kill at 317 CPU-seconds in the six-core CI run stands). M56 and M57 were run on a cold
  compiler cache (51 and 42 CPU-seconds).
- The cost of the whole mutant set was not measured with one flow on one commit. Before
  the change the mutants took 4,388 CPU-seconds for 30 rows in the two-core CI run
  (d753197) and 6,003 for 43 rows in the six-core run (4105b57). With the cache reuse,
  the 12 rows of M44 to M55 took 1,037 CPU-seconds, 290 of them for M53, whose case
  builds the intra-only testbench without a cached copy, and a `kul_rec` copy takes 70 to
  165 CPU-seconds against 224 to 578 before. The unit testbench builds cost 245
  CPU-seconds more in all, 166 of them in `kul_rec`. These runs shared the machine with
  other work at a load average of 15 to 40, so their CPU-seconds are from a busy host.
  The remaining rows had not finished when these figures were taken.
- The unit testbenches were written by the units' designers with expected values from
  the reference model over DPI-C or from the standard, except those of `kul_fifo` and the
  older tests of `kul_regs`. The top-level cases and the model were written without the
  RTL.
- After a stop, the coefficient blocks of a dropped macroblock can reach `kul_ec` after
  the recovery picture has started (two block groups in `axi_error`). The design
  specification allows this only implicitly: its section on restart and stop lets issued
  macroblocks drain and has `kul_ec` drop them by epoch, and the next picture waits only
  for write responses. The stage monitor follows this reading and counts such groups as
  dropped.
- "Many slices at the CPB limit" has no case: at the smallest CPB the underflow guard
  forces from the first macroblocks, so a picture has few slices. `slice_rc_cpb_limit`
  covers the limit itself, and unit `kul_rc` the slice-header allowance.
- `kul_fetch`'s unit testbench checks its stall output only in the cycles that its ports
  decide (12,818 high and 81,772 low on seed 1). It leaves 784 cycles open, in which the
  oldest waiting macroblock has its rows and a later one does not, and it cannot reach a
  macroblock whose group is buffered while its rows are missing, which needs a row count
  that goes back.
- The restart cost at 176x144 was estimated with SLICE_MAX 640 and 700, not 1500.
- Parameter sets and SEI are written four bytes a cycle.
- `intra_width2_slow` (32x48 at fixed QP 22, the bitstream sink ready in 30% of cycles)
  misses the intra-only latency target by 26 cycles after two attempts, the best figure
  being 1,604 cycles (the second attempt changed no RTL on this path): row 0 of picture 2 takes 1,606
  cycles from its last pixel against 1,580. The row's pixels arrive while picture 1 still
  has three macroblocks to reconstruct, and a picture starts only once the previous one
  has been written and reported. So the first row of a picture waits 585 cycles for the
  previous picture's last macroblocks, 46 cycles for the turnaround between pictures
  (35 in `kul_nal` to close the picture, 14 of them waiting for the filler answer that
  `kul_rc` gives after the average QP, and 11 in `kul_mb_ctrl` to the first issue), and
  then 496 cycles from issue to the end of reconstruction of macroblock 0, because the
  intra estimate of the first macroblock of a picture overlaps no reconstruction. Within
  a picture a macroblock costs 254 cycles, and the row's last 225 cycles run from the
  reconstruction of macroblock 1 through `kul_ec` to the slice's last byte. The
  parameter sets are not on this path (they have left about 480 cycles before the first
  macroblock's fields), nor is the sink, which takes the last byte of picture 1 nine
  cycles after its slice end. Closing the gap needs the next picture to start before the
  previous one is reported, which `kul_nal` alone cannot do.
- The intra-only latency target is specified for a sink that takes one byte a cycle
  (`tready` in 25% of cycles), and the cases at that bound, at 30% and at 50% meet it. A
  sink that only keeps up with the top rate (`tready` in 2% of cycles) does not:
  `intra_latency_w2_sink2` takes up to 7,126 cycles against 1,580,
  `intra_latency_w3_sink2` 10,138 against 2,370 and `intra_latency_qcif_sink2` 119,849
  against 8,690. Rate control lets the first pictures through at several times the
  average (13,881 bytes against 3,055 a picture at 176x144 with the half-second CPB),
  and such a sink drains a picture only within the CPB delay. These three cases stay in
  the list as known.
- Intra macroblocks in P pictures: the three review configurations (an intra B beside a
  static macroblock, an intra C with a distinct D, an Intra4x4 block with an inter left
  and a mode-0 upper neighbour) are covered by one content case, `p_intra_pan_cells`,
  in which the model counts each of them a few times a picture (3, 18 and 9), and by the
  unit testbenches of `kul_fme`, `kul_ime`, `kul_ipe` and `kul_rec`, not by separate
  directed top-level cases. On P pictures the mode decision notice of `kul_rec` now waits
  for the intra estimate, so a late estimate delays the skip candidate of the next
  macroblock. No case has shown a cycle cost from it (the 720p figures are unchanged).
- The two-core time of `make ci` was measured only on an earlier commit and a busy
  machine. On this eight-core machine, quiet, `.ci/run` on a clean clone of 85af604 took
  22.9 minutes (1,371 seconds, 9,784 CPU-seconds, 538 passed and 0 failed with the four
  known latency failures apart). Restricted to two cores (`taskset -c 0,1 bash .ci/run`)
  on daf5fc3, while the other six cores ran synthesis, layout and simulation at a load
  average of about 30, it took 98.9 minutes (5,935 seconds, 10,932 CPU-seconds, 524
  passed, 0 failed), against the 100-minute aim. By kind, the mutants took 4,582
  CPU-seconds of that run, the cases 2,384, the unit entries 1,870, the testbench builds
  865 and the proofs 741. Since daf5fc3 unit tests and the M44 proof were added and the
  `kul_dbf` stop tests joined the `kul_dbf` build. A two-core run of 85af604 was not made.
