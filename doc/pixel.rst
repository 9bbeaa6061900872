Pixel path
==========

The pixel path is the last four stages of the back end pipeline. ``ntv_inter`` predicts inter macroblocks in step 4, ``ntv_itq`` turns the coefficients of a macroblock into a residual in step 3, ``ntv_intra`` predicts and reconstructs it in step 5, and ``ntv_dbf`` deblocks it and writes it into the DPB slot in step 6. Each stage finishes its macroblock between two sync pulses and hands its result to the next stage through the next stage's banked buffer on ``ntv_mbbuf_if``. The cycle rules of ``ntv_sync_if`` and ``ntv_recbc_if`` are those of the back end pipeline page, and this page only adds what the four stages decide for themselves.

Every stage lowers its ready on the pulse that brings it a valid macroblock and raises it again from a flop when the macroblock is done. Ready is gated with ``rst_n``, so it is low in every reset cycle, including the first one. On ``flush`` every stage drops its macroblock at once and issues no new write.

ntv_itq
-------

Coefficient words arrive while their macroblock is staged for step 0, three pulses before ``ntv_itq`` works on it. The words are kept, as broadcast, in a 256-word ring, and a word count per macroblock moves along with the steps. A word in the cycle of a pulse belongs to the next macroblock. The ring holds five macroblocks (the staged one and steps 0 to 3) of at most 51 words each.

On its pulse ``ntv_itq`` unpacks the words of its macroblock into a block RAM that holds one 4x4 block of sixteen 16-bit coefficients per word, at its block id (luma 0 to 15, luma DC 16, Cb DC 17, Cr DC 18, Cb AC 20 to 23, Cr AC 24 to 27). An 8x8 block takes the four words of its 4x4 ids, each holding two rows of the 8x8 block. Pairs past ``coef_count`` are padding and are skipped. A flag per block id tells which words this macroblock has written, and a block without one reads as zero, so nothing is cleared.

The pairs of one block are contiguous in the record (see the record layout in the macroblock syntax page), so the load gathers one block at a time in a register and writes it into the RAM. Each cycle it takes, from the two words in hand, the pairs of the block of the first pair not yet taken, up to the first pair of another block. A 4x4 block is written through on every cycle that takes its pairs. An 8x8 block is gathered whole, because its pairs come in scan order across its four words, and it is written one word per cycle in the four cycles after its last pair, while the load waits. The luma and chroma DC blocks are also kept in registers for the DC transforms. Note that a block whose pairs came in two separate runs would keep only the second run, and that a pair of a 4x4 block with a position past 15 is dropped. A record written by ``ntv_mbsyn`` has neither.

The ring has one port and stores quads of four words. Broadcast words are gathered in a four-word stage, and a quad is written when its fourth word arrives. The load reads the next quad in the last unpack cycle of the quad before and works on lanes 0 and 1, then on lanes 2 and 3, skipping the words of other macroblocks. Each half takes at least one cycle, so two reads are always at least two cycles apart. A quad that completes in a read cycle is written from the stage in the following cycle, which never has a read, so broadcast words never wait. A quad that is still being gathered is taken from the stage instead of the RAM. The quad is copied into a register in the cycle after its read, while the stage still holds the macroblock's words, because the unpack of one quad can take more cycles than the stage keeps them. Each pointer has a lap bit, so an unread quad of the previous lap, which the RAM still holds, is told apart from the quad being gathered at the same address. That needs more than 252 words in the ring, which the five macroblocks of at most 48 words each never reach, so it is a guard for damaged records only. At the same time the seven scaling words of the macroblock's slice slot are read from a small RAM that keeps them for all eight slots. The chroma QP offsets of each slot are taken from word 0 of the slice record.

The scaling RAM has one port. A slice record word broadcast in the same cycle as a scaling read takes the port, and the read waits a cycle. The slot being written is never the slot being read, because a slice goes to a slot only when no step uses it. A slice record brings seven scaling words, so a load that overlaps its broadcast takes at most seven cycles longer, and only a macroblock with fewer than 28 coefficient words can notice, because a longer load has that much slack behind its scaling reads.

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles
     - Work
   * - Load
     - one per half quad, one more for each block that starts behind another block in the same half, four at the end of each 8x8 block, and one for the first read, at least 7 + s + 2, where s is the number of scaling words broadcast during the load
     - Unpack pairs into the block RAM, read scaling words, derive QP'Y and QP'C (Table 8-15), register the luma DC Hadamard and both 2x2 chroma DC transforms in the last cycle
   * - DC and transform
     - 2 + 24 block reads + the pipeline depth
     - Scale the luma DC block and both chroma DC blocks in the 4x4 pipeline, one per cycle, with the first block read in the third of these cycles. Then one block RAM read per cycle: 4x4 blocks at one per cycle in a 5-stage pipeline, 8x8 blocks at two rows and two columns per cycle
   * - Write
     - overlapped
     - A residual row is written as soon as every block that covers it has left the pipeline

The 4x4 pipeline takes luma blocks in raster stripes and then chroma in the order Cb, Cb, Cr, Cr per stripe, so rows become complete in order. The 8x8 engine runs its row pass into one half of a two-block transpose store while the column pass reads the other half. An 8x8 macroblock reads its sixteen row pairs first and then its eight chroma blocks, because the block RAM has one port. Every valid macroblock gets all 24 rows, written as zero where it has no coefficients.

The DC blocks share the multipliers of the 4x4 pipeline. In the first three cycles of the transform the luma DC block, then the Cb and the Cr DC blocks enter the pipeline as blocks of their own kind, with the DC weight and the normAdjust of position 0 in every lane. They are rounded by their own rule (the luma DC like an 8x8 coefficient, the chroma DC as a product times 2^(QP/6) / 32) and leave the pipeline after rounding, without the transform. A coefficient block with a DC takes its DC from those results by its tag when it reaches the rounding stage, which is at least two cycles after the luma DC result is kept.

