Reference model
===============

The reference model is a C++ transaction-level H.264 decoder written from the H.264 specification (ITU-T Rec. H.264). It takes the same command verbs as the hardware and produces what the hardware must write: the syntax ring records of every context, the completion entries, and the decoded pictures. Its front half, in ``dv/model``, parses the byte stream, manages pictures and writes the records. Its back half, in ``dv/model/recon``, reads nothing but those records and reconstructs the pixels, so every record field the back end needs is checked by the pixel comparison with ffmpeg.

Running the model
-----------------

``make test-model`` builds the model into ``build/model`` and runs its tests. To run the model by hand, give it a command script and an existing output folder::

   build/model/ntv_model commands.txt out/

With ``--bins`` before the script, the model also writes ``cabac_bins.txt``: for every CABAC slice a line ``slice ctx=.. pic=.. first_mb=.. type=.. cabac_init_idc=.. qp=..``, then one line per bin in decoding order, ``D <ctxIdx> <bin>`` for a decision, ``B <bin>`` for a bypass bin and ``T <bin>`` for a terminate bin, each followed by the name of its syntax element (for example ``D 105 1 significant_coeff_flag``), and a closing line ``end bins=.. residual_bins=..`` that counts the slice's bins and those of residual syntax (coded_block_flag, the significance map, coeff_abs_level_minus1 and coeff_sign_flag). A CABAC testbench can replay these requests and compare every bin, and a performance run can divide the residual bins by its cycles.

``ntv_model --headers stream.264`` prints every syntax element of the parameter sets and slice headers, one NAL unit per block, with the element names of the standard.

To compare a ring written by the hardware with the model's, run ``build/model/ntv_ring_diff expected.bin actual.bin``. It splits both byte streams into records and names the first fields that differ in the first record that differs, for example ``coef[26] expected 4:4=1, got 4:20=1``.

Command script
--------------

Each line holds one verb and its fields. Numbers may be decimal or hexadecimal, may contain underscores, and may end in ``K``, ``M`` or ``G``. A ``#`` starts a comment. Every command retires with exactly one DONE entry, in script order.

.. list-table::
   :header-rows: 1

   * - Verb
     - Fields
     - Effect
   * - ``OPEN``
     - ``ctx``, ``dpb``, ``slots``, ``ibuf``, ``ibuf_len``, optional ``slot_size`` and ``tag``
     - Opens the context with no parameter sets and an empty DPB. A context that is already open, ``slots`` outside 3 to 32 or an ``ibuf_len`` below 320 KiB give BAD_COMMAND.
   * - ``DECODE``
     - ``ctx``, ``file``, ``tag``, optional ``offset`` and ``len``
     - Decodes the whole access units in the file, or in the ``len`` bytes from byte ``offset`` when either is given. A relative path is tried from the working folder, then from the script's folder.
   * - ``FLUSH``
     - ``ctx``, optional ``tag``
     - Outputs every waiting picture in POC order and empties the DPB.
   * - ``CLOSE``
     - ``ctx``, optional ``tag``
     - Discards the context's pictures without output and frees the context.

For example::

   OPEN ctx=2 dpb=0x8000_0000 slots=18 ibuf=0x9000_0000 ibuf_len=48M
   DECODE ctx=2 file=dv/tests/cases/qcif_cbp_ip.264 tag=77
   FLUSH ctx=2
   CLOSE ctx=2

Output files
------------

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``records_ctx<N>.bin``
     - The ring bytes of context N in write order, 32-byte words, without wrap-around
   * - ``completions.txt``
     - One line per completion entry, ``PIC ctx=2 tag=77 slot=5 poc=34 struct=frame errmb=0`` or ``DONE ctx=2 tag=77 status=OK slices=15 bad_slices=0``
   * - ``mb_syntax.txt``
     - One line per macroblock record (see below)
   * - ``motion.txt``
     - One line per decoded macroblock from the reconstruction half: context, picture serial number, ``mb`` (CurrMbAddr, also in MBAFF frames), ``intra``, and for inter macroblocks each 4x4 block in luma4x4BlkIdx order as ``<blk>=<ref_idx>:<x>,<y>/<ref_idx>:<x>,<y>`` (list 0, then list 1, ``-`` for an unused list), motion vectors in quarter samples
   * - ``emap_ctx<N>.bin``
     - The error map of every output picture, one per PIC entry in the same order as ``output_ctx<N>.yuv``: one byte per macroblock of the coded frame in raster order, as the slot holds it (field macroblock row y of a field picture in frame row 2y + parity, and both macroblocks of an MBAFF pair in their frame rows)
   * - ``output_ctx<N>.yuv``
     - Deblocked pictures in output order, one per PIC entry, cropped, planar 4:2:0 (chroma 128 for 4:0:0). Field pairs are interleaved, and an unpaired field fills the lines of both parities. A context that is opened again appends to its file.
   * - ``predeblock_ctx<N>.yuv``
     - Frames (and MBAFF frames) before deblocking in decoding order, cropped. Field pictures are not written.

A line of ``mb_syntax.txt`` names the context, the picture serial number, ``mb`` (the address), ``x`` and ``y``, the syntax ``type`` (for example ``P_L0_16x16`` or ``B_Skip``), ``class`` (``mb_class_e``), ``qp``, ``cbp``, ``t8x8`` and ``nz`` (the nonzero mask in hexadecimal). Intra macroblocks add ``i16``, ``ichroma`` and the sixteen final ``imodes``. Macroblocks of MBAFF frames add ``field`` (mb_field_decoding_flag) after ``t8x8``. ``MB_INTER`` macroblocks add ``part``, ``pred`` (both partitions), ``sub`` (sub-partition and prediction per 8x8 block), ``ref`` (list 0 then list 1, per 8x8 block) and every nonzero ``mvd<list>[<block>]``. The line ends with ``coefs``, the pair count, and every pair as ``block:position=level``, in record order.

