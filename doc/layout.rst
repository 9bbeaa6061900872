Layout
======

The decoder is laid out unit by unit. ``make synth`` gives 2.7
million cells for the whole design, far past the 40,000 cells up to which a
block is laid out whole, so ``make pnr`` takes each of the 13 units alone
through the stock OpenROAD flow on ASAP7, at full size, to detailed routing
and its checks. Every unit uses the same flow configuration
(``syn/config.mk``, with the layout settings of ``syn/pnr.mk``) and the same
constraints (``syn/constraint.sdc``), which give every port separate minimum
and maximum delays. No unit is laid out at a reduced size. The top-level
wiring has no cells of its own and is timed by ``make synth`` with a model of
each unit (see the synthesis guide).

Running the layout
------------------

You need the OpenROAD flow at ``$FLOW_HOME`` (default ``/opt/orfs/flow``).
Run ``make synth`` first. ``make pnr`` takes each unit's netlist from it.

=============================  ================================================
Command                        Result
=============================  ================================================
``make pnr``                   every unit of ``PNR_UNITS`` laid out and
                               checked, then the table of all of them. The
                               target fails when any unit misses a check or
                               has no report.
``make pnr-<unit>``            one unit laid out and checked, with its line of
                               the table
``make pnr-unit UNIT=<unit>``  the same, with the unit named by a variable
``make pnr-report``            the table again from the reports in
                               ``$PNR_WORK``
=============================  ================================================

==============  ===============  ===============================================
Variable        Default          Meaning
==============  ===============  ===============================================
``PNR_WORK``    ``build/pnr``    work folder, one subfolder per unit
``PNR_UNITS``   all 13 units     units that ``make pnr`` lays out, smallest
                                 first
``PNR_JOBS``    1                units laid out side by side
``PNR_CORES``   ``nproc``        threads of each unit's flow steps
==============  ===============  ===============================================

A unit takes the netlist of its part from ``make synth`` when the part's key
matches the current sources (see Reusing parts in the synthesis guide), else
the netlist of ``make synth-<unit>``, else it is synthesized in its own layout
folder with the flow's synthesis script. The flow then runs its floorplan,
placement, clock tree, global route and detailed route stages through its
``do-`` targets, each only while its database is missing, so an interrupted
unit goes on from its last finished stage. A new netlist key or new layout
settings start the unit over.

Layout settings
~~~~~~~~~~~~~~~

=================================  ===========================================
Setting                            Reason
=================================  ===========================================
``CORE_UTILIZATION`` 40,           from ``syn/config.mk``. The die is square.
``PLACE_DENSITY`` 0.55             Macros are placed by the flow's macro
                                   placer with a 2 um halo.
``PLACE_PINS_ARGS``                the units have thousands of ports (6,317 on
                                   ``ntv_bectl``), more than the edge of a 40 %
                                   die holds at the default spacing of two
                                   tracks, so a pin may sit on every track
``HOLD_SLACK_MARGIN`` 20 ps        hold is repaired before routing, so the
                                   repair leaves 20 ps for the routed wires
``DONT_USE_CELLS``                 the platform's list without the hold buffers
                                   ``HB1xp67`` to ``HB4xp67``
                                   (``syn/pnr_dont_use.sh``)
``SKIP_REPORT_METRICS`` 1          the flow's report at the end of each step,
                                   which the checks below replace
=================================  ===========================================

The hold buffers are needed because of the input delays. An input that reaches
a flop or a macro pin with little logic arrives at its minimum input delay
(156.3 ps) after the ideal clock edge, while the clock reaches the flop
through the clock tree, about 350 ps later at ``WC`` on ``ntv_bectl``. Each
such path needs about 190 ps of delay at ``WC``. Built from ``BUFx2`` cells,
that took 5,708 buffers on ``ntv_bectl``, and the buffers in front of the
macro write data pins could not be placed beside the macros.

Checks
------

``syn/pnr_check.tcl`` reads the routed database and writes
``reports/asap7/<unit>/base/ntv_pnr.rpt`` in the unit's folder.
``syn/pnr_report.sh`` reads that report, and a unit passes when all of these
hold:

* the flow's ``design_is_routed`` is true, and no signal net with two or more
  pins is without wires,
* the detailed router's violation report (``5_route_drc.rpt``) lists no
  violation,
* the worst setup and hold slacks at ``WC`` and at ``BC`` are zero or more,
  with the parasitics extracted from the routed wires by OpenRCX with the
  platform's rules and the clock propagated through its tree.

A unit whose detailed route did not finish is timed on its global route
instead (parasitics estimated from the global route), so that it still has
a figure. Its report says ``stage 5_1_grt``, and it fails. A missing report,
a missing value or a value that is not a number fails the unit. The report also gives the cell and macro counts, the die size, the
total negative slack and the worst path of each corner and check.

Results
-------

No unit has passed ``make pnr``. Every run so far stopped in the first pass
of the detailed router, which held far more memory than the size of the
units suggests, and was killed by the kernel or stopped before it ran the
machine out of memory. The runs were made on the RTL of commit ``580f83a``
(netlists of ``make synth``) on 8 cores with 24 GB, shared with other jobs,
with up to four units side by side.

==========  =======  ======  =================================================
Unit        Cells    Pins    Detailed route
==========  =======  ======  =================================================
ntv_bectl   38,564   6,317   stopped at the end of its first pass with 5,858
                             violations and 10.5 GB (2 threads). A variant
                             with a 20 % die and the default pin spacing was
                             killed at 10.9 GB.
ntv_mem     55,594   7,132   first pass ended with 14,568 violations, mostly
                             on M2, at 16.0 GB (8 threads). Stopped in the
                             second pass at 17.1 GB.
ntv_host    67,324   4,372   killed at 16.4 GB in its first pass (2 threads,
                             with ``BUFx2`` chains as hold buffers, before
                             the hold buffers were allowed)
ntv_cabac   138,435  182     killed at 18.0 GB in its first pass (3 threads)
==========  =======  ======  =================================================

Global routing finished on these units with no overflow. Their timing on
the global route (``syn/pnr_check.tcl`` at ``5_1_grt``), in ps:

==========  ========  ========  =======  =======  =======================================
Unit        Setup WC  Setup BC  Hold WC  Hold BC  Worst setup path at ``WC``
==========  ========  ========  =======  =======  =======================================
ntv_bectl   +499.3    +892.2    +68.6    +44.7    ``ctxrst.ctx`` to ``sync.flush_timeout``
ntv_mem     +370.5    +824.3    +70.5    +45.2    ``rst_n`` to ``mbsyn_wr.req_ready``
ntv_cabac   -6.7      +888.2    +105.8   +46.2    ``u_core/stack_count_q`` to
                                                  ``u_core/step_q``
ntv_mbsyn   +0.6      +596.1    +96.0    +20.4    ``ctxtab.entry`` to ``rec_wr.req_addr``
==========  ========  ========  =======  =======  =======================================

The ``ntv_mbsyn`` figure is from the RTL before its ring address and
``req_field`` were registered, which removed that feedthrough (``make
synth-mbsyn SYN_QUICK=1`` went from +0.2 ps to +510.3 ps). The new RTL has not
been laid out. ``ntv_mvp``, ``ntv_intra``, ``ntv_itq``, ``ntv_nal``,
``ntv_inter``, ``ntv_refc``, ``ntv_dpb`` and ``ntv_dbf`` (178,726 to 504,338
cells) were not laid out at all, and the settings of ``syn/pnr.mk`` were not
run again as a whole after their last change.
