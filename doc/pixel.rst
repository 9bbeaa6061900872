Pixel path
==========

The pixel path is the last three stages of the back end pipeline. ``ntv_itq`` turns the coefficients of a macroblock into a residual in step 3, ``ntv_intra`` predicts and reconstructs it in step 5, and ``ntv_dbf`` deblocks it and writes it into the DPB slot in step 6. Each stage finishes its macroblock between two sync pulses and hands its result to the next stage through the next stage's banked buffer on ``ntv_mbbuf_if``. The cycle rules of ``ntv_sync_if`` and ``ntv_recbc_if`` are those of the back end pipeline page, and this page only adds what the three stages decide for themselves.

Every stage lowers its ready on the pulse that brings it a valid macroblock and raises it again from a flop when the macroblock is done. Ready is gated with ``rst_n``, so it is low in every reset cycle, including the first one. On ``flush`` every stage drops its macroblock at once and issues no new write.

ntv_itq
-------

Coefficient words arrive while their macroblock is staged for step 0, three pulses before ``ntv_itq`` works on it. The words are kept, as broadcast, in a 256-word ring, and a word count per macroblock moves along with the steps. A word in the cycle of a pulse belongs to the next macroblock. The ring holds five macroblocks (the staged one and steps 0 to 3) of at most 51 words each.

On its pulse ``ntv_itq`` unpacks the words of its macroblock into a coefficient array, two words (sixteen pairs) per cycle, clearing the array first. The ring is split into an even and an odd bank for this. Pairs past ``coef_count`` are padding and are skipped. At the same time the seven scaling words of the macroblock's slice slot are read from a small RAM that keeps them for all eight slots. The chroma QP offsets of each slot are taken from word 0 of the slice record.

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycles
     - Work
   * - Load
     - max(words / 2, 7) + 2
     - Unpack pairs, read scaling words, derive QP'Y and QP'C (Table 8-15)
   * - DC
     - 3
     - Luma DC Hadamard for Intra 16x16, both 2x2 chroma DC transforms, with their scaling
   * - Transform
     - 24 to 30
     - 4x4 blocks at one per cycle in a 5-stage pipeline, 8x8 blocks at two rows and two columns per cycle
   * - Write
     - overlapped
     - A residual row is written as soon as every block that covers it has left the pipeline

The 4x4 pipeline takes luma blocks in raster stripes and then chroma in the order Cb, Cb, Cr, Cr per stripe, so rows become complete in order. The 8x8 engine runs its row pass into one half of a two-block transpose store while the column pass reads the other half, so the chroma blocks of an 8x8 macroblock go through the 4x4 pipeline at the same time. Every valid macroblock gets all 24 rows, written as zero where it has no coefficients.

Dequantized values and transform intermediates are 20 bits wide and the residual is the low 16 bits of the rounded result. A conforming stream stays inside 16 bits at every point (H.264, 8.5.12.1), so the extra bits only keep damaged content from wrapping early.

ntv_intra
---------

``ntv_intra`` owns two input buffers. The prediction from ``ntv_inter`` is written one step before it is used, so its buffer has two banks selected by the bank bit. The residual from ``ntv_itq`` is written two steps before it is used, so its buffer has three banks, rotated by a counter that advances on every pulse, and ``wr_bank`` of the residual port is not used. PCM words wait in a 128-word ring, counted per step like the coefficient words of ``ntv_itq``.

A macroblock goes through these phases. Loading runs from the pulse on, and every later phase waits only for the rows it needs:

#. Load. The 24 residual rows and 24 prediction rows are read, one row per cycle. Inter rows are reconstructed as they arrive, and PCM samples are placed directly. The top line buffer entries of this column and the next one are read first.
#. Intra 4x4. Blocks are taken in decoding order, two cycles each: one to gather the edge from the reconstructed blocks, the left column, the top line and the top-right entry, and one to predict, add the residual and clip.
#. Intra 8x8. Three cycles per block: gather, reference sample filtering (H.264, 8.3.2.2.1), and prediction with reconstruction.
#. Rows. Intra 16x16 luma and all intra chroma are predicted a row per cycle from DC and plane parameters computed in one setup cycle.
#. Write. Each reconstructed row goes to ``ntv_dbf`` as soon as it is final, in row order, overlapping the phases above. At the end the bottom row is written to the line buffer and the right column is kept for the next macroblock.

Neighbor availability follows the current slice. A neighbor is available when it is inside the picture and its address is not below ``first_mb`` of the current macroblock's slice, which is exact because slices arrive in address order. With ``constrained_intra`` set, an inter neighbor is not available. The line buffer keeps an intra flag for this. The corner sample of a macroblock is the last sample of the top entry that the previous macroblock read, so the line buffer can be updated in place.

The residual is saturated to 9 bits when it is loaded. The clipped sum with any 8-bit prediction is the same as with the full value. Monochrome pictures get 128 in every chroma sample. A spatially concealed macroblock arrives as an Intra 16x16 DC macroblock with DC chroma and no residual, and takes the normal path.

ntv_dbf
-------

``ntv_dbf`` filters one macroblock at a time in the order of H.264, 8.7: luma vertical edges left to right, luma horizontal edges top to bottom, then chroma. The working window holds the macroblock with four columns of its left neighbor and four rows of its top neighbor, so each edge reads and writes the window only. One edge segment of four lines goes through a three-stage pipeline per cycle (gather, filter, scatter). Segments are ordered so that a segment never reads samples that an earlier segment is still filtering.