Record contents
---------------

Records follow the packed structs of ``ntv_pkg`` and the macroblock record rules of the macroblock syntax decoder's notes. The model makes these choices where the layout leaves them open, and the hardware must make the same ones to compare equal.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``pic_rec_t.pic_num``
     - frame_num of the picture
   * - ``serial``
     - Counts the frames of a context from 1, in decoding order. Both fields of a frame share its serial number and slot.
   * - ``slice_num``
     - Index of the slice within its picture, from 0, bad slices included. A slice whose header cannot be parsed is not counted, because nothing tells which picture it belonged to.
   * - List entries past ``num_ref_l0`` or ``num_ref_l1``
     - All zero, ``valid`` clear
   * - Weight entries
     - Only with an explicit weight table (``pred_weight_table`` present), with the standard's defaults where a flag is clear; otherwise all zero
   * - Conceal runs
     - Written before the slice that follows a gap and before the end record. The reference is the decoded reference frame with the highest serial number, with ``CONCEAL_TEMPORAL``, or none with ``CONCEAL_SPATIAL``. In a field picture the reference names the field of the picture's own parity when that field of the frame has been decoded, and the other field when it has not (the second field of a frame that conceals from its own first field). A run longer than 65,535 macroblocks is split.
   * - ``emap`` of a macroblock
     - ``EMAP_SUBSTITUTED`` when an inter partition uses a substituted list entry, ``EMAP_ERROR_REF`` when it uses an entry whose picture had errors, otherwise ``EMAP_DECODED``. A picture has errors when it has a concealed macroblock, or when it is a non-existing frame of a gap that ``gaps_in_frame_num_value_allowed_flag`` does not allow.
   * - ``slice_rec_t.first_mb``
     - Address of the slice's first macroblock, first_mb_in_slice times 1 + MbaffFrameFlag
   * - ``mb_addr`` in an MBAFF frame
     - CurrMbAddr: twice the pair index, plus 1 for the bottom macroblock
   * - ``mb_x`` and ``mb_y`` in an MBAFF frame
     - The pair column, and twice the pair row plus 1 for the bottom macroblock, so that ``mb_y`` is the frame macroblock row whose place the macroblock takes in a frame pair
   * - ``field``
     - 1 in field pictures. In an MBAFF frame, mb_field_decoding_flag of the pair, also when it is inferred for a pair of two skipped macroblocks
   * - ``ref_idx`` of a field macroblock
     - A field index from 0 to twice the number of list entries minus 1. Index 2i names the field of entry i with the parity of the macroblock, 2i + 1 the other field (H.264 8.4.2.1).
   * - ``errmb`` of end records, PIC entries and descriptors
     - The number of concealed macroblocks only, as the interface specification counts it
   * - ``end_mb_valid`` and ``end_mb`` of a slice record
     - Set by the lookahead of the design notes (Errors and concealment): the next NAL unit of type 1 or 5 in the same DECODE buffer is read up to ``bottom_field_flag`` with the parameter sets stored at that time. A header that cannot be read that far or names a PPS or SPS that is not stored gives no end.

Picture management follows 8.2.1 (POC types 0 to 2), 8.2.4 (list initialization for P and B frames and modification, with a reference frame of the current POC counted as after the current picture in list 0 and as before it in list 1, as the picture manager notes require), 8.2.5 (sliding window, MMCO 1 to 6 and frame_num gaps) and the bumping process of C.4.5.3 with a DPB of min(dpb_size, slots - 2) frames. Bumping outputs pictures of equal POC in decoding order. A non-reference picture that comes first in output order is output without being stored, and this is checked again after every bump. A frame_num gap inserts non-existing frames that point at the slot of the decoded reference frame with the highest serial number. A list entry that names a missing picture gets that same frame with ``substitute`` set. A new picture gets the free slot that was output longest ago, a slot never output counting as oldest and the lowest number winning a tie. A slot is free when no DPB frame that is a reference or waits for output points at it.

Field pictures (PAFF) are decoded, also when MMCO 5 is in a first field. The frame then takes frame_num 0, its second field must carry frame_num 0, and the first field's POC becomes 0 (8.2.1). A field is the second field of a frame when it follows that frame's first field with the opposite parity, the same frame_num and the same reference marking, is not an IDR picture and carries no MMCO 5 (the definition of a complementary reference field pair in H.264 3.30). A field with MMCO 5 therefore always starts a frame of its own. A first field that is not followed by its second field is completed by the unpaired-field rule of the picture manager notes (Field pictures): before the next picture or a FLUSH, the model writes a picture record of the other parity, one temporal conceal run over the field from the decoded field, and an end record, and the job that does so ends CONCEALED. The sliding window runs at the first field only. The lists of a field take the frames with a reference field, the current frame's first field included, ordered by FrameNumWrap in a P field and by POC in a B field (the smaller POC of the frame's decoded fields, with entries at or before the current field first in list 0), and pick their fields alternately starting with the current parity (8.2.4.2.2, 8.2.4.2.4 and 8.2.4.2.5). List 1 of a B field that equals list 0 gets its first two entries swapped, as for frames. List modification and MMCO in a field count picture numbers in fields, odd for the current parity (8.2.4.1), and MMCO 1, 2 and 3 act on single fields (8.2.5.4). A second field follows the marking of its first field unless it carries its own MMCO. For frame decoding only frames with both fields marked enter the lists. A field pair is output as one picture with ``struct=pair`` and the smaller of its POCs.

MBAFF frames
------------

