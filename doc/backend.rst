Back end pipeline
=================

The back end is a synchronized macroblock pipeline (High-Performance Video Codec Chip Architecture Design, section 3.3.3). ``ntv_bectl`` reads the syntax ring, broadcasts record words to every stage on ``ntv_recbc_if`` and moves every stage to its next macroblock on one sync pulse on ``ntv_sync_if``. ``ntv_refc`` is the memory stage and runs ahead of the pulse. This page gives the cycle-level rules that every stage is built to, then the design of ``ntv_bectl``, ``ntv_mvp`` and ``ntv_refc``. ``ntv_inter`` is described with the pixel path.

Steps
-----

A macroblock enters step 0 on a pulse and moves one step on each later pulse.

.. list-table::
   :header-rows: 1

   * - Step
     - Prediction path
     - Residual path
   * - 0
     - ``ntv_bectl`` holds the control, co-located prefetch
     - coefficients held by ``ntv_itq``
   * - 1
     - ``ntv_mvp``
     - held
   * - 2, 3
     - ``ntv_refc`` fetches ahead
     - ``ntv_itq`` in step 3
   * - 4
     - ``ntv_inter``
     - held in the input buffer of ``ntv_intra``
   * - 5
     - ``ntv_intra``, reconstruction
     - ``ntv_intra``, reconstruction
   * - 6
     - ``ntv_dbf``, write-back
     - ``ntv_dbf``, write-back

Sync rules
----------

``ntv_bectl`` decides each pulse one cycle ahead, from the stage readies and its own state, and drives it from flops on ``ntv_sync_if``, one copy per stage, so no net carries the pulse across the back end.

.. list-table::
   :header-rows: 1

   * - Signal
     - Driver
     - Used by
   * - ``mvp_pulse``, ``inter_pulse``, ``itq_pulse``, ``intra_pulse``, ``dbf_pulse``
     - ``ntv_bectl``, one flop each, equal in every cycle
     - the stage of the same name only
   * - ``mvp_ready``, ``inter_ready``, ``itq_ready``, ``intra_ready``, ``dbf_ready``
     - the stage of the same name, from a flop
     - ``ntv_bectl``
   * - ``step_valid``, ``step_ctrl``, ``pic_start``, ``pic``
     - ``ntv_bectl``, registers
     - every stage and ``ntv_refc``
   * - ``flush``
     - ``ntv_bectl``
     - every stage and ``ntv_refc``
   * - ``flush_timeout``
     - ``ntv_bectl``, with ``flush``
     - ``ntv_dbf``
   * - ``refc_read_pending``
     - ``ntv_refc``, from its miss queue
     - ``ntv_bectl``
   * - ``mvp_read_pending``
     - ``ntv_mvp``, from its co-located entry queue
     - ``ntv_bectl``

``ntv_refc`` connects through the ``stage`` modport, which carries no pulse, because it runs ahead of the pulse. ``ntv_bectl`` keeps its own copy for the step registers and the watchdog. You can rely on these rules in every stage. "The pulse" below means the stage's own copy.

* The pulse is high for one cycle. It is raised in the cycle after one in which every ready was high. A stage must therefore keep its ready high from the cycle it raises it until its pulse, and it may lower it only on the pulse edge or on ``flush``.
* Readies are not sampled in the pulse cycle, because a stage lowers its ready only on the edge at the end of it. Two pulses are therefore at least two cycles apart, and a pulse costs one cycle more per macroblock than the readies alone.
* ``step_valid[s]`` and ``step_ctrl[s]`` change on the clock edge at the end of the pulse cycle. From the next cycle on they name the macroblock that step ``s`` holds, until the next pulse. A stage that sees the pulse at an edge reads its new control in the following cycle. Because ``step_ctrl[s]`` takes the value of ``step_ctrl[s-1]`` on that edge, a stage can keep its own copy of its step's control by loading ``step_ctrl[s-1]`` on its pulse. ``ntv_mvp`` and ``ntv_dbf`` do so, so that no path runs from the ``step_ctrl`` port into their deep logic.
* A stage lowers its ready on the pulse edge if its step received a valid macroblock, and raises it again when it has finished that macroblock and has room for its output. A stage whose step holds a bubble may keep its ready high.
* Ready is low during reset.
* A pulse is decided when every ready is high and either the next macroblock is staged (all its words broadcast) or no word of it has been broadcast yet and ``ntv_bectl`` is waiting for ring data or has reached the end record. The second case is a bubble: step 0 becomes invalid and the macroblocks already in the pipeline move on, so a stalled front end never holds back a macroblock that has all its inputs.
* ``pic_start`` is high for one cycle before the first pulse of a picture. ``pic`` changes in the same cycle and holds until the next ``pic_start``. Every ``step_valid`` is low at ``pic_start``, and no pulse falls in the same cycle or the next, so every stage has seen ``pic_start`` for a cycle before it can be asked for a ready. ``mvp_ready`` is high at ``pic_start``, because a picture starts only after ``ntv_mvp`` has finished every motion store burst of the picture before (see ``flush`` below). Stages clear their per-picture state on ``pic_start`` (``ntv_refc`` invalidates its cache).
* ``flush`` is high for one cycle when a picture that has started is abandoned (watchdog, abort record, error response to a ring record read, or context reset). It is raised only from the cycle of the picture's ``pic_start`` until the picture has left the back end, so it can fall in the cycle of ``pic_start``, and the picture then counts as started. ``flush_timeout`` is high with it when the back end gave up on the picture by itself, that is on its watchdog or on a record it cannot parse, with no context reset of the picture's context and no record read error in the same cycle. It is never raised in a pulse cycle (a cause that arises then waits one cycle), and no pulse follows it in the next cycle, so a stage never sees a pulse and ``flush`` together. Every ``step_valid`` clears on the same edge. Every stage drops its macroblocks and issues no new write for the picture. Requests already on a memory port complete normally. ``ntv_refc`` drops the block reads that it has queued and not offered, keeps a read that it offers until ``ntv_mem`` takes it, and keeps ``refc_read_pending`` high until then (see Reads of an abandoned picture). ``ntv_mvp`` finishes a motion store burst whose first beat it has offered and keeps ``mvp_ready`` low until the burst's last beat is taken. It also keeps a waiting co-located read offered until it is taken, with ``mvp_ready`` low, and drops the read's response. ``ntv_dbf`` then raises ``ntv_picdone_if`` with ``aborted`` set, and ``timeout`` set with ``flush_timeout``, once its issued writes have their responses. A flush after ``ntv_dbf`` has reported the picture raises no second report. On the flush edge ``ntv_refc`` drops a window beat that ``ntv_inter`` has not taken, while ``ntv_inter`` drops its partial window, and the motion channels from ``ntv_mvp`` to ``ntv_refc`` and ``ntv_dbf`` drop their valid in the same way, so these are the only handshakes whose valid may fall without a transfer, and only in the flush cycle. Memory requests never do.
* ``last_in_pic`` is set in the control of the macroblock whose address is PicSizeInMbs - 1.
* The motion writes of ``ntv_mvp`` are acknowledged before the last macroblock of a picture leaves step 1, because ``ntv_mvp`` holds its ready low until then. ``ntv_dbf`` can therefore raise ``ntv_picdone_if`` after its own write responses alone.

The macroblock buffers of ``ntv_mbbuf_if`` are owned by the consumer. Producer and consumer each keep a bank bit that is reset to 0 and toggles on every pulse. The producer writes its step's output with ``wr_bank`` equal to its bank bit, and the consumer reads the bank that was written during the previous step.

Broadcast rules
---------------

``ntv_recbc_if`` carries at most one 32-byte word per cycle and has no back-pressure, so every sink must take every word.

