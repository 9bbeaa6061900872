Picture manager (ntv_dpb)
=========================

``ntv_dpb`` turns the job and slice events of ``ntv_nal`` into ring records
for ``ntv_mbsyn``, manages the decoded picture buffer of every context and
reports PIC entries and job results to ``ntv_host``. It works on one event at
a time. Its modules are:

=================  ================================================================
module             function
=================  ================================================================
``ntv_dpb``        event sequence, picture registers, verdicts, fence rules
``ntv_dpb_table``  DPB table, per-context state, slot flags, table RAM swap,
                   bumping and allocation steps
``ntv_dpb_scan``   registered table search for bumping, sliding window,
                   concealment and free slots
``ntv_dpb_mark``   MMCO operations, sliding window and marking of the current picture
``ntv_dpb_poc``    picture order count, types 0, 1 and 2
``ntv_dpb_list``   reference list initialization and modification
``ntv_dpb_rec``    picture, slice, conceal-run and end records
``ntv_dpb_desc``   picture descriptor writes and the geometry of first fields
``ntv_dpb_out``    output queue and PIC entries
``ntv_dpb_jobs``   job accounting and results
=================  ================================================================

The sequence in ``ntv_dpb`` owns the step (``dpb_state_e``) and the picture
registers. ``ntv_dpb_table`` owns every table entry, the per-context state and
the slot flags, and updates them from the step, so each register has one
writer.

DPB table
---------

The table has 32 entries (``dpb_entry_t``), separate from the slots: whether
an entry is used, the slot it points at, whether it is a non-existing frame,
which fields it holds, its PIC entry structure, the short-term and long-term
marking of each field, the long-term frame index, whether it still
needs output, frame number, both POCs, decode serial number, the tag of the
DECODE that carried it and its concealed macroblock count. The table of the
context in work is held in flops (32 entries of 171 bits), because every step
searches all entries at once. When a job of another context starts, the
32 entries are written to a 512-entry table RAM (``ntv_ram_sp``) and those of
the new context are read back, which takes 66 cycles. Per context, flops keep
the picture order and frame number state of the previous picture, the serial
counter, the first field that waits for its second field, and the output order
of the slots. Per context and slot, flops keep three
flags (reconstructed, waiting for its PIC entry, and released by a picture that
is still in the back end) and the count of its descriptor writes that wait for
their response. The count goes up to two, because the descriptor is written
after each field of a pair, and the first field's response can come after the
second field's write.

The table search (``ntv_dpb_scan``) is a set of balanced trees over the 32
entries. The middle level of every tree (8 nodes) and the results are
registered, so the results describe the table, flags and picture registers of
two cycles before. A step that uses them waits while they are stale, that is
while any of their inputs changed at one of the last two clock edges: in the
first two cycles of every step, in the two cycles after a bump output or an
allocation attempt, and, for the free slot search only, in the two cycles
after a reconstruction report, a PIC entry, a descriptor response or the end
of a release of the loaded context. The wait costs two cycles per step and
per output picture and never depends on another unit.

Pictures
--------

A SLICE event starts a new picture when no picture is open, when
``first_mb_in_slice`` is 0 (there is no ASO), or when any field that H.264
7.4.1.2.4 compares differs from the open picture. The open picture is then
finished first. A new picture goes through these steps:

1. Its POC is computed (``ntv_dpb_poc``). The previous picture state of the
   context is registered in the first cycle and the counts are formed in the
   next, because the context select is too deep to share a cycle with the
   sums. Type 1 then divides (absFrameNum - 1) by the cycle length with a
   32-step restoring divider and sums the offset table read from ``ntv_nal``
   one entry a cycle.
2. An IDR picture unmarks every reference. The pictures still waiting are
   output in POC order unless ``no_output_of_prior_pics_flag`` is set, in which
   case they are dropped.
3. A gap in ``frame_num`` (H.264 8.2.5.2) adds non-existing frames, with the
   sliding window and bumping before each (see Frame number gaps).
4. A free table entry and a free slot are allocated (see below) and the
   picture record is written.

Each slice then waits until ``ntv_mbsyn`` has reported every earlier slice of
the picture, writes a conceal-run record for any macroblocks between the end of
the last reported slice and its own first macroblock, builds its lists and
writes its slice record: word 0 with ``slice_num``, words 1 to 7 passed from
``ntv_nal``, list words 8 to 39 and weight words 40 to 55 passed from
``ntv_nal``. Slice events are accepted only once their picture is started, so
the POC type 1 table in ``ntv_nal`` still belongs to their SPS.

Frame number gaps
-----------------

