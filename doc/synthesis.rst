Synthesis and timing
====================

The decoder is implemented on ASAP7 with the OpenROAD flow at one clock of
320 MHz (3.125 ns). The top level and every unit go through the same flow
configuration (``syn/config.mk``) and the same constraints
(``syn/constraint.sdc``). A unit has SystemVerilog interface ports, so the
slang frontend is run with ``--allow-toplevel-iface-ports``, which turns each
modport signal into a plain port named after the interface instance (for
example ``sync.dbf_pulse``). No wrapper module is needed.

Running the flow
----------------

You need the OpenROAD flow at ``$FLOW_HOME`` (default ``/opt/orfs/flow``).
The flow writes several gigabytes, so it runs in ``$SYN_WORK`` (default
``build/syn``, which git ignores), and each checkout has its own.

==================================  ==========================================
Command                             Result
==================================  ==========================================
``make synth``                      synthesis of every unit and of the
                                    top-level wiring as parts, timing of each
                                    part with its timing models, and timing of
                                    ``ntv_top`` with the models, with the
                                    whole-design table. It fails when a part
                                    or model is missing or when the whole
                                    design has negative setup slack at ``WC``.
``make synth-top-report``           the top-level timing and the table again,
                                    from the part models in ``$SYN_WORK``
``make synth-models``               timing and timing models of every
                                    synthesized part whose models are older
                                    than its netlist
``make synth-parts-report``         timing of every synthesized part of the
                                    last ``make synth`` through the flow's
                                    own timing script
``make macros``                     memory macros per unit, from elaboration
                                    only
``make synth-<unit>``               synthesis, floorplan and timing of one
                                    unit alone
``make synth-unit UNIT=<unit>``     the same, with the unit named by a
                                    variable
``make synth-units``                every unit alone in turn, then
                                    ``synth-report``
``make synth-report``               one line of figures per unit and the top,
                                    from the reports in ``$SYN_WORK``
``make synth-map-<module>``         one module mapped alone with Yosys and
                                    ABC and timed with OpenROAD (see below)
==================================  ==========================================

=======================  =========  ================================================
Variable                 Default    Meaning
=======================  =========  ================================================
``SYN_WORK``             see above  work folder of the flow
``SYN_REUSE``            empty      other work folders, separated by colons, whose
                                    netlists ``make synth`` takes when their key
                                    matches
``SYN_MEMORY_MB``        9000       memory that the parts of ``make synth`` may
                                    hold together
``SYN_FREE_MB``          2048       memory that must stay available on the machine
                                    before another part starts
``SYN_JOBS``             0          most parts side by side, 0 for no limit other
                                    than memory
``SYN_MODEL_JOBS``       2          part timing runs side by side
``SYN_MODEL_MEMORY_MB``  4500       address space limit of each part timing run
``SYN_TOP_MEMORY_MB``    4500       address space limit of the top-level timing
``SYN_PATH_COUNT``       5000       endpoints listed by the top-level timing, for
                                    setup and for hold
``SYN_CORES``            ``JOBS``   threads of the OpenROAD steps of one unit
``SYN_QUICK``            0          1 stops the floorplan stage of
                                    ``make synth-<unit>`` before macro placement
                                    and reports there
``SYN_MOCK``             0          1 replaces large memories by the flow's stand-in
=======================  =========  ================================================

Macro placement moves macros only, so ``SYN_QUICK=1`` changes neither the
netlist nor the timing before placement, and the ``stage`` line of each
report says where it was taken (``2_1_floorplan`` or ``2_floorplan``).
``make synth`` stops at the synthesized netlists and does not use it.

The whole design
~~~~~~~~~~~~~~~~

``make synth`` takes ``ntv_top`` through these steps:

1. ``syn/part_key.sh`` gives every part a key (``keys.tsv`` in the parts
   folder). A part whose netlist has that key in this work folder, or in a
   folder of ``SYN_REUSE``, is not synthesized again (see Reusing parts).
2. When a part is left to synthesize, the flow elaborates the whole design
   once (``1_1_yosys_canonicalize``). The elaboration is skipped when no file
   in ``rtl/`` and not ``syn/config.mk`` changed since the last run.
3. ``syn/split.tcl`` cuts the elaborated design into 14 parts, one per
   unit and one for the top-level wiring, in which every unit is a black box.
4. The parts are synthesized side by side by ``syn/parts.py``, each with
   the flow's synthesis script and the top-level settings
   (``SYNTH_HIERARCHICAL=1`` and ``SYNTH_MINIMUM_KEEP_SIZE=20000``, so every
   module above about 20,000 gate equivalents is mapped on its own). The key
   is written beside the netlist once the part has finished.
5. ``syn/part_timing.tcl`` rebuilds the reset net of every unit netlist and
   times it in OpenROAD, and ``syn/port_model.py`` writes its timing models
   (``make synth-models``).
6. ``syn/top_timing.tcl`` times the top-level wiring with the unit models in
   place of the units, and ``syn/table.py`` prints the whole-design table
   (``make synth-top-report``). ``syn/stages.sh`` then prints the time and
   peak memory of every step.