.. list-table::
   :header-rows: 1

   * - Kind
     - Index
     - Meaning
   * - ``BC_PIC``
     - 0
     - picture record, sent in the ``pic_start`` cycle
   * - ``BC_SLICE``
     - 0 to 55
     - slice record word for slice slot ``slice_slot``
   * - ``BC_MB_HEADER``
     - 0
     - ``mb_rec_t`` of the next macroblock
   * - ``BC_MB_MVD``
     - 1 to 4
     - MVD words of an ``MB_INTER`` macroblock
   * - ``BC_MB_COEF``
     - 1 or 5 onwards
     - coefficient words, after the MVD words if any
   * - ``BC_MB_PCM``
     - 1 to 12
     - PCM words of an ``MB_IPCM`` macroblock
   * - ``BC_CONCEAL``
     - 0
     - one word per concealed macroblock

* ``index`` is the word index within the record and ``last`` marks the final word of the record.
* The words of a macroblock are broadcast in record order after the pulse that moved the previous macroblock into step 0, and all before the pulse that moves this macroblock into step 0. They belong to that macroblock.
* Slice slots are assigned 0, 1, ..., 7 and then reused in order. The words of a slice go to a slot only when no step and no staged macroblock uses that slot, so a stage can keep slice data by slot until its macroblock leaves step 6. Eight slots and seven steps mean this wait happens only for slices of one macroblock.
* A conceal-run record is expanded. For each macroblock of the run ``ntv_bectl`` broadcasts one ``BC_CONCEAL`` word, a copy of the record with ``first_mb`` set to that macroblock and ``count`` set to 1, and stages a control that it builds itself (see below).

Control of a concealed macroblock
---------------------------------

.. list-table::
   :header-rows: 1

   * - Field
     - Temporal mode
     - Spatial mode
   * - ``rec.mb_class``
     - ``MB_P_SKIP``
     - ``MB_I16X16``
   * - ``rec.intra16_mode`` and ``rec.intra_chroma_mode``
     - 0
     - 2 (DC) and 0 (DC)
   * - ``rec.qp``
     - QP of the previous macroblock, or the slice QP of a slice record since then, or 0 before the first record of the picture
     - same
   * - ``rec.emap``
     - ``EMAP_CONCEALED``
     - ``EMAP_CONCEALED``
   * - ``conceal``
     - ``CONCEAL_TEMPORAL``
     - ``CONCEAL_SPATIAL`` (also for ``CONCEAL_NONE``)
   * - ``slice_slot``
     - slot of the latest slice
     - slot of the latest slice

Every other field is 0. The macroblock position is counted on from the previous macroblock of the picture, so a conceal run must follow it without a gap. The reference picture of temporal concealment is the ``ref_pic`` field of the ``BC_CONCEAL`` word, never a list entry, because a picture whose first slice was lost has no slice record.

ntv_bectl
---------

``ntv_bectl`` decodes one picture at a time. It starts reading the context's ring at the offset of the picture's queue entry. The ring of a context spans ibuf + 0x40000 to ibuf + ibuf length, and its length must be a multiple of 64 bytes. Reads are 64-byte bursts. A burst is issued when its first needed word lies below the write pointer of ``ntv_ring_if``, and a word at or beyond the write pointer is dropped from the response and read again later. The prefetch buffer holds 64 words in a RAM, and a burst is issued only when the buffer has room for it, so up to 32 bursts are in flight. The read pointer of the context moves as each word leaves the prefetch buffer.

The next picture starts only after six things: the previous picture's end record has been read, every step is empty, ``ntv_picdone_if`` has reported the previous picture, ``mvp_ready`` is high, and ``mvp_read_pending`` and ``refc_read_pending`` are low. A picture whose picture record has not been taken has not started. If a context reset or an error response to a record read meets it then, the back end leaves it at once without ``flush``, and it waits for no report, because no stage has seen the picture and ``ntv_dbf`` reports only pictures that started. ``mvp_ready`` and ``refc_read_pending`` matter only after a flush, when ``ntv_mvp`` may still be finishing a motion store burst that its write port holds and ``ntv_refc`` may still offer a block read. That burst takes its address, context and job from the picture record, so it must be finished before ``pic`` changes. ``mvp_read_pending`` matters also at the normal end of a picture, when a B slice record with no macroblock after it has started an early co-located read (see Co-located read). Words already fetched beyond the end record are discarded, and the next picture reads its ring again from its own offset.

Picture queue
~~~~~~~~~~~~~

The picture queue (``ntv_bectl_picq``) holds two pictures: the one that the back end decodes and the next one, which the front end decodes meanwhile. ``ntv_mbsyn`` pushes an entry (context, job and the ring offset of the picture record) in the cycle in which it takes the picture record. Two registers keep the entries that the back end has not taken yet, oldest first.

.. list-table::
   :header-rows: 1

   * - Rule
     - Condition
   * - Push accepted (``picq.ready``)
     - Not in reset, and the queued entries plus the picture in the back end (any state but idle) number fewer than two
   * - Head taken
     - The back end is idle, the prefetch reader has drained, the head's offset is published, and no context reset names the head's context
   * - Entry dropped
     - A context reset names its context. Every queued entry of that context is dropped in the cycle the reset is seen, and so is a push for it.

Because of the push rule, the front end waits at the picture record of picture N+1 until the back end has finished picture N-1, so it is never more than one picture ahead, and a push never finds both registers full. The ready depends only on registers, not on the entry offered.

An entry is taken only when its offset lies in the published span of its ring, from the read pointer up to and including the write pointer. The read pointer is then set to the entry's offset, so it never passes the write pointer, and both the ring writer's free space and the fetch compare against a read pointer that trails the write pointer.

The read pointer of every context that has no picture in the back end follows the write pointer, but never past the offset of that context's oldest queued entry. The words it passes belong to pictures that have ended, because an entry is pushed with the first word of its picture. This matters after a flush, which leaves the read pointer in mid picture while the front end still writes the rest of that picture. Without it, the front end can wait for ring space that is never freed, and the next entry of the context could be taken while the end of the flushed picture is still in flight. The rule applies to every context, and not only to the last one decoded, because the back end can take a picture of another context in the first idle cycle after a flush, while the flushed context still has words in flight.

The watchdog counts cycles in which a step holds a macroblock and some stage is not ready, and cycles spent waiting for ``ntv_picdone_if``. It restarts on every pulse and every picture done. After 65,536 cycles it raises ``flush`` with ``flush_timeout``, so the picture's job ends TIMEOUT. A record whose kind is not expected (an abort record) flushes the picture in the same way. An error response to a ring record read flushes it without ``flush_timeout``, because ``ntv_host`` resets the context for the error. Cycles spent waiting for ring records are not counted, and neither are cycles spent waiting for the report of a flushed picture. That report can take as long as the write port holds a pixel burst of the picture, because ``ntv_dbf`` sends it only once every write it issued has its response, and the back end waits for it however long it takes. Starting the next picture without it would let the held burst go out after the fence with the context and job of the next picture.

During a context reset (``ntv_ctxrst_if``), the queued entries of that context are dropped and a picture of that context already in the back end is flushed, or left without a flush if its picture record has not been taken. ``be_done`` is raised once no picture of the context is in the back end or the queue, and the context's read pointer is then cleared to 0. A picture counts as in the back end until it has been reported done (after a flush as well), its ring reads have their responses, ``mvp_ready`` is high, and ``mvp_read_pending`` and ``refc_read_pending`` are low. No unit of the back end then offers or still has to issue a request of the context: ring record reads, co-located reads, motion store writes, reference reads, and pixel and error map writes. ``ntv_mem`` counts a write against its context only from its first beat and a read only from the cycle it takes it. Without the wait on ``mvp_ready`` a fence could end while ``ntv_mvp`` still offered the first beat of a motion store burst of the context, and that beat would be written after the context had been cleared (or dropped as a write outside the buffers if the context had been closed). Without the wait on ``refc_read_pending`` a fence could end while ``ntv_refc`` still offered a read of the context's DPB, whose error response would then reach ``ntv_host`` after the fence. The assertion ``a_idle_no_reads`` of ``ntv_bectl_check`` checks that no reference or co-located read waits while the back end is idle or a picture starts, and ``a_fence_no_read`` that no ring record read of the fenced context is offered while ``be_done`` is high. In the top-level builds ``ntv_be_fence_check`` asserts the same for every memory request of the back end (``a_fence_ring_read``, ``a_fence_col_read``, ``a_fence_ref_read``, ``a_fence_motion_write``, ``a_fence_pixel_write``) for as long as the fence request is held. Entries of other contexts keep their order and are decoded as usual.

