NAL parser (ntv_nal)
====================

``ntv_nal`` turns the Annex B bytes of a DECODE job into parameter set
records in memory, slice header events for ``ntv_dpb`` and slice data words
for ``ntv_mbsyn``. It is built from ten modules:

========================  ==========================================================
module                    function
========================  ==========================================================
``ntv_nal_scan``          start code search, emulation prevention removal, skipping
``ntv_nal_bitrd``         128-bit RBSP window, field reads, slice data words
``ntv_nal_ps``            SPS and PPS syntax, range checks, derived sequence facts
``ntv_nal_vui``           VUI and HRD syntax of an SPS, bitstream restriction fields
``ntv_nal_slice``         slice header syntax, range checks, events and record words
``ntv_nal_weights``       prediction weight table syntax and its record words
``ntv_nal_store``         parameter set records in memory and their on-chip copies
``ntv_nal_store_wr``      record writes of parsed and copied-back parameter sets
``ntv_nal_ahead``         second pass over the DECODE buffer for slice NAL headers
``ntv_nal_peek``          next slice header of the same picture (slice end)
========================  ==========================================================

NAL unit types
--------------

=================  ============================================================
nal_unit_type      handling
=================  ============================================================
1, 5               slices
7, 8               SPS and PPS
2, 3, 4            data partitions, which are not supported: ignored and not
                   counted as slices, so the macroblocks they carry are
                   concealed
any other          ignored
=================  ============================================================

Byte path
---------

The scanner holds one 32-byte stream beat and handles four bytes per cycle.
Zero bytes are held back until the next byte shows whether they are data, part
of an emulation prevention sequence (``00 00 03``) or part of a start code, so
every item it passes on holds up to six RBSP bytes. Zeros beyond the second in
a row are dropped, because inside a NAL unit they can only be trailing zeros
before a start code. Bytes before the first start code of a job are skipped,
and so is the rest of a NAL unit that the parser has finished or rejected.
While it skips, the scanner searches the whole beat for a start code and
consumes 32 bytes per cycle.

The bit reader keeps up to 128 RBSP bits of the current NAL unit and never
takes bytes of the next one. A field read (``u(n)`` up to 32 bits, ``ue(v)``,
``se(v)``) completes in one cycle when enough bits are present. A read past
the end of the NAL unit, or an Exp-Golomb code with 32 or more leading zeros,
is an error that makes the slice bad. ``more_rbsp_data()`` is true when any
bit after the current one is set.

Slice data
----------

After a good slice header the bit reader sends the rest of the RBSP to
``ntv_mbsyn`` in 32-bit words. The first word has ``first`` set and ``phase``
gives the bit position of its bit 31 within its byte. The stop bit and
everything after it are removed, and ``last`` marks the final word, whose
``count`` is 1 to 32. A zero byte that arrives while the window is full, or
while earlier zeros are held, is counted instead of stored. The held zeros are
sent as data once a set bit follows them and are dropped at the end of the NAL
unit, so ``cabac_zero_word`` padding of any length never reaches
``ntv_mbsyn``.

Parameter set records
---------------------

Every SPS and PPS is parsed, range checked and written as a record through
``ps_wr``. Fields are packed as in ``ntv_nal_pkg`` (``seq_info_t``,
``sps_extra_t`` and ``pps_fields_t``).

================  ==============================  ===============================
record word       SPS (2048 bytes at id * 2048)   PPS (512 bytes at 0x10000 + id * 512)
================  ==============================  ===============================
0                 ``seq_info_t``                  ``pps_fields_t``
1                 ``sps_extra_t`` (with hash)     zero
2 to 8            scaling lists after rule A      scaling lists as written
9 to 31           unused                          unused
32 to 63          POC type 1 offsets, 8 a word    not present
================  ==============================  ===============================

Scaling lists use the slice record layout: word 2 holds 4x4 lists 0 and 1,
word 3 lists 2 and 3, word 4 lists 4 and 5, words 5 and 6 the Intra Y 8x8 list
and words 7 and 8 the Inter Y 8x8 list, in raster order. An SPS without
``seq_scaling_matrix_present_flag`` stores zero lists and is resolved as flat.
A PPS stores its own lists with ``list_present`` and ``list_default`` flags.
The matrices of each slice are resolved with fall-back rule A or B (H.264
Table 7-2) when the slice activates its parameter sets.

