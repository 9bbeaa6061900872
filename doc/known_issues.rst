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
   * - B direct prediction (B_Skip, B_Direct_16x16, direct 8x8) and the co-located read
     - ``ntv_mvp`` gives such macroblocks no motion, so ``ntv_inter`` waits for windows that never come until the back end watchdog abandons the picture. A B stream with direct macroblocks therefore ends TIMEOUT. This is a hang that the watchdog bounds.
   * - Explicit and implicit weighted prediction in ``ntv_inter``
     - Only default (averaging) prediction is built. Weighted streams decode with wrong pixels.
   * - Field pictures (PAFF) and MBAFF in the back end and ``ntv_dpb``
     - ``ntv_dpb`` has no field lists, ``ntv_refc`` addresses references as frames without the chroma field offset, ``ntv_mvp`` lacks the field neighbour rules, and ``ntv_intra`` and ``ntv_dbf`` have no field macroblock pairs or mixed edges. ``ntv_mbsyn`` reports MBAFF slices as bad. The reference model has no MBAFF and no MMCO 5 in field pictures.
   * - Lookahead for a damaged slice that runs into the next slice
     - Design review case 13. The front end does not yet look ahead for the next slice header of the same picture, so a damaged CABAC slice that decodes past the start of the next slice loses that slice.
   * - Drain to a picture boundary
     - Clearing the global enable waits until no job is in flight, not only until the running jobs reach a picture boundary.
   * - ``make coverage``, ``make formal`` as CI targets, ``make pnr``
     - Not set up yet. The CABAC proofs run with ``make formal-cabac`` and the ring writer's bounded proof with ``make formal-mbsyn``, outside CI.