The parts are scheduled by memory, not by core count, because memory is
what stopped the first run. ``syn/parts.py`` starts the parts that took
longest in an earlier run first (the ``minutes`` column of
``syn/part_memory.tsv``), and then the largest part that fits, while the
parts already running hold less than ``SYN_MEMORY_MB`` together and the
machine still has ``SYN_FREE_MB`` available after it. The first part always
starts, so a part larger than the budget runs alone. Each part is charged
1.15 times its peak from ``syn/part_memory.tsv`` or from an earlier run in
this work folder, whichever is larger, and 1.2 GB when neither has measured
it. While a part runs, the proportional memory (PSS, so that pages shared
between the flow's processes count once) of its whole process group is
sampled every 2 s, and a part that has grown past its charge is charged what
it holds. When the parts together hold more than the budget, the youngest of
them is stopped (``SIGSTOP``) and no part starts. The oldest stopped part
goes on when its charge fits again. Only a part that finished, or that was
killed for memory, leaves its peak for the next run, and a part that finished
also leaves its time. Both are kept in ``$SYN_WORK/ntv_top_parts/memory.tsv``.
A part that the kernel kills for memory runs once more, alone.

A single Yosys run of the whole design is not used. Run flattened, it did
not leave the first ``check`` pass in 40 minutes. Run with
``SYNTH_HIERARCHICAL=1`` on commit ``2c3e900``, it took 4 minutes to
elaborate, reached the first ``check`` pass of the coarse synthesis 4 minutes
later and was stopped there after 5 more minutes, with the synthesis of every
unit still ahead of it in one thread.

The parts use ``syn/synth_part.tcl``, which runs the flow's own
``synth.tcl`` and changes only its coarse synthesis calls: they run the same
steps as Yosys ``synth`` without its ``check`` passes. Those passes build a
bit-level loop graph of the wide coarse cells. In the first run they took 5
to 6 minutes each in ``ntv_inter`` and more than 8 minutes in ``ntv_dbf``,
three times per part. The netlist does not change (``ntv_bectl`` was
synthesized both ways and the two netlists are identical). Loops, latches and
conflicting drivers are found by ``make elab``, and the flow still checks the
mapped netlist with ``check -assert -mapped``.

Reusing parts
~~~~~~~~~~~~~

The key of a part is a SHA-256 over the names and contents of its source
files, ``syn/config.mk``, ``syn/constraint.sdc``, ``SYN_MOCK`` and the Yosys
version. The sources of a unit are those that ``make synth-<unit>`` reads
(the shared lists, the unit's own list and its ``SYN_EXTRA_<unit>`` files),
and the sources of the top-level wiring are the whole design. The macro
models in ``rtl/lib/sim`` are left out, because synthesis replaces them by
black boxes. ``make synth-<unit>`` writes the same key beside its netlist
(``1_2_yosys.key`` in the results folder), so a unit synthesized on its own
in another work folder can stand in for the part:

.. code-block:: sh

   make synth SYN_QUICK=1 SYN_REUSE=../syn-dpb:../syn-inter

``syn/parts.py`` looks for ``<folder>/ntv_<unit>/results/asap7/ntv_<unit>/base``
(the layout of ``make synth-<unit>``) and for the same path under
``<folder>/ntv_top_parts`` (the layout of ``make synth``). It copies the
netlist and its key into the parts folder. The key is written only after a
synthesis has finished, and it is copied last, so a part stopped half way is
never taken.

Note that the key leaves out how the netlist was mapped. A unit from
``make synth-<unit>`` is flattened and has been through the flow's ``check``
passes, and a part of ``make synth`` keeps the hierarchy above 20,000 gate
equivalents. Both have the same logic and the same ports, but the mapping and
so the slack differ by the usual run-to-run amount. A netlist without a key
(from a checkout that did not write keys) is never taken.

Timing with part models
~~~~~~~~~~~~~~~~~~~~~~~

The joined netlist of all parts would need about 17 GB in OpenROAD (see
Results), so the top is timed in OpenSTA with a timing model of each unit.
``syn/part_timing.tcl`` reads one part netlist in OpenROAD with the slow
(``WC``) and fast (``BC``) libraries, applies ``syn/constraint.sdc`` and
rebuilds the reset net as described under Reset timing. It first writes
``ntv_part.rpt`` with the unit's own figures: cells, flops, macros, area,
the reset buffers removed and added, the worst register-to-register path and
the worst path of all at ``WC``, the worst hold path at ``BC``, the worst
setup and hold path from ``rst_n`` at both corners, and for every ``sync``
port its direct loads, the registers it reaches and its worst path. Then it writes one line per port
bit (``ports.txt``) from two searches over the whole part:

* For an input, the setup margin at ``WC`` and the hold margin at ``BC``
  from the port to the registers and macro pins it reaches.
* For an output, the latest clock-to-output time at ``WC`` and the earliest
  at ``BC``, from the registers and macros that drive it.
* For an output with a combinational path from an input, the worst input to
  output delay at each corner and the inputs that have such a path.

The margins come from the port slacks with the feedthroughs cut
(``set_false_path`` from the inputs to the outputs), so that an input margin
ends at registers and an output time starts there. The feedthroughs are taken
before that cut, from one search per corner from every input to every output.
``syn/port_model.py`` writes the figures as two Liberty models
(``ntv_<unit>_WC.lib`` and ``ntv_<unit>_BC.lib`` in the part's ``model``
folder), each one cell with the unit's ports and a scalar setup and hold
check, clock-to-output arc and feedthrough arc per bit.

OpenSTA ``write_timing_model`` gives the same kind of model, with load
tables on the output arcs. It was tried first and is not used, because it
runs one search per input bit and corner over every endpoint of the part: on
``ntv_mbsyn`` (123,036 cells) it had not finished the slow corner after 5
minutes, and the large parts have ten times the ports. A boundary netlist
(the cells between the ports and their first registers) was tried as well.
It kept 77,713 of the 123,036 cells of ``ntv_mbsyn``, because the macroblock
control and record inputs reach most of the unit, so the whole design would
still not fit.

The scalar model has these limits, which you must keep in mind when you read
the top-level figures:

* An output time is measured with the 2 fF load of the SDC, and an input
  margin with the ``BUFx2`` drive of the SDC, so a port net with a large
  fanout is timed as if the receiving unit had a buffer at its input.
* A feedthrough carries the worst delay from any of its inputs, so a path
  through it can only be pessimistic.
* An input that reaches no register or macro pin has no check.

``syn/top_timing.tcl`` reads the top-level wiring part (the ``ntv_top`` part of
the split, which holds the flat ports, the interfaces between the units and
the sync pulse copies between ``ntv_bectl`` and the stages) with every unit as
its model and applies the same SDC. Its report lists every setup endpoint
at ``WC`` and every hold endpoint at ``BC`` up to
``SYN_PATH_COUNT``, worst first, with the unit where the path starts, the unit
where it ends, the units it passes through and the top-level cells on it, the
worst setup and hold path from ``rst_n`` at both corners, and for every sync
pulse copy its slack and the unit pins that take it. At the top ``rst_n``
drives only the reset pins of the 13 units, and the tree behind each pin is
inside that unit's model, so the top-level net is timed as it is.

``syn/table.py`` joins the part reports and the top-level report into one
table:

* one row per unit: cells, flops, macros, area, register-to-register slack,
  slack of all paths with the port delays of the SDC, hold slack and the
  worst path,
* the worst setup and hold paths from ``rst_n`` of every unit and of the
  top, at both corners,
* the worst cross-unit paths and the worst path of every pair of units,
* the sync pulse copies, each with its slack at the top and the loads and
  registers it reaches in its unit,
* the worst hold paths of the top at ``BC``,
* the worst setup slack and hold slack of the whole design, which take the
  register paths of every unit and the top-level paths (a port path of a
  unit alone is replaced by the real path through the top).

All figures are before placement, with ideal clocks and without wire
parasitics. A cross-unit path is the driving unit's clock-to-output time, the
top-level wiring and the receiving unit's setup margin, without the 30 % port
budgets of the SDC.

``make synth-top-report`` times the top and prints the table also when a
unit has no model yet. That unit is then a black box without timing, so no
path through it is seen, and the target fails at the end with the list of
units that the table lacks.

Modules mapped alone
~~~~~~~~~~~~~~~~~~~~

``make synth-map-<module>`` (for example ``make synth-map-ntv_dpb_list``)
gives a quick figure for one module without the flow. ``syn/map_alone.sh``
reads the module's unit as the flow does (``read_slang`` with ``-D
SYNTHESIS``, the memory macros as black boxes), flattens it, runs the coarse
steps of ``synth`` without the check passes, and maps flops and logic onto the
slow-corner RVT libraries with ABC at 3,125 ps, leaving out the cells that the
flow does not use. OpenROAD then buffers the high-fanout nets
(``repair_design`` without placement) and times the netlist with ideal clocks,
no wires, no port delays and no setup margin. The results are written to
``$SYN_WORK/map/<module>``, and the command prints the cell count, the area,
the longest register-to-register arrival and the longest arrival of all
paths, each with its start and end. An input of the module arrives at time 0,
so a path that starts at an input of an internal module is longer in the unit
by the logic in front of that input. The figures leave out wires and
placement, so keep the register paths at about 2.6 ns.

The modules of ``ntv_dpb`` gave these figures on commit ``372be89``. A module
without registers has no register path. A row marked stopped did not finish on
the loaded machine before the figures were taken.

================  ======  ========  ===========  ==========  ===============================================
Module            Cells   Area um2  Register ps  All ps      Worst path
================  ======  ========  ===========  ==========  ===============================================
ntv_dpb_list      72,587  9,337     2,420        2,420       ``ref_index`` to ``parity`` (modification insert)
ntv_dpb_out       8,534   1,337     776          776         ``head`` to ``ctx_count``
ntv_dpb_jobs      7,715   1,130     870          870         ``slices`` to ``slices``
ntv_dpb_desc      8,881   1,421     411          1,844       the ``pic_slot`` input to ``desc_wr.req_addr``
ntv_dpb_poc       6,465   833       2,446        2,446       ``offset_sum_all`` to ``poc_bottom``
ntv_dpb_scan      34,268  3,734     1,767        1,767       ``bump_mid`` to ``bump_poc``
ntv_dpb_mark      11,326  1,217     none         5,105       the ``mmco_index`` input to ``table_next``
ntv_dpb_rec       12,281  1,221     none         627         the ``expected_mb`` input to ``recw.data``
ntv_dpb_table     \-      \-        \-           \-          stopped before it was mapped
================  ======  ========  ===========  ==========  ===============================================

The rows of ``ntv_dpb_list``, ``ntv_dpb_out``, ``ntv_dpb_rec``, ``ntv_dpb_poc``,
``ntv_dpb_jobs``, ``ntv_dpb_desc`` and ``ntv_dpb_scan`` come from the buffered timing described above (``repair_design -pre_placement``). The other
rows were timed before that step was added, without buffering, so a control
signal that drives hundreds of loads counts as one very slow gate there.
``ntv_dpb_rec`` had 13,071 ps that way and 627 ps with buffering, so the
unbuffered 5,105 ps of ``ntv_dpb_mark`` says little until it is timed again.

Constraints
-----------

=======================  ===========  =============================================
Constraint               Value        Applies to
=======================  ===========  =============================================
clock period             3125 ps      ``clk``
input delay, max         937.5 ps     every input except ``clk``
input delay, min         156.3 ps     every input except ``clk``
output delay, max        937.5 ps     every output
output delay, min        156.3 ps     every output
output load              2 fF         every output
input drive              BUFx2        every input except ``clk``
=======================  ===========  =============================================

Timing is read at the slow corner (``WC``, SS libraries) for setup and at the
fast corner (``BC``) for hold. The unit reports give both checks at both
corners as well.

Port delays of 30 % of the period on both sides leave 1.25 ns for a path from
an input port to an output port. On a unit such a path is a combinational
feedthrough of a handshake (a ``ready`` that depends on a ``valid``), and it
only matters where two units chain such paths at the top level.

Reset timing
~~~~~~~~~~~~

``rst_n`` is a synchronous reset, so it is an ordinary data input. It reaches
the data pin of every control flop through the reset gate, and it reaches the
unit outputs whose readies and valids are gated with it (for example the
AXI valids and readies of ``ntv_mem_rd``, ``ntv_mem_wr`` and
``ntv_host_regs``). It has the input delays of every other input, and no
report cuts it.

Synthesis leaves the reset as one port net with a tree of synthesis buffers
to a few thousand loads, and the flow rebuilds that tree only during
placement. So ``syn/timing.tcl`` and ``syn/part_timing.tcl`` rebuild the
reset net before they report, with the commands of the flow's placement and
resize steps (``syn/reset_tree.tcl``). The synthesis buffers on the net are
removed, the port gets one ``BUFx2`` (as ``buffer_ports`` gives every port),
and ``repair_design -pre_placement`` builds the tree behind it, with the
flow's ``DONT_USE_CELLS`` left out and every other net held. The nets behind
the first gate of a reset path keep the buffers of synthesis, as every other
net does in these reports. The trees have no wires, because nothing is
placed, so the reset slack is optimistic by the wire load of the tree, as
every other slack before placement is.

Only the reset net is rebuilt, because gain buffering of every net changes
paths that have nothing to do with the reset. With every net buffered
(``make synth-mbsyn SYN_QUICK=1`` with the scripts of commit ``55fabc1``),
the worst port path of ``ntv_mbsyn`` went from -36.7 ps to -276.7 ps through
eight such buffers, which the later timing repair of the flow would take out
again. Without the port buffer the tree would start behind the ``BUFx2``
drive of the SDC, which ``repair_design`` does not rebuild, and ``ntv_bectl``
then missed by 1,308 ps from ``rst_n`` to ``picq.ready`` (timed by hand on the
floorplan database of ``make synth-bectl SYN_QUICK=1``).

The unit reports give the worst path of all and the worst path from
``rst_n`` for setup and for hold at both corners, and the part reports give
the paths from ``rst_n`` at both corners. A report stops with an error when
``rst_n`` reaches an endpoint and one of these searches finds no path, so the
reset cannot be left untimed without a failure.

Memories
--------

The flow refuses an inferred memory of more than 4,096 bits, so the RAM
wrappers in ``rtl/lib`` decide at elaboration how an array is built. An array
of at most 4,096 bits stays flops. A larger one is tiled onto one of the
platform's macros: columns of the macro width side by side, and rows of the
macro depth selected by the upper address bits. The footprint of a tiling
counts a 2 um placement halo around each macro. Among the tilings whose
footprint is at most 25 % above the smallest, the wrapper takes the one with
the fewest macros, and of those the smallest (``pick_macro`` in
``ntv_ram_pkg``). Every macro brings its halo, power straps and pin access to
the floorplan, so a few percent of area does not pay for more of them.

==========================  =======================  ===========================
Macro                       Ports                    Used by
==========================  =======================  ===========================
``fakeram7_256x32``         one read or write        ``ntv_ram_sp``
``fakeram7_256x256``        one read or write        ``ntv_ram_sp``
``fakeram7_128x64``         one read or write        ``ntv_ram_sp``
``fakeram7_64x256``         one read or write        ``ntv_ram_sp``
``fakeregfile_32x46``       one read and one write   ``ntv_ram_1r1w``
``fakeregfile_64x64``       one read and one write   ``ntv_ram_1r1w``
``fakeregfile_128x64``      one read and one write   ``ntv_ram_1r1w``
==========================  =======================  ===========================

A macro name gives depth then width. Every macro in ``NTV_MACROS`` of
``syn/config.mk`` has its LEF and Liberty views added to the flow. The
simulation model of each macro is in ``rtl/lib/sim`` and is listed in
``rtl/ntv_lib.f``, so every testbench and the lint run the tiled wrappers. The
slang frontend of the flow replaces a module that has the name of a Liberty
cell by a black box, so the models never reach synthesis.

The models have the behavior that the wrappers promise:

* Read data comes one cycle after the read enable and holds until the next read.
* A ``fakeram7`` macro has one port and no write mask, and a write leaves its
  read data unchanged.
* A ``fakeregfile`` macro reads and writes in the same cycle. A read of the
  word being written returns the old data. The write mask is tied to all ones.

Note that the Liberty views of the macros do not describe the read data on a
write or a collision. The models assume the behavior above, and it must be
checked against the real memories before a tape-out.

The macros that each unit takes are counted by ``make macros`` from the
elaborated design (see below). Run it again after any change to a RAM wrapper
or to the arrays that a unit asks for.

An array above the limit that is not behind a wrapper stops the flow's memory
check, which lists it. A flop array that Yosys infers as a memory (an unpacked
array written at a variable index) is one kind, and must either go behind a
wrapper or be written as a packed array, as the motion queue of ``ntv_dbf``
is. In the run of ``make synth`` on commit ``2c3e900`` the memory check passed
at 8,192 bits in every part that reached it (``ntv_bectl``, ``ntv_cabac``,
``ntv_dbf``, ``ntv_inter``, ``ntv_itq``, ``ntv_mem``, ``ntv_refc`` and the
top-level wiring).

Macros per unit
~~~~~~~~~~~~~~~

``make macros`` reads the whole design as the flow does (``read_slang`` with
``-D SYNTHESIS`` and ``--keep-hierarchy``), keeps the macro models as black
boxes, flattens the design and counts the macro instances by the first level
of their instance name. It runs no synthesis and took 12 to 15 minutes on a
loaded machine. Update the table below from its output.

==========  ======  ========  ================================================
Unit        Macros  Commit    Macro types
==========  ======  ========  ================================================
ntv_host    0       9e377c7
ntv_mem     0       9e377c7
ntv_nal     2       9e377c7   2 ``fakeram7_64x256``
ntv_cabac   1       9e377c7   1 ``fakeregfile_128x64``
ntv_mbsyn   4       9e377c7   2 ``fakeram7_256x256``, 2 ``fakeram7_64x256``
ntv_dpb     2       9e377c7   2 ``fakeram7_256x256``
ntv_bectl   4       9e377c7   4 ``fakeregfile_64x64``
ntv_mvp     6       9e377c7   5 ``fakeram7_256x256``, 1 ``fakeram7_64x256``
ntv_refc    19      9e377c7   16 ``fakeram7_64x256``, 3 ``fakeregfile_128x64``
ntv_inter   3       9e377c7   3 ``fakeregfile_128x64``
ntv_itq     5       9e377c7   5 ``fakeram7_64x256``
ntv_intra   3       9e377c7   3 ``fakeram7_256x256``
ntv_dbf     13      9e377c7   11 ``fakeram7_256x256``, 2 ``fakeregfile_128x64``
total       62
==========  ======  ========  ================================================

The block store that ``ntv_itq`` has taken since takes one more
``fakeram7_64x256`` by the wrapper rule, which makes 6 in ``ntv_itq`` and 63
in all. ``make macros`` has not been run again.

On commit ``2c3e900``, before the single-port line buffers and staging
memories, the same count was 145: ``ntv_nal`` 4, ``ntv_mbsyn`` 20,
``ntv_mvp`` 36, ``ntv_inter`` 4, ``ntv_itq`` 12, ``ntv_intra`` 28 and
``ntv_dbf`` 15, with the other units as above.

Division operators
------------------

Every ``/`` and ``%`` in ``rtl/`` has constant operands once the design is
elaborated. They fall into three groups:

* parameters and widths (``AXI_DATA_W / 8``, ``RING_DEPTH / 2`` and the tile
  counts of the RAM wrappers),
* loop indices of unrolled loops in ``ntv_dbf``, ``ntv_dbf_bs``,
  ``ntv_dbf_burst``, ``ntv_refc_serve``, ``ntv_refc_tags``, ``ntv_mvp_store``,
  ``ntv_intra_rows``, ``ntv_itq_core4``, ``ntv_inter_weight``,
  ``ntv_mbsyn_cabac``, ``ntv_mbsyn_mvdctx`` and ``ntv_mbsyn_rsdctl``,
* the two tx tables of temporal direct and implicit weights
  (``tx_rom`` in ``ntv_mvp_pkg`` and ``make_tx_table`` in ``ntv_inter_pkg``),
  which are localparams computed during elaboration.

QP / 6 and QP % 6 of ``ntv_itq`` are comparisons with multiples of 6
(``qp_div6``), and POC type 1 uses the sequential divider of ``ntv_dpb``.
Each of the 13 units was read as the flow reads it (``read_slang`` with
``-D SYNTHESIS``) and ``proc`` was run. ``stat`` then lists no ``$div``,
``$mod``, ``$divfloor`` or ``$modfloor`` cell in any unit. Note that Yosys
keeps a ``$div`` cell for a signal divided by a constant (``a / 8``), so the
count also shows that no signal is divided by a power of two through the
operator. ``make elab`` and ``make elab-<unit>`` now stop on any such cell
(``select -assert-none`` on the four types), so a divider cannot come back
unnoticed.

Flop arrays over 4,096 bits
---------------------------

Every array above 4,096 bits that is not behind a RAM wrapper is built from
flops. The list below was taken from the elaborated design of ``make synth`` on
commit ``2c3e900``: every register wider than 4,096 bits, with its unpacked
dimensions joined. ``syn/flops.sh <parts folder>`` lists the same from the
flops of the synthesized part netlists, but none of the parts that hold these
arrays had finished synthesis in that run, so the list was not checked
against a netlist.

===========  ================================  ======  =====================================================
Unit         Register                          Bits    Why it stays flops
===========  ================================  ======  =====================================================
ntv_refc     ``u_tags.tags``                   10,240  Eight window rows are looked up per cycle, each in
                                                       its own bank, against all four ways of a set. A RAM
                                                       would need a read port per lookup and its read
                                                       latency inside the one-cycle window read.
ntv_refc     ``u_motion.store``                5,128   Four entries of 1,282 bits (motion of one macroblock
                                                       with its shape). The queue is read combinationally
                                                       at its head, and one entry is five times the width of
                                                       the widest macro.
ntv_dbf      ``u_motion.motion_queue``         10,024  Eight entries of 1,253 bits, read as a whole entry at
                                                       the head. The same width argument applies.
ntv_dbf      ``u_window.win``                  6,400   The 40 x 20 luma window shifts by 16 columns at each
                                                       macroblock and the filter reads any row or column
                                                       of it in a cycle.
ntv_dbf      ``u_window.winc``                 4,608   The chroma window, built the same way.
ntv_dpb      ``table_q``                       5,472   Working copy of the context's DPB table (32 entries
                                                       of 171 bits). Marking, list initialization and slot
                                                       choice compare every entry in the same cycle.
