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
jobs, and ends with a line `N passed, N failed`. Single targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build and checks for latches, loops and driver faults |
| `make test` | Every test of `dv/tests/tests.list`, in parallel |
| `make unit U=kul_dma` | One unit testbench |
| `make top`, `make top_intra` | The testbench binaries of the two builds |
| `make model` | The reference model's command-line encoder |
| `make formal` | The SymbiYosys proofs |
| `make mutants` | The planted-fault table on copies of the RTL |
| `make synth` | Synthesis and timing on ASAP7 |

## Features

These work and are tested at the top level against the reference model and ffmpeg's
decoder (see "Measured results" for the runs):

- I (IDR) and P pictures, 16 to 4096 by 16 to 2304 pixels, with cropping of sizes that
  are not multiples of 16
- Full integer search over -64..+63 by -32..+31 with 32 candidates a cycle, partitions
  16x16, 16x8, 8x16 and 8x8, half- and quarter-sample refinement with SATD costs, the
  P_Skip candidate and the P_Skip conversion against final neighbours
- Intra4x4, Intra8x8 and Intra16x16 with the four chroma modes, estimated on source pixels
- The 4x4 and 8x8 transforms, the DC transforms, dead-zone quantization and reconstruction
  exact to the standard at every QP from 0 to 51, and the I_PCM fallback
- The deblocking filter with its offsets, or disabled
- CAVLC with the High-profile level escapes, Exp-Golomb macroblock syntax, SPS, PPS,
  slice headers, emulation prevention and the Annex B byte stream into a ring buffer
- Rate control with the CPB model, buffering-period and picture-timing SEI, filler at
  sixteen bytes a cycle, and the underflow guard, which forces the cheapest coding of the
  rest of a picture once its bit reserve is reached, with IDR commands refused when the
  CPB is too small for a forced picture
- APB registers with the command and done queues, interrupts and the ring pointers
- An AXI4 master with 32 read and 8 write bursts in flight, and the source row count with
  its picture tag
- The intra-only build, with row slices, the stream input with its two-row line buffer
  and the stream output with `tlast` on every NAL unit

## Measured results

Each figure names the make target that measured it, on the fixed seeds of the test list.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Average cycles per macroblock, 1280x720 P pictures, full search, 200-cycle read latency | at most 370 | 331.2 (`p720_fixed_qp`, two P pictures, fixed QP 26) | `make test` |
| Average cycles per macroblock, 176x144 P pictures with rate control | | 368.2 (`rc_1mbps`), 370.7 (`static_1mbps`), 439.2 (`rc_20mbps`, filler included) | `make test` |
| Integer search, cycles per macroblock | 330 | 321 | `make unit U=kul_ime` |
| Refinement, cycles per macroblock (16x16 to 8x8) | 330 | 242 to 317 | `make unit U=kul_fme` |
| Reconstruction, cycles per macroblock (worst) | 330 | 254 | `make unit U=kul_rec` |
| Intra estimation, cycles per macroblock | 330 | 236 to 246 | `make unit U=kul_ipe` |
| Deblocking, cycles per macroblock | 330 | 103 to 123 | `make unit U=kul_dbf` |
| Coder, densest macroblock (384 coefficients) | about 230 | 229 | `make unit U=kul_ec` |
| Read bursts in flight at 200 cycles of latency | at least 32 | 32 | `make unit U=kul_dma` |
| CBR rate over each 30-picture window, 60 pictures at 176x144 | within 3% | 1 Mbit/s: +0.88% and -0.17% (`rc_1mbps`), 0.00% and 0.00% (`static_1mbps`); 20 Mbit/s: 0.00% and 0.00% (`rc_20mbps`); 100 Mbit/s: 0.00% and 0.00% (`rc_100mbps`) | `make test` |
| Intra-only build, worst cycles from a row's last input beat to its slice's last byte, 176x144 | at most two row times (8,690) | 5,463 (`intra_rc_low`), 5,376 (`intra_rc_high`) | `make test` |

