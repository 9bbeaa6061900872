Software and bus interface
==========================

Niteroi-VDEC is controlled through a command ring and a completion ring in system memory and a small AXI4-Lite register block. You write 64-byte commands into the command ring and move its tail register. The decoder fetches each command, checks it, and runs it. It reports every decoded picture that is ready for display with a PIC entry and every finished command with a DONE entry, both 32 bytes long, in the completion ring. All memory traffic, including the rings, bitstream reads and picture writes, uses one AXI4 master. The C header ``sw/ntv_regs.h`` carries the offsets, fields, entry layouts and codes of this document.

Ports
-----

The top level ``ntv_top`` has flat ports. Every signal is sampled on the rising edge of ``clk``.

.. list-table::
   :header-rows: 1
   :widths: 28 10 12 50

   * - Port
     - Direction
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - The one clock of the block, 320 MHz, shared by both AXI ports.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``
     - \-
     - addr 12, data 32
     - AXI4-Lite write channels of the register slave. ``awprot`` is ignored.
   * - ``s_axil_ar*``, ``s_axil_r*``
     - \-
     - addr 12, data 32
     - AXI4-Lite read channels. ``arprot`` is ignored.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - \-
     - id 4, addr 40, data 256
     - AXI4 write channels of the memory master.
   * - ``m_axi_ar*``, ``m_axi_r*``
     - \-
     - id 4, addr 40, data 256
     - AXI4 read channels of the memory master.
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high, registered.

Clock and reset
---------------

The block has one clock domain, so a reset always resets the whole block. While ``rst_n`` is low the register slave holds AWREADY, WREADY and ARREADY low, and the memory master holds ARVALID, AWVALID, WVALID, RREADY and BREADY low. Counting as edge 1 the first rising edge of ``clk`` that samples ``rst_n`` high, the readies are low at every edge up to edge 1, so a transfer completes at edge 2 at the earliest. A read taken at edge 2 returns STATUS.IDLE 1 and IRQ_STATUS 0. A register access that is offered before edge 2 waits for it.

Reset sets every register to the value in the register table, closes every context and forgets every job. Because the ring registers are cleared, you must program both rings again before you set CTRL.ENABLE. Reset does not touch memory.

You may assert ``rst_n`` only while STATUS.IDLE is set, or together with the reset of the interconnect and memory behind the master. A reset at any other time leaves transactions outstanding on the bus, and a response that arrives after the reset could be taken for a new request.

Registers
---------

Every register is 32 bits wide. A write applies only the bytes whose WSTRB bit is set. A write to a read-only register, or to a field that is read-only, is ignored and answered OKAY. An access to an offset that is not in the table is answered SLVERR, and a read of such an offset returns zero. The slave takes one write and one read at a time. It asserts AWREADY and WREADY together, in a cycle where both AWVALID and WVALID are high, and answers in the next cycle.

.. list-table::
   :header-rows: 1
   :widths: 9 16 9 14 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4E54_5644
     - Block identification ("NTVD").
   * - 0x004
     - VERSION
     - RO
     - 0x0001_0000
     - Major version in bits 31:16, minor in bits 15:0.
   * - 0x008
     - CTRL
     - RW
     - 0
     - Bit 0 ENABLE: fetch and run commands.
   * - 0x00C
     - STATUS
     - RO
     - 0x1
     - Bit 0 IDLE, bit 1 FATAL. IDLE reads 1 from edge 2 after reset (see Clock and reset).
   * - 0x010
     - CMD_BASE_LO
     - RW
     - 0
     - Bits 31:6 of the command ring address. Bits 5:0 read as zero.
   * - 0x014
     - CMD_BASE_HI
     - RW
     - 0
     - Bits 7:0 hold address bits 39:32. Bits 31:8 read as zero.
   * - 0x018
     - CMD_SIZE
     - RW
     - 0
     - Command ring size in entries, a power of two from 2 to 65,536.
   * - 0x01C
     - CMD_TAIL
     - RW
     - 0
     - Index of the entry software writes next.
   * - 0x020
     - CMD_HEAD
     - RO
     - 0
     - Index of the entry the decoder fetches next.
   * - 0x030
     - CPL_BASE_LO
     - RW
     - 0
     - Bits 31:6 of the completion ring address. Bits 5:0 read as zero.
   * - 0x034
     - CPL_BASE_HI
     - RW
     - 0
     - Bits 7:0 hold address bits 39:32.
   * - 0x038
     - CPL_SIZE
     - RW
     - 0
     - Completion ring size in entries, a power of two from 2 to 65,536.
   * - 0x03C
     - CPL_TAIL
     - RO
     - 0
     - Index of the entry the decoder makes visible next.
   * - 0x040
     - CPL_HEAD
     - RW
     - 0
     - Index of the entry software reads next.
   * - 0x050
     - IRQ_STATUS
     - W1C
     - 0
     - Bit 0 CPL, bit 1 FATAL, bit 2 IDLE. Writing 1 clears a bit.
   * - 0x054
     - IRQ_ENABLE
     - RW
     - 0
     - Same bits as IRQ_STATUS.
   * - 0x058
     - FATAL_INFO
     - RO
     - 0
     - Bits 3:0 CAUSE: 0 none, 1 command read error, 2 completion write error, 3 write outside the buffers.

