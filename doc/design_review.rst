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
     - ``test-cabac`` case ``cabac_qp16_s1``: 1.92 bins per cycle at the unit level. ``make perf-mbsyn``: 1.90 on a QCIF intra QP 16 stream. ``make perf``: 1.70 at the ports of ``ntv_cabac`` on the 1920x1088 intra QP 16 stream at the top level.
   * - 10
     - With parity-split blocks and no reuse between windows, every partition below 16x16 exceeds 2.5 times the samples used.
     - high
     - Blocks are frame-ordered when frame_mbs_only_flag is set. Each macroblock fetches the union of its windows per reference, and unpinned lines stay resident.
     - ``test-refc`` at the unit level: 1.11 times (frame order), 1.42 times (parity-split blocks) and 1.37 times (field pictures) on a 1080p motion pattern. ``make perf``: 1.22 to 1.44 times on P pictures and 1.36 to 1.57 times on B pictures of the target streams.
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
     - ``test-nal`` checks ``end_mb`` against the rule on every stream, ``test-mbsyn`` has end_mb cases, and the damaged streams of ``test-damage`` reach it. ``test-damage`` case ``damage.cabac_overrun`` flips a bit where the model shows a CABAC slice running into the next one, and the next slice matches ffmpeg.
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
     - ``make damage-bus`` case ``damage.buserr_ring_write_slverr`` on the two-entry picture queue, which is not landed, and the assertion ``a_slice_data_taken``. No test of the landed tree reaches it.
   * - A job whose bad slice left no macroblock concealed ended OK, where the interface gives CONCEALED.
     - low
     - A bad slice makes the job CONCEALED.
     - ``test-damage`` case ``damage.cabac_overrun``.
   * - An SLVERR or DECERR on a stream DMA read of a context while ``ntv_nal`` already offers a job event of another context, or of a later job of the same context whose stream is being read. ``ntv_dpb`` took no job event of any context during a fence, and the fence waited for the stream DMA of the fenced context, which waited for ``ntv_nal``. With the two-entry picture queue the fence never completed. Holding back only the fenced context's events still hung both cases through the later job of that context.
     - high
     - A fence drops the job events of its own context, with ``dpb_done`` held low in the cycle of a dropped JOB_START, and takes those of other contexts once the fenced context's open picture and slice result are dropped, also while ``dpb_done`` is high. A job that starts in the cycle of ``dpb_done`` stays active even when it reuses the number of a job of the reset context. ``ntv_nal`` clears the parameter sets of an OPEN or CLOSE taken during another context's fence ahead of the fence clear.
     - ``make damage-bus`` cases ``damage.buserr_dma_read_slverr`` and ``damage.buserr_dma_read_decerr``, run alone with the two-entry picture queue put back in a copy of the tree, where they hung before and pass now, and on the landed tree, where they pass. ``test-dpb`` cases ``fence`` and ``fence_alloc``, and the assertions ``a_fence_own_jobs_dropped`` and ``a_fence_other_jobs_taken``.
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
     - ``test-dpb`` case ``field_conceal``, which fails against the reference model until the model follows the same rule (listed in ``dv/xfail.txt``).
   * - ``ntv_dpb_list`` compared its 32 list candidates one after another in one cycle, and ``make synth-dpb SYN_QUICK=1`` entered floorplan repair with -8,401 ps at the end of that search. The table scan, with registered outputs only, had 3,634 ps of logic mapped alone.
     - high
     - The list searches are balanced trees, and the table scan registers the middle level of its trees as well.
     - ``test-dpb`` (the same entries as before). The flow has not been run on the fix. Mapped alone, the scan has 1,807 ps of logic, but ``ntv_dpb_list`` still has 4,364 ps, so the list fix is not complete (listed in the known issues).

Neither half waits on the other in a cycle
------------------------------------------

The front end (FE) can wait on the back end (BE) in three ways: for ring space, for the BE to take the next picture (the picture queue is built as a direct handshake, so the FE waits until the BE has finished the previous picture; the design's two entries are a listed known issue), and for a free slot. The BE can wait on the FE in one way: for the records of its current macroblock.

A cycle of waits would need the BE to wait for records that the FE has not published while the FE waits on the BE. Consider each FE wait in turn.

* Ring space. The FE publishes every record of picture N, because the ring write pointer moves on each write response, before it can wait on anything for picture N+1. The BE needs only the records of its current macroblock, so it can always consume the records already in the ring and free ring space. Read data and write responses are never back-pressured (a read is issued only when its client has room for the data), so the shared AXI channels cannot couple the halves.
* The picture queue. The FE waits for an entry only after every record of picture N is in the ring, so the BE can finish picture N-1 and picture N without the FE.
* A slot. A slot becomes free when it is unreferenced, output and reconstructed. Reconstruction depends only on pictures already fully in the ring, which the BE finishes without the FE. Output depends on completion-ring space, which the driver provides. Unreference depends on the FE's own marking; if every slot is held by reference pictures and none waits for output or reconstruction, the stream is in error and the oldest short-term reference (or, if none, the oldest long-term one) is unmarked. Bumping uses min(dpb_size, slots - 2) frames, so a shortage of slots always leads to output and never to a wait.

Inside the BE, ``ntv_refc`` never gates the pulse. It allocates cache lines strictly in window order and ``ntv_inter`` releases them in the same order, so the oldest unconsumed window can always be allocated and the memory stage never waits on a pulse that waits on it.

A DPB slot is reused only when unreferenced, output and reconstructed
---------------------------------------------------------------------

``ntv_dpb`` allocates a slot only when four conditions hold at once: no DPB entry marked as reference points at the slot (non-existing frames from frame_num gaps included, because their entries point at a substitute slot), the slot's picture is not waiting for output (its PIC entry's own write has its response), its picture has been reconstructed with every write acknowledged (``ntv_dbf`` reports this only after the last write response), and no picture in the BE reads it (its serial number is in no list of a picture in the queue or in the BE). Substitutes for missing references are chosen before the current picture's slot is allocated and are excluded from that allocation. A bound assertion in ``ntv_dpb`` checks the four conditions at every allocation.