ntv_mvp
-------

``ntv_mvp`` works on the macroblock in step 1. It predicts every motion vector of a P or non-direct B partition (H.264 8.4.1.3), adds the MVD of the partition's first 4x4 block, derives the motion of B_Skip, B_Direct_16x16 and direct 8x8 sub-macroblocks (8.4.1.2), sends the result to ``ntv_refc`` and ``ntv_dbf`` and writes it to the motion store of the picture's slot. The sum of prediction and MVD is formed in 16 bits and wraps. A conforming stream never reaches the wrap, because Annex A bounds every vector far inside 16 bits, and ``ntv_refc`` clamps whatever vector a damaged stream gives. Intra macroblocks go to both ports as well, with ``intra`` set and no prediction flags. A concealed macroblock with ``CONCEAL_TEMPORAL`` takes the P_Skip motion of its neighbours (8.4.1.1) and refers to the ``ref_pic`` of its ``BC_CONCEAL`` word.

In a B slice a temporal concealed macroblock is predicted in the same way, from list 0 alone. Its neighbours give their list 0 motion, so a neighbour that predicts only from list 1 takes part with refIdxL0 -1 and a zero vector, and the macroblock is never given direct motion. It takes its co-located queue entry as a macroblock that is not direct does, because its conceal word is announced like a header, and the reference facts of its four 8x8 blocks come from ``ref_pic``.

The MVD words and the conceal word of a macroblock are broadcast before the pulse that moves it into step 0. ``ntv_mvp`` keeps them in two register stages that advance on each pulse, so they are at hand when the macroblock reaches step 1. The list words of each slice record are kept by slice slot in one RAM, one word per even and odd entry pair, from which the serial number, parity, long-term flag and PicOrderCnt of each referenced picture are read. Per slice slot, registers keep the slice type, direct_spatial_mv_pred_flag, direct_8x8_inference_flag, the number of list 0 entries and the whole RefPicList1[0] entry.

A macroblock goes through these steps:

#. Read the top and top-right entries of the top line buffer. The buffer has two entries per macroblock column (512 in all), each holding the bottom row of four 4x4 blocks in both lists, the slice number and the field decoding flag. A frame or field picture uses one entry per column and reads two. In an MBAFF frame the entries hold the bottom rows of the top and bottom macroblocks of the pair above, the top macroblock of a pair reads four, and the bottom macroblock reads none because it keeps what the top macroblock read. The top-left neighbour is the top entry (or entries) that the previous macroblock or pair read.
#. Take the macroblock's co-located entry. For a direct macroblock, load the co-located motion into registers (four cycles, plus one for each co-located response beat that arrives meanwhile).
#. For a temporal direct macroblock whose slice has no list 0 table yet, build it (about 20 cycles, once per slice, plus one for each list word that is broadcast or queued meanwhile).
#. For a direct macroblock, derive the direct motion of all sixteen 4x4 blocks (about 20 cycles).
#. Walk the sixteen 4x4 blocks in luma4x4BlkIdx order and both lists. For each partition start and list in use, gather neighbours A, B and C (or D) in one cycle and predict in the next, so a partition and list costs two cycles and every other position one. When the walk reaches a direct 8x8 block of B_8x8, it copies that block's direct motion, so later partitions see it as a neighbour. B_Skip and B_Direct_16x16 skip the walk.
#. Write the bottom row to the line buffer and keep the right column as the next macroblock's left neighbour. In an MBAFF frame the top macroblock also keeps its bottom row for the bottom macroblock, and the right columns of both macroblocks become the left neighbour of the next pair when the bottom macroblock is done.
#. Look up the reference facts of the four 8x8 blocks.
#. Offer the motion on both ports and write the two 64-byte bursts of the motion store.

``ntv_mvp`` keeps its own copy of the control of step 1, loaded from ``step_ctrl[0]`` on its pulse, and of the picture record, loaded on ``pic_start``. The neighbour, direct and store logic therefore starts from registers of the unit and not from the ``step_ctrl`` and ``pic`` ports. The assertions ``a_ctrl_copy`` and ``a_pic_copy`` of ``ntv_mvp_check`` hold both copies equal to the ports while step 1 holds a macroblock.

Neighbour availability follows the slice of each macroblock. Slice slots are reused, so ``ntv_mvp`` numbers the slice records of a picture from 1 and compares these numbers. Concealed macroblocks before the first slice record of a picture have number 0.

RAMs of ntv_mvp
~~~~~~~~~~~~~~~

Every RAM of ``ntv_mvp`` has one port. The table gives each RAM, its macros and the rule that shares its port.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words
     - Macros
     - Port sharing
   * - top line buffer (``u_nbr.u_line``)
     - 512 x 321 bits
     - 4 fakeram7_256x256
     - The rows above are read in the first step of a macroblock and its own bottom row is written in the lookup step, so a read and a write never meet. A flush or ``pic_start`` stops a read in progress.
   * - list table (``u_records.u_ref_tab``)
     - 256 x 168 bits (8 slots, 2 lists, 16 entry pairs)
     - 1 fakeram7_256x256
     - The four lookup reads of a macroblock take the port first, and list words of the broadcast that arrive meanwhile wait in a five-place queue. Otherwise a list word is written at once or from the queue, and a read of the table load waits until no word is arriving or queued.
   * - co-located buffer (``u_col.u_buffer``)
     - 64 x 256 bits (8 entries of 8 beats)
     - 1 fakeram7_64x256
     - A kept response beat is written at once, and a load read in the same cycle is retried in the next one.

The broadcast and the co-located read data cannot wait, so they take the port before every read except the list lookup. At most four list words queue up in a step, because a step has one lookup of four reads and the 16 weight words at the end of each slice record leave time to empty the queue. The FIFO takes no word while full, even in a cycle that pops, so it has five places. The table load runs once per slice and waits at most 32 cycles for each slice record that is broadcast during it. A co-located load can be held by at most the 56 beats that the other seven entries can still receive.

The checker asserts that the line buffer is never read and written in one cycle, that the list word queue never overflows, that a slot is never read while words of it wait in the queue, that no list word is written into the slice slot of the macroblock in step 1, that no beat is written into the co-located entry being loaded, and that a co-located load ends within 61 cycles.

MBAFF neighbours
~~~~~~~~~~~~~~~~

In an MBAFF frame (``mbaff`` in the picture record) a macroblock is a field macroblock when its record has ``field`` set and it is not concealed. Concealed macroblocks are frame macroblocks. Both macroblocks of a pair share the flag, and a pair is available when its top macroblock is in the current slice. The bottom frame macroblock always has the top macroblock of its own pair above it, and its neighbour C outside the macroblock is never available.

Neighbours A, B, C and D are located by H.264 Table 6-4 (6.4.12.2). Every neighbour above the macroblock is a 4x4 block in the bottom row of one macroblock of the pair above (above right, above left):

.. list-table::
   :header-rows: 1

   * - Current macroblock
     - Macroblock above that gives B, C and D
   * - top frame macroblock
     - the bottom macroblock of the pair
   * - bottom frame macroblock
     - the top macroblock of its own pair (B), none (C), the left pair (D, as for A at luma row -1)
   * - top field macroblock
     - the top macroblock of a field pair, the bottom macroblock of a frame pair
   * - bottom field macroblock
     - the bottom macroblock of the pair

A neighbour in the left pair at luma row y of the current macroblock is found as follows:

.. list-table::
   :header-rows: 1

   * - Current macroblock
     - Left pair
     - Macroblock and luma row in it
   * - frame
     - frame
     - the macroblock of the same position, row y (the top macroblock, row 15, for D of a bottom macroblock)
   * - frame
     - field
     - the top macroblock for even y and the bottom one for odd y, row y >> 1 in a top macroblock and (y + 16) >> 1 in a bottom one
   * - field
     - frame
     - frame row 2y + b of the pair, where b is 1 for a bottom macroblock: the top macroblock for rows 0 to 15, the bottom one for rows 16 to 31
   * - field
     - field
     - the macroblock of the same parity, row y

