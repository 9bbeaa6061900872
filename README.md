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
| Profiles | Constrained Baseline, Main and High, 8-bit 4:2:0 and 4:0:0 (planned) |
| Entropy coding | CAVLC and CABAC (planned) |
| Picture structures | frame, PAFF and MBAFF (planned) |
| Contexts | 16 |
| Throughput target | 1,958,400 macroblocks per second at 320 MHz (not yet measured) |
| Not supported | FMO, ASO, redundant pictures, High 10, 4:2:2, 4:4:4 |

See `doc/known_issues.rst` for what is not built yet and what fails.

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

No target has been measured yet. Figures appear here with the make target that measured them.