Parameter sets that are parsed without error but use an unsupported tool are
stored as unusable: profiles other than 66, 77 and 100, ``chroma_format_idc``
2 or 3, bit depths above 8, ``qpprime_y_zero_transform_bypass_flag``, a frame
size beyond 256 by 144 macroblocks or 36,864 macroblocks, more than 16
reference frames, and ``num_slice_groups_minus1`` above 0. A parameter set with
a field out of range or cut short is dropped and the stored record keeps its
old contents.

The sequence facts in ``seq_info_t`` are derived as follows. ``dpb_frames``
is ``max_dec_frame_buffering`` when ``bitstream_restriction_flag`` is set, else
MaxDpbMbs of H.264 Table A-1 divided by the frame size in macroblocks, capped
at 16, by repeated subtraction. ``num_reorder_frames`` defaults to the same
value. Cropping offsets are in luma samples. ``slot_bytes_needed`` is the page
area (2,048 bytes for each 32x32 luma area) plus the error map rounded up to 64
bytes plus the 64-byte descriptor.

On-chip copies and activation
-----------------------------

Two SPS entries and two PPS entries are kept on chip, each tagged with its
context and id. A new parameter set is built in the entry that the last slice
did not use, so the entry that a pending event refers to is never overwritten.
When a slice activates a PPS and SPS that are not on chip, the records are read
back through ``ps_rd`` into the other entry, after every earlier parameter set
write has its response. Writing a parameter set invalidates the on-chip copy of
the same id. OPEN and CLOSE clear the context's stored and active state.

An SPS that arrives with the id of the context's active SPS is compared with it
by a 32-bit hash of all its parsed values. An identical repeat is not written
again. A different one is written to the pending record at ibuf + 0x30000 and
takes effect only at the next IDR picture that activates that id, when it is
read back and copied to its own record. A later repeat that matches the active
SPS again cancels the pending one. One pending SPS is kept per context.

Events
------

Every job gives a JOB_START event and a JOB_END event on ``ntv_fe_evt_if``.
Each slice gives one SLICE event. A bad slice has ``bad`` set, and no words
and no data follow it. A good slice waits for a verdict from ``ntv_dpb``
(``verdict_valid`` for one cycle, with ``verdict_accept``). After an accept it
sends slice record words 1 to 7 (resolved matrices) and 40 to 55 (weights) on
the word channel, then its slice data. After a reject it sends neither, and
the rest of its NAL unit is skipped at 32 bytes per cycle, so ``ntv_mbsyn``
never sees data without a slice record in front of it. No other event is
offered between a good SLICE event and its verdict. A slice with
``redundant_pic_cnt`` above 0 gives no event, and a field after
``redundant_pic_cnt`` that is out of range or runs past the end of the NAL unit
does not make it a bad slice.

``slice_ctl_t`` carries the parsed header. A slice made bad by an unusable
parameter set has ``seq.usable`` 0 and a nonzero ``seq.profile_idc``, so that
``ntv_dpb`` can end its job UNSUPPORTED. A slice made bad by damage or by a
missing parameter set has all of ``seq`` zero. Entries of ``mods_l0`` and
``mods_l1`` after the last modification hold ``idc`` 3. ``slice_rec_t`` word 0
has every field except ``slice_num``. Explicit weights (``weighted_pred_flag``
in P slices, ``weighted_bipred_idc`` 1 in B slices) fill words 40 to 55, with
the default weight ``1 << denominator`` and offset 0 for entries whose flag is
0. Other slices send zero weight words.

``ntv_dpb`` reads the POC type 1 offsets of the active SPS through
``poc_offset_req`` and ``poc_offset_index``, with data one cycle later. The
table holds the values of the SLICE event's SPS while that event is valid, so
it must be read before the event is accepted.

Each SPS entry keeps its offsets in a single-port RAM of its own (256 bits x
32 words, one ``fakeram7_64x256``). While ``ntv_dpb`` reads the offsets of the
event's SPS, the parser waits on the event, and builds and loads use the other
entry, so a read and a write never meet in one RAM. The record writer reads
the entry it writes out only in cycles without a POC read and without a write
to that entry. ``ntv_nal_store_check`` asserts that no entry is read and
written in the same cycle.

Slice end lookahead
-------------------