ntv_dpb      ``lists``                         8,192   Both reference lists (32 entries of 128 bits),
                                                       written entry by entry from the table, and read
                                                       two entries per cycle by the record writer.
ntv_inter    ``window``                        8,064   Two window buffers, filled by one and read by the
                                                       other. The interpolation reads a 9 x 9 luma area or
                                                       its chroma pairs at any block position in a cycle.
===========  ================================  ======  =====================================================

The ``ntv_refc`` motion queue is inferred by Yosys as a memory of 5,128 bits,
so ``SYNTH_MEMORY_MAX_BITS`` is 8,192 for ``ntv_refc`` and for the whole design
(``SYN_MEMORY_BITS_<unit>`` in ``syn/synth.mk``). The line buffers of
``ntv_mbsyn`` for MBAFF (three rows of 256 flags) hold 768 bits and are not in
the list.

Results
-------

Whole design on this tree
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run from a clean clone of commit ``580f83a`` (the RTL of
this tree) on 8 cores beside the layout runs and other builds. It took 164
minutes: the elaboration, all 14 parts (the longest ``ntv_dbf`` at 50.5
minutes and ``ntv_dpb`` at 38.1 minutes, peak 3,322 MB), the 13 part timing
models (up to 1,775 s and 3,283 MB for ``ntv_dbf``) and the top-level timing.
Slacks are in ps before placement, with ideal clocks. "Register" is the worst
path between registers of the unit, "alone" adds the port paths with the 30 %
budgets of the SDC, and hold is at ``BC``.

==========  =========  ======  ======  ==========  ========  =======  ======
Unit        Cells      Flops   Macros  Area (um2)  Register  Alone    Hold
==========  =========  ======  ======  ==========  ========  =======  ======
ntv_host    69,192     11,546  0       9,322       +1,861.8  +888.6   +50.9
ntv_mem     52,305     7,239   0       6,657       +1,679.6  +640.2   +48.1
ntv_nal     240,545    31,667  2       33,927      +219.8    +219.8   +31.1
ntv_cabac   138,043    3,131   1       14,652      +404.8    -31.0    +24.0
ntv_mbsyn   123,800    11,210  4       23,498      +787.1    +201.9   +1.4
ntv_dpb     401,170    35,574  2       53,556      -854.9    -854.9   +3.2
ntv_bectl   34,135     4,910   4       5,390       +1,276.6  +829.7   +7.7
ntv_mvp     178,726    17,177  6       36,678      +82.5     +82.5    +2.2
ntv_refc    310,093    35,019  19      62,691      +1,576.6  +857.4   -1.9
ntv_inter   226,393    19,220  3       29,262      +1,416.1  +574.0   +27.5
ntv_itq     231,702    18,733  6       37,159      +1,274.3  +600.6   -1.9
ntv_intra   190,482    24,170  3       32,665      +779.8    +779.8   -1.6
ntv_dbf     504,338    37,891  13      88,758      +810.0    +810.0   +1.4
total       2,700,924  257,487 63      434,215
==========  =========  ======  ======  ==========  ========  =======  ======

The whole design misses setup at ``WC`` by 854.9 ps, on the register path of
``ntv_dpb`` from its context register ``ctx`` through 79 cells to
``u_poc/poc_bottom``. At the top with the unit models the worst cross-unit
path misses by 147.7 ps, from ``cabac.req_field`` of ``ntv_mbsyn`` into
``ntv_cabac``, and the next one has +33.1 ps (``cabac.req_block_cat``).
``ntv_cabac`` alone misses by 31.0 ps on its port path from
``cabac.req_block_cat`` into the write address of its context RAM, which
the top-level figure of that path replaces. Every path from ``rst_n`` meets
at both corners, in every unit (at least +446.5 ps of setup, in
``ntv_mbsyn``, and +178.8 ps of hold) and at the top (+519.2 ps and
+195.8 ps). The sync pulse copies have +2,626.5 ps or more of setup and
+61.2 ps or more of hold at the top. Hold with ideal clocks misses by up to
1.9 ps inside ``ntv_refc``, ``ntv_itq`` and ``ntv_intra``, which the layout
repairs, and ``make synth`` fails on this result. The later subsections give
earlier runs on older RTL.

Two units changed after this run, and ``make synth`` has not been run on
them. ``ntv_dpb`` registers the context state of its POC step:
``make synth-dpb SYN_QUICK=1`` (commit ``4884a68``, 333,147 cells) gives
+771.8 ps between registers, and -617.0 ps alone on the port feedthrough of
``ntv_dpb_desc`` from ``ctxtab.entry`` to ``desc_wr.req_addr``. ``ntv_mbsyn``
registers ``req_field`` and its ring address (see below).