Boundary strength is computed for all 32 luma segments in one cycle before filtering. The motion of each macroblock comes from ``ntv_mvp`` through an 8-entry queue, one entry per valid macroblock in pipeline order. References are compared by serial number. ``ntv_dbf`` keeps the serial numbers of both lists of every slice slot and converts the reference index of each 8x8 partition while the macroblock loads. Facts about the left and top neighbors (motion, serials, nonzero flags, intra, QP and the conceal flag) are kept with their samples.

An edge is not filtered when:

* the slice of the current macroblock has ``disable_deblocking`` 1,
* the slice has ``disable_deblocking`` 2 and the neighbor's address is below the slice's ``first_mb``,
* exactly one of the two macroblocks is concealed (``conceal`` set or error map ``EMAP_CONCEALED``), or
* it is an odd internal luma edge of a macroblock with the 8x8 transform.

The filter offsets and the chroma QP offsets come from the current macroblock's slice. I_PCM macroblocks filter with QP 0.

A macroblock loads its 24 reconstructed rows, one per cycle, together with its top line and the left columns kept from the previous macroblock. Filtering starts 15 cycles after the pulse, while the chroma rows are still loading, because a segment is only gathered two cycles after the last of its rows is read. An assertion in ``ntv_dbf_check`` holds this order.

The storage of ``ntv_dbf`` is:

.. list-table::
   :header-rows: 1

   * - Storage
     - Width x depth
     - Kind
     - Implementation
   * - Top line buffer (``u_line_ram``)
     - 2,452 x 256
     - ``ntv_ram_sp``
     - 10 ``fakeram7_256x256``
   * - Reference serials (``u_serial_ram``)
     - 32 x 256
     - ``ntv_ram_1r1w``
     - 2 ``fakeregfile_128x64``
   * - Reconstruction rows (``u_recon_ram``)
     - 128 x 64
     - ``ntv_ram_1r1w``
     - 2 ``fakeregfile_64x64``
   * - Motion queue
     - 1,253 x 8
     - flops
     - 8 registers

The line buffer has one port. It is read in the first load cycle of a macroblock and written in the two cycles after its write-back, so a read and a write never meet. The motion queue is eight entries deep, so it is kept in flops instead of 28 regfile macros.

Write-back
~~~~~~~~~~

A sample is written only when no later edge can change it. Filtering the left edge of a macroblock changes the three right columns of its left neighbor, and filtering its top edge changes the three bottom luma rows and the bottom chroma row of its top neighbor. A 64-byte block is therefore final or pending:

.. list-table::
   :header-rows: 1

   * - Layout
     - Final luma blocks (macroblock rows)
     - Pending luma blocks
     - Final chroma block
     - Pending chroma block
   * - Frame line order, and field pictures
     - 0-3, 4-7, 8-11
     - 12-15
     - 0-3
     - 4-7
   * - Parity split (frame picture, ``frame_mbs_only`` clear)
     - even 0-6, odd 1-7
     - even 8-14, odd 9-15
     - even rows
     - odd rows

Each macroblock writes, after its own filtering:

.. list-table::
   :header-rows: 1

   * - Blocks
     - Condition
   * - Pending blocks of the top neighbor
     - Not in the first row
   * - Final blocks of the left neighbor
     - Not in the first column
   * - Pending blocks of the left neighbor
     - Last row, otherwise they go into the line buffer
   * - Its own final blocks, and its pending blocks in the last row
     - Last column
   * - Error map chunk of 64 bytes, with a strobe per collected byte
     - The next error map byte falls in another chunk, or last macroblock of the picture

Every write is one 64-byte burst of two beats in the layout of the DPB slot. A field picture writes the lines of its own parity: field macroblock row ``y`` fills page row ``y``, in the block rows of its parity, and its error map byte is that of frame macroblock row 2y + parity, so the two fields of a frame fill the map once. The line buffer keeps, per macroblock column, the eight bottom luma rows and all chroma rows of the row above, after its right neighbor has filtered them, together with the neighbor facts. After the last macroblock of a picture ``ntv_dbf`` waits for every write response and raises ``ntv_picdone_if``. Its ``errmb`` counts the macroblocks of the picture whose error map byte is ``EMAP_CONCEALED``. After a flush it issues no new burst, waits for the responses of the bursts already issued and raises ``ntv_picdone_if`` with ``aborted`` set.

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
     - 48
     - 70
   * - ``ntv_itq``
     - 40 or more coefficient words (up to 48)
     - 61
     - 70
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
   * - ``ntv_dbf``
     - Mixed macroblocks, memory always ready (``dbf_mixed_s4``)
     - 78
     - 88
   * - ``ntv_dbf``
     - Mixed macroblocks, memory ready 70% of cycles (``dbf_mixed_s1``)
     - 83
     - 105

The last macroblock of a picture also waits for the responses of its picture's writes before ``ntv_dbf`` raises its ready (136 to 189 cycles with the testbench's response delay of 2 to 40 cycles).

Limits
------

* MBAFF is not built: ``ntv_intra`` has no field macroblock pairs and ``ntv_dbf`` has no mixed edges. The line buffers hold one macroblock row.
* A field that never gets its second field writes only the lines and error map rows of its own parity. The other parity keeps what the slot held before.
* ``ntv_dbf`` takes the chroma QP table from ``ntv_itq_pkg``, so its file list needs ``rtl/itq/ntv_itq.f`` first, as ``rtl/ntv_top.f`` has it.