The ring placement registers (CMD_BASE_LO, CMD_BASE_HI, CMD_SIZE, CPL_BASE_LO, CPL_BASE_HI, CPL_SIZE) can be written only while CTRL.ENABLE is 0 and STATUS.IDLE is 1. A write at any other time is ignored. A size that is not a power of two from 2 to 65,536 is ignored, and the register keeps its old value. A size write that is taken also sets both indices of that ring to 0 (CMD_HEAD and CMD_TAIL, or CPL_TAIL and CPL_HEAD). A write of CMD_TAIL or CPL_HEAD with a value not below the ring size is ignored. A ring whose size is 0, as after reset, is never used.

Rings
-----

Both rings are arrays of entries in memory at their base address, which must be 64-byte aligned. Indices count entries and wrap from size - 1 to 0. A ring is empty when its two indices are equal, and it is full when the producer index plus one equals the consumer index, so a ring of N entries holds at most N - 1.

.. list-table::
   :header-rows: 1

   * - Ring
     - Entry
     - Producer
     - Consumer
   * - Command
     - 64 bytes at base + index * 64
     - Software: writes the entry, then CMD_TAIL
     - Decoder: CMD_HEAD moves once the entry has been read from memory
   * - Completion
     - 32 bytes at base + index * 32
     - Decoder: CPL_TAIL moves once the entry's write has its response
     - Software: reads the entry, then writes CPL_HEAD

The decoder reads a command entry with one 64-byte burst and reads at most two entries ahead of the command it is checking. After CMD_HEAD has passed an entry, you may overwrite it. You must write the whole entry before you move CMD_TAIL past it, and you must never move CMD_TAIL onto CMD_HEAD.

The decoder writes each completion entry with one 64-byte burst whose strobes cover only the entry's own 32 bytes. An entry becomes visible, through CPL_TAIL and the CPL interrupt, only after the response to its own write, so its bytes are in memory when you see it. When the completion ring is full the decoder waits, and it never drops or overwrites an entry. While it waits, commands already running finish their work inside the decoder, but no further PIC or DONE entry is written, and once 16 commands are in flight no further command is started.

Command entries
---------------

.. list-table::
   :header-rows: 1
   :widths: 12 14 74

   * - Bytes
     - Field
     - Use
   * - 0
     - opcode
     - 1 OPEN, 2 DECODE, 3 FLUSH, 4 CLOSE.
   * - 1
     - ctx
     - Context number, 0 to 15.
   * - 2 to 3
     - reserved
     - Ignored.
   * - 4 to 7
     - tag
     - Any value. It is copied into the command's DONE entry and into the PIC entries of the pictures a DECODE carried.
   * - 8 to 15
     - addr0
     - OPEN: DPB base. DECODE: bitstream address.
   * - 16 to 23
     - addr1
     - OPEN: intermediate buffer base.
   * - 24 to 27
     - len0
     - OPEN: number of slots. DECODE: bitstream length in bytes.
   * - 28 to 31
     - len1
     - OPEN: slot size in bytes.
   * - 32 to 35
     - len2
     - OPEN: intermediate buffer length in bytes.
   * - 36 to 63
     - reserved
     - Ignored.

