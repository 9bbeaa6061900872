Design
======

The decoder has two halves joined by a syntax ring in memory. The front end parses the byte stream and writes one self-contained record per macroblock into the ring of the stream's context. The back end reads the records and runs them through a synchronized macroblock pipeline that writes deblocked, tiled pictures into DPB slots. The front end runs at most one picture ahead of the back end. Every unit connects to its neighbors through a SystemVerilog interface declared in ``rtl/if`` with the shared types of ``ntv_pkg``. The software-visible behaviour is specified in ``interface.rst``.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
   * - ``ntv_host``
     - Registers, command fetch, context table, dispatch, in-order retire, completion writer, stream DMA, interrupt
   * - ``ntv_mem``
     - The AXI4 master: arbitration of 6 read and 6 write clients, outstanding tracking, error attribution, write guard
   * - ``ntv_nal``
     - Start codes, emulation prevention, parameter sets, slice headers
   * - ``ntv_dpb``
     - POC, reference marking, lists, slot allocation, bumping, concealment decisions, PIC entries
   * - ``ntv_mbsyn``
     - Macroblock syntax (CAVLC, and CABAC through ``ntv_cabac``), neighbor line buffers, ring writer
   * - ``ntv_cabac``
     - Context store and the two-bin speculative arithmetic decoder
   * - ``ntv_bectl``
     - Ring reader, record broadcast, pipeline sync, picture barriers, watchdog
   * - ``ntv_mvp``
     - Motion vector prediction, direct modes, motion store
   * - ``ntv_refc``
     - Reference address mapping, bank-interleaved block cache, request buffer
   * - ``ntv_inter``
     - Luma and chroma interpolation, weighted prediction
   * - ``ntv_itq``
     - Dequantization and inverse transforms
   * - ``ntv_intra``
     - Intra prediction, I_PCM, reconstruction
   * - ``ntv_dbf``
     - Deblocking, tiled write-back, error map

Front end flow
--------------

``ntv_host`` hands each dispatched command to ``ntv_nal`` as a job beat on ``ntv_stream_if``, followed for a DECODE by its bytes, 32 per beat. ``ntv_nal`` sends ``ntv_dpb`` one event per job start, slice header and job end on ``ntv_fe_evt_if``, and the slice data RBSP to ``ntv_mbsyn`` on ``ntv_bits_if`` with the stop bit removed. ``ntv_dpb`` completes each slice record with the reference lists and hands whole records to ``ntv_mbsyn`` on ``ntv_recw_if``. ``ntv_mbsyn`` is the only writer of the ring. It appends every record it is given and, after each slice record, decodes that slice's macroblocks. A macroblock record is committed only when the macroblock decoded without error. When a picture record is written, its ring position goes to ``ntv_bectl`` through the two-entry picture queue (``ntv_picq_if``). The queue holds the picture that the back end decodes and the next one, so the front end decodes picture N while the back end decodes picture N-1, and it waits at the picture record of N+1 until the back end has finished N-1.

Ring records
------------

The ring is a byte FIFO of 32-byte words. Byte 0 of every record is its kind and byte 1 its length in words. The layouts are the packed structs of ``ntv_pkg``, whose first field is the most significant, so a word's byte 0 holds bits 7 to 0 of the struct.

.. list-table::
   :header-rows: 1

   * - Record
     - Words
     - Contents
   * - Picture (``pic_rec_t``)
     - 1
     - Context, job, slot, size in macroblocks, structure, POCs, serial number
   * - Slice (``slice_rec_t``)
     - 56
     - Word 0 slice and parameter-set fields, words 1 to 7 resolved scaling lists, words 8 to 23 list 0, words 24 to 39 list 1 (``ref_entry_t``, two per word), words 40 to 55 explicit weights (``weight_entry_t``, four per word)
   * - Macroblock (``mb_rec_t``)
     - 1 to 57
     - Word 0 header, then four MVD words for ``MB_INTER``, then ``coef_count`` coefficient pairs eight per word, or twelve PCM words for ``MB_IPCM``
   * - Conceal run (``conceal_rec_t``)
     - 1
     - First macroblock, count, temporal or spatial, and the reference to copy from
   * - End (``end_rec_t``)
     - 1
     - End of picture with its error and slice counts
   * - Abort
     - 1
     - The picture is dropped by the back end without writes

Scaling words hold the six 4x4 lists (Intra Y, Cb, Cr, then Inter Y, Cb, Cr), two per word, and the Intra Y and Inter Y 8x8 lists in two words each, all in raster order after the inverse zig-zag scan. MVDs are stored per luma4x4BlkIdx at the first 4x4 block of each partition or sub-partition, list 0 in words 1 and 2 and list 1 in words 3 and 4. Coefficient pairs give the raster position after the inverse (frame or field) scan, so the back end never needs the scan order. Block ids 0 to 15 are luma 4x4 blocks (for an 8x8 transform, block 4k holds the whole 8x8 block k with positions 0 to 63), 16 is the Intra16x16 DC block, 17 and 18 the chroma DC blocks, 20 to 23 the Cb AC blocks and 24 to 27 the Cr AC blocks.

