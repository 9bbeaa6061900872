Design review
=============

The plan was reviewed before design work, with only the requirements and the plan as input. Concrete cases were worked through it, and only faults that could be shown with a failing case were kept. A second reading of the plan added four more cases. Each case below changed the plan, except where the last column says otherwise. The last column names the test or run that covers the case, or says that it is not yet covered and why.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A large single-slice picture is damaged early. The front end skips hundreds of kilobytes to the next start code while the back end waits for records, a watchdog that counts every idle cycle fires, and the job ends TIMEOUT with the context reset, losing its parameter sets and DPB.
     - high
     - The back end watchdog counts only while a stage holds a macroblock whose inputs are all present. The front end watchdog counts only cycles with input bytes and ring space. Start-code search covers 32 bytes per cycle while skipping.
     - ``test-bectl`` fires the watchdog exactly once on a stalled stage and not during a 70,000-cycle front end pause. At the top level, ``test-damage`` case ``damage.hd_single_slice`` flips bits near the start of a 1280x720 single-slice CABAC picture: the job ends CONCEALED, never TIMEOUT, and the next picture matches ffmpeg.
   * - 2
     - OPEN with slots=4 on a stream whose DPB needs four or more frames. Every slot waits for output, bumping waits for a slot, and the front end waits for ever. The forced unmark found nothing when every slot held a long-term reference.
     - high
     - An SPS is usable only if max_num_ref_frames + 2 does not exceed the slots. Bumping uses min(dpb_size, slots - 2) frames. The forced unmark takes the oldest long-term reference when no short-term one exists.
     - ``test-top`` cases ``top.few_slots`` (four slots, below the stream's DPB size, every picture output) and ``top.ref_slots`` (five slots, below max_num_ref_frames + 2, the DECODE ends UNSUPPORTED and outputs nothing), and the reference model's slot-limit cases in ``test-model``. A stream that fills the DPB with long-term references has no top-level case yet.
   * - 3
     - A DECERR on job 78 while the back end decodes job 77's picture of the same context and job 78's next picture is queued. Clearing the context at once let the next IDR reuse a slot still being written and overwrite unread ring records.
     - high
     - A context reset is a fence: both halves stop the context, its queued and in-flight pictures are dropped without writes, later started jobs end ABORTED (also after TIMEOUT), every transaction of the context completes, and only then is its state cleared and its next command dispatched.
     - ``test-host`` (``host.bus_error``, ``host.bus_error_late``) runs the fence with error responses and ends later jobs ABORTED, and ``test-bectl`` resets a context in mid-picture. ``make damage-bus`` runs SLVERR and DECERR on every memory client of one of three decoding contexts with its back end one picture behind. Those cases fail, listed as known issues (``damage.buserr_*``).
   * - 4
     - A B_8x8 macroblock whose eight bi-predicted windows map to one cache set. Lines were pinned until consumed one step later, and the fill had to finish before the pulse, so the back end hung.
     - high
     - ``ntv_refc`` never gates the pulse. Lines are allocated in window order and released in the same order, both windows of one partition fit in any set, and an overflowing macroblock is served in passes within its own step.
     - ``test-refc`` (the ``oneset`` cases) serves sixteen bi-predicted 4x4 partitions that all map to one set, and ``make test-top-long`` decodes ``written_cache_set``, a written stream whose B_8x8 macroblocks put all 32 windows on one block phase.
   * - 5
     - Reset in mid-traffic with reads and writes outstanding. RREADY and BREADY were always high, so responses were accepted in reset, and after reset a stale burst answered a new read.
     - high
     - No port accepts a transfer during reset. Clearing the global enable drains the block and an idle bit reports nothing outstanding. ``rst_n`` may be asserted only while idle or with the interconnect's reset.
     - ``test-host`` (``host.drain``, ``host.reset_mid``) and ``test-mem``: reset after a drain, reset together with the memory model's reset, and an access in the first cycle after reset.
   * - 6
     - A B_Skip macroblock whose co-located block used refIdxCol=1 with a zero vector. The motion store held only the referenced picture's serial number, so colZeroFlag could not be computed, and MBAFF co-located pictures lacked the field decoding flag.
     - high
     - The motion store keeps, per 8x8 block, the list used and refIdxCol, and per macroblock the intra and field decoding flags.
     - ``test-mvp`` against the reference model, and ``test-top`` cases ``top.cavlc_direct_spatial``, ``top.cavlc_direct_temporal``, ``top.cabac_direct_spatial`` and ``top.cabac_direct_temporal``, compared per macroblock with the model and per picture with ffmpeg. The ``mbaff`` cases of ``test-mvp`` take MBAFF frames with pairs of both kinds, and field pairs, as co-located pictures.
   * - 7
     - A non-reference B picture is output at once. Its PIC entry went out on another AXI ID and completed before the picture's last pixel writes, so the display read the previous picture.
     - high
     - A PIC entry is written only after every write of its picture has its response, and a completion entry becomes visible only after its own write response.
     - ``test-top`` case ``top.bdelay``: write responses delayed per AXI ID, each slot compared with ffmpeg when its PIC entry becomes visible.
   * - 8
     - PPS 0 is re-sent with other scaling matrices while the earlier picture is still in the back end. Nothing carried the matrices to the back end, and reading the store from the back end would race with the rewrite.
     - high
     - Slice records carry the resolved matrices and every parameter-set field the back end uses. The back end never reads the store, and writing a parameter set invalidates the on-chip copy of that id.
     - ``test-recon`` (``concat_cqm_chroma``) for the model and ``test-top-long`` (``top.long_concat_cqm_chroma``) for the design.
   * - 9
     - Intra residual at QP 16 with many levels of magnitude 1. Each sign is a lone bypass bin between context-coded bins, so a two-bin engine with a separate bypass path reaches only about 1.55 bins per cycle.
     - high
     - One cycle carries a context-coded bin together with the bypass bins that follow it, and bypass runs are decoded several per cycle.
     - ``test-cabac`` case ``cabac_qp16_s1``: 1.92 bins per cycle at the unit level. ``make perf-mbsyn``: 1.94 on a QCIF intra QP 16 stream. ``make perf``: 1.70 at the ports of ``ntv_cabac`` on the 1920x1088 intra QP 16 stream at the top level.
   * - 10
     - With parity-split blocks and no reuse between windows, every partition below 16x16 exceeds 2.5 times the samples used.
     - high
     - Blocks are frame-ordered when frame_mbs_only_flag is set. Each macroblock fetches the union of its windows per reference, and unpinned lines stay resident.
     - ``test-refc`` at the unit level: 0.96 times (frame order), 1.40 times (parity-split blocks) and 1.12 times (field pictures) on a 1080p motion pattern. ``make perf``: 1.22 to 1.44 times on P pictures and 1.36 to 1.57 times on B pictures of the target streams.
   * - 11
     - The co-located read was issued and consumed within the ``ntv_mvp`` step, and reference prefetch covered only two steps, less than the memory latency.
     - medium
     - ``ntv_refc`` takes motion three steps before ``ntv_inter`` and issues requests independently of the pulse. Co-located motion is fetched at least two macroblocks ahead.
     - ``test-mvp`` runs direct macroblocks at a pulse period of 100 and 150 cycles with 120 to 128 cycles of read latency and sees no wait for co-located data. ``make perf`` at 120 cycles of read latency with random backpressure: 87.8 to 88.2 cycles per macroblock on the first three B pictures of two target streams.
   * - 12
     - The two-bin loop named its contexts through ``ntv_mbsyn`` and the 1,024-entry RAM, estimated at 3.3 to 3.5 ns against the 3.125 ns cycle.
     - medium
     - The three probability options are prepared one cycle ahead into registers from a flop cache of the active syntax group, so the RAM and index arithmetic stay outside the loop.
     - ``formal-cabac`` proves the two-bin step equal to two single-bin steps. Synthesis timing is in ``synthesis.rst``.
   * - 13
     - A damaged CABAC slice decodes legal but wrong macroblocks past the start of the next, undamaged slice. Its records are already committed, so the next slice is either rejected or would need the pipeline to go backwards.
     - high
     - The front end looks ahead in the DECODE buffer for the next slice header of the same picture and passes its first macroblock in the slice record (``end_mb``). ``ntv_mbsyn`` ends the current slice there and counts it as bad if it tries to continue.
     - ``test-nal`` checks ``end_mb`` against the rule on each of its streams (every stream in ``test-nal-long``), ``test-mbsyn`` has end_mb cases, and the damaged streams of ``test-damage`` reach it. ``test-damage`` case ``damage.cabac_overrun`` flips a bit where the model shows a CABAC slice running into the next one, and the next slice matches ffmpeg.
   * - 14
     - A damaged repeat of the active SPS (chroma_format_idc 4:2:2, or another width) replaces the good copy, so every undamaged slice is bad until the next repeat, or new pictures read references with the wrong layout.
     - high
     - ``ntv_nal`` keeps the active SPS for the whole coded video sequence. A received SPS with the active id and other content is kept separately and takes effect only at an IDR picture that activates it.
     - ``test-nal`` (damaged SPS repeat with another frame size after the second slice). The reference model follows the same rule.
   * - 15
     - max_num_ref_frames=1 and three slots. A frame_num gap entry points at slot 2 while the sliding window unmarks the picture in slot 2. Three non-reference pictures predict from the gap entry, and the third is allocated slot 2, so it reads its own new pixels.
     - high
     - A slot counts as referenced while any DPB entry marked as reference points at it, a non-existing frame included. Substitutes are chosen before the current picture's slot is allocated and are excluded from that allocation.
     - ``test-dpb`` cases ``written_gap_one_ref`` and ``written_gap_nonref`` (one reference frame, three slots, a gap entry followed by three non-reference pictures that predict from it), and ``test-damage`` case ``damage.written_gap_nonref`` at the top level. The slot-rule assertion in ``ntv_dpb_check`` checks every allocation in every test.
   * - 16
     - An all-intra stream with eight slices per picture loses slice 3. Its macroblocks are concealed and the strong filter at its edges changes rows of slices 2 and 4, which are undamaged but then miss ffmpeg, giving 2.5% misses where target 4 allows 1%.
     - high
     - ``ntv_dbf`` does not filter an edge between a decoded macroblock and a concealed one, and the reference model follows the same rule.
     - ``test-dbf`` at the unit level (random concealed macroblocks), and ``test-damage`` case ``damage.i_slices8_drop`` at the top level: an all-intra stream with eight slices per picture loses one slice and the other slices match ffmpeg.

Faults found during implementation
----------------------------------

These faults were found by tests and by reading after the review. Each had a failing case and was fixed in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 40 8 28 24

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A context fence while the slice lookahead of that context runs. The fence holds the lookahead's flush high for many cycles, each cycle sent it back into its drain state, so ``ntv_nal`` never reported the fence done and every context stopped.
     - high
     - The lookahead enters its drain state only from a running or finished scan.
     - ``make damage-bus`` cases ``damage.buserr_col_read_*`` (error response to a co-located read).
   * - The first field of a pair is reported reconstructed while the second field is still in the back end. Both share a slot and serial number, so the PIC entry went out before the second field was written and the slot could be freed early.
     - high
     - A per-slot flag holds the pair until its second field is reconstructed.
     - ``test-top-long`` streams ``written_fields``, ``written_b_fields`` and ``written_field_marking``, and the assertion ``a_pair_wait_recon``.
   * - A non-reference picture after a frame_num gap saw a second gap, whose sliding window unmarked the gap frame and released the slot it substitutes (finding 15 in another form).
     - high
     - PrevRefFrameNum becomes the last non-existing frame's frame_num after a gap.
     - ``test-dpb`` and ``test-damage`` cases ``written_gap_nonref``.
   * - A picture abandoned by the back end watchdog ended its job CONCEALED or OK, was output and kept as a reference, and its context was not reset.
     - high
     - The job ends TIMEOUT and its context is fenced. No PIC entry of the context is written until the fence.
     - ``test-damage`` cases ``damage.watchdog_itq`` and ``damage.watchdog_inter`` (a testbench hook holds one stage's ready low).
   * - A fence while a new picture waits for a slot. The fenced slice event was taken as a job end, so ``ntv_nal`` never got a verdict.
     - high
     - A fenced slice event is rejected ahead of everything else.
     - ``test-dpb`` case ``fence_alloc``.
   * - A fence on a context whose DPB table is saved in RAM left that table marked valid, so its next job loaded stale pictures (found by reading).
     - high
     - The fence marks the saved table invalid.
     - No direct test.
   * - A slice cancel while ``ntv_cabac`` runs a residual request. The engine ran on, could stall on the coefficient queue or take bits of the next slice.
     - high
     - ``ntv_cabac_if`` carries a cancel that drops the request, the queue and any pending response.
     - ``test-cabac`` cases ``cabac_abort_*``.
   * - An MBAFF top macroblock that is skipped was committed with the inferred field flag while its bottom macroblock then read a flag of 1.
     - high
     - The skipped top macroblock is held until its bottom macroblock decodes.
     - ``test-mbsyn`` stream ``mbaff_cavlc_b_spatial`` and the CABAC MBAFF streams, and the assertion ``a_release_first``.
   * - A CAVLC skip run that covers a top macroblock left the bottom macroblock's upper neighbour unread, so its nC was wrong.
     - high
     - A bottom macroblock reads the bottom edge of the pair above again.
     - ``test-mbsyn`` stream ``mbaff_cavlc_b_spatial``.
   * - absMvdComp saturated at 33 lost the top context once halved for a field macroblock (9.3.3.1.1.7).
     - medium
     - absMvdComp saturates at 66.
     - The CABAC MBAFF streams of ``test-mbsyn``. No directed case.
   * - Field pictures were deblocked with frame rules: bS 4 on horizontal macroblock edges, a vertical limit of 4, and references compared by serial number only, so both fields of a frame counted as one picture.
     - medium
     - Field rules of 8.7.2.1, and references compared by serial number and parity.
     - The field cases of ``test-dbf`` and ``test-top-long`` stream ``written_paff_mixed``.
   * - An MBAFF frame macroblock beside a field pair, with constrained intra prediction. The corner sample of its 8x8 block 2 comes from the bottom field macroblock alone, but ``ntv_intra`` required both left macroblocks to be intra, so the corner was marked unavailable and the prediction differed.
     - medium
     - The corner has its own availability flag, taken from the macroblock that supplies it.
     - ``test-intra`` cases ``intra_mbaff_corner_s16`` and ``intra_mbaff_corner_s18``.
   * - A flush three cycles after an MBAFF top macroblock starts its neighbour read in ``ntv_mvp``. The read ran on into the next picture, whose first macroblock left its fetch state early with wrong neighbours. With a one-port line buffer the stale read could also meet a write.
     - low
     - A flush or a picture start clears the neighbour reader.
     - ``test-mvp`` flush and reset cases, and the assertion ``a_line_one_port``.
   * - Pictures with eight short slices. A pulse fell inside a slice record, so the lookup reads of two steps went ahead of its 32 list words and the five-place list word queue of ``ntv_mvp`` overflowed. The lost words left stale reference facts in the one-port list table.
     - high
     - The queue holds 16 words, twice the eight lookup reads that can meet one slice record.
     - ``test-damage`` cases ``damage.clean_qcif_cavlc_i_slices8`` and ``damage.i_slices8_drop``, and the assertions ``a_list_queue_room`` and ``a_list_read_current``.
   * - An SLVERR on a ring write fences a context while ``ntv_nal`` already sends a slice's data and ``ntv_mbsyn`` has not yet taken the slice record. The record was dropped with the fence, its data was never taken, the stream DMA stayed busy and the fence never completed.
     - high
     - ``ntv_mbsyn`` drains the data of a slice record that a fence drops.
     - ``make damage-bus`` case ``damage.buserr_ring_write_slverr`` with the two-entry picture queue, and the assertion ``a_slice_data_taken``.
   * - The registered sync pulse with one flop per stage. Synthesis merged the five stage copies into one flop, because the ``keep`` attribute on a variable does not reach its flop through ``read_slang``, so one net would again have carried the pulse into every stage.
     - medium
     - Each copy is gated with its own output, so no two copies have the same logic.
     - ``make synth-bectl SYN_QUICK=1`` reports a separate flop behind each ``sync.*_pulse`` port, and the assertion ``a_pulse_copies`` holds the copies equal in ``test-bectl`` and the top-level tests.
   * - The step control at the ports of ``ntv_mvp`` and ``ntv_dbf``. Both units read the control of their step from the ``step_ctrl`` port straight into their deep logic (the neighbour and spatial direct logic of ``ntv_mvp``, the gather and filter threshold of ``ntv_dbf``), so a path ran from a register of ``ntv_bectl`` across the unit boundary and through the whole neighbour or filter cone in one cycle. ``ntv_mvp`` missed 3.125 ns by 734 ps and ``ntv_dbf`` by 124 ps with the 30 % port delay.
     - medium
     - Each unit loads its own copy of its step's control from ``step_ctrl`` of the step before on its pulse, which holds the same value from the next cycle on, and ``ntv_mvp`` keeps its own copy of the picture record from ``pic_start``. No cycle is added.
     - The assertions ``a_ctrl_copy`` (both units) and ``a_pic_copy`` (``ntv_mvp``) in ``test-mvp``, ``test-dbf`` and the top-level tests, and ``make synth-mvp`` and ``make synth-dbf`` with ``SYN_QUICK=1`` (``synthesis.rst``).
   * - A job whose bad slice left no macroblock concealed ended OK, where the interface gives CONCEALED.
     - low
     - A bad slice makes the job CONCEALED.
     - ``test-damage`` case ``damage.cabac_overrun``.
   * - A NAL unit whose header byte arrives in its own stream item, with the next item held back by the stream DMA. The first Exp-Golomb field of the header (first_mb_in_slice, or profile_idc's neighbours in a parameter set) was read from an empty bit window, found no set bit and was taken as a bad code, so a clean slice or parameter set was rejected. Seen after a damaged slice of ``make damage`` (``qcif_cavlc_ip.noise11``, the slice at macroblock 66 of picture 3), and possible on any clean stream under memory latency.
     - high
     - An Exp-Golomb code without a set bit in its first 32 bits is bad only once 32 bits or the end of the NAL unit are in the window. Until then the read waits.
     - ``test-nal`` case ``nal.header_gap``, whose stream beats end after every NAL header byte and stall for 40 cycles, and ``make damage``.
   * - An I_PCM macroblock whose pcm_alignment_zero_bit is 1 in damaged data (``damage.written_paff_mixed.mixed2`` of the interlaced damage run, macroblock 19 of the picture with POC 12). ``ntv_mbsyn`` skipped the alignment bits without looking at them, committed the macroblock and ran on, so the ring, the DONE entry and three pictures differed from the model, which ends the slice there.
     - medium
     - The macroblock layer checks the bits up to the byte boundary, zeros before I_PCM samples and ones (cabac_alignment_one_bit) at the start of CABAC slice data, and ends the slice on any other value.
     - ``dv/damage/run.sh`` with ``--interlaced 34 --start 16`` on the landed tree, where that stream equals the model in all six pictures, and ``make damage``.
   * - A damaged CABAC slice decodes mvd_l0 = 30,125 (a UEG3 code with a long suffix). The CAVLC path ends the slice on an mvd out of range, but the CABAC path had no range check, so the macroblock was committed and the slice ran on (``qcif_cabac_pyramid_wp.noise17`` of ``make damage``, picture with POC 14, macroblock 43).
     - medium
     - The CABAC path checks the mvd range when the mvd element ends, and the slice ends there. The magnitude saturates at 65,535 so that a suffix of order 15 cannot wrap into the range. The range is that of H.264 7.4.5.1 (-32,768 to 32,767 quarter samples in both components), in which 30,125 lies, so that slice no longer ends at macroblock 43.
     - ``test-mbsyn`` cases ``mbsyn-directed_mvd_wrap-s1`` and ``-s3`` (a written CABAC stream with an mvd magnitude of 65,536). ``make test-damage`` case ``damage.cabac_mvd_range`` still holds the stream and must equal the model.
   * - An MBAFF pair with a decoded field top macroblock and a concealed bottom one, as a slice that fails at its bottom macroblock leaves it. ``ntv_dbf`` took the kind of each macroblock from its own ``field`` bit and made every concealed macroblock a frame macroblock, so the concealed macroblock was placed over lines 16 to 31 and replaced the even lines of the top field macroblock there, while the odd lines 1 to 15 were written from stale window samples. A concealed top macroblock over a decoded field bottom one failed the same way.
     - high
     - The top macroblock decides the kind of its pair for both macroblocks, and a concealed top macroblock makes a frame pair (pixel path page, Pair kind).
     - ``test-dbf`` cases ``dbf_mbaff_conceal_s14`` and ``dbf_mbaff_conceal_s15``, which draw every mix of decoded and concealed macroblocks in a pair and check that every line of every pair is written with its expected value. At the top, ``make test-damage`` cases ``damage.mbaff_split_field_top`` and ``damage.mbaff_split_colocated`` equal the reference model, which places such a pair by the same rule.
   * - A co-located MBAFF pair with a decoded field top macroblock and a concealed bottom one. ``ntv_mvp`` chose the co-located case by the field flag of the current macroblock's own position, so the two positions of one pair were read as different kinds, and temporal direct and colZeroFlag did not follow one flag per pair (found by reading).
     - medium
     - Both positions take the field decoding flag of the top macroblock (back end page, Direct prediction).
     - ``test-mvp`` cases ``mvp-split-seed56``, ``mvp-split-seed57`` and ``mvp-split-seed61``, against the model, which follows the same rule.
   * - A completion entry write gets SLVERR while PIC entries are in flight. The writer pulsed ``pic_done`` only for good responses, so after the fatal error ``ntv_dpb`` waited for ever on the PIC entries in flight, the jobs never finished and STATUS.IDLE never rose.
     - high
     - Every response of a PIC entry pulses ``pic_done``, good or not, because the block is fatal and drops the entry anyway.
     - ``test-host`` case ``host.fatal_cpl``, whose front end model now finishes a job only after the ``pic_done`` of its PIC entries, and the top-level case ``top.fatal_cpl``.
   * - A command entry read gets SLVERR while the read of the next entry is outstanding. The next entry came back good and moved CMD_HEAD past the failing entry, where the interface keeps CMD_HEAD on it.
     - medium
     - After a failed entry no later entry moves CMD_HEAD until the ring is set up again.
     - ``test-host`` case ``host.fatal_cmd`` with a good entry queued behind the failing one, and the top-level case ``top.fatal_cmd``.
   * - A context fence cancels a slice after the slice has started and before its first data word arrives. The bit reader went to its flush state, which stopped at a word with ``first`` without taking it, so the slice's data was never taken, the stream DMA stayed busy and the fence never completed.
     - high
     - The bit reader notes whether it has taken the slice's first word. Until it has, the flush takes a word with ``first`` as well, and it always takes the slice's words up to the one with ``last``.
     - ``test-mbsyn`` cases ``mbsyn-fence-first-qcif_main_slices`` and ``mbsyn-fence-first-qcif_high_cabac_slices``, and the assertions ``a_flush_takes_first`` and ``a_flush_stops_next``.
   * - An MBAFF pair with a decoded field top macroblock and a concealed bottom one, read by intra macroblocks of the pair to the right and the pair below. ``ntv_dbf`` places the concealed macroblock in the odd lines, but ``ntv_intra`` kept it at frame lines 16 to 31 for its neighbours, so its left registers held stale samples at the odd lines 1 to 15 and its line buffer took row 14 of the concealed macroblock as line 30. Under a concealed top macroblock a decoded field bottom one was kept in the odd lines and line 30 came from the top macroblock. The predictions to the right and below differed from the picture before deblocking.
     - medium
     - The bottom macroblock is kept in the left registers and the line buffer by the kind of its pair, which the top macroblock decides (pixel path page, ``ntv_intra``, Neighbors).
     - ``test-intra`` cases ``intra_mbaff_pair_kind_s19`` and ``intra_mbaff_pair_kind_s20``, which conceal each macroblock of an MBAFF frame on its own, draw every mix of the Pair kind table with intra macroblocks to the right and below that read it, and take the expected neighbours from a picture that the testbench places by the pair kind.
   * - An SLVERR or DECERR on a stream DMA read of a context while ``ntv_nal`` already offers a job event of another context, or of a later job of the same context whose stream is being read. ``ntv_dpb`` took no job event of any context during a fence, and the fence waited for the stream DMA of the fenced context, which waited for ``ntv_nal``. With the two-entry picture queue the fence never completed. Holding back only the fenced context's events still hung both cases through the later job of that context.
     - high
     - A fence drops the job events of its own context, with ``dpb_done`` held low in the cycle of a dropped JOB_START, and takes those of other contexts once the fenced context's open picture and slice result are dropped, also while ``dpb_done`` is high. A job that starts in the cycle of ``dpb_done`` stays active even when it reuses the number of a job of the reset context. ``ntv_nal`` clears the parameter sets of an OPEN or CLOSE taken during another context's fence ahead of the fence clear.
     - ``make damage-bus`` cases ``damage.buserr_dma_read_slverr`` and ``damage.buserr_dma_read_decerr``, which hung with the two-entry picture queue before this rule and pass with it (22 of 22 cases of ``make damage-bus``). ``test-dpb`` cases ``fence`` and ``fence_alloc``, and the assertions ``a_fence_own_jobs_dropped`` and ``a_fence_other_jobs_taken``.
   * - A picture of a job is allocated in the cycle in which the back end reports an earlier picture of the same job, or a PIC entry of the job is queued in the cycle in which another one is written. The decrement overwrote the increment, so the job's result could go out before its last picture was reconstructed or output. A bad slice event and a bad slice result of one job in the same cycle counted once (found by reading).
     - high
     - ``ntv_dpb_jobs`` adds both sides of each count in one sum.
     - ``test-dpb`` and ``test-damage`` run the new counts. No case forces the collision.
   * - A marking releases a slot in the cycle in which an earlier release of the same context ends. The end cleared the new release too, so the slot could be allocated while the picture that released it was still in the back end (found by reading).
     - medium
     - The end of a release is applied before the releases of the same cycle.
     - The slot-rule assertion checks the release flag at every allocation. No case forces the collision.
   * - A conceal run inside a field picture named parity frame, so it copied the top field of its reference. In the top second field of a bottom-first pair that conceals from its own first field, the top field was not decoded yet.
     - medium
     - A concealed macroblock of a field picture copies the field of its own parity of the reference where that field is decoded, and the other field where it is not.
     - ``test-dpb`` case ``field_conceal`` and ``test-damage`` case ``damage.field_conceal_bottom``, against the model, which follows the same rule.
   * - ``ntv_dpb_list`` compared its 32 list candidates one after another in one cycle, and ``make synth-dpb SYN_QUICK=1`` entered floorplan repair with -8,401 ps at the end of that search. The table scan, with registered outputs only, had 3,634 ps of logic mapped alone.
     - high
     - The list searches are balanced trees, and the table scan registers the middle level of its trees as well. ``ntv_dpb_list`` then registers the sort key of every entry before a pass and ranks one candidate per cycle through a three-stage pipeline that shares one set of comparators, and its modifications run through a four-stage pipeline.
     - ``test-dpb`` (the same lists as before). Mapped alone (``make synth-map-ntv_dpb_list``), ``ntv_dpb_list`` has 72,587 cells and 2,420 ps on its longest path, but ``make synth-dpb SYN_QUICK=1`` on the new RTL has not finished, so the unit is not yet shown to meet 3,125 ps (listed in the known issues).
   * - The descriptor write of a first field is still waiting for its response when the descriptor write of the second field goes out. ``desc_wait`` was one flag per slot, so the first response cleared it and the PIC entry of the pair could be written before the second descriptor had its response (found by reading).
     - high
     - Each slot counts its descriptor writes in flight, at most one per field, and waits while the count is not zero. A write and a response of the same slot in one cycle leave the count as it is.
     - ``test-dpb`` case ``fields_desc_slow``, whose memory model holds every descriptor response 2,000 cycles and that of a whole pair 30,000 cycles and reports a PIC entry written while its slot has a descriptor write without a response, and the assertions ``a_desc_count_room`` and ``a_desc_count_write``. The case fails on the RTL before the fix, with PIC entries of two pairs written early.
   * - A field list in which the short-term frames hold fewer fields than the position of a long-term frame in the frame list, for example one short-term frame with one short-term field followed by a long-term frame. The parity split took long-term frames only below the count of fields it had already placed, so those long-term fields were left out of the list (found by reading).
     - medium
     - The long-term part of the split takes every frame of the long-term pass.
     - ``test-dpb`` runs the change on its field cases, which give the same lists as before. No case has that mix of marking yet.
   * - A CABAC slice whose data is shorter than nine bits, or starts with the offset 510 or 511, while its first mb_skip_flag or mb_type request waits for ``ntv_cabac`` to finish the init (eight streams of ``make damage``, among them ``qcif_cabac_pyramid_wp.mixed152``). The engine set ``err`` at its init, and the sequencer of ``ntv_mbsyn`` dropped the waiting request on ``err``, in the cycle in which the macroblock layer raised ``cancel``. The request protocol did not allow a request to be withdrawn, and the drop came from ``err`` and not from the cancel.
     - low
     - The sequencer keeps a request offered when ``err`` comes and drops it only after a cycle with ``cancel`` high. The request protocol of ``ntv_cabac`` now says that cancel is the only way to withdraw an init or a request, and that every field is held until then.
     - ``make test-damage`` cases ``damage.cabac_init_error``, which holds that stream as a file (it fails on another difference, see the known issues), and ``damage.cabac_init_error_run``, which makes it with ``damage.py``, ``test-mbsyn`` cases ``mbsyn-damaged_qcif_main_cabac_ip_start`` and ``mbsyn-damaged_qcif_high_cabac_b_wp_start``, and the assertions ``a_cabac_req_hold`` and ``a_cabac_init_hold``.
   * - A non-reference frame follows a frame_num gap while an unpaired field waits for output and the DPB is full (``written_paff_mixed`` damaged by noise, seed 1). ``ntv_dpb`` added the gap frames with the sliding window only and never bumped, so the frame was output ahead of the field, against H.264 C.4.2.
     - medium
     - The gap walk runs the sliding window, bumping while the DPB is full and the add for each gap frame, with a bounded skip (see Frame number gaps in the picture manager notes).
     - ``test-dpb`` cases ``gap_bump_unpaired`` and ``gap_bump_long``, ``make test-damage`` case ``damage.paff_gap_bumping``.
   * - A gap that passes frame_num 0 (``qcif_cavlc_implicit`` damaged, seed 82): the sliding window of the gap frames ranked real frames by FrameNumWrap relative to the current frame_num, so other references were kept and the gap frames and the conceal run pointed at another picture than the model's.
     - medium
     - The sliding window of each gap frame counts FrameNumWrap from that gap frame's own frame_num, as the gap walk now does (see Frame number gaps in the picture manager notes).
     - ``make test-damage`` case ``damage.gap_frame_num_backward``.
   * - A bad slice with a cleared header ends a job and so ends the picture of a damaged non-reference access unit (``qcif_cabac_pyramid_wp`` damaged, seed 80). Bumping took the DPB size from that slice event, which read 0, so two pictures were output early.
     - medium
     - The DPB size comes from the SPS of the picture being stored.
     - ``test-dpb`` case ``damaged_poc_split``, ``make test-damage`` case ``damage.bumping_damaged_nonref``.
   * - A second field whose list needs a substitute, while its own first field is the newest reference (``written_fields`` damaged, seed 4). The substitute named the field being decoded, so the back end read lines of the slot it was writing.
     - high
     - A substitute in a field list takes the field of the current parity only when that field of the frame is decoded, and the other field otherwise.
     - ``make test-damage`` case ``damage.field_substitute_parity``.
   * - A picture after a frame_num gap that the SPS does not allow, in an intra job that uses no gap frame (``mbaff_implicit_fade`` damaged, seed 4). The job ended OK although a reference picture was lost.
     - low
     - Such a gap makes the job CONCEALED (interface specification, Statuses).
     - ``make test-damage`` case ``damage.gap_status_intra``.
   * - A slice that names a PPS that was never stored, as the first activation after reset (``qcif_cavlc_pyramid_wp`` damaged by noise, seed 101). The unsupported flag of ``ntv_nal_store`` was neither reset nor cleared per activation, so with some initial states the job ended UNSUPPORTED instead of CONCEALED.
     - medium
     - The flag is reset and cleared at the start of every activation.
     - ``make test-damage`` case ``damage.pps_out_of_range``, simulated with the random initial state that showed it.
   * - A flush or context reset while ``ntv_mvp`` holds the first beat of a motion store burst. ``ntv_bectl`` started the next picture without waiting for ``mvp_ready``, so the held beat took the new picture's address, context and job.
     - high
     - ``ntv_bectl`` starts a picture and ends a fence only with ``mvp_ready`` high.
     - ``test-bectl`` cases 11 and 12, ``test-mvp`` cases ``held`` and ``heldfirst``, assertions ``a_start_mvp_ready``, ``a_start_idle`` and ``a_wr_stable``.
   * - A flush or picture start while a co-located read of ``ntv_mvp`` waits for ``ntv_mem``. The read dropped its valid without a transfer, against the hold rule of the read port.
     - medium
     - The waiting read is held and offered until taken, its response is dropped, and ``mvp_ready`` stays low meanwhile.
     - ``test-mvp`` cases ``colheld`` and ``colflight``, assertions ``a_col_stable`` and ``a_col_held_room``.
   * - A level 4.0 P picture of P_L0_16x16 macroblocks whose vectors alternate in sign near the vertical limit ((9, 2,041), (-3, -2,041), ...), so that macroblock 1 carries mvd (-12, -4,082), and the same horizontally with vectors near 8,100 (mvd about -16,200). ``ntv_mbsyn`` checked each mvd against the level's vector limits (-2,048 to 2,047 vertically, -8,192 to 8,191 horizontally), so in CAVLC and CABAC the slice ended at macroblock 1, seven macroblocks were concealed and the DECODE ended CONCEALED. The reference model applied the same limits.
     - high
     - Both entropy paths and the reference model check each mvd component against -32,768 to 32,767 quarter samples (H.264 7.4.5.1), which the 16-bit MVD field of the record holds. The CABAC magnitude still saturates at 65,535, so a damaged suffix cannot wrap into the range.
     - ``test-mbsyn`` cases ``mbsyn-directed_mvd_far_cavlc-s1``, ``-s3``, ``mbsyn-directed_mvd_far_cabac-s1`` and ``-s3`` (vectors near both level limits, and mvds at both ends of the range), ``make test-top`` cases ``top.mvd_vertical_cavlc``, ``top.mvd_vertical_cabac``, ``top.mvd_horizontal_cavlc`` and ``top.mvd_horizontal_cabac`` (written streams whose mvd reaches -4,089 to 4,088 vertically or -16,290 to 16,288 horizontally, equal to ffmpeg and the model), and ``test-mbsyn`` cases ``mbsyn-written_mvd_*``.
   * - CTRL.ENABLE is cleared, or the fatal status is set, in the cycle after the command fetch first offers a read and before ``ntv_mem`` grants it. The fetch drove its request from enable and not fatal, so the request fell without a handshake and ``a_cmd_stable`` and ``a_rd_req_stable`` fired. Nothing wrong was seen at the ports.
     - low
     - The fetch keeps an offered read until ``ntv_mem`` takes it, and its entry counts as fetched. A read is offered only with fewer than two entries in flight or stored, so at most 19 commands stay fetched and not retired, and the drain waits for the held read.
     - ``test-host`` cases ``host.enable_wait`` and ``host.fatal_wait``, and ``make test-top`` cases ``top.enable_fetch`` and ``top.fatal_fetch``, which stop the fetch 0 to 130 cycles after CMD_TAIL moves, with 40-cycle reads.
   * - Two contexts. After pictures of context 2, the read of a context 1 picture record is answered SLVERR, or context 1 is fenced while the back end waits for that record. The back end flushed before the picture started, and ``ntv_dbf`` reported a picture done named after context 2's last picture (after reset, after its unreset register). ``ntv_dpb`` took this as a watchdog abort of context 2 and held its results for ever, so no DONE entry of any context was written again.
     - high
     - ``ntv_bectl`` leaves a picture whose record has not been taken without a flush or a report wait. ``ntv_dbf`` reports each started picture once, from a reset register. The watchdog cause reaches ``ntv_dpb`` as the ``timeout`` bit of the report (``flush_timeout`` from ``ntv_bectl``).
     - ``test-bectl`` cases 14 and 15, ``test-dbf`` cases ``dbf_idle_flush_s17`` and ``dbf_idle_flush_s18``, ``test-dpb`` case ``abort_error``, assertions ``a_flush_started``, ``a_timeout_cause``, ``a_report_due``, ``a_report_open``, ``a_report_timeout`` and ``a_report_started``, and ``make test-top`` cases ``top.ring_read_slverr``, ``top.ring_read_decerr`` and ``top.ring_write_slverr``.
   * - An error response to a ring record read in mid picture, before the fence starts. ``ntv_dpb`` counted the aborted report as a watchdog abort and marked the job TIMEOUT and the context timed out. The DONE still read BUS_ERROR.
     - medium
     - Only a report with ``timeout`` set marks TIMEOUT. Every aborted report of a running job holds its context's PIC entries and results until the fence.
     - ``test-dpb`` cases ``abort_error`` and ``abort_timeout``, ``make damage-bus`` cases ``damage.buserr_ring_read_*``.
   * - A fence after ``ntv_dbf`` had reported the picture, while the last step drained. The flush cleared the report that ``ntv_bectl`` had seen, so it waited 65,536 cycles for another and the fence took as long (found by reading).
     - medium
     - ``ntv_bectl`` waits for a report only while one is due for a started picture.
     - ``test-bectl`` case 16.
   * - Two contexts. During a fence of context 1, every reference read into its DPB is answered SLVERR, and a DECODE of context 1 with an SPS, a PPS and an IDR picture is written during the fence. ``ntv_mem_stat`` counted the last read down one and two cycles before it sent its error report, so ``ctx_busy`` fell, the fence completed, and the report then started a second fence that ended the new DECODE ABORTED. The same happened with an error on the last outstanding write.
     - high
     - ``ctx_busy`` of a context stays high while an error report of one of its jobs is pending or being sent, so every report of a transaction that the fence waited for reaches the job table during that fence.
     - ``test-mem`` cases ``mem.ctx_read_err`` and ``mem.ctx_write_err``, ``test-host`` cases ``host.bus_error_last_read`` and ``host.bus_error_last_write``, ``make test-top`` cases ``top.fence_last_read_error`` and ``top.fence_last_write_error`` (``make test-top-fence-seeds``: 12 seeds each), assertions ``a_ctx_report_busy``, ``a_job_report_busy``, ``a_report_busy`` (``ntv_mem_check``) and ``a_fence_final`` (``ntv_host_check``), and the proof ``memstat_report``.
   * - A write that the write guard drops is answered to its client one cycle after ``ntv_mem_stat`` counts it down, so in that cycle its job and context were not busy and ``idle`` could be high while the client still waited for the answer.
     - low
     - ``ntv_mem_stat`` keeps the job and context busy, and ``idle`` low, through the answer cycle. The drop also sets the fatal status.
     - ``test-mem`` case ``mem.ctx_guard_drop``, and ``mem.guard`` with its job busy check.
   * - A picture is flushed while ``ntv_refc`` holds reference reads that ``ntv_mem`` has not taken, and the next picture, of another context, starts. The reads took their context and job from the current picture, so they went out as reads of the new job with addresses in the old context's DPB, a fence of the old context could complete with reads of its DPB still to come, and an error on them was charged to the other context (found by reading, then shown in ``test-refc``).
     - high
     - ``ntv_refc`` registers the context and job of its misses when their group commits, drops the misses it has not offered at a flush and keeps an offered read until it is taken. ``ntv_bectl`` leaves a flushed picture only once ``refc_read_pending`` is low, so no fence ends and no picture starts while such a read waits.
     - ``test-refc`` cases ``refc-handover-frame``, ``-field``, ``-fieldpic``, ``-mbaff`` and ``-direct8x8``, ``test-bectl`` cases 17 and 18, assertions ``a_read_stable``, ``a_read_owner``, ``a_clear_drops``, ``a_clear_keeps_offer`` (``ntv_refc_check``), ``a_idle_no_reads`` (``ntv_bectl_check``), and ``a_rd_req_stable`` and ``a_wr_req_stable`` (``ntv_mem_check``), which now hold the context and job of every waiting request.

   * - Two contexts. Every write into the SPS record of id A of context 1 is answered SLVERR, the write port is busy with pixel writes of context 2 (WREADY high in 60 to 75 % of the cycles), and context 1's DECODE holds SPS A, an SEI, a PPS and an IDR picture. A DECODE of context 1 with other parameter sets and an IDR picture is written during the fence. The parameter set writer of ``ntv_nal`` had no fence input and went on with the record, ``nal_done`` covered only the lookahead, and a burst that waited for the port kept no busy flag high, so the fence completed, the next DECODE was allocated, and the waiting burst's error fenced context 1 a second time and ended that DECODE ABORTED. By reading, three more windows of the same cause: a slice event of the fenced job offered after the fence, a lookahead job of the fenced context waiting behind another context, and a parameter set load that waited for another context's writes and marked the fenced context's copy valid again. A JOB_END did not wait for the writer either.
     - high
     - ``nal_done`` waits until ``ntv_nal`` holds no job item, lookahead work, record write or load of the context and its parameter set state has been cleared. At a fence the writer ends a record of the context after the burst it has offered, the loader starts no load of it and marks nothing valid, and the lookahead drops a waiting job. A JOB_END waits until the writer has issued every burst of its job.
     - ``make test-top`` cases ``top.fence_ps_write_error`` and ``top.fence_ps_only`` (eight rounds each), with ``top.fence_ps_write_plain``, ``top.fence_slice_header``, ``top.fence_lookahead_wait`` and ``top.fence_ps_load_wait``, and ``make test-top-fence-seeds`` (16 seeds each). ``test-dpb`` cases ``fence_slice_header``, ``fence_sps_write``, ``fence_pps_write``, ``fence_ahead_wait``, ``fence_load_wait``, ``fence_slice_event`` and ``fence_slice_data``. Assertions ``a_fence_no_event``, ``a_fence_no_slice``, ``a_fence_no_read``, ``a_fence_no_write`` (``ntv_nal_check``), ``a_fence_no_load``, ``a_fence_load_stops`` and ``a_fence_no_burst`` (``ntv_nal_store_check``).
   * - A memory request that waits for the port behind another client. ``ntv_mem_stat`` counted a transaction only from the cycle its address was taken, so such a request kept neither its context nor its job busy, and a fence could complete, or a job retire, before it went out.
     - high
     - ``ctx_busy`` and ``job_busy`` are also high from the second cycle in which a client other than command fetch and completion writes offers a request of that context or job, until the count takes it over. A unit still never offers a request after its done signal.
     - ``test-mem`` cases ``mem.wait_read`` and ``mem.wait_write``, assertions ``a_rd_offer_busy`` and ``a_wr_offer_busy`` (``ntv_mem_check``) and ``a_fence_no_request`` (``ntv_top_check``), and the proof ``memstat_report``.
   * - A fence of a context while ``ntv_dpb`` ends one of its pictures, or while a FLUSH of it waits for its PIC entries. ``ntv_dpb`` still wrote the picture's descriptor during the fence, and loaded a result of the context in the cycle in which ``dpb_done`` rose, so the result could be presented after the fence (found by reading).
     - medium
     - A descriptor write that has not been offered is skipped when its context is under a fence. No result of the fenced context is loaded while ``dpb_done`` is high, and ``dpb_done`` stays low while one is offered.
     - ``test-dpb`` cases ``fence_result`` and ``fence_end``, assertions ``a_fence_quiet``, ``a_fence_no_late_result`` and ``a_fence_no_new_desc`` (``ntv_dpb_check``) and ``a_fence_no_late_work`` (``ntv_host_check``).
   * - The back end gives up waiting for the report of a flushed picture after 65,536 cycles while the write port holds a pixel burst of it, or a B slice record ends a picture with no macroblock after it while its early co-located read waits for the port. Either request went out after ``be_done``, the first under the next picture's context and job (found by reading).
     - medium
     - ``ntv_bectl`` waits for the report of a flushed picture however long it takes, with the watchdog held at zero, because ``ntv_dbf`` reports only once every write has its response. ``ntv_mvp`` reports ``mvp_read_pending`` while a co-located read is offered or still to be issued, and ``ntv_bectl`` leaves a picture only when it is low.
     - ``test-bectl`` cases 19 to 22, ``test-mvp`` ``tail`` cases, ``test-dbf`` cases ``dbf_held_flush_s19`` and ``_s20``, assertions ``a_col_pending``, ``a_start_no_read`` (``ntv_mvp_check``), ``a_start_writes_done`` (``ntv_dbf_check``), ``a_fence_no_read`` and ``a_idle_no_reads`` (``ntv_bectl_check``) and the five assertions of ``ntv_be_fence_check``.

Neither half waits on the other in a cycle
------------------------------------------

The front end (FE) runs at most one picture ahead of the back end (BE). The table lists every wait in the decoder and what releases it. A release depends only on work that is further along (an older picture, a record already in the ring, a memory response or the driver), so when you follow the releases from any wait you end at the memory or the driver, and no cycle forms. The one exception is row 11, which is open. The last column names the test or assertion that covers each link.

Two facts are used throughout. First, the FE hands every record of picture N to the ring writer before it can wait on anything for picture N+1, because ``ntv_dpb`` writes the end record of N before the first slice of N+1 is parsed, and the ring writer issues each word without waiting for a later one. Second, read data and write responses are never back-pressured, so the shared AXI channels cannot couple the halves.

.. list-table::
   :header-rows: 1
   :widths: 3 20 25 27 25

   * - #
     - Wait
     - Released by
     - Why the release does not wait back
     - Covered by
   * - 1
     - FE: ring space of its context for a record of picture N (``ntv_mbsyn`` ring writer)
     - The BE reading older words of the context. While the context has no picture in the BE, its read pointer follows the write pointer up to its oldest queued picture record, so the tail of a flushed picture holds no space.
     - The BE holds N-1 or N. N-1 is entirely in the ring, so the BE finishes it alone and then takes N, whose records it reads as they are published.
     - Assertion ``a_no_overwrite`` and proof ``mbsyn_ring`` (``make formal``). ``test-top`` cases ``top.ring_wrap`` and ``top.ring_wrap_direct``. ``test-bectl`` cases 3 (ring wrap) and 9 (flushed picture in a small ring).
   * - 2
     - FE: picture queue push of N+1, refused while the queue and the BE hold two pictures
     - The BE finishing N-1
     - N-1 and N are entirely in the ring when N+1 is offered.
     - Assertions ``a_no_overflow``, ``a_one_ahead``, ``a_refusal_has_cause`` and ``a_push_served`` (``ntv_bectl_picq_check``). ``test-bectl`` case 7 (slow back end with two pictures held).
   * - 3
     - BE: the picture record of the queue head, and the records of its current macroblock
     - FE ring write responses, which alone move the write pointer
     - Write responses are never back-pressured. The BE never waits for a whole picture.
     - Assertions ``a_start_published`` (``ntv_bectl_check``) and ``a_pointer_on_response`` (ring writer). ``test-bectl`` cases 2 (slow front end) and 6 (end record unpublished).
   * - 4
     - BE: the sync pulse, until every stage is ready
     - Each stage finishing its macroblock. ``ntv_inter`` waits only for the windows of its own macroblock, and ``ntv_mvp`` and ``ntv_dbf`` wait only for memory.
     - ``ntv_refc`` never waits on the pulse. It allocates lines in window order and ``ntv_inter`` releases them in the same order. A stage that never finishes is flushed by the watchdog after 65,536 cycles.
     - Assertions ``a_pulse_ready`` and ``a_ready_held`` (``ntv_bectl_check``). ``test-damage`` cases ``damage.watchdog_itq`` and ``damage.watchdog_inter``. ``top.long_written_cache_set`` (``make long``).
   * - 5
     - BE: the report of the picture's last write (``ntv_picdone_if``) before the next picture starts, the co-located reads that ``ntv_mvp`` still has to issue (``mvp_read_pending``), and after a flush the reference reads that ``ntv_refc`` still offers (``refc_read_pending``)
     - ``ntv_dbf``, after its own write responses, and ``ntv_mem`` taking the offered reads
     - Memory only. The report of a flushed picture waits only for the write port and the write responses of ``ntv_dbf``. A waiting read is granted within a bounded number of grants to others (row 6).
     - ``test-bectl`` cases 1 and 6 (watchdog), 17 and 18 (a held reference read), 19 and 20 (a late report of a flushed picture), 21 and 22 (a pending co-located read), assertion ``a_idle_no_reads`` (``ntv_bectl_check``)
   * - 6
     - Every client: read data and write responses
     - The memory. RREADY and BREADY are high outside reset, because a read is issued only when its client has room for the data.
     - These are the leaves. Grants on the shared port come within a bounded number of grants to others.
     - Assertions ``a_rid_known``, ``a_bid_known``, ``a_read_limit``, ``a_write_limit``, ``a_rd_bounded_wait`` and ``a_wr_bounded_wait`` (``ntv_mem_check``). No assertion checks that RREADY and BREADY stay high; it holds by construction in ``ntv_mem_rd`` and ``ntv_mem_wr``.
   * - 7
     - FE: a free slot for picture N+1 (``ntv_dpb``)
     - Unmarking (the FE's own marking, or the forced unmark when every slot holds a reference), output (row 8) and reconstruction (row 5 for N-1 and N)
     - N-1 and N are entirely in the ring. Bumping uses min(dpb_size, slots - 2) frames, so a shortage of slots leads to output and never to a wait.
     - Assertion ``a_slot_free`` (``ntv_dpb_check``). ``test-top`` cases ``top.few_slots``, ``top.ref_slots`` and ``top.close_waiting``.
   * - 8
     - PIC and DONE entries: completion ring space
     - The driver moving the software head
     - The driver's. The decoder stalls and drops nothing.
     - ``test-host`` case ``cpl_full``
   * - 9
     - Stream DMA: a DECODE's bytes wait for ``ntv_nal`` (``ntv_stream_if``)
     - ``ntv_nal`` passing slice data to ``ntv_mbsyn`` and events to ``ntv_dpb``
     - ``ntv_mbsyn`` takes slice data after the slice record, which waits only on rows 1 and 7. Events depend on row 11.
     - Assertion ``a_stream_stable`` (holding only). No assertion of progress.
   * - 10
     - ``ntv_mbsyn``: slice records and reference lists from ``ntv_dpb`` (``ntv_recw_if``)
     - ``ntv_dpb`` once the slot of the picture is allocated (row 7)
     - As row 7
     - Assertion ``a_recw_hold`` (holding only)
   * - 11
     - ``ntv_nal``: job start, slice and job end events wait for ``ntv_dpb`` (``ntv_fe_evt_if``)
     - ``ntv_dpb`` in its idle state. A slice event of a fenced context is taken and rejected.
     - A fence drops the job events of its own context at once, so a JOB_START or JOB_END of the fenced context never waits for the fence, and ``ntv_dpb`` takes the job events of other contexts once the fenced context's open picture and slice result are dropped. Nothing that row 12 waits for waits here.
     - ``make damage-bus`` cases ``damage.buserr_dma_read_slverr`` and ``damage.buserr_dma_read_decerr``, which hung before this rule. Assertions ``a_fence_own_jobs_dropped``, ``a_fence_other_jobs_taken`` (``ntv_dpb_check``) and ``a_evt_hold``.
   * - 12
     - Host: fence completion of a context, then its next command
     - Every unit dropping the context's work. ``ntv_bectl`` drops its queued entries and flushes its picture, or drops it without a flush if its picture record has not been taken, ``ntv_mbsyn`` drains the data of a dropped slice record, ``ntv_dpb`` rejects its slice events, ``ntv_refc`` has no read of the context left to offer (row 5), and every transaction of the context completes and its error report, if any, has been sent (row 6).
     - None of these waits for new work of the context, and other contexts go on.
     - Assertions ``a_fence_held`` and ``a_fence_final`` (``ntv_host_check``), ``a_fence_empties`` (``ntv_bectl_picq_check``), ``a_slice_data_taken`` (``ntv_mbsyn_check``) and ``a_ctx_report_busy`` (``ntv_mem_check``). ``test-bectl`` cases 5, 8 and 10. ``make damage-bus``.

Contexts share the queue, the halves and the memory port, and each has its own ring, slots and fence. The queue holds pictures of any context in decode order, so a wait of the FE on the ring space or a slot of context A, while the BE holds a picture of context B, is released when the BE finishes B's picture (rows 1, 2 and 7) and takes A's. A fence of A removes only A's entries and flushes only A's picture (``test-bectl`` cases 8 and 10, where the other context's picture is in the BE or waits behind). Row 11 was the one link across contexts that could close a cycle, when a fence of A stopped ``ntv_dpb`` from taking the job events of B. A fence now drops A's events and takes B's, so no link of one context waits on the fence of another.

A DPB slot is reused only when unreferenced, output and reconstructed
---------------------------------------------------------------------

``ntv_dpb`` allocates a slot only when four conditions hold at once: no DPB entry marked as reference points at the slot (non-existing frames from frame_num gaps included, because their entries point at a substitute slot), the slot's picture is not waiting for output (its PIC entry's own write has its response), its picture has been reconstructed with every write acknowledged (``ntv_dbf`` reports this only after the last write response), and no picture in the BE reads it (its serial number is in no list of a picture in the queue or in the BE). Substitutes for missing references are chosen before the current picture's slot is allocated and are excluded from that allocation. A bound assertion in ``ntv_dpb`` checks the four conditions at every allocation.
