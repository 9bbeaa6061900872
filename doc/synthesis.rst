Synthesis and timing
====================

The decoder is implemented on ASAP7 with the OpenROAD flow at one clock of
320 MHz (3.125 ns). Every unit and the top level go through the same flow
configuration (``syn/config.mk``) and the same constraints
(``syn/constraint.sdc``). A unit has SystemVerilog interface ports, so the
slang frontend is run with ``--allow-toplevel-iface-ports``, which turns each
modport signal into a plain port named after the interface instance (for
example ``sync.pulse``). No wrapper module is needed.

Running the flow
----------------

You need the OpenROAD flow at ``$FLOW_HOME`` (default ``/opt/orfs/flow``).
The flow writes several gigabytes, so it runs in ``$SYN_WORK/<design>``
(default ``/tmp/syn_work``), outside the repository.

=================================  ===========================================
Command                            Result
=================================  ===========================================
``make synth-<unit>``              synthesis, floorplan and timing of one unit
``make synth-unit UNIT=<unit>``    the same, with the unit named by a variable
``make synth``                     the same for ``ntv_top``
=================================  ===========================================

A unit's sources are ``rtl/ntv_pkg.f``, ``rtl/ntv_if.f``, ``rtl/ntv_lib.f``
and ``rtl/<unit>/ntv_<unit>.f``. The flow runs synthesis and the floorplan
stage, then ``syn/timing.tcl`` writes ``reports/asap7/<design>/base/ntv_timing.rpt``
in the work folder and the make target prints its first lines. ``SYN_CORES``
sets the flow's thread count (default ``$(JOBS)``).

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
fast corner (``BC``) for hold. Before placement the reset net has no buffer
tree, so ``syn/timing.tcl`` removes paths from ``rst_n`` from its report. The
SDC itself keeps ``rst_n`` constrained, so the later flow stages time it.

Port delays of 30 % of the period on both sides leave 1.25 ns for a path from
an input port to an output port. On a unit such a path is a combinational
feedthrough of a handshake (a ``ready`` that depends on a ``valid``), and it
only matters where two units chain such paths at the top level.

Memories
--------

The flow refuses an inferred memory of more than 4,096 bits, so the RAM
wrappers in ``rtl/lib`` decide at elaboration how an array is built. An array
of at most 4,096 bits stays flops. A larger one is tiled onto one of the
platform's macros: columns of the macro width side by side, and rows of the
macro depth selected by the upper address bits. The wrapper takes the macro
with the smallest total footprint, counting a 2 um placement halo around each
macro (``ntv_ram_pkg``).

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

The wrapper instances of the tree and the macros they take are listed below.
Width and depth are those of the instance.

==========  ===============================  ============  ======  ===========================
Unit        Instance                         Width x       Kind    Macros
                                             depth