Dequantized values and transform intermediates are 20 bits wide and the residual is the low 16 bits of the rounded result. A conforming stream stays inside 16 bits at every point (H.264, 8.5.12.1), so the extra bits only keep damaged content from wrapping early. Damaged content does wrap, and the model must wrap in the same places, so the rule is exact: the product of a level and its scale is formed in full, and the dequantized value after its shift is reduced to 20-bit two's complement. Every sum, difference and shifted term of the row and column passes (4x4 and 8x8), of the luma DC Hadamard and of the chroma DC transform is a 20-bit value, and a right shift acts on the reduced value. The rounding addition of 32 is reduced to 20 bits before the shift by 6, and the residual is the low 16 bits of that result.

The storage of ``ntv_itq`` is:

.. list-table::
   :header-rows: 1

   * - Storage
     - Width x depth
     - Kind
     - Implementation
   * - Coefficient ring (``u_coef_ram``)
     - 1,024 x 64
     - ``ntv_ram_sp``
     - 4 ``fakeram7_64x256``
   * - Coefficient blocks (``u_block_ram``)
     - 256 x 32
     - ``ntv_ram_sp``
     - 1 ``fakeram7_64x256``
   * - Quad stage, quad in hand, block being gathered
     - 1,024 each
     - register
     - flops
   * - DC blocks
     - 384
     - register
     - flops
   * - Scaling words of eight slots (``u_scaling_ram``)
     - 256 x 64
     - ``ntv_ram_sp``
     - 1 ``fakeram7_64x256``

ntv_intra
---------

``ntv_intra`` owns two input buffers, each with two banks selected by the bank bit. The prediction from ``ntv_inter`` is written one step before it is used, so the bank being written is never the bank being read, and each bank has one port. The residual from ``ntv_itq`` is written two steps before it is used, so the bank that ``ntv_itq`` writes is the one being read. This is safe because ``ntv_itq`` writes residual row r more than 20 cycles after the pulse (load, DC and the first transform stripe come first), while ``ntv_intra`` reads row r of its own macroblock r + 1 cycles after the pulse. Each residual bank has one read and one write port, and a write in the cycle that reads the same row returns the old row. Assertions in ``ntv_intra_check`` hold the bank of every write and this order. The residual is saturated to 9 bits as it is written, which keeps each bank at 24 x 144 bits in flops. The clipped sum with any 8-bit prediction is the same as with the full value.

PCM words wait in a ring, counted per step like the coefficient words of ``ntv_itq``. A PCM word is broadcast while its macroblock is staged for step 0, five pulses before ``ntv_intra`` places it, so up to seven macroblocks have words in the ring (the staged one, steps 0 to 4 and the one being placed), which is 84 words. A 16-word buffer is therefore not enough. The ring has one port and 256 words, the depth of one ``fakeram7_256x256``. A broadcast word takes the port and the PCM read waits. At most twelve words of one macroblock are broadcast in a step, so an I_PCM macroblock can take up to twelve cycles longer, and its chroma rows are released only after its last PCM word has been placed.

A macroblock goes through these phases. Loading runs from the pulse on, and every later phase waits only for the rows it needs:

#. Load. The 24 residual rows and 24 prediction rows are read, one row per cycle. Inter rows are reconstructed as they arrive, and PCM samples are placed directly. The top line buffer entries of this column and the next one are read first.
#. Intra 4x4. Blocks are taken in decoding order, two cycles each: one to gather the edge from the reconstructed blocks, the left column, the top line and the top-right entry, and one to predict, add the residual and clip.
#. Intra 8x8. Three cycles per block: gather, reference sample filtering (H.264, 8.3.2.2.1), and prediction with reconstruction.
#. Rows. Intra 16x16 luma and all intra chroma are predicted a row per cycle from DC and plane parameters computed in one setup cycle.
#. Write. Each reconstructed row goes to ``ntv_dbf`` as soon as it is final, in row order, overlapping the phases above. At the end the last two rows and the right column are handed to the neighbor registers.

Monochrome pictures get 128 in every chroma sample. A spatially concealed macroblock arrives as an Intra 16x16 DC macroblock with DC chroma and no residual, and takes the normal path.

Neighbors
~~~~~~~~~

The neighbor samples are kept in ``ntv_intra_nbr``. Its line buffer has one entry per macroblock column with the last two lines of the macroblock row above, unfiltered, and the intra flag of the macroblock that wrote each line. Lane 0 is the last line and lane 1 the line before it. The left registers hold the right column of the pair to the left, 32 luma and 16 chroma lines in frame order. Outside MBAFF every macroblock is handled as the top frame macroblock of a pair of one, so only lane 0 and the first 16 left lines are used. The corner samples are the last samples of the entry that the previous pair read, so the line buffer can be updated in place.

The line buffer has one port. The entries of the current column and the next one are read in the first two load cycles, and the entry of a finished pair is written in the finish cycle, so the reads and the write never meet. The samples of both lanes (512 bits) fill two ``fakeram7_256x256``, and the two intra flags of each entry are kept in flops beside them at the same address.

A neighbor is available when it is inside the picture and its address is not below ``first_mb`` of the current macroblock's slice, which is exact because slices arrive in address order. In an MBAFF frame this is decided per pair, on the pair index (``mb_addr`` / 2), because both macroblocks of a pair are in one slice.

In an MBAFF frame a frame macroblock takes its neighbors in frame lines and a field macroblock in the lines of its own parity, which gives the locations of H.264, 6.4.12.2 (Table 6-4). The lines of the pair to the left (luma numbering, chroma has half as many) and the lines above are:

.. list-table::
   :header-rows: 1

   * - Macroblock
     - Left
     - Above and above right
     - Corner
   * - Top frame
     - Lines 0 to 15
     - Lane 0 of the pairs above and above right
     - Lane 0 of the pair above left
   * - Bottom frame
     - Lines 16 to 31
     - Line 15 of its own top macroblock. Above right is not available.
     - Line 15 of the pair to the left
   * - Top field
     - Even lines
     - Lane 1 (line 30) of the pairs above and above right
     - Lane 1 of the pair above left
   * - Bottom field
     - Odd lines
     - Lane 0 (line 31) of the pairs above and above right
     - Lane 0 of the pair above left

The top macroblock of a pair keeps its right column and its last line until the bottom macroblock finishes. The column of the whole pair then goes into the left registers, and lines 30 and 31 of the pair go into the line buffer entry of its column. Line 30 of a field pair is the last line of the top macroblock. A concealed macroblock is always predicted as a frame macroblock, whatever its ``field`` bit.

The samples of a pair are kept where ``ntv_dbf`` places them, by the kind of the pair (Pair kind under ``ntv_dbf``), so every neighbor sample is the sample of the picture before deblocking at that place. The top macroblock decides the kind, and the bottom macroblock follows it whatever its own kind. In a field pair its right column goes to the odd lines of the left registers and its last row to line 31. In a frame pair its column goes to lines 16 to 31 and its rows 14 and 15 to lines 30 and 31. A concealed bottom macroblock under a decoded field top macroblock therefore fills the odd lines, and a decoded field bottom macroblock under a concealed top macroblock fills lines 16 to 31, while each is predicted from the neighbors of its own kind.

A pair whose top macroblock is a field macroblock and whose bottom macroblock is concealed (a slice that fails at its bottom macroblock) mixes both kinds. The concealed bottom macroblock takes the last row of its top macroblock, line 30 of the pair (chroma line 14), as its line above, because frame line 15 of the pair is in the bottom field, which the concealed macroblock fills itself. Under constrained intra prediction that line is available when the top macroblock is intra. The reference model predicts the macroblock the same way.

With ``constrained_intra`` set, a sample is available only when the macroblock that holds it is intra. The flag of that macroblock is kept with every lane of the line buffer and for both macroblocks of the left pair. The left edge has one flag for its upper eight lines (four in chroma) and one for its lower eight:

* Beside a pair of its own kind, both come from the macroblock of the same position.
* A frame macroblock beside a field pair takes lines of both macroblocks, so both flags need both macroblocks intra.
* A field macroblock beside a frame pair takes its upper lines from the top macroblock and its lower lines from the bottom one.

Intra 4x4 and 8x8 blocks use the flag of their own lines, also for the corner of a block in the left column. The corner of 8x8 block 2 is line 7 alone, which a frame macroblock beside a field pair takes from the bottom field macroblock, so it has a flag of its own. Intra 16x16 and the horizontal and plane chroma modes need both flags. Chroma DC uses the flag of each 4x4 block row on its own, as H.264, 8.3.4.1 to 8.3.4.3 decide per block, so a field macroblock beside a frame pair whose top macroblock is inter and bottom macroblock intra predicts its upper chroma blocks from above only and its lower ones from the left.

Rows leave for ``ntv_dbf`` in macroblock order. Row r of a field macroblock is line 2r + p of its pair, where p is 1 for the bottom macroblock, and ``ntv_dbf`` places it. I_PCM samples are placed in the same rows as predicted samples, so an I_PCM field macroblock fills the lines of its parity.

The storage of ``ntv_intra`` is:

.. list-table::
   :header-rows: 1

   * - Storage
     - Width x depth
     - Kind
     - Implementation
   * - Top line samples (``u_nbr.u_line_ram``)
     - 512 x 256
     - ``ntv_ram_sp``
     - 2 ``fakeram7_256x256``
   * - Top line intra flags (``u_nbr.u_line_intra``)
     - 2 x 256
     - ``ntv_ram_sp``
     - flops
   * - PCM ring (``u_pcm_ram``)
     - 256 x 256
     - ``ntv_ram_sp``
     - 1 ``fakeram7_256x256``
   * - Residual, one per bank (``g_resid_bank[k].u_resid_ram``)
     - 144 x 24
     - ``ntv_ram_1r1w``
     - flops
   * - Prediction, one per bank (``g_pred_bank[k].u_pred_ram``)
     - 128 x 24
     - ``ntv_ram_sp``
     - flops

The neighbors are selected while the rows load, so MBAFF costs no cycles. The MBAFF cases of ``make test-intra`` (``intra_mbaff_*``) measure the same figures as frame pictures in the table under Measured cycles.

ntv_dbf
-------

``ntv_dbf`` filters one macroblock at a time in the order of H.264, 8.7: luma vertical edges left to right, luma horizontal edges top to bottom, then chroma. It works on units. In an MBAFF frame a unit is a macroblock pair, and otherwise it is one macroblock. The working window holds the unit, the four right columns of the unit to its left and the last eight lines of the unit above, so each edge reads and writes the window only. One edge segment of four lines goes through a three-stage pipeline per cycle (gather, filter, scatter). Segments are ordered so that a segment never reads samples that an earlier segment is still filtering.

Reconstructed rows are placed in the unit as ``ntv_intra`` hands them over. Row r of a frame macroblock is line r of its unit, or line 16 + r for the bottom macroblock of a frame pair. Row r of a field macroblock is line 2r + p of its pair, where p is 1 for the bottom macroblock. Chroma rows are placed the same way with 8 lines per macroblock. A field macroblock is filtered in the lines of its parity, so all its edges, internal ones included, are field edges. Outside MBAFF every macroblock is filtered as the top frame macroblock of a unit of one.

Pair kind
~~~~~~~~~

In an MBAFF frame the top macroblock decides the kind of its pair, and the bottom macroblock takes that kind whatever its own ``field`` bit and whether it is concealed. A decoded top macroblock gives the kind of its ``field`` bit. A concealed top macroblock is a frame macroblock, so its pair is a frame pair. Both macroblocks of a pair therefore fill the 32 lines of the pair exactly once, also when a conceal run starts or ends inside the pair:

.. list-table::
   :header-rows: 1

   * - Top macroblock
     - Bottom macroblock
     - Pair
   * - Decoded field
     - Decoded or concealed
     - Field pair. A concealed bottom macroblock fills the odd lines.
   * - Decoded frame
     - Decoded or concealed
     - Frame pair
   * - Concealed
     - Decoded or concealed
     - Frame pair. A decoded field bottom macroblock fills lines 16 to 31.

The kind holds for every rule of this section, for both macroblocks: where their rows are placed, the lines their edges are filtered in, the strength rules of a field macroblock and the fields that reference indices name. The samples of a concealed bottom macroblock under a field top macroblock are those that ``ntv_intra`` hands over for it, which builds it as a frame macroblock (see ``ntv_intra`` above), and its row r goes to line 2r + 1. The front end never produces a concealed top macroblock over a decoded bottom macroblock, because a slice of an MBAFF frame starts at a top macroblock and a conceal run ends where the next slice starts. ``ntv_dbf`` still places such a pair as a frame pair.

Boundary strength is computed for every luma edge in one cycle before filtering. The motion of each macroblock comes from ``ntv_mvp`` through an 8-entry queue, one entry per valid macroblock in pipeline order. References are compared as pictures, by serial number and parity. ``ntv_dbf`` keeps the serial number and parity of every list entry of every slice slot and converts the reference index of each 8x8 partition while the macroblock loads. A field macroblock of an MBAFF frame names the field of entry ``ref_idx >> 1`` of its own parity for an even index and of the other parity for an odd one. Facts about the left and top neighbors (motion, references, nonzero flags, intra, QP and the conceal flag) are kept with their samples.

Mixed edges
~~~~~~~~~~~

In an MBAFF frame every edge takes its p samples where they lie in the frame, above or to the left of the q samples. An edge between a frame macroblock and a field macroblock is mixed (mixedModeEdgeFlag). On the left edge, each line takes the p macroblock that holds the left sample of that line:

.. list-table::
   :header-rows: 1

   * - Current macroblock
     - Left pair
     - p macroblock of line r
   * - Frame or field
     - Same kind
     - The left macroblock of the same position, row r
   * - Frame
     - Field
     - The left field of the parity of pair line 16b + r, where b is 1 for the bottom macroblock (mixed)
   * - Field
     - Frame
     - The left top macroblock for pair lines below 16 and the left bottom one for the others (mixed)

The top edge meets the pair above as follows:

.. list-table::
   :header-rows: 1

   * - Current macroblock
     - Pair above
     - p macroblock and lines
     - Mixed
   * - Top frame
     - Frame
     - Bottom macroblock of the pair above, frame lines
     - No
   * - Top frame
     - Field
     - Filtered twice, once per parity, each time with the field macroblock of that parity and 3 field lines on each side
     - Yes
   * - Bottom frame
     - Any
     - Top macroblock of its own pair, frame lines
     - No
   * - Top field
     - Field
     - Top field macroblock of the pair above, lines of its parity
     - No
   * - Bottom field
     - Field
     - Bottom field macroblock of the pair above, lines of its parity
     - No
   * - Top or bottom field
     - Frame
     - Bottom frame macroblock of the pair above, lines of its parity
     - Yes

Boundary strength follows H.264, 8.7.2.1:

.. list-table::
   :header-rows: 1

   * - Condition (first that holds)
     - bS
   * - Either macroblock intra, on a vertical macroblock edge, or on a horizontal macroblock edge between frame macroblocks of a frame
     - 4
   * - Either macroblock intra, on an internal edge, a horizontal macroblock edge of a field macroblock or of a field picture, or a mixed horizontal edge
     - 3
   * - Nonzero coefficients in either 4x4 block
     - 2
   * - A mixed edge
     - 1
   * - Different reference pictures or number of vectors, or a vector component apart by 4 or more quarter samples horizontally, or vertically by 4 in a frame macroblock and by 2 (quarter field lines) in a field macroblock or field picture
     - 1
   * - Otherwise
     - 0

The QP average of every line uses the QP of that line's p macroblock, so a mixed left edge can average with two macroblocks in one segment. Line l of a chroma left edge takes the strength and the p macroblock of luma line 2l, or of luma line 4(l / 2) + l % 2 when a frame macroblock meets a field pair. The chroma top edge and the internal chroma edges take the strength of luma column 2l, as in frame pictures.

An edge is not filtered when:

* the slice of the current macroblock has ``disable_deblocking`` 1,
* the slice has ``disable_deblocking`` 2 and the neighbor's address is below the slice's ``first_mb`` (in an MBAFF frame, the address of the top macroblock of the neighbor pair),
* exactly one of the p and q macroblocks of the line is concealed (see Concealed neighbours below), or
* it is an odd internal luma edge of a macroblock with the 8x8 transform.

The filter offsets and the chroma QP offsets come from the current macroblock's slice. I_PCM macroblocks filter with QP 0.

Concealed neighbours
~~~~~~~~~~~~~~~~~~~~

A macroblock is concealed when its control word has ``conceal`` set or its error map byte is ``EMAP_CONCEALED``. Deblocking never filters across the border between a concealed and a decoded macroblock, so a concealed area does not spread into decoded samples and decoded samples are not smoothed into it. The decision is made for every line of a macroblock edge, from the q macroblock and the p macroblock of that line. A line that is not filtered keeps its samples on both sides, as with bS 0. Edges between two concealed macroblocks and edges between two decoded macroblocks follow the other rules of this section. The p macroblock of a line is that of the Mixed edges tables:

.. list-table::
   :header-rows: 1

   * - Edge
     - p macroblock that decides
   * - Left edge outside MBAFF, or beside a pair of the same kind
     - The left macroblock of the same position
   * - Left edge of a frame macroblock beside a field pair
     - The left field macroblock of the line's parity, so alternate lines can differ
   * - Left edge of a field macroblock beside a frame pair
     - The left top macroblock for pair lines 0 to 15 and the left bottom one for lines 16 to 31
   * - Top edge outside MBAFF
     - The macroblock above
   * - Top edge of a top frame macroblock under a frame pair
     - The bottom macroblock of the pair above
   * - Top edge of a top frame macroblock under a field pair
     - Decided once per parity, with the field macroblock of that parity
   * - Top edge of a bottom frame macroblock
     - The top macroblock of its own pair
   * - Top edge of a top field macroblock
     - The top macroblock of a field pair above, or the bottom macroblock of a frame pair above
   * - Top edge of a bottom field macroblock
     - The bottom macroblock of the pair above
   * - Internal edges
     - None. Both sides belong to one macroblock, so the internal edges of a concealed macroblock are filtered like any other.

A chroma line is filtered exactly when the luma line whose strength it takes is filtered. In a frame pair the top edge of the bottom macroblock is the only edge between the two macroblocks. The two macroblocks of a field pair share no edge, so a decoded top field macroblock and the concealed bottom macroblock of its pair are never filtered against each other.

Timing
~~~~~~

``ntv_dbf`` keeps its own copy of the control of step 6, loaded from ``step_ctrl[5]`` on its pulse, and its own copy of the picture record, loaded on ``pic_start``, so the gather, strength and write-back logic starts from registers of the unit and not from the ``step_ctrl`` and ``pic`` ports. The assertion ``a_ctrl_copy`` of ``ntv_dbf_check`` holds the control copy equal to ``step_ctrl[6]`` while step 6 holds a macroblock.

A macroblock loads its 24 reconstructed rows, one per cycle. At the first macroblock of a unit the line buffer entry of its column is read as well. Filtering starts 15 cycles after the pulse, while the chroma rows are still loading, because a segment is only gathered two cycles after the last of its rows is read. An assertion in ``ntv_dbf_check`` holds this order. A macroblock takes 48 segments, or 56 when a frame macroblock filters its top edge once per parity. Write-back follows the last macroblock of a unit.

The storage of ``ntv_dbf`` is:

.. list-table::
   :header-rows: 1

   * - Storage
     - Width x depth
     - Kind
     - Implementation
   * - Top line buffer (``u_line_ram``)
     - 2,745 x 256
     - ``ntv_ram_sp``
     - 11 ``fakeram7_256x256``
   * - Reference serials and parities (``u_serial_ram``)
     - 36 x 256
     - ``ntv_ram_1r1w``
     - 2 ``fakeregfile_128x64``
   * - Reconstruction rows, one bank per step parity (``g_recon[0]`` and ``[1]``)
     - 128 x 24
     - ``ntv_ram_sp``
     - flops, 3,072 bits each
   * - Motion queue
     - 1,253 x 8
     - flops
     - 8 registers
   * - Window, left unit and unit above
     - 15,104 bits
     - flops
     - registers

The line buffer has one port. It is read in the first load cycle of a unit and written in the two cycles after the unit's write-back, so a read and a write never meet. An entry holds the last eight luma lines and the last eight chroma lines of a unit, the edge facts of the bottom 4x4 row of both macroblocks of a pair (348 bits each, with references kept per 8x8 partition) and the field flag of the pair. The second set of facts is what an MBAFF field pair needs beyond a frame row, and it costs the eleventh macro.

``ntv_intra`` writes the reconstruction bank of its own step, and ``ntv_dbf`` reads the other bank. The last row of a step is written two cycles before ``ntv_intra`` reports ready, so it lands before the pulse and no bank is read and written in one cycle. ``ntv_dbf_check`` asserts this. Each bank holds only the 24 rows of one macroblock, which keeps it at 3,072 bits, below the macro threshold.

Write-back
~~~~~~~~~~

A sample is written only when no later edge can change it. Filtering the left edge of a unit changes the three right columns of the unit to its left, and filtering its top edge changes up to the last four luma lines and the last two chroma lines of the unit above. A 64-byte block is therefore final or pending:

.. list-table::
   :header-rows: 1

   * - Layout
     - Final luma blocks (unit lines)
     - Pending luma blocks
     - Final chroma blocks
     - Pending chroma blocks
   * - Frame line order, and field pictures
     - 0-3, 4-7, 8-11
     - 12-15
     - 0-3
     - 4-7
   * - Parity split (frame picture, ``frame_mbs_only`` clear)
     - even 0-6, odd 1-7
     - even 8-14, odd 9-15
     - even lines
     - odd lines
   * - MBAFF pair
     - even 0-6, 8-14, 16-22, odd 1-7, 9-15, 17-23
     - even 24-30, odd 25-31
     - even 0-6, odd 1-7
     - even 8-14, odd 9-15

Each unit writes:

.. list-table::
   :header-rows: 1

   * - Blocks
     - Condition
   * - Pending blocks of the unit above
     - Not in the first unit row
   * - Final blocks of the left unit
     - Not in the first column
   * - Pending blocks of the left unit
     - Last unit row, otherwise they go into the line buffer
   * - Its own final blocks, and its pending blocks in the last unit row
     - Last column
   * - Error map chunk of 64 bytes, with a strobe per collected byte
     - The next error map byte of the same map row falls in another chunk, or last macroblock of the picture

In an MBAFF frame the top frame macroblock of a pair already writes the pending blocks of the pair above and the final blocks of the left pair that lie in lines 0 to 15, because the bottom frame macroblock changes neither. The bottom macroblock then writes the rest, which spreads the bursts of a frame pair over both of its macroblocks. A field pair writes everything after its bottom macroblock.