A neighbour of the other kind is scaled before it is used (8.4.1.3.1). For a field macroblock, a frame neighbour's refIdx is doubled and its vertical vector halved with the ``/`` of H.264 clause 5.7, which truncates toward zero (-3 becomes -1). For a frame macroblock, a field neighbour's refIdx is shifted right by one and its vertical vector doubled. The scaled values are used everywhere a neighbour is: the median and directional predictors, the P_Skip zero conditions (refIdx 0 and a zero vector after scaling), MinPositive of spatial direct, and temporal concealment. A field macroblock's refIdx names a field (entry refIdx >> 1 of the list, of the macroblock's own parity for an even index and of the other parity for an odd one), and the reference facts that are stored with its motion are those of that field.

``mvp_ready`` rises when both ports have taken the motion and both bursts are accepted. For the macroblock with ``last_in_pic`` it also waits until every motion write of the picture has its response. On ``flush`` a burst whose first beat has been offered is finished, because a write port cannot withdraw a beat, and nothing else is written. ``mvp_ready`` stays low until that burst's last beat is taken, and ``ntv_bectl`` waits for it before the next ``pic_start`` and before it ends a context reset. The address, context and job of the burst are formed from the picture record and its slot and are not latched, so they hold only because ``pic`` holds. The checker asserts that they do not change from the first offer of a burst to its last beat (``a_wr_stable``, ``a_wr_burst``) and that no picture starts inside a burst (``a_start_idle``), and ``ntv_bectl_check`` asserts that ``mvp_ready`` is high at every ``pic_start`` (``a_start_mvp_ready``).

Direct prediction
~~~~~~~~~~~~~~~~~

Direct prediction applies only in B slices. The co-located macroblock is the macroblock at the same address in the picture of RefPicList1[0], and with direct_8x8_inference_flag each 8x8 block takes the motion of its corner 4x4 block (luma4x4BlkIdx 0, 5, 10 and 15). The co-located vector is the list 0 vector of the co-located block, or its list 1 vector when list 0 was not used, and refIdxCol is the matching reference index. An intra co-located macroblock has no vector and refIdxCol -1.

In spatial direct mode, the reference index of each list is MinPositive over neighbours A, B and C (D when C is not available) of the whole macroblock, and each list with a reference index of 0 or more is predicted with the median predictor of a 16x16 partition. When both indices are negative, both lists use index 0 with zero vectors. A list with index 0 also takes a zero vector in every 4x4 block whose co-located block has colZeroFlag set, that is RefPicList1[0] is a short-term picture, refIdxCol is 0 and both vector components lie in -1 to 1.

The co-located picture and macroblock follow Tables 8-6 and 8-8. The current macroblock is a field macroblock in a field picture and in a field pair of an MBAFF frame, and a frame macroblock otherwise. A co-located macroblock is a field macroblock when it belongs to a field picture, or when it belongs to a frame and the top macroblock of its pair has the field decoding flag of the motion store set. Both macroblocks of a co-located pair take the flag of the top macroblock, and the flag stored with the bottom macroblock is not read. H.264 8.4.1.2.1 assumes one flag per pair, and this keeps it for a pair that a conceal run has split into a decoded field top macroblock and a concealed bottom macroblock, which the motion store holds as a frame macroblock. Such a pair is used as a field pair: the concealed bottom macroblock is the bottom field macroblock, and its stored vectors and reference facts are taken as those of a field macroblock. A pair whose top macroblock is concealed is a frame pair. Frame rows 2p and 2p + 1 of a macroblock pair sit in one page row of the motion store, so both are always at hand (see below). The four cases are:

.. list-table::
   :header-rows: 1

   * - Current
     - Co-located
     - Macroblock and 4x4 rows used
     - Vertical vector
   * - frame
     - frame
     - the macroblock at the same position, rows 0 and 3 (the corners)
     - as stored
   * - field
     - field
     - the macroblock of the current parity at the same pair position, rows 0 and 3. A field picture whose co-located picture is a field pair uses the field that RefPicList1[0] names.
     - as stored
   * - field
     - frame
     - row 0 of the top frame macroblock for the upper 8x8 blocks and row 2 of the bottom frame macroblock for the lower ones
     - halved, rounding toward zero
   * - frame
     - field
     - the field macroblock of the parity whose POC is nearer to the current frame's POC (the bottom one on a tie), rows 0 and 1 for a top frame macroblock and rows 2 and 3 for a bottom one. The 8x8 facts are those of the 8x8 block holding each row.
     - doubled

colZeroFlag uses the vector as stored. For temporal direct, the picture that a co-located block refers to is matched by the field of its stored parity when the co-located macroblock is a field macroblock, and by the field of the current macroblock's parity when the current macroblock is a field macroblock and the co-located one a frame macroblock.

In temporal direct mode, refIdxL1 is 0 and refIdxL0 is the lowest list 0 index whose entry has the serial number of the picture that the co-located 8x8 block refers to (and, in field pictures, its parity). When no entry matches, or the co-located block has no motion, refIdxL0 is 0. The vectors are scaled as in 8.4.1.2.3. mvL0 is mvCol and mvL1 is 0 when the list 0 entry is a long-term picture or td is 0.

A field macroblock of an MBAFF frame counts two fields per list entry. refIdxL0 is 2i for the field of its own parity and 2i + 1 for the other one, where i is the lowest of the first 16 list 0 entries with the matching serial number. tb and td are taken from field POCs: the current macroblock's parity of the current frame, the same parity of RefPicList1[0], and the matched field of entry i.

td and tb are clipped to [-128, 127], so tx comes from a 128-entry constant table indexed by the magnitude of td minus 1 and takes the sign of td. The list 0 table holds, for each of the 32 list 0 entries, the serial number, parity and DistScaleFactor (or the long-term case). For the first 16 entries it also holds four field DistScaleFactors, one for each parity of the current macroblock and of the reference field. It is built from the reference RAMs two entries per cycle in a three-stage pipeline with ten multipliers at the first temporal direct macroblock of a slice, and kept until another slice record takes the slot. The four co-located 8x8 blocks are matched against all 32 entries in one cycle. Each 4x4 block then takes one cycle in a three-stage pipeline with one multiply per vector component.

Co-located read
~~~~~~~~~~~~~~~

The co-located motion comes from the motion store of the slot that RefPicList1[0] names, through ``col_rd`` (``RD_MVP_COL``). A frame picture of a sequence with ``frame_mbs_only`` set reads the macroblock's own 128-byte entry as two 64-byte bursts. Every other picture (field pictures, MBAFF frames and frame pictures of interlaced sequences) reads both entries of the macroblock's column in its page row as four bursts, because they hold either the two fields or a frame macroblock pair, and the stored structure and field decoding flags decide which. The position of the early read of a slice's first macroblock is counted in pair order in MBAFF frames. Every macroblock header and conceal word that is broadcast takes an entry in an eight-entry queue, so the queue runs in step order. A direct macroblock in a B slice whose RefPicList1[0] is valid issues its bursts when its header is broadcast, while the macroblock two places before it is in step 1. The data go to a 64 x 256-bit buffer that holds eight beats for each entry, so space for a read is always reserved before it is issued. Beats are written as they arrive, and the load of step 1 reads between them.

The first macroblock of a slice is broadcast behind the 56 words of its slice record. Its bursts are therefore issued earlier, when the first list 1 word of a B slice is broadcast, for the position that the next macroblock must have. If the next word is that macroblock's header, the entry is kept, and its data are used if the macroblock is direct. If a conceal word or another slice comes first, the entry is left as an orphan and dropped from the queue when its data arrive. A macroblock that is not direct takes its entry without data, except after such an early read, when it waits for the data before it drops them.

Step 1 loads a co-located entry only when all four beats are in.