Back end pipeline
-----------------

The back end is the synchronized pipeline of the thesis High-Performance Video Codec Chip Architecture Design (section 3.3.3). ``ntv_bectl`` raises the pulse on ``ntv_sync_if`` in the cycle after every stage has finished its macroblock and has room for its output, and every stage starts its next macroblock on that cycle. The pulse comes from flops, one copy per stage.

.. list-table::
   :header-rows: 1

   * - Step
     - Prediction path
     - Residual path
   * - 0
     - record fetch and broadcast, co-located prefetch
     - record fetch and broadcast
   * - 1
     - ``ntv_mvp``
     - buffered in ``ntv_itq``
   * - 2
     - ``ntv_refc`` lead
     - buffered in ``ntv_itq``
   * - 3
     - ``ntv_refc`` lead
     - ``ntv_itq``
   * - 4
     - ``ntv_inter``
     - buffered in ``ntv_intra``
   * - 5
     - ``ntv_intra`` and reconstruction
     - ``ntv_intra`` and reconstruction
   * - 6
     - ``ntv_dbf`` and write-back
     - ``ntv_dbf`` and write-back

Record words are broadcast on ``ntv_recbc_if``. Slice words carry a slice slot from 0 to 7, so up to eight slices can be in the pipeline at once, and every stage keeps the slice fields it needs per slot. Macroblock words belong to the macroblock that enters step 0 at the next pulse, and each consumer buffers them until its own step. Stage outputs go into the next stage's banked buffer through ``ntv_mbbuf_if``, and the bank toggles on every pulse on both sides. ``ntv_refc`` is not gated by the pulse: it takes motion from ``ntv_mvp`` three steps ahead of ``ntv_inter`` and issues its reads as soon as it has cache space. The back end drains between pictures.

Errors and concealment
----------------------

An error inside a slice (a value out of range, a read past the end of the NAL unit, the bin ceiling or the front end watchdog) ends the slice at the failing macroblock. Macroblocks before it keep their committed records, and the front end resynchronizes at the next slice. ``ntv_dpb`` learns each slice's outcome from ``ntv_mbsyn`` and writes conceal-run records for the macroblocks that no good slice covered. Concealed macroblocks go through the normal back end path, as skipped inter macroblocks that copy along their neighbours' motion from the nearest reference, or as intra DC macroblocks when no reference exists.

These rules hold for damaged input:

* A damaged slice can decode legal but wrong macroblocks past the first macroblock of the next slice. The front end therefore looks ahead in the DECODE buffer for the next slice header of the same picture and ends the current slice at that slice's first_mb_in_slice. A slice that tries to continue past it counts as bad.

  The lookahead takes the next NAL unit of type 1 or 5 in the same DECODE buffer and reads its header up to frame_num (and field_pic_flag and bottom_field_flag where present). That header belongs to the same picture when its IdrPicFlag, pic_parameter_set_id, frame_num, field_pic_flag and bottom_field_flag equal the current slice's and its first_mb_in_slice is greater than the current slice's. The slice record then carries ``end_mb_valid`` 1 and ``end_mb``, the next slice's first macroblock address (first_mb_in_slice times 1 + MbaffFrameFlag). Otherwise both are 0 and the slice may run to the end of the picture. The header is read with the parameter sets stored at that time, and a header that cannot be read as far as these fields, or that names a PPS or SPS that is not stored, gives no end. ``ntv_mbsyn`` ends the slice as bad when its macroblock at ``end_mb`` - 1 is not the last of the slice. The reference model writes the same two fields.
* An SPS that arrives with the id of the active SPS but other content is kept apart and takes effect only at the next IDR picture that activates it, because H.264 does not allow the active SPS to change inside a coded video sequence. A damaged repeat therefore never disables a stream that decodes.
* A damaged slice can carry an intra prediction mode (Intra4x4, Intra8x8, Intra16x16 or chroma) that needs a neighbour that is not available, which H.264 8.3 does not allow. The front end treats such a mode as a value out of range, so the slice ends at that macroblock and the back end never predicts from missing samples.
* A slot counts as referenced while any DPB entry marked as reference points at it, a non-existing frame from a frame_num gap included. Substitutes for missing references are chosen before the current picture's slot is allocated and are never that slot.
* ``ntv_dbf`` does not filter an edge between a decoded macroblock and a concealed one, so that concealed pixels never spread into undamaged slices. A macroblock counts as decoded for any error map value other than concealed. An edge between two concealed macroblocks is filtered as usual, with the parameters of the slice whose slot the concealed macroblocks carry. The reference model follows the same rules.

Where the size goes
-------------------

The RTL has 40,019 lines in ``rtl/``, against the 16,000 to 22,000 lines
that the requirements give as a guide. Of these, 34,341 are hand-written
logic (29,698 without blank and comment lines), 2,924 are the bound checker
modules and 2,754 are the two generated constant tables. The hand-written
logic alone is 1.6 to 2.1 times the guide. The table comes from
``syn/lines.sh``, which you can run again after any change. A file counts as
a checker when its name contains ``_check`` and as generated when its header
says so. "Lines" counts every line of the hand-written files, "code" the
lines left without blanks and comments.