Every write is one 64-byte burst of two beats in the layout of the DPB slot. A field picture writes the lines of its own parity: field macroblock row ``y`` fills page row ``y``, in the block rows of its parity, and its error map byte is that of frame macroblock row 2y + parity, so the two fields of a frame fill the map once. An MBAFF pair fills two rows of the map, with one 64-byte collector per row. The line buffer keeps, per unit column, the last lines of the unit above after its right neighbor has filtered them. After the last macroblock of a picture ``ntv_dbf`` waits for every write response and raises ``ntv_picdone_if``. Its ``errmb`` counts the macroblocks of the picture whose error map byte is ``EMAP_CONCEALED``. After a flush of a picture that has started and has not been reported (also a flush in the cycle of ``pic_start``), it issues no new burst, waits for the responses of the bursts already issued, and raises ``ntv_picdone_if`` with ``aborted`` set, and with ``timeout`` set when ``flush_timeout`` came with the flush. A flush with no picture open raises no report. The picture register is reset, so a report always names the picture of its own ``pic_start``.

Testbench
~~~~~~~~~

``make test-dbf`` draws random pictures: frame pictures in both layouts, field pictures of either parity, and MBAFF frames of 1 to 3 pair rows and 1 to 6 pair columns whose pairs are field or frame pairs at random. Macroblocks are intra, I_PCM, inter or skipped, some with the 8x8 transform, and slices take ``disable_deblocking`` 0, 1 or 2. Concealed macroblocks come as whole pairs in MBAFF frames, with a random ``field`` bit, except in cases 14 and 15 (``+pair_mix=40``), where each macroblock of an MBAFF frame is concealed on its own with a 40% chance. These two cases draw every mix of the pair kind table (a concealed bottom macroblock under a field and under a frame top macroblock, a concealed pair, and a concealed top macroblock over a field and over a frame bottom macroblock), print how many pairs of each they drew, and fail if one is missing. The expected picture is deblocked with the reference model's edge filter (``ntv_deblock_edge``) under the edge and strength rules of the model's ``deblock_mbaff_mb``, with the pair kind and the concealment rules above. Every byte must be written once per picture, with its expected value, and the whole slot and error map are compared again after the picture. In MBAFF frames every luma and chroma line of every pair is also checked to have been written. Cases 5 and 11 flush in mid picture and case 6 resets in mid picture. Cases 12 and 13 draw pictures up to 40 macroblocks wide, so that the error map spans several 64-byte chunks. Case 16 (``+width=63``) draws every picture 63 macroblocks wide, half of them MBAFF frames and the others field or frame pictures in parity order. In an MBAFF frame or a field picture of that width, the error-map entry after a last column is exactly 64 entries on, the boundary at which a collector must start a new chunk. Cases 17 and 18 (``+idle_flush``) also flush with no picture open before each picture and fail if a report follows. They flush one picture in the cycle of its ``pic_start`` (``+start_flush_pic``), which must be reported aborted with ``errmb`` 0 and its own job and serial number. Flushes set ``flush_timeout`` at random, and the report's ``timeout`` must follow it. Cases 19 and 20 (``+hold_flush=70000``, the second in MBAFF frames) hold the write port from a burst offered at the flush for 70,000 cycles. They fail if the burst is withdrawn or changes its address, context or job while held, if the picture is reported before the burst is taken and answered, or if no flush found a burst to hold. ``ntv_bectl`` relies on this when it waits for the report of a flushed picture before it leaves it, and the checker asserts that no picture starts while a write of ``ntv_dbf`` is offered or unanswered (``a_start_writes_done``). These cases also pass on the design before that wait was added, because the wait is in ``ntv_bectl``.

ntv_inter
---------

``ntv_inter`` predicts the macroblock in step 4. It takes the macroblock's windows from ``ntv_refc``, interpolates them, weights them and writes the prediction into the pred buffer of ``ntv_intra``. It takes windows only while its step holds an inter macroblock (``MB_INTER``, ``MB_P_SKIP``, ``MB_B_SKIP`` or ``MB_B_DIRECT``) and stops after the beat with ``last_of_mb``, so windows of the next macroblock wait in ``ntv_refc`` until the pulse. Its ready is high at once for any other macroblock and for a bubble.

Each window is collected in one of two window buffers (21 rows of 24 bytes). While the next window fills the other buffer, the working window is cut into 4x4 blocks, one per cycle. A block then takes five cycles: the cut, two filter stages, the weighting multiply, and the shift, offset and clip. The luma filter computes all sixteen quarter-sample positions of a 4x4 block at once (H.264, 8.4.2.2.1), and the chroma filter computes a 4x4 block of Cb and of Cr together (8.4.2.2.2).

The window buffers, the list 0 copy and the macroblock image are flops. A beat writes nine rows of a window buffer at once and the filters read a 9 x 9 area at any 4x4 offset, and a block writes a 4 x 4 area of the list 0 copy and the image, so none of them is accessed one word per cycle. The writes still have few sources, because a beat starts at row 0, 9 or 18, a luma block sits on the 4x4 grid and a chroma block on the 2x2 grid of its plane. A window row takes exactly one beat row, a luma sample of the image or the list 0 copy one block lane, and a chroma sample one of at most four.

The pred buffer takes whole 16-sample rows, so a row is written again from the macroblock image whenever a block changes it. Rows changed by list 1 blocks are written at once. Rows changed by list 0 blocks are written at the end of the macroblock unless a list 1 block has rewritten them, because in a bi-predicted partition the list 1 block follows. Ready rises when every row has been written.

Weighted prediction
~~~~~~~~~~~~~~~~~~~

The weighting of a macroblock follows word 0 of its slice record. A concealed macroblock always takes default weighting.

.. list-table::
   :header-rows: 1

   * - Slice
     - Weighting
   * - P with ``weighted_pred`` set, B with ``weighted_bipred_idc`` 1
     - explicit (H.264, 8.4.2.3.2), from the weight entries of words 40 to 55
   * - B with ``weighted_bipred_idc`` 2
     - implicit for bi-predicted partitions, default for partitions of one list
   * - any other
     - default (8.4.2.3.1)

