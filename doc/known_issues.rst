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
   * - MBAFF in ``ntv_mbsyn``, ``ntv_mvp`` and ``ntv_dbf``
     - ``ntv_mbsyn`` reports MBAFF slices as bad, so every MBAFF picture is concealed. ``ntv_mvp`` has no field neighbour rules and reads the pairs of an MBAFF co-located frame as frame macroblocks. ``ntv_dbf`` does not place the rows of field macroblocks (line 2r + parity) and has no mixed edges. ``ntv_intra``, ``ntv_refc``, ``ntv_inter`` and the reference model handle MBAFF. ``ntv_dpb`` builds frame lists for MBAFF frames.
   * - Concealment of an unpaired field
     - The rule is in ``dpb.rst`` (Field pictures). Neither ``ntv_dpb`` nor the reference model applies it, and the back end has no field concealment, so the other parity keeps what the slot held before.
   * - A frame picture whose RefPicList1[0] was coded as two fields
     - ``ntv_mvp`` takes the co-located macroblock as intra, because the field-to-frame case of H.264 Table 8-8 is not built. The reference model lacks it too.
   * - MMCO 5 in a second field
     - Neither ``ntv_dpb`` nor the reference model handles it (the model counts the slice as bad).
   * - An intra prediction mode that needs a missing neighbour
     - The design notes (Errors and concealment) end the slice there, and the reference model does. ``ntv_mbsyn`` has no such check, and ``ntv_intra`` predicts from what it has.
   * - Abort of a running ``ntv_cabac`` request
     - A slice cancel (context fence or watchdog) while ``ntv_cabac`` runs a residual request leaves the engine running. The request can stall on ``coef_ready``, so that the next initialization is never accepted, or take bits of the next slice.
   * - Drain to a picture boundary
     - Clearing the global enable waits until no job is in flight, not only until the running jobs reach a picture boundary.
   * - ``make coverage``, ``make formal`` as CI targets, ``make pnr``
     - Not set up yet. The CABAC proofs run with ``make formal-cabac`` and the ring writer's bounded proof with ``make formal-mbsyn``, outside CI.
   * - Top-level cases for the bin ceiling and the front end watchdog
     - A legal macroblock reaches at most 46 bins times 384 coefficients (17,664 residual bins), below the 18,432 ceiling, so a stream that crosses it trips the level range check first. Only ``test-cabac`` reaches the ceiling. The front end watchdog has no top-level case.
   * - One 8x8 zig-zag table
     - The table is still written out in both ``ntv_nal_pkg`` and ``ntv_mbsyn_pkg``. Moving it into ``ntv_pkg`` clashes with the wildcard imports of ``ntv_nal_ps`` until the ``ntv_nal_pkg`` copy is removed in the same change.

Failing test cases
------------------