``pic_start`` and ``flush`` clear the entry queue. A burst that is offered on ``col_rd`` and not taken in that cycle cannot be withdrawn, so its address, context and job are copied into a holding register, which offers it until ``ntv_mem`` takes it. The new picture issues nothing before that, and ``mvp_ready`` stays low while the held burst waits, because ``ntv_mem`` counts a read against its context only once it is taken and ``ntv_bectl`` waits for ``mvp_ready`` before it ends a context reset. The responses of every burst issued or offered before the clear are counted and dropped, so none is written into the buffer of the new picture. The picture does not wait for them, because the tag queue keeps their order. The checker asserts that a waiting read holds its address, context and job across a clear (``a_col_stable``) and that a held read has its tag place and keeps ``mvp_ready`` low (``a_col_held_room``).

An early read whose B slice record is the last record of the picture has no macroblock after it, so it can still wait for the port, or have bursts left to issue, after the last macroblock has left step 1 and ``mvp_ready`` has risen. ``mvp_read_pending`` is therefore high while any burst is offered, queued for issue or in the two address stages, and ``ntv_bectl`` waits for it to fall before it leaves any picture. The bursts then go out with the context and job of their own picture, before the next ``pic_start`` and before ``be_done``. The checker asserts that every offered read is pending (``a_col_pending``) and that none is pending when a picture starts (``a_start_no_read``).

Missing co-located picture
~~~~~~~~~~~~~~~~~~~~~~~~~~

Bytes 97 to 99 of each motion store entry name the picture that wrote it. The co-located macroblock is taken as intra (no vector, refIdxCol -1) when any of these holds:

* RefPicList1[0] is not valid, or the slice has no list 1 entries.
* The entry's serial number differs from the serial number that RefPicList1[0] names, for example because the picture was abandoned before that macroblock was stored or the slot was reused.
* The entries that the case of the table above uses do not carry that serial number, or (in a field picture whose co-located picture is a field pair, and in a frame picture of a sequence with ``frame_mbs_only`` set) were not written by a picture of RefPicList1[0]'s structure.
* A read of the entry returned an error response.

A substituted RefPicList1[0] (``substitute`` set by ``ntv_dpb``) names the slot and serial number of the substitute picture, so its motion is used as it is. In spatial mode a co-located intra macroblock means that no 4x4 block has colZeroFlag set. In temporal mode it gives refIdxL0 0 and zero vectors in both lists.

Motion store
~~~~~~~~~~~~

Each macroblock has 128 bytes in a page, written as two bursts. In a frame picture the macroblock is in page row mb_y >> 1 at offset 1536 + 128 * ((mb_y & 1) * 2 + (mb_x & 1)). The macroblocks of an MBAFF pair are frame rows 2p and 2p + 1 and are stored the same way, field pairs included. In a field picture it is in page row mb_y (of the field) at offset 1536 + 128 * (bottom * 2 + (mb_x & 1)), where bottom is 1 for the bottom field, so the two fields of a frame use separate entries.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Content
   * - 0 to 63
     - one ``mv_t`` per 4x4 block in luma4x4BlkIdx order: the list 0 vector, or the list 1 vector when list 0 is not used, or 0
   * - 64 + 8 * n, 0 and 1
     - serial number of the picture that 8x8 block n refers to
   * - 64 + 8 * n, 2
     - refIdxCol in bits 4:0, a field index for a field macroblock of an MBAFF frame
   * - 64 + 8 * n, 3
     - bit 0 list of the vector (1 for list 1), bit 1 long-term, bits 3:2 parity (``parity_e``) of the referenced picture or field, bit 4 set when the block has motion
   * - 64 + 8 * n, 4 to 7
     - 0
   * - 96
     - bit 0 intra macroblock, bit 1 set for a field macroblock of an MBAFF frame (0 in frame and field pictures, and for a concealed macroblock). Only the bit of the top macroblock of a pair is read.
   * - 97
     - structure of the picture that wrote the entry (``parity_e``)
   * - 98 and 99
     - serial number of the picture that wrote the entry
   * - 100 to 127
     - 0

An 8x8 block without motion has bytes 64 + 8 * n to 71 + 8 * n all 0.

Not built
~~~~~~~~~

Implicit weights are not derived here.

Measured cycles
~~~~~~~~~~~~~~~

The ``test-mvp`` testbench (``make test-mvp``) runs sequences of six frame pictures, of six fields (top then bottom of three frames), or of twelve pictures in which each frame is coded as a frame or as two fields, through one model, so that each picture's B slices take their co-located motion from the earlier pictures. In the mixed sequences a field picture often takes a frame as its co-located picture. The ``mbaff`` cases run eight pictures in which each frame is an MBAFF frame or, one time in four, two fields. Their pairs are field or frame pairs at random, field macroblocks use field indices that name both fields of each entry, and RefPicList1[0] is an earlier MBAFF frame (with pairs of both kinds), a field pair, or the all-intra frame, so all four cases of the co-located table occur. The macroblocks are random P and B macroblocks of every partition shape, P_Skip, B_Skip, B_Direct_16x16, B_8x8 with random direct sub-macroblocks and B_8x8 with four bi-predicted 4x4 sub-partitions, intra and concealed macroblocks, in random slices (some without macroblocks), with spatial and temporal direct, with and without 8x8 inference. RefPicList1[0] is a decoded picture, sometimes marked long-term or substitute, and sometimes invalid or one whose slot holds another serial number, for which the model is given an all-intra co-located picture. The testbench compares both ports and the motion store with the reference model and answers co-located reads from the motion store that the model's results give, after 120 to 128 cycles. Ports and memory accept on two thirds to three quarters of the cycles, and write responses take 4 to 60 cycles. Some cases abandon pictures halfway by a flush, often during a motion store burst, or by a reset. The ``held`` and ``heldfirst`` cases flush every picture after the first during a motion store burst and hold the write port for 400 cycles, from the cycle after the burst's first beat (``held``) or with the first beat offered and not taken (``heldfirst``). The testbench fails the case if ``mvp_ready`` rises or the burst is withdrawn while the port is held, and starts the next picture as soon as ``mvp_ready`` is high. The ``colheld`` cases hold the co-located read port at each flush point, broadcast the next macroblock so that its read waits, flush, and keep the port held for 400 cycles. They fail if the read is withdrawn or ``mvp_ready`` rises while it waits. The ``colflight`` cases flush in the cycle after the first burst of an entry is taken, with the port held for 40 cycles so that the next burst waits. Both start the next picture as soon as ``mvp_ready`` is high, so the responses of the flushed picture arrive while the next one runs, print how many flushes found a read waiting and a response due, and fail if none did. In the error cases every co-located read returns an error response, and the model is given the all-intra co-located picture for every B slice. In the ``bconceal`` cases every slice is a B slice and is followed by a run of one to six temporal concealed macroblocks, as when a damaged slice ends early, and the testbench fails a case when ``mvp_ready`` stays low for 20,000 cycles. The ``wide`` cases run pictures 256 macroblocks (4,096 samples) wide and two macroblock rows or pair rows high, so that every column of the line buffer is written and read, with pulses as soon as ``ntv_mvp`` is ready. In the ``mbaff`` cases an MBAFF frame with a pair split by a conceal run is never RefPicList1[0]. The ``split`` cases run sixteen pictures as the ``mbaff`` cases do, but slices of MBAFF frames end after a top macroblock one time in two, such frames can be RefPicList1[0] and are picked for it three times in four, and three slices in four use temporal direct. They print how many direct macroblocks had a co-located pair with a decoded field top macroblock and a concealed bottom one, and fail if there was none. The ``tail`` cases make every slice a B slice and end every picture with a copy of its last slice record, in the next slice slot and with no macroblock after it, while the co-located read port is held for 300 cycles. They fail if no trailing slice raised a read. In every case the testbench starts the next picture only once ``mvp_ready`` is high and ``mvp_read_pending`` is low, as ``ntv_bectl`` does, and fails if a co-located read is offered between that point and the next ``pic_start``. Each case prints how many list table and co-located buffer reads were held back by a write.

