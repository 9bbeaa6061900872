# Niteroi-VDEC

Niteroi-VDEC is an H.264 video decoder IP block in SystemVerilog for a broadcast gateway chip. It decodes whole access units from an Annex B byte stream in memory, shared across up to 16 stream contexts, and writes tiled pictures with a per-macroblock error map into each context's DPB slots. A driver controls it through a command ring and a completion ring in memory and an AXI4-Lite register block. It has one AXI4 master (40-bit address, 256-bit data) and runs on one clock.

The block is under construction. The status below says what is built and measured today.

## Block diagram

```
             AXI4-Lite                                        irq
                 |                                             ^
   +-------------v---------------------------------------------+-------+
   | ntv_host: registers, command/completion rings, contexts, stream DMA |
   +----+-------------------------------+-----------------------^--------+
        | jobs and bytes                |                       | PIC, DONE
   +----v-----+  events   +----------+  records  +-----------+  |
   | ntv_nal  +---------->+ ntv_dpb  +---------->+ ntv_mbsyn +--+----> syntax ring
   +----+-----+           +----------+           +-----+-----+         (memory)
        | slice data RBSP                              | bins                |
        +--------------------------------------------->+<--> ntv_cabac       |
                                                                            |
   +------------------------------------------------------------------------v--+
   | ntv_bectl: ring reader, record broadcast, macroblock pipeline sync          |
   +--+-----------+------------+-------------+-------------+-------------+------+
      |           |            |             |             |             |
   ntv_mvp --> ntv_refc --> ntv_inter --> ntv_intra <-- ntv_itq        ntv_dbf --> DPB slot
      |     motion   windows     prediction   |   residual                ^        (tiled)
      +---------------------------------------+---- reconstruction -------+

   ntv_mem: the AXI4 master shared by every unit (6 read and 6 write clients)
```

## Features

| feature | status |
|---|---|
| Command and completion rings, 16 contexts, AXI4-Lite registers, interrupt | built |
| AXI4 master: 64 reads and 32 writes outstanding, write guard, error attribution | built |
| NAL parsing, SPS and PPS store, slice headers with range checks, slice end lookahead | built |
| CAVLC and CABAC macroblock layers, I, P and B slices, 8x8 transform, scaling matrices, I_PCM | built for frame, field and MBAFF pictures |
| POC types 0 to 2, sliding window and MMCO, list initialization and modification, field pairs and field lists, unpaired-field concealment, bumping | built (MBAFF frames use frame lists) |
| Intra prediction, dequantization and inverse transforms, I_PCM, reconstruction | built for frame, field and MBAFF pictures |
| Deblocking with mixed frame and field edges, tiled write-back, error map | built for frame, field and MBAFF pictures |
| P and B motion vector prediction, spatial and temporal direct, co-located motion | built for frame, field and MBAFF pictures |
| Reference cache, luma and chroma interpolation, explicit and implicit weighted prediction | built for frame, field and MBAFF pictures |
| Concealment, missing-reference and gap substitution, bus-error and watchdog fences | built, tested at the top level by `make test-damage` and `make damage-bus` |
| Not supported | FMO, ASO, redundant pictures, High 10, 4:2:2, 4:4:4 |

The product is Constrained Baseline, Main and High in 8-bit 4:2:0 and 4:0:0. Every feature of that subset is built. See `doc/known_issues.rst` for what is not built yet, what fails and which targets are missed.

## Repository

| folder | contents |
|---|---|
| `rtl/` | RTL, one folder per unit, `.f` file lists (`rtl/ntv_top.f` is the whole design) |
| `dv/` | testbenches, the C++ reference model (`dv/model`), test streams (`dv/tests/cases`) |
| `doc/` | specification (`doc/interface.rst`), design, design review, known issues |
| `sw/` | C register header |
| `syn/` | synthesis and layout scripts |
| `scripts/` | mutant draw and run scripts, elaboration log check |

## Build and test

You need Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys with yices and bitwuzla, and Verible on `PATH`, and Debian's `ffmpeg` (with libx264) for the streams and the independent pixel check. The test command is:

```
make ci
```

It runs five stages:

| stage | content |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole design |
| `make test` | unit and top-level tests |
| `make mutants` | the CI sample of 30 planted faults, each run against its unit's tests |
| `make elab` | Yosys reads each unit with its hierarchy kept, as synthesis does, and the top with the units as black boxes, and finds no latch, loop, divider, undriven or multiply driven net |
| `make formal` | every SymbiYosys proof, and the same properties as assertions in Verilator |

Lint runs first. `make ci` takes the number of cores from `nproc`. On four cores or more, test and then mutants run on two thirds of them, beside elab and then formal on the rest. On fewer cores, or with `CI_PARALLEL=0`, the stages run one after another on all cores. Mutants always follow test, so that the mutant copies find the unit testbench objects in the compiler cache, which is kept in the build folder (`$(BUILD)/ccache`), so every new build folder starts cold, as CI does. Each stage has a wall-clock limit, and the whole run has one of 100 minutes (`CI_LIMIT`). The limits catch a hung or runaway stage on the slowest machine CI may get (two cores), and stay below the 120 minutes after which a CI run is abandoned. They are not the time targets, which are given below:

| stage | limit | variable |
|---|---|---|
| lint | 10 minutes | `CI_LIMIT_LINT` |
| test | 60 minutes | `CI_LIMIT_TEST` |
| mutants | 40 minutes | `CI_LIMIT_MUTANTS` |
| elab | 30 minutes | `CI_LIMIT_ELAB` |
| formal | 30 minutes | `CI_LIMIT_FORMAL` |

A stage that fails, is stopped at its limit or leaves no status fails the run. `make ci` prints the wall and processor time of every stage and of every make target, and keeps them in `$(BUILD)/ci`. `.ci/run` installs the Debian packages, checks the tools of the image and calls `make ci`. It needs nothing in `HOME`.

CI must finish within 15 minutes on 8 cores and 60 minutes on 2 cores of an idle machine. The figures measured so far are in Measured results below and in the CI section of `doc/verification.rst`.

### Where each check runs

`make long` runs what does not fit the CI time. Every check that left CI runs there.

| check | in `make ci` | in `make long` |
|---|---|---|
| Lint | `make lint` | |
| Unit tests | every unit's own tests, `test-host` and `test-mem` on one seed | `test-host-long`, `test-mem-long`: ten seeds |
| `ntv_nal` streams | `test-nal`: its own cases and 19 streams (`NAL_TEST_STREAMS`) | `test-nal-long`: every stream but the 1080p ones |
| `ntv_mbsyn` streams | `test-mbsyn`: 23 streams (`MBSYN_TEST_STREAMS`) | `test-mbsyn-long`: every stream, the 1080p ones included |
| Reference model | `test-model`, `test-recon` | |
| Top level | `test-top`: 46 cases in six groups (frame, field layout, CAVLC and CABAC, I, P and B, direct and weighted prediction, CABAC corner cases, mvd at both ends of the level's vector range, 8x8 transforms in MBAFF field pairs, 16 contexts with PAFF and MBAFF streams, a bus-error fence, fences whose last outstanding read or write fails, fences that meet the failing command's parameter set writes, slice header, lookahead and parameter set loads, ring record errors at a picture start, the watchdogs, the enable drain, the command fetch stopped while a read waits and the fatal errors) | `test-top-all`: eight more cases (four direct and weighted, two MBAFF temporal direct, field B pictures and an unpaired field); `test-top-long`: every stream; `test-top-plan-long`: `top.multi16_long`; `test-top-fence-seeds`: the two last-transaction fence cases on twelve seeds and the six other fence cases on sixteen |
| Damaged input | `test-damage`: the directed cases, the back end watchdog, three failing-region cases and 12 noise-damaged streams | `test-damage-20`: 20 damaged streams; `damage`: the 2,000 progressive and 170 interlaced streams; `damage-bus`: error responses on every memory client; `damage-bus-region`: a failing memory region on every memory client |
| Elaboration | `make elab`: every unit and the top wiring | `elab-top-loops`: the whole design flattened |
| Proofs | `make formal`: every proof of `formal/proofs.tsv` | `formal-cabac`, `formal-mbsyn`: the same proofs from their own scripts |
| Planted faults | `make mutants`: the 30 rows of `dv/mutants/ci_sample.txt` | `mutants-all`: every row |
| Performance | the cycle figures of `top.qcif_ip`, `top.bdelay` and `test-cabac` | `perf`, `perf-mbsyn`, `perf-contexts` |

