Verification
============

The decoder is checked against a C++ transaction-level reference model that
is written from the H.264 specification (ITU-T Rec. H.264) and from the record
and memory formats in ``ntv_pkg``. The model is never derived from the RTL.
ffmpeg decodes every clean stream as the independent pixel check. The model
and the design are compared at unit boundaries, so that a mismatch names the
unit that caused it, and the decoded pictures are compared in memory at the
top.

Reference model
---------------

The model has two halves that meet at the syntax ring records. The syntax half
(``dv/model``) parses the byte stream, parameter sets, slice headers and
macroblock syntax, does picture management and writes the records as the
front end would. The reconstruction half (``dv/model/recon``) reads the records
as ``ntv_bectl`` would and rebuilds every picture.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``recon/recon.h``, ``recon.cpp``
     - ``ntv::Recon``: call ``record()`` with every ring record in order, or
       ``feed_ring()`` with a whole ring byte stream. ``on_picture`` is
       called after each end or abort record.
   * - ``recon/ntv_recon_dpi.h``, ``ntv_recon_dpi.cpp``
     - The arithmetic of reconstruction as plain C functions (see below).
   * - ``recon/recon_test.cpp``
     - Known-answer tests of the functions, and ``--play RING OUT BEFORE
       MOTION`` which writes deblocked frames in POC order within each IDR
       period, one frame before deblocking per picture serial (both fields of
       a pair in their lines), and the motion of every macroblock, field
       pictures included.

For each picture the model produces the pixels before and after deblocking,
the motion vectors and reference indices of every 4x4 block, and the error
map. It keeps each deblocked picture and its motion per DPB slot, untiled,
and takes reference and co-located pictures from there by the slot that the
slice record's lists name.

The reconstruction half covers frame and field pictures in 4:2:0 and 4:0:0:
intra 4x4, 8x8 and 16x16 with chroma, I_PCM, P and B inter prediction with
median and directional motion vector prediction, P_Skip, spatial and
temporal direct, default, explicit and implicit weighted prediction, custom
scaling matrices, and deblocking with disable_deblocking_filter_idc 0 to 2,
slice boundaries, filter offsets and both chroma QP offsets. A field picture
is reconstructed at half height and written into the even or odd lines of
its slot's frame, and a reference field is read from the lines of its
parity, with the chroma vector offset of Table 8-10 between fields of
opposite parity. MBAFF frames are reconstructed with field macroblocks in a
half-height view of their parity, MBAFF direct prediction and mixed-edge
deblocking included, and direct prediction works across frames, MBAFF
frames and field pairs (``doc/model.rst``, section MBAFF frames). No stream reaches explicit weighted
bi-prediction or concealment yet, so those paths have not been compared with
ffmpeg.

Concealed macroblocks are reconstructed with the controls that ``ntv_bectl``
stages for them (``doc/backend.rst``): a temporal run as P_Skip macroblocks
that read the conceal record's reference picture, a spatial run as intra
16x16 DC with chroma DC, both in the latest slice and with the QP of the
macroblock before them. The motion of a temporal run follows the P_Skip rule
with the neighbour availability of the ``ntv_mvp`` description: concealed
macroblocks belong to the latest slice, and those before the first slice
record of a picture to a slice of their own. The deblocking filter skips every
edge between a concealed macroblock and a macroblock decoded from the stream
(any other error map value), and filters an edge between two concealed
macroblocks with the parameters of the latest slice.

