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
   * - Two-entry picture queue
     - The picture queue between ``ntv_mbsyn`` and ``ntv_bectl`` is a direct handshake, not the two-entry queue of the design, so the front end cannot start picture N+1 until the back end has taken it, and the halves do not overlap across pictures. A two-entry queue was built and passed ``make test``, but with it the ``make damage-bus`` cases ``damage.buserr_dma_read_slverr`` and ``damage.buserr_dma_read_decerr`` hang, so it was taken out again. The hang came from the handling of job events during a fence in ``ntv_dpb``, which is fixed, and with the queue put back in a copy of the tree both cases pass (``dv/damage/run.py`` cases run alone). On the 1080p streams it changed no back end figure (``make perf``, capped), because the back end is the slower half there.
   * - Drain to a picture boundary
     - Clearing the global enable waits until no job is in flight, not only until the running jobs reach a picture boundary.
   * - ``make coverage`` in CI, ``make pnr``
     - ``make formal`` runs in CI. ``make coverage`` exists and passed once, but took 2,011 s on a loaded machine (about 15 minutes is the aim for it), so it runs outside CI. ``make pnr`` is not set up.
   * - Top-level cases for the bin ceiling and the front end watchdog
     - A legal macroblock reaches at most 46 bins times 384 coefficients (17,664 residual bins), below the 18,432 ceiling, so a stream that crosses it trips the level range check first. Only ``test-cabac`` reaches the ceiling. The front end watchdog has no top-level case.
   * - Whole-design synthesis
     - ``make synth`` now synthesizes the units as parts side by side and joins their netlists for the floorplan, because one Yosys run of the whole design stayed in its first ``check`` pass. It has not finished on this machine. In the one run (commit ``2c3e900``, a machine shared with seven other jobs) the top wiring, ``ntv_bectl``, ``ntv_mem`` and ``ntv_host`` finished, ``ntv_dbf`` and ``ntv_refc`` were killed when the machine ran out of memory, and the run was stopped after 122 minutes. So the top has no cell count, slack, cross-unit path or sync pulse fanout into ``ntv_mvp``, ``ntv_inter``, ``ntv_itq`` and ``ntv_intra``. The parts skip the flow's coarse ``check`` passes, so loops and conflicting drivers rest on ``make elab`` and the flow's final ``check``. The flop array list of ``synthesis.rst`` comes from elaboration and was not checked against a netlist.

Failing test cases
------------------