In the period cases and in the ``mixed`` and ``mbaff`` cases with a period, a pulse comes no sooner than 150 or 100 cycles after the previous one, as when another stage is slower, and every co-located wait in step 1 fails the case. The cycles from the pulse into step 1 to ready in those cases are:

.. list-table::
   :header-rows: 1

   * - Macroblocks
     - Frame and field pictures, average
     - worst
     - MBAFF frames, average
     - worst
   * - B_8x8 with four bi-predicted 4x4 sub-partitions
     - 85 to 89
     - 121
     - 81 to 84
     - 92
   * - direct (B_Skip, B_Direct_16x16, B_8x8 with a direct sub-macroblock)
     - 57 to 68
     - 143
     - 51 to 70
     - 143
   * - all
     - 51 to 61
     - 143
     - 51 to 60
     - 143

Worst cases include the list 0 table of a new slice, the wait of that table load for the list words of the next slice, and, for the last macroblock of a picture, the wait for write responses. The testbench starts a new slice every few macroblocks, so the table load often meets a slice record. Compared with list RAMs of two ports, this raises the worst direct macroblock of the table by up to 31 cycles and moves the averages of the table by at most 2 cycles. The table load meets a slice record only when the first temporal direct macroblock of a slice is the last but one macroblock before the next slice. With pulses as soon as ``ntv_mvp`` is ready (the other cases), the co-located reads cannot run two macroblocks ahead, so step 1 waits for them.

ntv_refc
--------

``ntv_refc`` serves the windows of each macroblock from a block cache. Its stages run independently of the pulse and hand on to each other through ready handshakes:

#. The motion queue takes the motion of each macroblock from ``ntv_mvp`` together with the macroblock's partition shapes. The shapes come from the ``BC_MB_HEADER`` word (or the ``BC_CONCEAL`` word), kept by the low three bits of the macroblock address until the motion arrives. The queue holds five macroblocks, more than steps 1 to 4 can hold, so ``ntv_mvp`` never waits for it, and a macroblock whose windows overflow the cache cannot hold back the pulse through ``mvp_ready``. The queue is four entries of flops.
#. The walk lists the windows in order, with the reference slot and parity from the slice record's list entries, or from the conceal word's ``ref_pic``. It clamps the first and last column and line of each window to the reference picture before any address is formed. It starts the next macroblock once every window of the current one has gone to the tag stage.
#. The tag stage takes each window through a two-entry intake. As it takes a window it works out the window's block rows, its first page (one multiply per window) and the page row offset of every block row. It then sends the window's lookups in at most two groups of four block rows by two block columns, each group into a two-entry group queue.
#. The compare stage takes one group per cycle from the group queue. In the cycle a group commits it finds the hits, picks a line for each miss and queues its read with the context and job of the picture. The line state (tag, valid, pin and rank) is written in the next cycle, so no line write hangs on the compare of the same cycle. Where the next group compares a set that is being written, it takes that way's tag from the write stage and never picks it for a miss, because the way holds the block of a window in flight.
#. A descriptor queue of 128 windows (in a RAM) holds each window with the way of each of its lines.
#. The serve stage sends the window beats once every line of the beat has its data, and releases the window when ``ntv_inter`` takes its last beat.

The tag lookup of a window therefore runs ahead of the serve stage by the depth of the descriptor queue, while earlier windows are served. The serve stage never compares a tag. Its one-cycle beat read uses only the ways in the descriptor and the ready bit of each line. Because the intake and the group queue have registered ready signals, no ready path runs from the compare stage back into the walk or from the walk into the motion queue.

Cache
~~~~~

A line holds one 64-byte block of one reference picture. There are 8 banks of 16 sets of 4 ways, so the cache holds 512 lines (32 KB). Each bank is a single-port RAM of 64 x 512 bits (``ntv_ram_sp``), which maps onto two 64 x 256 macros, so the lines take 16 macros. A fill has the bank's port for one cycle, and a beat that needs that bank waits a cycle.

The bank is the block column's low bit and the row phase. The set is two more column bits and two more row bits, XORed with the low bits of the slot and with the plane (``set = {col[2:1], high} ^ {slot[2:0], chroma} ^ {slot[4:3], 2'b00}``), so the same place in several references or in both planes spreads over the sets. The tag is the slot, the plane, the parity, a bit for field reads and the column and row bits above the set. An MBAFF frame reads the same block through parity-split reads (frame macroblocks) and field reads (field macroblocks), which map it to different banks and sets. The field bit keeps a block of one read from hitting the line of another block that has the same bank, set and row bits under the other read. Such a block can be held twice, which costs only reads.

.. list-table::
   :header-rows: 1

   * - Read
     - Used for
     - Row phase
     - Row bits of the set
   * - frame
     - frame pictures, ``frame_mbs_only`` set
     - block row mod 4
     - block row bits 3:2
   * - parity-split
     - frame pictures and frame macroblocks of MBAFF frames, ``frame_mbs_only`` clear
     - parity, field block row mod 2
     - field block row bits 2:1
   * - field
     - field pictures, field macroblocks of MBAFF frames
     - field block row mod 4
     - field block row bits 3:2

A beat holds nine window rows of 24 bytes. Nine lines span at most three frame block rows, two field block rows of each parity, or three field block rows of one parity, and those rows have distinct phases. A window of up to 17 luma samples or 9 CbCr pairs spans at most two block columns, which differ in their low bit. Every line of such a beat therefore sits in its own bank, and the serve stage reads any unaligned 16x8 luma window, frame or field, in one cycle. Only the 21-byte luma window of a 16-wide partition can span three block columns. Its outer columns share a bank, so each of its beats takes two passes of one cycle, and ``ntv_inter`` still spends more cycles on the window's sixteen 4x4 blocks than the serve stage does.

A window never has two lines in one set of one bank, because rows four block rows apart differ in the set's row bits and columns two apart differ in its column bits. A window therefore needs one way of any set, which is what makes the passes below always finish.

The lookup groups are fixed by the read. Frame and field reads put block rows 0 to 3 of the window in the first group and rows 4 to 7 in the second, and parity-split reads put the first two rows of each parity in the first group and the next two of each parity in the second. Either way the four rows of a group have distinct phases, so the eight lookups of a group fall in eight banks. A group whose rows are all outside the window is skipped. A window touches at most three page rows, so each lookup's page is the window's first page plus 0 to 3 times the page columns of the picture and 0 or 1 for the block column.

Every window gets a number when its last lookup commits, and the serve stage releases windows in the same order. Each line keeps the number of the last window that used it and a hold bit. A line is pinned while its hold bit is set and its number lies between the oldest unreleased window and the current one. A scrubber clears the hold bit of one set of every bank per cycle once the line's windows have all been released, so every line is visited every 16 cycles, long before its 8-bit number could wrap into the range in flight, which an assertion keeps below 160 windows. The victim of a miss is an empty way, else the least recently used way without a pin (2-bit ranks per set). When all four ways of a set are pinned the tag stage waits. The oldest pinned window can always be served, so the wait ends once ``ntv_inter`` consumes earlier windows of the same macroblock, and a macroblock whose windows overflow a set is served in passes within its own step.

The tags and the line state (valid, ready, window number, hold bit and rank, 16.4 kbit in all) are flops. Every cycle up to eight lookups each read all four ways of a set in a different bank and write them back when the group commits, and each bank's share is 16 x 128 bits, below the 4,096 bits at which the RAM wrappers map an array onto a macro. The window intake (two windows of 247 bits) and the group queue (two groups of 652 bits) are flops as well.

``pic_start`` and ``flush`` clear the tags, pins, queues and serve stage.

Reads of an abandoned picture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A group commits only when the misses of the group before it have left, so the miss queue holds the misses of one group, and with them one context and job, which are registered when the group commits. A read therefore carries the context and job of the picture that queued it, even when it goes out after ``pic`` has changed.