Post-synthesis worst setup slack at the slow corner, 2604 ps clock, ideal clock and no
wire load, measured by `make synth U=<unit>` (the flow's synthesis and OpenSTA) on earlier
RTL of these units:

| Unit | Cells | Worst slack (ps) |
| --- | --- | --- |
| kul_regs | 13,702 | +194 |
| kul_mb_ctrl | 3,714 | +1012 |
| kul_rc | 13,565 | +605 |
| kul_dma | 38,417 | +1406 |
| kul_fetch | 16,605 | +381 |
| kul_refwin | 55,069 | +525 |
| kul_ec | 25,082 | +780 |
| kul_dbf | 64,518 | +166 |

All eight units have changed since, and the figures have not been repeated.

## Known issues

- The slice size limit is only partly built. `kul_mb_ctrl` starts a new slice at issue by
  the early-close rule, but the exact size check of every macroblock and the slice
  restart in `kul_nal` are not built, so a slice can exceed SLICE_MAX. The six `slice_*`
  cases fail on that and stay in the list as known issues.
- An abort or AXI error still codes the stopped picture to its end. Dropping the
  macroblocks in flight by epoch is built in `kul_mb_ctrl` (unit tests) and `kul_dbf`
  (unit `kul_dbf_stop`), but it is switched off in `kul_enc_top` because `kul_nal` cannot
  yet close a slice at a stop, so a stop still waits for ring space.
- In the intra-only build an abort ends the open output packet (unit `kul_nal_stream`),
  but `kul_nal` ignores the stop, so the stopped picture does not end.
- `p720_perf` (720p with rate control at 100 Mbit/s) stops about 100 cycles after reset
  on the assertion `count_bound` of `kul_nal_size`, before its first picture, so it stays
  a known case.
- `intra_abort` fails because the stopped picture of the intra-only build does not end.
- A write to RING_BASE or RING_SIZE resets the read pointer but not the encoder's write
  pointer. `kul_regs` gives the pulse (`ring_reset_o`), and `kul_nal` does not take it yet.
- Parameter sets and SEI are written four bytes a cycle.
- The underflow guard allows 1024 bits for every header of a picture. With a small
  SLICE_MAX a picture has many slice headers, and the allowance is then not a bound.
- In the intra-only build every command is an IDR command, and every IDR restarts the
  rate control's sequence state, so the CPB model does not carry from picture to picture.
- `kul_rec`'s exact bit count of a forced Intra16x16 macroblock in a P picture leaves out
  the P-slice offset of mb_type. Such a macroblock is never I_PCM, so only the count is
  inexact.
- `kul_fme`, `kul_ime`, `kul_ipe`, `kul_rec`, `kul_nal` and the intra build's units have
  not been synthesized, so their timing at 384 MHz is a design intent, not a measurement.
  No layout (`make pnr`) has completed, and the gate-level reset check has not run.
- The line and branch coverage target is not built.
- Two mutants are waived, with the reasons in `dv/mutants/waivers.tsv`: M16 and M17 are
  reset values that are overwritten before they are read, and their proofs have not
  completed. M03 and M29 survive their tests and are proved equivalent
  (`dv/mutants/equivalent.tsv`).
- The unit testbenches were written by the units' designers with expected values from
  the reference model over DPI-C or from the standard, except those of `kul_regs` and
  `kul_fifo`. The top-level cases and the model were written without the RTL.
- `kul_dbf_core.sv` is past the 600-line split guide.
- With `KUL_STAGES=1` the stage monitor's picture numbers run one ahead of the model's
  traces after an error or an abort, so it cannot be used on `axi_error` or `abort_mid`.
- `make ci` takes about 60 minutes on an 8-core machine (290 CPU-minutes), against the
  half-hour aim, and would take about four hours on 2 cores. Most of it is the 60-picture
  rate-control cases and the 720p cases, whose P pictures simulate at about 3,000 cycles a
  second, and the mutant builds.