A non-existing frame is a short-term reference entry that points at the slot,
POCs and serial number of the most recent decoded reference picture, taken
before the first gap frame is walked, so it holds that slot and uses no slot of
its own. With ``max_num_ref_frames`` 1 the sliding window unmarks that picture,
and the gap frame then keeps its slot from being allocated until the gap frame
is unmarked in turn. A gap frame is flagged errored when
``gaps_in_frame_num_value_allowed_flag`` is 0. It has no PIC entry and never
waits for output, but it counts towards the DPB fullness of bumping while it is
a reference. When the DPB holds no decoded reference picture, no gap frame is
added.

The gap frames are walked in ``frame_num`` order from PrevRefFrameNum + 1, and
each takes three steps, as H.264 C.4.2 requires:

1. The sliding window runs, with FrameNumWrap counted from the gap frame's
   ``frame_num``.
2. While the DPB is full (as many used entries as the bumping DPB size) and a
   picture waits for output, bumping outputs the waiting picture with the
   smallest POC, so a picture waiting for output can leave ahead of the picture
   that follows the gap.
3. The gap frame is added.

A gap can be MaxFrameNum - 1 frames long, but only its first frames can output
a picture. Once a gap frame has been added while every short-term reference
lies in the frames walked so far (decoded pictures with a ``frame_num`` in
that range included) and at least max(``max_num_ref_frames``, 1) frames are
marked, each later gap frame only slides out the oldest short-term reference.
From then on the references that are slid out leave in the same order whatever
the ``frame_num`` of the frames walked, and after as many frames as there are
short-term references, every reference slid out is a gap frame that waits for
no output, so the fullness stays where the last bumping left it. The walk
therefore skips ahead and walks only the last k frames of the gap, where k is
one more than the number of short-term references before that gap frame was
added. This outputs the same pictures in
the same order and leaves the same table (marking, frame numbers and the
entries used) as walking every frame, which the reference model does. Without
a decoded reference picture nothing is added, and the walk skips as soon as
every short-term reference lies in the frames walked or fewer than
max(``max_num_ref_frames``, 1) frames are marked.

Up to the skip, a gap frame that does not allow it either adds a reference
without sliding one out (at most 16 times) or leaves the oldest short-term
reference outside the frames walked, and the next gap frame slides that one out
or walks past it (at most 32 times). So the skip comes by the 49th gap frame,
and at most 33 follow it, which bounds the walk at 82 gap frames. A gap frame
takes three steps, and each step and each picture output waits the two cycles
of the table search. The bound checker asserts the bound
(``a_gap_walk_bounded``).

Field pictures
--------------

A field picture has the POC of its own parity in both POC fields of its
picture record. With POC type 0 that is the count from ``pic_order_cnt_lsb``,
with type 1 the expected count plus ``delta_pic_order_cnt[0]`` (and, for a
bottom field, ``offset_for_top_to_bottom_field``), and with type 2 the
temporary count, as in H.264 8.2.1.

A field is the second field of a pair when the previous picture of the context
was a first field with the same ``frame_num``, the opposite parity and the same
reference state (both reference fields or both non-reference fields), and the
field is not IDR (H.264 7.4.1.2.4) and carries no MMCO 5. H.264 3.30 excludes
such a field from a complementary reference field pair, so a field with MMCO 5
always starts a frame of its own, with its own slot and serial number, and the
first field before it stays unpaired (see the unpaired-field rule below). A
first field with MMCO 5 pairs with a second field of ``frame_num`` 0. The
second field skips the IDR, gap and allocation steps. It takes the table entry, slot and serial number of its first
field, and its picture record has ``second_field`` set. The macroblock count of
a field picture is half that of the frame, so conceal runs and the tail of a
field are counted in field macroblocks.

At the end of a first field the picture is marked and bumping runs as for a
frame, but a first field is never output at once (C.4.5.2) and never chosen by
bumping while it is open. At the end of a second field no sliding window and no
bumping run. The field's POC is stored in the entry's POC of its parity, its
concealed macroblocks are added to the entry's count, and the entry's
structure becomes a field pair. The descriptor is written after each field with
the entry's structure, POC and count, so the PIC entry of the pair is written
once, after the second field, with structure 3 (field pair) and the smaller of
the two POCs. A first field that is output without its second field has
structure 1 (top) or 2 (bottom).

Both fields of a pair share one slot and one serial number, so the report of
the first field on ``ntv_picdone_if`` cannot stand for the pair. When the second
field (decoded or concealed) starts while its first field is still in the back
end, the next report for that slot is taken as the first field's, and the slot
stays unreconstructed until the report of the second field. When the first
field is already reconstructed, the slot is marked unreconstructed again and
the context's last finished serial number is set back by one. A slot released
while the second field is decoded (by its marking, or by a later IDR or gap)
is therefore held until the second field is reconstructed too, and the PIC
entry of the pair is sent only then.

MMCO 5 in a field
~~~~~~~~~~~~~~~~~