A damaged slice can decode past the first macroblock of the next slice, so
every slice record carries the first macroblock of the next slice of the same
picture (``end_mb_valid`` and ``end_mb``, rule in ``design.rst``, Errors and
concealment). Because the record goes out before the slice data, the next
header must be found before the slice data is read. ``ntv_nal_ahead`` reads the
DECODE buffer a second time, from ``job.addr``, through the parameter set read
port (parameter set reads have priority, and the responses are returned in
request order). It keeps up to 8 bursts in flight into a 16-beat buffer,
searches each beat for start codes at 32 bytes per cycle plus one cycle per
start code, and queues the first 24 bytes of every slice NAL unit (types 1 and
5, ``forbidden_zero_bit`` 0) in a four-entry header queue, followed by an end
marker when the buffer is done. Both passes split the buffer at the same
``00 00 01`` sequences, so the queue holds the slice NAL units the parser will
meet, in the same order.

``ntv_nal_peek`` drops the queue entry of each slice the parser starts. The
entry then at the front belongs to the next slice NAL unit. It removes
emulation prevention bytes one byte per cycle while the parser reads the
current header, reads first_mb_in_slice, slice_type and pic_parameter_set_id,
and, once the current header is complete, frame_num, field_pic_flag and
bottom_field_flag with the current slice's sequence. The SLICE event waits for
this result, which is ready at most three cycles after the header.

These details complete the rule of ``design.rst``:

* A header whose fields run past the end of its NAL unit, or past the first 24
  bytes, or with an Exp-Golomb code of 32 or more leading zeros, belongs to
  another picture.
* A next slice whose first macroblock address (first_mb_in_slice times
  1 + MbaffFrameFlag, as ``first_mb`` of the slice record counts it) is 36,864
  or more belongs to another picture.
* The end marker, and a flush at a job end or a fence, give ``end_mb_valid``
  0.

The second pass costs one read of the bitstream. A slice waits for its
record until the lookahead has passed its data, which happens at the read
rate of the buffer. Within a picture this is hidden behind the decoding of the
slice before, so only the first slice of each DECODE job waits, for about its
size divided by the read rate (8 bursts of 64 bytes per memory round trip).

Range checks
------------

A slice is bad when a read runs past the end of the NAL unit or a field is out
of range:

==================================  ===============================================
field                               limit
==================================  ===============================================
``first_mb_in_slice``               below the picture size (halved for fields and MBAFF)
``slice_type``                      0 to 9, not SP or SI, I in IDR pictures
``pic_parameter_set_id``            0 to 255, stored and usable with a usable SPS
``frame_num``                       0 in IDR pictures
``idr_pic_id``                      0 to 65,535
``redundant_pic_cnt``               0 to 127
``num_ref_idx_active_minus1``       15 for frames, 31 for fields, also when inferred from the PPS
modification count                  ``num_ref_idx_active`` + 1
``abs_diff_pic_num_minus1``         below MaxPicNum
``long_term_pic_num``               0 to 31
weight denominators                 0 to 7
weights and offsets                 -128 to 127
MMCO count and operation            32, operations 0 to 6
``long_term_frame_idx``             below ``max_num_ref_frames``
``cabac_init_idc``                  0 to 2
slice QP                            0 to 51
``disable_deblocking_filter_idc``   0 to 2
alpha and beta offsets              -6 to 6
``cabac_alignment_one_bit``         all ones
==================================  ===============================================

Context reset
-------------

``nal_done`` tells ``ntv_host`` that ``ntv_nal`` holds no work of the
context under reset. It is given once all of the following hold, and it
follows them by one cycle:

* no job of the context is in the parser, counted from its stream job beat to
  its JOB_END item, and no stream job beat of the context is offered,
* the lookahead holds no scan, read or waiting job of the context,
* the parameter set writer holds no record of the context and no copy back of
  it is due,
* no parameter set load of the context is waiting or running,
* the context's parameter set state was cleared in that cycle.

So ``nal_done`` covers every slice, event, record word and slice data word of
the context's jobs, and every read and write that ``ntv_nal`` can still issue
for it. A transaction that has been taken by ``ntv_mem`` is covered from then
on by the context's busy flag in ``ntv_mem``.

While the fence is held for the context of the job in progress, the parser
stops committing parameter sets, skips the job's remaining NAL units and does
not report its JOB_END. A slice already started is finished, because its
event and data handshakes cannot be withdrawn. Its event goes out with
``end_mb_valid`` 0, because the lookahead is flushed, and ``ntv_dpb`` rejects
it. Later jobs of the context that are already in the stream are dropped in
the same way.

The other parts act as follows when the fence names their context:

==================  ===========================================================
part                action
==================  ===========================================================
record writer       Finishes the burst it has offered to ``ps_wr`` (a valid
                    request must be held until it is taken) and drops the rest
                    of the record. A record of the context is not started.