Every case id below is listed in ``dv/xfail.txt`` with its reason, so CI reports it apart from passes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - ``top.long_written_bad_refs``, ``top.long_written_gap_one_ref``, ``top.long_written_gap_mmco12``, ``top.long_written_gap_nonref``
     - These streams refer to missing or non-existing pictures on purpose, so their jobs end CONCEALED and the error map marks the substituted macroblocks, while the long stream test expects clean streams. The ring, reconstruction and motion equal the model. ``make test-damage`` checks each of them as a directed damage case.
   * - ``dpb.field_conceal.s1``, ``dpb.field_conceal.s2``
     - A conceal run inside a field picture names the field of the current parity of its reference, or the other field where that one is not decoded (``dpb.rst``). The reference model still names parity frame, so the three conceal-run records of the case differ in ``ref_pic.parity``.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - 1: back end at most 150 cycles per macroblock on 1080p High CABAC B-pyramid streams
     - Met on every picture measured (``make perf``): I pictures 98.4 to 139.1, P pictures 87.8 to 128.7, and B pictures 87.8 to 88.2 on the first three B pictures of ``perf_1080_pan`` and ``perf_1080_objects``. The run was capped at 4,000,000 cycles, so the later pictures of those streams and the other two target streams were not measured. On the 1920x1088 MBAFF stream ``perf_1080_mbaff`` the first four pictures took 92.5 (I), 89.5 (P), 108.5 and 75.3 (B) cycles per macroblock, measured with the ``make perf`` script without its build step and capped at 3,000,000 cycles. None of these runs was repeated on the tree that landed last.
   * - 2: CABAC at least 1.6 bins per cycle over residual syntax in intra slices at QP 16
     - Met: 1.70 bins per cycle at the ports of ``ntv_cabac`` on both pictures of the 1920x1088 intra QP 16 stream (``make perf``). ``make perf-mbsyn`` gives the same front end figures after the MBAFF work as before it (1.90 bins per cycle on QCIF intra QP 16).
   * - The whole decoder at most 163 cycles per macroblock
     - Missed on the intra QP 16 stream: 203 cycles per macroblock over the stream (``make perf``), limited by the front end (456 cycles per macroblock in ``make perf-mbsyn`` on QCIF intra QP 16). On the measured pictures of the target-1 streams the front end keeps pace with the back end (about 88 cycles per macroblock), but no target-1 stream has been run to its end.
   * - 3: AXI read bytes for prediction under 2.5 times the reference samples used
     - Met on the pictures measured (``make perf``): 1.22 to 1.44 on P pictures and 1.36 to 1.57 on B pictures, and 1.22 on the first four pictures of ``perf_1080_mbaff``.
   * - 4: 2,000 corrupted streams, every job retires, 99% of clean slices match ffmpeg
     - Not measured on 2,000 streams. ``make damage`` ran the first 240 of its 2,000 streams (about 2.5 streams a minute on the shared machine) on the tree before the MBAFF, fence and gap fixes landed: every job retired, no write left its buffers, and 2,339 of 2,339 clean slices matched ffmpeg (1,363 CAVLC and 976 CABAC). On the tree that landed, ``make damage DAMAGE_COUNT=64 DAMAGE_INTERLACED=34`` gave the same: every job of the 98 streams retired, no write left its buffers, and 583 of 583 clean slices matched ffmpeg (343 CAVLC, 240 CABAC). The interlaced streams are reported apart and compared by whole pictures. That run found none of their 26 intact pictures equal to ffmpeg, because the checker compared pictures at the coded height and read MBAFF slots in the frame layout. With the checker fixed, the first 30 interlaced streams (``dv/damage/run.py BUILD --count 0 --interlaced 30``, the script behind ``make damage``) retire every job, write nothing outside their buffers, and match ffmpeg in 22 of 22 intact pictures.
   * - 320 MHz in ASAP7
     - ``ntv_cabac`` misses by 103 ps after the second attempt (``make synth-cabac`` with ``SYN_MOCK=1``). ``ntv_dpb`` misses. ``make synth-dpb SYN_QUICK=1`` on commit ``0a58263`` (scan with registered outputs) took about 100 minutes to synthesize on the loaded machine (661,608 cells of 76,520 um2, 30,764 of them flops, and two ``fakeram7_256x256`` macros for the table RAM) and entered floorplan repair with a worst slack of -8,401 ps and 24,673 failing endpoints, the worst at ``u_list.short_total`` behind the search of ``ntv_dpb_list``, which compared the 32 list candidates one after another. The run was stopped in repair, so there is no timing report. That search and the substitute search are now balanced trees (commit ``e545d0f``), and mapped alone with Yosys and ABC on the slow-corner libraries (no wires, no setup margin, not the flow) the table scan has 1,807 ps of logic with the middle level of its trees registered (3,634 ps with registered outputs only) and ``ntv_dpb_mark`` 2,478 ps. ``ntv_dpb_list`` with its tree searches still has 4,364 ps of logic mapped alone, and 364,160 of the mapped gates, because the sort key of every entry is formed and compared in the cycle of each pick, so the key search still needs a register stage (or registered keys) to meet 3,125 ps. Neither change has been through the flow. Before placement ``ntv_bectl`` has +65 ps, ``ntv_dbf`` +649 ps, ``ntv_mem`` +795 ps and ``ntv_host`` +1,006 ps on all paths (``make synth-<unit> SYN_QUICK=1``), and ``ntv_mbsyn`` with its one-port RAMs +234 ps (its part of ``make synth``, timed by ``make synth-parts-report``). ``ntv_refc`` has no flow figure (stopped after 60 minutes in ABC); mapped alone, ``ntv_refc_tags`` has 2.53 ns of logic to the block address. ``ntv_intra``, ``ntv_nal``, ``ntv_mvp``, ``ntv_inter`` and ``ntv_itq`` have no figure on the RTL with one-port RAMs, and the figures of ``ntv_cabac``, ``ntv_inter`` and ``ntv_itq`` predate the RAM tiling. See ``synthesis.rst``.
   * - About 64 macros
     - Met: 62 macros (``make macros``), down from 145. The line buffers of ``ntv_intra``, ``ntv_mvp`` and ``ntv_mbsyn`` and several staging buffers are one-port now, and small double buffers are flops.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - The CABAC context-init table is shared by the model and the ROM generator
     - ``dv/model/tables/cabac_init.txt`` feeds both the reference model and ``scripts/gen_cabac_rom.py``, so a wrong entry is not caught by ``test-cabac``. Only decoding against ffmpeg at the top level can catch it.
   * - Flop arrays over 4,096 bits
     - The tags and line state of ``ntv_refc`` (16 kbit) are flops, because every lookup compares all entries at once. ``ntv_mbsyn`` keeps per-column field and intra flags for MBAFF in 768 flops, and the ``ntv_dbf`` window and left-unit flops grew to 15,104 bits with MBAFF.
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
     - A TIMEOUT result waits until the front end finishes the job, and pictures decoded from the abandoned one in the meantime are decoded and then dropped from output. The ``damage.watchdog_*`` cases never have a later job of the context in flight at the fence, so "later started jobs end ABORTED" after a TIMEOUT is tested only by ``test-host`` and ``make damage-bus``.
   * - Fences and saved DPB tables
     - A fence now marks a context's saved DPB table invalid (found by reading). No test fences a context whose table is saved and then decodes without CLOSE and OPEN. ``dpb.fence_alloc`` compares context 0 by PIC order, POC, error count and results only, because a slow back end changes its slots.
   * - Ring length
     - ``ntv_bectl`` and ``test-bectl`` assume a ring length that is a multiple of 64 bytes. ``ntv_bectl`` does not round the length, while the ring writer rounds it down to whole 32-byte words.
   * - One pending SPS per context
     - A second SPS id received with other content while one is already pending replaces it.
   * - Slice end lookahead cost
     - The first slice of each DECODE waits until the lookahead has read past its data, and the bitstream is read twice through the parameter set read port. Neither cost is measured.
   * - Co-located motion
     - In sequences with frame_mbs_only_flag clear, every direct macroblock reads both entries of its page row (256 bytes of co-located motion instead of 128), frame pictures included. The first non-direct macroblock of a B slice waits for its early read if the pulse period is under about 100 cycles. A slot never written since OPEN can by chance hold the expected serial number (about 1 in 65,536 per macroblock), which gives wrong but bounded motion.
   * - Split co-located MBAFF pairs
     - A co-located pair whose top macroblock is a decoded field macroblock and whose bottom one was concealed is read by each macroblock's own field flag in ``ntv_mvp``, while the model decides per block row. Temporal direct and colZeroFlag can differ for such pairs, which arise only after concealment, and ``test-mvp`` keeps them out of RefPicList1[0].
   * - Direct macroblocks in ``ntv_refc``
     - Every 4x4 block of a direct macroblock is served as its own partition, also with direct_8x8_inference_flag set, which costs more windows than needed.
   * - One cache set for many references
     - When the sixteen bi-predicted 4x4 partitions of a macroblock all map to one set of ``ntv_refc``, only four references per set hold lines at once and the macroblock takes 251 to 257 cycles (``make test-refc``). In MBAFF frames a block read by field and by frame macroblocks can sit in the cache twice.
   * - Expected values computed in testbenches
     - ``test-inter`` computes implicit weights and the MBAFF field selection from H.264 8.4.2.1 and 8.4.2.3.1 in its own C++, ``test-refc`` checks MBAFF windows against its own model of the slot contents, and ``test-dbf`` retypes the edge and strength rules of the model's ``deblock_mbaff_mb`` in SystemVerilog (``dv/dbf/tb_dbf_ref.svh``), because the reference model has no separate function for them.
   * - Deblocking next to concealed MBAFF macroblocks
     - The model's ``deblock_mbaff_mb`` filters edges between a decoded and a concealed macroblock, which ``ntv_dbf`` skips as the design notes require. ``test-dbf`` applies the rule itself, so damaged MBAFF streams can differ from the model at the top level.
   * - Mixed MBAFF pairs
     - In a pair with a field top macroblock and a concealed bottom macroblock, ``ntv_dbf`` places the concealed macroblock over the even lines, and the odd lines 1 to 15 are never written and keep what the slot held. No committed stream reaches this case.
   * - MBAFF in ``ntv_mvp`` and ``ntv_mbsyn``
     - The field scale factors of ``ntv_mvp_scale`` (10 small multipliers, about 770 flops) and the MBAFF neighbour muxes in front of the prepared CABAC requests of ``ntv_mbsyn`` have not been synthesized. The intra-mode check of ``ntv_mbsyn`` runs after the residual, which costs cycles only on damaged streams. No directed case has an absMvdComp between 33 and 65.
   * - MBAFF worst case in ``ntv_dbf``
     - The bottom macroblock of the last field pair in a row writes its own pair, the left pair and the pair above, and takes up to 133 cycles at 70% memory readiness (``make test-dbf``).
   * - Sync pulse
     - The pulse stays a combinational AND of every stage's ready. Before placement it is 821 ps of logic and reaches 1,860 registers in ``ntv_bectl`` and 1,113 in ``ntv_dbf`` (``make synth-bectl``, ``make synth-dbf`` with ``SYN_QUICK=1``). The fanout into ``ntv_mvp``, ``ntv_inter``, ``ntv_itq`` and ``ntv_intra`` is not measured, and the path must be checked after placement.
   * - ``slice_num`` of unparsable headers
     - A slice header that cannot be parsed does not count in ``slice_num`` (``dpb.rst``), and ``ntv_dpb`` follows that rule. The reference model still counts it, so the next slice's number differs (``qcif_cavlc_ip.noise17`` of ``make damage``, picture 2) until the model is changed.
   * - Descriptor responses of a field pair
     - ``desc_wait`` is one flag per slot, and the descriptor response of a first field clears it even when the descriptor write of the second field is already outstanding, so the PIC entry of the pair could be written before that write has its response. It needs a first-field response slower than the whole second field (found by reading, not run).
   * - CABAC end of data, stream 171
     - In ``qcif_cabac_ipb.mixed22`` of ``make damage`` (picture 0, slice at 55) the model finds a read past the end of the data in the coded_block_pattern bins of macroblock 58 and drops it, while ``ntv_mbsyn`` keeps it. Not diagnosed.
   * - CABAC cost outside residual blocks
     - Requests are chained only within a syntax element, so a one-bin element costs 4 cycles. Intra 4x4 prediction modes take about 81 cycles per macroblock at QP 16, and a coded residual block has about 5 cycles of overhead.
   * - Streams of the performance figures
     - The 1080p streams use synthetic content only (ffmpeg test sources). x264 turns weighted prediction off for ``perf_1080_mbaff``.
   * - Field streams checked against the model only
     - ffmpeg pairs a field with MMCO 5 with the open first field and drops unpaired fields, so ``written_field_mmco5_second`` and ``written_unpaired_field`` are compared with the model only.
   * - ``written_cache_set`` and ``written_weight_b``
     - ffmpeg warns "too many slices" on both. Its output still equals the model's.
   * - Fenced slice records in ``ntv_mbsyn``
     - A fence could drop a slice record while ``ntv_nal`` was already sending that slice's data, and the data was then never taken, so the stream DMA stayed busy and the fence never completed. ``ntv_mbsyn`` now drains the data of a dropped slice record (assertion ``a_slice_data_taken``). The hang was seen only with the two-entry picture queue, so no test of the landed tree reaches the drain. A fence that cancels a slice after it starts and before its first data word arrives sends the bit reader to its flush state, which stops at a first word without taking it, so that slice's data can be left in the same way (found by reading, not run).
   * - One-port RAMs checked in simulation only
     - The line buffers of ``ntv_mbsyn``, ``ntv_intra`` and ``ntv_mvp``, the list table and co-located buffer of ``ntv_mvp``, the staging banks of ``ntv_mbsyn``, the POC offsets of ``ntv_nal``, the PCM, scaling and coefficient RAMs of ``ntv_intra`` and ``ntv_itq`` and the reconstruction banks of ``ntv_dbf`` rely on a read and a write never meeting. Each rule has a concurrent assertion that runs in the unit and top-level tests, and none is proved formally.
   * - Flops in place of macros
     - The residual and prediction banks and line flags of ``ntv_intra`` (13,568 bits), the coefficient stage of ``ntv_itq`` (1,024 bits), the reconstruction banks of ``ntv_dbf`` (6,144 bits), the weight side table of ``ntv_inter`` (1,024 bits) and the list word queue of ``ntv_mvp`` (16 words) are flops now. Their area has not been measured.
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
     - The ring writer's proof in ``make formal`` is bounded at 12 cycles.
   * - Mutant copies and the reference model
     - Mutant copies recompile the reference model, because the absolute path of the CABAC init table defeats ``ccache``.
   * - CI time
     - ``.ci/run`` passed in 1,457 s (about 24 minutes) on 8 cores, against the ten-minute aim: lint 21 s, then test 1,436 s, elab 765 s, mutants 920 s and formal 855 s side by side, while a 2-core run of ``.ci/run`` (pinned to two of the cores) and a ``make damage-bus`` run shared the machine (load average 9 to 20). On two cores (``taskset -c 6,7``, the same machine and load) lint took 68 s, formal 1,783 s, elab 2,642 s and mutants 2,905 s, and the test stage had not finished 63 minutes after the start, so the 2-core total is not known. ``make test`` now builds the reference model and the ``ntv_top`` testbench once and runs the top-level cases in three groups. The kept-hierarchy ``make elab`` costs more processor time than the flattened check did (see ``make elab`` limits).