==============  ======  ======  ========  =========  ==============================================
Folder          Lines   Code    Checkers  Generated  What makes it large
==============  ======  ======  ========  =========  ==============================================
``nal``         4,751   4,216   147                  SPS, PPS and VUI parsing with a range check
                                                     on every field, slice headers with lists,
                                                     weights and MMCO, the parameter set store and
                                                     its writer, the lookahead for the next slice
                                                     of a damaged picture, start codes and the bit
                                                     reader
``mbsyn``       6,425   5,627   501       2,113      macroblock control and fields for CAVLC and
                                                     CABAC, neighbour facts with the field and
                                                     MBAFF cases and the line buffers, residual
                                                     and coefficients, CABAC context increments,
                                                     staging and the ring writer, and the CAVLC
                                                     code table (generated)
``dpb``         3,345   2,914   214                  POC types 0 to 2, marking and MMCO, list
                                                     initialization and modification as balanced
                                                     search trees, gaps, slot allocation, bumping,
                                                     concealment runs
``mvp``         2,825   2,400   253                  prediction, spatial and temporal direct,
                                                     co-located fetch, motion store, list table
``cabac``       2,325   2,046   215       641        context store and initialization ROM
                                                     (generated), the two-bin engine with its
                                                     preparation stage, bypass runs
``dbf``         2,166   1,901   174                  boundary strength, filters, MBAFF edge cases,
                                                     tiled write-back
``refc``        1,923   1,616   351                  address mapping, interleaved cache, tags,
                                                     request queue
``intra``       1,608   1,392   131                  4x4, 8x8, 16x16 and chroma prediction, I_PCM,
                                                     reconstruction, line buffer
``host``        1,527   1,280   213                  registers, command fetch, dispatch, in-order
                                                     retire, completion writer, stream DMA
``itq``         1,365   1,170   76                   coefficient ring, DC transforms, 4x4 and 8x8
                                                     cores
``inter``       1,313   1,099   99                   interpolation, weights, window double buffer
``mem``         1,220   1,065   258                  six read and six write clients, outstanding
                                                     tables, write guard, error attribution
``bectl``       1,022   866     243                  ring reader, record broadcast, sync, watchdog
``pkg``         746     619                          shared types and record layouts
``if``          735     600                          the twenty interfaces between units
``lib``         707     593     49                   RAM wrappers, FIFO, macro simulation models
``top``         338     294                          ``ntv_top`` wiring
Total           34,341  29,698  2,924     2,754
==============  ======  ======  ========  =========  ==============================================

Most of the excess over the guide is in the front end. ``ntv_nal`` and
``ntv_mbsyn`` together hold 11,176 hand-written lines, a third of the logic,
because every syntax element is parsed and range-checked in hardware, and
because the neighbour facts of field and MBAFF pictures are derived beside
those of frames. Lines and cells do not follow each other: ``ntv_itq`` and
``ntv_inter`` are among the smallest folders and among the largest netlists
(see Area against the job in ``synthesis.rst``).

Repeated code
~~~~~~~~~~~~~

``duplicates --most 60 --seconds 120`` over ``rtl/`` finds 1,004 pairs of
places with six or more lines of the same shape, 908 of them by shape alone.
Nearly all of them are the regular structure of tables, enumerations, port
lists, interface connections and the generated CAVLC table, which are not the
same job written twice.

The simulation models of the seven ``fakeram7`` and ``fakeregfile`` macros
were the same job seven times. Each model now keeps the port list of its
macro, which the flow needs to black-box it by name, and instantiates one of
two shared bodies in ``rtl/lib/sim``, ``ntv_macro_sp_model`` or
``ntv_macro_1r1w_model``. The folder has 55 more lines than before, because
each model still lists its ports, but the behavior is written once per port
type.

These pairs are the same logic and are left to the units that own them:

==============  ===========================================================  ==================
Unit            Repeated logic                                               Why it is kept
==============  ===========================================================  ==================
``ntv_intra``   the 4x4 and 8x8 predictions in ``ntv_intra_pkg`` (H.264      owned by the unit
                8.3.1.2 and 8.3.2.2), the same modes on edges of different
                length, which one function with the block size could serve
``ntv_itq``     the rounding and output register loops of the 4x4 and 8x8    a few lines each
                cores
``ntv_refc``    the window request structure, declared both in               owned by the unit
                ``ntv_refc`` and in ``ntv_refc_pkg``
``ntv_dpb``     the leaf and node loops of the search trees in               owned by the unit
                ``ntv_dpb_scan``
back end        the bank toggle on the sync pulse, one register in every     one register each
                stage
``ntv_mem``     the ten ``assign`` statements that copy each of the twelve   a loop needs the
                client interfaces into the request arrays of the arbiters    clients as an array
                                                                             of interfaces,
                                                                             which changes the
                                                                             port of every unit
``lib``         the column and row counts of a tiling, formed in             a shared function
                ``tile_count`` of ``ntv_ram_pkg`` and again in both RAM      changes the
                wrappers                                                     synthesis key of
                                                                             every part for
                                                                             three lines
==============  ===========================================================  ==================