``dv/model/ntv_model.cpp`` runs both halves from a file of command verbs
(``OPEN``, ``DECODE ... file=``, ``FLUSH``, ``CLOSE``) and writes the ring
records of each context (``records_ctx<N>.bin``), the completion entries and
the output pictures. The tests below build it with every other
``dv/model/*.cpp`` file except the tests.

Reference functions for unit testbenches
----------------------------------------

Every argument is an ``int`` or a fixed-size ``int`` array in raster order, so
you can import each function through DPI-C, for example:

.. code-block:: systemverilog

   import "DPI-C" function void ntv_itrans_4x4(input int in_coef[16],
                                               output int out_res[16]);

Add ``dv/model/recon/ntv_recon_dpi.cpp`` to the Verilator command line.

.. list-table::
   :header-rows: 1

   * - Function
     - H.264 clause
   * - ``ntv_chroma_qp``
     - 8.5.8, Table 8-15
   * - ``ntv_dequant_4x4``, ``ntv_itrans_4x4``, ``ntv_residual_4x4``
     - 8.5.12
   * - ``ntv_dequant_8x8``, ``ntv_itrans_8x8``
     - 8.5.13
   * - ``ntv_luma_dc``
     - 8.5.10
   * - ``ntv_chroma_dc``
     - 8.5.11 (4:2:0)
   * - ``ntv_intra_4x4``
     - 8.3.1.2
   * - ``ntv_intra_8x8``
     - 8.3.2.2, with reference filtering
   * - ``ntv_intra_16x16``
     - 8.3.3
   * - ``ntv_intra_chroma``
     - 8.3.4 (4:2:0)
   * - ``ntv_luma_interp``
     - 8.4.2.2.1, 21x21 window with the block at (2, 2)
   * - ``ntv_chroma_interp``
     - 8.4.2.2.2, 9x9 window with the block at (0, 0)
   * - ``ntv_weight_default``, ``ntv_weight_uni``, ``ntv_weight_bi``
     - 8.4.2.3
   * - ``ntv_deblock_alpha``, ``ntv_deblock_beta``, ``ntv_deblock_tc0``
     - Tables 8-16 and 8-17
   * - ``ntv_deblock_line``, ``ntv_deblock_edge``
     - 8.7.2.3 and 8.7.2.4

Scaling lists are passed in raster order, as in the slice record, and a flat
list is all 16. Neighbor arrays and the availability bits are described in
the header.

Comparison points
-----------------

.. list-table::
   :header-rows: 1

   * - Point
     - What is compared
     - Unit named on a mismatch
   * - Syntax ring
     - Every 32-byte word written into the ring region, in write order, with
       the model's record stream. The job number of picture records is
       reported once and then masked.
     - ``ntv_nal``, ``ntv_mbsyn``, ``ntv_dpb``
   * - ``motion_dbf`` interface
     - The intra flag, and the reference indices and vectors of both lists
       for each 4x4 block, matched by picture serial number and macroblock
       address (CurrMbAddr in MBAFF frames, the field address plus 32,768
       in a bottom field picture)
     - ``ntv_mvp``
   * - ``recon`` buffer interface
     - The 24 rows each macroblock writes into the deblocking buffer, with the
       model's pixels before deblocking. The model writes one frame per
       picture serial, with both fields of a pair in their lines. Row r of a
       field picture macroblock is frame line 2 × (16 × ``mb_y`` + r) +
       parity, and row r of an MBAFF field macroblock is line 2r + parity
       of its pair, where the parity is bit 0 of ``mb_y``.
     - ``ntv_intra`` and the stages before it
   * - DPB slot in memory
     - At the write response of each PIC entry: the untiled picture against
       ffmpeg, the error map (all decoded) and the descriptor (size, chroma
       format, POC and errmb, and a structure equal to the PIC entry's). When
       the completion monitor reads the entry: the picture against ffmpeg and
       the model, and in stream cases the entry's structure and POC against
       the model's PIC entry. The slot layout and the chroma format follow
       the stream's SPS (``frame_mbs_only_flag`` and
       ``chroma_format_idc``, read with ``ntv_model --headers``), because
       ffmpeg reports a 4:0:0 stream as 4:2:0.
     - ``ntv_dbf``, ``ntv_dpb`` when the earlier points agree
   * - Completion ring
     - One DONE per command in order with status OK, errmb of 0 on a clean
       stream, and as many PIC entries as ffmpeg has frames
     - ``ntv_host``, ``ntv_dpb``
   * - AXI write address
     - Every write falls in the completion ring, the intermediate buffer or
       the DPB slots that the test registered
     - ``ntv_mem`` and the writing unit

Tests
-----

.. list-table::
   :header-rows: 1

   * - Case
     - Content
   * - ``recon.functions``
     - Known answers worked from the clauses above for every reference
       function: table entries, single-coefficient transforms, flat and
       ramp neighbors for intra prediction, ramps for interpolation, unit
       weights, and the strong and normal filters on a small step.
   * - ``recon.<stream>``
     - The model's ring of each stream is played through the reconstruction
       half, and the frames in POC order are compared with ffmpeg's decode by
       ``dv/scripts/compare_ffmpeg.py``. The streams are the clean frame
       streams of ``dv/tests/cases``, its written field streams (P and B
       field pairs, field marking, field pairs between frames, MBAFF frames
       beside field pairs), its MBAFF streams and I_PCM in CABAC, and ten
       more that the script encodes with libx264
       into the build folder: explicit weighted P, temporal direct, implicit
       bi-prediction, a B pyramid with 8x8 transforms, a 200x120 picture with
       cropping, 4:0:0, constrained intra prediction with filter offsets, a
       stream with the loop filter disabled and a chroma QP offset, and two
       CABAC streams (High with B slices and 8x8 transforms, Main with three
       slices per picture, weighted P and temporal direct). The first
       picture of each stream is intra, so its pixels before deblocking are
       also compared with ffmpeg's decode without the loop filter, except
       when it is a field pair, whose second field predicts from the
       deblocked first field. The player orders frames by POC between IDR
       pictures, so streams with MMCO 5 are compared in ``make test-model``
       only, where the completion entries give the output order.
   * - ``top.selfcheck``, ``top.selfcheck_field``
     - The testbench untiles a slot image that ``dv/top/tile_frame.py``
       tiled independently, in both layouts, and must find exactly one
       difference after one sample is changed.
   * - ``top.qcif_ip``
     - The QCIF CAVLC I and P stream (``qcif_cbp_ip``) through the real path:
       OPEN, DECODE, FLUSH and CLOSE, with every comparison point above.
   * - ``top.bdelay``
     - The same stream with write responses delayed by a different amount
       for every AXI ID (up to 600 cycles), so a PIC entry that overtakes the
       writes of its picture shows up as a stale slot.
   * - ``top.enable_fetch``
     - Four DECODE commands of length 0 in a 64-entry command ring, with
       reads of 40 cycles and no backpressure. CTRL.ENABLE is cleared at
       each of 131 delays after the CMD_TAIL write, so the clear meets every
       cycle of the command fetch. At STATUS.IDLE the command reads on the
       bus must be the ring entries in order before the tail, at most two of
       them after the clear, and CMD_HEAD and CPL_TAIL must have moved by the
       number of reads with nothing outstanding. No AXI address may be
       offered for 400 cycles. The enable is then set again, and the fetch
       must resume at CMD_HEAD and retire the rest. The hold assertions of
       the command fetch and the memory port must stay silent.
   * - ``top.fatal_fetch``
     - The same ring with an OPEN and 30 DECODE commands of length 0. The
       first completion write is answered SLVERR, its response delayed by 0
       to 130 cycles in 131 steps, while later entries are still read. Each
       step requires STATUS.FATAL, cause 2, IRQ_STATUS.FATAL and ``irq``,
       then the checks of ``top.enable_fetch`` at STATUS.IDLE with CPL_TAIL
       on entry 0. The block is reset while idle, with a register access
       offered in the first cycle after reset, which must be taken in the
       second. After the last step an OPEN, four DECODE commands and a CLOSE
       must retire OK.
   * - ``top.cavlc_direct_spatial``, ``top.cavlc_direct_temporal``,
       ``top.cabac_direct_spatial``, ``top.cabac_direct_temporal``
     - QCIF B pictures with spatial or temporal direct prediction, in CAVLC
       and CABAC, every partition size and three references.
   * - ``top.cavlc_weight_p``, ``top.cabac_weight_p``,
       ``top.cavlc_weight_implicit``, ``top.cabac_weight_implicit``
     - Explicit weights in P pictures and implicit bi-prediction weights in
       a B pyramid, in CAVLC and CABAC.
   * - ``top.weight_b_explicit``
     - Explicit weights in B slices (``written_weight_b``), a different
       weight table in every slice.
   * - ``top.wide_4096``
     - A 4096x48 CABAC I and P stream, so every line buffer is used at its
       full 256-macroblock size.
   * - ``top.mvd_vertical_cavlc``, ``top.mvd_vertical_cabac``,
       ``top.mvd_horizontal_cavlc``, ``top.mvd_horizontal_cabac``
     - Conforming P_L0_16x16 vectors inside the level's range whose sign
       changes between neighbours, so that the mvd reaches -4,089 to 4,088
       vertically or -16,290 to 16,288 horizontally (``written_mvd_*``), in
       CAVLC and CABAC. The DONE entry must be OK and every picture must
       equal ffmpeg and the model.
   * - ``top.field_8x8_cavlc``, ``top.field_8x8_cabac``
     - Intra MBAFF field pairs with 8x8 transforms at QP 4
       (``mbaff_field_8x8_*``), in CAVLC and CABAC, where every index of
       the 8x8 field scan holds a nonzero level in some block, with every
       comparison point above.
   * - ``top.cabac_pcm_edges``
     - I_PCM in CABAC I and P slices: three in a row, as the last
       macroblock of every slice, and a slice of a single I_PCM macroblock.
   * - ``top.cabac_escape``
     - The largest legal coeff_abs_level_minus1 (levels of -32,768 and
       +32,767) in CABAC, with pictures that stay inside the 16-bit range.
   * - ``top.cabac_escape_beyond``
     - The same with one level of -32,769 in the second picture. The slice
       must end at that macroblock, the next slice must decode, and the DONE
       entry must be CONCEALED. With ``+concealed`` the testbench compares
       the pictures with the model only, because ffmpeg decodes the level.
   * - ``top.cabac_init``
     - cabac_init_idc 0, 1 and 2 in turn with slice QPs from 0 to 51.
   * - ``top.ring_wrap``, ``top.ring_wrap_direct``
     - ``qcif_cbp_ip`` and ``qcif_cavlc_direct_spatial`` with the smallest
       intermediate buffer that OPEN accepts (``+ibuf_bytes=327680``, a
       64 KB syntax ring), so the ring wraps several times and the front end
       must wait for ring space. In the second stream the back end is slow
       on B pictures, so the front end runs into a full ring. The ring
       checker's ``a_no_overwrite`` must stay silent.
   * - ``top.mbaff_cavlc_temporal``, ``top.mbaff_cabac_temporal``,
       ``top.b_fields``, ``top.unpaired_field``
     - The MBAFF streams ``mbaff_cavlc_b_temporal`` and
       ``mbaff_high_cabac_b_temporal``, the B field pairs of
       ``written_b_fields``, and ``written_unpaired_field``, which must end
       CONCEALED and is compared with the model alone (``+concealed``). They
       are the same as their ``top.long_`` cases and give ``make coverage``
       its field and MBAFF macroblocks.
   * - ``top.long_<stream>``
     - Every stream of ``dv/tests/cases`` through the real path, with the
       same checks (``make test-top-long``, not in CI). The 1080p streams
       are left to ``make perf``. The cases of the MBAFF and PAFF streams
       fail until MBAFF and field pictures are built in the units, and are
       listed in ``dv/xfail.txt``. ``written_cabac_escape_beyond``,
       ``written_unpaired_field`` and ``written_field_mmco5_second`` end
       CONCEALED on purpose, and ``written_bad_refs``,
       ``written_gap_one_ref``, ``written_gap_mmco12`` and
       ``written_gap_nonref`` name missing pictures on purpose, so their long
       cases run with ``+concealed``. They must end CONCEALED, and their
       pictures, PIC entries (errmb included) and ring records, whose
       ``emap`` fields mark the substituted macroblocks, are compared with the
       model alone. The error map in the slot is compared with the model's in
       their ``damage.written_*`` cases of ``make test-damage``.
       ``CASES="top.long_mbaff_edges ..."`` runs only the named cases, and
       ``NO_BUILD=1`` reuses a testbench that is already built. ``top.long_written_cache_set`` decodes
       B_8x8 macroblocks of sixteen bi-predicted 4x4 partitions whose 32
       windows share one block phase, so they all fall into the same cache
       banks and overflow them (design review finding 4). It takes about
       740,000 cycles, which is too long for ``make test``.

Run them with ``make test-recon`` and ``make test-top``. A top-level case
ends with ``RESULT: FAIL`` when 1,500,000 cycles pass, or 200,000 cycles pass
without an AXI request from the decoder, so it never hangs.
A case also fails when any assertion fires, even if the testbench reports a
pass.

Multi-context cases
~~~~~~~~~~~~~~~~~~~

``dv/top/plan.py`` runs the cases below through the same testbench
(``+test=plan``). For each case it cuts every stream to its first access
units, decodes the cut stream with ffmpeg and with the reference model, and
writes a plan for the testbench: the streams and their addresses, the stream
that each context must output from a given tag on, one fault or drain event,
and the commands in ring order. The commands are one DECODE per access unit,
taken from the contexts in turn, with each context's FLUSH and CLOSE right
after its last unit, so they run while the other contexts still decode. Every
context has its own DPB, intermediate buffer, slot count and stream.

The testbench checks every PIC entry at the response of its own write. The
slot must equal the next picture of the bound stream in ffmpeg's decode and in
the model's, and its error map and descriptor must be clean. Every DONE must
carry the status in the plan, in ring order, and the bus checker described
under Bus invariants runs throughout. Run the cases with
``make test-top-4``, ``make test-top-5`` and ``make test-top-6``, or by name with
``dv/top/plan.py <build folder> <case> ...`` after ``make tb-top model``.

A fenced context may output, before its fence, only pictures equal to the
first pictures of its stream, in order. Exactly one of its jobs ends
BUS_ERROR or TIMEOUT, and every job before it ends OK. A later job ends
ABORTED when it was started before the fence; a job started after the fence
runs on a context without parameter sets, and its slices are bad slices. When
every command of the context has retired, the driver decodes the whole stream
again without CLOSE and OPEN, and every picture must equal ffmpeg's.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Content
   * - ``top.multi16``
     - All 16 contexts open at once, with the first 3 to 5 access units of
       ``qcif_cbp_ip``, ``qcif_main_cabac_ip``, ``mbaff_cabac_ip``,
       ``written_fields``, ``mbaff_cabac_b_pyramid``,
       ``qcif_cabac_weight_p``, ``gray_crop_high`` (4:0:0),
       ``qcif_cavlc_weight_p``, ``qcif_cavlc_direct_spatial``,
       ``qcif_cabac_direct_temporal``, ``mbaff_cavlc_ip``,
       ``qcif_high_8x8_cqm``, ``qcif_main_slices``,
       ``qcif_main_wp_pyramid``, ``qcif_cabac_weight_implicit`` and
       ``qcif_main_refs_b``, on 5 to 10 slots. The command ring has 64
       entries, so about four commands of every context wait in it, and the
       completion ring has 8. The driver reads completions at most every
       3,000 cycles, and both rings must be seen full. Context 7 is
       fenced by an SLVERR on its reference reads in its third picture, and
       context 12 by the back-end watchdog in its second picture, while the
       others decode. Context 5 is closed and opened again with
       ``qcif_cavlc_direct_temporal`` on 10 slots instead of 6.
   * - ``top.multi16_long``
     - The same with every access unit of each stream (``make
       test-top-plan-long``).
   * - ``top.fence_saved``
     - Three contexts, one access unit of each in turn. A pixel write 40
       macroblocks into the third picture of context 3 is answered SLVERR.
       The front end runs one or two pictures ahead of the back end through
       the picture queue, so it is then writing records of context 4 or 6.
       The fence must begin while the last syntax ring records written
       belong to another context, so that ``ntv_dpb`` holds context 3's table
       saved, and context 3 then decodes its stream again without CLOSE and
       OPEN.
   * - ``top.timeout_later``
     - Context 9 sends three access units in a row, and the back end holds
       its second picture until the watchdog fires, so the front end holds
       the next job of the same context. That job must end ABORTED.
   * - ``top.drain``
     - CTRL.ENABLE is cleared 30 macroblocks into the second picture of
       context 2, with three contexts decoding and the 8-entry command ring
       full. See Enable drain below.
   * - ``top.fatal_cpl``, ``top.fatal_cmd``
     - An SLVERR on a completion entry write, or on a command entry read,
       in the second picture of context 2. See Enable drain below.
   * - ``top.fe_watchdog``, ``top.fe_watchdog_bound``
     - The CABAC request ready is held low in macroblock 50 of the second
       picture of a CABAC I and P stream for 70,000 and for 60,000 cycles.
       See Front end watchdog below.
   * - ``top.ring_read_slverr``, ``top.ring_read_decerr``,
       ``top.ring_write_slverr``
     - Contexts 1 and 2 with ``tiny_high_cavlc_slices`` (5 slots) and
       ``tiny_high_cavlc_ip`` (4 slots). Context 1 sends its three access
       units in four passes, each ending with a FLUSH, and context 2 one
       access unit after each of them. Reads take 1 to 30 cycles and each
       ready is high 80 % of the time. Once context 2 has output two
       pictures (four in the DECERR case), the first syntax ring read of a
       context 1 picture, which carries its picture record, is answered
       SLVERR or DECERR. In the write case every command retires before the
       second unit of the second pass, and that unit's picture record write
       is answered SLVERR 300 cycles late, so that the back end waits for
       the record. The failing job must end BUS_ERROR, and a later job of its
       pass whose bitstream was read before the error must end ABORTED.
       Every other job must end OK and context 2 must output its 12
       pictures, with no TIMEOUT. STATUS.IDLE must rise at the end. A run
       with no DONE for 100,000 cycles ends, naming the oldest waiting
       command.
   * - ``top.fence_last_read_error``, ``top.fence_last_write_error``
     - Context 1 decodes the first three access units of
       ``small_high_cavlc_ip`` (6x4 macroblocks, High profile, 5 slots) and
       context 2 the 12 of ``tiny_high_cavlc_ip`` (3x2 macroblocks, 4
       slots), one access unit of each in turn. Reads take 1 to 20 cycles,
       and reference pixel reads 200 to 700. From 2 macroblocks into the
       third picture of context 1, a P picture, every reference pixel read
       into its DPB is answered SLVERR, and the reads issued in the 4,000
       cycles after the first error take 3,000 cycles more. In the write
       case every motion write into its DPB is answered SLVERR instead, with
       its response held back by 2,000 cycles. In both, the last transaction
       that the fence of context 1 waits for ends with an error. As soon as
       the first error response has been delivered, the driver writes a
       DECODE of context 1 with the SPS, the PPS and the IDR picture of the
       stream, and three DECODE commands with its P pictures. The failing
       DECODE must end BUS_ERROR and the four written after the error OK,
       with their four pictures output and equal to ffmpeg and the model.
       Context 2 must output its 12 pictures, and STATUS.IDLE must rise at
       the end. The last response of a context 1 transaction before the new
       DECODE reads its bitstream must be an error, or the case did not
       reach its condition.
   * - ``top.fence_ps_write_error``
     - Fence rounds (see Fence rounds below) in which every write into the
       SPS 5 record of context 1 is answered SLVERR. The failing DECODE
       holds SPS 5, an SEI of user data unregistered, PPS 5 and an IDR
       picture (``fence_ps_sei``, the SEI growing from 100 bytes in round 1
       to 400 bytes in round 8).
   * - ``top.fence_ps_write_plain``
     - The same without the SEI (``fence_ps_plain``).
   * - ``top.fence_ps_only``
     - The same with a failing DECODE that holds only SPS 5 and PPS 5, an
       access unit whose picture was lost (``fence_ps_only``).
   * - ``top.fence_slice_header``
     - Fence rounds with ``fence_ps_plain``, in which the second bitstream
       burst of the failing DECODE is answered SLVERR, 30 cycles late in
       round 1 and 90 cycles later in each round after it, so that the
       fence begins at another point of the SPS, PPS and slice header work
       in every round.
   * - ``top.fence_lookahead_wait``
     - Fence rounds with ``fence_ps_plain``, in which the first bitstream
       burst of the failing DECODE is answered SLVERR, 0 to 70 cycles late.
       The buffer of context 2 ends with a 6,000-byte filler data NAL unit,
       and parameter set reads (ID 2, which the slice end lookahead uses)
       take 150 to 450 cycles more, so the lookahead of context 2 still
       reads when context 1 fails.
   * - ``top.fence_ps_load_wait``
     - Fence rounds with ``fence_ps_plain`` split in two DECODE commands of
       context 1: SPS 5 and PPS 5 (tag 100 times the round, which must end
       OK), then the IDR picture alone, which fails. Between them context 2
       sends a DECODE with its own SPS and PPS only, so its parameter set
       writes wait for the write port while the IDR picture of context 1
       loads SPS 5 and PPS 5 from the store, and every read of the SPS 5
       record is answered SLVERR.

The results below come from one run of ``make test-top-4`` and ``make
test-top-5`` on the tree that added the cases, each case on seed 31, except
the fatal error and front end watchdog rows, which come from ``make
test-top`` on the tree that added the ring record error cases. The two
``top.multi16`` cases were run again with ``dv/top/plan.py`` after the
command ring grew from 16 to 64 entries, and the figures are from that run.
``top.fence_saved`` was run again alone with ``dv/top/plan.py`` (seed 31)
after its failing write moved from a late descriptor response to a pixel
write.
The two fence rows whose last transaction fails come from ``dv/top/plan.py``
on seed 31, and ``make test-top-fence-seeds`` passed all 24 of its runs on
the same RTL, each with one fence, an error as the last response of
context 1 and no request of context 1 between the first error and the new
DECODE.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - Case
     - Result
     - Figures
   * - ``top.multi16``
     - passed
     - 1,032,950 cycles, 66 pictures compared. Command ring seen full 29
       times, completion ring 4 times. Context 12 ended TIMEOUT (job 12101),
       context 7 BUS_ERROR (job 7102), and both then output every picture
       of their stream again.
   * - ``top.multi16_long``
     - passed
     - 1,962,736 cycles, 151 pictures. Command ring full 34 times,
       completion ring 2 times.
   * - ``top.fence_saved``
     - passed
     - The fence of context 3 began at cycle 80,500 while the last records
       came from context 4. One BUS_ERROR job (tag 3102) and no ABORTED job,
       because no later job of context 3 had started, then 5 of 5 pictures
       decoded again. Contexts 4 and 6 output 5 of 5 pictures.
   * - ``top.timeout_later``
     - passed
     - Picture abandoned after 65,536 held cycles. Job 9101 TIMEOUT, job 9102
       ABORTED, then 6 of 6 pictures decoded again.
   * - ``top.drain``
     - passed
     - At the clear, 4 commands had been read and not retired. No command read
       followed, CMD_HEAD did not move, all 4 retired, and STATUS.IDLE rose
       41,287 cycles after the clear. 7 queued commands ran after the enable
       was set again.
   * - ``top.fatal_cpl``
     - passed
     - FATAL_INFO cause 2 at cycle 68,783, STATUS.IDLE at 84,393 with
       CMD_HEAD 4, no AXI request and no ring index change for 20,000 cycles
       while idle, then reset and 12 of 12 pictures decoded again.
   * - ``top.fatal_cmd``
     - passed
     - The read of entry 3 failed. FATAL_INFO cause 1 at cycle 68,194,
       STATUS.IDLE at 84,389 with CMD_HEAD 3, then reset and 12 of 12
       pictures decoded again.
   * - ``top.fe_watchdog``
     - passed
     - The slice ended after the held cycles, the job ended CONCEALED, and 4
       of 4 pictures were output.
   * - ``top.fe_watchdog_bound``
     - passed
     - Every picture equal to ffmpeg's after a 60,000-cycle hold.
   * - ``top.ring_read_slverr``
     - passed
     - SLVERR on the picture record read of context 1 tag 1201 at cycle
       12,642, answered at 12,671. Tag 1201 BUS_ERROR, one fence, no ABORTED
       job. Context 2 output 12 of 12 pictures, context 1 9 of 12.
   * - ``top.ring_read_decerr``
     - passed
     - DECERR on the picture record read of context 1 tag 1300 at cycle
       16,885, answered at 16,901. Tag 1300 BUS_ERROR, one fence. Context 2
       output 12 of 12 pictures, context 1 9 of 12.
   * - ``top.ring_write_slverr``
     - passed
     - SLVERR on the picture record write of context 1 tag 1201, answered at
       cycle 13,141, 515 cycles after the last pixel write response. Tag 1201
       BUS_ERROR, one fence. Context 2 output 12 of 12 pictures.
   * - ``top.fence_last_read_error``
     - passed
     - SLVERR armed at cycle 14,346, first error delivered at 14,862 and
       the commands behind it written at 14,863. The last response of
       context 1, an SLVERR on a reference read, came at 15,228, and tag
       1600 read its bitstream at 15,243. Tag 1102 BUS_ERROR, one fence,
       tags 1600 to 1603 OK with 4 of 4 pictures. Context 2 output 12 of 12
       pictures.
   * - ``top.fence_last_write_error``
     - passed
     - First error on a motion write delivered at cycle 16,417. The last
       response of context 1, an SLVERR on a motion write, came at 18,317,
       and tag 1600 read its bitstream at 18,329. Tag 1102 BUS_ERROR, one
       fence, tags 1600 to 1603 OK with 4 of 4 pictures. Context 2 output
       12 of 12 pictures.

Fence rounds
~~~~~~~~~~~~

The fence round cases check that a fence is final while work of the failing
command still waits for the memory port behind another context. Context 1
(3x2 macroblocks, High profile, 5 slots) and context 2 (``medium_high_cavlc_ip``,
8x6 macroblocks, 4 slots) are open. Reads are answered in 1 to 20 cycles and
every write one cycle after its last beat. Each case runs eight rounds, and
each round draws WREADY high in 60 to 75 % of the cycles and AWREADY in 70 or
100 %. A round writes these commands:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Command
     - Expected
   * - DECODE of context 2, tag 2000 + round
     - OK, with its IDR and P pictures output and equal to ffmpeg and the
       model
   * - DECODE of context 1, tag 100 x round + 1, which fails
     - BUS_ERROR and no PIC entry
   * - DECODE of context 1 with SPS 12, PPS 12 and an IDR picture
       (``fence_ps_restart``), tag 100 x round + 2, written as soon as the
       first error response of context 1 has been delivered
     - OK, with its picture output by the FLUSH and equal to ffmpeg and the
       model
   * - FLUSH of context 1, tag 100 x round + 3
     - OK

The round ends when every command has retired. Context 1 must then have been
fenced exactly once in the round, and the DECODE with SPS 12 must have
started after the fence. No read or write of the SPS 5 or PPS 5 record of
context 1 may be issued after that DECODE has read its bitstream, because only
the failing command carries those ids. The bus checker's fence checks (see
Bus invariants) run throughout. Each round prints, from the ports, how many
bitstream reads, parameter set store reads and intermediate buffer writes of
context 1 were issued between the first error and the next command, which
shows whether work of the failing command went on during the fence.

``make test-top-fence-seeds`` on commit ``5b6928d`` passed every run: the six
fence round cases on seeds 1 to 16 (96 runs, 768 rounds) and the two cases
whose last transaction fails on seeds 1 to 12. Every round fenced context 1
exactly once, and every DECODE written during a fence ended OK with its
picture equal to ffmpeg and the model. The runs of ``top.fence_ps_load_wait``
come from the testbench of that commit, and the other cases from the one
before it, which differs only in the assertions of ``ntv_nal_store_check``.
Between the first error and the next command the ports show 0 to 11
bitstream and parameter set store reads of context 1 per round, and
intermediate buffer writes of context 1 in about half of the rounds, all of
them answered before the next command started.

Enable drain
~~~~~~~~~~~~

The interface specification bounds the commands fetched ahead: the decoder
reads at most two entries ahead of the command it is checking. After the
write that clears CTRL.ENABLE has its response, ``top.drain`` requires that at
most one command entry is read (the read requested before the clear), that CMD_HEAD moves by at most two entries, that every
command the decoder has read retires before STATUS.IDLE rises, that
IRQ_STATUS.IDLE is set, and that no AXI address is offered in the 20,000
cycles after STATUS.IDLE. It then sets CTRL.ENABLE again, and the queued
commands must decode from CMD_HEAD with every picture equal to ffmpeg's.

After a fatal error the case requires STATUS.FATAL, the cause in FATAL_INFO,
IRQ_STATUS.FATAL and ``irq``, then STATUS.IDLE with no AXI address and no
change of CMD_HEAD or CPL_TAIL for 20,000 cycles. CMD_HEAD must stay on the
failing command entry, and CPL_TAIL on an entry of the failing completion
burst. The case then asserts ``rst_n`` while idle, checks STATUS, FATAL_INFO
and CMD_HEAD after the reset, programs the rings again and decodes every
stream from its start. When STATUS.IDLE does not rise and no AXI address is
offered for 150,000 cycles, the case fails and resets the decoder together
with the memory model, as the interface specification allows, so that the
recovery is still checked.

Front end watchdog
~~~~~~~~~~~~~~~~~~

No legal or damaged stream can hold the front end in one macroblock for
65,536 counted cycles. The watchdog counts only cycles with input bytes and
ring space, so a slow bitstream memory or a slow back end does not count, and
the work of one macroblock is bounded by the bin ceilings (18,432 coefficient
bins and 4,096 other bins), by the CAVLC code lengths and by 384 I_PCM bytes.
At the 1.7 residual bins per cycle measured by ``make perf`` and the 4 cycles
of a one-bin element given in the known issues, a macroblock at both ceilings
would take about 27,000 cycles. This is an estimate, and no stream that
reaches both ceilings has been run.
The two cases therefore hold the ``req_ready`` of the CABAC interface low
from the testbench, as a hung CABAC engine would, the way the back-end
watchdog cases hold a stage ready. With 70,000 cycles the slice must end at
that macroblock, the job must end CONCEALED with one bad slice, the picture's
PIC entry must report the concealed macroblocks, and the next picture must
decode. With 60,000 cycles nothing may change: every picture equals ffmpeg's
and every job ends OK.

Performance run
---------------

``make perf`` (not in CI) runs the six ``perf_1080_*`` streams through ``ntv_top`` with
the memory model answering every read after exactly 120 cycles
(``READ_LATENCY``), with its usual random ready and valid on every channel.
It runs four streams at once (``SHARDS``), and every run still compares
the ring, the motion, the pixels before deblocking and the output pictures
with the model and ffmpeg. ``dv/perf/report.py`` prints one line per
picture and the figures below, and the run fails when a target is missed or
a figure is missing. Each picture's line is printed as the next picture
starts, so a run that an assertion stops still leaves the figures of its
finished pictures. Every stream runs to its end, and the cycle bound only
ends a hang. ``CYCLES`` cuts every run short for a quick check of the
printing, and the report then counts the whole decoder as not measured.
``STREAMS`` picks the streams.

.. list-table::
   :header-rows: 1

   * - Figure
     - How it is counted
     - Target
   * - Back end cycles per macroblock, per picture
     - Cycles from the picture's ``pic_start`` to the next one (for the last
       picture, to its last pulse) over the macroblocks of the picture. The
       line also gives the cycles in which some stage still held an
       unfinished macroblock, which leaves out waiting for records.
     - at most 150 on every picture of the five inter streams, the MBAFF
       one (``perf_1080_mbaff``) included
   * - Whole decoder cycles per macroblock, per picture
     - Cycles from the report of the previous picture's last write (for the
       first picture, from the DECODE command) to the report of this
       picture's last write, over the macroblocks of the picture. The front
       end and the picture queue are in the loop, so a picture that waits for
       the front end shows it.
     - none of its own
   * - Whole decoder cycles per macroblock, per stream
     - Cycles from the DECODE command to its DONE entry over every
       macroblock of the stream
     - at most 163
   * - Prediction reads
     - Bytes of AXI reads on the ``ntv_refc`` ID while the back end holds the
       picture, over the reference samples used. The samples used come from
       the model's motion (``dv/perf/window_samples.py``): every 4x4 block of
       each list is merged with its neighbours of equal motion into the
       largest H.264 partition shape, and each such block counts its luma
       window (5 more columns or lines for a fractional vector) and both
       chroma windows (1 more for a fractional vector). Each picture is
       printed, and the target applies to the sums over a stream, because a
       picture that is nearly all intra uses too few samples for a ratio.
     - below 2.5 over each stream
   * - Residual bins per cycle, intra slices
     - Residual bins of each slice from the model's ``cabac_bins.txt`` over
       the cycles at the ports of ``ntv_cabac`` in which a RESIDUAL request
       or a ``coded_block_flag`` decision is offered or outstanding
     - at least 1.6 over the all-intra stream at QP 16
   * - Front end cycles per macroblock, per picture
     - Cycles between picture queue pushes (for the last picture, to the
       last ring write) over the macroblocks of the picture. This includes
       the cycles in which the front end waits for the back end.
     - none of its own

Four contexts
~~~~~~~~~~~~~

``make perf-contexts`` (in ``make long``) runs the case ``perf.contexts`` of
``dv/top/plan.py``: four contexts with ``perf_1080_pan``,
``perf_1080_objects``, ``perf_1080_rotate`` and ``perf_1080_fade`` on 16
slots each, one access unit of each in turn, with the memory model at a fixed
read latency of 120 cycles (``READ_LATENCY``). Every picture is compared as in
the multi-context cases. ``CYCLES`` caps the run, and a capped run ends with a
time-out and counts as failed, but still prints its figures.

The target has been run only capped, with ``CYCLES=6000000 make
perf-contexts``, which reached the first eight back end pictures (the intra
picture and one inter picture of each context) and output no picture yet, so
nothing was compared. Over those 64,178 macroblocks the whole decoder took
93.5 cycles per macroblock. Each of the 7 back end switches took 265 to 269
cycles. The front end switches took 47,902 to 469,704 cycles, nearly all of
it waiting for the back end, because a half starts a picture only when the
other has finished the one before, so this figure does not separate the
switch itself. Prediction reads were 1.36 bytes per sample used over the
three finished inter pictures. Every picture boundary of this run is a
context switch, and the single-context ``make perf`` does not print the same
gap, so the cost of a switch over a boundary within one context is not
measured.

.. list-table::
   :header-rows: 1

   * - Figure
     - How it is counted
     - Target
   * - Whole decoder cycles per macroblock
     - Cycles from the first DECODE over the macroblocks that have left the
       last back end step, printed at every back end picture start and at the
       end
     - at most 163
   * - Back end switch
     - Cycles from the last pulse of one picture to the start of the next
       picture, which always belongs to another context here. It contains the
       drain between pictures and any wait for the front end.
     - none
   * - Front end switch
     - Cycles from the last syntax ring write of one context to the first of
       the next. It contains the slice header and parameter set reads and the
       DPB table swap of the new context, and any wait for the back end.
     - none
   * - Prediction reads
     - Bytes of AXI reads on the ``ntv_refc`` ID per back end picture over the
       samples used that ``dv/perf/window_samples.py`` finds in the model's
       motion for that context and picture, summed over the finished pictures
     - below 2.5

Design review coverage
----------------------

.. list-table::
   :header-rows: 1

   * - Finding
     - Covered by
   * - 7, PIC entry before the picture's writes
     - ``top.bdelay``
   * - 8, parameter sets re-sent with other matrices
     - ``recon.concat_cqm_chroma`` for the model, and
       ``top.long_concat_cqm_chroma`` for the design
   * - 6, co-located motion for B_Skip
     - The model's spatial and temporal direct on ``recon.qcif_main_refs_b``
       and ``recon.temporal_direct``, and ``top.long_qcif_main_refs_b``,
       ``top.cavlc_direct_*`` and ``top.cabac_direct_*`` for the design
   * - 4, windows of one B_8x8 macroblock overflowing a cache set
     - ``top.long_written_cache_set``
   * - 9, 10 and 11, CABAC rate, prediction reads and memory latency
     - ``make perf``

Damaged input
-------------

The damaged-input run sends small damaged streams through ``ntv_top`` and
compares the result with ffmpeg and with the reference model. ``make damage``
runs 2,000 streams of progressive sources and 170 of interlaced sources,
sharded over the machine's cores (``DAMAGE_JOBS``, all cores by default).
``DAMAGE_COUNT`` and ``DAMAGE_INTERLACED`` set the two counts, and a run with
smaller counts runs the first streams of the same sequence. ``make
test-damage``, part of ``make test``, runs the first 12 progressive streams
(one noise-damaged copy of each clean source) and the directed cases below. ``dv/damage/run.py`` does the work, and
``dv/damage/run.sh BUILD --count N --interlaced M`` runs the first N and M
streams. ``--every K`` runs only every Kth round of both parts (a round is one
stream of each source), with the same streams and seeds as the whole run.
Rounds alternate between the two damage methods, so an odd K samples both:
``--count 2000 --every 11`` runs 16 rounds of the progressive part, and
``--start N`` leaves out the streams numbered below N in both parts.
``--streams N,M`` runs only the streams with those numbers, counted in each
part as above.
``--keep`` keeps the files of every case, and ``--reuse`` then checks the
simulations that finished before instead of running them again. Every stream
is made in the build folder and nothing is committed.

Every run writes its differences from the model to
``differences-<UTC time>.txt`` in its build folder, and ``differences.txt``
links to the newest. Each line names the case and one difference: a picture
(its index in output order, tag and POC) whose order, errmb, samples (the
number of differing macroblocks and the first one) or error map (the first
differing macroblock) differs, a picture output by one side only, the first
ring word that differs besides end_mb (with its record, picture record, slice
and macroblock), or a DONE entry. The files of a case with a difference are
kept in ``runs/``.

The clean streams are encoded with libx264 from ffmpeg's synthetic sources.
The first eight keep ``weightp=0`` and, in B streams, ``direct=none`` and
``weightb=0``. The last four add explicit P weights on a fade, implicit
bi-prediction weights, spatial and temporal direct prediction and the B
pyramid in both entropy coders. MBAFF and field pictures come from the
interlaced sources below.

.. list-table::
   :header-rows: 1

   * - Stream
     - Content
   * - ``qcif_cavlc_ip``
     - Constrained Baseline, 6 frames, IDR every 3, three slices per picture
   * - ``qcif_cabac_ip``
     - Main, CABAC, 6 frames, IDR every 3, two references, three slices
   * - ``qcif_cavlc_ipb``
     - Main, CAVLC, 7 frames, one B picture between references, two slices
   * - ``qcif_cabac_ipb``
     - Main, CABAC, as ``qcif_cavlc_ipb``
   * - ``qcif_cavlc_i_slices8``
     - High, CAVLC, all intra with 8x8 transforms, eight slices per picture
   * - ``qcif_cabac_i``
     - High, CABAC, all intra at QP 20, four slices
   * - ``cif_cavlc_ip``
     - Constrained Baseline, CIF, 3 frames, four slices
   * - ``cif_cabac_ipb``
     - High, CABAC, CIF, 4 frames with one B picture, four slices
   * - ``qcif_cabac_pyramid_wp``
     - High, CABAC, 9 frames of a fade-in, IDR every 8, three B pictures in a
       pyramid, explicit P weights, implicit B weights, temporal direct (x264
       takes spatial direct in some B slices), three references, three slices
   * - ``qcif_cavlc_pyramid_wp``
     - Main, CAVLC, as ``qcif_cabac_pyramid_wp`` with spatial direct and two
       slices
   * - ``qcif_cabac_direct_spatial``
     - Main, CABAC, 7 frames, IDR every 6, two B pictures between references,
       spatial direct, two slices
   * - ``qcif_cavlc_implicit``
     - Main, CAVLC, 8 frames of a fade-out, B pyramid with implicit weights and
       temporal direct, three slices

Stream n of the run is clean stream n mod 12, damaged in round
r = n div 12 + 1. Odd rounds use ffmpeg's ``noise`` bitstream filter on every
access unit whose index plus r is not a multiple of 3, with the amount
1,500 + (389 r mod 3,500), so about one byte in that many is changed,
parameter sets and start codes included. Even rounds use
``dv/streams/damage.py`` with seed r and a rate of 0.15, which flips bits in,
truncates or drops slice NAL units. The case of stream n is named
``damage.<clean stream>.<noise or mixed><r>``.

The interlaced sources are 13 of the 15 MBAFF streams of ``dv/tests/cases``
(every ``mbaff_*`` stream but the two ``mbaff_field_8x8`` ones) and four field picture streams of the stream writer
(``written_fields``, ``written_b_fields``, ``written_field_marking`` and
``written_paff_mixed``). Interlaced stream n is source n mod 17, damaged in
round n div 17 + 1 in the same way. Slices of field pictures and MBAFF pairs do
not map onto the frame macroblock rows that the clean-slice rule below
compares, so a picture of an interlaced source is compared whole. It is
compared when no access unit up to its own was damaged (for the field sources,
up to the one after it, so that both fields of a pair are intact), and when the
model's decode of the clean source equals ffmpeg's for that picture. Their
figures are printed apart and do not count towards the 99% target, but a job
that does not retire or a write outside its buffers fails the run as for the
other streams.

The testbench (``+test=damage``) opens context 2 with 16 slots and sends one
DECODE per access unit of the clean stream, tagged 100 plus the access unit's
index, then FLUSH and CLOSE. An access unit that lost every byte gets no
DECODE. At the write response of each PIC entry it writes the picture and its
error map to a file. The run script then checks:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Every job retires
     - Every command gets its DONE within 200,000 + 25,000 x PicSizeInMbs
       cycles of its fetch, or of the DONE before it when that is later
       (``ntv_tb_bus_check``). No DECODE ends TIMEOUT, ABORTED, BUS_ERROR or
       BAD_COMMAND, and OPEN, FLUSH and CLOSE end OK.
   * - No write leaves its buffers
     - ``ntv_tb_bus_check`` (below)
   * - Clean slices match ffmpeg
     - At least 99% of the slices in the clean set, defined below, equal
       ffmpeg's decode of the clean stream, over the whole run.
   * - Pictures equal the model
     - Every PIC entry has the tag, POC and errmb of the model's, and its
       picture and its error map equal the model's decode of the same damaged
       stream (``emap_ctx2.bin`` of the model, one byte per macroblock of the
       coded frame). The ring words are compared with the model's as in the
       clean tests.

``make test-damage`` fails a case on any failed check, any miss and any
difference from the model. ``make damage`` reports the model and ring
differences as figures and fails when a job does not retire, a write leaves
its buffers, or fewer than 99% of the clean slices match.

Clean set
~~~~~~~~~

A slice of the clean stream is in the clean set when all of these hold:

#. Its NAL unit, its own start code and the start code of the NAL unit after
   it are unchanged in the damaged stream.
#. No SPS or PPS NAL unit up to its access unit was changed or dropped, and no
   NAL unit of the damaged stream up to its access unit that is not an exact
   copy of a clean one has nal_unit_type 7 or 8.
#. Since the last IDR access unit before it, no reference picture lost or
   changed a slice NAL unit, and no NAL unit of the damaged stream that is not
   an exact copy has nal_unit_type 5, or 1 with a nonzero nal_ref_idc. An IDR
   access unit starts the count again.

A slice covers the macroblocks from its first_mb_in_slice to the first
macroblock of the next slice of the clean picture. Its samples are compared
with ffmpeg's decode of the clean stream, in the output picture with the same
tag. Where one of its macroblocks shares an edge with a macroblock of the same
picture that is not in the set, deblocking of that edge changes samples from
the other side, which was decoded from damaged data, or was concealed and so
is not filtered against. The comparison therefore leaves out the luma of that
macroblock (all 16 rows or columns, because the filter changes three samples
and the inner edges of a 4x4 transform can carry the change further) and the
one chroma row or column next to the edge (the chroma filter changes one
sample, and its inner edge does not read it). A slice with no sample left to
compare is not in the set. A difference carried across a whole macroblock by
the inner edges is possible in principle and counts as a miss. When damage
splits the picture into several output pictures with the same tag, the slice
matches when one of them matches.

Each miss is printed as ``damage: miss <case>: picture <k> (poc <p>) slice at
macroblock <m>: <n> samples differ``, with the first differing sample, and
each case ends with a line that counts its clean slices, matches and pictures
equal to the model.

Bus invariants
~~~~~~~~~~~~~~

``dv/top/ntv_tb_bus_check.sv`` is bound into ``ntv_top`` in every top-level
test. It learns the ring placement from the register writes and every command
from the command entries that the decoder reads, applies the refusal rules of
the command table, and registers the buffers of every valid OPEN until the
DONE of its CLOSE. A reset clears what it has learned, as the reset closes
every context. It asserts:

* every write of the completion client falls in the completion ring, every
  parameter set write in the first 0x4_0000 bytes of an open context's
  intermediate buffer, every ring record write in the rest of it, and every
  motion, pixel, error map and descriptor write in an open context's DPB,
* command entries are read in ring order,
* every DONE written belongs to the oldest command without one, with its ctx
  byte and tag, so every command retires exactly once and in ring order, and
  it carries BAD_COMMAND exactly when the command breaks a refusal rule,
* the oldest command retires within the cycle bound (``+job_cycles``, 2,000,000
  unless set),
* a context fence is final. The checker attributes every read and write to a
  context by its address (the context's intermediate buffer and DPB, and the
  bitstream of its DECODE commands that have not retired). The first error
  response of a context begins its fence, and the first read of the
  bitstream of a DECODE of the context whose entry was read after that error
  marks the next command, which may start only after the fence. At that read
  no transaction of the context may be outstanding, and from then on no read
  may touch the bitstream of a DECODE that had read it before the error
  (such a DECODE is ended by the fence), unless a command that is still
  running also covers that burst. A DECODE read before the error that had
  not yet read its bitstream may start on either side of the fence, so while
  one exists only the transactions issued before the error count.

The completion monitor of the testbench checks the same order and statuses
from the completion ring, as software sees it.

``rtl/top/ntv_top_check.sv`` is bound into ``ntv_top`` in every build that
reads ``rtl/ntv_check.f``. Its assertion ``a_fence_no_request`` fails when a
memory client other than command fetch and completion writes offers a request
of a job that belonged to a context when the fence of that context completed,
from that cycle until the job number is allocated again. The message names
the client, the context and the job.

The ports do not name the context of a write, so the checker accepts a write
that falls in the buffers of any open context of the right kind. With several
contexts open, a write of one context into another open context's buffers is
not caught here. The pixel comparison catches it when it changes a picture
that is later output.

Directed damaged cases
~~~~~~~~~~~~~~~~~~~~~~

``make test-damage`` also runs the directed cases and the back end watchdog
cases below, and ``make damage-bus`` (outside CI) runs the bus-error cases and
the watchdog cases again. Every case is compared with the model
and ffmpeg as above. The ``damage.clean_<stream>`` cases send each clean stream
undamaged through the same path, so that a damaged case that fails can be told
apart from a feature that is missing. Damaged streams that a case keeps as a
file are in ``dv/tests/cases/damaged``, so that the tests that read every
stream of ``dv/tests/cases`` see clean streams only. NAL units are counted from 0 in the clean
stream, so NAL unit 4 is the second slice of the first picture. The
``damage.written_*`` cases send a written stream that refers to missing pictures
on purpose. Every picture is compared with the model, and a picture is
compared with ffmpeg only where the model's decode equals ffmpeg's, because
ffmpeg substitutes missing references in its own way.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Case
     - Stimulus
     - Expected outcome
   * - ``damage.i_slices8_drop``
     - ``qcif_cavlc_i_slices8`` with slice 4 of picture 1 dropped
     - The slices above and below the lost one match ffmpeg exactly, because no
       edge between a decoded and a concealed macroblock is filtered
       (design review finding 16).
   * - ``damage.cabac_truncate``
     - ``qcif_cabac_ip`` with the second slice of the IDR picture cut to 600
       bytes
     - The slice ends at the read past the end of its data and the next slice
       decodes exactly.
   * - ``damage.cavlc_truncate``
     - ``qcif_cavlc_ip`` with NAL unit 4 cut to 450 bytes
     - The model reads past the end of the NAL unit in macroblock 51, the slice
       keeps 18 macroblocks and the third slice matches ffmpeg.
   * - ``damage.cavlc_out_of_range``
     - ``qcif_cavlc_ip`` with bit 2 of byte 476 of NAL unit 4 flipped
     - The model finds mb_type out of range in macroblock 52, the slice keeps
       19 macroblocks and the third slice matches ffmpeg.
   * - ``damage.cabac_overrun``
     - ``qcif_cabac_ip`` with bit 1 of byte 1,907 of NAL unit 4 flipped
     - The slice decodes past macroblock 65 in the model, ends as bad at
       ``end_mb`` (66) with its 33 macroblocks kept, and the next slice, which
       starts at macroblock 66, matches ffmpeg.
   * - ``damage.cabac_cbp_end``
     - ``qcif_cabac_ipb`` damaged by ``damage.py`` with seed 22 at a rate of
       0.15 (stream ``qcif_cabac_ipb.mixed22`` of the first damage runs). The
       second slice of the last picture is cut to 18 bytes.
     - The renormalization after the last coded_block_pattern bin of
       macroblock 58 reads the bit after the rbsp_stop_one_bit, so macroblock
       58 is dropped and the slice keeps 3 macroblocks (H.264 9.3.3.2.1, and
       the damage rules of the reference model).
   * - ``damage.mbaff_split_field_top``
     - ``mbaff_cavlc_ip`` with its second picture (NAL unit 6) cut to 480
       bytes
     - The slice ends in the bottom macroblock (35) of a pair whose top
       macroblock is a decoded field macroblock, so the pair holds a decoded
       field macroblock and a concealed frame macroblock. Every line of the
       pair, its deblocking and the pictures predicted from it equal the model.
   * - ``damage.mbaff_split_frame_top``
     - ``mbaff_cavlc_ip`` with NAL unit 6 cut to 90 bytes
     - The reverse kind of pair: a decoded frame top macroblock (2) over a
       concealed bottom macroblock (3), so the top edge of the concealed
       macroblock is not filtered. Every picture equals the model.
   * - ``damage.mbaff_split_colocated``
     - ``mbaff_cavlc_b_temporal`` with NAL unit 12 (a reference P picture) cut
       to 579 bytes
     - The slice ends in macroblock 37 under a decoded intra field macroblock,
       in the picture that the next B picture takes as RefPicList1[0] with
       temporal direct. The B macroblocks at that pair are not direct, so the
       co-located rule for split pairs is not reached. Every picture equals
       the model.
   * - ``damage.field_conceal_bottom``
     - ``written_paff_mixed`` with NAL unit 6 (a bottom field that is the
       second field of its frame) cut to 4,000 bytes and NAL unit 8 (a bottom
       field that is the first field) cut to 2,000 bytes
     - The tail of each bottom field is concealed. The first run copies from
       the top field of its own frame, because the bottom field of that frame
       is the one being decoded, and the second copies from the bottom field
       of the frame before it. Every picture equals the model.
   * - ``damage.cabac_mvd_range``
     - ``dv/tests/cases/damaged/qcif_cabac_pyramid_wp_noise17.264``, stream 200
       (``qcif_cabac_pyramid_wp.noise17``) of the damage run, committed
       because the noise filter's choices depend on the ffmpeg version. It
       was made from the clean ``qcif_cabac_pyramid_wp`` with ``ffmpeg -i
       qcif_cabac_pyramid_wp.264 -c copy -bsf:v
       "noise=amount=if(eq(mod(n+17\,3)\,0)\,0\,4613)" -f h264``.
     - The damaged CABAC slice at macroblock 33 of the picture with POC 14
       decodes an mvd of 30,125 in macroblock 43, which the range of H.264
       7.4.5.1 allows, and ends where it runs into the next slice, so the
       picture has 2 concealed macroblocks. Every picture, the ring records
       and the DONE entries equal the model.
   * - ``damage.gap_frame_num_backward``
     - ``qcif_cavlc_implicit`` damaged by ``damage.py`` with seed 82 at a rate
       of 0.15 (``qcif_cavlc_implicit.mixed82`` of the damage run). A damaged
       slice of access unit 5 carries frame_num 5 between two slices with
       frame_num 4.
     - The third picture of that access unit follows PrevRefFrameNum 5 with
       frame_num 4, a gap of 14 frame numbers that passes 0. The four gap
       frames unmark every decoded reference and point at the picture with
       frame_num 5, so the picture is concealed spatially and its list holds
       two gap frames. Every picture, the ring records and the DONE entries
       equal the model.
   * - ``damage.bumping_damaged_nonref``
     - ``qcif_cabac_pyramid_wp`` damaged by ``damage.py`` with seed 80 at a
       rate of 0.15 (``qcif_cabac_pyramid_wp.mixed80``). A damaged slice of a
       non-reference B picture (POC 2) carries POC 10 and starts a picture of
       its own.
     - Bumping with a DPB of four frames outputs POC 2 when the POC 10
       picture is stored, and POC 6 of the next access unit leaves before
       POC 8 and POC 10. Every PIC entry comes in the model's order.
   * - ``damage.field_substitute_parity``
     - ``written_fields`` damaged by ``damage.py`` with seed 4 at a rate of
       0.15 (``written_fields.mixed4``). The bottom field of the IDR frame is
       dropped, so the list of the next bottom field is one field short.
     - The missing entry is substituted by the first field of the current
       frame (parity top), never by the field being decoded. Every picture
       and the ring records equal the model.
   * - ``damage.gap_status_intra``
     - ``mbaff_implicit_fade`` damaged by ``damage.py`` with seed 4 at a rate
       of 0.15 (``mbaff_implicit_fade.mixed4``). The only slice of the second
       access unit is dropped.
     - The intra picture after the gap uses no list, and its job still ends
       CONCEALED because the SPS does not allow the gap.
   * - ``damage.pps_out_of_range``
     - ``dv/tests/cases/damaged/qcif_cavlc_pyramid_wp_noise101.264``, stream 1209
       (``qcif_cavlc_pyramid_wp.noise101``) of the damage run, committed as
       ``damage.cabac_mvd_range`` is. It was made with ``ffmpeg -i
       qcif_cavlc_pyramid_wp.264 -c copy -bsf:v
       "noise=amount=if(eq(mod(n+101\,3)\,0)\,0\,2289)" -f h264``. The
       start code after the first PPS is damaged, so the PPS runs on into the
       SEI and its second_chroma_qp_index_offset is 3,856.
     - The PPS is dropped, so both slices of the first access unit name an
       unknown PPS and its job ends CONCEALED, not UNSUPPORTED. Every picture
       equals the model. The case is simulated with seed 101, that of the
       stream in the run, because with seed 0 the design gives the right
       status (known issues).
   * - ``damage.cabac_init_error``
     - ``dv/tests/cases/damaged/qcif_cabac_pyramid_wp_mixed152.264``, stream 1820
       (``qcif_cabac_pyramid_wp.mixed152``) of the damage run, made from the
       clean ``qcif_cabac_pyramid_wp`` with ``python3 dv/streams/damage.py
       qcif_cabac_pyramid_wp.264 out.264 --seed 152 --rate 0.15``
     - The slice at macroblock 66 of the first picture starts with the
       illegal offset 511, so ``ntv_cabac`` fails its init while the slice's
       first mb_type request waits. The request must stay offered until the
       cancel that ends the slice (``a_cabac_req_hold``, design review), and
       it does. The file is split into jobs without the report of
       ``damage.py``, and a reference list entry and two pictures then
       differ from the model after MMCOs on missing pictures, so the case
       fails and is listed in the known issues.
   * - ``damage.cabac_init_error_run``
     - The same stream made by ``dv/streams/damage.py`` with ``--seed 152
       --rate 0.15``, whose report splits the jobs as the damage run does
     - The same request hold. Every picture, the ring records and the DONE
       entries equal the model.
   * - ``damage.written_bad_refs``
     - ``written_bad_refs``: three list entries with one picture held, MMCO 1
       on a missing picture number, MMCO 3 with a long-term index beyond
       MaxLongTermFrameIdx
     - Entries without a picture are substituted, both MMCOs are skipped, and
       the jobs end CONCEALED.
   * - ``damage.written_gap_mmco5``
     - ``written_gap_mmco5``: a frame_num gap and MMCO 5 in the same picture
     - The gap frames are added and then unmarked with every other reference,
       and the descriptor POC of that picture is 0.
   * - ``damage.written_gap_mmco12``
     - ``written_gap_mmco12``: a frame_num gap and, in the same picture, MMCO 1
       on both gap frames and MMCO 2 on the only long-term frame, then
       non-reference pictures whose lists name a gap frame and the long-term
       frame
     - Every reference but the current picture is unmarked, so the last two
       pictures get substituted entries and their jobs end CONCEALED.
   * - ``damage.written_gap_one_ref``
     - ``written_gap_one_ref`` on a context opened with three slots:
       ``max_num_ref_frames`` 1 and a gap of two frames (design review
       finding 15)
     - The gap frames point at the slot of the last decoded picture, which is
       not given to a new picture while a gap frame is a reference, and every
       picture equals the model's.
   * - ``damage.written_gap_nonref``
     - ``written_gap_nonref`` on a context opened with three slots:
       ``max_num_ref_frames`` 1, a gap of one frame, then three non-reference
       pictures that predict from the gap frame (design review finding 15)
     - The gap frame stays a reference through the non-reference pictures, so
       the third of them takes the slot output last rather than the gap frame's
       slot, which was output longer ago. Every picture equals the model's and
       ffmpeg's.
   * - ``damage.cavlc_gap``
     - ``qcif_cavlc_ip`` with the whole second access unit (a reference P
       picture) dropped
     - A frame_num gap that the SPS does not allow: the gap frame points at the
       IDR picture and is flagged errored, list entries that name it are
       substituted, and every picture equals the model's.
   * - ``damage.hd_single_slice``
     - A 1280x720 CABAC intra picture of one slice with one bit flipped near
       its start, then a clean picture
     - The back end watchdog does not fire, the job ends CONCEALED and not
       TIMEOUT, and the second picture matches ffmpeg (design review
       finding 1).
   * - ``damage.buserr_<client>_<slverr or decerr>``
     - Contexts 2, 5 and 9 decode ``qcif_cavlc_ip`` one access unit at a
       time. One burst of one client of context 2 (bitstream, parameter set,
       ring and co-located reads, reference reads, and parameter set, ring,
       motion, pixel and descriptor writes) is answered SLVERR or DECERR once
       the back end starts the context's third picture. Parameter set writes
       are failed from the start, because a repeat equal to the stored
       parameter set need not be written. Then context 2 is closed, opened
       again and decodes the whole stream.
     - Exactly one job of context 2 ends BUS_ERROR, contexts 5 and 9 end every
       job OK with every picture equal to ffmpeg's, and the reopened context
       decodes every picture exactly. Jobs of context 2 after the error may
       end OK once the stream sends its parameter sets again with an IDR
       picture.
   * - ``damage.watchdog_itq``, ``damage.watchdog_inter``
     - As the bus-error cases, but instead of an error response a testbench
       hook forces the ready of one back end stage (``ntv_itq`` or
       ``ntv_inter``) low from the first pulse that gives that stage a
       macroblock of context 2's third picture, until ``flush`` rises.
     - The flush comes after at least 65,535 cycles. Exactly one job of
       context 2 ends TIMEOUT, every earlier job of context 2 ends OK, every
       picture that context 2 outputs before its CLOSE equals ffmpeg's (so
       the abandoned picture and pictures predicted from it are never
       output), contexts 5 and 9 end every job OK with every picture equal to
       ffmpeg's, the bus checker stays silent, and after CLOSE and OPEN the
       context decodes every picture exactly.

Cases not written yet: a slice ended by the bin ceiling or by the front end
watchdog (both need written streams), and an MMCO 2 that names a long-term
picture the DPB does not hold, which the model skips but no stream reaches.
The damage run also reaches values out of range, reads past the end of the NAL
unit and CABAC slices that decode past the first macroblock of the next slice
(design review case 13) in every round.

Failing memory regions
~~~~~~~~~~~~~~~~~~~~~~

``make damage-bus-region`` (outside CI, about 15 minutes on two workers)
probes the context fence with a memory region that fails for a while rather
than with one error response. Contexts 5 and 9 decode the whole stream beside
context 2, which has four old jobs, one access unit each, the last two back to
back in the ring so that its front end runs one picture ahead. From the moment
the back end starts the context's third picture, every burst of one client of
context 2 into its region is answered SLVERR or DECERR. The parameter set
clients fail from the start instead, because the stream writes and reads its
parameter sets at its first slice only. When you see the first error
response, the testbench writes a DECODE of the whole stream (parameter sets
and an IDR picture first) from a new copy, then a FLUSH. The region keeps
failing until the first data beat of the next command of the context that
starts after the fence, and then it stops failing. Until that beat the command
has no byte of its stream, so every burst that the region fails belongs to the
jobs the fence ends. To give old requests that still wait for the port time to
meet the failing region, stream reads take 3,000 extra cycles of latency from
the first error until that beat. The bitstream client is the exception. Each
old job reads its access unit from a buffer of its own, the buffers of the
jobs read before the first error fail for ever, and a job that starts after
the fence reads a buffer that does not fail.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Client
     - Region of context 2
   * - ``dma_read``
     - Stream buffers of the old jobs read before the first error
   * - ``ps_read``, ``ps_write``
     - Parameter set store (PPS records alone on seeds 3 and 4)
   * - ``ring_read``, ``ring_write``
     - Syntax ring
   * - ``col_read``, ``refc_read``, ``motion_write``, ``desc_write``
     - DPB, bursts of the client's ID
   * - ``pixel_write``
     - DPB, pages of every slot
   * - ``emap_write``
     - DPB, error map of every slot

Each client runs four times: seed 1 with SLVERR and seed 3 with DECERR on
``qcif_cavlc_ip``, and seed 2 with DECERR and seed 4 with SLVERR on
``qcif_cabac_ipb_direct`` (co-located reads use that stream on every seed).
Seeds 3 and 4 also start the region 5,000 and 2,500 cycles later (except on
``dma_read``, whose old streams have been read by then) and lower the memory's
ready chance to 40% and 30%. Cases are named
``damage.region_<client>_<response>_<stream>_s<seed>``. Command fetch and
completion writes belong to no context, and an error on them is fatal, so
they have no region case (``top.fatal_cmd``, ``top.fatal_cpl`` and
``top.fatal_fetch`` cover them). ``make test-damage`` runs three of the cases:
``refc_read`` and ``pixel_write`` on seed 1 and ``ring_write`` on seed 2.

A case fails unless all of the following hold:

* Of the old jobs that started before the fence, exactly one ends BUS_ERROR,
  those after it end ABORTED and those before it OK or ABORTED. An old job
  whose stream is first read after the fence has started runs normally and must
  not end BUS_ERROR, ABORTED or TIMEOUT.
* The DECODE and FLUSH written after the first error and the CLOSE end OK, and
  every picture of that DECODE equals the model's.
* Context 2 is fenced exactly once, counted on the context reset interface.
* When the fence ends, no burst into a buffer of context 2 is outstanding, and
  no such burst of the old jobs is issued after it until the first data beat
  of the next command. When the next command reads its stream, none is
  outstanding either.
* Contexts 5 and 9 end every job OK with every picture equal to ffmpeg's, the
  pictures that context 2 outputs for its old jobs equal ffmpeg's, every
  command retires once in ring order, and the bus checker sees no write
  outside the buffers of its job.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 34 46 20

   * - Run
     - Result
     - Measured by
   * - The whole run: 2,000 progressive streams (rounds 1 to 167 of the 12
       sources) and 170 interlaced streams (rounds 1 to 10 of the 17
       sources), on the tree of commit ``d9ef4d4``, on three workers of a
       machine shared with other jobs, in 2 hours 25 minutes
     - Every job retires and no write leaves its buffers. 18,528 of 18,531
       clean slices (99.98%) match ffmpeg, against the target of 99%. The
       three misses are all in CAVLC IDR pictures, where the decoder
       conceals an intact slice that follows a damaged one (known issues):
       ``damage.qcif_cavlc_ip.noise11`` and ``damage.qcif_cavlc_ip.noise163``
       (picture 3, POC 0, slice at macroblock 66) and
       ``damage.cif_cavlc_ip.mixed156`` (picture 2, POC 0, slice at
       macroblock 308). 11 streams fail a check. In eight CABAC streams
       (``qcif_cabac_pyramid_wp.mixed40``, ``mixed56``, ``mixed68``,
       ``mixed90``, ``mixed136`` and ``mixed152``,
       ``qcif_cabac_ip.mixed68`` and ``qcif_cabac_direct_spatial.mixed146``)
       the assertion ``a_cabac_req_hold`` of ``ntv_mbsyn_check`` fires. In
       ``written_fields.mixed6``, ``written_b_fields.mixed6`` and
       ``written_field_marking.mixed6`` the FLUSH ends CONCEALED because it
       completes an unpaired field, as the picture manager notes require and
       the model agrees, while the testbench expects OK. 11,929 of 11,988
       output pictures equal the model's. 82 streams have a ring difference
       from the model. 43 of them are end records whose slice counts leave
       out an unparsable slice header, because the run's model copy predates
       ``529d193``. The others include the misses, the conceal-run parity of
       field sources, the CABAC mvd range of
       ``damage.qcif_cabac_pyramid_wp.noise17`` (known issues) and records of
       damaged pictures that were not examined. 11 streams have a DONE entry
       that differs from the model's.
     - ``make damage``
   * - The same streams, CAVLC sources only
     - 1,000 streams, every job retires, no write leaves its buffers, 10,008
       of 10,011 clean slices (99.97%) match ffmpeg
     - ``make damage``
   * - The same streams, CABAC sources only
     - 1,000 streams, every job retires, no write leaves its buffers, 8,520
       of 8,520 clean slices (100.0%) match ffmpeg
     - ``make damage``
   * - The same run, interlaced sources (counted apart)
     - 170 streams, every job retires, no write leaves its buffers, 302 of
       302 intact whole pictures match ffmpeg
     - ``make damage``
   * - The 44 cases of ``make test-damage`` on the tree that added
       ``damage.cabac_mvd_range``, run as three parts on one or two workers
       of a machine shared with other jobs: the first 29 cases, the last 11
       directed cases alone (``--only``), and the four cases that an earlier
       run of the same testbench had kept, checked again with ``--reuse``
       against the model with the 20-bit transform rule
     - 43 cases pass and ``damage.cabac_mvd_range`` fails as listed in
       ``dv/xfail.txt``. Every job retires, no write leaves its buffers,
       468 of 468 clean slices match ffmpeg, and every output picture of the
       43 passing cases equals the model's. The 12 noise streams of the first
       progressive round are among the cases and have no difference from the
       model.
     - ``make test-damage``
   * - Interlaced streams 1 to 58 of the damage run (rounds 1 to 3 of 10
       and part of round 4), on the same tree, on one or two workers,
       stopped there for time
     - Every job retires, no write leaves its buffers, 61 of 61 intact whole
       pictures match ffmpeg. Three streams differed from the model:
       ``mbaff_cavlc_slices.noise1`` (the model's transform arithmetic, now
       fixed), ``written_paff_mixed.noise1`` (the order of two PIC entries
       after a frame_num gap) and ``written_paff_mixed.mixed2`` (a nonzero
       pcm_alignment_zero_bit). See known issues.
     - ``dv/damage/run.sh BUILD --count 0 --interlaced 170``
   * - A sample of the progressive part: round 12 and the first three
       streams of round 23 (``--count 2000 --every 11 --start 12``, stopped
       after 15 streams for time), on the same tree
     - Every job retires, no write leaves its buffers, 102 of 102 clean
       slices match ffmpeg, 91 of 91 output pictures equal the model, and no
       stream differs from the model.
     - ``dv/damage/run.sh BUILD --count 2000 --every 11 --start 12``
   * - The 13 streams of the damage run on commit ``30a275e`` that differed
       from the model (``written_paff_mixed.noise1`` left out, see known
       issues) and three of a later run on the same commit
       (``qcif_cavlc_pyramid_wp.noise101``, ``qcif_cabac_ipb.mixed114``,
       ``qcif_cabac_pyramid_wp.mixed128``), each run again alone on the RTL
       of that commit (``--streams``, two workers), then checked again with
       ``--reuse`` against the model after its changes
     - Every job retires, no write leaves its buffers, 76 of 76 clean slices
       and 1 of 1 intact interlaced picture match ffmpeg. Every stream
       reproduced its difference. With the changed model, seven progressive
       streams equal it. ``qcif_cabac_pyramid_wp.mixed80``,
       ``qcif_cavlc_implicit.mixed82``, ``qcif_cabac_ipb.mixed114``,
       ``qcif_cavlc_pyramid_wp.noise101`` and the five interlaced streams
       still differ, each by a fault of the design that a directed case
       above holds (known issues).
     - ``dv/damage/run.sh BUILD --count 1533 --streams
       517,692,771,920,956,983,993,1076,1209,1359,1532`` and ``--count 0
       --interlaced 68 --streams 59,64,65,66,67``

   * - The 49 cases of ``make test-damage`` on commit ``61f6c9d`` (RTL of commit
       ``30a275e``), two workers
     - 44 cases pass and the five new directed cases fail as listed in
       ``dv/xfail.txt``. Every job retires, no write leaves its buffers, 491
       of 491 clean slices and 9 of 9 intact interlaced pictures match
       ffmpeg, and 290 of 296 output pictures equal the model (the other six
       are in the failing cases).
     - ``make test-damage``

   * - The 44 cases of ``make damage-bus-region`` on commit ``5b6928d``, two
       workers beside other runs, in 18 minutes
     - 44 cases pass. In every case the context is fenced once, no burst of
       the context is outstanding at the fence end or issued after it, and
       the new DECODE ends OK with every picture equal to the model's. 922 of
       922 clean slices match ffmpeg and 922 of 922 output pictures equal the
       model.
     - ``make damage-bus-region``
   * - The 55 cases of ``make test-damage`` with the three region cases, on
       commit ``0974795`` (``.ci/run``)
     - 55 cases pass. Every job retires, no write leaves its buffers, 557 of
       557 clean slices match ffmpeg, and 379 of 379 output pictures equal the
       model.
     - ``make test-damage``

The failing cases of ``make test-damage`` and ``make damage-bus`` are listed in
``dv/xfail.txt`` with their reasons.

Run time
~~~~~~~~

Nearly all of a stream's time is the simulation of the decoder. Cases run one
at a time through the functions of ``dv/damage/run.py`` took, per stream, 2.5
to 12.4 s of processor time in the testbench (14,500 to 23,800 simulated
cycles per second on the shared machine, 49,000 to 183,000 cycles per
stream), 0.03 to 0.2 s in the model, 0.1 to 0.3 s for ffmpeg's noise filter or
``damage.py``, and about 0.1 s for the checks. A testbench that starts and
stops without a command takes 0.08 s. The testbench is built without tracing,
at ``-O1``. The clean sources are made once per run (about 30 s). The
mean of 30 profiled streams, two per source over all 12 progressive sources
and three interlaced ones, gives 108,000 cycles per stream for the eight
older progressive sources, 103,000 for the four newer ones and 92,000 for the
interlaced sources. At the slowest rate measured (15,600 cycles per second)
and with 0.6 s per stream outside the testbench, the 2,170 streams of ``make
damage`` need about 16,000 processor seconds, which is about 33 minutes on
8 free cores, well inside the three hours allowed. On the shared machine the
whole run took 2 hours 25 minutes on three workers, at 3 to 35 streams a minute
as the load of the other jobs changed.

Coverage
--------

``make coverage`` runs a set of unit and top-level tests with Verilator line
coverage (``--coverage-line``, which also gives a point to every branch of an
``if`` and every case item) and with the test plan's cover points and
covergroups (``--coverage-user``). Toggle coverage is off. ``dv/cov/run.sh``
runs the tests through their usual make targets, with ``dv/cov/bin/verilator``
ahead of the real Verilator on ``PATH``. That script adds the coverage options
to every simulator build, adds the cover point and covergroup modules to every
build of the whole decoder, and makes each simulator run write its own data
file under ``$(BUILD)/coverage/data``. It also moves the ``-O`` level of
``-CFLAGS`` into ``OPT_FAST``, so that the rarely run files are compiled
without optimization. The coverage setup function has one call per point, and
gcc needs most of an hour for it at ``-O1``.

The unit tests run in one lane and the whole-decoder cases in another, side
by side. The reference model is built first, because both lanes use it. The
whole-decoder lane runs ``test-top-all`` (``COV_TOP_CASES``), then
``test-top-long`` on the streams of ``COV_TOP_STREAMS``, then ``damage``,
in turn, because they share one testbench through ``NTV_TB_TOP``. The
simulator script that ``dv/cov/bin/verilator`` writes follows its own link, so
that a linked testbench runs under coverage as well.

The data files are merged with ``verilator_coverage``, and
``dv/cov/report.py`` prints the figures below, the five largest uncovered
areas of each unit, every cover point and every covergroup bin. It writes the
same figures to ``$(BUILD)/coverage/coverage.json``, and an annotated copy of
the sources is left in ``$(BUILD)/coverage/annotated``.

* A source line counts when a line or branch point stands for it, and it is
  hit when one of those points was hit in any instance of its module.
* A branch is an ``if``, ``else if``, ``else`` or case item point, counted
  once over all instances.
* Only files under ``rtl/`` count, and a unit is its folder (``lib`` holds the
  FIFO and the RAM wrappers). Continuous assignments have no points, so the
  interfaces and ``ntv_top`` do not appear.
* An uncovered area is a run of uncovered lines of one file in which no gap is
  longer than three lines.

``dv/cov/exclusions.tsv`` lists what is left out, each entry with its reason:
the bound checker modules (``*_check.sv``), which hold only assertions, and the
simulation models of the ASAP7 RAM macros. Nothing inside a unit's logic is
excluded, so the default items of full case statements still count as misses.

Verilator 5.052 never counts a case item or an ``if`` branch whose body is a
``return`` statement inside a function. Such a point stays at zero in every
run although the code runs. For that reason the functions of ``ntv_itq_pkg``
(``chroma_qp``, ``scale_4x4``, ``scale_8x8``) and of ``ntv_refc``
(``partition_start``, ``partition_size``, ``clamp``, ``page_row_of``) assign
their result to a variable and return it once at the end. Two functions still
return from inside a branch, and their points count as misses:
``register_value`` and ``is_mapped`` in ``ntv_host_regs`` (20 points), and
``scale_wide`` in ``ntv_itq_core4`` (three case items and three ``if``
branches).

The run fails when a test fails, when no data is found, when a cover point is
not hit, when a covergroup bin is empty without a reason, or when the lines or
the branches of the whole RTL are below 90%. A unit below 90% is marked in the
table but does not fail the run alone.

Each variable below takes a list, and an empty value runs none of that kind,
so that a part of the set can be run alone.

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
   * - ``COV_UNITS``
     - every unit test except ``test-mbsyn``: ``host mem nal cabac dpb bectl
       mvp refc inter itq intra dbf``
   * - ``COV_NAL_STREAMS``
     - ``concat_cqm_chroma written_field_marking gray_crop_high
       written_cabac_escape mbaff_cabac_b_pyramid written_marking
       qcif_cabac_weight_p qcif_high_cavlc_qp6 written_gap_poc1
       written_unpaired_field written_scaling written_weight_b``, the streams
       of ``dv/tests/cases`` that ``test-nal`` runs after its own cases
       (``NAL_STREAMS``). ``make test-nal-long`` runs every stream.
   * - ``COV_MBSYN_STREAMS``
     - ``qcif_cbp_ip gray_crop_high qcif_main_refs_b qcif_high_cabac_b_wp
       qcif_main_slices qcif_high_cabac_slices written_cabac_pcm
       mbaff_cabac_ip``, run through ``test-mbsyn-long``. The two-context,
       fence and ``end_mb`` cases of that test need the first six.
   * - ``COV_TOP_CASES``
     - ``top.qcif_ip top.bdelay top.few_slots top.cabac_direct_temporal
       top.cavlc_weight_p top.cabac_pcm_edges top.ring_wrap
       top.mbaff_cavlc_temporal top.mbaff_cabac_temporal top.b_fields
       top.unpaired_field``, run through ``test-top-all``
   * - ``COV_TOP_STREAMS``
     - ``gray_crop_high qcif_high_cabac_slices mbaff_high_cavlc_8x8
       mbaff_implicit_fade qcif_main_wp_pyramid concat_cqm_chroma
       written_paff_mbaff_direct written_b_lists qcif_cabac_weight_implicit
       qcif_cavlc_weight_implicit written_mbaff_weighted
       mbaff_cabac_b_pyramid qcif_cabac_weight_p written_cache_set
       written_field_marking written_mbaff_cabac_pcm
       written_paff_frame_direct written_weight_b``, run as their
       ``top.long_`` cases through ``test-top-long``. Together with the
       streams of ``COV_TOP_CASES`` they hold every covergroup bin that any
       clean stream of ``dv/tests/cases`` holds (see Covergroups).
   * - ``COV_DAMAGE_COUNT``
     - 8, the first eight noise-damaged streams of ``make damage``, one per
       clean stream
   * - ``COV_DAMAGE_INTERLACED``
     - 17, one noise-damaged copy of each interlaced source of ``make
       damage``: the 13 MBAFF streams and the four field streams
       ``written_fields``, ``written_b_fields``, ``written_field_marking``
       and ``written_paff_mixed``

Coverage results
~~~~~~~~~~~~~~~~

``make coverage BUILD=build JOBS=3`` was run under ``taskset -c 0-5`` on the
RTL of commit ``1cb0128``, on the shared 8-core machine at a load average of
20 to 31. Its set was the one above with ``written_cache_set`` as one more
stream of ``COV_TOP_STREAMS``. Every unit test passed: ``test-host`` (340 s),
``test-mem`` (199 s), ``test-nal`` (778 s), ``test-cabac`` (487 s),
``test-dpb`` (704 s), ``test-bectl`` (48 s), ``test-mvp`` (139 s),
``test-refc`` (847 s), ``test-inter`` (331 s), ``test-itq`` (133 s),
``test-intra`` (302 s) and ``test-dbf`` (383 s). ``test-top-all`` passed its
11 cases in 2,710 s, of which 1,707 s built the whole-decoder testbench, and
``top.mbaff_cavlc_temporal``, ``top.mbaff_cabac_temporal``, ``top.b_fields``
and ``top.unpaired_field`` are among them. ``test-top-long`` passed 17 of its
18 cases in 1,611 s. ``top.long_written_cache_set`` was stopped after four
minutes, because its 740,000 cycles run slower than the 900 s that
``dv/top/run.sh`` gives a case under coverage, and the stream has left the
set (see Covergroups). ``damage`` passed its
25 noise-damaged streams (8 progressive, 17 interlaced) in 1,366 s: every job
retired, no write left its buffers, and 48 of 48 clean slices matched
ffmpeg. ``damage.written_paff_mixed.noise1`` differs from the model in the
order of two PIC entries (see the known issue Bumping at a frame_num gap).

The run script itself stopped with a syntax error when its unit lane ended,
because its file had been edited while it ran, and bash reads a script as it
goes. ``test-mbsyn-long`` (56 of 56 cases, 1,045 s), the merge and the report were then run by
hand with the commands of ``dv/cov/run.sh``, into the same data folder. The
figures below come from that merge of 446 data files.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines hit
     - Lines %
     - Branches hit
     - Branches %
   * - ``bectl``
     - 383 / 387
     - 99.0
     - 175 / 181
     - 96.7
   * - ``cabac``
     - 1,433 / 1,464
     - 97.9
     - 804 / 846
     - 95.0
   * - ``dbf``
     - 549 / 556
     - 98.7
     - 257 / 263
     - 97.7
   * - ``dpb``
     - 1,396 / 1,426
     - 97.9
     - 670 / 696
     - 96.3
   * - ``host``
     - 417 / 440
     - 94.8
     - 226 / 247
     - 91.5
   * - ``inter``
     - 515 / 524
     - 98.3
     - 164 / 174
     - 94.3
   * - ``intra``
     - 769 / 782
     - 98.3
     - 318 / 328
     - 97.0
   * - ``itq``
     - 724 / 742
     - 97.6
     - 305 / 316
     - 96.5
   * - ``lib``
     - 32 / 32
     - 100.0
     - 24 / 24
     - 100.0
   * - ``mbsyn``
     - 3,728 / 3,777
     - 98.7
     - 1,516 / 1,568
     - 96.7
   * - ``mem``
     - 256 / 259
     - 98.8
     - 95 / 99
     - 96.0
   * - ``mvp``
     - 1,046 / 1,052
     - 99.4
     - 497 / 503
     - 98.8
   * - ``nal``
     - 1,749 / 1,841
     - 95.0
     - 949 / 1,018
     - 93.2
   * - ``refc``
     - 750 / 753
     - 99.6
     - 291 / 293
     - 99.3
   * - total
     - 13,747 / 14,035
     - 97.9
     - 6,291 / 6,556
     - 96.0

Every unit is at 90% or more of its lines and branches. The
``ntv_itq`` and ``ntv_refc`` figures count the points of the functions that
now return once. ``ntv_host`` holds the 20 points of ``register_value`` and
``is_mapped``, which Verilator cannot count, and ``ntv_itq`` the six of
``scale_wide``. The annotated sources in ``$(BUILD)/coverage/annotated`` show
every missed point.

Time of the run
~~~~~~~~~~~~~~~

The whole-decoder testbench dominates the build. With the cover points and
the covergroups its Verilator output is 199 files and 81 MB of C++. In this
run it took 1,707 s (1,519 s of it in the C++ compile) with a cold
``ccache`` at a load average of 20 to 30, where each compile job got about a
seventh of a core. The same build took 262 s on the same machine at a load
average of 2 to 8. With ``-j 3`` Verilator 5.052 joins the C++ files into three
groups per kind (``--output-groups`` follows the build jobs), so a change in
one RTL file can recompile every group, and the largest group (20 MB)
compiled alone for the last twelve minutes of the build.
``dv/cov/bin/verilator`` now passes ``--output-groups 0``, so that every file
is compiled and cached on its own. That option has been run on the
``test-bectl`` build only (21 of 21 cases passed), and the whole-decoder build
with it has not been timed.

The unit lane took 4,694 s without ``test-mbsyn-long`` (1,045 s by hand), and the
whole-decoder lane 5,687 s, so the run took about 95 minutes against the aim
of half an hour on two cores.

Cover points
~~~~~~~~~~~~

The top-level cases must reach every cover point below. The points are
concurrent ``cover property`` statements in
``dv/cov/ntv_cov_points.sv``, bound into ``ntv_top``, and
``dv/cov/ntv_cov_bs.sv``, bound into ``ntv_dbf_bs``. Each is named, because
Verilator merges the points of a generate loop into one.

.. list-table::
   :header-rows: 1

   * - Points
     - Hit when
   * - ``c_mb_i4x4``, ``c_mb_i16x16``, ``c_mb_p_skip``,
       ``c_mb_inter_16x16``, ``c_mb_inter_16x8``, ``c_mb_inter_8x16``,
       ``c_mb_inter_8x8``
     - A macroblock of that class and partition shape reaches step 5 on a
       sync pulse and is not concealed. The points count macroblocks of P and
       B pictures alike.
   * - ``c_intra_4x4_vertical`` to ``c_intra_4x4_horizontal_up``
     - An I4x4 macroblock at step 5 has a block with that mode.
   * - ``c_luma_full``, ``c_luma_half``, ``c_luma_quarter``
     - A macroblock on the ``motion_dbf`` interface has a vector of a used
       list whose fractional parts are both zero, include a half position and
       no quarter position, or include a quarter position.
   * - ``c_bs_0`` to ``c_bs_4``
     - One cycle after ``start`` of ``ntv_dbf_bs``, some edge of the
       macroblock has that bS.
   * - ``c_slice_boundary``
     - Two macroblocks of one picture that follow each other at step 5 have
       different slice slots.
   * - ``c_pic_after_slower_pixels``
     - The write response of a completion entry of kind PIC (ID 0) arrives
       after a shorter delay than the latest pixel write response (ID 4). The
       delays are measured from each write address at the top ports.

All 26 points were hit in the run below (Coverage results).

Covergroups
~~~~~~~~~~~

The test plan's functional coverage is kept in covergroups, which every
build of the whole decoder under ``make coverage`` contains. Each group
crosses the picture structure (frame, field picture or MBAFF frame) and the
entropy coder (CAVLC or CABAC) with the feature below, so a bin such as
``cg_mb_b.x_type.mbaff_x_cavlc_x_b_l1_bi_16x8`` counts B_L1_Bi_16x8
macroblocks of CAVLC MBAFF frames. ``ntv_cov_groups`` is bound into
``ntv_top`` and samples each macroblock at step 5 on the sync pulse, with the
slice parameters that it keeps per slice slot from word 0 of each slice
record on the ``recbc`` interface. ``ntv_cov_mb_errors`` is bound into
``ntv_mbsyn_mbfsm`` and ``ntv_cov_slice_errors`` into ``ntv_nal_slice``.
Verilator's ``get_coverage()`` returns 0, so ``dv/cov/report.py`` reads the
bins from the merged coverage data file.

.. list-table::
   :header-rows: 1

   * - Group
     - Sampled
     - Bins crossed with structure and coder
   * - ``cg_mb_i``, ``cg_mb_p``, ``cg_mb_b``
     - Every macroblock that is not concealed, by the slice type of its
       slice
     - The mb_type of I, P and B slices: I_NxN split into 4x4 and 8x8,
       I_16x16 and I_PCM in I slices; P_Skip, the four P partitionings
       (P_8x8ref0 is recorded as P_8x8, because the syntax record does not
       keep it apart) and the intra classes in P slices; B_Skip,
       B_Direct_16x16, the 21 B partitionings with their prediction per
       partition, B_8x8 and the intra classes in B slices
   * - ``cg_sub``
     - Each 8x8 block of a P_8x8 or B_8x8 macroblock
     - The four P sub-macroblock types, B_Direct_8x8 and the twelve other B
       sub-macroblock types
   * - ``cg_transform``
     - Intra NxN macroblocks, and inter macroblocks with a coded luma block
       (the ones that carry transform_size_8x8_flag)
     - 4x4 or 8x8 transform, for intra and inter macroblocks
   * - ``cg_intra``
     - Each 4x4 block of an I_4x4 macroblock, each entry of an I_8x8
       macroblock, each I_16x16 macroblock and the chroma mode of every intra
       macroblock of a 4:2:0 picture
     - The nine 4x4 modes, the nine 8x8 modes, the four 16x16 modes and the
       four chroma modes
   * - ``cg_ref``
     - Each list that an 8x8 block of a P or B macroblock with partitions
       uses (not skipped, not direct), with the index that the record
       carries
     - List 0 or 1, times the reference index 0, 1, 2 to 3, 4 to 15 or 16
       to 31
   * - ``cg_direct``
     - B_Skip and B_Direct_16x16 macroblocks and direct 8x8 blocks
     - Spatial or temporal direct, for each of the three kinds
   * - ``cg_weight``
     - Inter macroblocks of P and B slices
     - Default or explicit weighted prediction in P slices, and default,
       explicit or implicit in B slices
   * - ``cg_conceal``
     - Every concealed macroblock, with the coder of the picture's latest
       slice
     - Temporal or spatial concealment
   * - ``cg_mb_error``
     - Each entry of the ``ntv_mbsyn`` macroblock state machine into its
       error state, with the cause seen in the cycle before
     - The FE watchdog, a residual block error, a CABAC engine error (the
       bin ceiling or a read past the end of the NAL unit), a CAVLC code
       past the end or out of range, a slice that runs into the next one, a
       value out of range, an intra mode that names an unavailable
       neighbor, and a first or next macroblock outside the picture
   * - ``cg_slice_error``
     - Each slice header that ``ntv_nal`` refuses. The structure and the
       coder are not known there, so this group has no cross.
     - A missing parameter set, an unusable one, a read past the end of the
       NAL unit, a weight table out of range, and any other value out of
       range

The run fails when a bin is empty and ``dv/cov/bin_reasons.tsv`` gives no
reason for it. That file holds one pattern per line, matched against the
bin's name, with the reason why no test of ``make coverage`` reaches those
bins. The report prints every empty bin under its reason, and notes a
pattern that also matches bins that were hit. The damaged streams decode
noise as macroblock syntax, so they fill a few bins that no clean stream
holds (P_Skip and B_Skip in field pictures, for example), and the report
notes the patterns that match them.

Which bins a stream holds was read beforehand from the reference model's
macroblock syntax (``mb_syntax.txt``) of every clean stream of
``dv/tests/cases``. On the streams of ``COV_TOP_CASES`` that reading gave
exactly the bins that the covergroups recorded. Of the 642 bins of the
macroblock groups (``cg_mb_i`` to ``cg_weight``), 366 are held by some clean
stream, and the streams of ``COV_TOP_STREAMS`` were chosen so that the set
holds them all, except the bi-predicted 4x4 sub-macroblocks of
``written_cache_set``, which is too slow for the run. The other 276 bins are
held by no stream, and ``dv/cov/bin_reasons.tsv`` says why for each kind:
field pictures come only from the model's stream writer, which writes CAVLC
slices of a few macroblock types, and the x264 streams have no B
sub-macroblocks below 8x8, no P sub-macroblocks below 8x8 in MBAFF frames, no
I_PCM, no explicit bi-predictive weights and no explicit weights in MBAFF
frames. The concealment and error groups are filled by the damaged streams.

.. list-table::
   :header-rows: 1

   * - Group
     - Bins hit
     - Bins
     - Empty, with a reason
   * - ``cg_conceal``
     - 10
     - 12
     - 2
   * - ``cg_direct``
     - 27
     - 36
     - 9
   * - ``cg_intra``
     - 90
     - 156
     - 66
   * - ``cg_mb_b``
     - 108
     - 162
     - 54
   * - ``cg_mb_error``
     - 18
     - 48
     - 30
   * - ``cg_mb_i``
     - 17
     - 24
     - 7
   * - ``cg_mb_p``
     - 35
     - 48
     - 13
   * - ``cg_ref``
     - 32
     - 60
     - 28
   * - ``cg_slice_error``
     - 0
     - 5
     - 5
   * - ``cg_sub``
     - 28
     - 102
     - 74
   * - ``cg_transform``
     - 17
     - 24
     - 7
   * - ``cg_weight``
     - 18
     - 30
     - 12
   * - all
     - 400
     - 707
     - 307

Every bin of the macroblock groups that a clean stream of the set holds was
hit, 400 of the 707 bins in all, and every empty bin has its reason. Of the
error groups, the damaged streams hit ten of the twelve concealment bins (the
other two are field pictures with CABAC) and 18 of the 48 macroblock error
bins. Of the 30 empty error bins, eight are field pictures with CABAC, and
five cannot be hit by design: a CAVLC slice has no CABAC engine error, and a
CABAC slice counts a failed read as an engine error, not a code error. Five
watchdog bins need ``top.fe_watchdog``, which is not in the set, and twelve
were not reached by the 25 damaged streams. ``cg_slice_error`` recorded
nothing, because no slice header of those streams was refused, so it has
never been shown to sample (see the known issues).

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof listed in ``formal/proofs.tsv``,
two at a time (``JOBS``), and then builds and runs the harnesses of the
unbounded proofs as concurrent SVA in Verilator with two seeds. ``formal/run.sh``
copies each ``.sby`` file into ``$(BUILD)/formal`` with absolute file paths,
and a row whose task is ``mode:cover`` runs the same file in cover mode, so
that a harness that cannot reach its interesting state is found. A row passes
only when sby reports ``DONE (PASS``. A failed, undecided or timed-out proof
(``FORMAL_TIMEOUT``, 3,600 s), a missing tool or a missing file fails the run.
The depth column is read from the configuration that sby ran.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Depth
   * - ``cabac_step``
     - ``ntv_cabac_step`` equals two single-bin steps of
       ``formal/cabac/ntv_cabac_bin_ref.sv`` with the fused bypass bin, from
       every legal engine and context state, and leaves Range at least 256
       and Offset below Range (``doc/cabac.rst``)
     - Unbounded. The step has no state, so k-induction at depth 1 is
       complete.
   * - ``mbsyn_ring_cover``, ``mbsyn_ring``
     - The ``ntv_mbsyn`` ring writer never writes a word that the reader has
       not read, and never writes outside the ring, on two contexts with
       rings of three and four words, with fences (``doc/mbsyn.rst``)
     - Unbounded, by k-induction of depth 3 (``smtbmc yices``), with the
       invariants below. The cover run reaches a write after the reader has
       wrapped, within 12 cycles of reset.
   * - ``fifo_depth1`` to ``fifo_depth5``, ``fifo_cover``
     - ``ntv_fifo`` of depth 1 to 5 and width 4: ``count`` equals the items
       held and never exceeds the depth, ``out_valid`` is high exactly when an
       item is held, ``in_ready`` is high whenever there is room, and every
       item leaves once, unchanged and in order. The harness
       (``formal/fifo/ntv_fifo_formal.sv``) follows one accepted item, chosen
       freely, and counts the items ahead of it.
     - Unbounded (``abc pdr``). The cover run reaches a watched item leaving
       a full FIFO.
   * - ``oneport_itq``, ``oneport_intra``, ``oneport_mvp``, ``oneport_mbsyn``, ``oneport_dbf``
     - The one-port RAMs of the unit are never read and written in the same
       cycle: the scaling store, coefficient ring and block store of ``ntv_itq``, the PCM
       ring and line buffer of ``ntv_intra``, the neighbour line, list table
       and co-located buffer of ``ntv_mvp``, the neighbour lines of
       ``ntv_mbsyn`` and the line buffer of ``ntv_dbf``. The whole unit is
       read, from reset, with every input free.
     - Unbounded (``abc pdr``)
   * - ``oneport_mbsyn_stage``
     - Each staging bank of ``ntv_mbsyn_stage`` is never read and written in
       the same cycle. The module is read alone, and the rules of its writer
       (``a_commit_free_bank``, ``a_commit_words`` and ``a_write_free_bank``)
       are assumed. They are checked in simulation only.
     - Unbounded (``abc pdr``)
   * - ``oneport_dbf_recon``
     - Each reconstruction bank of ``ntv_dbf`` is never read and written in
       the same cycle. The whole unit is read from reset, and one rule of
       ``ntv_intra`` is assumed: a row is written to the bank of the current
       step (``recon.wr_bank`` equals the bank of ``ntv_dbf``).
     - Unbounded (``abc pdr``)
   * - ``oneport_nal``
     - The two POC offset entries of ``ntv_nal_store`` are never read and
       written in the same cycle. The store is read alone from reset, and
       one rule of the ``ntv_nal`` parsers is assumed: offsets and commits
       arrive only between a ``build_start`` and its commit, and neither a
       build start, an offset nor a commit arrives while a slice activates.
     - Unbounded (``abc pdr``)
   * - ``memstat_report_cover``, ``memstat_report``
     - ``ntv_mem_stat`` never sends an error report of a context (``err_valid``
       without ``err_host``) in the cycle after one in which ``ctx_busy`` of
       that context was low, and ``job_busy`` of a job stays high from an
       error response of the job through the cycle in which its report is
       sent, and ``ctx_busy`` and ``job_busy`` are high in the cycle after a
       request of the context or job is offered (``doc/mem.rst``). The
       module is read alone with 16 contexts and 16 jobs, from reset with
       every input free. The harness
       (``formal/memstat/ntv_mem_stat_formal.sv``) counts the outstanding
       transactions of each job from the accept, finish and drop inputs and
       follows the report that each job owes.
     - Unbounded (``abc pdr``). The cover run reaches a read and a write
       error report of a context that has had nothing outstanding for two
       cycles, 4 cycles after reset.
   * - ``cabac_step_sva``, ``fifo_sva``
     - The properties of ``cabac_step`` and of the FIFO proofs as concurrent
       SVA in Verilator, 200,000 random legal states and 20,000 cycles of
       random traffic with resets on five FIFO depths. The ring proof's
       properties are asserted by the ``ntv_mbsyn`` checker in every
       simulation that contains the ring writer (``a_no_overwrite`` in
       ``top.ring_wrap`` and ``top.ring_wrap_direct``). The properties of
       ``memstat_report`` are asserted by ``a_ctx_report_busy``,
       ``a_job_report_busy``, ``a_report_busy``, ``a_rd_offer_busy`` and
       ``a_wr_offer_busy`` in ``ntv_mem_check`` in
       every simulation that contains ``ntv_mem`` (``make test-mem``,
       ``make test-host``, ``make test-top``).
     - Two seeds

The one-port proofs bind a small checker (``formal/oneport``) to the module
that drives each RAM and read the unit with ``formal/oneport/ntv_ram_free.sv``
in place of the RAM wrappers, so that every read returns free data and no
RAM contents enter the proof. The unit's outputs are dropped, so that only
the logic that reaches the RAM controls is kept. Each property is also a
concurrent assertion in the unit's checker, which runs in the unit and
top-level tests.

Two proofs need a rule of the logic on the other side of the RAM, and each
assumes it. An assumption is allowed only when the same rule is a concurrent
assertion that runs in simulation where the other side is real:

.. list-table::
   :header-rows: 1

   * - Proof
     - Assumed rule
     - Same rule asserted in
   * - ``oneport_dbf_recon``
     - A reconstruction row is written to the bank of the current step. Both
       units toggle their bank on their copy of the sync pulse, which are
       equal, and ``ntv_intra`` writes its last row two cycles before it
       reports ready.
     - ``a_recon_bank`` in ``ntv_intra_check`` and ``a_recon_write_bank`` in
       ``ntv_dbf_check`` (``make test-intra``, ``make test-dbf``, ``make
       test-top``)
   * - ``oneport_nal``
     - ``ntv_nal_ps`` builds a parameter set between ``build_start`` and
       ``commit``, and ``ntv_nal_slice`` activates only outside a build. A
       slice activation in the middle of a build would move the current SPS
       onto the entry being built, which the store alone with free inputs
       reaches.
     - ``a_build_order`` in ``ntv_nal_store_check`` (``make test-nal``,
       ``make test-top``)
   * - ``oneport_mbsyn_stage``
     - The writer rules of the staging banks
     - ``a_commit_free_bank``, ``a_commit_words`` and ``a_write_free_bank``
       in ``ntv_mbsyn_stage_check`` (``make test-mbsyn``)

The ring proof (``dv/mbsyn/formal/ntv_mbsyn_ring_formal.sv``) reads the word
FIFO, the burst FIFO and the pointers of ``ntv_mbsyn_ringwr`` by hierarchical
names and asserts, besides the two properties, the invariants that make the
induction step pass:

- the words of each context, from its write pointer through the bursts
  awaiting responses, the held word and the word FIFO, carry consecutive
  ring offsets that end at the next offset handed out, except while a fence
  of that context drops words,
- the per-context word count of the writer equals the words it holds,
- the unread words and the words in flight leave at least one word of the
  ring free, and two when a burst is already offered,
- the newest entry of the burst FIFO is the burst being sent, a paired
  burst has its second word at the head of the word FIFO, and the memory
  has one response owed per burst whose last beat was sent,
- the pointers of both FIFOs agree with their counts, and contexts other
  than 0 and 1 hold nothing.

Without them, k-induction from an unconstrained state writes a word of
arbitrary offset after a long stall, and ``abc pdr`` did not decide the
harness in 30 minutes. The proof was checked against a fault in a copy of
``ntv_mbsyn_ringwr``: with its space test relaxed from more than one free
word to at least one, the base case fails at step 7, where the ring fills.

The cover run of ``memstat_report`` assumes the rules that ``ntv_mem_rd``,
``ntv_mem_wr`` and ``ntv_host_retire`` keep, so that its traces are ones the
memory port can produce: accepts stay below 64 reads and 32 writes, a
response or a dropped write belongs to a transaction of the same job, host
flag and context that is still outstanding, and a job keeps its context while
it has work or an error report outstanding. The proof itself assumes none of
them. It was checked against faults in a copy of ``ntv_mem_stat``: with
``ctx_busy`` taken from the outstanding count alone, the proof fails at
step 3, and without the pending or the outgoing report in ``job_busy``, the
``job_busy`` assertions fail within 4 steps.

The FIFO harness was checked against faults: every line of
``rtl/lib/ntv_fifo.sv`` that the fixed operator list of
``scripts/mutate_line.py`` changes was changed in a copy, one at a time, and
the proofs at depths 1, 3 and 4 were run. Nine of the ten faults made a proof
fail. The tenth changes the pointer width parameter, which then does not
elaborate at depth 1 and leaves the logic unchanged at the other depths.

.. list-table::
   :header-rows: 1

   * - Proof
     - Result
     - Wall time
     - Processor time
   * - ``cabac_step``
     - pass
     - 346 s
     - 41 s
   * - ``mbsyn_ring_cover``
     - pass
     - 363 s
     - 44 s
   * - ``mbsyn_ring``
     - pass
     - 1,165 s
     - 100 s
   * - ``fifo_depth1`` to ``fifo_depth5``
     - pass
     - 21 s, 18 s, 31 s, 44 s, 95 s
     - 4 s or less each
   * - ``fifo_cover``
     - pass
     - 20 s
     - under 1 s
   * - ``oneport_itq``, ``oneport_intra``, ``oneport_mvp``
     - pass
     - 723 s, 195 s, 61 s
     - 60 s, 19 s, 6 s
   * - ``oneport_mbsyn``, ``oneport_mbsyn_stage``, ``oneport_dbf``
     - pass
     - 533 s, 11 s, 308 s
     - 102 s, under 1 s, 49 s
   * - ``oneport_dbf_recon``, ``oneport_nal``
     - pass
     - 396 s, 304 s
     - 52 s, 48 s
   * - ``cabac_step_sva``, ``fifo_sva``, builds included
     - pass
     - 489 s, 11 s, the first held 441 s for a free simulation slot
     - Not measured
   * - ``make formal`` with ``JOBS=2``
     - 19 of 19 pass
     - 2,854 s, of which 441 s held
     - Not measured

``memstat_report_cover`` and ``memstat_report`` passed in 6 s and 7 s of
wall time in a later ``make formal`` run with ``JOBS=2`` (21 of 21 rows
passed) at a load average of about 9, and are not in the table.

The figures in the table are of one ``make formal`` run on commit ``50dd3c1`` while the
8-core machine ran at a load average of about 45, so the wall times are
about ten times the processor times. The processor time is that of the
proof tools as sby reports it. The ring harness of that commit read all 32
entries of the burst FIFO. It now reads the first eight, which the proof
shows to be enough, and that proof alone took 431 s of wall time and 50 s of
processor time at the same load.

Continuous integration
----------------------

``.ci/run`` installs the Debian packages that the tests use (``ffmpeg``,
``python3-numpy``, ``g++``, ``make``, ``ccache`` and ``time``), checks that
the tools of the image are on ``PATH`` (Verilator, slang, Yosys with
``yosys-abc``, SymbiYosys with yices and bitwuzla, Verible) and runs ``make
ci``. It needs nothing in ``HOME``. You can run the same command in a clone.

``make ci`` (``scripts/run_ci.sh``) takes the number of cores from ``nproc``
and runs ``make lint`` first, since it takes seconds and a lint error makes
the other stages moot. The other four stages then run in two chains. Test
is followed by mutants, so that each mutant copy finds the objects of the
unit testbench builds of the test stage in the compiler cache. Elab is
followed by formal.

.. list-table::
   :header-rows: 1

   * - Stage
     - Content
     - Jobs on N cores (N of 4 or more)
     - Jobs on 2 cores
   * - ``make lint``
     - Verilator ``-Wall`` and slang ``-Werror`` on ``rtl/ntv_top.f`` with the
       checkers
     - 1
     - 1
   * - ``make test``
     - Every unit test and the top-level tests
     - ``make -j`` of N minus the side share, two Verilator threads each, and
       the top testbench in as many C++ groups
     - ``make -j2``
   * - ``make mutants``
     - The fixed CI sample of the planted-fault table below
     - as test
     - 2
   * - ``make elab``
     - The Yosys elaboration checks below
     - the side share, (N + 1) / 3 rounded down
     - 2
   * - ``make formal``
     - Every proof of ``formal/proofs.tsv`` and the same properties in
       Verilator
     - the side share
     - 2

Below four cores, and with ``CI_PARALLEL=0`` on a machine with little
memory, the stages run one after another, each on all cores. Every stage runs
under ``timeout`` with its wall-clock limit, and the whole run has a limit of
6,000 s (``CI_LIMIT``). The limits catch a hung stage on a two-core machine
and stay below the 120 minutes after which a CI run is abandoned; they are
not the time targets. A stage that is still running at its limit is stopped,
and the run fails with a message that names the stage. A stage that fails or
leaves no status also fails the run.

.. list-table::
   :header-rows: 1

   * - Stage
     - Limit
     - Variable
   * - lint
     - 600 s
     - ``CI_LIMIT_LINT``
   * - test
     - 3,600 s
     - ``CI_LIMIT_TEST``
   * - mutants
     - 2,400 s
     - ``CI_LIMIT_MUTANTS``
   * - elab
     - 1,800 s
     - ``CI_LIMIT_ELAB``
   * - formal
     - 1,800 s
     - ``CI_LIMIT_FORMAL``

``make ci`` passes ``CI_TIMES`` to every stage. The Makefile then runs each
recipe line under ``/usr/bin/time`` and appends its target, wall time and
processor time (user and system, children included) to
``$(BUILD)/ci/<stage>.times``. The mutant copies inherit it, so their lines
carry the mutant id. At the end ``make ci`` prints the processor time of each
stage and of each make target, largest first, and keeps the table in
``$(BUILD)/ci/targets.txt``.

When ``ccache`` is installed, the Makefile passes it to the Verilator builds
(``OBJCACHE``) and to the reference model compiles. The cache is
``$(BUILD)/ccache`` (``NTV_CCACHE``), also when ``CCACHE_DIR`` is set in the
environment, so a new build folder starts cold as CI does, and the mutant
copies use the cache of the build folder that started them. ``scripts/run_mutants.sh`` points every mutant copy at
the same cache, also when you run the script directly, so a copy recompiles
only the C++ that its fault changes. The reference model is never mutated.
The runner builds it once from the product tree into
``$(BUILD)/mutants/reference`` and copies its objects and binaries into each
copy's ``build/shared/model``, newer than the copy's sources, so that make
in the copy keeps them. The copy's model therefore reads the CABAC init
table of the product tree.

Shared builds
~~~~~~~~~~~~~

``make test`` builds the reference model once (``make model``, one object
per source file, into ``$(BUILD)/shared/model``) and the ``ntv_top``
testbench once (``make tb-top``, into ``$(BUILD)/shared/tb_top``). Every
top-level group, ``test-damage`` and the plan cases take them from
``NTV_MODEL``, ``NTV_RECON_PLAY`` and ``NTV_TB_TOP``, which the Makefile
exports, and build their own copy only when you run a script directly. So
CI builds the top testbench once. The mutant sample holds rows killed by
their unit's tests, so a mutant copy builds a top testbench only for a row
that survives its unit's tests. ``dv/model/run.sh`` still compiles the model
with ``-Wall -Wextra`` on its own, because that build is part of its test.

Verilator puts the generated C++ of the top testbench into one group of
files per build job (``TB_TOP_JOBS``, the test share of the cores in CI).
The code of the per-cycle functions is compiled with ``-O1``
(``OPT_FAST``), and the constructors and initial blocks (``OPT_SLOW``) with
gcc's default, no optimization, because they run once. Neither tracing nor
coverage is compiled in.

Make test and make long
~~~~~~~~~~~~~~~~~~~~~~~

``make test`` keeps the cases that find faults fastest: every unit test, one
or two streams per feature, and the directed damaged cases. The rest run in
``make long``, which is not part of CI. Every case of ``make test`` also runs
in ``make long``, except the unit tests that have no long form. The README
lists where each check runs.

.. list-table::
   :header-rows: 1

   * - Test
     - In ``make test``
     - Moved to ``make long``
   * - ``test-nal``
     - The own cases on two seeds and 19 streams (``NAL_TEST_STREAMS`` in
       ``dv/nal/test.mk``): CAVLC and CABAC I, P and B, slices, scaling
       matrices, weights, direct, cropping, 4:0:0, the 4096-wide picture, two
       MBAFF streams and five written streams for MMCO, list modification,
       POC type 1 with a gap, field marking and mixed PAFF. In the CI run of
       commit ``f96ad63`` each ``ntv_nal`` row of the mutant sample first
       failed on an own case or on ``gray_crop_high``, which stay.
     - ``test-nal-long``: every stream of ``dv/tests/cases`` but the 1080p
       ones. The written streams of I_PCM macroblocks take up to 30 s each in
       ``ntv_nal``. In the 8-core CI run of commit ``f96ad63`` the 31 written
       streams took 341 s of the 383 s of ``test-nal`` (wall time on a
       loaded machine, from the log file times).
   * - ``test-mbsyn``
     - 23 streams (``MBSYN_TEST_STREAMS`` in ``dv/mbsyn/test.mk``): every
       stream that a later case reuses, CAVLC and CABAC I, P and B, 8x8
       transforms with scaling matrices, direct prediction, I_PCM, the
       longest escape, field pictures, the 4096-wide picture, two MBAFF
       streams, the four ``written_mvd`` streams and the two
       ``mbaff_field_8x8`` streams, the only streams of ``test-mbsyn`` and
       ``test-top`` with 8x8 transforms in field macroblocks
     - ``test-mbsyn-long``: all 87 streams of ``dv/tests/cases``, the seven
       1080p ones included
   * - ``test-top``
     - 27 cases in three groups that run side by side (``test-top-1`` to
       ``test-top-3``, ``TOP_GROUP_<n>`` in ``dv/top/test.mk``). The cases of
       one stream stay in one group, so that its expected pictures are made
       once. The nineteen multi-context cases run in ``test-top-4`` to
       ``test-top-6``.
     - ``test-top-all`` adds ``top.cavlc_direct_temporal``,
       ``top.cabac_direct_spatial``, ``top.cabac_weight_p`` and
       ``top.cavlc_weight_implicit`` (``TOP_LONG_CASES`` in
       ``dv/top/test.mk``), ``top.mbaff_cavlc_temporal``,
       ``top.mbaff_cabac_temporal``, ``top.b_fields`` and
       ``top.unpaired_field``. ``test-top-long`` runs every stream,
       ``test-top-plan-long`` runs ``top.multi16_long``, and
       ``test-top-fence-seeds`` runs ``top.fence_last_read_error`` and
       ``top.fence_last_write_error`` on seeds 1 to 12 and the six fence
       round cases on seeds 1 to 16.
   * - ``test-damage``
     - The directed cases and 12 noise-damaged streams, one per clean
       stream
     - ``test-damage-20`` runs 20 damaged streams, ``damage`` the 2,000
       progressive and 170 interlaced ones, ``damage-bus`` the error
       responses on every memory client
   * - ``test-host``, ``test-mem``
     - One seed per case
     - ``test-host-long``, ``test-mem-long``: ten seeds
   * - ``make elab``
     - Every unit and the top wiring
     - ``elab-top-loops``: the whole design flattened
   * - ``make mutants``
     - The 30 rows of ``dv/mutants/ci_sample.txt``
     - ``mutants-all``: every row of the table

Every planted fault keeps its make target, so a fault that a moved case used
to catch must still be caught by what is left. ``make test-top`` runs the
six groups one after another when make runs without ``-j``, as it does for
a mutant.

Run time
~~~~~~~~

CI must finish within 15 minutes on 8 cores and 60 minutes on 2 cores of an
idle machine, and the aim is ten minutes on 8. The budget behind these
limits is processor time: about 80 processor-minutes for the whole run, so
that two cores keep a margin for the builds that do not run in parallel,
and no single job over about 10 minutes. On a shared machine the wall time
says little, so the figures below are processor time (user and system,
children included) from the logs that ``make ci`` keeps, with the wall time
beside them.

``taskset -c 0-5 make ci BUILD=build`` was run once on this tree, with a
cold compiler cache in the new build folder and an empty ``HOME``. The
stage limits were raised for this run (``CI_LIMIT=10800``, ``CI_LIMIT_TEST``
and ``CI_LIMIT_MUTANTS`` of 7,200 s), because the machine was shared: its
load average stayed between 21 and 29 on 8 cores, so each process got about
a tenth to a third of a core. The run was stopped for time before its end.
The stages and targets that had finished:

.. list-table::
   :header-rows: 1

   * - Stage or target
     - Processor time
     - Wall time
     - Notes
   * - ``make lint``
     - 28 s
     - 99 s
     - passed
   * - ``make elab``
     - 418 s
     - 2,543 s
     - 14 jobs, every one clean, two at a time
   * - ``make formal``
     - 453 s
     - 1,609 s
     - 19 of 19 pass, two at a time
   * - ``tb-top``
     - 365 s
     - 3,071 s
     - the one ``ntv_top`` testbench build of CI, in four C++ groups
   * - ``test-nal``
     - 151 s
     - 1,209 s
     - own cases and the 19 streams of ``NAL_TEST_STREAMS``
   * - ``test-cabac``
     - 132 s
     - 1,252 s
     - 4 s of simulation, the rest two builds at ``-O2``
   * - ``test-model``
     - 126 s
     - 1,191 s
     - its own ``-Wall -Wextra`` model build included
   * - ``test-top-1``, ``test-top-2``, ``test-top-3``
     - 124 s, 93 s, 67 s
     - 396 s, 354 s, 227 s
     - the 19 single-context cases, with their model runs
   * - ``test-top-4``, ``test-top-5``
     - 215 s, 173 s
     - 660 s, 564 s
     - the eight multi-context plan cases
   * - ``test-refc``
     - 120 s
     - 790 s
     - build at ``-O2``
   * - ``test-host``
     - 93 s
     - 1,104 s
     - 17 s of simulation
   * - ``test-intra``
     - 90 s
     - 1,004 s
     - 29 s of simulation
   * - ``test-dbf``
     - 88 s
     - 927 s
     - 25 s of simulation
   * - ``test-mvp``
     - 74 s
     - 753 s
     - 16 s of simulation, build at ``-O2``
   * - ``test-inter``
     - 54 s
     - 635 s
     - build at ``-O2``, under 1 s of simulation
   * - ``test-itq``
     - 45 s
     - 506 s
     - 5 s of simulation
   * - ``make model``
     - 38 s
     - 762 s
     - one object per source file, shared by every test
   * - ``test-bectl``
     - 32 s
     - 360 s
     - build at ``-O2``, 1 s of simulation
   * - ``test-mem``
     - 31 s
     - 241 s
     - 3 s of simulation

The top testbench build alone, cold, with two jobs (``make tb-top
JOBS=2``), took 514 s of processor time with all generated C++ at ``-O1``, as
before this tree, and 484 s with the constructors and initial blocks left
unoptimized. With four C++ groups in the CI run it took 365 s, so more groups
cost no more processor time here and shorten the build on more cores. It is
the longest single job measured, under the 10-minute limit.

``.ci/run`` on a clean clone of commit ``fdabc72``, with an empty ``HOME`` and
a cold compiler cache, passed in 1,326 s on 8 cores of an otherwise idle
machine: lint 32 s, test 988 s (4,324 s of processor time), elab 235 s
(632 s), formal 193 s (498 s) and mutants 298 s, 5,768 s of processor time
in all. Pinned to two cores (``taskset -c 0,1``) on a clean clone of commit
``e88f6a3``, which has the same tests and scripts, it passed in 3,835 s:
lint 53 s, test 2,420 s (3,951 s), mutants 882 s, elab 263 s (493 s) and
formal 206 s (355 s). ``make damage`` used the other six cores during that
run, so it is not an idle figure. Both are over the limits (see the known
issues). On 8 cores the test stage ends with ``test-damage`` alone, two
simulations at a time.

On a clean clone of commit ``dcc550c`` ``.ci/run`` passed in 738 s on 8
cores of an otherwise idle machine: lint 18 s, test 573 s (2,442 s of
processor time), elab 83 s, formal 83 s (220 s for the two) and mutants
147 s, 3,008 s of processor time in all, within the 15-minute limit. Why it
is faster than the run on ``fdabc72`` was not examined. Pinned to two cores
(``taskset -c 0,1``) on another clean clone of the same commit it passed in
1,862 s: lint 15 s, test 1,194 s, mutants 443 s, elab 105 s and formal
105 s, within the 60-minute limit.

On a clean clone of commit ``3763182``, which has the tests of this tree,
``.ci/run`` passed in 986 s on 8 cores with little other load: lint 18 s,
test 791 s (3,269 s of processor time), elab 89 s, formal 89 s and mutants
177 s, 3,880 s of processor time in all, over the 15-minute limit. Pinned to two cores on a clean clone of commit ``44de9be``, which
has the same tests, it passed in 2,340 s: lint 20 s, test 1,586 s, mutants
504 s, elab 122 s and formal 108 s, within the 60-minute limit.

Elaboration checks
~~~~~~~~~~~~~~~~~~

``make elab`` runs one Yosys job per unit and one for the top, all at once
(``ELAB_JOBS``, the number of cores by default). Each job reads its sources
with ``read_slang --keep-hierarchy`` and the options of the synthesis flow,
so that a unit has the module boundaries that synthesis sees. After
``proc`` it fails on any latch cell (``$dlatch``, ``$adlatch``,
``$dlatchsr``) and on any divider cell (``$div``, ``$mod``, ``$divfloor``,
``$modfloor``).

.. list-table::
   :header-rows: 1

   * - Job
     - What ``check -assert`` runs on
     - What it finds
   * - ``elab-<unit>``, first check
     - Every module of the unit, with the hierarchy kept
     - A combinational loop inside a module, a used net without a driver,
       and a net with two drivers. An output port of a child that the child
       does not drive is reported both as undriven in the child and, when the
       parent also drives the net, as a second driver in the parent. This is
       how a modport output driven in a module and in its child shows up.
   * - ``elab-<unit>``, second check
     - The unit flattened, with every register and memory write port removed
       and the nets they drove tied to 0
     - A combinational loop through two or more modules of the unit
   * - ``elab-top``
     - ``ntv_top`` with every unit a black box
     - A net between units with no driver or with two drivers
   * - ``elab-top-loops`` (``make long``)
     - The whole design flattened, registers removed as above
     - A combinational loop through two or more units

The ``check`` pass copies a port signal for every bit edge of a cell, so its
time grows with the square of the cell width. The arrays of structures in
``ntv_dpb``, ``ntv_dbf`` and ``ntv_itq`` give ``proc`` muxes of several
thousand bits and ``$bmux`` cells that read 5,472 bits, and ``check`` took
minutes on them. Before each check, ``syn/elab_slice.v`` therefore splits
every ``$mux``, ``$bwmux``, ``$and``, ``$or``, ``$xor``, ``$xnor`` and
``$not`` wider than 64 bits into 64-bit slices, and ``demuxmap`` and
``bmuxmap`` turn ``$demux`` and ``$bmux`` into muxes. These passes keep every
bit connection.

A variable that is read but never assigned is not an undriven net for Yosys,
because ``read_slang`` gives it its initial value, X. ``make lint`` finds it
(Verilator ``UNDRIVEN``). A loop made only of logic that drives nothing is
removed before the second check, as synthesis would remove it.

A job fails when Yosys stops, when its log is missing, or when the log does
not hold one clean ``check`` report per check (``scripts/check_elab.sh``).

``make elab`` starts the five longest jobs first (``ELAB_FIRST`` in
``syn/elab.mk``), so that none of them is left to run alone at the end, and
runs ``ELAB_JOBS`` at a time (the number of cores by default, the side share
in ``make ci``). The processor time (user and system) and peak memory of
each job below come from the Yosys logs of the ``make ci`` run of this tree
described under Run time.

.. list-table::
   :header-rows: 1

   * - Job
     - Processor time
     - Peak memory
   * - ``elab-dbf``
     - 122 s
     - 3.4 GB
   * - ``elab-inter``
     - 85 s
     - 1.6 GB
   * - ``elab-top``
     - 63 s
     - 1.0 GB
   * - ``elab-dpb``
     - 42 s
     - 0.9 GB
   * - ``elab-intra``
     - 29 s
     - 1.1 GB
   * - ``elab-nal``, ``elab-itq``
     - 22 s and 18 s
     - 0.6 GB or less
   * - ``elab-refc``, ``elab-mbsyn``
     - 13 s and 9 s
     - 0.4 GB or less
   * - ``elab-cabac``, ``elab-mvp``, ``elab-host``, ``elab-bectl``,
       ``elab-mem``
     - 5 s or less each
     - 0.2 GB or less

The jobs take 418 s of processor time together (the elab stage of that run), and
need about 10 GB if they all run at once. On a free machine ``make elab`` takes at least as
long as ``elab-dbf``, which is not under the two-minute aim. Reading the
whole design with the hierarchy kept, as ``elab-top`` does, is most of that
job. ``read_slang --blackboxed-module`` would skip the bodies of the units,
but it refuses an interface port on a black box, and every unit has them.

Planted faults
~~~~~~~~~~~~~~

``dv/mutants/mutants.tsv`` lists one-line faults. They are deliberate test
bugs, each applied to a copy of the tree and never to the product, and the
first line of the table says so. Each row holds an id, the unit, the file and
line where the fault was drawn, the kind, the old text, the new text and the
unit's make target. The table is committed before a run, and a later draw
only appends rows.

``scripts/draw_mutants.sh`` draws lines with ``shuf`` from a stream seeded by
``dv/mutants/draw_seed`` and takes each fault from a fixed operator list in
``scripts/mutate_line.py``. The first 30 rows (M1 to M33) were drawn half on
control lines and half on datapath lines with one general list.
``draw_mutants.sh --kinds UNIT...`` then gave every unit one row of each kind
it lacked, and rows of the first three kinds until it held five:

.. list-table::
   :header-rows: 1

   * - Kind
     - Lines drawn from
     - Operators, first match on the line
   * - control
     - Conditions and handshakes (``if``, ``case``, ``state``, ``valid``,
       ``ready`` and similar)
     - ``==`` and ``!=`` swapped, ``&&`` and ``||`` swapped, ``!`` removed
   * - arithmetic
     - Lines with ``+``, ``-``, ``*``, ``<<`` or ``>>``
     - ``+`` and ``-`` swapped, ``*`` to ``+``, shifts reversed
   * - boundary
     - Comparisons with a limit, loop bounds left out
     - ``>=`` to ``>``, ``<=`` to ``<``, ``<`` to ``<=``, ``>`` to ``>=``
   * - error
     - Lines that name an error, a bad value, concealment or a timeout
     - ``1'b1`` to ``1'b0``, ``||`` to ``&&``, ``==`` and ``!=`` swapped,
       ``!`` removed
   * - parity
     - Lines that name a field, parity, bottom or MBAFF choice
     - ``!`` removed, ``==`` and ``!=`` swapped, ``1'b1`` and ``1'b0``
       swapped, ``&&`` and ``||`` swapped

The kind of an existing row is read from its text
(``mutate_line.py --classify``). ``ntv_host``, ``ntv_mem``, ``ntv_cabac``
and ``ntv_itq`` have no field or parity choice, and ``ntv_itq`` has no
error path, so they hold other kinds instead. Rows whose line is gone leave
the table (M20, M25, M31, M41, M59 and M71), and a later draw of
``draw_mutants.sh --kinds`` brings the unit back to five rows (M79 for
``ntv_cabac``, M80 for ``ntv_mvp`` and M81 for ``ntv_itq``). Every unit
holds at least five drawn rows.

M82 was not drawn. It changes one entry of the 8x8 field scan table of
``ntv_mbsyn``, which only the two ``mbaff_field_8x8`` streams show among
the streams of ``make test`` that reach the RTL, and it stays in the table
so that ``make mutants-all`` keeps checking that they do. The table holds
76 rows.

``scripts/run_mutants.sh`` runs rows in their own copies of the tree, at
most ``JOBS`` at a time, for the units in ``dv/mutants/units.txt``. For each
row it:

#. finds the old text at the row's line, or else on the only line of the
   same file within 150 lines that holds it, or else on the only line of the
   file or of the unit folder that holds it, because other work moves lines
   after a draw,
#. applies the new text and checks that the copy still compiles with slang,
#. runs the row's make target (the unit's own tests) and stops it at its
   first failing case,
#. when the unit's tests pass, proves the row with
   ``dv/mutants/prove_equivalent.sh`` if it is in ``equivalent.txt``, skips
   the top-level cases if it is in ``waived.txt``, and otherwise runs
   ``make test-top`` (``MUTANT_TOP_TEST``), the top-level cases of ``make
   test``.

.. list-table::
   :header-rows: 1

   * - Verdict
     - Meaning
     - Effect on the run
   * - ``KILLED``
     - A case failed, the testbench's cycle watchdog included, in the unit's
       tests or in the top-level cases
     - Pass
   * - ``PROVED``
     - The unit's tests passed, and the row's equivalence proof ran and
       passed in the same run
     - Pass
   * - ``SURVIVED``
     - Every case run passed, or the row's proof failed
     - Fails, unless the row is in ``waived.txt``
   * - ``TIMEOUT``
     - A target passed the runner's limit (``MUTANT_TIMEOUT``, 1,200 s), or a
       test script's own ``timeout`` expired
     - Fails, because a wall-clock limit is not a kill
   * - ``NORUN``
     - The make target wrote nothing
     - Fails
   * - ``AMBIGUOUS``
     - The old text is on several lines and none is the row's line
     - Fails, until the row's line is found by hand
   * - ``GONE``
     - Line gone: no line of the unit holds the old text
     - The row leaves the table, and the run says so
   * - ``NOBUILD``
     - The fault does not compile
     - The row leaves the table, and the run says so

A row in ``equivalent.txt`` counts as proved only through its own proof in
the run, so a listed row whose proof fails, or whose tools are missing, fails
the run. The runner refuses to start when ``waived.txt`` holds more than two
rows or a waiver without a row of the table and a reason. A waiver excuses
only ``SURVIVED``, never a time-out or a run that did not finish.

``make mutants`` is the CI stage and runs the fixed sample of
``dv/mutants/ci_sample.txt`` (``MUTANT_SAMPLE``). ``make mutants-all``, part
of ``make long``, runs the whole table. The sample holds 30 rows that were
killed by their unit's own tests, two per unit first and then others, drawn
with ``draw_mutants.sh --sample 30``. The rows of ``ntv_inter`` had not run
at that draw, so M64 and M67 took the places of the last two others (M27 and
M8). Every unit has at least one row in the sample, and ``ntv_dbf``,
``ntv_mvp`` and ``ntv_bectl`` have one each. On this tree ``make mutants``
(``JOBS=2``, with a compiler cache warmed by earlier runs) killed 30 of 30
rows in 936 s.

Results
^^^^^^^

Every row of the table has run. M1 to M43, M45, M46 and M48 ran in an
earlier run of ``make mutants-all`` on an older tree. The other rows ran on
this tree with ``MUTANTS="..." BUILD=build JOBS=3 scripts/run_mutants.sh``,
at a load average of 25 to 30 on 8 cores. M44 and M56 ran twice, first
before and then after the test cases that kill them were added, and M39
ran again after its ``test-mem`` case was added. M62, M65, M69 and M81 ran
again with the current runner, checkers and waivers, through
``MUTANTS="..." scripts/run_mutants.sh`` with ``JOBS`` of 1 or 2, at a load
average of 5 to 19. M82 ran on this tree with ``MUTANTS=M82 JOBS=1
scripts/run_mutants.sh``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Not killed
   * - ``ntv_host``
     - 6
     - 6
     -
   * - ``ntv_mem``
     - 5
     - 5
     -
   * - ``ntv_nal``
     - 7
     - 7
     -
   * - ``ntv_cabac``
     - 5
     - 5
     -
   * - ``ntv_mbsyn``
     - 8
     - 8
     -
   * - ``ntv_dpb``
     - 8
     - 7
     - M50
   * - ``ntv_bectl``
     - 5
     - 5
     -
   * - ``ntv_mvp``
     - 5
     - 5
     -
   * - ``ntv_refc``
     - 5
     - 4
     - M62
   * - ``ntv_inter``
     - 5
     - 3
     - M65, M66
   * - ``ntv_itq``
     - 5
     - 4
     - M70
   * - ``ntv_intra``
     - 7
     - 6
     - M72
   * - ``ntv_dbf``
     - 5
     - 5
     -
   * - All
     - 76
     - 70
     - 6

Every killed row was killed by its unit's own tests. On this tree M47, M49,
M51 to M55, M57, M58, M60, M61, M63, M64, M67, M68, M73 to M75 and M77 to
M80 were killed at their first run, and M39, M44 and M56 after their new
cases, each in 12 to 244 s, M76 after its new case in 466 s, and M69 and
M81 after the assertion ``a_core8_dropped`` was added, in 60 s each, and
M82 after its new streams, in 127 s. The runner found the text of M59
gone, and M71 was found gone by the same rule before its turn. The rows
that were not killed, and the seven that needed a new case or assertion,
are:

.. list-table::
   :header-rows: 1

   * - Row
     - Result
     - Status
   * - M39 (``ntv_mem_stat``, error kind)
     - Killed by ``test-mem`` case ``err_report`` in 63 s. In that case
       host errors and two jobs' read errors meet, every job retires its
       last read while its report waits, and the testbench checks that a
       job stays busy until its report cycle and that no other job is busy
     - Killed
   * - M44 (``ntv_cabac_core``, error kind)
     - Survived ``test-cabac`` and passed the 1,200 s limit in ``test-top``.
       Killed by ``test-cabac`` case ``cabac_bypass_range`` (a BYPASS
       request of 0 bins or of more than 16) in 21 s
     - Killed
   * - M56 (``ntv_bectl``, parity kind)
     - Survived ``test-bectl`` and passed the 1,200 s limit in ``test-top``.
       Killed by ``test-bectl`` case 13 (MBAFF frames with conceal runs
       that start and end inside pairs) in 12 s
     - Killed
   * - M76 (``ntv_dbf``, boundary kind)
     - Survived ``test-dbf``, and its ``test-top`` run was stopped with no
       verdict. Killed by ``test-dbf`` case ``dbf_w63_s16`` (pictures 63
       macroblocks wide) in 466 s, where error-map bytes were written twice
     - Killed
   * - M82 (``ntv_mbsyn_pkg``, data kind)
     - Passed the whole of ``make test`` on a copy of commit ``c5eacb2``
       (14 minutes, ``-j4``), where no stream of ``test-mbsyn`` or
       ``test-top`` coded an 8x8 transform in a field macroblock. Killed
       by ``test-mbsyn`` case ``mbsyn-mbaff_field_8x8_cavlc-s1`` in 127 s.
       On a copy of commit ``f059872`` with the fault, ``make test-top-3
       TOP_GROUP_3="top.field_8x8_cavlc top.field_8x8_cabac"`` failed both
       cases at the ports (the slot pictures differ from ffmpeg and the
       model). In copies of the same commit, each of the other 63 entries
       of the table was lowered by one (position 0 raised to 1), the
       ``ntv_mbsyn`` testbench was built, and it failed all four
       ``mbaff_field_8x8`` cases on the vectors of ``test-mbsyn``, which
       the unchanged table passed
     - Killed
   * - M50 (``ntv_dpb_table``, boundary kind)
     - Survived ``test-dpb`` in the earlier run, and its ``test-top`` run
       was stopped. Not run again. The slot count 2 cannot reach the line,
       because ``ntv_host`` refuses an OPEN with slots outside 3 to 32
     - Waived (``waived.txt``)
   * - M62 (``ntv_refc_serve``, boundary kind)
     - Survived ``test-refc`` and ``test-top`` (585 s in all). Equivalent
       under the rule that ``a_left_column`` asserts, not proved
     - Survivor, a known issue
   * - M65 (``ntv_inter``, arithmetic kind)
     - Survived ``test-inter`` in 23 s. Equivalent by reasoning, not
       proved
     - Waived (``waived.txt``)
   * - M66 (``ntv_inter_wprep``, boundary kind)
     - Survived ``test-inter``. Its ``test-top`` run was stopped during the
       testbench build, with no verdict. Proved equivalent with the Yosys
       equiv passes in about a minute
     - Proved equivalent (``equivalent.txt``)
   * - M69 (``ntv_itq_core8``, control kind)
     - Survived ``test-itq``, the ``itq_flush8`` cases included, while no
       assertion covered the 8x8 core. Killed by ``a_core8_dropped`` in
       ``test-itq`` in 60 s
     - Killed
   * - M70 (``ntv_itq_pkg``, boundary kind)
     - Survived ``test-itq`` and passed the 1,200 s limit in ``test-top``
     - Proved equivalent (``equivalent.txt``)
   * - M72 (``ntv_intra_pkg``, boundary kind)
     - Survived ``test-intra`` and passed the 1,200 s limit in ``test-top``
     - Proved equivalent (``equivalent.txt``)
   * - M81 (``ntv_itq_core8``, control kind)
     - Survived ``test-itq``, the ``itq_flush8`` cases included, while no
       assertion covered the 8x8 core. Killed by ``a_core8_dropped`` in
       ``test-itq`` in 60 s
     - Killed

The ``itq_flush8`` cases of ``test-itq`` wait until an 8x8 block is in the
row pass or in the column pass of ``ntv_itq_core8``, raise ``flush``, and
then send an 8x8 macroblock with no gap before its words and pulses, so that
it reaches the core as early as the step rules allow. Each case flushes 12
times in each pass, prints the fewest cycles from a flush to the next 8x8
row input, and fails if a pass was never flushed. A block left in the core
by a flush ends within 8 cycles, and the next macroblock reaches the core 28
cycles after the flush at the earliest, so a stale block changes no result.
The checker of ``ntv_itq`` therefore asserts the rule of the stage itself
(``a_core8_dropped``): in the cycle after a flush or a reset, the 8x8 core
holds no row, column or output. In ``test-itq`` M69 and M81 fire it during
the reset of a case that starts with a block in the core, because their
reset no longer clears the core, and M69 also fired it at a flush in
``itq_flush_s5``.

``make mutants-eqy`` (``dv/mutants/prove_equivalent.sh``, part of ``make
long``) applies each row of ``dv/mutants/equivalent.txt`` to a copy of its
file and compares the design read with the original file against the design
read with the copy, with the memory macros as black boxes. A mutated
package function is proved with eqy through a wrapper module in
``dv/mutants/eqy`` that has the function as its only logic, so the proof
covers every call. M70 and M72 were proved in 2 s each. M66 is a one-line
change in ``ntv_inter_wprep`` itself, and eqy splits that module into 7,520
partitions, which would take hours on a loaded machine. Its row names the
top as ``equiv:ntv_inter_wprep``, so the script flattens both designs and
runs ``equiv_make``, ``equiv_simple`` and ``equiv_status -assert``. These
pair every register and net of the two designs by name and prove each of
the 4,592 pairs from its paired inputs. The three proofs took 17 s
together. Two negative checks failed as they must: a
chroma QP clamp at 40 in place of 51 under eqy, and a weight scale clamped to
1022 in place of 1023 under the equiv passes, where the pair ``scale[0]``
was left unproved.

A row of ``equivalent.txt`` still runs its unit's tests in ``make
mutants-all``, and the runner then runs its proof in place of the top-level
tests, which cannot kill it. M50 and M65 are waived, so ``waived.txt`` is
full. No OPEN can give ``ntv_dpb`` two slots, so M50 cannot be reached in
the block. M65 changes only bit 3 of a chroma block's row, and only luma
blocks read that bit.

M62 is a survivor, so ``make mutants-all`` fails. It is equivalent under a
rule of ``ntv_refc``: a window at or left of the picture starts in block
column 0, which ``a_left_column`` in ``ntv_refc_serve_check`` asserts on
every valid window. The rotation of the row then puts the first sample (or
CbCr pair) on the byte at position 0, which is the sample that the left
clamp takes. The equiv passes cannot prove it, because the clamp flags are
held in two enabled registers (``prep_byte_left`` and ``pend_byte_left``)
that differ between the two designs, and following them back a fixed number
of cycles does not reach a paired signal. A proof needs an invariant that
ties them to the rotation held beside them.

Run time
^^^^^^^^

Each mutant copy used to build the reference model again. With the shared
compiler cache of ``make mutants`` the copy's build took 16 s (5 s of
processor time), because the absolute path of the CABAC init table changes
the command line and ``cabac_engine.cpp`` had to be compiled again, and with
an empty cache, as when ``run_mutants.sh`` was run directly, it took 46 s
(30 s of processor time). Now the model is built once per run and each copy
takes its files.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Before
     - After
   * - M2, a ``test-dpb`` row of the sample, empty cache, alone
     - 135 s
     - 131 s, plus 45 s once per run for the model
   * - M23, a ``test-dpb`` row of the sample, warm cache, alone
     - 87 s
     - 85 s
   * - ``make mutants``, the CI sample of 30 rows, empty cache, ``JOBS=3``
     - Not measured
     - 30 of 30 killed, 1,300 s, 2,453 s of processor time (2,265 s user,
       188 s system), rows 27 to 219 s, 3,537 s of row time

Both M2 runs and both M23 runs were made one after the other with the same
environment as ``make mutants`` gives the runner, at load averages of 4 to
15, so the small gains are within the noise of the machine. The processor
time of ``make mutants`` was measured with ``/usr/bin/time`` around a
wrapper that reaps every process that a stopped test leaves behind, because
the runner stops a test at its first failure and ``/usr/bin/time`` alone
misses the processor time of the processes that it orphans.

The sample run used a new build folder (``make BUILD=build/ci JOBS=3
mutants``), so its compiler cache started empty, as in CI on a clean clone,
and ran at a load average of 25 to 31 on 8 cores. In CI on two cores the
stage runs one row at a time beside ``make test``, so it needs at least its
2,453 s of processor time, about 41 minutes, and more while ``make test``
fills the same cache. Whether ``.ci/run`` then fits in 60 minutes on two
cores has not been run.

The runner puts a ``timeout`` command in front of the copy's ``PATH`` that
records each expiry, so a test script's wall-clock limit is told apart from a
failure of its own checks. ``MUTANTS="M3 M21"`` runs only the listed rows.

``equivalent.txt`` lists the survivors that ``make mutants-eqy`` proves
equivalent, each with the reason the proof holds. ``waived.txt`` holds the
survivors waived without a proof, M50 and M65, each with its reason, and
the runner accepts no more than two.
