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
`N passed, N failed`. Single targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build and checks for latches, loops and driver faults |
| `make test` | Every test of `dv/tests/tests.list` not marked `regress`, in parallel |
| `make regress` | `make ci` and the cases marked `regress` in the test list, before a release |
| `make unit U=kul_dma` | One unit testbench |
| `make top`, `make top_intra` | The testbench binaries of the two builds |
| `make model` | The reference model's command-line encoder |
| `make formal` | The SymbiYosys proofs |
| `make mutants` | The planted-fault table on copies of the RTL |
| `make coverage` | Line, branch and cover-point report of the last `make test` or `make ci` run built with `COVERAGE=1` |
| `make synth` | Synthesis and timing on ASAP7 (`make synth U=<unit>` for one unit) |

`make ci` is the run of every landing, and it covers every target of the requirements with
at least one measurement. Cases that repeat a CI measurement on further rates, longer runs
or larger pictures are marked `regress` in `dv/tests/tests.list` and run in `make regress`,
which is the same pool with those cases added. In CI a case of the known-issues list is
stopped after 15 minutes and any other case after 40.

| Run | Top-level cases with a stated target |
| --- | --- |
| `make ci` | `p720_fixed_qp` and `p_intra_cut_720p` (cycles per macroblock at 1280x720, the second after a scene cut), `rc_1mbps` (rate window), `intra_rc_low`, `intra_rc_high` and the `intra_latency_*` cases (intra-only latency), and every other case not marked `regress` |
| `make regress` | All of the above, and `p720_perf`, `p720_pan_limits`, `p720_1mbps`, `hd_1080`, `slice_720p_1500`, `static_1mbps`, `rc_20mbps`, `rc_100mbps`, `rc_61440_pan`, `rc_61440_cut`, `rc_306048_pan`, `rc_306048_cut`, `intra_rc_733k`, `intra_rc_122k`, the known cases `rc_3072_pan` and `rc_3072_cut`, and the 60-picture model runs at 1920x1080 (`model hd`) and 3840x2160 (`model uhd`) |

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
| Reconstruction, cycles per macroblock (worst) | 330 | 254 | `make unit U=kul_rec` |
| Intra estimation, cycles per macroblock (I and P pictures) | 330 | 236 to 246 | `make unit U=kul_ipe` |
| Deblocking, cycles per macroblock | 330 | 103 to 123 | `make unit U=kul_dbf` |
| Coder, densest macroblock (384 coefficients) | about 230 | 229 | `make unit U=kul_ec` |
| Read bursts in flight at 200 cycles of latency | at least 32 | 32 | `make unit U=kul_dma` |
| Proofs | all pass | `nal_hold_prove`, `mb_ctrl_done_prove`, `dma_rd_route4_prove`, `mutant_m16_prove`, `mutant_m17_prove`, `mutant_m31_same_netlist`, `mutant_m34_equiv_netlist` and their cover entries pass, each run alone; `nal_stream_prove` fails (known). The whole `make formal` ran on 4b5315f, before the M31 and M34 entries: every entry passed but `nal_stream_prove`, which was still undecided after 417 seconds of `abc pdr` when it was stopped, and which CI stops after 5 minutes as a known failure (`make regress` gives it 20). Unbounded: `kul_fifo`, `kul_dma_split`, `kul_dma_rd` routing at 4 bursts in flight, `kul_nal_hold`, `kul_mb_ctrl` done records, mutants M16, M17 and M29; bounded at 12 cycles: `kul_dma` per command | `make formal` |
| Planted faults M31 to M43, drawn from the files added since the first draw | each killed or proved equivalent, at most two waived in the whole table | 10 killed (M33 by the new `slice_limit_tail_emulation`), M31 and M34 proved equivalent, M38 waived | `make mutants` (these rows run one at a time) |
| CBR rate over each 30-picture window, 60 pictures at 176x144 | within 3% | 1 Mbit/s: +0.35% and +0.11% (`rc_1mbps`, model) | `make test` |
| The same, further rates | within 3% | 1 Mbit/s: 0.00% and 0.00% (`static_1mbps`, model); 20 Mbit/s: 0.00% and 0.00% (`rc_20mbps`, model); 100 Mbit/s: 0.00% and 0.00% (`rc_100mbps`, model); the 4Kp30 bits a macroblock of 20 Mbit/s (61,440 bit/s): 0.00% and 0.00% (`rc_61440_pan`, model), 0.00% and +0.09% (`rc_61440_cut`, model); of 100 Mbit/s (306,048 bit/s): +0.71% and +0.27% (`rc_306048_pan`, model), +1.36% and -0.48% (`rc_306048_cut`); of 1 Mbit/s (3,072 bit/s): +133.85% and +95.31% (`rc_3072_pan` and `rc_3072_cut`, model, missed) | `make regress` |
| Intra-only build, CBR rate over each 30-picture window, 60 pictures at 176x144 | within 3% | 733,312 bit/s (240 Mbit/s at 3840x2160): +0.71% and +0.31% (`intra_rc_733k`, model); 122,880 bit/s: 0.00% and +0.55% (`intra_rc_122k`, model) | `make regress` |
| CBR rate over each 30-picture window, 60 pictures at 3840x2160, a pan with a cut at picture 20, reference model | within 3% | 100 Mbit/s: +0.55% and +0.32%, decoder output equal to the model's reconstruction; 1 Mbit/s: 0.00% and 0.00%, every P picture forced from macroblock 0 or 4 and filler holding the rate. 20 Mbit/s not yet run. | `make regress` (`model uhd`) |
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
rather than the average QP. Of the rate cases, only `rc_306048_cut` was rerun at the top
level since then. The rate windows marked "model" come from the reference model's stream
of the same case, which the top-level case must match byte for byte, checked by the same
stream checker. The cycle figures of the rate cases are from before the change.