Units with the reset timed
~~~~~~~~~~~~~~~~~~~~~~~~~~

These figures come from ``make synth-<unit> SYN_QUICK=1`` with the scripts
of commit ``6d3f66a`` (RTL as on commit ``1faa3cc``), with the reset net
rebuilt as described under Reset timing. Slacks are in ps before placement,
with ideal clocks and no wires, and the port paths carry the 30 % budgets of
the SDC. The first table has the worst path of all at each corner, and
"Ends" is the number of endpoints that ``rst_n`` reaches.

==========  =======  ========  ========  =======  =======
Unit        Cells    Setup WC  Setup BC  Hold WC  Hold BC
==========  =======  ========  ========  =======  =======
ntv_bectl   33,342   +903.9    +1,082.9  +68.0    +7.7
ntv_mem     49,496   +692.1    +982.4    +97.1    +48.4
ntv_host    66,188   +940.0    +1,104.8  +103.2   +49.9
ntv_cabac   139,548  +128.8    +1,169.0  +93.4    +19.9
ntv_mbsyn   115,135  -36.7     +626.2    +54.9    +1.4
ntv_mvp     138,557  +699.3    +1,133.8  +54.9    +1.4
ntv_refc    308,671  +664.2    +1,195.6  +47.8    -2.0
ntv_intra   146,528  +583.6    +1,204.4  +49.0    -1.3
ntv_nal     234,272  +604.6    +1,197.9  +96.8    +22.3
==========  =======  ========  ========  =======  =======

The paths from ``rst_n`` alone:

==========  ======  ========  ========  =======  =======
Unit        Ends    Setup WC  Setup BC  Hold WC  Hold BC
==========  ======  ========  ========  =======  =======
ntv_bectl   1,986   +1,055.6  +1,159.2  +249.1   +200.2
ntv_mem     7,214   +692.1    +982.4    +248.6   +203.9
ntv_host    5,567   +940.0    +1,104.8  +272.0   +211.3
ntv_cabac   4,505   +1,147.8  +1,200.7  +291.9   +222.1
ntv_mbsyn   8,451   +523.3    +900.6    +274.3   +213.5
ntv_mvp     3,497   +1,014.9  +1,133.8  +235.4   +192.7
ntv_refc    20,798  +1,138.5  +1,195.6  +231.1   +193.7
ntv_intra   10,115  +1,154.6  +1,204.4  +218.9   +178.8
ntv_nal     25,568  +1,143.2  +1,197.9  +296.8   +226.0
==========  ======  ========  ========  =======  =======

Every path from ``rst_n`` meets 3.125 ns at both corners, with at least
+523.3 ps of setup and +178.8 ps of hold slack. The worst reset paths are
the readies and valids that are gated with the reset and leave the unit
combinationally, and in ``ntv_mem`` and ``ntv_host`` they are the worst
paths of the unit:

==========  ==========================================  ==============================================
Unit        Worst setup path from ``rst_n`` (WC)        Worst setup path of all (WC)
==========  ==========================================  ==============================================
ntv_bectl   ``picq.ready``                              ``ctxrst.ctx`` to ``sync.flush``
ntv_mem     ``bectl_rd.req_ready``                      the same
ntv_host    ``cmpl.pic_ready``                          the same
ntv_cabac   ``cabac.init_ready``                        ``cabac.req_block_cat`` to the context RAM
                                                        write data
ntv_mbsyn   ``ctxrst.mbsyn_done``                       ``ctxtab.entry`` to ``rec_wr.req_addr``
ntv_mvp     ``col_rd.req_valid``                        ``ctxtab.entry`` to ``u_col.a2_slot_offset``
ntv_refc    ``ref_rd.req_valid``                        ``sync.pic`` to ``u_serve.bank_rd_line``
ntv_intra   ``sync.intra_ready``                        ``sync.step_ctrl`` to ``edge8``
ntv_nal     ``stream.ready``                            ``u_scan.pos`` to ``stream.ready``
==========  ==========================================  ==============================================

Three figures of the table miss, and none is on a reset path. ``ntv_mbsyn``
misses setup at ``WC`` by 36.7 ps on a feedthrough from the context table
entry through the record address adder to ``rec_wr.req_addr``, which the
port budgets hold to 1,250 ps. ``ntv_refc`` misses hold at ``BC`` by 2.0 ps
from the descriptor register ``u_tags.desc`` into the write data of its
descriptor RAM, and ``ntv_intra`` by 1.3 ps from ``recon_luma`` into the
write data of its neighbour line RAM, both with ideal clocks. Every other
path from a register or a port, and the register paths of every unit, have
positive slack.

Since commit ``1482977`` the ring writer of ``ntv_mbsyn`` loads the burst
address and the ring size of a word into registers when the word is held,
and it compares with the read pointer of the previous cycle, so neither
``ctxtab.entry`` nor ``ring.rd_ptr`` reaches ``rec_wr``. ``cabac.req_field``
is driven by a register of its own (see the macroblock syntax document).
``make synth-mbsyn SYN_QUICK=1`` gives these figures, on the RTL of that
commit and of its parent ``08df69b``, with the scripts of ``08df69b``:

==========  =======  ========  ========  =======  =======  ================
RTL         Cells    Setup WC  Setup BC  Hold WC  Hold BC  Reset setup WC
==========  =======  ========  ========  =======  =======  ================
08df69b     118,243  +0.2      +656.0    +54.9    +1.4     +551.0
1482977     115,048  +510.3    +890.8    +54.9    +1.4     +610.8
==========  =======  ========  ========  =======  =======  ================

On ``08df69b`` the worst path was still the one from ``ctxtab.entry`` to
``rec_wr.req_addr``, with 0.2 ps to spare. On ``1482977`` it is the
feedthrough from ``cabac.rsp_bins`` through the choice among the registered
request candidates to ``cabac.req_max_coef``, with 739.7 ps of logic in the
1,250 ps that the port budgets leave. ``make synth-cabac SYN_QUICK=1`` on
``1482977``, where ``ntv_cabac`` has the RTL of ``1faa3cc``, gives the
figures of the table above again. ``make synth-top-report`` has not been
run on this RTL, so the cross-unit figure of ``req_field`` below is from
the older RTL.

The reset tree adds no path of its own outside ``rst_n``, so the other
figures of a unit are the same as without it (``ntv_cabac`` has +128.8 ps
and ``ntv_bectl`` +903.9 ps, as in the runs before the reset was timed).

At the top, ``make synth-top-report`` on commit ``7f0d767`` timed the wiring
part of the split with the models of these nine units. Their netlists were
taken by key from the unit runs (``syn/parts.py`` with ``SYN_REUSE``) and
their models written by ``syn/models.sh``, the step of
``make synth-models``, which took 41 s (``ntv_host``) to 487 s and
2,295 MB (``ntv_refc``) per unit in OpenROAD. At that rate of about 6 kB
per cell, ``ntv_dpb`` (754,345 cells in the last ``make synth``) would need
about 5 GB, more than the default ``SYN_MODEL_MEMORY_MB``, which was not
tried. The other four units were black boxes, so the target failed at its end
as it must. The reset net has 13 loads there, and its worst paths have
+823.3 ps of setup at ``WC`` and +912.5 ps at ``BC`` (from ``rst_n`` through
the feedthrough of ``ntv_mbsyn`` into ``bits.ready`` of ``ntv_nal``), and
+204.2 ps and +191.0 ps of hold. The AXI readies and valids that are gated
with the reset, with both port budgets of the SDC:

==================  ===============  ==================
Output              Unit             Setup WC from
                                     ``rst_n`` (ps)
==================  ===============  ==================
``s_axil_wready``   ``ntv_host``     +967.2
``s_axil_awready``  ``ntv_host``     +1,010.3
``s_axil_arready``  ``ntv_host``     +1,039.0
``m_axi_awvalid``   ``ntv_mem``      +1,047.4
``m_axi_rready``    ``ntv_mem``      +1,055.7
``m_axi_wvalid``    ``ntv_mem``      +1,058.5
``m_axi_bready``    ``ntv_mem``      +1,098.6
``m_axi_arvalid``   ``ntv_mem``      +1,117.8
==================  ===============  ==================

The same run has -109.8 ps from ``cabac.req_field`` of ``ntv_mbsyn`` into
``ntv_cabac`` (see the known issues), which now leaves ``ntv_mbsyn`` from a
register and has not been timed across units since, -2.0 ps of hold inside ``ntv_refc`` and
+2.8 ps of hold across units (``recbc.data`` from ``ntv_bectl`` into
``ntv_intra``). The ``ntv_mvp`` and ``ntv_intra`` copies of the sync pulse
have +2,775.6 ps and +2,736.7 ps of setup and +94.7 ps and +81.3 ps of
hold. The units ``ntv_dpb``, ``ntv_inter``, ``ntv_itq`` and ``ntv_dbf`` have
no figure with the reset timed, so neither has the whole design.

The figures in the rest of this section were taken before the reset was
timed, with every path from ``rst_n`` cut and the reset net as synthesis left
it, so they hold for the other paths only.

Whole design with part models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run on the RTL of commit ``6a90150`` with ``SYN_QUICK=1``,
``SYN_MEMORY_MB=9000`` and ``SYN_FREE_MB=3000``, from a copy of the tree at
that commit with the longest-first order of ``syn/parts.py``, on the shared
machine (load average about 50 on 8 cores, at times less than 300 MB of
memory available). The netlists were keyed after synthesis with
``syn/part_key.sh`` from the same sources, and ``make synth-models`` and
``make synth-top-report`` were run on the branch. The macro models in
``rtl/lib/sim`` changed after ``6a90150`` but are not in the key, so the keys
of these parts match the branch.

The elaboration took 5 minutes and the split under a minute. The part
synthesis times and peaks were:

==============  =========  =========  ==================================
Part            Time       Peak (MB)  State at the time of writing
==============  =========  =========  ==================================
``ntv_top``     1 min                 finished (wiring only, no cells)
``ntv_bectl``   4.1 min    231        finished
``ntv_mem``     6.3 min    234        finished
``ntv_host``    8.6 min    333        finished
``ntv_mbsyn``   24.7 min   795        finished
``ntv_cabac``   31.9 min   455        finished, model not written yet
``ntv_mvp``     41.5 min   511        finished
``ntv_dpb``     62 min     2,683      killed by the kernel (see below)
``ntv_itq``                           in synthesis, started first
``ntv_refc``                          in synthesis
``ntv_nal``                           in synthesis
``ntv_intra``                         in synthesis
``ntv_dbf``                           waiting for memory
``ntv_inter``                         waiting for memory
==============  =========  =========  ==================================