Multi-byte fields are little-endian. Addresses are 64-bit fields of which the decoder uses bits 39:0. Fields that a command does not use are ignored.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Command
     - Effect
     - Refused with BAD_COMMAND when
   * - OPEN
     - Registers the context's buffers. The context starts with no parameter sets and an empty DPB.
     - * the context is open, counting the commands before it in the ring
       * slots are outside 3 to 32
       * the slot size is 0 or not a multiple of 64
       * either base is not 64-byte aligned or has a bit above 39 set
       * the intermediate buffer is shorter than 0x5_0000 bytes or not a multiple of 64
       * the DPB (slots times slot size) or the intermediate buffer ends above 2^40
   * - DECODE
     - Decodes the whole access units in the buffer, an Annex B byte stream at any byte address and of any length. A length of 0 is allowed and does nothing.
     - * the context is not open
       * the address has a bit above 39 set
       * address plus length exceeds 2^40
   * - FLUSH
     - Outputs every picture still waiting, in POC order, and empties the DPB.
     - the context is not open.
   * - CLOSE
     - Discards the context's pictures without output and frees the context.
     - the context is not open.

An unknown opcode or a context number above 15 is always refused. A refused command does not reach the decoding pipeline. It still takes its place in the ring order, and its DONE carries the ctx byte and tag exactly as written.

Use a DPB base and a slot size that are multiples of 2,048, so that every page of a slot starts a DRAM page. The decoder requires only 64-byte alignment. The buffers of one context must not overlap each other, the rings or another context's buffers. The decoder does not check this, but its write guard keeps every write inside the buffers of the context that issued it. The slot size and slot count are checked against each SPS when the SPS is activated, as described under Statuses.

Completion entries
------------------

.. list-table::
   :header-rows: 1
   :widths: 12 14 37 37

   * - Bytes
     - Field
     - PIC
     - DONE
   * - 0
     - kind
     - 1
     - 2
   * - 1
     - ctx
     - Context
     - The command's ctx byte
   * - 2
     - code
     - Structure: 0 frame, 1 top field, 2 bottom field, 3 field pair, 4 MBAFF frame
     - Status (next table)
   * - 3
     - slot
     - DPB slot that holds the picture
     - 0
   * - 4 to 7
     - tag
     - Tag of the DECODE that carried the picture
     - The command's tag
   * - 8 to 11
     - word2
     - POC (signed)
     - Slices decoded
   * - 12 to 15
     - word3
     - Macroblocks not decoded from the stream (errmb)
     - Bad slices
   * - 16 to 31
     - reserved
     - 0
     - 0

The slices of a DONE count the slices of the command that the decoder decoded or rejected, and the bad slices count those of them that lost macroblocks: a slice header that cannot be parsed, a slice whose data ends in an error, a slice that repeats or overlaps an earlier slice of its picture, and a slice whose parameter sets the context cannot serve. A slice header that cannot be parsed counts in both, but not in the slice numbers of any picture, because the decoder cannot tell which picture it belonged to. The slices that follow it in its picture therefore keep consecutive numbers.

PIC entries of one context appear in output order. PIC entries of different contexts interleave in any order. Every command gets exactly one DONE, and DONE entries appear in command ring order. A PIC entry is written only after every write of its picture (pixels, error map, motion and descriptor) has its response, so you may read the slot as soon as the entry is visible. The decoder may reuse the slot for a later picture once the PIC entry is written and the picture is no longer used for reference. Among free slots it takes the one output longest ago, which gives the display the most time to read a slot.

A PIC entry with structure 1 or 2 names a field whose second field never arrived. Before the context's next picture or FLUSH, the decoder conceals the missing field from the present one, so the slot still holds a whole frame. Its error map marks the rows of the missing parity as concealed, errmb includes their macroblocks, and the command during which this happens ends CONCEALED.

Statuses
--------

.. list-table::
   :header-rows: 1
   :widths: 8 18 74

   * - Code
     - Status
     - When
   * - 0
     - OK
     - The command finished, every macroblock of its pictures was decoded from the stream, no slice of it was bad and no reference picture was substituted.
   * - 1
     - CONCEALED
     - Some macroblock was concealed, a reference picture was substituted (a frame_num gap, a missing reference, a bad MMCO), or a slice of the command was bad. A command whose slice lists hold a frame of a frame_num gap ends CONCEALED, whether or not the SPS allows gaps. A picture that follows a frame_num gap ends its command CONCEALED when the SPS does not allow gaps, even if no list of the command uses the gap frames, because a reference picture was lost. A parameter set with a field out of range is dropped, so its slices refer to an unknown parameter set and are bad slices (CONCEALED, not UNSUPPORTED).
   * - 2
     - BUS_ERROR
     - A transaction issued for this command was answered SLVERR or DECERR. The context is reset.
   * - 3
     - TIMEOUT
     - The back end gave up on a picture by itself: a stage held a macroblock whose inputs were all present for 65,536 cycles, or a ring record of the picture was of a kind the back end cannot parse. The picture is abandoned and the context is reset.
   * - 4
     - ABORTED
     - The command of a context that was reset had not finished when the reset completed.
   * - 5
     - UNSUPPORTED
     - The stream activated a parameter set that the decoder cannot serve: a tool outside Constrained Baseline, Main and High in 8-bit 4:2:0 or 4:0:0, more than one slice group, max_num_ref_frames + 2 above the slot count, or a picture that does not fit the slot size.
   * - 6
     - BAD_COMMAND
     - The command was refused (see Command entries).