An MBAFF slice is decoded pair by pair, top macroblock first. A pair without mb_field_decoding_flag takes the flag of the left pair, or of the pair above, when that pair is in the same slice, and is a frame pair otherwise (7.4.4). A skipped top macroblock of a pair whose bottom macroblock is coded takes the flag that the bottom macroblock carries. The model therefore holds a skipped top macroblock's record until the flag of its pair is known, and writes the two records in order. In CABAC the bottom macroblock's mb_skip_flag and its mb_field_decoding_flag follow the skipped top macroblock at once, and end_of_slice_flag follows every bottom macroblock only. When the bottom macroblock fails, a held top macroblock is dropped with it, while a coded top macroblock keeps its record.

Neighbouring macroblocks, blocks and samples follow 6.4.12.2 and Table 6-4. This covers the CABAC context increments, CAVLC nC, intra mode prediction and the coded_block_pattern contexts across pairs of different kinds. The increment of ref_idx counts a field neighbour of a frame macroblock only when its index is above 1, and the mvd increment doubles the vertical absMvdComp of a field neighbour of a frame macroblock and halves that of a frame neighbour of a field macroblock. QP prediction uses the previous macroblock in decoding order, as in frames.

The reconstruction half reconstructs a field macroblock in a half-height view of its parity and writes its rows back into the frame. In that view the neighbouring samples of Table 6-4 are the geometric neighbours, so intra prediction needs only the pair availability. Under constrained intra prediction, a neighbouring sample is available only when the macroblock that holds it is intra. The row above a top frame macroblock or a field macroblock then comes from the bottom macroblock of the pair above, except that a field macroblock under a field pair uses the macroblock of its own parity, and the row above a bottom frame macroblock comes from the top macroblock of its pair. The left samples of a frame macroblock beside a field pair alternate between both macroblocks, so both must be intra, and those of a field macroblock beside a frame pair come from the top macroblock for its upper eight lines and from the bottom one for the others. Intra 16x16 and the horizontal and plane chroma modes need every left sample. Chroma DC decides per 4x4 block row (8.3.4.1 to 8.3.4.3), so the upper and lower chroma blocks of a field macroblock beside a frame pair can differ in what they predict from. A concealed bottom macroblock under a field top macroblock takes the top macroblock's last row (line 30 of the pair) as its line above, as the pixel notes specify. It is built as a frame macroblock and then placed by the kind of its pair (pixel path notes, Pair kind), so its row r goes to pair line 2r + 1, and the even lines of the top macroblock stay as they were. Deblocking also takes the kind of every pair from its top macroblock, a concealed top macroblock being a frame macroblock, so such a bottom macroblock is filtered as a bottom field macroblock in the odd lines. Motion vector prediction takes neighbours through Table 6-4 and scales them between frame and field macroblocks (8.4.1.3.1). The table lists the other rules the hardware must apply in the same way.

.. list-table::
   :header-rows: 1

   * - Step
     - Rule
   * - References of a field macroblock
     - The field named by ``ref_idx`` as above, read with the chroma offset of Table 8-10 when its parity differs from the macroblock's. Explicit weights use entry ``ref_idx`` / 2, and implicit weights use field POCs.
   * - Co-located macroblock of direct prediction
     - A co-located pair of an MBAFF frame is a field pair or a frame pair as its top macroblock is, for both of its macroblocks, also when its bottom macroblock was concealed as a frame macroblock. The macroblock of RefPicList1[0] at the same frame position when both are of the same kind, with the corner 4x4 blocks of direct_8x8_inference_flag. A co-located field pair counts as a pair of field macroblocks, field macroblock row y of parity p taking frame row 2y + p, and a macroblock of a field picture takes the same frame row when its co-located picture is a frame. A frame macroblock over a field pair, in an MBAFF frame or in a frame picture, takes the field macroblock of the parity whose POC is closer to the current picture (the bottom one on a tie) in field macroblock row ``mb_y`` / 2 and, for quadrant row r, the 4x4 block row 2 × (``mb_y`` % 2) + r (H.264 Tables 8-6 and 8-8). A field macroblock over a frame pair takes 4x4 block row 0 of the top frame macroblock for its upper quadrants and row 2 of the bottom one for its lower quadrants. The 4x4 block column is 0 or 3 in every case.
   * - Temporal direct
     - The vertical co-located vector is doubled for a frame macroblock over a field macroblock and halved (rounded towards zero) in the reverse case. refIdxL0 names the frame that holds the co-located reference for a frame macroblock, that field itself when both are field macroblocks, and its field of the current parity for a field macroblock over a frame macroblock.
   * - Deblocking order and rows
     - Macroblocks are filtered in decoding order. A field macroblock filters the rows of its parity, and every edge takes its p samples at their geometric places.
   * - Left macroblock edge between pairs of different kinds
     - Each line takes the p macroblock that holds its p samples, with bS 4 when either macroblock is intra, else 2 with coefficients and 1 otherwise. Chroma line c takes the bS and p macroblock of luma line 2c, except for a frame macroblock beside a field pair, where it takes luma line 4 × (c / 2) + c % 2 so that it stays in its own field. This is the rule ffmpeg applies, and ``mbaff_cavlc_ip`` and ``mbaff_cabac_ip`` differ from ffmpeg when line 2c is used.
   * - Top edge of a top frame macroblock under a field pair
     - Filtered twice, once per field, with the top field macroblock above for the even lines and the bottom one for the odd lines, each in field steps of two lines. bS is 3 when either is intra, else 2 with coefficients and 1 otherwise.
   * - Other horizontal macroblock edges
     - An intra edge takes bS 4 only when both macroblocks are frame macroblocks, otherwise 3. Between pairs of different kinds bS is at least 1. Vertical vectors of field macroblocks are compared in field units (a limit of 2).
   * - QP across an edge
     - The average of the two macroblocks' QP, per line on a mixed left edge