``make synth-models`` took 2 to 15 minutes per part on the loaded machine
(``ntv_mvp`` 924 s with a peak of 1,149 MB, ``ntv_mbsyn`` 1,040 s with
924 MB), most of it in the feedthrough search and the second whole-part
search. ``make synth-top-report`` took 37 s with 423 MB.

``ntv_dpb`` was killed by the kernel after 62 minutes, in ABC on
``ntv_dpb_list``, when the whole machine ran out of memory (the part held
2.7 GB, the other 20 GB were held by other jobs). Its ABC child process kept
running without its parent until it was stopped by hand 20 minutes later, and
``syn/parts.py`` took the end for a failure instead of a kill, because the
flow reports the kill as ``Command terminated by signal 9``, which it now
recognizes. The parts that had not finished at the time of writing are
listed below the table.

The table of ``make synth-top-report`` at that time has the six units with a
model (``ntv_cabac`` has its part report but no model yet, so its ports were
a black box at the top). Slacks are in ps, setup at ``WC`` and hold at
``BC``, before placement with ideal clocks. "Alone" is the worst path of the
unit with the 30 % port budgets of the SDC.

==========  =======  ======  ======  ==========  ========  =======  ======  =====================================================
Unit        Cells    Flops   Macros  Area (um2)  Register  Alone    Hold    Worst path alone
==========  =======  ======  ======  ==========  ========  =======  ======  =====================================================
ntv_host    69,294   11,546  0       9,329       +1,907    +1,001   +50.2   ``s_axil_arvalid`` to ``s_axil_arready``
ntv_mem     51,168   7,197   0       6,549       +1,657    +707     +47.1   ``memstat.hold`` to ``bectl_rd.req_ready``
ntv_cabac   117,050  3,128   1       12,623      +303      -116     +18.5   ``cabac.req_block_cat`` to the context RAM write data
ntv_mbsyn   123,036  11,190  4       23,383      +839      +173     +1.4    ``cabac.rsp_bins`` to ``u_bitrd.window``
ntv_bectl   34,561   4,910   4       5,399       +1,357    +932     +7.7    ``ctxrst.ctx`` to ``sync.flush``
ntv_mvp     176,091  16,610  6       36,295      +721      -828     +2.2    ``sync.step_ctrl[521]`` to ``u_direct/spatial_ref``
==========  =======  ======  ======  ==========  ========  =======  ======  =====================================================

The worst path of each pair of units at the top (setup, ``WC``):

==========  ==========  ===========  ================================================================
From        To          Slack (ps)   Path
==========  ==========  ===========  ================================================================
ntv_bectl   ntv_mvp     +0.1         ``sync.step_ctrl[521]``, the control register of ``ntv_bectl``
                                     into the spatial direct reference of ``ntv_mvp``
ntv_mbsyn   ntv_mem     +974         ``rec_wr.req_valid``
ntv_bectl   ntv_host    +1,596       ``picq.ready`` through ``ntv_mbsyn`` to ``ctxrst.mbsyn_done``
ntv_host    ntv_mem     +1,628       ``dma_rd.req_valid``
ntv_mvp     ntv_mem     +1,653       ``col_rd.req_valid``
ntv_bectl   ntv_mbsyn   +1,723       ``picq.ready``
ntv_host    ntv_mvp     +1,897       ``ctxtab.entry``
ntv_mbsyn   ntv_bectl   +1,937       ``ring.wr_ptr``
ntv_bectl   ntv_mem     +1,953       ``sync.step_ctrl`` through ``ntv_mvp`` to ``mvp_wr.req_addr``
ntv_mem     ntv_host    +1,967       ``host_dma_rd.rsp_valid``
ntv_host    ntv_bectl   +2,056       ``memstat.hold`` through ``ntv_mem`` to ``rec_rd.req_ready``
ntv_mem     ntv_mbsyn   +2,176       ``mbsyn_wr.rsp_valid``
ntv_mem     ntv_bectl   +2,365       ``bectl_rd.rsp_valid``
ntv_mvp     ntv_bectl   +2,442       ``sync.mvp_ready``
==========  ==========  ===========  ================================================================

``ntv_mvp`` misses by 828 ps alone, on the path that enters at the
``sync.step_ctrl`` input. At the top, where that input comes from the control
registers of ``ntv_bectl`` and not from the 30 % input budget, the same path
meets 3.125 ns with 0.1 ps to spare, which is no margin for the wires of
placement. The worst top-level port path is the AXI-Lite feedthrough of
``ntv_host`` (``s_axil_arvalid`` to ``s_axil_arready``, +998 ps with both
port budgets).

The ``ntv_mvp`` copy of the sync pulse (``u_bectl/sync.mvp_pulse``) has
+2,714 ps of setup and +83.8 ps of hold slack at the top and reaches 2,305
registers through 4 direct loads in ``ntv_mvp``. The other four copies go to
units without a model, so they were untimed. The worst hold path of the top
is +4.7 ps, from the read data of ``ntv_mem`` into ``ntv_bectl``
(``bectl_rd.rsp_data``), and the worst hold slack of the whole table is
+1.4 ps inside ``ntv_mbsyn``. The setup slack over these six units was
+0.1 ps. Every figure of this table is from ``make synth-top-report`` on
commit ``6a90150`` (RTL) and covers six of the thirteen units. The latest
top-level figures, over nine units, are those under Units with the reset
timed (-109.8 ps across units).

Later in the same run ``ntv_nal``, ``ntv_refc`` and ``ntv_intra`` finished
and got their models, and the parts of ``ntv_itq``, ``ntv_dbf`` and
``ntv_inter`` were stopped, because their RTL had changed meanwhile.
``make synth-top-report`` on the nine units (parts of commit ``6a90150``,
the other four as black boxes) adds these rows:

==========  =======  ======  ======  ==========  ========  =======  ======  =====================================================
Unit        Cells    Flops   Macros  Area (um2)  Register  Alone    Hold    Worst path alone
==========  =======  ======  ======  ==========  ========  =======  ======  =====================================================
ntv_nal     241,247  31,598  2       33,905      +166      +166     +21.6   ``u_store/act_pps_entry`` to ``u_ps``
ntv_refc    312,538  35,011  19      62,908      +1,527    +797     -2.0    ``sync.pic[52]`` to ``base_acc[39]``
ntv_intra   188,905  24,170  3       32,498      +729      +729     -1.6    ``row[0]`` to ``recon_luma[997]``
==========  =======  ======  ======  ==========  ========  =======  ======  =====================================================

With ``ntv_cabac`` modelled, the worst cross-unit path is -267 ps, from
``cabac.req_field`` of ``ntv_mbsyn`` into ``ntv_cabac``, and the next is the
+0.1 ps ``ntv_bectl`` to ``ntv_mvp`` path above. The CABAC request port and
the step control of ``ntv_mvp`` changed after this RTL (see the known
issues), so both paths must be timed again. The worst hold slack is -2.0 ps
inside ``ntv_refc`` and +2.8 ps across units (``recbc.data`` from
``ntv_bectl`` into ``ntv_intra``), with ideal clocks. The nine parts have
1,313,890 cells and 222,889 um2. The ``ntv_intra`` copy of the sync pulse
has +2,687 ps of setup and +81.5 ps of hold slack and reaches 34 registers
through 5 loads.

Whole design, joined floorplan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth`` was run on the RTL of commit ``c672dd6``, with
``SYN_QUICK=1`` and ``SYN_MEMORY_MB=8000``, on a machine shared with other
jobs (load average 25 to 30 on 8 cores, 10 to 21 GB of the 24 GB in use by
all jobs). The elaboration took 12.5 minutes (1,365 MB
peak) and the split about 6 minutes. The scheduler started ``ntv_refc`` and
``ntv_dbf`` first, charged at 5,175 MB and 2,760 MB from the peaks of the
run before, which left no room for the parts that had no measured peak.
To use the memory that those two did not take, the first scheduler was
then stopped (``SIGSTOP``, its parts running on) and the other parts were
run by four more ``syn/parts.py`` runs by hand, on disjoint sets of parts
with budgets of 1,000, 3,500, 1,500 and 2,800 MB, so that all of them
together stayed within 10 GB. The table gives the flow's
``synth_stat.txt`` figures (cells include the macros) and the time and
peak memory of each synthesis step, as ``syn/stages.sh`` prints them.

========================  =========  =======  ==========  ==========  =========
Part                      Cells      Macros   Area (um2)  Time (m:s)  Peak (MB)
========================  =========  =======  ==========  ==========  =========
``ntv_top`` wiring        -          0        -           0:06        164
``ntv_bectl``             32,949     4        5,237       3:21        198
``ntv_host``              68,946     0        9,267       1:59        304
``ntv_mem``               51,168     0        6,549       1:38        211
``ntv_cabac``             115,555    1        12,528      7:37        365
``ntv_nal``               240,075    2        33,832      12:14       1,119
``ntv_mbsyn``             120,060    4        23,070      7:06        688
``ntv_mvp``               174,915    6        36,233      7:34        482
``ntv_intra``             191,714    3        32,766      11:09       1,562
``ntv_refc``              370,194    19       68,045      64:36       893
``ntv_inter``             349,488    3        42,814      19:29       2,141
``ntv_dbf``               512,274    13       89,391      40:14       3,282
``ntv_dpb``               754,345    2        86,348      53:06       3,984
``ntv_itq``               490,024    5        62,535      77:52       2,170
========================  =========  =======  ==========  ==========  =========

Each finished part was timed on its own netlist with
``make synth-parts-report`` (``syn/timing.tcl`` at the synthesis stage, slow
corner, ideal clocks, no wires, the unit ports constrained by the SDC with
30 % input and output delays). "Register path" is the worst path between
two registers of the unit, and "all paths" includes the port paths. Hold is
the worst hold slack over both corners with ideal clocks.

==========  ==============  ===========  =========  =============================================
Part        Register path   All paths    Hold (ps)  Worst path of all paths
            slack (ps)      slack (ps)
==========  ==============  ===========  =========  =============================================
ntv_bectl   +1,383          +310         +7.7       ``picq.entry`` to ``picq.ready``
ntv_host    +1,821          +1,019       +50.6      ``s_axil_awvalid`` to ``s_axil_wready``
ntv_mem     +1,657          +707         +47.1      ``memstat.hold`` to ``bectl_rd.req_ready``
ntv_cabac   +230            -430         +19.6      ``cabac.window`` to ``u_store/line_data``
ntv_nal     +217            +217         +26.0      ``u_store/act_sps_entry`` into ``u_ps``
ntv_mbsyn   +845            +234         +1.4       ``ctxtab.entry`` to ``rec_wr.req_valid``
ntv_mvp     +935            -734         +2.2       ``sync.step_ctrl`` to ``u_direct/spatial_ref``
ntv_intra   +846            +846         -1.6       ``row`` to ``recon_luma``
ntv_refc    +889            +560         -2.0       ``sync.pic`` to ``u_tags/geo_addr``
ntv_inter   +1,364          +669         +27.5      ``sync.pic`` to the weight table macros of
                                                    ``u_wprep``