After a field with MMCO 5 is decoded, the field's own POC becomes 0
(tempPicOrderCnt is the field's POC, H.264 8.2.1), prevPicOrderCntMsb and
prevPicOrderCntLsb become 0, FrameNumOffset of the next picture starts from 0,
and the frame counts as frame_num 0 for the gap check, FrameNumWrap and the
pairing rule. The table entry then holds frame_num 0.

* In a first field both POCs of the entry become 0, and the field pairs with a
  second field of ``frame_num`` 0. Bumping runs until no other picture waits for
  output, as for a frame.
* A field with MMCO 5 that follows a first field of the opposite parity and the
  same ``frame_num`` is not its second field, because H.264 3.30 excludes such
  a field from a complementary reference field pair. The open first field is
  completed as an unpaired field (below), and the field with MMCO 5 is the
  first field of a new frame, with its own table entry, slot and serial
  number, as in the bullet above.

Unpaired fields
~~~~~~~~~~~~~~~

A first field whose second field never arrives is completed from the field
that is present. When its context starts a picture that is not its second
field, or runs a FLUSH, the missing field is finished before anything else of
that picture or flush. These records are written for it:

1. A picture record with the parity opposite to the first field,
   ``second_field`` 1, ``idr`` 0, the slot, serial number and both POCs of the
   first field's table entry, the ``frame_num`` (as ``pic_num``, 0 after
   MMCO 5) and ``nal_ref`` of the first field, and the width, height and chroma format of
   the first field's SPS with ``frame_mbs_only`` 0 and ``mbaff`` 0, because a
   field is never an MBAFF frame.