Conceal runs of an MBAFF picture count macroblock addresses, and concealed macroblocks are reconstructed as frame macroblocks. A pair whose top macroblock is a decoded field macroblock and whose bottom macroblock is concealed therefore holds the even lines 0 to 14 of the top macroblock, the concealed macroblock in lines 16 to 31, and lines 1 to 15 of odd number, which no macroblock writes, at 0. Deblocking runs after the whole picture is placed (H.264 8.7), so the edges of the top macroblock on its lines 16 to 30 filter the concealed samples that sit there. Deblocking skips every edge between a decoded and a concealed macroblock, as in frame pictures. On a left edge beside a pair of the other kind this is decided line by line with the p macroblock of each line, and a frame macroblock under a field pair decides it for each of its two field filterings.

Errors
------

The model applies the range checks of the NAL parser document (section Range checks) to slice headers and those of the macroblock syntax decoder document (section Errors) to the macroblock layer, including the limits of 16 leading zeros for Exp-Golomb codes in slice data and 17 for level_prefix. A slice ends at the first failing macroblock, and only the macroblocks before it have records. In a CABAC slice a macroblock is committed before its end_of_slice_flag is decoded. A parameter set with a value out of range is dropped, and one that asks for an unsupported tool (a profile other than 66, 77 and 100, 4:2:2 or 4:4:4, more than 8 bits, lossless bypass, more than 16 reference frames, a picture beyond the limits, slice groups) is stored as unusable, so that slices that activate it are bad. A NAL unit with forbidden_zero_bit set is dropped. Data partition NAL units (types 2 to 4) are ignored and are not counted as slices, so the macroblocks they carry are concealed. A slice whose record has ``end_mb_valid`` set is bad when it continues past macroblock ``end_mb`` - 1, and the macroblocks up to that one keep their records. An SPS is also refused for a context when max_num_ref_frames + 2 exceeds its slots or the slot size it needs exceeds ``slot_size``.

Both components of mvd_l0 and mvd_l1 are checked against the range of H.264 7.4.5.1, -32,768 to 32,767 quarter samples. The level's vector range (Table A-1) limits the vector mvp + mvd, is a constraint on the encoder and ends no slice, and the model keeps the low 16 bits of that sum as the vector, which is exact for every conforming stream.

An SPS that arrives with the id of the active SPS and other contents (compared as RBSP bytes) is kept as pending and replaces the stored one at the next IDR slice whose PPS names that id, after the picture before it is finished. A repeat equal to the active SPS cancels the pending one, and so does an SPS of the same id received while another id is active. The active SPS is the one of the last slice whose header was read. Because equal parsed values are equal in effect, the byte comparison behaves as the hash comparison of the NAL parser.

A job ends CONCEALED when a macroblock was concealed, a slice was bad, a list entry had no picture and was substituted, a list modification named a missing picture, a frame_num gap was not allowed by the SPS, or an MMCO named a missing picture, or the slot allocation had to unmark a picture. Macroblocks marked ``EMAP_SUBSTITUTED`` or ``EMAP_ERROR_REF`` alone do not make a job CONCEALED.

Tables
------

The CABAC context initialization values are in ``dv/model/tables/cabac_init.txt``, one line per ctxIdx with m,n for I slices and for cabac_init_idc 0, 1 and 2. They are the values of H.264 Tables 9-12 to 9-33. The file was produced by reading the tables compiled into the installed ffmpeg library (libavcodec 61), which hold them in ctxIdx order. The engine self-test checks a few of them (ctxIdx 0, 11 and 399 to 401) against values typed from the standard. Entries the standard leaves undefined for a slice type (ctxIdx 11 to 59 for I slices and ctxIdx 276) are 0,0. The CABAC RTL generates its ROM from this file, and the engine self-test reads it at run time.

rangeTabLPS and transIdxLPS (Tables 9-44 and 9-45), the CAVLC tables (Tables 9-5 and 9-7 to 9-10) and the coded_block_pattern mapping (Table 9-4) were typed from the standard and compared with the same library's tables, and they are equal.

CABAC engine
------------

``cabac_engine.h`` holds the arithmetic decoding engine of 9.3.1.2 and 9.3.3.2 with a C interface for DPI-C. A handle is created empty, filled with ``ntv_cabac_push_byte`` or ``ntv_cabac_load_file``, started at a bit position with ``ntv_cabac_start`` (the 9-bit offset read), and initialized with ``ntv_cabac_init_contexts(slice_type, cabac_init_idc, SliceQPY)``, where slice_type uses ``slice_type_e`` (0 P, 1 B, 2 I). ``ntv_cabac_decision``, ``ntv_cabac_bypass`` and ``ntv_cabac_terminate`` decode one bin each. ``ntv_cabac_range``, ``ntv_cabac_offset`` and ``ntv_cabac_state`` (pStateIdx in bits 5:0, valMPS in bit 6) read the state. Set ``NTV_CABAC_INIT`` to load the table from another path.

Test streams
------------

``dv/streams/make_streams.sh`` makes the streams in ``dv/tests/cases`` with ffmpeg's libx264 from its synthetic sources at fixed settings, single-threaded so that the output is repeatable.