ntv_dbf     +1,133          -124         +3.2       ``sync.step_ctrl`` to ``u_filter/tc0``
ntv_dpb     -8,948          -8,948       +1.4       ``pic_poc_bottom`` to ``u_list/picked``
ntv_itq     +1,328          +1,280       -1.9       ``sync.step_ctrl`` to ``coef_luma``
==========  ==============  ===========  =========  =============================================

Four parts miss 3.125 ns. ``ntv_dpb`` misses by far the most, on a
register path: from ``pic_poc_bottom[17]`` through 18 cells of the top
module and 239 cells of ``u_list`` to ``u_list/picked[8]``, 12,054 ps of
logic in all (52,605,414 ps of total negative slack). That is the list
initialization choosing the next picture by POC in one cycle, and it needs
the same treatment as the table scan (registered stages). The other three
miss on a path that enters at a port:

* ``ntv_cabac`` (-430 ps, 669,646 ps of total negative slack): from the bit
  window input ``cabac.window[31]`` through 44 cells of the two-bin step in
  ``u_core`` and 10 cells of ``u_store`` into the context line register
  ``u_store/line_data``. Its register paths meet timing (+230 ps, from
  ``u_core/ctrl_q`` to ``u_core/step_q``).
* ``ntv_mvp`` (-734 ps): from the macroblock control input
  ``sync.step_ctrl[521]``, through a chain of 16 buffers that Yosys put on
  that input's fanout, the neighbour availability logic of ``u_nbr`` and the
  spatial direct reference choice of ``u_direct``, to
  ``u_direct/spatial_ref[1]``. At the top level the input comes from the
  control registers of ``ntv_bectl``, so the 938 ps of input delay become
  the clock-to-output time of those registers and the wires to
  ``ntv_mvp``, which only the joined netlist can time. The buffer chain
  comes from synthesis, and the flow's resizer rebuilds buffer trees after
  placement, which this run did not reach.

* ``ntv_dbf`` (-124 ps, 1,426 ps of total negative slack): from the
  macroblock control input ``sync.step_ctrl[1831]`` through 16 cells in the
  top module of the unit, 28 in ``u_gather`` and 9 in ``u_filter`` to the
  filter threshold register ``u_filter/tc0[11]``. The same start and end had +649 ps
  in the flattened ``make synth-dbf`` run on commit ``5564e92`` (227,216
  cells against 512,274 here), so the loss comes from the RTL changes since
  then, from the kept hierarchy of the parts, or from both. This was not
  separated.

``ntv_intra``, ``ntv_refc`` and ``ntv_itq`` have -1.6 ps, -2.0 ps and
-1.9 ps of hold slack with ideal clocks, which the clock tree and hold repair of the layout will
change. The other parts meet setup and hold.

``ntv_refc`` took 64.6 minutes and ``ntv_dpb`` 53.1 minutes. ``ntv_refc``
spent 97 % of its time in ABC (51 minutes, most of it on
``ntv_refc_tags``), with a peak of 893 MB, far below the 4.5 GB that the run before had
measured when it was killed, so ``syn/part_memory.tsv`` now holds the peaks
of this run.

``ntv_itq`` finished last, 78 minutes after its start, of which its
scheduler had stopped it for 16 minutes to keep the runs within 10 GB, and
47 minutes went to ABC on its top module. All fourteen parts were then
synthesized, 3.47 million cells in all, but the joined netlist, the
floorplan of the whole design and its unit table were not run, so the
whole design has no cross-unit path or hold
figure of its own.

The floorplan of the whole design is not likely to fit in 10 GB either.
OpenROAD held 2.6 GB to time the 512,274 cells of ``ntv_dbf`` alone, about
5 kB per cell, and the parts have 3.47 million cells, so the joined
design needs about 17 GB before the floorplan's buffer
removal and timing repair start. That run used the joined floorplan and
``syn/units.tcl``, which the part models have since replaced (see Timing
with part models).

Units alone
~~~~~~~~~~~

The figures below come from ``make synth-<unit>``, each unit synthesized
flattened on its own, through the floorplan stage at the slow corner with a
3.125 ns clock. Before placement there are no wire parasitics,
so the slack is optimistic and only shows which logic depth is already too
long. Cells are standard cells without well taps. Area is the cell area with
the macros included. "Register path" is the worst path between two
registers, and "all paths" includes the port paths, which the 30 % port
delays make the tighter ones on most units.

Rows marked "current" were run on this tree on 2026-12-20 with the RTL of
commit ``5564e92`` for the unit (the wrapper rule of ``ntv_ram_pkg`` changes
no tiling in these units). Rows marked "earlier" were run on commit
``3b6eaac`` with the uncommitted working tree of 2026-12-20 between 12:14 and
12:20 UTC, before the wrappers were tiled, so they need a new run. The macro
column of every row is the count of ``make macros`` on commit ``2c3e900``.
The ``ntv_bectl`` row was run again after the picture queue came back and the
sync pulse was registered.

==========  ========  ======  ==========  =============  ==========  ==========================  ========
Unit        Cells     Macros  Area        Register path  All paths   Target                      Run
                              (um2)       slack (ps)     slack (ps)
==========  ========  ======  ==========  =============  ==========  ==========================  ========
ntv_bectl   33,562    4       5,344       +1,457         +941        ``make synth-bectl``        current
                                                                     ``SYN_QUICK=1``
ntv_dbf     227,216   15      56,549      +1,500         +649        ``make synth-dbf``          current
                                                                     ``SYN_QUICK=1``
ntv_cabac   120,048   1       13,327      +748           +3.8        ``make synth-cabac``        f4eeca9
                                                                     ``SYN_QUICK=1``
ntv_mvp     82,353    36      11,127      not read       +37         ``make synth-mvp``          earlier
                                                                     ``SYN_MOCK=1``
ntv_mem     49,529    0       6,373       +1,960         +795        ``make synth-mem``          2569ed4
                                                                     ``SYN_QUICK=1``
ntv_host    67,206    0       8,966       +1,658         +1,006      ``make synth-host``         2569ed4
                                                                     ``SYN_QUICK=1``
ntv_inter   300,088   4       35,604      +1,361         +1,234      ``make synth-inter``        earlier
ntv_itq     427,488   12      52,059      +1,259         +795        ``make synth-itq``          earlier
ntv_dpb     not run   2
ntv_intra   not run   28
ntv_mbsyn   not run   20
ntv_nal     not run   4
ntv_refc    not run   19
ntv_top     not run   145
==========  ========  ======  ==========  =============  ==========  ==========================  ========

The ``ntv_dbf`` run went through synthesis and the start of the floorplan
stage with ``make synth-dbf``. It was stopped in macro placement after 20
minutes, and ``syn/timing.tcl`` was run on the floorplan database before
macro placement, which is what ``SYN_QUICK=1`` does. Macro placement moves
macros only, so the netlist and the timing before placement are the same.
The ``ntv_mvp`` and ``ntv_cabac`` runs had their large memories replaced by
the flow's stand-in (``SYN_MOCK=1``), so their cell and macro counts differ
from the tiled design. Hold slack at the fast corner is positive on both
current runs (+1.8 ps on ``ntv_dbf``, +7.7 ps on ``ntv_bectl``, with ideal
clocks).

A run takes 4 minutes for ``ntv_bectl`` and about 60 minutes for
``ntv_dbf`` to the floorplan database on a machine shared with seven other
jobs (load average about 30 on 8 cores), 49 minutes of it in Yosys. Runs of
``ntv_inter`` and ``ntv_itq`` took 35 to 65 minutes on two cores.

Worst paths of the current runs:

==========  ================================================  ==========================================
Unit        Register path (start to end)                      All paths (start to end)
==========  ================================================  ==========================================
ntv_bectl   ``u_fetch.fetch_ptr`` to ``u_fetch.fetch_ptr``    ``ctxrst.ctx`` to ``sync.flush``
ntv_dbf     ``pic`` to ``pix_wr.req_addr``                    ``sync.step_ctrl`` to ``u_filter.tc0``
ntv_cabac   ``u_core.ctrl_q`` to the context RAM macro         ``cabac.req_max_coef`` to ``u_core.step_q``
==========  ================================================  ==========================================

The worst path of ``ntv_bectl`` is a feedthrough from the context reset
input to ``sync.flush`` (941 ps of slack with the port delays). The worst path of ``ntv_dbf`` starts
at the macroblock control that ``ntv_bectl`` holds in registers and ends in
the filter threshold (1,538 ps of logic after the port).

Step control of ntv_mvp and ntv_dbf
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the parts of ``make synth`` on commit ``c672dd6`` the worst paths of
``ntv_mvp`` and ``ntv_dbf`` started at the ``sync.step_ctrl`` input, which
``ntv_bectl`` drives from its step registers. Each unit now loads its own
copy of its step's control from the step before on its pulse
(``step_ctrl[0]`` for ``ntv_mvp``, ``step_ctrl[5]`` for ``ntv_dbf``), which
holds the same value from the next cycle on (see the sync rules of the back
end). ``ntv_mvp`` also keeps its own copy of the picture record from
``pic_start``, as ``ntv_dbf`` already did. No path runs from these ports into
the logic of either unit, and no cycle is added.

==========  =========  =======  ======  ==========  =========  =========  =========  ==========================
Unit        RTL        Cells    Macros  Area (um2)  Register   All paths  Hold (ps)  Target
                                                    path (ps)  (ps)
==========  =========  =======  ======  ==========  =========  =========  =========  ==========================
ntv_mvp     before     138,773  6       33,017      +1,252.9   +0.3       +1.4       ``make synth-mvp``
                                                                                     ``SYN_QUICK=1``
ntv_mvp     after      138,557  6       33,126      +1,311.7   +699.3     +1.4       ``make synth-mvp``
                                                                                     ``SYN_QUICK=1``
ntv_dbf     before     \-       \-      \-          \-         \-         \-         not run
ntv_dbf     after      \-       \-      \-          \-         \-         \-         not run
==========  =========  =======  ======  ==========  =========  =========  =========  ==========================

