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
| NAL parsing, SPS and PPS store, slice headers with range checks | built |
| CAVLC and CABAC macroblock layers, I, P and B slices, 8x8 transform, scaling matrices, I_PCM | built for frame pictures |
| POC types 0 to 2, sliding window and MMCO, list initialization and modification, bumping | built for frame pictures |
| Intra prediction, dequantization and inverse transforms, deblocking, tiled write-back, error map | built for frame and field pictures (not MBAFF) |
| P motion vector prediction, reference cache, luma and chroma interpolation | built |
| B direct modes, explicit and implicit weighted prediction | not built |
| Field pictures (PAFF) and MBAFF in the front end and motion path | not built |
| Concealment records and the back end concealment path | built, not yet tested at the top level |
| Not supported | FMO, ASO, redundant pictures, High 10, 4:2:2, 4:4:4 |

The product is Constrained Baseline, Main and High in 8-bit 4:2:0 and 4:0:0 once the items above are built. See `doc/known_issues.rst` for what is not built yet and what fails.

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

You need Verilator 5.052, slang 11, Yosys 0.69 with `read_slang`, SymbiYosys and Verible on `PATH`, and Debian's `ffmpeg` (with libx264) for the streams and the independent pixel check. The test command is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the whole design), `make test` (unit and top-level tests), `make elab` (Yosys elaboration: no latch, loop, undriven or multiply driven net) and `make mutants` (planted faults for units whose own tests pass). `.ci/run` installs the Debian packages and calls it.

## Measured results

Every figure below names the make target that measured it. The targets of the requirements are in `doc/known_issues.rst` with their status.

| what | result | measured by |
|---|---|---|
| QCIF CAVLC I and P stream (15 pictures) from the command ring to deblocked, tiled write-back | every ring word, every reconstructed macroblock, all motion and every output picture match the reference model and ffmpeg, also with write responses delayed per AXI ID | `make test-top` |
| Every clean stream of `dv/tests/cases` through the whole decoder | 10 of 22 streams match; the others need weighted prediction, B direct modes or field pictures | `make test-top-long` |
| Back end cycles per macroblock on the QCIF CAVLC I and P stream | 94.5 between pulses, slowest stage `ntv_dbf` at 99.5 (`top.qcif_ip`); 139.4 and 149.3 with write responses delayed per ID (`top.bdelay`) | `make test-top` |
| Reference model against ffmpeg | bit-exact on every clean stream tried | `make test-model`, `make test-recon` |
| CABAC engine, residual syntax of intra blocks typical of QP 16 | 1.92 bins per cycle | `make test-cabac` (case `cabac_qp16_s1`) |
| Reference cache, AXI read bytes per reference sample used, 1080p motion pattern | 1.12 (frame order), 1.37 (field order) | `make test-refc` |
| Inter prediction, sixteen bi-predicted 4x4 partitions | 82 cycles per macroblock | `make test-inter` |
| Planted faults | 26 of 30 killed; the 4 survivors are listed in `dv/mutants/known_survivors.txt` | `make mutants` |
| Synthesis at 320 MHz, floorplan stage, slow corner | five units meet timing, `ntv_cabac` misses by 122 ps; see `doc/synthesis.rst` | `make synth-<unit>` |

Per-stage cycle counts are in `doc/backend.rst`, `doc/pixel.rst`, `doc/mbsyn.rst` and `doc/cabac.rst`, each with the test that measured it.