.. list-table::
   :header-rows: 1

   * - Stream
     - Content
   * - ``qcif_cbp_ip``
     - Constrained Baseline, I and P, 15 frames, POC type 2
   * - ``qcif_high_8x8_jvt``
     - High, 8x8 transforms, the JVT default matrices
   * - ``qcif_high_8x8_cqm``
     - High, 8x8 transforms, custom 4x4 and 8x8 matrices that exercise fall-back rule A
   * - ``qcif_main_refs_b``
     - Main, four references, B slices with spatial direct, POC type 0
   * - ``qcif_main_slices``
     - Main, four slices per picture
   * - ``qcif_main_wp_pyramid``
     - Main, explicit weighted prediction, list modification, B pyramid with MMCO 1, temporal direct, implicit bi-prediction weights
   * - ``gray_crop_high``
     - High, 4:0:0, 168x120 with cropping
   * - ``concat_cqm_chroma``
     - Two High streams in a row that both use SPS 0 and PPS 0, with other matrices and chroma QP offsets (-6 and 3)
   * - ``qcif_high_cavlc_qp6``
     - High, CAVLC at QP 6 with level_prefix escapes, P_8x8ref0, 8x8 transforms in B slices
   * - ``qcif_main_cabac_ip``
     - Main, CABAC, I and P
   * - ``qcif_high_cabac_b_wp``
     - High, CABAC, 8x8 transforms, B pyramid, temporal direct, explicit and implicit weights
   * - ``qcif_high_cabac_slices``
     - High, CABAC, three slices per picture, four references, spatial direct, JVT matrices
   * - ``qcif_main_cabac_qp10``
     - Main, CABAC at QP 10, long coeff_abs_level_minus1 escapes
   * - ``qcif_cavlc_direct_spatial``, ``qcif_cabac_direct_spatial``
     - Main CAVLC or High CABAC, B pictures with spatial direct, every partition size, three references, no weights
   * - ``qcif_cavlc_direct_temporal``, ``qcif_cabac_direct_temporal``
     - As above with temporal direct
   * - ``qcif_cavlc_weight_p``, ``qcif_cabac_weight_p``
     - P pictures with explicit weights (x264 ``weightp=2``) on a fade
   * - ``qcif_cavlc_weight_implicit``, ``qcif_cabac_weight_implicit``
     - B pyramid with implicit bi-prediction weights on a fade
   * - ``wide_4096_cabac``
     - High CABAC, 4096x48 (the widest picture the specification allows), I and P, three pictures
   * - ``perf_1080_pan``, ``perf_1080_objects``, ``perf_1080_fade``, ``perf_1080_rotate``
     - 1920x1080 (coded 1920x1088) High CABAC, I B B B P B B B P with B pyramid, implicit bi-prediction weights, explicit P weights, four references, the 8x8 transform and every partition size. x264 makes no sub-8x8 partitions in B pictures, so 4x4 bi-prediction comes only from ``written_cache_set``.
   * - ``perf_1080_intra_qp16``
     - 1920x1080 High CABAC, two intra pictures at QP 16
   * - ``perf_1080_mbaff``
     - The settings of the other 1080p streams in MBAFF (x264 ``interlaced=1``, which turns explicit P weights off) on an interlaced, rotating picture. Of its B pictures five use spatial and one temporal direct.

The streams before the CABAC ones are CAVLC.

The MBAFF streams come from x264's interlaced mode, which chooses field or frame coding for each pair. Most of them show an interlaced, moving 80x80 square over a progressive background, so that both kinds of pairs meet on every kind of edge. All are 176x144 unless given otherwise.

.. list-table::
   :header-rows: 1

   * - Stream
     - Content
   * - ``mbaff_cavlc_ip``, ``mbaff_cabac_ip``
     - Main, I and P, two references, the loop filter on
   * - ``mbaff_cavlc_b_spatial``, ``mbaff_cavlc_b_temporal``
     - Main, CAVLC, two B pictures between references, spatial or temporal direct
   * - ``mbaff_cabac_b_pyramid``
     - Main, CABAC, B pyramid, three references, spatial direct
   * - ``mbaff_high_cabac_b_temporal``
     - High, CABAC, 8x8 transforms, B pyramid, temporal direct, implicit weights
   * - ``mbaff_high_cavlc_8x8``
     - High, CAVLC, 8x8 transforms and intra 8x8 in both kinds of pairs
   * - ``mbaff_constrained_intra``
     - High, CABAC, constrained intra prediction
   * - ``mbaff_implicit_fade``
     - Main, CABAC, a fade with implicit weights, and spatial and temporal direct chosen per slice
   * - ``mbaff_cabac_slices``, ``mbaff_cavlc_slices``
     - Three and four slices per picture, so that pairs lose neighbours at slice edges
   * - ``mbaff_edges``
     - An interlaced, moving picture with a progressive square in the middle, so that field pairs fill the first and last pair rows and the left and right pair columns
   * - ``mbaff_one_pair_row``
     - A 176x32 picture, one pair row high, mostly field pairs, with B pictures
   * - ``mbaff_field_8x8_cavlc``, ``mbaff_field_8x8_cabac``
     - High, 96x64, three intra pictures at QP 4 with 8x8 transforms. The lines of the left two thirds alternate by 96 under noise, and x264 codes every pair of both streams as fields. Each of the 64 indices of the 8x8 field scan holds a nonzero level in some block of each stream.

x264 emits little reference marking syntax, so the model carries a small stream writer, ``dv/model/stream_writer.cpp``, which ``make_streams.sh`` also runs. Most of its QCIF streams mix rows of I_PCM macroblocks, whose samples differ from picture to picture, with P_L0_16x16 macroblocks that spread over every list entry, so that a wrong reference shows in the pixels.