copy back           Is not started.
loader              Leaves its wait for earlier writes without a read. A
                    running load issues no further read, takes the responses
                    of the reads it has issued and marks no entry valid, so
                    the slice activation fails.
lookahead           Is flushed. A job of the context that waits for the
                    previous scan to drain is dropped.
==================  ===========================================================

A record cut short in memory is never read again. The fence clears the
context's stored flags, so a record is loaded only after a later parameter set
of the same id has been committed and written in full (a load waits for every
earlier write to have its response). The on-chip copies of the context are
invalidated by the same clear.

A JOB_END item waits until the record writer has issued every burst of the
job, so every transaction of a job is counted in ``ntv_mem`` before the job
can retire. A JOB_END also drops a lookahead job that is still waiting to
start.

``ntv_nal_check`` asserts that, once ``nal_done`` has been given and while the
fence is held, no event, slice, read or write of the context is offered
(``a_fence_no_event``, ``a_fence_no_slice``, ``a_fence_no_read`` and
``a_fence_no_write``). ``ntv_nal_store_check`` asserts that a load of a fenced
context never starts, issues no read that was not already offered and marks no
entry valid (``a_fence_no_load``, ``a_fence_load_stops``), and that the
writer offers no new burst of a fenced context (``a_fence_no_burst``).

Verification
------------

``make test-nal`` runs the cases below and the 19 streams of ``dv/tests/cases`` named in ``NAL_TEST_STREAMS`` (``dv/nal/test.mk``), one or two for each header feature. ``make test-nal-long``, part of ``make long``, runs every stream except the 1080p ``perf_*`` streams, which take minutes each here and run through the whole decoder in ``make perf``.
The cases written here run on two seeds (seed 2 with random beat sizes and 60%
ready on every output), the stream files once on seed 2. Streams are made with
ffmpeg and libx264 into the build folder. Expected fields come from ffmpeg's
``trace_headers`` bitstream filter, the slice data bits from the stream bytes
(trailing zero bits removed), and ``end_mb_valid`` and ``end_mb`` from the rule
above applied to the stream bytes. The testbench places every DECODE buffer in
its memory model at a different byte offset for the lookahead reads. Its
stand-in picture manager gives each verdict 0 to 6 cycles after the event and
rejects every third good slice in main_b and every fourth in two_ctx. A
rejected slice must carry no words and no data.

=============  ===================================================================
case           content
=============  ===================================================================
baseline       Constrained Baseline, CAVLC, POC type 2, two slices per picture
poc1           the baseline stream with its SPS rewritten to POC type 1
main_b         Main, CABAC, B pictures, explicit weights, list modification
high_cqm       High, 8x8 transform, default matrices by fall-back, B pyramid, MMCO
two_ctx        baseline and main_b interleaved on contexts 0 and 1 (record reads)
damaged        truncated slice header, slice QP out of range, damaged SPS repeat,
               a NAL unit with ``forbidden_zero_bit`` set, a data partition NAL
padding        main_b with 0, 1, 40 and 3,000 ``cabac_zero_word`` after its slices
no_vui         main_b with its SPS at level 1.0 and without VUI, so ``dpb_frames``
               comes from H.264 Table A-1 (4 frames)
l1_default_31  main_b with ``num_ref_idx_l1_default_active_minus1`` 31 in its PPS
reset          ``rst_n`` asserted in the middle of main_b (reads outstanding), then
               OPEN and baseline offered in the first cycle out of reset
header_gap     main_b with every stream beat ended after a NAL header byte and the
               next beat held back 40 cycles, so header fields wait for their bits
vui_full       Main with every VUI part that x264 writes: video signal type, colour
               description, chroma location, timing, NAL HRD parameters and
               bitstream restriction
vui_more       vui_full with an extended SAR, overscan information, and its HRD
               parameters moved from NAL to VCL
header_errors  40 Main CABAC pictures in which 32 slices break one range rule of
               their header each (slice type, PPS id missing, unusable or out of
               range, first_mb_in_slice, idr_pic_id, frame_num of an IDR, active
               reference counts, list modification, MMCO, cabac_init_idc,
               deblocking fields, weight tables), and 34 SPS and PPS repeats that
               break one range rule each and must be dropped, or are stored as
               unusable (Extended profile, slice groups) and refused at activation
=============  ===================================================================

``NAL_STREAMS="name ..."`` limits the stream files to the ones named, as
``make coverage`` does.

All runs pass. The context reset fence is run by the ``ntv_dpb`` test (case
fence and the ``fence_*`` cases listed in ``dpb.rst``). Field pictures and
MBAFF streams have not been run.