### Coverage

The figures below come from four unit testbenches alone, each run with
`make unit U=<unit> COVERAGE=1` and merged by `scripts/coverage.py`, the report behind
`make coverage`. The whole test list has not been run instrumented, so there is no
whole-RTL figure yet. The target is 90% of lines and of branches.

| Unit | Lines | Branches | Cover points these runs reach but do not hit |
| --- | --- | --- | --- |
| `kul_nal` (with its ring writer, packer, size tracker and item queue) | 606 of 616 (98.4%) | 327 of 353 (92.6%) | `nal.hd_1080_cropped` |
| `kul_regs` | 317 of 317 (100%) | 157 of 157 (100%) | `regs.abort_while_stopping` |
| `kul_dma` | 106 of 106 (100%) | 55 of 55 (100%) | `dma.read_decerr`, `dma.write_decerr` |
| `kul_fifo` and the RAM wrapper | 74 of 74 (100%) | 37 of 37 (100%) | |

The cover points of `kul_ec` were counted in one run of its testbench built with the cover
points but without the RTL line counters (the failure described under "Known issues").
That run hits all eleven CAVLC points (sixteen coefficients, level_prefix 14 and 15 at
suffixLength 0, the first level after 0, 1 and 2 trailing ones, and the five coeff_token
tables), every neighbour point of the frame encoder, every partition, P_Skip, I_PCM in I
and P pictures, QP 0 and 51, both skip-run ends of `kul_ec`, and every Intra16x16 and
chroma mode in I pictures. It leaves Intra4x4 and Intra8x8 modes 1 to 8 unhit, as no record
of that testbench carries them, and all `in_p_picture` points, which are known. The
row-slice points of the intra-only build were not counted, because no run of that build
was instrumented.

The counters cost 38% more CPU time in the `kul_ec` testbench (7.8 against 5.6 seconds,
one run each on a loaded machine). No top-level case has been run instrumented.

### Synthesis

Each block was synthesized on its own at the shipped configuration (4096 pixels wide,
`max_width_mbs` 256, `win_slots` 20) with the flow's synthesis and timed by OpenSTA at the
slow corner with the 2604 ps clock, an ideal clock and no wire load. Port delays take 30%
of the period, so a path from an input port to an output port has 1042 ps. The RAM
wrappers map every array of more than 4096 bits to the platform's macros. Yosys leaves
some nets with a few hundred loads unbuffered, which placement buffers, so the timing run
also reports the worst slack after the resizer's pre-placement buffering, the better
guide to the layout. Every row was measured by `make synth U=<block>` at the commit
given; `syn/README.rst` has the memories one by one. The large units and the tops keep
the hierarchy at a few submodules (parts), which are synthesized on their own and linked
into one netlist before timing, so the paths between the parts are timed as well.