Every block goes through one formula in 32 lanes, which hold the 16 luma samples, or 16 Cb and 16 Cr samples:

``pred = Clip1(((own * w_own + list0 * w_other + round) >> shift) + offset)``, with ``round = 1 << (shift - 1)`` when shift is above 0.

``own`` is the block's own prediction and ``list0`` the unweighted list 0 prediction of the same samples. A list 0 block is written with the weighting of a single list, and its unweighted prediction is kept in a list 0 copy. In a bi-predicted partition the list 1 block then rewrites the samples from both.

.. list-table::
   :header-rows: 1

   * - Block
     - shift
     - w_own
     - w_other
     - offset
   * - default, list 0 or single list 1
     - 0
     - 1
     - 0
     - 0
   * - default, list 1 of a bi-predicted partition
     - 1
     - 1
     - 1
     - 0
   * - explicit, list 0 or single list 1
     - logWD
     - w of the list
     - 0
     - o of the list
   * - explicit, list 1 of a bi-predicted partition
     - logWD + 1
     - w1
     - w0
     - (o0 + o1 + 1) >> 1
   * - implicit, list 1 of a bi-predicted partition
     - 6
     - w1
     - w0
     - 0

logWD is ``luma_log2_denom`` or ``chroma_log2_denom``. An entry whose ``luma_flag`` or ``chroma_flag`` is clear has the weight 1 << logWD and the offset 0 for that plane.

The weights of a window are prepared from its first beat, away from the sample lanes. The first beat reads the table word of its slice slot, list and reference index, and three cycles later the window's shift, weights and offsets are in a four-entry ring that the weighting stage reads by window. The list 0 entry of each partition is kept from its list 0 window for the list 1 window that follows. An assertion checks that a block never reaches the weighting stage before its window's weights.

The table has 128 words of four entries, addressed by slice slot, list and ``entry >> 2``, where the entry is ``ref_idx`` (``ref_idx >> 1`` in a field macroblock of an MBAFF frame). It is written from ``ntv_recbc_if`` as the slice words are broadcast. An explicit slice writes words 40 to 55 into it. An entry keeps its two flags and its weights and offsets at 8 bits each, because a weight outside -128 to 127 can only be the default ``1 << denominator``, which the flag stands for. An implicit slice writes words 8 to 39 instead, two list words to one table word. Each entry then holds three differences, each the current POC minus a POC of the entry and saturated to 16 bits, and the entry's long-term flag. The read side unpacks an entry by the mode of its slice slot.

Each entry is stored as a 48-bit body (the weights and offsets, or the three differences) and two side bits (the flags, or the long-term flag). The bodies are one ``ntv_ram_1r1w`` of 128 x 192 bits (three ``fakeregfile_128x64``), and the side bits one of 128 x 8 bits in flops. A single-port table is not possible here, because a window of up to nine rows arrives in one beat and its weights are read on that beat, so reads can come in every cycle while a slice record is being written.

.. list-table::
   :header-rows: 1

   * - Difference
     - Entry POC
   * - ``distance``
     - chosen by the entry's parity: its own field's POC for a field, the smaller of its two POCs for a frame
   * - ``top_distance``
     - ``poc_top`` of the entry
   * - ``bottom_distance``
     - ``poc_bottom`` of the entry

The current POC is the field's own in a field picture and the smaller of the picture record's two POCs in a frame. A conforming stream keeps every POC difference within 16 bits (8.2.1).

For a bi-predicted partition of an implicit slice, d0 and d1 are the ``distance`` of its two entries. In a field macroblock of an MBAFF frame they are the ``top_distance`` or ``bottom_distance`` of the field that each index names, and tb is taken from the field of the macroblock's parity (8.4.2.3.1), so d0 for tb has the current field's POC minus the picture's current POC added. td needs no such term because it cancels.

#. tb = Clip3(-128, 127, d0) and td = Clip3(-128, 127, d0 - d1).
#. tx comes from a 128-entry table of (16384 + Abs(td) / 2) / Abs(td), which the package computes during elaboration, with the sign of td.
#. DistScaleFactor = Clip3(-1024, 1023, (tb * tx + 32) >> 6), the only multiply.
#. w1 = DistScaleFactor >> 2 and w0 = 64 - w1, or 32 and 32 when td is 0, when either entry is long-term, or when w1 is below -64 or above 128.

Window format
~~~~~~~~~~~~~

``ntv_refc`` sends, for each partition or sub-partition in decoding order, the list 0 luma window, the list 1 luma window, the list 0 chroma window and the list 1 chroma window, leaving out the lists that the partition does not use. A list 0 window of a block must come before its list 1 window. A direct 8x8 quadrant of a B slice with direct_8x8_inference_flag set comes as one 8x8 partition, and without the flag as four 4x4 partitions.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``block``, ``width4``, ``height4``
     - first 4x4 block (luma4x4BlkIdx) and partition size in 4-sample units minus 1, the same for the luma and the chroma window
   * - ``pred_flags``, ``ref_idx``
     - lists that the partition uses (bit 1 for list 1) and its reference index in each list, the same in all of its windows
   * - ``mv``
     - motion vector in quarter luma samples. The low two bits give the luma fraction and the low three bits the chroma fraction. The chroma window of a field that reads the other parity carries the vector with the field offset already added.
   * - ``row``
     - first window row of the beat: 0, 9 or 18. A beat carries nine rows.
   * - luma window
     - (W + 5) x (H + 5) samples, whose sample (2, 2) is the integer position of the partition's top left sample
   * - chroma window
     - (W / 2 + 1) x (H / 2 + 1) CbCr pairs, Cb in the even byte, whose pair (0, 0) is the integer chroma position of the partition's top left sample

Measured cycles
~~~~~~~~~~~~~~~

