# Kullu-AVC

Kullu-AVC is an H.264 High-profile CAVLC video encoder for 4:2:0 8-bit video, written in
SystemVerilog. The frame encoder `kul_enc_top` codes I and P pictures from NV12 frames in
memory into an Annex B byte stream, with full-search quarter-sample motion estimation over
±64 by ±32, the 4x4 and 8x8 transforms, the deblocking filter and CBR rate control. It is
one macroblock pipeline on a single clock, with a 128-bit AXI4 master for memory and APB
for control.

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
| `rtl/` | RTL, one module per file, with `kul_enc.f` listing the frame encoder |
| `dv/model/` | C reference model, command-line encoder and DPI-C functions |
| `dv/tb/` | Top-level testbench and bus-functional models |
| `dv/unit/` | Unit testbenches |
| `dv/tests/` | Test list and test cases |
| `doc/` | Specification and design documents |
| `syn/` | Synthesis and layout configuration for ASAP7 |
| `sw/` | Register header |
| `scripts/` | Lint, elaboration, test, mutant and synthesis scripts |

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, gcc and ffmpeg (Debian's
`ffmpeg` package for the decoder and the lavfi test sources).

The test command is `make ci`. It runs `make lint`, `make elab`, `make test` and the
mutants of the units whose own tests pass, and ends with a line `N passed, N failed`.
Single targets:

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the frame encoder |
| `make elab` | Yosys reads the whole design and checks for latches, loops and driver faults |
| `make test` | Every test of `dv/tests/tests.list`, in parallel |
| `make unit U=kul_dma` | One unit testbench |
| `make model` | The reference model's command-line encoder |
| `make mutants` | The planted-fault table (deliberate test bugs on copies of the RTL) |
| `make synth` | Synthesis and timing on ASAP7 |

## Features

These work and are tested at the top level against the reference model and ffmpeg's
decoder (see "Measured results" for the runs):

- I (IDR) and P pictures, one slice a picture, 16 to 4096 by 16 to 2304 pixels, with
  cropping of sizes that are not multiples of 16
- Full integer search over -64..+63 by -32..+31 with 32 candidates a cycle, partitions
  16x16, 16x8, 8x16 and 8x8, half- and quarter-sample refinement with SATD costs, the
  P_Skip candidate and the P_Skip conversion against final neighbours
- Intra4x4, Intra8x8 and Intra16x16 with the four chroma modes, estimated on source pixels
- The 4x4 and 8x8 transforms, the DC transforms, dead-zone quantization and reconstruction
  exact to the standard at every QP from 0 to 51
- The deblocking filter with its offsets, or disabled
- CAVLC with the High-profile level escapes, Exp-Golomb macroblock syntax, SPS, PPS,
  slice headers, emulation prevention and the Annex B byte stream into a ring buffer
- Rate control with the CPB model, buffering-period and picture-timing SEI, and filler
- APB registers with the command and done queues, interrupts and the ring pointers
- An AXI4 master with 32 read and 8 write bursts in flight, and the source row count with
  its picture tag

## Measured results

Each figure names the make target that measured it, on the fixed seeds of the test list.

| Figure | Target | Measured | Measured by |
| --- | --- | --- | --- |
| Average cycles per macroblock, 1280x720 P pictures, full search, 200-cycle read latency | at most 370 | 331.2 (`p720_fixed_qp`, two P pictures, fixed QP 26) | `make test` |
| Average cycles per macroblock, 176x144 P pictures | | 367 to 371 | `make test` (each 176x144 case) |
| Integer search, cycles per macroblock | 330 | 321 | `make unit U=kul_ime` |
| Refinement, cycles per macroblock (16x16 to 8x8) | 330 | 243 to 318 | `make unit U=kul_fme` |
| Reconstruction, cycles per macroblock (worst, average) | 330 | 254, 138 | `make unit U=kul_rec` |
| Intra estimation, cycles per macroblock | 330 | 236 to 246 | `make unit U=kul_ipe` |
| Deblocking, cycles per macroblock | 330 | 103 to 123 | `make unit U=kul_dbf` |
| Coder, densest macroblock (384 coefficients) | about 230 | 229 | `make unit U=kul_ec` |
| Read bursts in flight at 200 cycles of latency | at least 32 | 32 | `make unit U=kul_dma` |
| CBR rate over each 30-picture window, 60 pictures at 176x144 | within 3% | 1 Mbit/s: +0.88% and -0.17% (`rc_1mbps`), 0.00% and 0.00% (`static_1mbps`); 20 Mbit/s: 0.00% and 0.00% (`rc_20mbps`) | `make test` |

Post-synthesis worst setup slack at the slow corner, 2604 ps clock, ideal clock and no
wire load, measured by `make synth U=<unit>` (the flow's synthesis and OpenSTA):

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

These were measured on the RTL before the last changes to `kul_regs`, `kul_fetch`,
`kul_dbf`, `kul_nal` and `kul_rec`, and they have not been repeated.

## Known issues

- The slice size limit and the slice restart are not built. A nonzero SLICE_MAX is
  refused as an invalid command.
- The intra-only build (`kul_enc_intra_top`, `kul_stream_in`) is not built. Its ports
  are specified, and lint covers only the frame encoder.
- An abort or AXI error does not drop the macroblocks in flight. The stopped picture is
  coded to its end through the pipeline (the fetch no longer waits for source rows), its
  record carries status 1 or 2, the queued commands are discarded and IDR is required
  next. The stop still waits for ring space, so an abort with a full ring waits for
  software. Only the AXI-error path has a top-level case (`axi_error`).
- The rate-control case at 100 Mbit/s (`rc_100mbps`) has not completed a run yet, and
  `p720_perf` (720p at 100 Mbit/s with rate control) stops after its first picture: the
  testbench sees no further ring data. Both stay in the list as known issues.
- Rate control cannot prevent a CPB underflow on a picture that needs more bits than the
  buffer holds even at QP 51, because QP is its only control.
- Filler and parameter sets are written four bytes a cycle, not at the full beat rate.
- `kul_fme`, `kul_ime`, `kul_ipe`, `kul_rec` and `kul_nal` have not been synthesized, so
  their timing at 384 MHz is a design intent, not a measurement. No layout (`make pnr`)
  has completed, and the gate-level reset check has not run.
- The line and branch coverage target is not built.
- The unit testbenches were written by the units' designers with expected values from
  the reference model over DPI-C or from the standard, except those of `kul_regs` and
  `kul_fifo`. The top-level cases and the model were written without the RTL.
- `kul_rec.sv` (about 1,100 lines), `kul_dbf_core.sv` and `kul_fme.sv` are past the
  600-line split guide.
- PERF_MBS counts the macroblocks of pictures with status 0 only.
- With `KUL_STAGES=1` the stage monitor flags the `ec_bits` channel on I_PCM macroblocks,
  because `kul_nal`, not `kul_ec`, inserts the PCM alignment bits that the model's trace
  includes.
- A write to RING_BASE or RING_SIZE resets the read pointer but not the encoder's write
  pointer.