Every case id below is listed in ``dv/xfail.txt`` with its reason, so CI reports it apart from passes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Reason
   * - ``mbsyn-damaged_qcif_high_cabac_slices_cut``
     - ``mbsyn.rst`` (Cut CABAC slices) checks a read past the end on every bin. The reference model checks only after each residual block and at end_of_slice_flag.
   * - ``mbsyn-`` and ``top.long_`` cases of the MBAFF streams (``mbaff_*``, ``written_mbaff_*``, ``written_paff_mbaff*``)
     - MBAFF is not built in ``ntv_mbsyn``. Three ``mbsyn-`` cases fail earlier, because ``dv/mbsyn/make_vectors.py`` matches slice records by first_mb_in_slice, while an MBAFF record's ``first_mb`` counts macroblocks.
   * - ``dpb.damaged``, ``dpb.damaged_sps``, ``dpb.repeated_slice``, ``dpb.written_bad_refs``, ``dpb.written_gap_one_ref``
     - The reference model and ``dpb.rst`` differ on a repeated first_mb_in_slice (the model starts a new picture), on when the oldest reference is unmarked after a bad MMCO (the model does so once the DPB size is reached, ``ntv_dpb`` only when no slot is free), and on the slot of a gap frame once the sliding window has unmarked every decoded picture.
   * - ``top.long_written_bad_refs``, ``top.long_written_gap_one_ref``
     - These streams refer to missing pictures on purpose, so the job ends CONCEALED, while the long stream test expects clean streams.
   * - Eleven ``damage.*`` cases of ``test-damage``, ten of them CABAC
     - Pictures differ from the reference model: ``ntv_mbsyn`` does not end a slice at an intra mode that needs a missing neighbour (``damage.qcif_cabac_ipb.noise1`` picture 0 macroblock 88, ``damage.hd_single_slice`` macroblock 1), and the other cases were last diagnosed before the slice end lookahead and the slice verdict landed. The clean slices of every listed case but three still match ffmpeg. Each case is listed in ``dv/xfail.txt`` with what it showed.
   * - ``damage.buserr_col_read_*`` cases of ``make damage-bus``
     - No job ends BUS_ERROR after an error response to a co-located read, which ``ntv_mvp`` takes as an intra co-located block. Not diagnosed further. The other client cases of ``make damage-bus`` pass, except the two below.
   * - ``damage.buserr_desc_write_*`` cases of ``make damage-bus``
     - The assertion ``a_win_stable`` in ``ntv_inter_check`` fires: a valid reference window beat to ``ntv_inter`` is withdrawn before it is taken. It fires also without the fence fixes. The decoder still finishes and every picture matches. The cause is not found.
   * - ``top.long_written_fields``, ``top.long_written_b_fields``, ``top.long_written_field_marking``, ``top.long_written_paff_mixed``, ``top.long_written_field_mmco5``
     - Field pictures now pair in ``ntv_dpb``, but a field picture area is never written (the first mismatch of ``written_fields`` is picture 4, plane 0, x=32, y=57, got 0). Not diagnosed yet. ``written_field_mmco5`` also needs MMCO 5 in a second field.
   * - ``top.long_gray_crop_high``
     - Every PIC entry's slot descriptor differs from what the testbench expects (descriptor 176x128, chroma 0, structure 0). Not diagnosed, and the testbench's expectation for monochrome may be the side that is wrong.
   * - ``top.long_written_cabac_escape_beyond``
     - The stream is damaged on purpose, so its job ends CONCEALED, while the long stream test expects clean streams. ``test-top`` checks it as ``top.cabac_escape_beyond``.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Status
   * - 1: back end at most 150 cycles per macroblock on 1080p High CABAC B-pyramid streams
     - Met on every picture measured (``make perf``): I pictures 98.4 to 139.1, P pictures 87.8 to 128.7, and B pictures 87.8 to 88.2 on the first three B pictures of ``perf_1080_pan`` and ``perf_1080_objects``. The run was capped at 4,000,000 cycles, so the later pictures of those streams and the other two target streams were not measured on this tree.
   * - 2: CABAC at least 1.6 bins per cycle over residual syntax in intra slices at QP 16
     - Met: 1.70 bins per cycle at the ports of ``ntv_cabac`` on both pictures of the 1920x1088 intra QP 16 stream (``make perf``).
   * - The whole decoder at most 163 cycles per macroblock
     - Missed on the intra QP 16 stream: 203 cycles per macroblock over the stream (``make perf``), limited by the front end. On the measured pictures of the target-1 streams the front end keeps pace with the back end (about 88 cycles per macroblock), but no target-1 stream has been run to its end on this tree.
   * - 3: AXI read bytes for prediction under 2.5 times the reference samples used
     - Met on the pictures measured (``make perf``): 1.22 to 1.44 on P pictures and 1.36 to 1.57 on B pictures. The fade stream printed 2.67 over only 384 samples in an earlier run, because its P picture has one inter macroblock.
   * - 4: 2,000 corrupted streams, every job retires, 99% of clean slices match ffmpeg
     - Missed. ``make damage`` ran 291 of 2,000 streams before the slice end lookahead, the slice verdict and B direct prediction landed: 72 streams had a job that never retired, no write left its buffers, and 89.0% of the clean slices matched ffmpeg (98.2% on CAVLC, 76.0% on CABAC).
   * - 320 MHz in ASAP7
     - ``ntv_cabac`` misses by 103 ps after the second attempt (``make synth-cabac`` with ``SYN_MOCK=1``), on the path from input ``window`` to output ``consume``, which the 30% port delays hold to 1,250 ps. ``ntv_mvp`` meets timing with 36.6 ps of slack (``make synth-mvp SYN_MOCK=1``). ``make synth`` on the whole top has not reached timing (see ``synthesis.rst``).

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
     - The tags and line state of ``ntv_refc`` (16 kbit) and the working DPB table of ``ntv_dpb`` (32 x 171 = 5,472 bits) are flops, because every lookup compares all entries at once.
   * - Modules over about 600 lines of logic
     - ``ntv_dpb`` (1,160 lines), ``ntv_nal_ps``, ``ntv_nal_slice`` (775) and ``ntv_nal_store``, ``ntv_mbsyn_mbctl`` (about 700, mostly wiring) and ``ntv_mvp`` (about 620).
   * - Macro simulation models
     - The models in ``rtl/lib/sim`` assume that read data holds over writes and idle cycles. The Liberty views do not say what the macros do, so this must be checked against the real memories before tape-out.
   * - Unusable parameter sets on ``ntv_fe_evt_if``
     - An unsupported tool is encoded as ``seq.usable`` 0 with a nonzero ``profile_idc``, not by a bit of its own.
   * - Testbench C++ at -O0
     - ``dv/intra``, ``dv/itq`` and ``dv/dbf`` compile the generated C++ at -O0 because -O1 took minutes to build. Each case still runs in about a second.
   * - Back end flush in mid picture
     - A watchdog flush left the read pointer of the syntax ring in mid picture, and the next picture could then set it ahead of the write pointer, which fired ``a_no_overwrite`` in ``make perf`` on the 1080p B streams. ``ntv_bectl`` now takes a picture only when its offset is published. The fix is tested by ``test-bectl`` (case 6) only. No top-level case forces a flush in mid picture, the ``test-bectl`` front end model ignores ring space, and the ``formal-mbsyn`` harness models a reader that only moves forward. The 1080p failure did not recur on a hand run of ``perf_1080_pan``, with or without the fix.
   * - Picture queue
     - The picture queue is a direct handshake, not the two-entry queue of the design, so the front end cannot start picture N+1 until the back end is idle and the halves do not overlap across pictures.
   * - Back end watchdog
     - ``ntv_dpb`` ignores ``aborted`` on ``ntv_picdone_if``, so a picture abandoned by the back end watchdog ends its job CONCEALED or OK instead of TIMEOUT, its context is not reset, and the half-written picture is output and kept as a reference. No test forces the back end watchdog to fire at the top level, so this path is untested there.
   * - Ring length
     - ``ntv_bectl`` and ``test-bectl`` assume a ring length that is a multiple of 64 bytes. ``ntv_bectl`` does not round the length, while the ring writer rounds it down to whole 32-byte words.
   * - Picture state of ``ntv_dpb`` shared by all contexts
     - ``expected_mb``, ``pic_open`` and ``results_due`` are kept once, not per context. Correctness depends on a picture closing at its job's end and on at most one slice result being outstanding, which the fence now restores for the fenced context.
   * - Fence during slot allocation
     - The fence can move ``ntv_dpb`` from its allocation state to idle without a reject verdict. If ``ntv_nal`` waits for a verdict at that moment, it waits for ever. This was found by reading and has not been seen in a test.
   * - One pending SPS per context
     - A second SPS id received with other content while one is already pending replaces it.
   * - Equal POCs under damage
     - The bumping process has no tie rule for two pictures with the same POC, which only damaged streams produce. The output order then differs from the reference model.
   * - Slice end lookahead cost
     - The first slice of each DECODE waits until the lookahead has read past its data, and the bitstream is read twice through the parameter set read port. Neither cost is measured.
   * - Field lists with mixed marking
     - A frame with one short-term and one long-term field is sorted as short-term, so its long-term field is left out of the initial field list. The long-term index check of field MMCO 3 and 6 is applied as for frames.
   * - Co-located motion
     - A field picture reads 256 bytes of co-located motion per direct macroblock, twice what a frame picture reads. The first non-direct macroblock of a B slice waits for its early read if the pulse period is under about 100 cycles. A slot never written since OPEN can by chance hold the expected serial number (about 1 in 65,536 per macroblock), which gives wrong but bounded motion.
   * - Direct macroblocks in ``ntv_refc``
     - Every 4x4 block of a direct macroblock is served as its own partition, also with direct_8x8_inference_flag set, which costs more windows than needed.
   * - One cache set for many references
     - When the sixteen bi-predicted 4x4 partitions of a macroblock all map to one set of ``ntv_refc``, only four references per set hold lines at once and the macroblock takes 251 to 257 cycles (``make test-refc``). In MBAFF frames a block read by field and by frame macroblocks can sit in the cache twice.
   * - Expected values computed in testbenches
     - ``test-inter`` computes implicit weights and the MBAFF field selection from H.264 8.4.2.1 and 8.4.2.3.1 in its own C++, and ``test-refc`` checks MBAFF windows against its own model of the slot contents, because the reference model has no separate function for them. No MBAFF stream has run through the top level.
   * - Mixed MBAFF pairs
     - A pair with a field top macroblock and a concealed bottom macroblock is not bit-exact: ``ntv_intra`` gives the concealed macroblock the field top macroblock's last line as its line above, while the model reads frame line 15 of the pair, which nothing wrote. With constrained intra, the model's chroma DC needs every left sample, while ``ntv_intra`` and ffmpeg decide per 4x4 block row (H.264 8.3.4.1). No committed stream reaches either case.
   * - CABAC cost outside residual blocks
     - Requests are chained only within a syntax element, so a one-bin element costs 4 cycles. Intra 4x4 prediction modes take about 81 cycles per macroblock at QP 16, and a coded residual block has about 5 cycles of overhead.
   * - Streams of the performance figures
     - The 1080p streams use synthetic content only (ffmpeg test sources).
   * - ``written_cache_set`` and ``written_weight_b``
     - ffmpeg warns "too many slices" on both. Its output still equals the model's.
   * - CI time
     - ``.ci/run`` took about 33 minutes on 8 cores, against the ten-minute aim: lint 21 s, test 992 s, elab 237 s and mutants 651 s, while a performance run shared the machine. ``test-mbsyn`` is the longest test, because it runs every stream of ``dv/tests/cases`` (MBAFF ones included, which fail as listed). ``make elab`` still peaks at 8.3 GB. The CI time on a 2-core machine has not been measured.