`make coverage`, `make synth` and `make pnr` run outside both (see the known issues, `doc/synthesis.rst` and `doc/layout.rst`).

## Measured results

Every figure below names the make target that measured it. The targets of the requirements are in `doc/known_issues.rst` with their status.

| what | result | measured by |
|---|---|---|
| QCIF CAVLC I and P stream (15 pictures) from the command ring to deblocked, tiled write-back | every ring word, every reconstructed macroblock, all motion and every output picture match the reference model and ffmpeg, also with write responses delayed per AXI ID | `make test-top` |
| Short QCIF streams with spatial and temporal direct, explicit and implicit weights, CABAC corner cases (I_PCM at slice edges, the longest level escape and one beyond, every cabac_init_idc over slice QP 0 to 51), a 4096-wide picture and a ring that wraps, and two 96x64 intra MBAFF streams of field pairs with 8x8 transforms at QP 4 (CAVLC and CABAC) | match the reference model and ffmpeg | `make test-top` |
| Every clean stream of `dv/tests/cases` through the whole decoder | On an earlier tree (not run again on this one): 62 of 66 streams match the reference model and ffmpeg, every MBAFF, PAFF, mixed PAFF and MBAFF, B, direct, weighted, CABAC corner-case and 4096-wide stream among them; the other four refer to missing pictures on purpose and end CONCEALED as `make test-damage` expects | `make test-top-long` |
| Back end cycles per macroblock on the QCIF CAVLC I and P stream, with the registered sync pulse | 87.1 between pulses, slowest stage `ntv_dbf` at 90.1 (`top.qcif_ip`); 142.0 and 150.6 with write responses delayed per ID (`top.bdelay`) | `make test-top` |
| Back end cycles per macroblock, 1920x1088 High CABAC B-pyramid streams at 120 cycles of read latency with random backpressure, every picture of `perf_1080_pan`, `perf_1080_objects`, `perf_1080_fade` and `perf_1080_rotate` run to the end (commit `f96ad63`) | I pictures 90.4 to 91.2, P pictures 89.5 to 90.4, B pictures 88.9 to 90.9; the whole decoder 88.9 to 93.0 per picture and 89.7 to 90.2 over each stream | `make perf` |
| Back end cycles per macroblock, 1920x1088 MBAFF High CABAC B-pyramid stream (`perf_1080_mbaff`), run to the end, same settings | 90.0 to 100.6 on its nine pictures, 93.0 for the whole decoder over the stream, every picture equal to ffmpeg and the model | `make perf` |
| AXI read bytes for prediction per reference sample used, same five streams | 1.38 to 1.54 over each stream; per picture 1.21 to 1.64 on P pictures and 1.30 to 1.58 on B pictures, except the second picture of `perf_1080_fade` (fading in from black), which uses 384 samples and reads one 1,024-byte burst pair (2.67) | `make perf` |
| Front end on the 1920x1088 intra QP 16 CABAC stream (161 bits per macroblock) | 1.84 residual bins per cycle at the ports of `ntv_cabac`; the whole decoder takes 166.9 cycles per macroblock over the stream (170.5 and 163.3 on its two pictures), limited by the front end | `make perf` |
| Whole decoder on `perf_1080_rate`, 1920x1088 High CABAC at the level 5.2 bit rate (144 bits per macroblock) | 159.5 cycles per macroblock over the stream; 428.6 on the I picture and 224.1 and 198.5 on the P pictures, where the front end limits, and 90.9 to 112.8 on the B pictures; 1.57 prediction read bytes per sample used | `make perf` |
| Front end alone (`ntv_mbsyn` and `ntv_cabac`, no stalls, every residual block one chained request with its coded_block_flag) | QCIF intra QP 16: 407.0 cycles per macroblock (358.7 residual, 48.3 other), 1.99 residual bins per cycle; 1080p P and B pictures: 33.4 (10.5 residual, 22.9 other) and 40.0 (20.5 residual, 19.5 other) cycles per macroblock, 1.84 and 1.93 residual bins per cycle over all slices | `make perf-mbsyn` |
| Damaged streams | on commit `3a673bf` (the RTL of this tree; later commits change one checker, tests and documents), all 2,000 progressive and 170 interlaced streams in one run: every job retired, no write outside its buffers, 18,531 of 18,531 clean slices and 302 of 302 intact interlaced pictures equal to ffmpeg, 11,989 of 11,989 output pictures equal to the model; four streams differ from the model in one conceal-run record each (known issues) | `make damage` |
| Error responses on every memory client of one of three decoding contexts, and the back end watchdog | every case ends BUS_ERROR or TIMEOUT with only its context reset, and the other contexts match ffmpeg: 22 of 22 cases on commit `5b6928d` (the RTL of this tree) (410 of 410 clean slices, 472 of 472 pictures equal to the model), every client with SLVERR and DECERR and the watchdog, with the two-entry picture queue | `make damage-bus`, `make test-damage` |
| A memory region that fails on each of twelve memory clients of a decoding context, with a DECODE written during the fence | 44 of 44 cases on commit `5b6928d`: the context is fenced once, no burst of it is outstanding at the fence end or issued after it, the DECODE written during the fence ends OK, 922 of 922 clean slices equal to ffmpeg and 922 of 922 pictures equal to the model | `make damage-bus-region` |
| Sixteen contexts open at once (CAVLC and CABAC, frame, PAFF and MBAFF, B pyramid, weights, monochrome), DECODE commands interleaved one access unit at a time, FLUSH and CLOSE in flight, one context reopened, one fenced by a bus error and one by the back end watchdog, both rings run full | 66 pictures equal to ffmpeg and the model, PIC and DONE in order per context, every command retired once, no write outside its job's buffers (`top.multi16`); 151 pictures in the long case | `make test-top`, `make test-top-plan-long` |
| Clearing CTRL.ENABLE in mid picture with three contexts decoding, and the fatal errors | the fetched commands retire, nothing is fetched or written after STATUS.IDLE, decoding resumes from CMD_HEAD (`top.drain`); after a command read or completion write error the block drains to IDLE with CMD_HEAD on the failing entry and recovers after reset (`top.fatal_cmd`, `top.fatal_cpl`) | `make test-top` |
| Four 1920x1088 target streams as four contexts, one access unit of each in turn | 93.5 cycles per macroblock for the whole decoder and 1.36 prediction read bytes per sample used over the first eight of 36 pictures, capped at 6,000,000 cycles, so no picture was compared | `make perf-contexts` |
| Reference model against ffmpeg | bit-exact on every clean stream tried, MBAFF and PAFF included | `make test-model`, `make test-recon` |
| CABAC engine, residual syntax of intra blocks typical of QP 16 | 1.98 bins per cycle with coded_block_flag as its own request (`cabac_qp16_s1`), 2.10 with coded_block_flag decoded inside the residual request (`cabac_qp16_joined_s1`) | `make test-cabac` |
| Reference cache, AXI read bytes per reference sample used, 1080p motion pattern | 0.96 (frame order), 1.40 (parity-split blocks), 1.12 (field pictures), 1.01 (MBAFF) | `make test-refc` |
| Inter prediction, sixteen bi-predicted weighted 4x4 partitions | 83 cycles per macroblock | `make test-inter` |
| B_8x8 with four bi-predicted 4x4 sub-partitions in `ntv_mvp` | 83 to 86 cycles on average, 132 at worst; no wait for co-located data at 120 to 128 cycles of read latency | `make test-mvp` |
| `.ci/run` on a clean clone, cold compiler cache, empty `HOME` | 738 s on 8 cores of an otherwise idle machine (commit `dcc550c`; test 573 s, elab 83 s, formal 83 s, mutants 147 s, 3,008 s of processor time) and 1,862 s pinned to two cores (`taskset -c 0,1`, same commit), within the limits of 15 and 60 minutes. On commit `3763182`, which has the tests of this tree, 986 s on 8 cores with little other load (lint 18 s, test 791 s, mutants 177 s, elab 89 s, formal 89 s, 3,880 s of processor time), over the 15 minutes, and on commit `44de9be` 2,340 s pinned to two cores (lint 20 s, test 1,586 s, mutants 504 s, elab 122 s, formal 108 s), within the 60 minutes. On commit `4f4b39b`, with the registered POC step of `ntv_dpb` and the registered ring address of `ntv_mbsyn`, 1,127 s on 8 cores beside other simulations (lint 21 s, test 919 s, mutants 183 s, elab 177 s, formal 142 s), over the 15 minutes; not run on two cores | `.ci/run` (`make ci`) |
| Planted faults | 76 rows: 75 drawn, at least five in every unit (control, arithmetic, boundary, error path and field or parity choice where the unit has one), and M82, a wrong entry of the 8x8 field scan, which is not drawn; every row run: 70 killed by their unit's own tests, M66, M70 and M72 proved equivalent (M66 with the Yosys equiv passes, M70 and M72 with eqy), M50 and M65 waived, and M62 a survivor that fails `make mutants-all` (see the known issues); the fixed CI sample of 30 rows covers all 13 units and was killed 30 of 30, in 2,453 s of processor time before the unit testbenches compiled each generated file alone | `make mutants`, `make mutants-all`, `make mutants-eqy` |
| Synthesis at 320 MHz, both corners, reset timed | all 13 units synthesized and timed before placement with the reset tree rebuilt, and the top timed with a model of each unit, on the RTL of commit `580f83a`: 2,700,924 cells; every unit register path meets but that of `ntv_dpb` (-854.9 ps, context register to the POC arithmetic), the least margin elsewhere +82.5 ps (`ntv_mvp`); across units -147.7 ps from `req_field` of `ntv_mbsyn` into `ntv_cabac`; every path from `rst_n` meets at both corners; hold with ideal clocks down to -1.9 ps; `make synth` fails on this. `ntv_dpb` now registers the context state of its POC step: +771.8 ps between registers, -617.0 ps alone on a port feedthrough (`make synth-dpb SYN_QUICK=1`, commit `4884a68`). `ntv_mbsyn` now registers `req_field` and its ring address: +510.3 ps alone (`make synth-mbsyn SYN_QUICK=1`, commit `1482977`), not timed across units since; see `doc/synthesis.rst` and the known issues | `make synth`, `make synth-mbsyn SYN_QUICK=1`, `make synth-dpb SYN_QUICK=1` |
| Layout of each unit at 320 MHz, both corners | no unit finished: on `ntv_bectl`, `ntv_mem`, `ntv_host` and `ntv_cabac` the detailed router held 10.5 to 18.0 GB in its first pass and was killed for memory or stopped; on the global route `ntv_bectl` has +499.3 ps of setup at `WC` and +44.7 ps of hold at `BC`, `ntv_mem` +370.5 ps and +45.2 ps, and `ntv_cabac` misses setup by 6.7 ps; eight units were not laid out; see `doc/layout.rst` and the known issues | `make pnr-<unit>` |
| Line and branch coverage per unit, covergroups and cover points: the unit tests, 28 top-level stream cases and 25 damaged streams | 97.9% of lines and 96.0% of branches over the RTL, every unit at 90% or more of both (lowest `ntv_nal` 95.0% of lines, `ntv_host` 91.5% of branches); 26 of 26 cover points; 400 of 707 covergroup bins, every empty bin with its reason; about 95 minutes on the loaded machine, with `test-mbsyn-long` and the report run by hand after the run script stopped (see the verification guide) | `make coverage` |
| Proofs | 21 of 21 pass on commit `0974795` (`.ci/run`): the two-bin CABAC step (unbounded), `ntv_mem_stat` keeping a context and a job busy until their error reports have gone out and while a client offers a request of them (unbounded), the ring writer never overwriting an unread word nor writing outside the ring (unbounded, by k-induction), `ntv_fifo` order at depths 1 to 5 (unbounded), and the one-port rules of the RAMs of `ntv_itq`, `ntv_intra`, `ntv_mvp`, `ntv_mbsyn`, the `ntv_dbf` line buffer and reconstruction banks and the `ntv_nal` POC offsets (unbounded; three of them assume a rule of the neighbouring logic that is asserted there in simulation), with covers and the same properties in Verilator | `make formal` |
| Memory macros in the design | 62 by `make macros` before the `ntv_itq` block store, which adds one by the wrapper rule (not run again) | `make macros` |

Per-stage cycle counts are in `doc/backend.rst`, `doc/pixel.rst`, `doc/mbsyn.rst` and `doc/cabac.rst`, each with the test that measured it.
