# Kullu-AVC

Kullu-AVC is an H.264 High-profile CAVLC video encoder for 4:2:0 8-bit video, written in
SystemVerilog. The frame encoder `kul_enc_top` codes I and P pictures from NV12 frames in
memory into an Annex B byte stream, with full-search quarter-sample motion estimation over
±64 by ±32, the 4x4 and 8x8 transforms, the deblocking filter and CBR rate control. It is
one macroblock pipeline on a single 384 MHz clock, with a 128-bit AXI4 master for memory
and APB for control. The intra-only build `kul_enc_intra_top` takes pixels on
AXI4-Stream, codes every picture as an IDR picture with one slice per macroblock row and
sends the byte stream on AXI4-Stream, with no frame memory.

```
            APB                                                    AXI4 (128-bit)
             |                                                          ^
         kul_regs --> kul_mb_ctrl --> kul_fetch --+--> kul_ime --> kul_fme --+--> kul_rec --+--> kul_ec --> kul_nal --+
             ^            |   ^                   +--> kul_ipe -------------+               +--> kul_dbf ----------+  |
             |          kul_rc <----- commits ---------------------------------------------------------------+    |  |
             |                                    kul_refwin (reference window) feeds kul_ime and kul_fme       |  |
             +-- done records, ring pointer       kul_dma: source, reference, reconstruction, bitstream <-------+--+
```

## Folders

| Folder | Contents |
| --- | --- |
| `rtl/` | RTL, one module per file, with the file lists `kul_enc.f` (frame encoder) and `kul_enc_intra.f` (intra-only build) |
| `dv/` | C reference model (`model/`), testbenches of both builds (`tb/`, `tb_intra/`), unit testbenches (`unit/`), test list and cases (`tests/`), netlist testbenches (`gate/`), cover points (`cover/`) and the planted-fault table (`mutants/`) |
| `formal/` | SymbiYosys proofs |
| `doc/` | Interface specification, encoder specification, design, design review and verification plan |
| `syn/` | Synthesis and layout setup for ASAP7, with its notes and results |
| `sw/` | Register header `kul_regs.h` |
| `scripts/` | Lint, elaboration, test, proof, mutant, coverage and synthesis scripts |

## Features

Every feature below is tested at the top level against the reference model and ffmpeg's
decoder.

- I (IDR) and P pictures of even sizes from 16 to 4096 by 16 to 2304 pixels, with
  cropping of sizes that are not multiples of 16 (1920x1080 is coded as 1088 rows)
- Full integer search over -64..+63 by -32..+31 with 32 candidates a cycle, partitions
  16x16, 16x8, 8x16 and 8x8, half- and quarter-sample refinement with SATD costs, the
  P_Skip candidate and the P_Skip conversion against the final neighbours
- Intra4x4, Intra8x8 and Intra16x16 with the four chroma modes, estimated on source
  pixels in every picture
- Intra macroblocks in P pictures, chosen where they cost less than P_Skip and the refined
  inter mode, and predicted from their reconstructed neighbours, inter ones included
- The 4x4 and 8x8 transforms, the DC transforms, dead-zone quantization, reconstruction
  exact to the standard at every QP from 0 to 51, and the I_PCM fallback
- The deblocking filter with its offsets, or disabled
- CAVLC with the High-profile level escapes, Exp-Golomb macroblock syntax, SPS, PPS,
  slice headers, emulation prevention and the Annex B byte stream into a ring buffer
- A slice size limit (SLICE_MAX), which ends a slice at the last macroblock that fits and
  codes the next one again as the first of a new slice
- CBR rate control with a CPB model kept across the IDR pictures of a sequence,
  buffering-period and picture-timing SEI on the HRD timeline, filler at sixteen bytes a
  cycle, and an underflow guard that codes the rest of a picture at its cheapest once its
  bit reserve is reached. The filler holds the fullness where a picture's share of the
  rate passes the guard, and the target is capped a quarter below what the guard allows,
  so CPBs of under two pictures work too. An IDR command is refused when the CPB is too small for a
  picture forced from its start, cannot hold one picture's bits with the margin of the
  rounded-up removal delay, or takes more than 2^24 - 1 ticks of 90 kHz to fill.