.. list-table::
   :header-rows: 1

   * - Stream
     - Content
   * - ``written_marking``
     - MMCO 4, 3, 6, 2, 1 and 5 in turn, list modification by long-term and short-term numbers, a non-reference picture, POC type 0 restarting after MMCO 5
   * - ``written_gap_poc1``
     - POC type 1 with a two-entry cycle and offset_for_non_ref_pic, a non-reference picture output ahead of its predecessor, and a frame_num gap of two frames with gaps allowed
   * - ``written_gap_mmco5``
     - A frame_num gap of two frames followed by a picture that names a decoded frame by list modification and empties the DPB, gap frames included, with MMCO 5
   * - ``written_b_lists``
     - B slices with three entries in both lists, one of them long-term, one B picture between the short-term references and one after all of them, so that list 1 starts as a copy of list 0 and its first two entries are swapped
   * - ``written_scaling``
     - High with scaling lists in the SPS and in one of two PPSs, so that fall-back rule B applies, Intra16x16 macroblocks with luma and chroma DC levels, both chroma QP offsets, delta_pic_order_cnt_bottom that makes the bottom POC the smaller one, and constrained intra prediction in a P picture
   * - ``written_fields``
     - Field pictures of a 176x160 frame cropped to 144 lines: an IDR top field, P fields with up to four list entries of both parities, list modification by field picture numbers, the sliding window at two reference frames, and a non-reference field pair
   * - ``written_b_fields``
     - Field pairs of B fields between and after P field pairs, so that both lists alternate parity, list 1 of the last pair is swapped, and the sliding window drops a frame between the fields of a pair
   * - ``written_field_marking``
     - Field pairs with MMCO 4 and MMCO 3 on both fields of a frame, MMCO 6 on both fields of the current frame, long-term fields in the lists, and the sliding window
   * - ``written_paff_mixed``
     - Field pairs with the bottom field first and with the top field first between frame pictures, each predicting from pictures of the other structure, the loop filter on in field pictures, and a non-reference frame at the end
   * - ``written_field_mmco5``
     - MMCO 5 in the top field of a pair, whose bottom field then has frame_num 0 and predicts from it, and field pairs before and after
   * - ``written_field_mmco5_second``
     - MMCO 5 in a bottom field that follows a top field of the same frame_num. The bottom field starts a frame of its own, which a top field of frame_num 0 completes, and the top field before it stays unpaired. ffmpeg pairs the two fields instead, so ``model-field-mmco5-second`` compares only the pictures before them with ffmpeg.
   * - ``written_unpaired_field``
     - The field stream without the bottom field of frame 1, so that the top field of frame 1 stays unpaired while later fields predict from it. ffmpeg does not output the unpaired field, and ``model-unpaired-field`` compares the other pictures.
   * - ``written_field_far``
     - Field pictures whose inter macroblocks all take one vertical vector per field, -2,040 quarter field samples in the first bottom field (past the top of the picture), then -2,040, 2,000, -1,999 and -2,048, at level 4. The bottom fields predict from their own top fields.
   * - ``written_paff_frame_direct``
     - B frame pictures (not MBAFF) whose RefPicList1[0] is a field pair, with B_Direct_16x16 under spatial and under temporal direct. The first pair is coded bottom field first with the smaller POC on its bottom field, so its bottom field is co-located, and the second pair is top field first, so its top field is. A B field pair at the end predicts from a frame.
   * - ``written_mbaff_constrained_dc``
     - Constrained intra prediction in MBAFF P frames: Intra16x16 DC field pairs beside frame pairs that hold one inter and one I_PCM macroblock, in both orders, so that chroma DC of a field macroblock predicts its upper and lower block rows from different sides. The model matches ffmpeg only with the per-row rule.
   * - ``written_mbaff_far``
     - MBAFF frames of I_PCM pairs of both kinds with P_L0_16x16 pairs at even pair columns and rows, so along every picture edge. Their vectors reach -8,000 and 7,000 quarter samples horizontally and -2,048 and 2,047 quarter field samples vertically, far outside the picture, and the level is 4.
   * - ``written_paff_mbaff``
     - MBAFF frames and field pairs in turn, each predicting from pictures of the other kind, with pairs of both parity orders
   * - ``written_mbaff_weighted``
     - MBAFF frames laid out as in ``written_mbaff_far`` with small vectors and explicit weights that differ for each of up to three list entries, so that a field macroblock must weight with entry ``ref_idx`` / 2
   * - ``written_mbaff_cabac_pcm``
     - CABAC I slices of MBAFF frames that mix I_PCM and Intra16x16 DC macroblocks in pairs of both kinds, and a picture split into two slices in the middle of a pair row
   * - ``written_paff_mbaff_direct``
     - B_Direct_16x16 pairs of both kinds in B MBAFF frames whose co-located picture is a field pair, and B_Direct_16x16 macroblocks in B field pairs whose co-located picture is an MBAFF frame, each with spatial and with temporal direct
   * - ``written_cabac_pcm``
     - CABAC I slices mixing I_PCM with Intra16x16 macroblocks, so that the engine restarts after every I_PCM macroblock, and a picture split into two slices
   * - ``written_cabac_pcm_edges``
     - CABAC I and P pictures in four slices with runs of three I_PCM macroblocks, I_PCM as the last macroblock of every slice (one slice is a single I_PCM macroblock), and P_Skip beside Intra16x16 and I_PCM macroblocks
   * - ``written_cabac_escape``
     - High, an Intra Y 4x4 scaling list of ones, CABAC I slices at QP 0 whose Intra16x16 DC blocks carry the longest legal coeff_abs_level escapes: coeff_abs_level_minus1 of 32,767 with a minus sign (-32,768, at scan position 0) and 32,766 (+32,767). With this list and QP the pictures stay inside the 16-bit range of 8.5.10, so ffmpeg's decode is defined.
   * - ``written_cabac_escape_beyond``
     - As above, but macroblock 45 of the second picture codes coeff_abs_level_minus1 of 32,768 (-32,769), so its slice ends there, the rest of the slice is concealed and the DONE entry is CONCEALED
   * - ``written_cabac_init``
     - One CABAC slice per macroblock row: an I picture, then four P pictures whose 36 slices take cabac_init_idc 0, 1 and 2 in turn with slice QPs rising from 0 to 51, each with Intra16x16 DC levels, I_PCM and P_Skip macroblocks
   * - ``written_cache_set``
     - 512x256 Main CAVLC: two intra reference pictures, then two B pictures whose every macroblock is a B_8x8 of four B_Bi_4x4 sub-macroblocks in a slice of its own. All 32 windows of a macroblock start at column 5 + 128 i and line 3 + 32 j of their reference, so they share one block phase and one cache bank.
   * - ``written_weight_b``
     - Main CAVLC with weighted_bipred_idc 1: two intra reference pictures, then two B pictures with one slice per macroblock, each with its own weight table (denominators 0 to 7, two entries per list) and B_L0, B_L1 or B_Bi 16x16 prediction. The weights keep every pair within the limit of 7.4.3.2, which ffmpeg's arithmetic relies on.
   * - ``written_mvd_vertical_cavlc``, ``written_mvd_vertical_cabac``
     - High at level 4, 64x32 with the loop filter off: an IDR picture of I_PCM macroblocks, then a P picture of eight P_L0_16x16 macroblocks without residual. Their vertical vectors of about 2,041 quarter samples, -2,048 and 2,047 among them, change sign from each macroblock to its neighbours, so the mvd reaches -4,089 and 4,088, nearly twice the level's vector range.
   * - ``written_mvd_horizontal_cavlc``, ``written_mvd_horizontal_cabac``
     - As above with horizontal vectors of about 8,100 quarter samples, -8,192 and 8,191 among them, so the mvd reaches -16,290 and 16,288.

