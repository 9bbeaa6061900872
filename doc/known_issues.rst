Known issues
============

This list holds every feature that is not built yet, every test case that fails, every target that is missed or not yet measured, and every weakness found by a test, a probe or by reading. Each has a line and a reason. A release needs all features and no known data corruption or hang.

Features not built
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason and effect
   * - ``make coverage`` in CI
     - ``make formal`` runs in CI. ``make coverage`` runs outside CI, because its last run took about 95 minutes on the shared machine at a load average of 20 to 31 (see Coverage per unit), and the aim is half an hour on two cores.
   * - Top-level case for the bin ceiling
     - A legal macroblock reaches at most 46 bins times 384 coefficients (17,664 residual bins), below the 18,432 ceiling, so a stream that crosses it trips the level range check first. Only ``test-cabac`` reaches the ceiling. The front end watchdog is reached at the top level only through a testbench hold on the CABAC request ready (``top.fe_watchdog``), because no legal or damaged stream holds the front end in one macroblock for 65,536 counted cycles (see the verification guide).
   * - Four 1080p contexts (``make perf-contexts``)
     - The target exists and prints its figures, but it has been run only capped at 6,000,000 cycles, which covers eight of the 36 pictures and outputs none, so no picture was compared. The whole decoder's cycles per macroblock over four contexts, the switch gaps and the prediction reads have no figure over whole streams, and the front end switch figure is dominated by waiting for the back end.
   * - Whole-design synthesis
     - ``make synth`` synthesizes every unit as a part of the elaborated design and times the top with a scalar port model of each unit (``syn/part_timing.tcl``, ``syn/port_model.py``) in place of the joined netlist, which would need about 17 GB in OpenROAD. OpenSTA ``write_timing_model`` was too slow for the parts (one search per input bit), and a boundary netlist kept most of each unit. The port model is scalar: output times use the SDC's 2 fF load and input margins its ``BUFx2`` drive, and a feedthrough carries the worst delay of any of its inputs. The parts skip the flow's coarse ``check`` passes, so loops and conflicting drivers rest on ``make elab`` and the flow's final ``check``. The run on this tree took 164 minutes on 8 cores shared with other runs. The flop array list of ``synthesis.rst`` comes from elaboration and was not checked against a netlist.
   * - CABAC requests chained across the remaining elements
     - ``ntv_mbsyn`` chains the requests of the intra modes (two flags of 1 in one request), mb_skip_flag into mb_type, mb_type into the intra modes, sub_mb_type and coded_block_pattern, coded_block_pattern into transform_size_8x8_flag and mb_qp_delta, mb_qp_delta into the first residual block (luma 8x8 blocks included), and the residual blocks, each of which is one RESIDUAL request with its coded_block_flag inside (see Request chaining in the macroblock syntax document). Not built: mb_type into ref_idx and ref_idx into mvd (the partition walk skips absent elements and an mvd context depends on the mvd before it), end_of_slice_flag into the next mb_skip_flag or mb_type (the upper neighbor is read at the start of the macroblock), sub_mb_type into ref_idx, an mb_skip_flag of 1 into end_of_slice_flag, mb_skip_flag chains in MBAFF frames. Two prediction modes share a request only after a prev_intra_pred_mode_flag of 1, and not for the last two modes of a macroblock, and a remainder does not share a request with the next mode's flag. These elements cost little on ``intra_qp16``, where residual syntax takes 358.7 of 407.0 cycles per macroblock at 1.99 bins per cycle (``make perf-mbsyn``), close to the two bins per cycle of the engine.

Failing test cases
------------------

A failing case is listed in ``dv/xfail.txt`` with its reason, so CI reports it apart from passes. No case fails on this tree. ``damage.cabac_init_error`` (stream 1820 of the damage run, ``qcif_cabac_pyramid_wp.mixed152``, split into jobs without the report of ``dv/streams/damage.py``) left the list when the model and the picture manager notes gained the rule for a B frame list that holds a reference frame with the current POC. In that stream a damaged slice of the frame with POC 10 starts a picture of its own in the next job, so two reference frames share POC 10, and list 1 of the second one differed in its first entry. The case passes with the model (``make test-damage``), and it checks only the first entry of list 1, because its B slices use one entry there. The specification was silent on a reference frame with the current POC, which no conforming stream has, and the rule was chosen to match what the design does at its ports. ffmpeg is believed to count such a frame as before the current picture in both lists (not checked), so on such damaged streams its lists can differ from both. The directed cases that the damaged-stream review added (``damage.gap_frame_num_backward``, ``damage.bumping_damaged_nonref``, ``damage.field_substitute_parity``, ``damage.gap_status_intra`` and ``damage.pps_out_of_range``) left the list when the design faults behind them were fixed (design review, faults found during implementation). ``damage.cabac_mvd_range`` left the list when the macroblock state machine began to act on the CABAC mvd range check (design review), and ``top.fence_saved``, ``damage.mbaff_split_field_top`` and ``damage.mbaff_split_colocated`` left it when the model and the case followed the specification.

Targets
-------