A clear (``flush`` or ``pic_start``) keeps only a read that is offered and not taken in that cycle, because a read port cannot withdraw a request. The other queued misses are dropped, and so are all of them when the response queue has no room, because nothing is offered then. ``refc_read_pending`` is high while any miss is queued or offered. ``ntv_bectl`` waits for it to fall before it leaves a flushed picture, so neither ``be_done`` nor the next ``pic_start`` can come while a read of the flushed picture waits for the port. Once ``ntv_mem`` has taken the read, it counts the read against the context until its response.

The cache is invalid after the clear, but reads that were taken or kept still fill the lines that their group picked. The tag stage therefore takes no window until every such read has its response and its fill has landed. Until then no line is allocated, so no line of the next picture can receive that data. A later ``pic_start`` restarts the same wait.

The table follows a fence of context 1 with four misses of its picture queued, the first offered to a port that is not ready, and a picture of context 2 queued behind it.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``ntv_bectl``
     - ``ntv_refc``
     - ``ntv_mem``
   * - F
     - ``flush``, state to ``ST_DONE_WAIT``
     - clear: the three misses that are not offered are dropped, the offered one is kept, the tag stage starts to drain
     - not ready
   * - F + 1 to T
     - ``ST_DONE_WAIT`` until the report of ``ntv_dbf``, then ``ST_START``, where it waits for ``refc_read_pending``
     - offers the read with context 1 and its job, ``refc_read_pending`` high
     - takes the read in cycle T and counts it against context 1 from then on
   * - T + 1
     - sees ``refc_read_pending`` low and moves to ``ST_IDLE``
     - miss queue empty, still draining
     -
   * - T + 2
     - ``be_done`` for context 1, takes the entry of context 2
     -
     - the fence in ``ntv_host`` still waits for the read's response
   * - later
     - ``pic_start`` of context 2 once its picture record has been read
     - clears again and stays draining
     -
   * - R
     -
     - last beat of the response
     - context 1 has no read left
   * - R + 1
     -
     - fill of the line that the read's group picked
     -
   * - R + 3
     -
     - draining ends and the first window of context 2 is taken
     -

If the port takes the offered read in cycle F, every miss is dropped and ``refc_read_pending`` is low from F + 1. When the 64 responses of the response queue are all outstanding, nothing is offered and every miss is dropped at F. A picture that ends normally has no read queued, because ``ntv_inter`` has taken every window and so every line of the picture has been filled. Reads that ``ntv_mem`` took before the clear are counted against their context from the cycle they were taken, so they hold a fence until their responses, and their fills land during the drain in the same way.

The checker asserts that an offered read keeps its address, context and job until taken (``a_read_stable``), that every queued read carries the context and job of the picture that was current when its group committed (``a_read_owner``), that ``refc_read_pending`` covers every queued or offered read (``a_read_pending``) and that a clear drops every queued miss unless a read is offered and not taken, which it keeps alone (``a_clear_drops``, ``a_clear_keeps_offer``).

Reuse across pictures
~~~~~~~~~~~~~~~~~~~~~

The cache is cleared at every ``pic_start``, so a picture never hits a line of an earlier picture, even where both read the same reference. Keeping lines from one picture to the next would be safe only where no slot can have been rewritten in between, and ``ntv_refc`` cannot tell that with what it is given, so lines are not kept:

* A line is tagged with its slot, and a slot is given to a new picture once its old picture is unreferenced and output. That picture's write-back rewrites the pages while lines of the old picture may still be resident. The serial number in each list entry would tell the two pictures apart, at the cost of 16 more tag bits on every line (10 kbit of flops on the compare path).
* Tags hold no context, and pictures of several contexts alternate in the back end, so the context would have to join the tag as well.
* Serial numbers name a picture within one context, but a CLOSE followed by an OPEN starts the context afresh with new buffers, and ``ntv_refc`` sees neither command. Only ``flush`` and ``pic_start`` reach it, and an OPEN with no picture in the back end raises neither.
* Serial numbers have 16 bits. An unpinned line can stay resident for any number of pictures, so after 65,536 pictures a slot can hold a new picture with the serial of a line that is still valid.
* Both fields of a pair share one slot and one serial number, and an unpaired first field gets its missing field written later by a conceal run. Blocks hold lines of one parity when ``frame_mbs_only`` is clear, so this alone would be safe with the parity in the tag, but it adds one more rule that the tag must follow.

Keeping lines would need the context's OPEN and CLOSE, or a generation number per context, in the picture record, and an invalidation at each serial number wrap. It is left out.

Addresses
~~~~~~~~~

The block holding luma line y (within the picture) at column x is in page (y >> 5) * page_cols + (x >> 5) of the reference slot, where page_cols = (width_mbs + 1) >> 1. Its index in the page is block_row * 2 + ((x >> 4) & 1), with block_row = (y >> 2) & 7 in frame order and (y & 1) * 4 + ((y >> 3) & 3) in parity-split order. Chroma works the same with 16 lines and 16 pairs per page, 8 pairs per block, and 1024 added to the offset.

A field picture reads the field of the parity given by the list entry (or by ``ref_pic`` of a conceal word). Field line y of parity p is frame line 2y + p. Its lines are clamped to the field (8 * height_mbs luma lines and 4 * height_mbs chroma lines, with ``height_mbs`` the frame height of the picture record), so no vector, however far outside, reads a line of the other parity or outside the slot. When the field reads the field of the other parity, the chroma vector is moved a quarter chroma line (H.264, Table 8-10): by -2 in a top field and by +2 in a bottom field, in eighth samples. The chroma window carries that vector in ``mv``, so ``ntv_inter`` takes its fraction from it.

A field macroblock of an MBAFF frame (``mbaff`` in the picture record, ``field`` in the motion from ``ntv_mvp``, not concealed) reads one field of a frame entry. Index ``ref_idx`` names entry ``ref_idx >> 1`` of its list, and the field has the parity of the macroblock (bit 0 of ``mb_y``) for an even index and the other parity for an odd one (H.264, 8.4.2.1). The macroblock covers 16 lines of its parity in the pair's 32 frame lines, so its first luma line in the field is 16 * (``mb_y`` >> 1) and its first chroma line 8 * (``mb_y`` >> 1). From there it is read exactly as a field picture reads a field: field lines are clamped to the field, and the chroma vector is moved by a quarter chroma line when the field has the other parity, by -2 in a top macroblock and by +2 in a bottom one. Frame macroblocks and concealed macroblocks of an MBAFF frame read frames in parity-split order.

Because every coordinate is clamped first, no motion vector makes a read leave the pages of the reference picture, and an assertion checks every read for this.

Macros
~~~~~~

.. list-table::
   :header-rows: 1

   * - Array
     - Shape
     - Macros
   * - cache lines
     - 8 x single-port 64 x 512
     - 16 (64 x 256)
   * - descriptor queue
     - one-read one-write 128 x 178
     - 3 (128 x 64)
   * - motion queue, window intake, group queue, tags, line state, list slots, slot bases
     - flops
     - none

Synthesis
~~~~~~~~~

``make synth-refc SYN_QUICK=1`` takes 25 minutes on the shared machine and meets 3.125 ns before placement with +666 ps. The unit used to stay in ABC for over an hour. The cause was the line state (tags, valid, pins, ranks and ready bits, about 17,000 flops), which was written in the cycle of the compare, so the compare of eight sets, the victim choice and the commit decision sat in the input cone of every one of those flops. The write stage cuts that cone at registers, and ABC now finishes in about 10 minutes. The byte steering of the serve stage, now a rotation of the row's two lines, and the planned page addresses only made the netlist smaller (173,752 instead of 211,508 gates into ABC), which alone left the run in ABC for more than 40 CPU minutes.

The per-lookup page multiply and 40-bit add are gone from the lookup path. The page multiply runs once per window as the tag stage takes it, and the address add is registered on its way into the compare stage. Setup slack and the worst paths are listed in ``known_issues.rst``.

Direct macroblocks
~~~~~~~~~~~~~~~~~~

