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