2. One conceal-run record from macroblock 0 over every macroblock of the field
   (half the frame's macroblocks), mode temporal, whose ``ref_pic`` is the first
   field: valid, its slot, serial number and POCs, its parity, ``long_term``
   set when either field of the entry is long-term, ``errored`` from the entry,
   and ``substitute`` 0.
3. An end record whose ``errmb`` is the field's macroblock count, with 0
   slices and 0 bad slices.

Then the descriptor is written again. The entry's fields, marking, error flag
and structure stay as they are, so the PIC entry keeps structure 1 (top) or 2
(bottom) and names the field that was decoded, and the entry's ``errmb`` gains
the field's macroblocks. No marking, sliding window or bumping runs for the
concealed field, and it never serves as a reference. The job that is being
processed at that moment (the DECODE that starts the next picture, or the
FLUSH) ends CONCEALED, and its result waits until the concealed field is
reconstructed. A CLOSE or a context reset drops an unpaired field
without completing it.

The back end decodes the run like any concealed macroblocks. With no motion
around them, every macroblock predicts from the co-located macroblock of the
present field with a zero vector, so before deblocking each missing luma line
repeats the line of the present field with the same field line number. The
chroma lines take the vertical offset of H.264 Table 8-10 between fields of
opposite parity, as every field prediction does, so they are interpolated
rather than copied. The error map rows of the missing parity are written as
concealed. The geometry of the first
field is kept per context in a 16-entry RAM, written when a first field is
marked, because the picture registers may have served other contexts by the
time the field is completed.

Slice verdicts
--------------

Every good SLICE event gets exactly one verdict on ``ntv_fe_evt_if``, and
``ntv_nal`` sends the slice record words and the slice data only after an
accept. A reject makes ``ntv_nal`` skip both, so a slice that is dropped here
never reaches ``ntv_mbsyn`` as data. A slice is rejected, and counted bad in
its job and picture, when:

* its SPS needs more than ``slots - 2`` reference frames or more bytes per slot
  than OPEN gave (the job also ends UNSUPPORTED),
* it belongs to the open picture and its first_mb_in_slice repeats or goes back
  from the last accepted slice of that picture (decided when the event is
  taken),
* its first macroblock lies before the end of the slices ``ntv_mbsyn`` has
  reported for the picture,
* its context is reset while it waits for the results of earlier slices.

An accept is given when the results of every earlier slice of the picture are
in. A first_mb_in_slice of 0 always starts a new picture, because there is no
ASO.

The verdict cannot wait on the data of its own slice, so it cannot form a
cycle with ``ntv_mbsyn``. It depends on the event itself, the DPB table, a free
slot when the slice starts a picture, and the results of earlier slices. A free
slot depends only on pictures that are already complete in the ring and on PIC
entry writes. ``ntv_nal`` has sent the last data word of every earlier slice
before it parses the next header, so ``ntv_mbsyn`` can finish those slices and
report them without anything more from ``ntv_nal``. ``ntv_mbsyn`` in turn
waits only for ring space, which the back end frees from records that are
already written. The bound checker asserts that no other event is taken and no
record word moves between a good SLICE event and its verdict.

A picture ends at the first slice of the next picture or at the end of its
job. The tail of the picture not covered by a good slice gets a conceal-run
record, then the picture is marked, bumping runs, the end record is written
and the 64-byte picture descriptor is written to the slot. The descriptor
carries the POC that the PIC entry will report, so a picture with MMCO 5 has
POC 0 there, while its picture record keeps the POC it was decoded with
(H.264 8.2.1).

Concealment uses the most recent decoded reference picture (temporal) or,
without one, spatial concealment. In a frame picture the conceal-run record
names the reference with parity frame. In a field picture it names one field
of that reference: the field of the current field's parity where the
reference holds it, and the other field where it does not (the reference is
an unpaired first field, or the first field of the current frame when the
current field is its second field). The copy therefore never reads a field
that was not decoded.

``slice_num`` in word 0 of a slice record counts the slice records of the
picture from 0. A slice header that cannot be parsed (a SLICE event with
``bad`` set) does not count, because the decoder cannot tell which picture it
belonged to. It still counts as a slice and a bad slice of its job in DONE,
and of the picture that is open when it arrives in that picture's end record.
A slice that a verdict rejects as a repeat or an overlap has no slice record
either, so it does not count in ``slice_num``, but it counts as a bad slice of
its job and picture.

Marking follows H.264 8.2.5 and is kept per field: IDR pictures become short-term or, with
``long_term_reference_flag``, long-term index 0. An MMCO 1, 2 or 3 that names
no picture in the DPB, and an MMCO 3 or 6 whose long_term_frame_idx is beyond
MaxLongTermFrameIdx, is skipped and makes the job CONCEALED. Other reference pictures use
MMCO 1 to 6 in order when ``adaptive_ref_pic_marking_mode_flag`` is set, or
else the sliding window, which unmarks the short-term reference with the
smallest FrameNumWrap once ``max(max_num_ref_frames, 1)`` frames are marked.
A frame counts when either of its fields is marked, and the sliding window
unmarks both fields. Damage can leave two short-term frames with the same
frame_num (a damaged slice that starts a picture of its own), and then MMCO 1
and 3 in a frame act only on the one decoded last. In a field picture, MMCO 1 and 3 name a field by its
field picture number (2 * FrameNumWrap + 1 for the parity of the current field,
2 * FrameNumWrap for the other) and MMCO 2 by 2 * LongTermFrameIdx + 1 or
2 * LongTermFrameIdx in the same way. MMCO 3 gives the field the index and
keeps the other field of its frame long-term only if it holds the same index.
A second field runs no sliding window. Without MMCO it takes the marking of its
first field, short-term or long-term.

Lists follow H.264 8.2.4. P lists are ordered by descending PicNum then
ascending LongTermPicNum, B lists by POC before and after the current picture
then long-term, and list 1 has its first two entries swapped when it equals
list 0. Damage can leave a reference frame with the POC of the current frame
(a damaged slice that starts a picture of its own), which H.264 8.2.4.2.3 does
not place. A frame list counts such a frame as after the current picture in
list 0 and as before it in list 1, so it leads the second part of either list.
A frame list takes only frames whose two fields are both short-term or
both long-term. For a field picture the same sort runs on every frame with a
marked field, with a POC equal to the current one counted as before it in list
0. The frame list is then split by parity, one field per cycle, alternating
from the current parity, first the short-term frames and then the long-term
frames (H.264 8.2.4.2.5). When one parity runs out, the remaining fields of the
other follow in order. The short-term frames are sorted in one pass and the
frames with a long-term field in a second pass, so a frame with one short-term
and one long-term field takes part in both, each field with its own marking.

``ntv_dpb_list`` sorts by rank, not by repeated minimum search. A pass first
forms the sort key of every table entry (a class of two bits and a value of
32 bits) and registers all 32 keys in one cycle. The candidates are then taken
one per cycle through a three-stage pipeline that shares one set of 32
comparators:

=====  ==================================================================
Stage  Work
=====  ==================================================================
1      take the lowest candidate not yet ranked and read its key
2      compare its key with every registered key, ties going to the lower
       entry
3      count the candidates ahead of it and write it at the pass's first
       list position plus that count
=====  ==================================================================

The order equals that of a repeated minimum search with ties to the lower
entry. The table index is not seen at the ports, so the interface
specification leaves the order of equal POCs open (see its error map). The most recent decoded picture, which replaces a missing entry, comes
from a tree registered after its third level and is ready two cycles after the
start. Modifications (``modification_of_pic_nums_idc`` 0 to 2) go through a
four-stage pipeline at one per cycle: the picture number prediction, the
picture number, the match against the table and the insertion into the list.
Only the first stage feeds back on itself, and the insertion is the only stage
that reads the list, so consecutive modifications do not wait on each other.
The finished lists leave through the table lookup two entries per cycle, one
of each list.

==========================  ===================================================
Step                        Cycles
==========================  ===================================================
sort pass                   4 + candidates, or 2 without candidates
field split                 1 + fields placed + 2
modifications of a list     4 + operations, or 1 without operations
output                      32
intra slice                 2 before the output
==========================  ===================================================

A P frame slice with 16 reference frames and no modification takes 56 cycles,
and a B field slice with 16 reference frames, both fields short-term, and 8
modifications per list takes about 175. Lists are built once per slice, so this is small next to
the 163-cycle budget of each macroblock of the slice.

In a field picture a modification counts field picture numbers as MMCO does,
with CurrPicNum = 2 * frame_num + 1, and the entry it inserts carries its
parity.
A list entry with no picture behind it (a modification names a picture the DPB
does not hold, or the list is shorter than ``num_ref_idx_active``) is replaced
by the most recent decoded reference picture with ``substitute`` set. In a
field list the entry takes the field of that picture as a conceal run does: the
field of the current parity when it has been decoded, and the other field when
it has not. The second field of a frame whose substitute is its own first field
therefore names the first field and never the field being decoded. A
non-existing frame keeps the picture it points at and also has ``substitute``
set. ``errored`` is the error flag of the picture used. A slice whose lists
hold a substitute makes its job CONCEALED.

Slots and output
----------------

A slot is free when no used table entry points at it, its picture is reconstructed
(``ntv_picdone_if``) and every descriptor write of it has its response, its PIC entry
is not waiting, and it was not released by a picture that the back end has
not finished. Among free slots the one output longest ago is taken, so the
display has the most time to read it. Each context keeps its slots in the order
of their last PIC entry, oldest first, and a slot moves to the end when its PIC
entry is written. OPEN starts the order at slot 0. If no slot is free and nothing is pending that could free one,
the oldest short-term reference is unmarked, or else the oldest long-term one.

Bumping (H.264 C.4.5.3) runs after a picture is marked and before it is
stored, and before each gap frame is added (see Frame number gaps), with a DPB
of min(dpb_frames, slots - 2) frames that does not count the current picture.
``dpb_frames`` is that of the SPS of the picture being stored, whichever slice
event ends the picture (a slice that activates another SPS, or a bad slice
whose header fields are cleared).
While the DPB is full, the picture with the smallest POC that needs output is
output. When two waiting pictures have the same POC, which only
a damaged stream gives, the one decoded first (the smaller decode serial number)
is output first. The same rule holds for FLUSH and for the output at an IDR
picture, and a current picture is never output ahead of a stored picture with
the same POC. A non-reference current picture with a smaller POC
than every picture waiting is output at once without being stored
(C.4.5.2). Output pictures join a 16-entry queue, whose head is held in a
register of its own. The head is sent as a PIC entry once its picture is
reconstructed and every descriptor write of its slot has its response, and it
counts as output when ``pic_done`` returns.

A slice whose SPS needs more than ``slots - 2`` reference frames, or more
bytes per slot than OPEN gave, is bad and its job ends UNSUPPORTED. So does a
slice that ``ntv_nal`` reports bad because its SPS or PPS is unusable.

Jobs
----

Every job gets one result on ``ntv_cmpl_if``. OPEN and CLOSE empty the
context's table. FLUSH outputs every waiting picture in POC order and empties
the table. A job's result is sent once its JOB_END has been processed, every
picture it started is reconstructed and every PIC entry it caused has been
written, so the result of a FLUSH follows its PIC entries. The status is, in
this order of precedence, TIMEOUT (the back end gave up on a picture of the
job by itself), UNSUPPORTED, CONCEALED (a macroblock of the job was
concealed or a slice was bad, even one that started no picture, or a reference
was substituted: a frame_num gap that the SPS does not allow, also when no list
uses its frames, a substitute list entry or a bad MMCO) or OK, with the job's
slice and bad slice counts.

Abandoned pictures
------------------

``ntv_picdone_if`` reports an abandoned picture with ``aborted`` set. It also
sets ``timeout`` when the back end gave up on the picture by itself, on its
watchdog or on a record it cannot parse. A context reset of the picture's
context, or an error response to one of its ring records, abandons it with
``timeout`` clear. When the report names a running job of the named context,
``ntv_dpb``:

* marks the context abandoned, so that the head of the output queue is dropped
  without a PIC entry while it belongs to the context, and no PIC entry of the
  context is written until its fence,
* holds back the result of every job of the context until the fence,
* with ``timeout`` set, marks the picture's job for TIMEOUT and sends its
  result, which is not held back.

A report of a job that a fence has already ended changes nothing. Every cause
leads to a fence of the context. The TIMEOUT result makes ``ntv_host`` fence
it, an error response makes ``ntv_host`` fence it whatever ``ntv_dpb`` does,
and a context reset is a fence already. The fence ends the held jobs ABORTED,
except the job of the error response, which ends BUS_ERROR. A TIMEOUT result
for a job that a fence has already ended starts no second fence.

The picture's slot counts as reconstructed, so the front end can finish the
job. Its table entry stays until the fence, and pictures that the front end
decodes from it in the meantime are dropped from the output in the same way.

Context reset
-------------

On a context reset, ``dpb_done`` is raised when the manager is between
events and no entry of the context is left in the output queue, and the
context's table, flags and abandoned mark are cleared at that time. Every job
of the context is made inactive then, because ``ntv_host`` ends the ones that
have not reported, and a late result could otherwise meet a reused job number.
A wait of the reset context for slice results, for the end of a picture or for
a free slot is given up first, because the fence drops the work it waits for.
A slice record already taken has its remaining record words drained.

The fence can complete in the cycle in which ``dpb_done`` rises, so no result
of the reset context is loaded into the result register while ``dpb_done`` is
high, and ``dpb_done`` stays low while a result of the context is offered to
``ntv_host``. A result of a job of the reset context is therefore either taken
during the fence or never presented. A picture of the reset context that the
manager is ending when the fence arrives finishes its end sequence without
writes. ``ntv_mbsyn`` drops its records, the output queue drops its PIC
entries, and its descriptor write is skipped unless it was already offered.

Once ``dpb_done`` has risen and while the fence is held, the bound checker
asserts that no record, descriptor write, PIC entry or result of the reset
context is offered (``a_fence_quiet``), and that no result of it follows in the
cycle after the fence (``a_fence_no_late_result``). It also asserts that no
descriptor write of the reset context starts during the fence
(``a_fence_no_new_desc``).

While the fence is held, ``ntv_dpb`` takes every job event (JOB_START or
JOB_END) of the reset context at once and drops it, so that job never starts
and never reports, and ``ntv_host`` ends it. The fence can wait for stream
data of the reset context that ``ntv_nal`` sends only after such an event (the
JOB_END of the failed job, or the JOB_START of a later job of the context
whose stream is already being read), so holding the event back would hang the
fence. In the cycle in which it drops a JOB_START, ``dpb_done`` is held low, so
``ntv_nal`` sees the fence on the job it starts and drops that job's data.

The job and slice events of every other context are taken as usual. A job
event of another context waits only while the reset context still has a
picture open or a slice result due in the picture registers, and both are
dropped in the first idle cycle of the fence. It is also taken while
``dpb_done`` is high, because the fence can be waiting there for stream data
that ``ntv_nal`` sends only after that event. A job that starts in the cycle
of ``dpb_done`` can reuse the job number of a job of the reset context, so the
reset leaves that job active. The bound checker asserts both rules
(``a_fence_own_jobs_dropped`` and ``a_fence_other_jobs_taken``, which requires
an event of another context to be taken within one cycle).

While the fence is held, the head of the output queue is dropped without a PIC
entry while it belongs to the reset context. An entry already offered to
``ntv_host`` stays offered until it is taken, because a valid is never
withdrawn.

While the fence is held, a slice event of the reset context is taken and
rejected, so ``ntv_nal`` can finish the dropped job. This includes the slice
whose new picture waited for a free slot: the event is not taken until the
picture record is written, so the wait returns to the idle state, where the
event is taken and rejected ahead of any other decision. A picture that the
reset context left open is dropped without a conceal run or end record. If the
slice result still due belongs to the reset context, the manager stops waiting
for it, whichever context it holds, because ``ntv_mbsyn`` drops that result.
The saved table of a reset context that is not loaded is marked invalid, so
the context's next job loads an empty table.

Picture state kept once
-----------------------

The open picture (``pic_open`` and its fields), the next expected macroblock
(``expected_mb``) and the count of slice results due (``results_due``) are
kept once, not per context. One copy is exact for these reasons:

1. ``ntv_nal`` sends the events of one job at a time, from JOB_START to
   JOB_END, so the events of two jobs never interleave at ``ntv_dpb``, even when
   the pictures of two contexts interleave at the front end.
2. A picture never outlives its job. JOB_END finishes the open picture, and the
   finish waits until ``results_due`` is 0. A picture is allocated with
   ``expected_mb`` 0, and results of earlier pictures are all in by then.
3. ``ntv_mbsyn`` reports slices in slice order, and a slice is counted in
   ``results_due`` only when its whole record is written, so every result that
   arrives belongs to the open picture.
4. When a fence drops the JOB_END of its job, the fence closes the open picture
   of that job and forgets the result due, which ``ntv_mbsyn`` drops too. Both
   happen before a job event of another context is taken during the fence.

The bound checker asserts the consequence (``a_job_start_clean``): a JOB_START
is taken only with no picture open and no slice result due.

A field pair spans two jobs, but the state it needs between its fields is per
context (``field_open``, ``field_entry`` and the rest of ``ctx_state_t``).

Not supported yet
-----------------

MBAFF lists are not implemented.

Verification
------------

``make test-dpb`` drives ``ntv_nal`` and ``ntv_dpb`` together with
stand-ins for ``ntv_mbsyn`` (every slice decodes, with the macroblock count of
the reference model's slice, except in ``field_conceal``, where a slice that
the model ends early and follows with a conceal run is reported bad), the back end (pictures finish in order after 20
to 400 cycles) and the host (random PIC write delays). Every case is also
written as a command script for the reference model (``ntv_model``), one
DECODE per access unit with 16 slots of 1 MiB, and the model's results are the
expected values:

* every picture, slice, conceal-run and end record, word for word, except the
  job number of the picture record and the slice end fields of word 0
  (``end_mb_valid`` and ``end_mb``), which the model does not write yet and
  which are taken from the lookahead rule of ``nal.rst`` applied to the stream
  bytes,
* the PIC entries of each context in order (tag, slot, POC, errmb),
* the status and slice counts of every job result,
* the descriptor written to a slot before its PIC entry, whose POC must equal
  the entry's.

Descriptor writes are answered in order, one cycle after their last beat unless
a case holds them longer. A PIC entry written while a descriptor write of its
slot still waits for its response fails the case (``EARLY_PIC`` in the log).

The stand-in macroblock decoder also checks that slice data never arrives
without a slice record in front of it. Every case runs on two seeds.
``dv/dpb/run.sh BUILD CASE...`` runs only the named cases. The cases that
differ from the reference model are listed in ``dv/xfail.txt``, each with its
reason.

The stand-in host runs a context reset fence as ``ntv_host`` does. It raises
the fence on a case's trigger or on an error response to a write of a
context that is not under a fence, holds the stream before the next command
of a context under a fence (and every command behind it), and ends the fence
only when ``nal_done``, ``dpb_done`` and ``mbsyn_done`` are high, no read or
write of the context taken by the memory stand-in is without its response
(a write counts from its first beat), and no stream beat of a job of the
context is left to send. The stand-in macroblock decoder gives ``mbsyn_done``
only while it holds no slice record or slice data of the context. At the end
of a fence every unfinished job of the context gets an ABORTED result. From
then on, any event, parameter set read or write, ring record, slice data word
or error response of a job that the fence ended is logged as ``LATE`` and
fails the case. The memory stand-in can delay read responses
(``rd_latency``), hold the write port for ``wr_gap`` cycles after each burst,
as when other clients hold it, delay write responses (``wr_latency``) and
answer the writes of one context in one address range with an error
(``err_ctx``, ``err_low``, ``err_high``).

======================  ==========================================================
case                    content
======================  ==========================================================
baseline                POC type 2, P pictures, sliding window
poc1                    the baseline stream with its SPS rewritten to POC type 1
main_b                  POC type 0, B pictures, list modifications
high_cqm                B pyramid with MMCO 1 and reference B pictures
damaged                 two bad slices, conceal runs and CONCEALED results
damaged_sps             damaged with an SPS repeat of another frame size and a
                        data partition NAL unit
two_ctx                 two contexts interleaved job by job (table RAM swap)
fence                   two_ctx with a context reset of context 1 in mid-stream;
                        context 0 must match the model as without it
fence_alloc             two_ctx with 6 slots and a back end stand-in that takes
                        3,000 to 6,000 cycles per picture; context 1 is reset
                        while its new picture waits for a slot, the fence must
                        complete and context 0 must match the model
abort_error             two_ctx whose back end stand-in reports the second
                        picture of context 1 abandoned after context 0 has
                        decoded pictures, as on a record read error, with the
                        fence 1 or 4 cycles later: no TIMEOUT result, no PIC
                        entry of context 1 until the fence ends, context 0
                        must match the model
abort_timeout           abort_error with ``timeout`` set and the fence raised
                        by the TIMEOUT result: exactly that job ends TIMEOUT
unsupported             a High 10 stream on context 2 between baseline jobs on
                        context 0: UNSUPPORTED results, no pictures
repeated_slice          baseline with the second slice of every third picture
                        sent twice: the repeat is rejected and counted bad
repeated_counts         repeated_slice checked against the stream alone: one bad
                        slice and CONCEALED for every job with a repeat, OK for
                        the others, every picture output, no data without a
                        slice record
few_slots               baseline (three reference frames) opened with four
                        slots: every slice rejected, UNSUPPORTED results
no_vui                  main_b without VUI at level 1.0: the bumping DPB size
                        (4 frames) comes from the level
qcif_main_refs_b        stream file: several references and B pictures
qcif_main_wp_pyramid    stream file: weighted prediction and B pyramid
qcif_high_cabac_b_wp    stream file: High profile B pictures with weights
written_b_lists         stream file: MMCO 4 and 6, long-term references in B lists
written_marking         stream file: MMCO 1 to 6 and long-term list modification
written_gap_poc1        stream file: POC type 1 with a frame_num gap
written_gap_mmco5       stream file: frame_num gap and MMCO 5 in the same picture
                        (descriptor POC 0)
written_bad_refs        stream file: three list entries with one picture held,
                        MMCO 1 on a missing picture number, MMCO 3 with a
                        long-term index beyond MaxLongTermFrameIdx
written_gap_one_ref     stream file: ``max_num_ref_frames`` 1 with a frame_num gap,
                        opened with three slots
written_fields          stream file: IDR top field, P fields with lists of
                        alternating parity and modifications, a non-reference pair
written_b_fields        stream file: B fields between and after P field pairs
written_field_marking   stream file: MMCO 3, 4 and 6 on single fields, long-term
                        fields in the lists
written_field_mmco5     stream file: MMCO 5 in a top field, whose second field
                        has frame_num 0
written_paff_mixed      stream file: bottom-first IDR pair, frame pictures between
                        field pairs of either order
unpaired_fields         written_fields without fields 7 and 9: one unpaired field
                        is completed when the next picture starts, one at the
                        FLUSH
unpaired_two_ctx        unpaired_fields on context 1 interleaved job by job with
                        baseline on context 0
field_mmco5_second      written_fields with MMCO 4 and 5 in the second field of
                        frame 3, and the next pair at frame_num 1
field_mixed_marking     written_fields with MMCO 4 and 3 in field 5, so frame 1
                        has a long-term top and a short-term bottom field in the
                        lists of field 6
mmco2_missing           baseline with MMCO 4 and 6 in frame 2 (long-term index
                        0), MMCO 2 on long-term picture number 1, which no
                        picture holds, in frame 4, and on number 0 in frame 5
field_mmco3_index       written_fields with MMCO 4 (MaxLongTermFrameIdx 0) and
                        an MMCO 3 with long-term index 1 in field 5
field_mmco6_index       written_fields with MMCO 4 (MaxLongTermFrameIdx 0), a
                        legal MMCO 3 and an MMCO 6 with index 1 in field 5
field_conceal           written_paff_mixed with first_mb_in_slice 7 in a top
                        first field, its bottom second field and a bottom first
                        field, so each starts with a conceal run and its slice
                        ends early on a data error
fields_desc_slow        written_fields with every descriptor response held 2,000
                        cycles and that of a whole pair 30,000 cycles, so the
                        first field's response comes after the second field's
                        write and the pair is output while the second response
                        is due
gap_bump_unpaired       written_paff_mixed without the top field of frame 4, and
                        the non-reference frame after it at ``frame_num`` 9
                        and POC 14: the gap frames fill the DPB, so the
                        unpaired bottom field (POC 17) is output ahead of it
gap_bump_long           gap_bump_unpaired with the frame at ``frame_num`` 1, a
                        gap of 12 frames across the wrap, walked with the skip
damaged_poc_split       high_cqm with POC 10 in the second slice of the first
                        non-reference picture, which then starts a picture of
                        its own in the same job, and its third slice cut inside
                        the header, so a bad slice ends the job
fence_slice_header      short_slices (below) with read responses after 300
                        cycles; context 1 is reset while a slice header of it
                        waits for its parameter sets and its stream is done
fence_slice_event       short_slices; the reset comes while a slice event of
                        context 1 is offered
fence_slice_data        short_slices; the reset comes while slice data of
                        context 1 is offered
fence_sps_write         two_ctx with the SEI of context 1 moved between its SPS
                        and PPS, every write into context 1's SPS records
                        answered with an error and the write port held 300
                        cycles after each burst; the first error resets the
                        context during the SPS record write
fence_pps_write         as fence_sps_write for the PPS records of two_ctx
fence_ahead_wait        short_slices with a 6,000-byte filler job of context 2
                        before the last job of context 1 and read responses
                        after 300 cycles; context 1 is reset while its lookahead
                        job waits for the scan of context 2 to drain
fence_load_wait         short_slices with the write port held 300 cycles after
                        each burst; context 1 is reset while its parameter set
                        load waits for earlier writes
======================  ==========================================================

``short_slices`` is baseline on context 0 with its PPS in every job, and main_b
on context 1 with every job after the first cut to the first 48 bytes of each
slice, two context 0 jobs between context 1 jobs. The PPS repeats move context
1's parameter sets out of the on-chip copies, so its slices load them. The
fence cases pass when the fence completes (once, or once per failing job in
the error cases), nothing of a job it ended is ``LATE``, and context 0 matches
the model. Each slice result of these cases takes the model's macroblock count
of the next slice of its own context, because the fence drops slices of
context 1.