Damaged streams
---------------

``dv/streams/damage.py in.264 out.264 --seed N`` damages slice NAL units of a stream on a fixed seed and leaves the parameter sets alone. With ``--mode noise`` it flips one bit per 200 bytes of a slice, with ``drop`` it removes the slice, with ``truncate`` it cuts the slice at a random length, and ``mixed`` (the default) picks one of these per slice. ``--rate`` is the share of slices damaged (0.2 by default). Beside ``out.264`` it writes ``out.txt`` with one line per NAL unit of the input: its index, type, length and what was done to it (``clean``, ``noise N``, ``drop`` or ``truncate N``). ``--drop N``, ``--truncate N:BYTES`` and ``--flip N:BYTE:BIT`` damage only the named NAL units, counted from 0 in the input, and nothing at random. ffmpeg's ``noise`` bitstream filter can be used as well, but its choices depend on the ffmpeg version.

Damage rules
~~~~~~~~~~~~

The model applies the error rules of the design notes (Errors and concealment) and of the unit specifications. Where a damaged stream leaves a choice open, it decides as the table shows, and the hardware must decide in the same way to compare equal.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Model
   * - Read past the end of CAVLC slice data or I_PCM samples
     - The slice ends at the macroblock that reads past the bit before the rbsp_stop_one_bit, and that macroblock is not committed.
   * - Read past the end of CABAC slice data
     - Every bin is checked. The engine may read the rbsp_stop_one_bit once and no bit after it. A bin needs the bits that its own renormalization reads, because RenormD is part of DecodeDecision (H.264 9.3.3.2.1), so a bin whose renormalization reads past the stop bit fails even though its value came from bits that were received. A bin of macroblock n (from mb_skip_flag to its last residual block, and the engine restart after I_PCM samples) that needs a later bit drops macroblock n. An end_of_slice_flag that needs one keeps macroblock n and ends the slice as bad after it.
   * - CABAC start offset
     - An offset of 510 or 511 after the nine initial bits ends the slice, at its start or at the macroblock whose I_PCM samples precede the restart.
   * - Slice overrun
     - With ``end_mb_valid`` set, a macroblock address at or beyond ``end_mb`` ends the slice as bad before anything of that macroblock is read. An mb_skip_run commits its skipped macroblocks up to ``end_mb`` - 1 and then ends the slice, and one that runs past the end of the picture commits none of them.
   * - Repeated or backward first_mb_in_slice
     - A slice of the open picture whose first_mb_in_slice is not above that of the last accepted slice of the picture is dropped and counted bad, and the open picture stays open. A first_mb_in_slice of 0 always starts a new picture.
   * - Slice that starts inside decoded macroblocks
     - A slice whose first macroblock lies before the end of the macroblocks that earlier slices of the picture committed is dropped and counted bad.
   * - Bad MMCO
     - MMCO 1, 2 or 3 that names no picture in the DPB, and MMCO 3 or 6 with a long_term_frame_idx above MaxLongTermFrameIdx, are skipped, and the job ends CONCEALED. The other operations of the slice still run.
   * - Two short-term frames with one frame_num
     - A damaged slice can start a reference picture with the frame_num of the one before it. MMCO 1 and 3 of a frame picture then act on the frame decoded last only (picture manager notes, Slice verdicts).
   * - Substituted list entries
     - An entry that names a missing picture, an entry past the pictures held, and an entry that is a non-existing frame of a gap carry ``substitute``, and the job ends CONCEALED. In a field list the substitute takes the field of the current parity when that field of the substitute frame has been decoded, and the other field otherwise, as a conceal run does. The second field of a frame whose substitute is its own first field thus never predicts from itself.
   * - Damaged ``cabac_alignment_one_bit``
     - Checked with the slice header, as the range checks of the NAL parser notes require. The slice is a slice whose header cannot be parsed: it has no slice record and no ``slice_num``, and counts as a bad slice of its job and open picture.
   * - Redundant slice with a damaged header
     - A slice with ``redundant_pic_cnt`` above 0 is dropped whole without error, also when a field after ``redundant_pic_cnt`` is out of range or the header runs past the end of the NAL unit. A header that fails before ``redundant_pic_cnt`` counts as bad.
   * - ``frame_num`` gap that wraps
     - FrameNumOffset is carried through the non-existing frames of a gap, each one being the previous picture of 8.2.1.2 and 8.2.1.3 for the next. A gap that passes frame_num 0 therefore adds MaxFrameNum to the offset of the picture after it (POC types 1 and 2). ffmpeg does not, so its POC of such a picture can differ.
   * - No free slot
     - When a new picture finds no free slot and no picture waits for output, the oldest short-term reference in decoding order, or else the oldest long-term one, is unmarked, and the job ends CONCEALED. Bumping never unmarks a picture, so a DPB whose references wait for nothing can hold more frames than its size until a slot is needed.
   * - Slice header that cannot be parsed
     - The slice counts as a bad slice in the DONE entry of its job and, when a picture is open, in the slice counts of that picture's end record. It takes no ``slice_num``, because nothing tells which picture it belonged to, so the next slice of the picture gets the number it would have without it.
   * - Conceal runs in field pictures
     - The run copies from the field of the current parity of the chosen reference frame when that field has been decoded, and from the other field otherwise (see Record contents).
   * - Co-located pairs split by concealment
     - Both macroblocks of a co-located MBAFF pair take the field decoding flag of the top macroblock (see MBAFF frames).
   * - Deblocking beside concealed macroblocks
     - An edge between a decoded and a concealed macroblock is not filtered, in frame, field and MBAFF pictures, as the pixel path notes require (Concealed neighbours). In an MBAFF frame the decision is made for every line of a macroblock edge from the p macroblock of that line, so a frame macroblock beside a field pair can filter alternate lines only, and the top edge of a top frame macroblock under a field pair is decided once per parity. Internal edges of a concealed macroblock are filtered.
   * - Levels beyond the 16-bit range
     - Dequantization and the inverse transforms wrap at 20 bits and keep the low 16 bits of the residual, at the places the pixel path notes give (``ntv_itq``), so a damaged level gives the same samples as in the hardware.
   * - Bumping at a frame_num gap
     - Gap frames count towards the DPB fullness, and bumping runs before each one is added while the DPB is full (H.264 C.4.2, picture manager notes, Pictures).
   * - Gap without a decoded reference
     - When the DPB holds no decoded reference picture, a frame_num gap adds no frame, and no sliding window or bumping runs for it (picture manager notes). FrameNumOffset still runs on through the missing frame numbers.
   * - Gap frames after the sliding window
     - The gap frames of one gap all point at the decoded reference picture with the highest serial number before the first of them is added. With ``max_num_ref_frames`` 1 that picture is unmarked by the sliding window, and the gap frame holds its slot until the gap frame is unmarked in turn.