A status reports the worst event of the command in the order BAD_COMMAND, BUS_ERROR, ABORTED, then the status of the decoding pipeline (TIMEOUT, UNSUPPORTED, CONCEALED, OK). The DONE of a command is written only after every memory transaction of the command has its response.

Interrupt
---------

IRQ_STATUS.CPL is set each time CPL_TAIL moves. IRQ_STATUS.FATAL is set when the fatal status is set. IRQ_STATUS.IDLE is set when STATUS.IDLE rises, and after reset it is set at edge 2 (see Clock and reset). A bit stays set until you write 1 to it, and an event in the same cycle as the clear wins. ``irq`` is a register that is high while any bit of IRQ_STATUS is set together with the same bit of IRQ_ENABLE. It rises in the same cycle as the status bit, and it follows a write of IRQ_ENABLE one cycle after the write takes effect.

To avoid missing an entry, clear IRQ_STATUS.CPL before you read CPL_TAIL, then process every entry up to the tail.

Enable, drain and idle
----------------------

While CTRL.ENABLE is 1 and there is no fatal error, the decoder fetches commands whenever CMD_TAIL differs from its fetch position. When you clear CTRL.ENABLE, the decoder stops fetching. A command read that it has already requested still completes, even when it has not yet been issued on the bus, so one more read of the command ring can follow your write to CTRL, and its entry counts as fetched. The same holds for a read requested before a fatal error. Commands already fetched are still run, every running command retires with its DONE, and then the decoder stops issuing AXI addresses. STATUS.IDLE is set once that point is reached and no AXI transaction is outstanding. Setting CTRL.ENABLE again resumes fetching from CMD_HEAD.

The commands that run after you clear CTRL.ENABLE are exactly those before CMD_HEAD that have not yet retired. Their number is bounded: at most 19 commands are fetched and not retired at any time, that is 16 in the job table, one being checked by the dispatcher and two read entries waiting for it. The drain therefore ends after at most 19 DONE entries, and it does not stop at a picture boundary inside a DECODE.

STATUS.IDLE is the condition for a reset and for changing the ring placement registers.

Fatal errors
------------

The following events are fatal:

.. list-table::
   :header-rows: 1
   :widths: 10 35 55

   * - Cause
     - Event
     - Notes
   * - 1
     - SLVERR or DECERR on a command entry read
     - CMD_HEAD stays on the failing entry.
   * - 2
     - SLVERR or DECERR on a completion entry write
     - CPL_TAIL stays on the failing entry, and no later entry becomes visible.
   * - 3
     - A write outside the buffers of its context
     - The write is not issued on the bus.

On a fatal error STATUS.FATAL, FATAL_INFO.CAUSE (the first cause only) and IRQ_STATUS.FATAL are set. The decoder stops fetching and starting commands and stops writing completion entries. Commands already running finish inside the decoder, and their PIC entries are taken and discarded. Once every running command has finished, the decoder stops issuing AXI addresses and STATUS.IDLE is set when nothing is outstanding. Only a reset clears the fatal state.

Bus errors and the context reset
--------------------------------

An SLVERR or DECERR on any other transaction (bitstream read, parameter set access, ring records, reference reads, picture writes) ends the command that issued it with BUS_ERROR and resets its context. A TIMEOUT resets the context in the same way. Other contexts continue throughout.

When the back end gives up on a picture by itself, the command that carried the picture ends TIMEOUT once the front end has finished it. Whatever abandons a picture (the back end itself, an error response to one of its ring records, or a context reset), no PIC entry of the context is written from that moment until the fence has cleared the context, so neither the abandoned picture nor a picture predicted from it is ever output. PIC entries of the context that were already waiting are discarded. Later commands of the context that have already started end ABORTED at the fence. A picture that has not started when its context is reset is dropped without any effect on other contexts.