| Block | Cells | Area (um^2) | RAM macros | Worst slack (ps) | After buffering (ps) | Worst path, start to end | Commit |
| --- | --- | --- | --- | --- | --- | --- | --- |
| `kul_regs` | 14,599 | 2,076 | none | +101 | +77 | `apb_req_i[4]` to `apb_rsp_o[0]` | 2b28102 |
| `kul_mb_ctrl` | 11,262 | 1,531 | none | +1015 | +952 | `avg_qp_i[0]` to `done_o[0]` | 2b28102 |
| `kul_rc` | 21,757 | 2,974 | none | +618 | +488 | `commit_i[0]` to `u_mb.cum_bits_q[223]` | 2b28102 |
| `kul_dma` | 38,139 | 5,210 | none | +1383 | +1337 | `axi_rsp_i[131]` to a read-tracking FIFO count | 2b28102 |
| `kul_fetch` | 16,406 | 3,136 | 4 fakeregfile_128x64 | +527 | +499 | `pic_i[430]` to `dma_req_o[1]` | 2b28102 |
| `kul_refwin` | 54,807 | 34,768 | 80 fakeram7_128x64 | +508 | +369 | `pic_i[65]` to `strip_q[254]` | 02b5d86 |
| `kul_ipe` | 105,577 | 13,591 | none | +217 | +189 | `in_token_i[11]` to `mb_up_left_q` | 2b28102 |
| `kul_ec` | 24,840 | 3,713 | 2 fakeregfile_128x64 | +859 | +863 | `blk_i[210]` to `luma_tc_q[28]` | 2b28102 |
| `kul_nal` | 41,126 | 5,854 | none | -89 | -332 | `u_check.u_hold.read_q` to `u_ring.push_ptr_q`, through the filler start | d7d035c |
| `kul_dbf` | 64,704 | 17,481 | 30 fakeregfile_128x64, 2 fakeregfile_64x64 | +230 | +203 | `in_rec_i[512]` to `in_ready_o` | 2b28102 |
| `kul_nal_stream` | 8,462 | 951 | none | +592 | +457 | `fill_valid_i` to `fill_ready_o` | 2b28102 |
| `kul_stream_in` | 33,431 | 57,236 | 192 fakeregfile_128x64 | -6132 | +1014 | one column bit to the read address of all 192 line-buffer macros | 02b5d86 |
| `kul_stream_pass` | 2,729 | 1,059 | 3 fakeregfile_64x64 | +1395 | +1349 | `out_ready_i` to its beat buffer | 02b5d86 |
| `kul_ime` | 1,171,794 | 144,379 | 2 fakeregfile_128x64, 6 fakeregfile_32x46 | +493 | not finished | `pic_i[62]` to `pest_q[15]` | 01fea52 |

The register block was measured again after its last change at +380.8 ps (c4f6054), and
`kul_fetch` at +363.8 ps.

The search array of `kul_ime` is 32 instances of `kul_ime_lane`, one a candidate. The
linked `kul_ime` netlist has 1,171,794 cells and 144,379 um^2, with 2 fakeregfile_128x64
and 6 fakeregfile_32x46 macros, and its worst setup slack is +492.7 ps, from the picture
parameters to the vector predictor (`pic_i[62]` to `pest_q[15]`, 01fea52). The worst
internal path is +1078.4 ps, from `slot_q` to the same register. The resizer's
buffering of this netlist had not finished when these figures were taken, so `kul_ime`
has no figure after buffering. The lane alone (its inputs with the 30% port delay)
times at +828.9 ps, +788.8 ps after buffering, from the source pixels through the
absolute differences to the row sums (`src_i[496]` to `row_sum_q[158]`). `kul_fme`,
`kul_rec`, `kul_ipe` in parts and both tops were not measured (see the known issues).
The cells by submodule, from the linked netlist:

| Unit | Submodule | Instances | Cells each | Cells |
| --- | --- | --- | --- | --- |
| `kul_ime` | `kul_ime_lane` (differences to partition SADs) | 32 | 33,230 | 1,063,360 |
| `kul_ime` | own logic (reference array, vector costs, minimum) | 1 | 108,434 | 108,434 |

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

### Layout

`make pnr U=<block>` takes a block through the stock OpenROAD flow on ASAP7 from the
same `syn/config.mk` and `syn/constraint.sdc` (minimum and maximum delays on every input
and output port), and `scripts/synth.sh` reads the routed timing at both corners and the
router's DRC count from the flow's reports. One block has been laid out so far, whole, at
the shipped configuration.

| Block | Instances (no fill) | Area (um^2) | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | Router DRC violations | Commit |
| --- | --- | --- | --- | --- | --- | --- |
| `kul_mb_ctrl` | 14,236 | 1,708 | +803.9 / +991.7 | +82.7 / +37.9 | 0 | 37bc0e1 |

The run took about two and a half hours with two threads on a shared machine. No other
unit and neither top has been laid out (see the known issues).

## Known issues

- Coverage is not yet part of `make ci`, and no line, branch or cover-point figure of the
  whole test list has been measured. With Verilator's coverage counters (`COVERAGE=1`)
  the `kul_ec` testbench fails `random_pictures` and takes 231 cycles for its densest
  macroblock instead of 229, so the instrumented build does not simulate the same design
  and the test builds stay uninstrumented by default. The line counters in the RTL cause
  it: with them off for every RTL file, the bound cover points alone leave all 13 tests
  passing, and with them off for the three `kul_cavlc_*` files alone the tests pass too. Turning
  them off for `kul_ec.sv`, `kul_ec_pack.sv`, `kul_ec_block.sv` or `rtl/common` alone
  does not remove the difference, so the counters inside the CAVLC functions, scan or
  length stage change the simulation.
  The `in_p_picture` cover points of the intra modes stay in `dv/cover/known.tsv`: no
  instrumented run has been made since intra macroblocks in P pictures were built.
- Coverage has been measured on four unit testbenches only (see "Coverage" under
  "Measured results").
- The 3840x2160 model run at 20 Mbit/s (`model uhd`) has not been run, so the rate
  target at 4K is shown at 100 and 1 Mbit/s only. One rate takes 30 to 35 minutes of
  the model on the shared machine. At 1 Mbit/s the underflow guard forces every P
  picture from its first macroblocks, so that run shows the guard and the filler rather
  than the picture QP control.
- At 3,072 bit/s, the 4Kp30 bits a macroblock of 1 Mbit/s, no controller meets the 3%
  window at 176x144 (`rc_3072_pan`, `rc_3072_cut`: +133.85% and +95.31%). The smallest P
  access unit, a picture-timing SEI and one slice of skipped macroblocks, is 200 bits
  against 102 bits a picture, so the CPB underflows from picture 26. The IDR CPB bound
  forces a CPB of at least 7,824 bits there.
- With a CPB of one second or less at 61,440 bit/s the underflow guard forces about 95%
  of the macroblocks, because eight macroblocks in flight at 3,300 bits each exceed two
  thirds of the fullness. The rate then holds through filler.
- `kul_nal` misses timing after synthesis by 89 ps (332 ps after the resizer's
  buffering) on an internal path from the item queue's pointers through its empty flag,
  the filler start and the ring writer's push into `push_ptr_q`. The ring fields and the
  free space are registered, so no path from `ring_i` reaches a ready or another port.
  Before that change the worst path ran from `ring_i` through the free-space compare and
  the stop's drop into the ring writer's picture byte count, at -686 ps (-828 ps after
  buffering, 42,440 cells, commit 5204af7).