Each target of the requirements with its status and the make target that measured it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - 1: back end at most 150 cycles per macroblock on 1080p High CABAC B-pyramid streams
     - Met on every picture (``make perf`` on commit ``f96ad63``, every stream run to its end at 120 cycles of read latency with random backpressure, each picture equal to ffmpeg and the model): on ``perf_1080_pan``, ``perf_1080_objects``, ``perf_1080_fade`` and ``perf_1080_rotate`` I pictures 90.4 to 91.2, P pictures 89.5 to 90.4 and B pictures 88.9 to 90.9 cycles per macroblock, and on the MBAFF stream ``perf_1080_mbaff`` 90.0 to 100.6. Missed on three pictures of ``perf_1080_rate``, the stream at the level 5.2 bit rate: its I picture takes 413.1 and its P pictures 224.1 and 198.5 cycles per macroblock in the back end, because the back end waits for the front end there (494 and about 200 bits per macroblock), while its B pictures take 90.8 to 112.8. Before this run, ``make perf`` did not give the testbench the field slot layout of a stream with frame_mbs_only_flag 0, so an MBAFF stream run to its end was read back with the frame layout and failed its picture checks. The script now reads the layout from the SPS as ``dv/top/run.sh`` does, and no earlier MBAFF figure had compared pictures.
   * - 2: CABAC at least 1.6 bins per cycle over residual syntax in intra slices at QP 16
     - Met: 1.84 residual bins per cycle at the ports of ``ntv_cabac`` on both pictures of the 1920x1088 intra QP 16 stream (``make perf`` on commit ``f96ad63``), and 1.99 over the residual syntax of QCIF intra QP 16 in ``make perf-mbsyn``, where each residual block is one RESIDUAL request with its coded_block_flag inside.
   * - The whole decoder at most 163 cycles per macroblock
     - Met on every picture of the five target streams (88.9 to 100.6 cycles per macroblock, 89.7 to 93.0 over each stream, ``make perf`` on commit ``f96ad63``). Missed on the 1920x1088 intra QP 16 stream (161 bits per macroblock): 166.9 cycles per macroblock over the stream, 170.5 and 163.3 on its two pictures, limited by the front end, whose residual syntax runs at about two bins per cycle (``make perf-mbsyn`` on QCIF intra QP 16: 407.0 cycles per macroblock, 358.7 of them residual syntax, against 416.0 before the residual blocks became single requests). Going faster needs more bins per decision step, not fewer requests. On ``perf_1080_rate``, the stream made with x264 at the bit rate that level 5.2 allows at 1,958,400 macroblocks per second (144 bits per macroblock over the stream, I picture included), the whole decoder takes 159.5 cycles per macroblock over the stream, which meets 163. Its I picture (494 bits per macroblock) takes 428.6 and its two P pictures 224.1 and 198.5, limited by the front end, so the target holds over the stream and not per picture.
   * - 3: AXI read bytes for prediction under 2.5 times the reference samples used
     - Met (``make perf`` on commit ``f96ad63``): 1.38 to 1.54 over each of the five target streams, and per picture 1.21 to 1.64 on P pictures and 1.30 to 1.58 on B pictures. The one exception is the second picture of ``perf_1080_fade``, which fades in from black and uses 384 reference samples, read in one 1,024-byte burst pair (2.67).
   * - 4: 2,000 corrupted streams, every job retires, 99% of clean slices match ffmpeg
     - Met on commit ``3a673bf``, which has the RTL of this tree (later commits change the assertions of ``ntv_nal_store_check``, tests and documents), in one run of ``make damage`` with ``DAMAGE_JOBS=4`` beside other runs, in 1 hour 53 minutes. Every job retired and no write left its buffers in all 2,170 streams. 10,011 of 10,011 CAVLC and 8,520 of 8,520 CABAC clean slices and 302 of 302 intact interlaced pictures equal ffmpeg, and 11,989 of 11,989 output pictures equal the model. On commit ``5b6928d`` ``make damage-bus`` passed 22 of 22 and ``make damage-bus-region`` 44 of 44, and ``make test-damage`` passed 55 of 55 in ``.ci/run`` on ``0974795``. The run also counted one stream whose slice records differ from the model's in ``end_mb`` alone, a field that the run does not compare. Its output does not name the stream, and it was not examined. Four streams differ from the model in one conceal-run record each, the same four as in the runs on ``ee3c865`` and ``708427a``: ``qcif_cabac_pyramid_wp.mixed56``, ``mixed68`` and ``mixed136`` and ``qcif_cabac_ip.mixed68``, where the design writes another record at the place of the model's conceal run. Their pictures equal the model's and ffmpeg's. These are streams in which a CABAC slice fails its init while its first request waits, like ``damage.cabac_init_error`` below. They have not been examined further. The differences of the run before on commit ``f96ad63`` were examined stream by stream: six were faults of the model and one of the picture manager notes, all fixed, and five were faults of the design, now fixed and kept as the directed cases ``damage.gap_frame_num_backward``, ``damage.bumping_damaged_nonref``, ``damage.field_substitute_parity``, ``damage.gap_status_intra`` and ``damage.pps_out_of_range`` (see the implementation faults of the design review), together with ``damage.paff_gap_bumping`` for the bumping before gap frames.
   * - 320 MHz in ASAP7
     - Missed before placement, and not shown after it. ``make synth`` on the RTL of this tree (commit ``580f83a``, see Whole design on this tree in the synthesis guide) synthesized all 13 units and timed the top with their models: the whole design misses by 854.9 ps at ``WC`` on the register path of ``ntv_dpb`` from its context register ``ctx`` through 79 cells to ``u_poc/poc_bottom``, and across units by 147.7 ps from ``cabac.req_field`` of ``ntv_mbsyn`` into ``ntv_cabac``. ``ntv_mbsyn`` has since driven ``req_field`` from a register and taken its ring address and ring size from registers (see the macroblock syntax notes): ``make synth-mbsyn SYN_QUICK=1`` on the new RTL gives +510.3 ps at ``WC`` (worst path ``cabac.rsp_bins`` to ``req_max_coef``), against +0.2 ps before, and ``req_field`` leaves the unit 103 ps after the clock instead of 1,067 ps. ``make synth`` and ``make synth-top-report`` were not run again on it, so the cross-unit figure of that path has not been measured since. Every other unit register path meets (the least margin +82.5 ps in ``ntv_mvp``, +219.8 ps in ``ntv_nal``), and so does every path from ``rst_n``. ``ntv_dpb`` has since registered the context state of its POC step, one cycle more per picture (see the picture manager notes): ``make synth-dpb SYN_QUICK=1`` on the new RTL gives +771.8 ps between registers, and -617.0 ps alone on a port feedthrough of ``ntv_dpb_desc`` from ``ctxtab.entry`` to ``desc_wr.req_addr`` with both 30 % port budgets (at the top that path had +1,225.2 ps into the unit and +1,090.6 ps out of it in the run above). ``make synth`` was not run again on these changes, so it still fails on this tree by the figures above. After placement no unit has a timing figure from routed wires, because no detailed route finished (see the layout row below).
   * - Reset timing after placement
     - Every timing report times ``rst_n`` with its tree rebuilt before placement (see Reset timing in the synthesis guide). In ``make synth`` on the RTL of this tree every path from ``rst_n`` meets 3.125 ns at both corners in all 13 units, with at least +446.5 ps of setup (``ntv_mbsyn``, ``rst_n`` to ``ctxrst.mbsyn_done``, ``WC``) and +178.8 ps of hold (``ntv_intra``, ``BC``), and at the top with +519.2 ps and +195.8 ps. These figures have ideal clocks and no wires. The checks of ``make pnr`` include every path from ``rst_n``, but no unit has finished them (see the layout row below).
   * - Layout of every unit (``make pnr``)
     - Missed: no unit has passed, so ``make pnr`` fails. ``make pnr`` lays out each of the 13 units alone at full size (the design has 2.7 million cells) and checks routing, router violations and setup and hold at both corners (see ``layout.rst``). On the units tried (``ntv_bectl``, ``ntv_mem``, ``ntv_host``, ``ntv_cabac``) the detailed router held 10.5 to 18.0 GB within its first pass and was killed for memory or stopped, and ``ntv_mem`` ended that pass with 14,568 violations, mostly on M2, although global routing had no overflow. The cause has not been found; the pin count (up to 7,132 pins, placed on every track) is not the whole of it, because ``ntv_cabac`` has 182 pins, and a ``ntv_bectl`` run with a 20 % die and the default pin spacing also grew past 10 GB. Best figures, on the global route: ``ntv_bectl`` +499.3 ps setup and +44.7 ps hold, ``ntv_mem`` +370.5 ps and +45.2 ps, ``ntv_mbsyn`` +0.6 ps and +20.4 ps (RTL before its ring address was registered), and ``ntv_cabac`` -6.7 ps at ``WC`` on its register path from ``u_core/stack_count_q`` to ``u_core/step_q`` (+46.2 ps hold). The other eight units were not laid out. The hold repair needed about 190 ps on every input that reaches a register directly, because the 156.3 ps minimum input delay is taken from the ideal clock edge while the registers see the clock about 350 ps later at ``WC``. The gate-level checks of a release (the synthesized netlist in one top-level test, and reset from X in Icarus) are not built.
   * - Chained CABAC request path across ``ntv_cabac`` and ``ntv_mbsyn``
     - Not timed across units on this RTL. From ``rsp_bins`` of ``ntv_cabac`` through the candidate choice of ``ntv_mbsyn`` (up to 740 ps of logic, ``make synth-mbsyn SYN_QUICK=1``) back into the first step and fill logic of ``ntv_cabac`` (up to 2,059 ps) the sum is about 2.8 ns before wires, so it is likely the next cross-unit limit after layout. Registering it costs a cycle on every chained request. Inside ``ntv_cabac`` the request fields reach the context RAM write data with +128.8 ps (``make synth-cabac SYN_QUICK=1``), and on the global route of ``make pnr-cabac`` the unit misses by 6.7 ps.
   * - About 64 macros
     - Met: 62 macros (``make macros``), down from 145. The line buffers of ``ntv_intra``, ``ntv_mvp`` and ``ntv_mbsyn`` and several staging buffers are one-port now, and small double buffers are flops. Since that count the block store of ``ntv_itq`` takes one more ``fakeram7_64x256`` by the wrapper rule, which makes 63. ``make macros`` has not been run again.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - Step control copy of ``ntv_dbf`` not timed
     - The local copy of the step control in ``ntv_dbf`` has been through lint, ``make elab-dbf``, the unit tests and ``make test-top``, but not through the flow (``make synth-dbf`` was not run on it). The same copy in ``ntv_mvp`` meets with +699.3 ps (``make synth-mvp SYN_QUICK=1``, see the 320 MHz row).
   * - Abandoned motion store burst over a picture start
     - Fixed, and the fix rests on a rule of the sync interface. After a flush ``ntv_mvp`` finishes a motion store burst whose first beat it has offered, and the burst's address, context and job come from the picture record, which ``pic_start`` replaces. ``ntv_bectl`` started the next picture after the report of ``ntv_dbf`` without waiting for ``mvp_ready``, and ended a context reset the same way, while ``ntv_mem`` counts a write against its context only from its first beat. ``ntv_bectl`` now leaves the end of a picture only with ``mvp_ready`` high (see the back end pipeline notes). ``make test-bectl`` cases 11 and 12, whose stand-in ``ntv_mvp`` keeps its ready low for 600 cycles after the flush, failed on both seeds before the change (the next picture started 116 to 304 cycles after the flush, and the fence of case 12 ended 43 and 178 cycles after it) and pass after it. In a copy of the ``test-mvp`` testbench that raised ``pic_start`` 50 cycles into such a hold, as ``ntv_bectl`` did before, ``a_start_idle`` and ``a_wr_stable`` fired, and a burst whose first beat was held was taken whole with the new picture's context and job at an address in the new picture's slot. ``ntv_mem`` takes a burst's address, context and job from its first beat, so that is a write of stale motion into another picture's slot, counted against another job. With only the second beat held, the burst keeps the address, context and job of its first beat, and only the last beat of a macroblock's second burst changes (it carries the serial number and structure of the new picture). The ``held`` and ``heldfirst`` cases of ``make test-mvp`` hold the write port for 400 cycles across each flush and check that ``mvp_ready`` stays low until the burst's last beat is taken. Assertions: ``a_wr_stable``, ``a_wr_burst`` and ``a_start_idle`` in ``ntv_mvp_check`` and ``a_start_mvp_ready`` in ``ntv_bectl_check``. ``make test-top-2`` (6 of 6) and ``make test-damage`` (44 of 44, with the back end watchdog case) pass on the change, but no top-level case is known to reach a flush with a held burst. Found by reading and not covered: the DONE of a job ended by the watchdog waits for the job's counted writes only, so it could be written while the first beat of such a burst still waits in ``ntv_mem``.
   * - Co-located read withdrawn at a flush
     - Fixed. ``ntv_mvp_col`` cleared its entry pointers on ``flush`` and ``pic_start``, so a co-located read that waited for ``ntv_mem`` in that cycle dropped its valid without a transfer, against the hold rule of the read port (``a_col_stable``, and ``a_rd_req_stable`` of ``ntv_mem_check``). A waiting read is now copied into a holding register with its address, context and job and offered until it is taken, its response is dropped with those of the cleared picture, and ``mvp_ready`` stays low while it waits, so ``ntv_bectl`` neither starts the next picture nor ends a context reset before ``ntv_mem`` has counted it (see the co-located read in the back end pipeline notes). The ``colheld`` cases of ``make test-mvp`` (seeds 3, 22, 31 and 43) hold the read port across each flush with a read waiting, and the ``colflight`` cases (seeds 4, 22 and 43) flush in the cycle after a read is taken. All seven failed on ``a_col_stable`` before the change and pass after it, with 11 flushes that found a read waiting over the colheld cases and 4 over the colflight cases. ``make test-top-2`` passes on the change (6 of 6). ``make test-damage`` was stopped by a signal after 14 of its 44 streams, all 14 passing, and counts as failed, because it was not run again in full. ``ntv_mvp`` raises no other memory request: the motion store burst is finished after a flush (see the row above), and the list table is filled from the broadcast. The motion channels to ``ntv_refc`` and ``ntv_dbf`` are on-chip and drop their valid on ``flush``, as their receivers do. Not covered: the case of a read that waits at a ``pic_start`` (an early read of a B slice with no macroblock at the end of a picture) has no directed case, and no top-level case is known to reach a flush with a read waiting. If ``ntv_mem`` holds the bus after a drain while such a read waits, the read stays offered and uncounted, so the idle status does not see it.
   * - CABAC request chaining not synthesized
     - The candidate requests of the elements that can follow the one in flight, and the select of the next block's request in the cycle of a block's last coefficient, have not been through synthesis. The +234 ps of ``ntv_mbsyn`` predates them. The second adds a select, driven by the coefficient outputs of ``ntv_cabac``, in front of its request ports, so the 30 % input delay assumed in the ``ntv_cabac`` timing run holds for that path only once the top level is timed.
   * - CABAC chains not reached by ``test-mbsyn``
     - The testbench prints how often each chain is taken (``tb: chained``). Over the ``make test-mbsyn`` cases, every chain of the table in the macroblock syntax document is taken, except those of 4:0:0 CABAC slices (the last intra mode into coded_block_pattern, Intra16x16 mb_type into mb_qp_delta), an intra mb_type in a B slice, and an Intra16x16 mb_type in a P slice. No stream of the suite has them.
   * - The CABAC context-init table is shared by the model and the ROM generator
     - ``dv/model/tables/cabac_init.txt`` feeds both the reference model and ``scripts/gen_cabac_rom.py``, so a wrong entry is not caught by ``test-cabac``. Only decoding against ffmpeg at the top level can catch it.
   * - Flop arrays over 4,096 bits
     - The tags and line state of ``ntv_refc`` (16 kbit) are flops, because every lookup compares all entries at once. ``ntv_mbsyn`` keeps per-column field and intra flags for MBAFF in 768 flops, and the ``ntv_dbf`` window and left-unit flops grew to 15,104 bits with MBAFF.
   * - Modules over about 600 lines of logic
     - ``ntv_cabac_core`` is split: the bit buffer (``ntv_cabac_bitbuf``) and the request decode with the cache row checks (``ntv_cabac_request``) are modules of their own, and the core keeps about 470 lines of logic. ``ntv_dpb`` is split into modules of at most 595 lines of logic (lines that are not blank, comments or declarations).
   * - ``make elab`` limits
     - ``make elab`` reads every unit with its hierarchy kept and the top with the units as black boxes, so a loop that runs through two units is checked only by ``elab-top-loops`` in ``make long``. Yosys does not report a ``logic`` variable that is never assigned (``read_slang`` gives it X), which is left to lint, and a loop that drives nothing is removed before the flattened check. Its longest jobs take 205 s (``elab-dbf``), 186 s (``elab-dpb``) and 163 s (``elab-top``) of processor time, against an aim of two minutes for the stage, and all jobs at once need about 11 GB.
   * - ``opt_expr`` topological sort message
     - An earlier flattened read of ``ntv_top`` made ``opt_expr`` report that it cannot sort the cells topologically. ``scc`` on the whole design read with kept hierarchy, flattened and with registers cut finds no loop. The message was not reproduced, and ``scc`` was not run on the flattened ``read_slang`` read.
   * - Macro simulation models
     - The models in ``rtl/lib/sim`` assume that read data holds over writes and idle cycles. The Liberty views do not say what the macros do, so this must be checked against the real memories before tape-out. The seven models share one body, because the flow black-boxes one module per macro name.
   * - Unusable parameter sets on ``ntv_fe_evt_if``
     - An unsupported tool is encoded as ``seq.usable`` 0 with a nonzero ``profile_idc``, not by a bit of its own.
   * - Testbench C++ at -O0
     - ``dv/intra``, ``dv/itq`` and ``dv/dbf`` compile the generated C++ at -O0 because -O1 took minutes to build. Each case still runs in about a second.
   * - Back end flush in mid picture
     - A watchdog flush left the read pointer of the syntax ring in mid picture, and the next picture could then set it ahead of the write pointer. ``ntv_bectl`` now takes a picture only when its offset is published. This is tested by ``test-bectl`` (case 6) and by the ``damage.watchdog_*`` cases of ``test-damage``. The ``test-bectl`` front end model ignores ring space, and the ``formal-mbsyn`` harness models a reader that only moves forward.
   * - Back end watchdog
     - A TIMEOUT result waits until the front end finishes the job, and pictures decoded from the abandoned one in the meantime are decoded and then dropped from output. ``top.timeout_later`` has the next job of the same context in the front end at the fence, and that job ends ABORTED.
   * - Jobs of a fenced context after its fence
     - A DECODE that starts after a fence runs on a context without parameter sets. In ``top.multi16`` such jobs end CONCEALED with every slice bad, though no picture exists and no macroblock was concealed. The interface specification does not say which status such a job gets, so the plan cases accept any status other than BUS_ERROR, TIMEOUT and BAD_COMMAND for them.
   * - Write checks with several contexts
     - The ports do not name the context of a write, so the bus checker accepts a write in the buffers of any open context of the right kind. A write into another open context's buffers is caught only when it changes a picture that is later output.
   * - Fences and saved DPB tables
     - A fence now marks a context's saved DPB table invalid (found by reading). ``top.fence_saved`` fences a context while the front end works on another one and then decodes it again without CLOSE and OPEN. That the table was saved at the fence is inferred from the syntax ring writes at the ports, not read from ``ntv_dpb``. The case relies on the front end running one or two pictures ahead through the picture queue when a pixel write of context 3 fails, so a change of that distance can move the fence back into a picture of context 3, and the case then fails its own check. ``dpb.fence_alloc`` compares context 0 by PIC order, POC, error count and results only, because a slow back end changes its slots.
   * - Ring length
     - ``ntv_bectl`` and ``test-bectl`` assume a ring length that is a multiple of 64 bytes. ``ntv_bectl`` does not round the length, while the ring writer rounds it down to whole 32-byte words.
   * - One pending SPS per context
     - A second SPS id received with other content while one is already pending replaces it.
   * - Slice end lookahead cost
     - The first slice of each DECODE waits until the lookahead has read past its data, and the bitstream is read twice through the parameter set read port. Neither cost is measured.
   * - Co-located motion
     - In sequences with frame_mbs_only_flag clear, every direct macroblock reads both entries of its page row (256 bytes of co-located motion instead of 128), frame pictures included. The first non-direct macroblock of a B slice waits for its early read if the pulse period is under about 100 cycles. A slot never written since OPEN can by chance hold the expected serial number (about 1 in 65,536 per macroblock), which gives wrong but bounded motion.
   * - Split co-located MBAFF pairs
     - ``ntv_mvp`` reads a co-located pair with a decoded field top macroblock and a concealed bottom one as a field pair, so the concealed bottom macroblock's frame vectors are used as the vectors of a bottom field macroblock. This follows the one flag per pair of 8.4.1.2.1 and is exact for every pair that is not split. The model follows the same rule, and ``test-mvp`` reaches such pairs (``mvp-split-*``), but no top-level case has a split pair under a direct macroblock.
   * - Reference cache across pictures
     - ``ntv_refc`` clears its block cache at every picture, so neighboring pictures that read the same reference fetch its blocks again. Keeping lines would need the context's OPEN and CLOSE and a serial number wrap rule that ``ntv_refc`` does not see (``backend.rst``, Reuse across pictures).
   * - One cache set for many references
     - When the sixteen bi-predicted 4x4 partitions of a macroblock all map to one set of ``ntv_refc``, only four references per set hold lines at once and the macroblock takes 235 and 253 cycles in the two ``oneset`` cases (``make test-refc``). In MBAFF frames a block read by field and by frame macroblocks can sit in the cache twice.
   * - Expected values computed in testbenches
     - ``test-inter`` computes implicit weights and the MBAFF field selection from H.264 8.4.2.1 and 8.4.2.3.1 in its own C++, ``test-refc`` checks MBAFF windows against its own model of the slot contents, and ``test-dbf`` retypes the edge and strength rules of the model's ``deblock_mbaff_mb`` in SystemVerilog (``dv/dbf/tb_dbf_ref.svh``), because the reference model has no separate function for them.
   * - Deblocking next to concealed MBAFF macroblocks
     - The model's ``deblock_mbaff_mb`` was compared by reading with the per-line rule of the pixel path page (Concealed neighbours): the left edge decides line by line from the p macroblock of each line, chroma follows its luma line, the top edge of a top frame macroblock under a field pair is decided once per parity, and internal edges are filtered. It now also takes the kind of both macroblocks from the top macroblock of their pair. At the top it is compared on the damaged MBAFF streams of ``make test-damage`` and of the interlaced part of the damage run (see the damage run target). ``test-dbf`` still applies the rule itself (``dv/dbf/tb_dbf_ref.svh``).
   * - Mixed MBAFF pairs in ``ntv_intra``
     - ``ntv_intra`` keeps both macroblocks of a pair in the lines where ``ntv_dbf`` places them (``make test-intra`` cases ``intra_mbaff_pair_kind_s19`` and ``intra_mbaff_pair_kind_s20``). Those cases still take their expected neighbour samples from a picture that the testbench places by the pair kind itself (``luma_place``, ``chroma_place`` and ``neighbour_row`` in ``dv/intra/tb_intra.sv``), with the model's prediction functions on top. The model now places a concealed bottom macroblock under a decoded field top macroblock in the odd lines, and ``damage.mbaff_split_field_top`` and ``damage.mbaff_split_colocated`` equal the model at the top. A decoded field bottom macroblock under a concealed top macroblock is not placed by the model, because its front end never writes such a pair.
   * - MBAFF in ``ntv_mvp`` and ``ntv_mbsyn``
     - The field scale factors of ``ntv_mvp_scale`` (10 small multipliers, about 770 flops) and the MBAFF neighbour muxes in front of the prepared CABAC requests of ``ntv_mbsyn`` have not been synthesized. The intra-mode check of ``ntv_mbsyn`` runs after the residual, which costs cycles only on damaged streams. No directed case has an absMvdComp between 33 and 65.
   * - MBAFF worst case in ``ntv_dbf``
     - The bottom macroblock of the last field pair in a row writes its own pair, the left pair and the pair above, and takes up to 133 cycles at 70% memory readiness (``make test-dbf``). At 40% readiness one macroblock of ``dbf_mbaff_conceal_s15`` took 166 cycles, above the 163-cycle budget, with a mean of 90 over the case (``make test-dbf``).
   * - Sync pulse
     - The pulse is registered in ``ntv_bectl``, one flop copy per stage, which costs one cycle per macroblock when a stage limits the step (``make test-top``). Before placement the readies have 455 to 462 ps of logic into ``ntv_bectl`` and the own copy reaches 3,533 endpoints there with 1,948 ps of slack (``make synth-bectl SYN_QUICK=1``). Inside ``ntv_mvp`` the copy reaches 2,087 endpoints with 293 ps of logic and 1,894.5 ps of slack (``make synth-mvp SYN_QUICK=1``, before the local step control copy), so it is not among the unit's worst paths and is not duplicated. The fanout of each copy inside ``ntv_inter``, ``ntv_itq``, ``ntv_intra`` and ``ntv_dbf`` and the copy nets at the top are not timed on this design, because neither ``make synth`` nor the unit runs of those stages have been run on it.
   * - Transform arithmetic on damaged levels
     - The pixel path notes gave 20-bit transform values and a 16-bit residual, but not where values wrap, and the model computed in 32 bits. A damaged CAVLC level of 6,179 at QP 32 (``damage.mbaff_cavlc_slices.noise1`` of the interlaced damage run, macroblock 77 of the second picture) wraps in the hardware and gave a 4x4 block of opposite sign. The notes now say where every value wraps (``ntv_itq``), the model follows them, and that stream equals the model. Whether ``test-itq`` reaches levels that wrap was not checked.
   * - CABAC cost outside residual blocks
     - On ``intra_qp16`` (``make perf-mbsyn``) the syntax outside residual blocks takes 48.3 cycles per macroblock: about 17.8 for the intra modes, 8.5 for mb_type, 5.7 waiting for the packer before the commit and about 5 for end_of_slice_flag and the start of the next macroblock. A DECISION request takes two cycles from request to response, so an element decodes at most one two-bin request every two cycles, chained or not.
   * - Streams of the performance figures
     - The 1080p streams use synthetic content only (ffmpeg test sources). x264 turns weighted prediction off for ``perf_1080_mbaff``.
   * - Field streams checked against the model only
     - ffmpeg pairs a field with MMCO 5 with the open first field and drops unpaired fields, so ``written_field_mmco5_second`` and ``written_unpaired_field`` are compared with the model only.
   * - Residual blocks in field pictures
     - No stream of ``dv/tests/cases`` codes a residual block in a field picture, because x264 emits no field pictures and the written field streams hold only I_PCM and residual-free inter macroblocks. The field scans and the field-coded CABAC contexts of the significance map are reached only through MBAFF field macroblocks, so a fault in the field picture term of the scan choice (``field_coded`` in ``ntv_mbsyn_mbctl``) is shown by no coefficient. This was found by counting the nonzero scan indices of every stream in a copy of the reference model with a print added, and by reading the RTL. No planted fault has been run on that term.
   * - CABAC Intra16x16 blocks in field macroblocks
     - The streams that ``make test-mbsyn`` and ``make test-top`` feed to the RTL hold no CABAC Intra16x16 AC block in a field macroblock and one CABAC Intra16x16 DC block (levels at indices 0 and 2), so the field-coded CABAC contexts of these two block categories are not shown there. ``mbaff_implicit_fade``, ``mbaff_edges`` and ``mbaff_one_pair_row`` hold such blocks, but they reach the RTL only in ``make long``. The 4x4 scan positions come from one table for every block category, which other streams cover. Found by the same count.
   * - 8x8 zig-zag indices 53 and 56 in ``make test-top``
     - No case of ``make test-top`` holds a nonzero level at indices 53 and 56 of the 8x8 zig-zag scan in CABAC. ``make test-mbsyn`` covers all 64. Found by the same count.
   * - ``written_cache_set`` and ``written_weight_b``
     - ffmpeg warns "too many slices" on both. Its output still equals the model's.
   * - Fenced slice records in ``ntv_mbsyn``
     - A fence could drop a slice record while ``ntv_nal`` was already sending that slice's data, and the data was then never taken, so the stream DMA stayed busy and the fence never completed. ``ntv_mbsyn`` now drains the data of a dropped slice record (assertion ``a_slice_data_taken``). The hang was seen with the two-entry picture queue, in ``damage.buserr_ring_write_slverr`` of ``make damage-bus``. A fence that cancels a slice after it starts and before its first data word arrives left that slice's data in the same way, because the flush stopped at the first word. The flush now takes the slice's first word too, and ``test-mbsyn`` reaches that case (``mbsyn-fence-first-qcif_main_slices`` and ``mbsyn-fence-first-qcif_high_cabac_slices``).
   * - One-port rules proved with an assumed neighbour rule
     - ``make formal`` proves the one-port rule of every RAM named in the verification guide. Three proofs assume a rule of the logic that drives the RAM's other side: ``oneport_dbf_recon`` assumes that ``ntv_intra`` writes each reconstruction row to the bank of the current step, ``oneport_nal`` that the ``ntv_nal`` parsers build a parameter set only after its start and never while a slice activates, and ``oneport_mbsyn_stage`` the writer rules of the staging banks. These rules are concurrent assertions (``a_recon_bank``, ``a_recon_write_bank``, ``a_build_order`` and the staging assertions of ``ntv_mbsyn_stage_check``), so they are checked in simulation only, on the cases that run, and not proved. ``a_build_order`` passed 65 cases of ``make test-nal`` (the run was stopped for time before its end), and the three new assertions passed the 22 top-level cases that a mutant copy of ``ntv_mem`` ran. ``make test-dbf``, ``make test-intra`` and the whole of ``make test`` have not been run with them. ``ntv_nal_store`` alone with free inputs fails the rule when a slice activation meets an SPS build, and ``abc pdr`` did not decide ``ntv_nal`` whole in 30 minutes.
   * - Flops in place of macros
     - The residual and prediction banks and line flags of ``ntv_intra`` (13,568 bits), the quad stage, the quad in hand and the block being gathered of ``ntv_itq`` (1,024 bits each), the reconstruction banks of ``ntv_dbf`` (6,144 bits), the weight side table of ``ntv_inter`` (1,024 bits) and the list word queue of ``ntv_mvp`` (16 words) are flops now. Their area has not been measured.
   * - Area of ``ntv_itq``, ``ntv_inter`` and ``ntv_intra``
     - ``ntv_itq`` keeps its coefficient blocks in a one-port RAM and scales its DC blocks on the multipliers of its 4x4 pipeline, and ``ntv_inter`` places beats and block results without a multiplexer per sample (see area against the job in ``synthesis.rst``). The storage and multipliers counted from the RTL went down (7,168 coefficient flops to 2,432, 91 multipliers to 64), but neither unit has a new cell count from a finished synthesis, because ``make synth-itq SYN_QUICK=1`` and the by-hand Yosys maps did not finish in the time given. ``make synth-inter`` was not run. The load of ``ntv_itq`` now takes one cycle per block boundary as well as per two words, so its worst macroblock in ``make test-itq`` takes 100 cycles (72 before). The weight-times-scale products of ``ntv_itq`` are still formed per block, not once per slice. The window buffers, list 0 copy and macroblock image of ``ntv_inter`` and the sample registers of ``ntv_intra`` stay flops, because none of them is accessed one word per cycle.
   * - I_PCM buffer size
     - The I_PCM ring of ``ntv_intra`` takes one 65,536-bit macro, while 96 words (24,576 bits) would hold the seven macroblocks that can be in flight, because a 128-word one-port buffer comes out as 4 macros under the wrapper rule.
   * - Weight table of ``ntv_inter``
     - The table takes 3 regfiles. A one-port table is not possible as the unit stands, because a window's weights are read on the beat it arrives while a slice record can be broadcast at the same time.
   * - Neighbour lines of ``ntv_mbsyn``
     - The two lines (top and bottom macroblock of an MBAFF pair) take one 256x256 macro each. Sharing one would need entries of 128 bits or less (199 today).
   * - List table loads in ``ntv_mvp``
     - The per-slice list 0 table load waits up to 32 cycles for each slice record broadcast during it. In ``make test-mvp`` this raises the worst direct macroblock of the period cases from 128 (frame) and 112 (MBAFF) to 143 cycles. On the top-level cases the ``ntv_mvp`` step moves by at most 0.1 cycle per macroblock (``make test-top``).
   * - ``ntv_fifo`` when full
     - A full ``ntv_fifo`` takes no word even in a cycle that pops, so a FIFO that must take a word every cycle needs one place more. ``make test-mvp`` now compiles ``ntv_fifo_check``, so the properties of the ``ntv_mvp`` list queue and co-located tag queue are checked in the unit test as well as in the top-level builds.
   * - Picture queue entry without a picture record
     - A picture queue entry whose first ring word is not a picture record takes ``ntv_bectl`` from waiting for the picture record straight to the next entry, with no flush and no report, and its job then waits for a fence of its context. Only a failed ring write can cause this today, and that write starts the fence. A ring word corrupted in memory without an error response would leave the job waiting (found by reading, no test).
   * - Stream reads of a fenced DECODE
     - The stream DMA does not look at the fence. A DECODE of the fenced context whose bitstream it has started is read to the end of its buffer while ``ntv_nal`` skips it, and ``nal_done`` waits for that job's end, so the fence of a large DECODE lasts as long as reading the rest of its buffer (up to the 48 MB of a buffer, found by reading). Other contexts go on meanwhile.
   * - Status of a job that finishes during its fence
     - A job of the fenced context whose result ``ntv_dpb`` presents during the fence, before ``dpb_done``, keeps its own status. A FLUSH whose PIC entries the fence dropped can so end OK. The interface specification says that a command that has not finished ends ABORTED and does not say whether such a FLUSH has finished (found by reading).
   * - Job end after a parameter set
     - A JOB_END of ``ntv_nal`` waits until the parameter set writer has issued every burst of the job, up to 21 bursts for an SPS record, so a job that ends with a parameter set delays the next job's events by that much. The effect has not been measured.
   * - Fence windows shown only in unit tests
     - ``top.fence_ps_write_error`` and ``top.fence_ps_only`` reach the parameter set writer window at the ports. ``top.fence_slice_header``, ``top.fence_lookahead_wait`` and ``top.fence_ps_load_wait`` aim at the slice event, lookahead and parameter set load windows, but the ports do not show whether a round opened its window, and they pass with and without the ``ntv_nal`` change, as do the ``test-dpb`` cases ``fence_slice_event`` and ``fence_slice_data``. Those windows are shown by the ``test-dpb`` cases ``fence_slice_header``, ``fence_ahead_wait`` and ``fence_load_wait`` only. ``make damage-bus-region`` did not reach them either. With the job end waiting for the writer, ``fence_load_wait`` fences a load that waits for an earlier write response of its own context, not for another context's writes. Ring record writes of an aborted job after the fence are not checked at the ports.
   * - Early co-located read of a trailing slice
     - A B slice record with no macroblock after it makes ``ntv_mvp`` read the co-located motion of the position after the last macroblock, up to about 1,920 bytes past the page area of the slot. In a small picture that read can fall outside the slot, or outside the DPB for its last slot, and an error response there would end a healthy job BUS_ERROR (found by reading, not run).
   * - Fence during the last drain of ``ntv_dbf``
     - ``ntv_dbf`` ignores a flush while it drains or reports the last macroblock, so such a picture is reported with ``aborted`` clear although its context is fenced. Its writes complete before the report. How ``ntv_dpb`` and ``ntv_host`` treat that report has not been checked (found by reading).
   * - First cycle of an offered request
     - ``ntv_mem_stat`` covers an offered request from its second cycle. ``a_fence_no_request`` covers the cycle in which a fence completes, but no assertion covers a request first offered in the cycle in which its job retires.
   * - Pixel write errors at the end of a fence
     - ``top.fence_last_write_error`` fails the co-located motion writes (ID 3). A first version that failed the pixel writes (ID 4) instead did not reproduce the second fence on the RTL before the mend, on its one seed. Why was not examined.
   * - Mutant copies with another build folder
     - ``scripts/run_mutants.sh`` leaves only ``./build`` out of each copy of the tree, so with ``BUILD`` set to another folder inside the tree every copy also copies that folder. CI uses ``build``.
   * - Coefficient ring lap in ``ntv_itq``
     - No test reaches an unread quad from the previous lap sitting at the address being gathered, which needs more than 252 words in the ring. Records of at most 48 words never reach it, so it guards only against damaged records.
   * - MBAFF corner in the model
     - The model decides constrained-intra availability per macroblock. Its handling of the 8x8 block 2 corner beside a field pair has not been compared with ``ntv_intra`` at unit level. ``ntv_intra`` now takes that corner from the macroblock that supplies it.
   * - Equal POC in the model's lists
     - The model sorts reference lists with ``std::sort``, which does not keep the order of two frames with the same POC (gap frames and their source picture, or frames of a damaged stream). It gives the design's order, lower entry first, on every case run so far, but nothing guarantees it. ``std::stable_sort`` would.
   * - Coverage per unit
     - ``make coverage`` on the RTL of commit ``1cb0128`` gives 97.9% of lines and 96.0% of branches over the RTL, and every unit is at 90% or more of both (lowest: ``ntv_nal`` 95.0% of lines, ``ntv_host`` 91.5% of branches). The run script stopped after its unit lane because its file was edited while it ran, so ``test-mbsyn-long``, the merge and the report were run by hand with its commands (see Coverage results in the verification guide). ``top.long_written_cache_set`` could not finish in the 900 s per case under coverage and was taken out of the set. Two functions still return from inside a branch, so Verilator 5.052 cannot count 20 points of ``ntv_host_regs`` (``register_value``, ``is_mapped``) and six of ``scale_wide`` in ``ntv_itq_core4``, which stay counted as misses. ``--output-groups 0`` in ``dv/cov/bin/verilator`` was run on ``test-bectl`` alone, not on the whole-decoder testbench, so its build time with that option is not measured. Only the whole-RTL figure gates the run. Defaults of full case statements count as misses.
   * - Covergroups of the test plan
     - 400 of the 707 bins are hit, and every empty bin has a reason in ``dv/cov/bin_reasons.tsv`` (see Covergroups in the verification guide). Most empty bins are kinds that no stream of ``dv/tests/cases`` holds: field pictures with CABAC or with anything but I_PCM and 16x16 inter macroblocks, B sub-macroblocks below 8x8, P sub-macroblocks below 8x8 in MBAFF frames, I_PCM in CABAC B slices and MBAFF P slices, explicit B weights with CABAC or in MBAFF frames, list 1 indices above 1 with CABAC or in MBAFF frames, and some 8x8 intra modes in MBAFF frames. New streams are needed for them. ``cg_slice_error`` recorded no sample, because no slice header of the 25 damaged streams of the set was refused, so its sampling has not been shown. Twelve macroblock error bins were not reached by those streams, and the watchdog bins need ``top.fe_watchdog``, which is not in the set. The four top-level cases for the field and MBAFF bins (``top.mbaff_cavlc_temporal``, ``top.mbaff_cabac_temporal``, ``top.b_fields``, ``top.unpaired_field``) pass.
   * - Planted fault M62 survives
     - Every row of ``dv/mutants/mutants.tsv`` has run (see Planted faults in the verification guide). 70 of the 76 rows were killed by their unit's own tests, M69 and M81 (``ntv_itq_core8``, flush of the 8x8 core) by the assertion ``a_core8_dropped``. M66, M70 and M72 survived and are proved equivalent by ``make mutants-eqy``, which the runner also runs for them. M50 (unreachable) and M65 (``ntv_inter``, chroma block row, equivalent by reasoning) are the two waivers of ``waived.txt``, the most the runner accepts. M62 (``ntv_refc_serve``, left clamp at position 0) survived ``make test-refc`` and ``make test-top`` and is neither killed, proved nor waived, so it is a miss against the rule that a survivor gets a new test or a proof. It is equivalent under the rule that a window at or left of the picture starts in block column 0 (``a_left_column``, checked in simulation only). The Yosys equiv passes cannot prove it, because two enabled registers of clamp flags differ between the two designs, and a proof needs a hand-written invariant that ties those flags to the rotation. The equiv passes on ``ntv_inter`` for M65 needed more than 6 GB and were stopped. ``make mutants-all`` fails while M62 survives.
   * - Mutant copies and the reference model
     - Each mutant copy now takes the reference model that the runner builds once from the product tree, and every copy shares the product's compiler cache. The model build per copy took 16 s (5 s of processor time) with a warm cache and 46 s (30 s) with an empty one, and now takes none. ``make mutants`` (the CI sample, ``JOBS=3``, empty cache, load average 25 to 31) killed 30 of 30 rows in 1,300 s and 2,453 s of processor time. On two cores the stage runs one row at a time, so it needs about 41 minutes beside the other stages, and a 60-minute ``.ci/run`` on two cores has not been shown with it.
   * - Source lists of the one-port proofs
     - ``formal/oneport/ntv_oneport.sby`` names every source file of each proved unit by hand, not through the unit's ``.f`` list, so a new RTL file must be added there as well. A proof whose list misses a file fails with an elaboration error, as the ``ntv_mbsyn`` proof did once after two files were added.
   * - CI time
     - Missed on 8 cores on this tree. On a clean clone of commit ``4f4b39b`` ``.ci/run`` passed in 1,127 s on 8 cores beside other simulations (test 919 s), and it was not run on two cores. Earlier figures, met on two cores: On a clean clone of commit ``3763182``, which has the tests of this tree, ``.ci/run`` passed in 986 s on 8 cores with little other load (lint 18 s, then test 791 s beside elab 89 s and formal 89 s, then mutants 177 s; 3,880 s of processor time), 86 s over the 15 minutes, and on a clean clone of commit ``44de9be`` (the same tests) in 2,340 s pinned to two cores with ``taskset -c 0,1`` (lint 20 s, test 1,586 s, mutants 504 s, elab 122 s, formal 108 s), within the 60 minutes. The best 8-core figure is from before the fence round cases: ``.ci/run`` on a clean clone of commit ``dcc550c`` passed in 738 s on 8 cores of an otherwise idle machine, with a cold compiler cache and an empty ``HOME`` (lint 18 s, then test 573 s beside elab 83 s and formal 83 s, then mutants 147 s; 3,008 s of processor time), against 15 minutes, and in 1,862 s pinned to two cores with ``taskset -c 0,1`` on another clean clone of the same commit (lint 15 s, test 1,194 s, mutants 443 s, elab 105 s, formal 105 s), against 60 minutes. During the first minutes of the 2-core run a testbench build ran on the other six cores. The test stage is the critical path on both, and the aim of ten minutes on 8 cores is not reached. On commit ``0974795``, which adds the six fence round cases of ``test-top-6``, ``.ci/run`` passed on a clean clone in 977 s on 8 cores while ``make damage`` and ``make damage-bus-region`` ran on six of them (lint 13 s, test 808 s, elab 119 s, formal 111 s, mutants 154 s), which is over 15 minutes but not an idle figure. The processor time of the mutant stage is under-counted by ``/usr/bin/time``, because the runner stops a test at its first failure and its orphaned processes are not reaped by the timed process.