The context reset is a fence. The decoder stops taking new work for the context: commands of the context wait in ring order, and commands behind them wait too. Every unit drops the context's queued and running work without further writes, and the decoder waits until every transaction of the context has its response. An error response to one of those transactions, the last one included, belongs to the same fence and resets the context no second time. Then every command of the context that has not finished ends ABORTED, except the command that failed, which ends BUS_ERROR or TIMEOUT. The context stays open with the buffers given at OPEN, but it has no parameter sets, no pictures and no pending PIC entries, so the next DECODE must start with parameter sets and an IDR picture. The next command of the context starts only after the fence. A PIC entry that was already offered to the completion writer when the fence began is still written.

A write that the write guard drops is answered inside the decoder with an error, so the unit that issued it does not wait for ever, and the fatal status is set.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Outcome
   * - Two commands for one context
     - They run in ring order. The second may start before the first has finished, and their DONE entries appear in ring order.
   * - Commands for different contexts
     - They start in ring order and decode concurrently. DONE entries still appear in ring order, so a long command delays the DONE entries behind it. PIC entries of different contexts interleave in any order.
   * - OPEN after a CLOSE of the same context
     - The OPEN waits until the CLOSE has retired, then registers the new buffers.
   * - OPEN of an open context, or DECODE, FLUSH or CLOSE of a closed one
     - BAD_COMMAND. A CLOSE earlier in the ring counts as closed, even before it has run.
   * - FLUSH with pictures waiting for output
     - Their PIC entries are written in POC order, and the FLUSH's DONE follows the last of them.
   * - CLOSE behind a running DECODE
     - The DECODE finishes, and its pictures that are ready by the bumping process are output. The CLOSE then discards the remaining pictures without PIC entries. The buffers stay registered, and writes into them stay legal, until the CLOSE's DONE.
   * - Full completion ring
     - The decoder waits without dropping entries. No further command starts once 16 commands are in flight.
   * - SLVERR or DECERR during a command
     - BUS_ERROR and a context reset (see above). Commands of other contexts are not affected.
   * - Error on the command ring or the completion ring, or a write outside the buffers
     - Fatal error.
   * - Two commands with the same tag
     - Allowed. The decoder does not interpret tags.
   * - CMD_TAIL written while commands are being fetched
     - Allowed. The decoder fetches up to the latest tail.
   * - Ring placement written while enabled or not idle
     - Ignored.
   * - IRQ_STATUS cleared in the cycle of a new event
     - The bit stays set.
   * - Bitstream buffer changed before the DECODE's DONE
     - Undefined pictures. The bitstream may be read at any time until the DONE.
   * - ``rst_n`` asserted while not idle without the interconnect reset
     - Not allowed.

Memory port
-----------

Every AXI transaction is one 64-byte aligned burst of two 32-byte beats (LEN 1, SIZE 5, INCR, CACHE 0011, PROT 000). Each internal client has its own ID, so the interconnect must return the responses of one ID in order. Responses of different IDs may come in any order, and read data of different IDs may interleave.

.. list-table::
   :header-rows: 1

   * - ID
     - Read client
     - Write client
   * - 0
     - Command fetch
     - Completion entries
   * - 1
     - Bitstream DMA
     - Parameter set store
   * - 2
     - Parameter set store
     - Syntax ring records
   * - 3
     - Syntax ring records
     - Co-located motion
   * - 4
     - Co-located motion
     - Pixels and error map
   * - 5
     - Reference pixels
     - Picture descriptors

The bitstream DMA reads the whole 64-byte bursts that cover a DECODE's buffer, so up to 63 bytes before and after the buffer are read and must be readable memory.

Up to 64 reads and 32 writes are outstanding. RREADY and BREADY are high whenever the block is out of reset, because a read is issued only when its client has room for the data. Write data follows the order of the write addresses, with no interleaving, and WVALID for a burst is raised only after its AW handshake.

Arbitration is round robin, with a larger share for the reference pixel reads, which may take two grants in a row between grants to the other read clients. A waiting read client is granted after at most 14 grants to other clients, and a waiting write client after at most 5.

Every write is checked before it is issued. Completion entries must fall inside the completion ring, parameter set and ring writes inside the intermediate buffer of their context, and pixel, motion and descriptor writes inside the DPB of their context (DPB base up to DPB base + slots * slot size). The context must be open.

Memory layout
-------------

Intermediate buffer
~~~~~~~~~~~~~~~~~~~

Each context's intermediate buffer holds its parameter set store and the syntax ring that joins the two halves of the decoder. Its contents are private to the decoder, and you should not rely on their format.