- `kul_ime` is timed before buffering only (+492.7 ps), because the resizer had not
  finished on its 1,171,794 cells. `kul_fme`, `kul_rec`, `kul_ipe` in parts and both
  whole tops have not been synthesized and timed, so their timing at 384 MHz is a design
  intent, not a measurement. Sub-unit arithmetic has not been checked
  against its schedule for folding. `kul_rc_mb`'s new stages were not synthesized again.
  Only `kul_mb_ctrl` has been laid out (`make pnr`), the gate-level checks of the
  netlists (one top-level case, and leaving reset from unknown state in Icarus) have not
  run, and no other unit nor either top has a layout.
- `kul_nal_stream` lost the four bytes of a data beat that loaded in the same cycle as a
  pending cut beat, after an abort whose cut beat still waited at the port when the next
  picture started. A pending cut now goes first, and a stop in the cut's own cycle adds
  no second cut. `formal_nal_stream_prove` stays in the known list, because the proof of
  the fixed writer has not yet finished (it ran for at least 8 minutes without a
  counterexample). Its cover entry, the unit test and the intra cases pass.
- `kul_refwin` has no proof. Its slot ownership (a strip never replaced or written while a
  reader holds it) is checked only by assertions in its unit testbench, and no bound on
  the release of a fetched strip is checked. The DMA read path is proved for routing and
  order only. Its command-level checks are bounded at 12 cycles.
- Mutant M38 (the reset value of `left_mv_q` in `kul_fme_neighbours`) is waived, because
  the value is overwritten before any read and no legal stimulus reaches it. It is not
  proved. M03, M16, M17, M29, M31 and M34 survive their tests and are proved equivalent
  (`dv/mutants/equivalent.tsv`). For M16 and M17 the proofs cover the sequencer state,
  and that the registers fed from it are read only in later states was checked by
  reading the RTL. The M34 check reads the mutant with slang's out-of-range index error
  turned off. Files added with the splits and features before the limited draw
  (`kul_rec_nbr`, `kul_rec_pix`, `kul_rec_result`, `kul_rec_bits`, `kul_rc_mb`,
  `kul_mb_slice`, `kul_dma_bursts`, `kul_dma_rd_track`, `kul_nal_stream`,
  `kul_stream_in`, `kul_stream_pass`) have no rows of their own.
- The unit testbenches were written by the units' designers with expected values from
  the reference model over DPI-C or from the standard, except those of `kul_fifo` and the
  older tests of `kul_regs`. The top-level cases and the model were written without the
  RTL.
- `kul_nal.sv` (622 lines) and `kul_fme.sv` (617) are slightly past the 600-line split
  guide.
- With `KUL_STAGES=1` the stage monitor follows the model's picture numbers after a stop,
  and `abort_mid` passes on every channel, but `axi_error` fails `stage_ec_blk` (85 of 261
  block groups from picture 2 on). `kul_ec` drains the blocks of a dropped macroblock of
  the stopped attempt after the recovery picture has started, and the monitor counts them
  to the recovery's first macroblock. The test list has no entry that runs a case with
  the monitor.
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
  misses the intra-only latency target by 24 cycles: row 0 of picture 2 takes 1,604
  cycles from its last pixel against 1,580. The item queue of `kul_nal` used to hold
  each macroblock's bytes until its size check while the slow port stood idle (1,733
  cycles). The intra build now releases them at once. The cause of the remaining miss,
  in the first row of a picture, has not been analysed.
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
- `make ci` takes longer than its aims. On this 8-core machine restricted to six cores
  it took 41 minutes (2,475 seconds, 12,645 CPU-seconds, 492 passed and 0 failed with
  the five known failures apart, commit 4105b57), against the half-hour aim, with other
  work on the remaining cores. Restricted to two cores (`taskset -c 0,1 bash .ci/run`) it
  took 101 minutes (6,057 seconds, 10,356 CPU-seconds, commit d753197, which had neither
  the 13 new mutant rows nor the fixes of five entries that failed there), against the
  100-minute aim. Since then a known proof is stopped after 5 minutes instead of 20 and
  the mutants of the slowest testbenches run first, which was not timed. The largest
  entries are the elaboration (683 CPU-seconds), the top-level build (1,108), the
  `kul_rec` mutants (220 to 580 each, eight of them), whose unit testbench is compiled
  again for every copy, the `kul_rec` unit testbench (401) and `p720_fixed_qp` (375).