- Abort and AXI error handling, which drop the macroblocks in flight by epoch, close the
  open slice after the last committed macroblock and write the done record
- APB registers with the command and done queues, interrupts, the ring pointers, the
  SLICE_DONE interrupt with SLICE_END_PTR and SLICE_COUNT, the ring-level interrupt with
  RING_THRESHOLD, and stall counters for source rows, ring space and the reference window
- An AXI4 master with 32 read and 8 write bursts in flight, and the source row count with
  its picture tag
- The intra-only build, with row slices, a stream input with a two-row line buffer, a
  stream output with `tlast` on every NAL unit, and an abort that ends the open output
  packet and the stopped picture

## Building and testing

The tools are Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys, Icarus, gcc,
ffmpeg (Debian's `ffmpeg` package, for the decoder and the lavfi test sources) and the
OpenROAD flow scripts in `$FLOW_HOME`. `ccache` is used for the testbench builds when it
is installed.

The test command is `make ci`. It runs lint, elaboration, the test list, the proofs and
the planted faults as one pool of `nproc` jobs, with the testbenches built with coverage
counters, then the coverage report, and ends with a line `N passed, N failed`. Cases that
repeat a CI measurement on more rates, longer runs or larger pictures are marked
`regress` in `dv/tests/tests.list` and run only in `make regress`, which also runs the
netlist checks.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys reads each build and checks for latches, loops and driver faults |
| `make test` | Every entry of the test list not marked `regress`, in parallel |
| `make ci` | The test command above |
| `make regress` | `make ci` with the `regress` cases and the netlist checks |
| `make unit U=kul_dma` | One unit testbench |
| `make top`, `make top_intra` | The testbench binaries of the two builds |
| `make model` | The reference model's command-line encoder |
| `make formal` | The SymbiYosys proofs |
| `make mutants` | The planted faults, each on a copy of the RTL |
| `make coverage` | Line, branch and cover-point report of the last counted run |
| `make synth` | Synthesis and timing on ASAP7 (`make synth U=<unit>` for one unit) |
| `make pnr U=<unit>` | Layout of one unit with the OpenROAD flow |
| `make gate` | Netlist checks of both builds at the reduced configuration |

## Measured results

Each row is a target of the requirements. The `make ci` figures come from one run of
`.ci/run` on a clean clone of 77fef94 on eight cores, with the fixed seeds of the test
list, in which 699 entries passed and none failed apart from the six known intra-only
cases. The verification plan gives the figures of every case and unit, and the
synthesis notes those of every unit, part, layout and netlist check.

| Target | Required | Measured | Make target | Commit |
| --- | --- | --- | --- | --- |
| Throughput | At most 370 cycles per macroblock on average over every 1280x720 P picture with full search, at 384 MHz | 331.2 on average and in the worst picture (`p720_fixed_qp`, read data 200 cycles after the address), and the same after a scene cut (`p_intra_cut_720p`) | `make ci` | 77fef94 |
| Exact reconstruction | Decoder output equal to the reconstruction on every picture at every QP from 0 to 51 | In every top-level case of both builds the stream equals the model's byte for byte and ffmpeg's output equals the reconstruction (the model's, for the intra-only build), with no emulated start code, and every rate-controlled stream passes the stream checker's Annex C HRD (no underflow or overflow, increasing removal times, and every later buffering period's delay within the range of H.264 C.3). Fixed QPs 0, 10, 22, 30, 40 and 51 are run in `qp_sweep_qp*`, and the `kul_rec` testbench checks the transforms and reconstruction at every QP from 0 to 51 against its own implementation of the standard (`xform_*_all_qp`). | `make ci`, `make unit U=kul_rec` | 77fef94 |
| Rate control | Within 3% of the set rate over each 30-picture window of 60 pictures | +0.35% and +0.11% (`rc_1mbps`, 176x144 at 1 Mbit/s). Nine more cases and six 3840x2160 model runs are within 3%, and the two cases at 3,072 bit/s miss (known issue). | `make ci`, `make regress` | 77fef94, the others in the verification plan |
| Intra-only latency | At most two macroblock rows' time from a row's last pixel in to its slice's last byte out, at a sink that takes the top rate (`tready` high in 2% of cycles) | Missed at that sink: 6,906, 10,152 and 119,872 cycles against 1,580, 2,370 and 8,690 at 32x48, 48x48 and 176x144 (`intra_latency_*_sink2`, known issue). With the sink ready in 25% of cycles or more the same cases stay within the limit (4,348 of 8,690 at 176x144), and so does every other intra-only case apart from the known ones, the closest being `intra_one_row` (1,388 of 1,580) and `intra_width3` (2,032 of 2,370). | `make ci` | 77fef94 |
| Coverage | 90% of lines and branches, every exclusion with a reason, every cover point | 98.9% of 7,571 lines, 96.8% of 3,122 branches, 105 of 105 cover points, 9 exclusions | `make ci` | 77fef94 |
| Proofs | Ordering, ownership, nothing lost or duplicated and progress, proved at small sizes | 44 of 44 entries pass: 24 unbounded proofs, 2 bounded at 12 cycles, 12 covers, 4 netlist comparisons, one eqy proof and a simulation of the DMA properties | `make formal` | 77fef94 |
| Planted faults | 30 one-line faults, each killed or proved equivalent, at most two waived | 65 rows: 51 killed, 12 proved equivalent, 2 waived (M36, M38) | `make mutants` | 77fef94 |
| Timing | No negative setup slack at 2,604 ps at the slow corner | Under port budgets that add up to one cycle across every net between units, with port loads and driving cells, and with the reset's recovery and removal timed at both corners, every unit and part meets setup after buffering, `kul_nal` also at `IntraCfg`. The thinnest are `kul_refwin` (+8.8 ps), `kul_rec` and its part `kul_rec_xform` (+15.2 ps) and `kul_fme` (+16.8 ps). Neither top is timed (known issue). | `make synth U=<unit>` | each row's own (synthesis notes), on RTL equal to that of the final commit |
| Layouts | Every net routed, no router DRC violation, no negative setup or hold slack at both corners | Under the present budgets `kul_regs`, `kul_mb_ctrl`, `kul_rc`, `kul_ec`, `kul_stream_pass` and the parts `kul_rec_in`, `kul_rec_dc`, `kul_rec_tsize`, `kul_ipe_decide`, `kul_ipe_satd`, `kul_rec_mvp` and `kul_fme_address` meet sign-off, recovery and removal included (thinnest: `kul_mb_ctrl` +37.2 ps setup, `kul_ec` +12.3 ps hold and `kul_ipe_decide` +28.6 ps removal). `kul_rc`, `kul_mb_ctrl`, `kul_regs` and `kul_rec_in` are laid out on their present RTL. The other units and parts have no layout under these budgets (known issue). | `make pnr U=<unit>` | d89fad6, 4019ff6, e54d8e9, 9c69262, 0218481, 5bd3b38, 973cec3 |
| Netlist checks | Netlist passes one top-level test, and every control output is known after reset from X | Both builds leave reset with every control output known, and `intra_gate` and `width2_short` pass on the netlists against the model and ffmpeg | `make gate` | netlists of 669997d |
| CI time | Half an hour, and at most 120 minutes on two cores | Eight cores: 22.7 minutes (10,267 CPU-seconds in the test pool, at 77fef94). Two cores: 82.6 minutes, measured with `.ci/run` under `taskset -c 0,1` on a clean clone of e1574c7, with 699 entries passed. | `make ci` | 77fef94, e1574c7 |

Both tops are past 40,000 cells, so they are laid out unit by unit, and `kul_fme`,
`kul_ipe` and `kul_rec` part by part. The netlist checks run on the whole tops at the
reduced configurations (677,486 cells for the intra-only build and 1,400,051 for the
frame encoder).

## Known issues

- `rc_3072_pan` and `rc_3072_cut` miss the 3% window (+134.11% and +95.31%), because at 3,072 bit/s the smallest P access unit (200 bits) exceeds the 102 bits a picture and the CPB underflows from picture 26.
- At 61,440 bit/s with a CPB of one second or less the underflow guard forces about 98% of the macroblocks (`rc_61440_pan`), because eight macroblocks in flight at 3,300 bits each exceed two thirds of the fullness.
- Pictures with many slices cannot come near the smallest CPB that an IDR command accepts, because the underflow guard also reserves the macroblocks in flight and the slice allowance.
- Small pictures at a CPB of a few pictures' bits are forced from a few macroblocks in, with or without SLICE_MAX: at 80x64 with 3 to 8 bits a pixel and a CPB of 1.5 to 2.5 pictures, the reserve of eight macroblocks in flight (26,400 bits) leaves less than a quarter picture at `aim`, so the target's floor decides (model runs of the zooming fractal and five other contents).
- In the intra-only build at about 1.5 bits a pixel and a CPB under about three pictures' bits, content with fine detail can spend more than its target even at QP_MAX, because the target lies a quarter below the guard's allowance, so budget forcing codes the last part of most pictures (a noisy zone plate at 176x144 from macroblock 50 to 57 of 99, model runs).
- A picture on its target whose last part is skipped can still be forced before its end, because the underflow guard counts 16 bits for every later macroblock (encoder specification, Picture target and QP).
- `intra_width2_slow` misses the intra-only latency by 44 cycles (1,624 of 1,580), because a picture starts only once the previous one has been written and reported.
- `intra_back_to_back_w2` and `intra_back_to_back_one_row` miss the intra-only latency with narrow pictures sent back to back (1,885 and 1,786 of 1,580), for the same reason.
- The intra-only latency is missed at the specified sink, which holds `tready` high in 2% of cycles: `intra_latency_w2_sink2`, `intra_latency_w3_sink2` and `intra_latency_qcif_sink2` take 6,906, 10,152 and 119,872 cycles against 1,580, 2,370 and 8,690, because rate control holds the rate over the CPB delay and not over a row. The first row at 176x144 alone gives 3,996 bytes, which need 49,950 cycles at that sink against 13,035 from the row's first beat to its due time, so the encoder's timing alone cannot meet the limit.
- Neither top has been timed after two attempts, because mapping the frame encoder's own logic and timing it by parts takes about two hours, so the units are timed alone.
- The units of the intra-only build are timed at `EncCfg` only, because every unit is synthesized alone with its default configuration, except `kul_nal`, which is also timed at `IntraCfg` so that its stream writer is timed in place.
- Only `kul_regs`, `kul_mb_ctrl`, `kul_rc`, `kul_ec`, `kul_stream_pass`, `kul_rec_in`, `kul_rec_dc`, `kul_rec_tsize`, `kul_ipe_decide`, `kul_ipe_satd`, `kul_rec_mvp` and `kul_fme_address` have a layout under the present budgets. The layouts of `kul_fetch`, `kul_nal_stream`, `kul_dma` and `kul_ime_lane` were made under the earlier budgets (30% at every port, no port load, no recovery or removal check), so they are no sign-off under the present ones, although their RTL has not changed since. `kul_stream_in`, `kul_nal` (whose RTL changed with the 24-bit `cpb_removal_delay`), `kul_refwin`, `kul_dbf` and the parts `kul_ipe_pred`, `kul_fme_region`, `kul_rec_nbr` and `kul_rec_issue` have no layout, because each needs up to an hour of detailed routing and 10 to 20 GB, and `kul_refwin` and `kul_dbf` must run alone.
- `kul_stream_pass` has no unit testbench or proof of its own. Its queue is checked by its assertions (entry count, head, RAM pointers) and by the intra-only cases.
- The port budgets assume that the clock reaches every unit's clock port at the same time, and they budget the wires between units only as a 10 fF load per output.
- Five parts and `kul_ime` at the reduced configuration are above 60,000 cells and no parameter shrinks them, so they have no layout.
- A command pushed in the last cycle of a stop, once the encoder has found the queue empty, stays queued and is coded after RESUME, although the specification says that a stop empties the queue.
- An IDR command pushed between the stopped picture's record and the halt clears IDR_REQUIRED and is then discarded with status 3, so IDR_REQUIRED can read clear after ABORTED.
- A stop once the filler has started ends the filler with its trailing byte, so the stopped picture ends in a whole but shorter filler NAL unit, because filler bytes already written to the ring cannot be taken back. With the ring full at the stop, the drop rule can still cut the filler header or the last slice.
- No top-level case codes a QP change of more than 26 across skipped macroblocks, where `mb_qp_delta` wraps modulo 52: `qp_jump` changes QP by at most 3 there (model trace).
- `intra_abort_rc_setup` reaches the rate-control set-up by a fixed count of 28 cycles after the push, so a longer or shorter set-up could stop it reaching its corner unnoticed.
- The height check against `max_height_mbs` cannot be shown by a case, because every configuration's height limit equals the general limit of 2,304 rows.
- The specification does not state the outcome of an abort written together with PUSH, or of an abort in the cycle the encoder takes a command, so no case tests them.
- Seven directed cases (`slice_skip_runs`, `slice_restart_rows`, `cpb_refused`, `intra_cpb_bound`, `slice_rc_cpb_limit`, `intra_rc_low` and `slice_pcm_every_mb`) name their corner only in a comment, so a change of content or model could stop them reaching it unnoticed, and `abort_when open` writes its abort after 20,000 cycles when no packet is open.
- The netlist checks ran on netlists of 669997d, before the timing fixes of `kul_ipe_decide`, `kul_fme`, `kul_rec`, `kul_rec_nbr` and `kul_stream_pass` and the repairs of the control units, and their steps ran one by one rather than as one `make gate`.
- The frame encoder's netlist case is `width2_short` (an I and a P picture at 32x32), because `width2` would take about 2.5 hours at 5.7 cycles a second, and its done records were checked by the testbench but not against the model.
- `make regress` has not been run whole, so its figures come from single runs of its cases with `scripts/run_case.sh`.
- The `kul_refwin` release bound (43 cycles) is proved only at 4 slots with a DMA that answers within 2 cycles, and the testbench checks a looser bound (3,491 cycles) that skips the fetches during which its memory was slower still (44 of 331 on seed 1).
- The `kul_dma` read path is proved unbounded for routing and order only, and its command-level checks only to 12 cycles, beyond which the unit testbench checks them.
- Eleven of the twelve planted faults proved equivalent are proved with SymbiYosys property proofs or Yosys netlist comparisons, not with eqy as the requirements ask. Only M31 is proved with eqy, because the eqy proof of M03 took longer than its 600-second limit, and the others were not tried with it.
- Planted faults M36 and M38 are waived without a proof, because the values they plant are overwritten before any read, which was checked by reading the RTL.
- The 15 faults placed by hand outside the planted-fault table are not run again, because the table keeps only faults that are killed in about a minute of CPU.
- No test writes DONE_INFO while a done record waits, so a write to it that popped the record would pass every test (found with a fault planted by hand in a copy of `kul_regs`).
- The unit testbenches were written by the units' designers, so only the model, the top-level cases and `regs_bus_noise` were written without reading the RTL.
- The `kul_fetch` testbench checks its stall output only in the cycles that its ports decide, so 784 cycles of seed 1 stay unchecked.
- Parameter sets and SEI go through the packer at four bytes a cycle, because only the filler body bypasses it at sixteen.
- On P pictures the mode decision notice of `kul_rec` waits for the intra estimate, so a late estimate can delay the next skip candidate, though no case has shown a cycle cost.
- `kul_nal_stream` meets sign-off only with its own setting in `syn/config.mk`, which keeps AND-OR and OR-AND cells of four or more inputs out of it, because with them detailed routing stalls on M2 end-of-line violations.