"Before" is the RTL of commit ``6a90150``, and "after" the RTL of commit
``1faa3cc``, which has the local copies and the later changes to the
co-located read, timed with the reset (see Units with the reset timed). The worst path of all paths of ``ntv_mvp`` before the change is
a feedthrough from the picture structure bit of ``sync.pic`` through the
place bits of the motion store address and its 40-bit adder to the
``motion_wr.req_addr`` output. The floorplan repair of the flow resized three
gates on it and took it from -18.5 ps to +0.3 ps. With the local picture
record that path starts at a register. Timed by hand with
``find_timing_paths`` from each group of inputs on the same database, the worst path from ``sync.step_ctrl`` has +0.8 ps and ends at the
same output through the macroblock position bits of the place, from
``sync.pic`` +0.3 ps, from ``ctxtab.entry`` +695.6 ps (into
``u_col.a2_slot_offset``) and from ``recbc`` +1,626.4 ps. The path from
``sync.step_ctrl`` to ``u_direct/spatial_ref`` that missed by 734 ps in the
parts run was not the worst in this flattened run, which suggests that the
miss came from the kept hierarchy and buffer chain of the parts run. This
was not separated. Before the change the worst register path ran from the
list table macro to the temporal direct scale stage ``u_direct.u_scale``.

The cycle counts of ``make test-mvp`` and ``make test-dbf`` are the same
before and after the change, case by case, and ``top.qcif_ip`` of
``make test-top`` still gives 87.1 cycles between pulses.

The ``sync.mvp_pulse`` input reached 2,087 endpoints with 293 ps of logic
and 1,894.5 ps of slack before the change, so the pulse fanout is not among
the worst paths of ``ntv_mvp`` and its copy is not duplicated inside the
unit.

After the change the worst path of all runs from ``ctxtab.entry`` into
``u_col.a2_slot_offset`` (+699.3 ps), and ``sync.mvp_pulse`` reaches 2,192
endpoints with 244.0 ps of logic and 1,943.5 ps of slack.

``make synth-dbf SYN_QUICK=1`` was not run on this change, neither before
nor after it, because the machine was shared by long runs and one
``ntv_dbf`` synthesis takes about an hour there. The path of ``ntv_dbf``
that missed by 124 ps entered at ``sync.step_ctrl`` and is gone with the
local copy. Which path of ``ntv_dbf`` is now the worst, and the fanout of
``sync.dbf_pulse`` on this tree, have not been measured.

Area against the job
--------------------

The table gives the cells of each unit in the ``make synth`` run on commit
``c672dd6`` (Results) and in the run on commit ``6a90150`` where that run
finished the unit, and says whether the count fits the job of the unit. A
unit fits when its cells go to the storage and arithmetic that its job and
its throughput target need. Where it does not, the cause named is in the RTL.
The storage and multiplier figures were read from Yosys after the coarse
steps of the flow (``read_slang`` of the unit with ``--keep-hierarchy``, then
``proc``, ``opt``, ``wreduce``, ``alumacc``, ``memory -nomap`` and
``stat -width``), run by hand on commit ``c672dd6``.

==========  ==========  ==========  ====  ===================================================
Unit        Cells       Cells       Fits  Where the cells go
            c672dd6     6a90150
==========  ==========  ==========  ====  ===================================================
ntv_bectl   32,949      34,565      yes   ring reader, record broadcast and the macroblock
                                          control registers of every stage
ntv_host    68,946      69,294      yes   registers and job state of 16 contexts, command
                                          fetch, retire and the stream DMA
ntv_mem     51,168      51,168      yes   six read and six write clients with their
                                          outstanding tables and the write guard
ntv_cabac   115,555     see below   yes   the context initialization ROM as logic (16 tables
                                          of 4,096 bits) and the two-bin engine
ntv_mbsyn   120,060     123,040     yes   CAVLC and CABAC syntax with the neighbour line
                                          buffers in macros
ntv_nal     240,075     see below   no    not analyzed; about twice ``ntv_mbsyn`` for header
                                          parsing, which is more than the job suggests
ntv_mvp     174,915     see below   yes   neighbour prediction, spatial and temporal direct
                                          for two lists, the motion store
ntv_intra   191,714     see below   no    8,157 flop bits of reconstruction samples in the
                                          top module, and residual and prediction banks as
                                          flop arrays behind the RAM wrappers
ntv_refc    370,194     see below   no    the tag store (10,240 flop bits) compared by eight
                                          window rows against four ways in one cycle
ntv_inter   349,488     see below   no    the window double buffer, prediction and list 0
                                          copy in flops, read and written at any position
ntv_itq     490,024     see below   no    the coefficients of a macroblock in flops with a
                                          write multiplexer per coefficient, and 91
                                          multipliers
ntv_dbf     512,274     see below   no    the deblocking window in flops, read at any row or
                                          column, and an eight-entry motion queue in flops
ntv_dpb     754,345     see below   no    list initialization that forms and compares the
                                          sort key of all 32 entries in the cycle of every
                                          pick, and the table and both lists in flops
==========  ==========  ==========  ====  ===================================================

"See below" marks a unit that the run on ``6a90150`` had not finished when
these figures were taken (see Results). The units that do not fit are
described below. ``ntv_dpb``, ``ntv_itq`` and ``ntv_inter`` are being
reworked for area and timing at the time of writing, so the causes are
described here and not changed.

``ntv_dpb`` keeps a working copy of the context's DPB table (32 entries of
171 bits, 5,472 flop bits) and both reference lists (32 entries of 128 bits,
8,192 flop bits) in flops, because marking, list initialization and slot
choice compare every entry in the same cycle. The list initialization picks
the next picture by POC or frame number with a balanced search tree over the
32 entries, but the sort key of every entry is formed and compared in the
cycle of each pick. Mapped alone, ``ntv_dpb_list`` has 364,160 of the
unit's gates, and the same path misses 3.125 ns by 8,948 ps. The keys could
be formed once per list and registered, which takes that logic out of every
pick.

Three back end units were far larger than their job needs, and in each the
cause was in the RTL. In the parts run above ``ntv_itq`` has 490,024 cells
(62,535 um2), ``ntv_inter`` 349,488 (42,814 um2) and ``ntv_intra`` 191,714
(32,766 um2), while ``ntv_cabac``, which holds 1,024 contexts and the two-bin
engine, has 115,555. ``ntv_dpb`` (754,345 cells) is the largest part of all,
but its RTL is being reworked for timing and is not covered here.

``ntv_itq`` and ``ntv_inter`` have been changed since. To compare the RTL
before and after without the flow, each unit was mapped alone by hand with
Yosys 0.69 in this order: ``read_slang`` with ``-D SYNTHESIS``,
``--keep-hierarchy`` and the macros as black boxes, as the flow reads it, then
the coarse and fine steps of ``synth -flatten`` without its ``check`` passes
(``proc`` to ``memory -nomap``, ``opt -full``, ``memory_map``, ``techmap``),
``dfflibmap`` and ``abc`` onto the RVT slow-corner cells of ASAP7 without the
flow's don't-use cells, and ``stat -liberty``. There are no wires, no timing
constraint and no resizing, so the figures compare trees with each other and
not with the flow. The generic gate count is the ``stat`` before
``dfflibmap``.

The table counts the storage and multipliers of the two changed units as
read from their RTL, before (commit ``6a90150``) and after.

==========  ==========================================  ==========  ==========
Unit        Item                                        Before      After
==========  ==========================================  ==========  ==========
ntv_itq     flops of the coefficient array, or of the   7,168       2,432
            gathered block, quad in hand and DC copy
ntv_itq     variable multipliers                        91          64
ntv_itq     ``fakeram7_64x256`` macros                  5           6
ntv_inter   sources of a window row (beat rows)         9           1
ntv_inter   sources of a luma sample of ``mirror``      16          1
            and ``list0``
ntv_inter   sources of a chroma sample of ``mirror``    16          4
            and ``list0``
==========  ==========================================  ==========  ==========

The quick maps were started on both trees of both units, but none had
left Yosys's coarse steps (the SAT-based ``share`` pass took the longest on
the loaded machine) when this page was last written, so there are no
before and after cell counts of that method yet.

``ntv_itq`` kept the coefficients of a whole macroblock in flops: 28 blocks of
16 coefficients of 16 bits (7,168 bits), cleared for every macroblock and
written from any lane of two coefficient words, so each coefficient had its
own write multiplexer and position decode. They are now in a one-port block
store of 32 words of 256 bits (one ``fakeram7_64x256``), written one block per
cycle during the load and read one block or 8x8 row pair per cycle by the
transform (see the ``ntv_itq`` section of the pixel path page). The load
gathers one block at a time in a 1,024-bit register, and the quad in hand is
copied into another 1,024 bits, so 2,048 flops and a DC copy of 384 flops
replace the 7,168. The unit had 91 variable multipliers: 16 scale products
(8-bit weight times the 5-bit level scale) and 16 coefficient products in each
of the 4x4 and 8x8 cores, and three scale products and 24 DC products in
``ntv_itq_dc``. The DC blocks now go through the 4x4 pipeline, whose 16
coefficient products were widened from 16 to 20 bits for them, so 64
multipliers are left. The weight-times-scale products depend only on the
slice's scaling lists and QP, so they could still be formed once per slice
and kept in the scaling store, which was not done.

The change costs cycles. ``make test-itq`` gave a mean of 50 and a maximum of
72 cycles per macroblock before, and gives 58 and 100 now. Over macroblocks
of 40 or more coefficient words the mean went from 62 to 85, and the maximum
from 72 to 100 in both. In ``top.qcif_ip`` (``make test-top``) the ``ntv_itq`` step took
46.2 cycles per macroblock before and takes 47.9 now, and the pulse spacing,
which ``ntv_dbf`` sets, went from 87.1 to 87.3. Every figure is
below the 150 cycles of the back end budget.

``ntv_dbf`` holds a 40 by 20 luma window (6,400 bits) and a 24 by 12 chroma
window (4,608 bits) in flops, and ``ntv_dbf_gather`` picks four rows of
eight samples from any row or column of it in a cycle, so every gathered
sample has a multiplexer over the whole window. The window is written back
at any position after the filter, which adds a write multiplexer in front of
every sample. The motion queue (eight entries of 1,253 bits, 10,024 bits) is
read as a whole entry at its head. A window that shifts by a fixed step and
is read at a few fixed taps would remove most of the multiplexers.

``ntv_inter`` keeps its window double buffer (two windows of 21 by 24
samples, 8,064 bits), the macroblock prediction (``mirror``, 3,072 bits) and
the list 0 copy for averaging (``list0``, 3,072 bits) in flops. None of them
is accessed one word per cycle: a beat writes nine rows of a window, the
filters read a 9 by 9 luma area or 5 by 5 chroma pairs of it at any 4x4
offset in one cycle, and a block result writes and reads a 4 by 4 area of
``mirror`` and ``list0``. So they stay flops. Their write and read
multiplexers were wider than the access needs, because the RTL wrote a beat
row at any window row and a block at any sample position. A beat starts at
window row 0, 9 or 18 (``a_win_row``), so each window row now takes one beat
row, and blocks are placed by their 4x4 tile (luma) or 2x2 grid position
(chroma), so each sample has an enable and at most four sources. The
per-macroblock cycles of ``make test-inter`` did not change (83 cycles for
sixteen bi-predicted weighted 4x4 partitions in case 1). The 6-tap filters
themselves are 163 constant multiplications, which map to adders.