B_Skip and B_Direct_16x16 macroblocks and direct 8x8 sub-macroblocks get their derived motion from ``ntv_mvp`` like any other partition. ``ntv_refc`` keeps direct_8x8_inference_flag of each slice slot from the first slice word, and uses it only in B slices. With the flag set, every 4x4 block of a direct 8x8 quadrant has the motion of the quadrant's corner (H.264 8.4.1.2), so ``ntv_refc`` serves the quadrant as one 8x8 partition with the motion of its first 4x4 block. Without the flag each 4x4 block of a direct quadrant is a partition of its own. ``ntv_inter`` takes the partition size from the window, so its prediction is the same either way, and the merge needs no change in ``ntv_mvp``.

Measured results
~~~~~~~~~~~~~~~~

The ``test-refc`` testbench checks every window sample against the clamped sample of a model of the slot contents, checks that every 4x4 block of every list gets exactly one luma and one chroma window with its own motion and references, and checks every read address. The random cases include concealed macroblocks, whose reference comes from the conceal word, and vectors up to 4,000 samples outside the picture. Memory accepts three quarters of the requests and answers in order after 5 to 120 cycles. After the last window of a macroblock the testbench takes no window for 0 to 30 cycles, as ``ntv_inter`` does until the next pulse. Read bytes are compared with the samples used, which are the integer windows of every partition. A direct quadrant whose four 4x4 blocks have one motion counts as its 8x8 window, however it is served, so the figure does not depend on the merge. Some cases abandon the picture twice by a flush or a reset, after which the slot contents change, so a line kept past the picture would show. In the ``handover`` cases (frame order, parity-split order, field picture, MBAFF frame and ``direct8x8``) the testbench holds the read port before each flush until a read is offered, starts the next picture 0 to 10 cycles after the flush in the other of two contexts with another job and another DPB, and releases the port 0 to 20 cycles after that. It checks that every read carries the context whose DPB it reads and the job of that context's latest picture, that the only read of the flushed picture after the flush is the one offered at the flush, that this read is taken, that ``refc_read_pending`` is high whenever a read is offered, and that at least one flush found a read offered. The ``mbaff`` cases run an MBAFF frame whose pairs are field or frame pairs at random, with field indices that name both fields of each entry, and compare each field macroblock's windows with the clamped samples of the field it names. The ``direct`` cases mix B_Skip, B_Direct_16x16 and B_8x8 macroblocks with direct and other sub-macroblocks, with direct_8x8_inference_flag clear (``direct4x4``) or set (``direct8x8``). Shapes and vectors come from the testbench's own generator, seeded by the case, so they are the same whatever the timing of the design.

.. list-table::
   :header-rows: 1

   * - Content
     - Cycles per macroblock
     - Read bytes per sample used
   * - 1080p, random partitions, motion within 2 samples of a global vector, frame order
     - 37
     - 0.96
   * - the same in parity-split order
     - 52
     - 1.40
   * - the same in a field picture
     - 41
     - 1.12
   * - sixteen bi-predicted 4x4 partitions, coherent motion, frame order
     - 90
     - 0.57
   * - the same in parity-split order
     - 88
     - 0.45
   * - sixteen bi-predicted 4x4 partitions, random vectors and any of 32 references, frame order
     - 136
     - 1.29
   * - the same in parity-split order
     - 171
     - 1.66
   * - the same in a field picture
     - 181
     - 1.75
   * - 1080p MBAFF frame, random partitions, motion within 2 samples of a global vector, field and frame pairs at random
     - 43
     - 1.01
   * - sixteen bi-predicted 4x4 partitions in the same MBAFF frame, coherent motion
     - 111
     - 0.77
   * - sixteen bi-predicted 4x4 partitions in an MBAFF frame, random vectors and any of 32 field references
     - 165
     - 1.50
   * - sixteen bi-predicted 4x4 partitions, every luma window on the same three lines of one set, in up to eight references (``oneset`` cases)
     - 235 and 253
     - 0.38 and 0.41
   * - 1080p direct macroblocks, motion within 2 samples of a global vector, direct_8x8_inference_flag clear, frame order
     - 57
     - 0.87
   * - the same with direct_8x8_inference_flag set
     - 59
     - 1.48
   * - the same in parity-split order, flag clear
     - 61
     - 0.90
   * - the same in parity-split order, flag set
     - 50
     - 1.26
   * - the same in a field picture, flag set
     - 62
     - 1.55
   * - the same in an MBAFF frame, flag set
     - 61
     - 1.51

Serving a direct quadrant as one 8x8 partition reads the same blocks as serving its four 4x4 blocks, because the cache fetches each block once per macroblock either way, so the read bytes of the ``direct8x8`` cases are the same as with 4x4 windows. The gain is in windows and cycles: 4x4 windows gave 62, 60, 65 and 68 cycles per macroblock in the four ``direct8x8`` cases of the table.

With random vectors and references most blocks miss, and the read port, at two cycles a read, is the limit. The ``oneset`` cases are the failing case of design review finding 4. A set has four ways, so the windows of at most four references hold their lines at once, and each further window waits until ``ntv_inter`` has taken an earlier one and its own block has been read. The macroblock decodes exactly and never hangs, but takes well over the back end budget.

Measured back end control
-------------------------

The ``test-bectl`` testbench (case 4) runs small pictures with 18 words per macroblock on average through stand-in stages that are always ready, with 20 to 150 cycles of read latency. It measures 73 cycles per macroblock, most of which is the drain between pictures of two to fifteen macroblocks. Within a picture a macroblock costs one cycle per record word plus two cycles, because the next macroblock is staged from the pulse cycle on, and two pulses are at least three cycles apart with these stand-in stages.

Cases 11 (watchdog) and 12 (context reset, with pictures of another context queued) keep the stand-in ``mvp_ready`` low for 600 cycles after the flush, as ``ntv_mvp`` does while its write port holds a motion store burst. The testbench fails the case if a picture starts or the fence ends before ``mvp_ready`` rises, or if the back end never waits for it. Before ``ntv_bectl`` waited for ``mvp_ready``, both cases failed on both seeds. The next picture started 116 to 304 cycles after the flush, and in case 12 the fence ended 43 and 178 cycles after it. In that run cases 7, 8 and 10 also failed on some seeds, because their stand-in stages lower the ready for a bubble as well, and a picture started while the stand-in ``ntv_mvp`` was busy with one.

Cases 17 (watchdog) and 18 (context reset, with pictures of another context queued) raise the stand-in ``refc_read_pending`` for 600 cycles from the flush, as ``ntv_refc`` does while the read port holds a read of the flushed picture. The testbench fails the case if a picture starts, or the fence of the flushed picture's context ends, while it is high, or if the back end never stays in ``ST_START`` for it alone.

Cases 19 (watchdog) and 20 (context reset, with pictures of another context queued) make the stand-in ``ntv_dbf`` report the flushed picture 70,000 cycles after the flush, as ``ntv_dbf`` does while the write port holds a pixel burst of the picture. The testbench fails the case if a picture starts before the report, or if the fence of the picture's context ends before it. Both cases failed on both seeds while the back end gave up the report after 65,536 cycles: the next picture started before the report, and in case 20 the fence ended about 65,000 cycles after it began.

Cases 21 and 22 raise the stand-in ``mvp_read_pending`` for 300 cycles after the last macroblock of every picture, as ``ntv_mvp`` does while an early co-located read of a trailing slice waits for the port. Case 22 also fences the first context while it is high. The testbench fails the case if a picture starts, or the fence of the picture's context ends, while it is high, or if the back end never stays in ``ST_START`` for it. Before ``ntv_bectl`` waited for ``mvp_read_pending`` both cases failed on both seeds on ``a_idle_no_reads``.

Cases 14 and 15 run two contexts, and after two pictures of the second context a picture of the first is dropped before it reaches the stages. Case 14 answers the read of its picture record with an error response and fences the context in the next cycle, as ``ntv_host`` does. Case 15 fences the context while the back end waits for that record. Case 16 fences it after a picture of the context has been reported, while its last macroblock still waits in step 6. Every case fails if a flush names a picture that never started, or if ``flush_timeout`` differs from whether the watchdog caused the flush, and cases 14 to 16 also fail if the fence takes more than 2,000 cycles.