The ``test-inter`` testbench compares every row of the pred buffer with the reference model's interpolation and weighting functions, and abandons some macroblocks halfway by a flush. Slices of every kind are broadcast to random slice slots between macroblocks, with weights near 1 << logWD or anywhere in -128 to 127, offsets up to 127, entries without flags, long-term entries, equal POCs and POC distances up to 3,000, so that the implicit weights also fall back. Case 2 repeats case 0 in an MBAFF frame whose pairs are field or frame pairs at random, with up to 16 entries per list and field indices up to 31. It measures the cycles from the pulse to ready, with one window beat offered on every cycle (case 1) or on two thirds of the cycles (cases 0 and 2).

.. list-table::
   :header-rows: 1

   * - Macroblock
     - Cycles
   * - sixteen bi-predicted 4x4 partitions, explicit and implicit weights, beats on every cycle (case 1)
     - 83
   * - 16x16, 16x8, 8x16 and 8x8, mixed lists and weighting, idle beats (case 0)
     - 52 to 61 on average
   * - sixteen 4x4 partitions, mixed lists and weighting, idle beats (case 0)
     - 81 to 86 on average
   * - 16x16, 16x8, 8x16 and 8x8 in an MBAFF frame with field and frame pairs, idle beats (case 2)
     - 51 to 63 on average
   * - sixteen 4x4 partitions in an MBAFF frame with field and frame pairs, idle beats (case 2)
     - 78 to 86 on average

A 4x4 luma window has nine rows and fits one beat, so the bi-predicted 4x4 macroblock needs 64 beats. The weighting adds one cycle to the latency of a block and none to its rate.

Field macroblocks of MBAFF frames
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A macroblock is a field macroblock of an MBAFF frame when the picture record has ``mbaff`` set and a frame structure, its macroblock record has ``field`` set, and it is not concealed. Its parity is bit 0 of ``mb_y``. Its ``ref_idx`` names a field of entry ``ref_idx >> 1``, the one of the macroblock's parity for an even index and the other for an odd one (8.4.2.1). Explicit weights are those of entry ``ref_idx >> 1``, and implicit weights use the field POCs as given above. ``ntv_refc`` has already read the field and moved the chroma vector of a field of the other parity, so the windows and the interpolation are the same as for a frame macroblock. The pred buffer then holds the macroblock in field geometry, so buffer row r is row r of the macroblock's field, which is row 2r + parity of the pair.

Measured cycles
---------------

The unit testbenches count the cycles from the pulse that brings a stage its macroblock to its last output row (for ``ntv_dbf``, to its ready). The figures are from ``make test-itq test-intra test-dbf`` with the cases in each ``dv/<unit>/run.sh``.

.. list-table::
   :header-rows: 1

   * - Stage
     - Content
     - Mean
     - Maximum
   * - ``ntv_itq``
     - Mixed macroblocks
     - 58
     - 100
   * - ``ntv_itq``
     - 40 or more coefficient words (up to 48)
     - 85
     - 100
   * - ``ntv_intra``
     - Intra 4x4
     - 50
     - 50
   * - ``ntv_intra``
     - Intra 8x8
     - 40
     - 40
   * - ``ntv_intra``
     - Intra 16x16
     - 31
     - 31
   * - ``ntv_intra``
     - Inter, skip, I_PCM
     - 28
     - 28
   * - ``ntv_intra``
     - I_PCM with PCM words broadcast during the load (``intra_tight_*``, ``intra_wide_s14``)
     - 30
     - 38
   * - ``ntv_dbf``
     - Mixed macroblocks, memory always ready (``dbf_mixed_s4``)
     - 79
     - 89
   * - ``ntv_dbf``
     - Mixed macroblocks, memory ready 70% of cycles (``dbf_mixed_s1``)
     - 83
     - 100
   * - ``ntv_dbf``
     - MBAFF frames with field and frame pairs, memory always ready (``dbf_mbaff_s8``)
     - 77
     - 101
   * - ``ntv_dbf``
     - MBAFF frames with field and frame pairs, memory ready 70% of cycles (``dbf_mbaff_s7``)
     - 81
     - 123
   * - ``ntv_dbf``
     - MBAFF frames with every mix of decoded and concealed macroblocks in a pair, memory ready 70% of cycles (``dbf_mbaff_conceal_s14``)
     - 81
     - 114
   * - ``ntv_dbf``
     - The same, memory ready 40% of cycles (``dbf_mbaff_conceal_s15``)
     - 90
     - 166

The last macroblock of a picture also waits for the responses of its picture's writes before ``ntv_dbf`` raises its ready (139 to 200 cycles with the testbench's response delay of 2 to 40 cycles). The longest MBAFF macroblocks are the bottom macroblocks of the last pair of a row, which write the left pair, the pair above and their own pair.

Limits
------

* A pair whose top macroblock is a field macroblock and whose bottom macroblock is concealed (a slice that fails at its bottom macroblock) mixes both kinds. ``ntv_intra`` then gives the concealed bottom macroblock the last line of the field top macroblock as its line above, and keeps it in the odd lines of the pair for the neighbours that follow. ``ntv_dbf`` places the rows that ``ntv_intra`` hands over for the concealed bottom macroblock in the odd lines of the pair, as the bottom macroblock of a field pair (Pair kind), so every line of the pair is written once. The error map marks the bottom macroblock as concealed. The reference model places the concealed bottom macroblock in frame lines 16 to 31 and is not bit-exact with such a picture until it follows the pair kind.
* A field that never gets its second field is completed by ``ntv_dpb`` with a conceal run over the missing field (``dpb.rst``, Unpaired fields). Its macroblocks predict from the present field with a zero vector, so its luma lines repeat those of the present field and its chroma lines are interpolated with the offset of H.264 Table 8-10, and their error map rows are written as concealed.
* ``ntv_dbf`` takes the chroma QP table from ``ntv_itq_pkg``, so its file list needs ``rtl/itq/ntv_itq.f`` first, as ``rtl/ntv_top.f`` has it.
