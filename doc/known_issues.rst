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
   * - ``make coverage`` in CI, ``make pnr``
     - ``make formal`` runs in CI. ``make coverage`` exists and passed once, but took 2,011 s on a loaded machine (about 15 minutes is the aim for it), so it runs outside CI. ``make pnr`` is not set up.
   * - Top-level case for the bin ceiling
     - A legal macroblock reaches at most 46 bins times 384 coefficients (17,664 residual bins), below the 18,432 ceiling, so a stream that crosses it trips the level range check first. Only ``test-cabac`` reaches the ceiling. The front end watchdog is reached at the top level only through a testbench hold on the CABAC request ready (``top.fe_watchdog``), because no legal or damaged stream holds the front end in one macroblock for 65,536 counted cycles (see the verification guide).
   * - Four 1080p contexts (``make perf-contexts``)
     - The target exists and prints its figures, but it has been run only capped at 6,000,000 cycles, which covers eight of the 36 pictures and outputs none, so no picture was compared. The whole decoder's cycles per macroblock over four contexts, the switch gaps and the prediction reads have no figure over whole streams, and the front end switch figure is dominated by waiting for the back end.
   * - Whole-design synthesis
     - ``make synth`` synthesizes the units as parts side by side, scheduled by their measured memory, and joins their netlists for the floorplan. In its run on this tree (``SYN_QUICK=1``, within 10 GB on the shared machine, with most parts moved by hand to further scheduler runs as ``synthesis.rst`` describes) all fourteen parts finished (3.47 million cells, the last, ``ntv_itq``, after 78 minutes and ``ntv_refc`` after 65), but the joined netlist, the floorplan of the whole design and its unit table were not run, so the whole design has no cross-unit path or hold figure. The floorplan would not fit the 10 GB that a run may take on the shared machine: OpenROAD held 2.6 GB for the 512,274 cells of ``ntv_dbf``, which puts the whole design near 17 GB. Timing the top with a timing model per part is the step to try next. The parts skip the flow's coarse ``check`` passes, so loops and conflicting drivers rest on ``make elab`` and the flow's final ``check``. The flop array list of ``synthesis.rst`` comes from elaboration and was not checked against a netlist.
   * - CABAC requests chained across the remaining elements
     - ``ntv_mbsyn`` chains the requests of the intra modes (two flags of 1 in one request), mb_skip_flag into mb_type, mb_type into the intra modes, sub_mb_type and coded_block_pattern, coded_block_pattern into transform_size_8x8_flag and mb_qp_delta, mb_qp_delta into the first coded_block_flag, and the residual blocks (see Request chaining in the macroblock syntax document). Not built: mb_type into ref_idx and ref_idx into mvd (the partition walk skips absent elements and an mvd context depends on the mvd before it), mb_qp_delta into a first block that is a luma 8x8 block, end_of_slice_flag into the next mb_skip_flag or mb_type (the upper neighbor is read at the start of the macroblock), sub_mb_type into ref_idx, an mb_skip_flag of 1 into end_of_slice_flag, mb_skip_flag chains in MBAFF frames. Two prediction modes share a request only after a prev_intra_pred_mode_flag of 1, and not for the last two modes of a macroblock. The coded_block_flag of a coded block is still its own request, because taking it into the RESIDUAL request needs a change of ``ntv_cabac``.

Failing test cases
------------------