Failing test cases
------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - ``mbsyn-damaged_qcif_high_cabac_slices_cut``
     - ``ntv_mbsyn`` ends a CABAC slice that is cut short one macroblock earlier than the reference model, which checks for a read past the end only after each residual block and at end_of_slice_flag. The specification must say which macroblock fails when end_of_slice_flag itself reads past the end.
   * - ``dpb.damaged.s1``, ``dpb.damaged.s2``
     - The reference model counts macroblocks with error map values 2 and 3 in errmb and reports CONCEALED for them. ``interface.rst`` counts only concealed macroblocks, so the model is to change.
   * - ``dpb.damaged_sps.s1``, ``dpb.damaged_sps.s2``
     - As above, and the model applies a changed SPS before the next IDR picture, which H.264 7.4.1.2.1 forbids. The model also counts a data partition NAL unit as a bad slice where ``ntv_nal`` skips it; the specification does not say yet which is right.
   * - ``make test-top-long``: ``gray_crop_high``, ``qcif_high_8x8_cqm``, ``qcif_high_8x8_jvt``, ``qcif_high_cavlc_qp6``, ``qcif_main_slices``, ``qcif_main_wp_pyramid``
     - Explicit weighted prediction is not built in ``ntv_inter``.
   * - ``make test-top-long``: ``qcif_main_refs_b``, ``qcif_high_cabac_b_wp``, ``qcif_high_cabac_slices``
     - B direct macroblocks and implicit weights are not built.
   * - ``make test-top-long``: ``written_fields``, ``written_b_fields``, ``written_field_marking``
     - Field pictures are not built in ``ntv_dpb`` (the picture records say frame and the fields go to separate slots).
   * - Mutants M12, M14, M21 and M22 survive
     - Each needs a new test, listed with its reason in ``dv/mutants/known_survivors.txt``.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - 1: back end at most 150 cycles per macroblock on 1080p High CABAC B-pyramid streams
     - Not measured on the target streams, which need B direct modes and weighted prediction. Every top-level test prints the cycles per macroblock of each stage. On the QCIF CAVLC I and P stream (``make test-top``) the pulses come 94.5 cycles apart, and 139.4 with write responses delayed per AXI ID, with ``ntv_dbf`` the slowest stage (99.5 and 149.3), so ``ntv_dbf`` is the first stage to speed up.
   * - 2: CABAC at least 1.6 bins per cycle over residual syntax in intra slices at QP 16
     - The engine alone reaches 1.92 bins per cycle (``make test-cabac``, case ``cabac_qp16_s1``). No make target measures the stream-level figure yet. A hand run of the ``ntv_mbsyn`` testbench on four all-intra x264 pictures at QP 16 gave 1.73 (``mbsyn.rst``).
   * - Front end time per macroblock
     - In the same hand run, ``ntv_mbsyn`` needed 547 cycles per macroblock on the intra QP 16 stream, far over the 163-cycle budget. Residual decoding takes about 413 of them, and the other syntax elements are requested one bin at a time (about three cycles per bin) because the two-bin requests are not used yet.
   * - 3: AXI read bytes for prediction under 2.5 times the reference samples used
     - Measured at the unit level only (``make test-refc``): 1.12 (frame order) and 1.37 (field order) on a 1080p motion pattern.
   * - 4: 2,000 corrupted streams, every job retires, 99% of clean slices match ffmpeg
     - Not run. It needs concealment and the CABAC path at the top level.
   * - 320 MHz in ASAP7
     - First attempt, at the floorplan stage: ``ntv_mem``, ``ntv_host``, ``ntv_inter``, ``ntv_bectl`` and ``ntv_itq`` meet 3.125 ns; ``ntv_cabac`` misses by 122 ps on paths from its input ``window_count`` (``make synth-cabac``, see ``synthesis.rst``). The other units and the top have not been synthesized, and layout has not been run.
   * - RAM wrappers for synthesis
     - ``ntv_ram_sp`` and ``ntv_ram_1r1w`` are behavioural only, so the flow refuses every array over 4,096 bits and most units cannot be synthesized as they are. The mapping onto the platform's macros is not built. The shallow motion arrays of ``ntv_refc`` and ``ntv_dbf`` would need 28 macros each and should be flops, and the 65,536-bit CABAC context-init ROM needs splitting or a written exception.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason
   * - A slice that ``ntv_dpb`` drops after ``ntv_nal`` sent its data
     - The slice data has no slice record in front of it, so ``ntv_mbsyn`` would take it as the next slice's data. ``ntv_nal`` must not send data for a slice that ``ntv_dpb`` rejects, or the interface needs a discard. No test reaches this yet.
   * - The CABAC context-init table is shared by the model and the ROM generator
     - ``dv/model/tables/cabac_init.txt`` feeds both the reference model and ``scripts/gen_cabac_rom.py``, so a wrong entry is not caught by ``test-cabac``. Only decoding against ffmpeg at the top level can catch it.
   * - Flop arrays over 4,096 bits
     - The tags, pins and ages of ``ntv_refc`` (about 11 kbit) and the working DPB table of ``ntv_dpb`` (5,088 bits) are flops, because every lookup compares all entries at once. The saved per-context DPB tables are in ``ntv_ram_sp``.
   * - Modules over about 600 lines of logic
     - ``ntv_mbsyn_mbctl`` (1,103 lines), ``ntv_dpb`` (about 1,070), ``ntv_nal_ps``, ``ntv_nal_slice`` and ``ntv_nal_store`` (755 to 816).
   * - errmb of ``ntv_dbf``
     - ``ntv_dbf`` counts every macroblock whose error map value is not decoded in the errmb of ``ntv_picdone_if``, while the specification counts only concealed ones. ``ntv_dpb`` writes the descriptor and the PIC entry from its own count, so nothing visible is wrong yet.
   * - Unpaired field
     - A field whose second field never arrives writes only its own parity's lines and error-map rows; the other parity keeps what the slot held before.
   * - Rows of the error map in field pairs
     - A frame macroblock row maps to one field's row only, so the map cannot show that the other field's macroblock over the same area was concealed.
   * - Mutant timeouts
     - ``scripts/run_mutants.sh`` counts a test case that reports a failure as a kill. A case that a test script ends by its own wall-clock limit and reports as failed would also count; ``dv/host/run.sh`` has such a 300-second limit per case.
   * - Unusable parameter sets on ``ntv_fe_evt_if``
     - An unsupported tool is encoded as ``seq.usable`` 0 with a nonzero ``profile_idc``, not by a bit of its own.
   * - One pending SPS per context
     - A second SPS id received with other content while one is already pending replaces it.
   * - ``cabac_zero_word`` padding
     - Padding longer than 64 zero bits can reach ``ntv_mbsyn`` with the zeros still attached.
   * - CI time
     - ``.ci/run`` took 16 minutes on 8 cores, over the ten-minute aim: about 4 minutes of tests run in parallel, 6 minutes of mutants and the package installation. On 2 cores it will take several times longer.
   * - Repeated tables
     - The 8x8 zig-zag scan is written out in both ``ntv_nal_pkg`` and ``ntv_mbsyn_pkg``; it should move to ``ntv_pkg``.
   * - Testbench C++ at -O0
     - ``dv/intra``, ``dv/itq`` and ``dv/dbf`` compile the generated C++ at -O0 because -O1 took minutes to build. Each case still runs in about a second.