``ntv_refc`` looks up eight window rows per cycle, each against the four ways
of its set, in a tag store of 10,240 flop bits, and steers each window byte
from the 32 bytes of its row's line. Its 19 macros hold the data. The tag
compare and the byte steering are what the one-cycle window read costs.

``ntv_intra`` holds 8,157 flop bits in its top module, nearly all of them
8-bit and 9-bit sample registers of the reconstruction (464 words of 9 bits
and 448 of 8 bits). They were not moved into RAMs, because their access is
not one word per cycle. The residual registers are loaded one row per cycle
but read as a 4x4 block at any block position or as 8x8 rows. The
reconstruction registers are written as rows, as 4x4 blocks and as 8x8 rows,
and the 4x4 and 8x8 predictors read the column left of a block, the row above
it and its corner at any block position in one cycle. A RAM would need the
predictors to read their neighbours over several cycles, which changes the
intra cycle counts of the pixel path page. Its residual and prediction banks
are flop arrays behind the RAM wrappers on top of that (see flops in place of
macros in the known issues).

``ntv_nal`` has not been broken down by module. Its 240,075 cells are twice
those of ``ntv_mbsyn`` for the parsing of parameter sets and slice headers,
which run at most once per slice, so the count is suspicious and should be
read per module from the hierarchical part netlist before it is changed.

``make synth-itq SYN_QUICK=1`` was started on the final ``ntv_itq`` RTL
(commit ``c0ffae8``) at 09:16 UTC. When this page was last written it was
still in the flow's Yosys synthesis (in its ``share`` pass), so the unit has
no new cell, area or slack figure, and the table of units alone still gives
the older runs. ``make synth-inter`` was not run.

Sync pulse
----------

The sync pulse is registered in ``ntv_bectl``, one flop per stage and one for
``ntv_bectl`` itself (see the sync rules of the back end). The stage readies go
only into the decision logic, and each stage copy leaves ``ntv_bectl``
straight from its flop, so no net carries the pulse from one unit into the
others. Each copy is gated with its own output (the next value is the
decision and not the copy itself). Without that, Yosys merged the five copies
into one flop, because the ``keep`` attribute on a variable does not reach its
flop through ``read_slang``.

``make synth-bectl SYN_QUICK=1`` gives these figures before placement, with
``syn/timing.tcl`` for the ports and a ``find_timing_paths`` and
``get_fanout`` run from each pulse flop on the same database.

======================================================  =====================  ===========
Segment                                                 Timing                 Endpoints
======================================================  =====================  ===========
Any ready port to the decision flops and the watchdog   455 to 462 ps logic    23
Each stage copy flop to its ``sync.*_pulse`` port       105 ps arrival         1 each
Own copy to the registers of ``ntv_bectl``              1,948 ps slack         3,533
Worst path of the unit (``ctxrst.ctx`` to ``flush``)    941 ps slack
======================================================  =====================  ===========

The fanout of each copy inside its stage is not measured on this design. An
earlier ``make synth-dbf SYN_QUICK=1`` found 1,113 registers and 377 ps of
logic behind the pulse port of ``ntv_dbf``. ``ntv_mvp``, ``ntv_inter``,
``ntv_itq`` and ``ntv_intra`` have not been run with this report, and the
copy nets across the floorplan are timed only by ``make synth``, which has
not been run on this design. The register costs one cycle per macroblock
when a stage limits the step (see the back end figures of ``make test-top``).

At the top level ``make synth-top-report`` lists every ``sync.*_pulse`` copy
with its slack at the top and, from the part netlist of the unit that takes
it, its direct loads and the registers it reaches.

The parts of the latest ``make synth`` run give the pulse as it is on this
tree, one combinational net from ``ntv_bectl`` (the per-stage register copy
of the pulse is not on this tree). The table lists, for each stage timed by
``make synth-parts-report``, its ready register to its ready port and its
pulse port to the registers it reaches.

==========  =================  ====================  ===========
Part        Ready to port      Pulse port to         Registers
            (ps)               registers (ps)        reached
==========  =================  ====================  ===========
ntv_dbf     134                398                   1,113
ntv_mvp     138                305                   2,305
ntv_inter   134                195                   28
ntv_intra   134                277                   34
ntv_itq     134                458                   6,584
ntv_refc    no ready           not connected         0
==========  =================  ====================  ===========

The pulse reaches 10,064 registers in these five stages, besides those of
``ntv_bectl``, 6,584 of them in ``ntv_itq``. The longest sum, from the
``ntv_mvp`` ready through the AND of ``ntv_bectl`` (about 310 ps) into
``ntv_itq``, is about 910 ps, so about 2.2 ns are left for the buffer tree
and the wires of the net. The
``sync.flush`` net, which ``ntv_bectl`` drives from its context reset input
(327 ps of logic from the ``ctxrst.ctx`` port to the ``sync.flush`` port),
reaches 21,182 registers in ``ntv_refc`` with 941 ps of logic after the
port, and 2,419 in ``ntv_mvp``, twice the fanout of the pulse.

Failing paths
-------------

This section gives the runs of single units that came before the latest
``make synth``. The misses of that run (``ntv_dpb``, ``ntv_mvp``,
``ntv_cabac`` and ``ntv_dbf``) are under Results.

In those earlier runs ``ntv_cabac`` was the only unit that missed 3.125 ns
at the floorplan stage. After two attempts its best figure was -103 ps, on the path from the input
``cabac.window[31]`` through both bins and their renormalization to the
output ``cabac.consume[1]``, which the port delays hold to 1,250 ps. Its
register paths meet timing. No other unit run so far has a negative setup or
hold slack. The engine now decodes from its own bit buffer and every port of
the unit is registered, so that path is gone, and the unit meets 3.125 ns
before placement with +3.8 ps (``make synth-cabac SYN_QUICK=1``).

The one-cycle window read of ``ntv_refc`` (tag lookup, bank read and the
byte steering of ``ntv_refc_serve``) has no flow figure yet. Each window byte
used to be picked from all 4,096 bits of the eight banks, and the unit did not
get through synthesis. Each row now takes its 128-bit line from the two banks
of its phase first, and each byte then picks from 32 bytes. With that,
``make synth-refc SYN_QUICK=1`` reached ABC after 5 minutes with 211,508
generic gates, and was stopped after 60 minutes in ABC on the loaded machine.
Mapped alone with Yosys and ABC on the slow-corner libraries (no wires, no
setup margin, not the flow), ``ntv_refc_serve`` has 1,671 ps of logic and
``ntv_refc_tags`` 2,529 ps, from the walk row through the page multiply and
the 40-bit address add to ``look_addr``. That is the likeliest path of the
unit to fail after placement, and registering the page and block row a stage
earlier is the fix to try first.

``ntv_dpb`` missed in its part of the latest ``make synth`` by 8,948 ps in
the list initialization (see Results), and in ``make synth-dpb SYN_QUICK=1``
on commit ``0a58263`` by 8,401 ps at the end of the same search. The table
scan is a set of balanced trees with two register stages, and
``ntv_dpb_list`` now ranks its candidates from registered sort keys (see the
list pipeline in ``dpb.rst``). The modules mapped alone are listed under
Modules mapped alone. ``make synth-dpb SYN_QUICK=1`` on commit ``372be89`` did not finish in time to give figures (see the known issues).

The failing cross-unit paths of the whole design are listed by
``make synth-top-report`` (see Results). The parts of the ``c672dd6`` run
that are listed below were timed on their own netlists with
``make synth-parts-report``, and none has a failing path:

===========  ===========  =========  ===========================================
Part         Setup (ps)   Hold (ps)  Worst setup path
===========  ===========  =========  ===========================================
ntv_bectl    +310         +7.7       ``picq.entry`` to ``picq.ready``
ntv_mem      +707         +47.1      ``memstat.hold`` to ``bectl_rd.req_ready``
ntv_host     +1,019       +50.6      ``s_axil_awvalid`` to ``s_axil_wready``
ntv_mbsyn    +234         +1.4       ``ctxtab.entry`` to ``rec_wr.req_valid``
===========  ===========  =========  ===========================================

All four worst paths are port-to-port feedthroughs, which the 30 % port
delays hold to 1,250 ps. Their register paths have +1,821 ps (``ntv_host``),
+1,657 ps (``ntv_mem``) and +979 ps (``ntv_mbsyn``, from the picture width in
``u_mbctl.u_fsm`` to the CABAC request register) of slack.

The ``ntv_mbsyn`` row comes from a second ``make synth`` run, started on
commit ``d6b6da9`` (one-port RAMs) with ``SYN_JOBS=3`` and ``SYN_QUICK=1``
and stopped after 40 minutes, when only ``ntv_mbsyn`` had finished
(120,256 cells, 4 macros, 23,253 um2 with the macros). ``ntv_nal`` and
``ntv_dpb`` were still in synthesis then.

Driver conflict in ntv_mbsyn
----------------------------

Yosys reports two drivers on ``cabac.window``, ``cabac.window_count`` and
``cabac.window_end`` of ``u_mbsyn.u_mbctl.u_cabac`` (the whole-design run
named it ``u_mbsyn.u_bitrd.window[95]``, the register that feeds them). It
was found by reading ``ntv_mbsyn`` alone with ``read_slang --keep-hierarchy``,
as the flow reads it, then ``proc``, ``flatten`` and ``check``. ``ntv_mbsyn`` drives the three signals with
``assign`` statements, and it also passes the whole ``ntv_cabac_if.mbsyn``
modport down through ``u_mbctl`` to ``ntv_mbsyn_cabac``. In that modport they
are outputs, and ``read_slang`` gives the child a driver for every output of a
modport port, undefined where the child assigns nothing. The netlist then has
the real driver and an undefined one on the same net, which the flow may
resolve either way. Simulation does not show it, because Verilator treats the
interface signals as variables with one writer.

The ``assign`` statements now sit in ``ntv_mbsyn_cabac``, and the bit
reader outputs go down to it as plain ports, so every output of the modport
has one driver. The word channel that replaced the window (``bits_valid``,
``bits_data``, ``bits_count``, ``bits_end``) is driven the same way. ``ntv_mbsyn`` read with ``--keep-hierarchy``, ``proc`` and
``check`` then reports no problem. ``make elab`` now reads every unit with
``--keep-hierarchy`` as well, and finds the conflict when the fix is taken
out.