Every case id below is listed in ``dv/xfail.txt`` with its reason, so CI reports it apart from passes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - ``top.fence_saved``
     - The case fences context 3 through a late descriptor write response, meant to arrive while another context holds the front end, so that the DPB table of context 3 is saved at the fence. With the two-entry picture queue the front end runs one picture further ahead, and the fence now begins while the front end last wrote records of context 3, so the case no longer reaches its condition and fails its own check. The fence itself ends as specified (one BUS_ERROR, one ABORTED, the other contexts untouched). The hook timing of the case must be moved.
   * - ``damage.mbaff_split_field_top``, ``damage.mbaff_split_colocated``
     - The pair has a decoded field top macroblock and a concealed bottom one. ``ntv_dbf`` and ``ntv_intra`` now place such a pair by the kind of its top macroblock (pixel path page, Pair kind), so the concealed macroblock fills the odd lines. The model still places the concealed macroblock at frame lines 16 to 31 and leaves the odd lines 1 to 15 at 0, so the two differ until the model follows the Pair kind rule.
   * - Target
     - Status
   * - 1: back end at most 150 cycles per macroblock on 1080p High CABAC B-pyramid streams
     - Met on every picture measured (``make perf``): I pictures 98.4 to 139.1, P pictures 87.8 to 128.7, and B pictures 87.8 to 88.2 on the first three B pictures of ``perf_1080_pan`` and ``perf_1080_objects``. The run was capped at 4,000,000 cycles, so the later pictures of those streams and the other two target streams were not measured. On the 1920x1088 MBAFF stream ``perf_1080_mbaff`` the first four pictures took 92.5 (I), 89.5 (P), 108.5 and 75.3 (B) cycles per macroblock, measured with the ``make perf`` script without its build step and capped at 3,000,000 cycles. None of these runs was repeated on the tree that landed last.
   * - 2: CABAC at least 1.6 bins per cycle over residual syntax in intra slices at QP 16
     - Met: 1.70 bins per cycle at the ports of ``ntv_cabac`` on both pictures of the 1920x1088 intra QP 16 stream (``make perf``). ``make perf-mbsyn`` gives 1.94 bins per cycle over the residual syntax of QCIF intra QP 16 with CABAC requests chained across syntax elements and residual blocks (1.90 before).
   * - The whole decoder at most 163 cycles per macroblock
     - Missed on the intra QP 16 stream: 203 cycles per macroblock over the stream (``make perf``), limited by the front end (456 cycles per macroblock in ``make perf-mbsyn`` on QCIF intra QP 16 at the time). With CABAC requests chained across syntax elements and residual blocks, ``make perf-mbsyn`` gives 416.0 cycles per macroblock on QCIF intra QP 16 (367.7 of them residual syntax), which is still far above 163. ``make perf`` has not been run again since. On the measured pictures of the target-1 streams the front end keeps pace with the back end (about 88 cycles per macroblock), but no target-1 stream has been run to its end. Four target-1 streams as four contexts, one access unit of each in turn, took 93.5 cycles per macroblock over their first eight pictures (``make perf-contexts`` capped with ``CYCLES=6000000``).
   * - 3: AXI read bytes for prediction under 2.5 times the reference samples used
     - Met on the pictures measured (``make perf``): 1.22 to 1.44 on P pictures and 1.36 to 1.57 on B pictures, and 1.22 on the first four pictures of ``perf_1080_mbaff``.
   * - 4: 2,000 corrupted streams, every job retires, 99% of clean slices match ffmpeg
     - Met on the landed RTL (commit ``7abfd09``, ``make damage`` with six workers, about 33 minutes): all 2,000 progressive streams of 12 sources, with weighted and direct prediction and the B pyramid among them, and 170 interlaced streams counted apart. Every job retired, no write left its buffers, 18,531 of 18,531 clean slices matched ffmpeg (CAVLC 10,011, CABAC 8,520) and 302 of 302 intact interlaced pictures, and all 2,170 streams passed. 16 streams differ from the model in the ring records of damaged slices besides end_mb, and 48 of 11,989 output pictures differ from the model; these differences are in damaged areas and have not been examined. An earlier run on commit ``d9ef4d4`` had three misses, which were the ``ntv_nal`` header read fault of the design review.
   * - 320 MHz in ASAP7
     - Missed. Timed on their own synthesized netlists (``make synth-parts-report`` after ``make synth``, slow corner, before placement), ``ntv_cabac`` misses by 430 ps from the ``cabac.window`` input through the two-bin step of ``u_core`` into ``u_store/line_data``, ``ntv_mvp`` by 734 ps from the ``sync.step_ctrl`` input through ``u_nbr`` to ``u_direct/spatial_ref``, and ``ntv_dbf`` by 124 ps from the ``sync.step_ctrl`` input through ``u_gather`` to ``u_filter/tc0``. ``ntv_dpb`` misses by 8,948 ps on a register path, from ``pic_poc_bottom`` through 239 cells of the list initialization in ``u_list`` to ``u_list/picked``. ``ntv_bectl`` (+310 ps), ``ntv_host``, ``ntv_mem``, ``ntv_nal`` (+217 ps), ``ntv_mbsyn`` (+234 ps), ``ntv_intra``, ``ntv_refc`` and ``ntv_inter`` meet setup, and ``ntv_intra`` and ``ntv_refc`` have -1.6 ps and -2.0 ps of hold slack with ideal clocks. ``ntv_itq`` meets setup (+1,280 ps) and has -1.9 ps of hold slack. The cross-unit paths, the sync pulse fanout and the slack of the whole design need the joined floorplan, which has not been run. See ``synthesis.rst``. These figures are of commit ``c672dd6``. After it, ``ntv_cabac`` decodes from its own bit buffer with every port registered and meets timing before placement with +3.8 ps (``make synth-cabac SYN_QUICK=1``), its worst path now from the request input ``req_max_coef`` through the first step prepared by an idle engine to ``step_q``, too little margin to carry into placement without a check. ``ntv_refc`` meets 3.125 ns with +666 ps and ``ntv_bectl`` with +941 ps after their changes (``make synth-refc``, ``make synth-bectl``, ``SYN_QUICK=1``). ``ntv_dpb`` misses. ``make synth-dpb SYN_QUICK=1`` on commit ``0a58263`` (scan with registered outputs) took about 100 minutes to synthesize on the loaded machine (661,608 cells of 76,520 um2, 30,764 of them flops, and two ``fakeram7_256x256`` macros for the table RAM) and entered floorplan repair with a worst slack of -8,401 ps and 24,673 failing endpoints, the worst at ``u_list.short_total`` behind the search of ``ntv_dpb_list``, which compared the 32 list candidates one after another. The run was stopped in repair, so there is no timing report. That search and the substitute search are now balanced trees (commit ``e545d0f``), and mapped alone with Yosys and ABC on the slow-corner libraries (no wires, no setup margin, not the flow) the table scan has 1,807 ps of logic with the middle level of its trees registered (3,634 ps with registered outputs only) and ``ntv_dpb_mark`` 2,478 ps. ``ntv_dpb_list`` with its tree searches still has 4,364 ps of logic mapped alone, and 364,160 of the mapped gates, because the sort key of every entry is formed and compared in the cycle of each pick, so the key search still needs a register stage (or registered keys) to meet 3,125 ps. Neither change has been through the flow. After that run it was split and its table scan takes two register stages, and it has not been through the flow since.
   * - About 64 macros
     - Met: 62 macros (``make macros``), down from 145. The line buffers of ``ntv_intra``, ``ntv_mvp`` and ``ntv_mbsyn`` and several staging buffers are one-port now, and small double buffers are flops. Since that count the block store of ``ntv_itq`` takes one more ``fakeram7_64x256`` by the wrapper rule, which makes 63. ``make macros`` has not been run again.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - CABAC request chaining not synthesized
     - The candidate requests of the elements that can follow the one in flight, and the select of the next block's request in the cycle of a block's last coefficient, have not been through synthesis. The +234 ps of ``ntv_mbsyn`` predates them. The second adds a select, driven by the coefficient outputs of ``ntv_cabac``, in front of its request ports, so the 30 % input delay assumed in the ``ntv_cabac`` timing run holds for that path only once the top level is timed.
   * - CABAC chains not reached by ``test-mbsyn``
     - The testbench prints how often each chain is taken (``tb: chained``). Over the ``make test-mbsyn`` cases, every chain of the table in the macroblock syntax document is taken, except those of 4:0:0 CABAC slices (the last intra mode into coded_block_pattern, Intra16x16 mb_type into mb_qp_delta), an intra mb_type in a B slice, and an Intra16x16 mb_type in a P slice. No stream of the suite has them.
   * - The CABAC context-init table is shared by the model and the ROM generator
     - ``dv/model/tables/cabac_init.txt`` feeds both the reference model and ``scripts/gen_cabac_rom.py``, so a wrong entry is not caught by ``test-cabac``. Only decoding against ffmpeg at the top level can catch it.
   * - Flop arrays over 4,096 bits
     - The tags and line state of ``ntv_refc`` (16 kbit) are flops, because every lookup compares all entries at once. ``ntv_mbsyn`` keeps per-column field and intra flags for MBAFF in 768 flops, and the ``ntv_dbf`` window and left-unit flops grew to 15,104 bits with MBAFF.
   * - Modules over about 600 lines of logic
     - ``ntv_cabac_core`` has about 830 lines after the registered engine boundary moved the bit buffer into it, and it has not been split. ``ntv_dpb`` is split into modules of at most 595 lines of logic (lines that are not blank, comments or declarations).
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
     - A fence now marks a context's saved DPB table invalid (found by reading). ``top.fence_saved`` fences a context while the front end works on another one and then decodes it again without CLOSE and OPEN. That the table was saved at the fence is inferred from the syntax ring writes at the ports, not read from ``ntv_dpb``, and the case needs write responses held back 20,000 cycles, because the front end starts a picture only after the back end has finished the one before. ``dpb.fence_alloc`` compares context 0 by PIC order, POC, error count and results only, because a slow back end changes its slots.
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
   * - Width of a CABAC mvd magnitude
     - ``ntv_mbsyn_cabac`` adds the UEG3 suffix of an mvd to a 16-bit magnitude. A suffix of order 15, which only a damaged stream gives, can carry it past 65,535, and the wrapped value can fall inside the mvd range and pass the range check (found by reading, no case reaches it).
   * - Reference cache across pictures
     - ``ntv_refc`` clears its block cache at every picture, so neighboring pictures that read the same reference fetch its blocks again. Keeping lines would need the context's OPEN and CLOSE and a serial number wrap rule that ``ntv_refc`` does not see (``backend.rst``, Reuse across pictures).
   * - One cache set for many references
     - When the sixteen bi-predicted 4x4 partitions of a macroblock all map to one set of ``ntv_refc``, only four references per set hold lines at once and the macroblock takes 235 and 253 cycles in the two ``oneset`` cases (``make test-refc``). In MBAFF frames a block read by field and by frame macroblocks can sit in the cache twice.
   * - Expected values computed in testbenches
     - ``test-inter`` computes implicit weights and the MBAFF field selection from H.264 8.4.2.1 and 8.4.2.3.1 in its own C++, ``test-refc`` checks MBAFF windows against its own model of the slot contents, and ``test-dbf`` retypes the edge and strength rules of the model's ``deblock_mbaff_mb`` in SystemVerilog (``dv/dbf/tb_dbf_ref.svh``), because the reference model has no separate function for them.
   * - Deblocking next to concealed MBAFF macroblocks
     - The model's ``deblock_mbaff_mb`` now skips edges between a decoded and a concealed macroblock, written from the rule as the pixel path page gave it before its Concealed neighbours section was added. The model has not been compared with that per-line rule, and ``test-dbf`` still applies the rule itself.
   * - Mixed MBAFF pairs in ``ntv_intra`` and the model
     - ``ntv_dbf`` places both macroblocks of a pair by the kind of the top macroblock (pixel path page, Pair kind), so a concealed bottom macroblock under a decoded field top macroblock fills the odd lines. ``ntv_intra`` keeps both macroblocks in the same lines for its neighbours (``make test-intra`` cases ``intra_mbaff_pair_kind_s19`` and ``intra_mbaff_pair_kind_s20``). Those cases still take their expected neighbour samples from a picture that the testbench places by the pair kind itself (``luma_place``, ``chroma_place`` and ``neighbour_row`` in ``dv/intra/tb_intra.sv``), with the model's prediction functions on top. The model reconstructs the concealed macroblock at frame lines 16 to 31 and does not place it by the pair kind yet, so a top-level case with such a pair differs from the model. ``make test-dbf`` reaches every mix in ``ntv_dbf`` alone (cases 14 and 15), and no committed stream reaches it.
   * - MBAFF in ``ntv_mvp`` and ``ntv_mbsyn``
     - The field scale factors of ``ntv_mvp_scale`` (10 small multipliers, about 770 flops) and the MBAFF neighbour muxes in front of the prepared CABAC requests of ``ntv_mbsyn`` have not been synthesized. The intra-mode check of ``ntv_mbsyn`` runs after the residual, which costs cycles only on damaged streams. No directed case has an absMvdComp between 33 and 65.
   * - MBAFF worst case in ``ntv_dbf``
     - The bottom macroblock of the last field pair in a row writes its own pair, the left pair and the pair above, and takes up to 133 cycles at 70% memory readiness (``make test-dbf``). At 40% readiness one macroblock of ``dbf_mbaff_conceal_s15`` took 166 cycles, above the 163-cycle budget, with a mean of 90 over the case (``make test-dbf``).
   * - Sync pulse
     - The pulse is registered in ``ntv_bectl``, one flop copy per stage, which costs one cycle per macroblock when a stage limits the step (``make test-top``). Before placement the readies have 455 to 462 ps of logic into ``ntv_bectl`` and the own copy reaches 3,533 endpoints there with 1,948 ps of slack (``make synth-bectl SYN_QUICK=1``). The fanout of each copy inside ``ntv_mvp``, ``ntv_inter``, ``ntv_itq``, ``ntv_intra`` and ``ntv_dbf`` and the copy nets at the top are not timed on this design, because ``make synth`` has not been run on it.
   * - CABAC request hold in ``ntv_mbsyn`` on damaged streams
     - The assertion ``a_cabac_req_hold`` of ``ntv_mbsyn_check`` fires in eight damaged CABAC streams of ``make damage`` (``qcif_cabac_pyramid_wp.mixed40``, ``mixed56``, ``mixed68``, ``mixed90``, ``mixed136``, ``mixed152``, ``qcif_cabac_ip.mixed68``, ``qcif_cabac_direct_spatial.mixed146``). Every job still retires and the clean slices match, but a request to ``ntv_cabac`` changes or drops while it waits. Not diagnosed, and not yet a directed case. The checker now allows a waiting request to be withdrawn together with ``cancel``, which the slice error and watchdog paths assert, and ``top.fe_watchdog`` passes with it. All eight pass in the later ``make damage`` run on the landed RTL.
   * - Descriptor responses of a field pair
     - ``desc_wait`` is one flag per slot, and the descriptor response of a first field clears it even when the descriptor write of the second field is already outstanding, so the PIC entry of the pair could be written before that write has its response. It needs a first-field response slower than the whole second field (found by reading, not run).
   * - CABAC cost outside residual blocks
     - Requests are chained only within a syntax element, so a one-bin element costs 4 cycles. Intra 4x4 prediction modes take about 81 cycles per macroblock at QP 16, and a coded residual block has about 5 cycles of overhead.
   * - Streams of the performance figures
     - The 1080p streams use synthetic content only (ffmpeg test sources). x264 turns weighted prediction off for ``perf_1080_mbaff``.
   * - Field streams checked against the model only
     - ffmpeg pairs a field with MMCO 5 with the open first field and drops unpaired fields, so ``written_field_mmco5_second`` and ``written_unpaired_field`` are compared with the model only.
   * - ``written_cache_set`` and ``written_weight_b``
     - ffmpeg warns "too many slices" on both. Its output still equals the model's.
   * - Fenced slice records in ``ntv_mbsyn``
     - A fence could drop a slice record while ``ntv_nal`` was already sending that slice's data, and the data was then never taken, so the stream DMA stayed busy and the fence never completed. ``ntv_mbsyn`` now drains the data of a dropped slice record (assertion ``a_slice_data_taken``). The hang was seen with the two-entry picture queue, in ``damage.buserr_ring_write_slverr`` of ``make damage-bus``. A fence that cancels a slice after it starts and before its first data word arrives left that slice's data in the same way, because the flush stopped at the first word. The flush now takes the slice's first word too, and ``test-mbsyn`` reaches that case (``mbsyn-fence-first-qcif_main_slices`` and ``mbsyn-fence-first-qcif_high_cabac_slices``).
   * - One-port RAMs not proved
     - ``make formal`` proves the one-port rule of the line buffers of ``ntv_mbsyn``, ``ntv_intra``, ``ntv_mvp`` and ``ntv_dbf``, the list table and co-located buffer of ``ntv_mvp``, the PCM ring of ``ntv_intra`` and the scaling store, coefficient ring and block store of ``ntv_itq``, each on its whole unit with free inputs. The staging banks of ``ntv_mbsyn`` are proved on ``ntv_mbsyn_stage`` alone, with the writer's rules assumed, which are checked in simulation only. The reconstruction banks of ``ntv_dbf`` are not proved, because the rule joins ``ntv_intra``, ``ntv_dbf`` and the sync pulse of ``ntv_bectl``, and ``ntv_dbf`` alone fails with a free write bank. The POC offsets of ``ntv_nal`` are not proved. ``ntv_nal_store`` alone fails with free inputs (a slice activation in the middle of an SPS build moves the current SPS onto the entry being built), so the rule rests on the order in which ``ntv_nal`` parses, and on when ``ntv_dpb`` asks for offsets, and ``abc pdr`` did not decide ``ntv_nal`` whole in 30 minutes. Each rule also has a concurrent assertion that runs in the unit and top-level tests.
   * - Flops in place of macros
     - The residual and prediction banks and line flags of ``ntv_intra`` (13,568 bits), the quad stage, the quad in hand and the block being gathered of ``ntv_itq`` (1,024 bits each), the reconstruction banks of ``ntv_dbf`` (6,144 bits), the weight side table of ``ntv_inter`` (1,024 bits) and the list word queue of ``ntv_mvp`` (16 words) are flops now. Their area has not been measured.
   * - Area of ``ntv_itq``, ``ntv_inter`` and ``ntv_intra``
     - ``ntv_itq`` keeps its coefficient blocks in a one-port RAM and scales its DC blocks on the multipliers of its 4x4 pipeline, and ``ntv_inter`` places beats and block results without a multiplexer per sample (see area against the job in ``synthesis.rst``). The storage and multipliers counted from the RTL went down (7,168 coefficient flops to 2,432, 91 multipliers to 64), but neither unit has a new cell count from a finished synthesis, because ``make synth-itq SYN_QUICK=1`` and the by-hand Yosys maps did not finish in the time given. ``make synth-inter`` was not run. The load of ``ntv_itq`` now takes one cycle per block boundary as well as per two words, so its worst macroblock in ``make test-itq`` takes 100 cycles (72 before). The weight-times-scale products of ``ntv_itq`` are still formed per block, not once per slice. The window buffers, list 0 copy and macroblock image of ``ntv_inter`` and the sample registers of ``ntv_intra`` stay flops, because none of them is accessed one word per cycle.
   * - Top-level tests after the area changes
     - ``make test-top JOBS=2`` was started on the changed ``ntv_itq`` and ``ntv_inter`` RTL, but its testbench took 75 minutes to build on the loaded machine, and the set had not finished when this list was last written. Its first three groups passed (19 cases, ``top.qcif_ip`` among them), and the two groups of multi-context plans were still running. ``make test-itq``, ``make test-inter``, ``make lint``, ``make elab-itq``, ``make elab-inter`` and the ``oneport_itq`` proof pass on the changed RTL.
   * - I_PCM buffer size
     - The I_PCM ring of ``ntv_intra`` takes one 65,536-bit macro, while 96 words (24,576 bits) would hold the seven macroblocks that can be in flight, because a 128-word one-port buffer comes out as 4 macros under the wrapper rule.
   * - Weight table of ``ntv_inter``
     - The table takes 3 regfiles. A one-port table is not possible as the unit stands, because a window's weights are read on the beat it arrives while a slice record can be broadcast at the same time.
   * - Neighbour lines of ``ntv_mbsyn``
     - The two lines (top and bottom macroblock of an MBAFF pair) take one 256x256 macro each. Sharing one would need entries of 128 bits or less (199 today).
   * - List table loads in ``ntv_mvp``
     - The per-slice list 0 table load waits up to 32 cycles for each slice record broadcast during it. In ``make test-mvp`` this raises the worst direct macroblock of the period cases from 128 (frame) and 112 (MBAFF) to 143 cycles. On the top-level cases the ``ntv_mvp`` step moves by at most 0.1 cycle per macroblock (``make test-top``).
   * - ``ntv_fifo`` when full
     - A full ``ntv_fifo`` takes no word even in a cycle that pops, so a FIFO that must take a word every cycle needs one place more. ``test-mvp`` does not compile ``ntv_fifo_check``, so the properties of the ``ntv_mvp`` list queue are checked in the top-level builds only.
   * - Coefficient ring lap in ``ntv_itq``
     - No test reaches an unread quad from the previous lap sitting at the address being gathered, which needs more than 252 words in the ring. Records of at most 48 words never reach it, so it guards only against damaged records.
   * - MBAFF corner in the model
     - The model decides constrained-intra availability per macroblock. Its handling of the 8x8 block 2 corner beside a field pair has not been compared with ``ntv_intra`` at unit level. ``ntv_intra`` now takes that corner from the macroblock that supplies it.
   * - Coverage per unit
     - ``make coverage`` gives 96.6% of lines and 93.4% of branches over the RTL, and every cover point is hit, on a subset of ``make test`` and ``make long`` run on the tree before the one-port RAM changes. ``ntv_nal`` (88.6% of lines, 84.3% of branches), and the branches of ``ntv_itq`` (88.0%), ``ntv_host`` (88.9%) and ``ntv_refc`` (89.2%) are under 90%. Only the whole-RTL figure gates the run. Functions of ``ntv_itq_pkg`` and ``ntv_intra_pkg`` that may run only during elaboration, and defaults of full case statements, count as misses. The macroblock-class cover points count P and B pictures alike.
   * - Bounded ring proof
     - The ring writer's rule that it never writes a word the reader has not read is proved only to 12 cycles (``mbsyn_ring`` in ``make formal``). ``abc pdr`` did not decide it in 30 minutes on the harness, nor in about 23 minutes with a copy of ``ntv_pkg`` cut to two contexts and four outstanding writes, nor in about 15 minutes with the memory limited to two outstanding bursts (runs by hand on the loaded machine, not kept). k-induction needs invariants over the word and burst FIFOs of ``ntv_mbsyn_ringwr``, which were not written. The rule that it never writes outside the ring is proved unbounded (``mbsyn_ring_inside``).
   * - Mutant copies and the reference model
     - Mutant copies recompile the reference model, because the absolute path of the CABAC init table defeats ``ccache``.
   * - Source lists of the one-port proofs
     - ``formal/oneport/ntv_oneport.sby`` names every source file of each proved unit by hand, not through the unit's ``.f`` list, so a new RTL file must be added there as well. A proof whose list misses a file fails with an elaboration error, as the ``ntv_mbsyn`` proof did once after two files were added.
   * - CI time
     - ``.ci/run`` passed on a clean clone in 321 s on 8 cores of an otherwise idle machine (lint 8 s, then test 311 s, elab 86 s, mutants 220 s and formal 126 s side by side). On two cores (a clean clone run with ``taskset -c 0,1`` while a ``make damage`` run used the other six cores) it passed in 1,733 s: lint 12 s, then test 1,721 s, elab 619 s, mutants 1,032 s and formal 581 s side by side. Both are within the CI limits of 15 minutes on 8 cores and 60 minutes on 2, and the ten-minute aim is met on 8 cores only. An earlier run of an older tree took 1,457 s on 8 cores of a machine loaded by other jobs (load average 9 to 20), so the load of the machine decides most of the wall time.