.. list-table::
   :header-rows: 1

   * - Offset
     - Size
     - Contents
   * - 0x0_0000
     - 32 x 2,048 bytes
     - SPS records, id * 2,048
   * - 0x1_0000
     - 256 x 512 bytes
     - PPS records, id * 512
   * - 0x3_0000
     - 64 KB
     - Context header
   * - 0x4_0000
     - length - 0x4_0000, at least 64 KB
     - Syntax ring of 32-byte records

A larger ring lets the front end run further ahead of the back end. One picture of records needs about 16 bytes per macroblock at low rates and up to about 1.7 KB per macroblock at the highest. The front end waits when the ring is full, so a small ring costs speed but never correctness.

DPB slot
~~~~~~~~

Slot n of a context starts at DPB base + n * slot size. A slot holds one frame, or one pair of fields, in pages of 2,048 bytes. Each page covers a 32 x 32 luma area (two macroblocks wide and two high) and its chroma. Pages are in raster order of these areas, with ceil(width_mbs / 2) pages per row and ceil(height_mbs / 2) rows, where height_mbs is the frame height in macroblocks.

.. list-table::
   :header-rows: 1

   * - Page bytes
     - Contents
   * - 0 to 1,023
     - Luma, 16 blocks of 64 bytes
   * - 1,024 to 1,535
     - Interleaved CbCr (Cb in even bytes), 8 blocks of 64 bytes
   * - 1,536 to 2,047
     - Co-located motion of the page's four macroblocks, 128 bytes each at index (mb_y & 1) * 2 + (mb_x & 1). In a slot written as two fields, the page holds the field macroblocks of field row mb_y, at index 2 for the bottom field and 0 for the top field, plus (mb_x & 1). The format is private to the decoder.

A 64-byte block holds 16 luma samples by 4 lines, or 8 CbCr pairs by 4 lines. For a luma sample at x (0 to 31) and line y (0 to 31) within the page, and a chroma pair at x (0 to 15) and line y (0 to 15):

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Term
     - Luma
     - Chroma
   * - Blocks per row, rows
     - 2, 8
     - 2, 4
   * - Block
     - block_row * 2 + (x >> 4)
     - block_row * 2 + (x >> 3)
   * - Byte in page
     - block * 64 + line * 16 + (x & 15)
     - 1,024 + block * 64 + line * 16 + (x & 7) * 2, plus 1 for Cr
   * - block_row, line when frame_mbs_only_flag is 1
     - y >> 2, y & 3
     - y >> 2, y & 3
   * - block_row, line otherwise
     - (y & 1) * 4 + (y >> 3), (y >> 1) & 3
     - (y & 1) * 2 + (y >> 3), (y >> 1) & 3

With frame_mbs_only_flag set, a block holds four consecutive frame lines. Otherwise a block holds four lines of one field, and the top field fills the first half of the block rows. Monochrome pictures leave the chroma bytes unwritten.

The error map follows the pages at offset pages * 2,048: one byte per macroblock in raster order of the frame, with the values below. The 64-byte picture descriptor follows at the next 64-byte boundary after the error map. The slot size must cover the descriptor. In a field pair, field macroblock row y of the top field takes map row 2y and that of the bottom field row 2y + 1, so the two fields fill the map once. The errmb count of a PIC entry and of the descriptor counts only concealed macroblocks (value 1), because the other values mark macroblocks that were decoded from the stream.

.. list-table::
   :header-rows: 1

   * - Error map value
     - Meaning
   * - 0
     - Decoded from the stream
   * - 1
     - Concealed
   * - 2
     - Decoded with a substituted reference
   * - 3
     - Predicted from a picture that had errors

A gap frame of a frame_num gap takes the POC of the picture it points at, and the order of two list entries with equal POC is not given at the ports. A macroblock that predicts from a picture that a gap frame also points at may therefore be mapped 2.

.. list-table::
   :header-rows: 1

   * - Descriptor bytes
     - Field
   * - 0 to 7
     - Reserved
   * - 8 to 9
     - Decode serial number
   * - 10
     - Structure (as in the PIC entry)
   * - 11
     - Chroma format: 0 monochrome, 1 4:2:0
   * - 12 to 13, 14 to 15
     - Width and height in luma samples (before cropping)
   * - 16 to 23
     - Crop left, right, top, bottom in luma samples, 2 bytes each
   * - 24 to 27
     - POC (signed)
   * - 28 to 31
     - Macroblocks not decoded from the stream (errmb)
   * - 32 to 63
     - Reserved