==========  ===============================  ============  ======  ===========================
bectl       ``u_fetch.u_buf``                256 x 64      1r1w    4 ``fakeregfile_64x64``
cabac       ``u_store.u_ram``                56 x 128      1r1w    1 ``fakeregfile_128x64``
dbf         ``u_line_ram``                   2,452 x 256   sp      10 ``fakeram7_256x256``
dbf         ``u_serial_ram``                 32 x 256      1r1w    2 ``fakeregfile_128x64``
dbf         ``u_recon_ram``                  128 x 64      1r1w    2 ``fakeregfile_64x64``
dpb         ``u_table``                      159 x 512     sp      10 ``fakeram7_256x32``
intra       ``u_resid_ram``                  256 x 96      1r1w    4 ``fakeregfile_128x64``
intra       ``u_pred_ram``                   128 x 64      1r1w    2 ``fakeregfile_64x64``
intra       ``u_pcm_ram``                    256 x 128     1r1w    4 ``fakeregfile_128x64``
intra       ``u_nbr.u_line_ram``             514 x 256     1r1w    18 ``fakeregfile_128x64``
inter       ``u_wprep.u_table``              212 x 128     1r1w    4 ``fakeregfile_128x64``
itq         ``u_scaling_ram``                256 x 64      1r1w    4 ``fakeregfile_64x64``
itq         ``u_coef_even_ram``              256 x 128     1r1w    4 ``fakeregfile_128x64``
itq         ``u_coef_odd_ram``               256 x 128     1r1w    4 ``fakeregfile_128x64``
mbsyn       ``u_mbctl.u_nbr.u_nbr_ram``      175 x 256     1r1w    6 ``fakeregfile_128x64``
mbsyn       ``u_stage.u_ram``                256 x 128     1r1w    4 ``fakeregfile_128x64``
mvp         ``u_records.u_ref_tab``, twice   20 x 256      1r1w    2 ``fakeregfile_128x64`` each
mvp         ``u_line``                       320 x 256     1r1w    10 ``fakeregfile_128x64``
nal         ``u_store.u_offsets``            256 x 64      1r1w    4 ``fakeregfile_64x64``
refc        ``u_desc.u_ram``                 178 x 128     1r1w    3 ``fakeregfile_128x64``
refc        ``u_serve.g_bank[*].u_bank``     512 x 64      sp      2 ``fakeram7_64x256`` each
            (8 banks)
==========  ===============================  ============  ======  ===========================

The list was taken from the elaborated tree (``slang --ast-json``) with the
choice rule of ``ntv_ram_pkg``. It adds up to 120 macros. ``ntv_host`` and
``ntv_mem`` have no array above the limit.

An array above the limit that is not behind a wrapper still stops the flow's
memory check, which lists it. The 65,536-bit context initialization table of
``ntv_cabac`` is one. A flop array that Yosys infers as a memory (an unpacked
array written at a variable index) is another kind, and must either go behind
a wrapper or be written as a packed array, as the motion queue of ``ntv_dbf``
is. Until then a run of the whole top needs ``SYNTH_MEMORY_MAX_BITS`` raised on
the command line, and such a run builds those arrays as logic.

Results
-------

The figures below come from synthesis and the floorplan stage at the slow
corner with a 3.125 ns clock. Before placement there are no wire parasitics,
so the slack is optimistic and only shows which logic depth is already too
long. Cells are standard cells without well taps. Area is the cell area with
the macros included. "Register path" is the worst path between two registers and "all paths"
includes the port paths.

All runs used commit ``3b6eaac`` with the uncommitted working tree of
2026-12-20 between 12:14 and 12:20 UTC.

==========  =====================  ========  ==========  =============  ==========  ======
Unit        Target                 Cells     Area        Register path  All paths   Macros
                                             (um2)       slack (ps)     slack (ps)
==========  =====================  ========  ==========  =============  ==========  ======
ntv_mem     ``make synth-mem``     49,529    6,435       +1960          +795        0
ntv_host    ``make synth-host``    67,067    9,009       +1756          +1055       0
ntv_inter   ``make synth-inter``   300,088   35,604      +1361          +1234       0
ntv_bectl   ``make synth-bectl``   28,867    4,988       +1412          +743        4
ntv_cabac   ``make synth-cabac``   74,724    8,297       +763           -122        1
ntv_itq     ``make synth-itq``     427,488   52,059      +1259          +795        12
==========  =====================  ========  ==========  =============  ==========  ======

The ``ntv_bectl``, ``ntv_cabac`` and ``ntv_itq`` rows were produced on a copy of the tree
with the RAM wrappers mapped to macros as described under Memories. For
``ntv_cabac`` the run also had
``SYNTH_MEMORY_MAX_BITS=65536`` on the command line so that the 65,536-bit
context initialization table is accepted and built as logic. Their areas
include the macros (``fakeregfile_64x64`` and ``fakeregfile_128x64``).

Worst paths:

==========  ================================================  ==========================================
Unit        Register path (start to end)                      All paths (start to end)
==========  ================================================  ==========================================
ntv_mem     ``u_wr.check_entry`` to ``u_wr.limit_size``       ``memstat.hold`` to ``bectl_rd.req_ready``
ntv_host    ``u_stream.beats_total`` to                       ``s_axil_awvalid`` to ``s_axil_wready``
            ``u_stream.u_prefetch.store``
ntv_inter   ``u_luma.horizontal_q`` to ``u_luma.pred``        ``dirty`` to ``pred.wr_data``
ntv_bectl   ``u_fetch.fetch_ptr`` to ``u_fetch.fetch_ptr``       ``ctxrst.ctx`` to ``sync.pulse``
ntv_cabac   ``u_core.range_q`` to ``u_store.line_data``       ``cabac.window_count`` to ``cabac.consume``
ntv_itq     ``u_core8.column_pair`` to ``u_core8.out_res``    ``sync.step_ctrl`` to ``coef_other``
==========  ================================================  ==========================================

``ntv_cabac`` fails setup at 1,009 endpoints, and every one of them starts at
the input ``cabac.window_count``. The path runs through the bin decision to
the output ``cabac.consume`` (1,372 ps of logic against 1,250 ps) and to
registers in ``u_store`` and ``u_core.u_suffix`` (worst -75 ps). Its register
paths meet timing. No other unit has a negative setup slack, and no unit has
a negative hold slack. ``ntv_host``, ``ntv_inter``, ``ntv_cabac`` and
``ntv_itq`` are
above the 40,000 cells that one layout run can take, so they must go through
layout at reduced size.

A second run of ``make synth-cabac`` (``SYN_MOCK=1``, which replaces the 7,168-bit context RAM with the flow's stand-in, and no other change to the tree) was made after ``ntv_cabac`` took its window unmasked, decoded ``window_count`` ahead of the step, split the context-init table into 4,096-bit parts and grew the context cache to 32 rows. It has 116,592 cells and 12,788 um2 of cell area. The floorplan-stage report (``2_floorplan_final.rpt``) gives a worst slack of -103 ps and a total of -91 ns, so the unit still misses 3.125 ns. The worst path now starts at the input ``cabac.window[31]``, whose bits enter the offset after the first bin, and runs through the second bin and its renormalization to the output ``cabac.consume[1]``. It is an input-to-output path, held to 1,250 ps by the port delays. The ``window_count`` paths of the first run no longer appear at the top of the report. The timing report of ``syn/timing.tcl`` with the register paths was not waited for.

Units not yet run
-----------------

``ntv_dbf``, ``ntv_dpb``, ``ntv_intra``, ``ntv_mbsyn``, ``ntv_mvp``,
``ntv_nal``, ``ntv_refc`` and ``ntv_top`` have no figures yet. The rows above
were measured before the wrappers were tiled, so the units they list need a
new run on the current tree. Runs of ``ntv_inter`` and ``ntv_itq`` take 35 to
65 minutes on two cores.

A run of ``make synth`` on the whole design was started on the tree with the
tiled wrappers, with ``SYNTH_MEMORY_MAX_BITS=131072`` on the command line for
the arrays that are not behind a wrapper (see Memories). On a shared machine it
had not finished synthesis after two hours, so the whole design has no cell
count, macro count or slack yet.

Sync pulse
----------

The sync pulse of ``ntv_bectl`` is the AND of the five stage readies with the
state of its own record reader. Every ready is a register gated with
``rst_n``, so the logic depth in front of the pulse is a few gates. Its load is
large: the pulse enables the 7 x 262 bits of ``step_ctrl`` in ``ntv_bectl``
and the step registers of every stage, and it reaches all five stages across
the floorplan. Its delay at the top level is therefore set by the buffer tree
and the wires, which only layout shows. If it fails there, the AND can be
repeated inside each stage from the same registered inputs, so that every
stage drives only its own enables and the long shared net goes away.