Tests
-----

``test-model`` runs these cases. Each ends as passed or failed, and the run ends with a ``N passed, N failed`` line.

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - ``model-records``
     - A Verilator testbench fills every record and ring entry struct of ``ntv_pkg`` with known field values and compares the bits with the model's packing, then the model round-trips MVD, coefficient, PCM, list, weight and scaling words
   * - ``model-cabac``
     - Context initialization values, and 120 random sequences of decisions, bypass and terminate bins encoded by an encoder written from 9.3.4 and decoded back, with Range at least 256 and Offset below Range after every bin
   * - ``model-headers-<stream>``
     - Every SPS, PPS and slice header element equals ffmpeg's ``trace_headers`` output
   * - ``model-pixels-<stream>``
     - The model's output pictures equal ffmpeg's decode byte for byte, and the DONE entry is OK
   * - ``model-writer``
     - The stream writer reproduces the committed ``written_*`` streams byte for byte
   * - ``model-ring-diff``
     - The ring comparison passes two equal rings and names the coefficient of a ring with one flipped bit
   * - ``model-damaged``
     - Every stream above damaged with seed 1 at a rate of 0.3: the model ends within 60 seconds, every command retires with one DONE, and the DECODE ends OK or CONCEALED
   * - ``model-slots``
     - Three slots decode a one-reference stream equal to ffmpeg, and four slots refuse a stream with four references, every slice bad and the DONE UNSUPPORTED
   * - ``model-two-contexts``
     - Two contexts decode interleaved, a second OPEN and a DECODE on a closed context give BAD_COMMAND, DONE entries come in command order, and both contexts' pictures equal ffmpeg's

Not modelled yet
----------------

Some paths are decoded by the model but reached by no stream yet, among them 8x8 scaling lists from the SPS, intra 8x8 with constrained intra prediction, and MMCO on a picture whose list also uses a substituted entry. When the second field of a frame repeats the MMCO 6 of its first field, ffmpeg keeps only the second field as a long-term reference, while the model keeps both fields long-term as 8.2.5.4.6 asks. A later list that reaches the first field then differs from ffmpeg, so the committed field streams use no such list.


SP and SI slices and data partitioning are refused as bad slices, and a job whose slices are all of this kind ends UNSUPPORTED. Bus errors, time-outs, aborts and the ring's wrap-around and back-pressure are not modelled, because they depend on the memory side.

In MBAFF frames only chroma DC of a field macroblock beside a frame pair (``written_mbaff_constrained_dc``) tells the constrained intra rules above from others. No stream reaches the other cases of constrained intra prediction beside a pair of the other kind in that way, explicit weighted bi-prediction, or CABAC P and B slices written by the stream writer (x264 writes CABAC P and B slices, but chooses its own pairs). A concealed bottom macroblock under a field top macroblock is reached only by the damaged cases ``damage.mbaff_split_field_top`` and ``damage.mbaff_split_colocated`` of ``make test-damage``.
