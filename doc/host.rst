Host interface unit
===================

``ntv_host`` holds the register block, fetches and checks commands, keeps the context table, streams DECODE buffers to ``ntv_nal``, retires commands in ring order and writes the completion ring. The software-visible behaviour is specified in the interface document. This page describes the structure behind it.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Module
     - Function
   * - ``ntv_host_regs``
     - AXI4-Lite slave, registers, interrupt status and ``irq``, fatal status.
   * - ``ntv_host_fetch``
     - Reads command entries (client ``RD_HOST_CMD``), at most two ahead, into a two-entry store. A read it has offered stays offered until ``ntv_mem`` takes it, also after the enable is cleared or the fatal status is set, and its entry then counts as fetched. Moves CMD_HEAD when an entry has arrived without error.
   * - ``ntv_host_disp``
     - Checks each entry in three cycles (latch, DPB size product, decision), allocates the next job number, keeps the open state as seen in ring order and the context table broadcast on ``ntv_ctxtab_if``, and hands good commands to the stream engine.
   * - ``ntv_host_stream``
     - Sends the job beat, which carries the DECODE's bitstream address for the slice header lookahead of ``ntv_nal``, then the DECODE's bytes. It reads 64-byte bursts (client ``RD_HOST_DMA``) into a 16-beat prefetch store (4,096 bits of flops), drops the beats outside the buffer and realigns the rest to byte 0 with a byte shifter.
   * - ``ntv_host_retire``
     - Job table of 16 entries indexed by job number, in-order retire, context reset fence.
   * - ``ntv_host_cpl``
     - Writes PIC and DONE entries (client ``WR_HOST_CPL``), up to four in flight, and moves CPL_TAIL on each good response.

Jobs
----

Job numbers are handed out in ring order and wrap at 16, so the job table is a circular queue and the oldest job is always the next to retire. A refused command takes a job number too, already finished with BAD_COMMAND, so it retires in its place without reaching ``ntv_nal``. The job number of a command is therefore its position among all commands fetched since reset, OPEN, FLUSH, CLOSE and refused commands included, modulo 16. The picture records in the syntax ring carry this number. A job retires when ``ntv_dpb`` has reported it on ``ntv_cmpl_if`` (or the fence has ended it), ``memstat.job_busy`` for its number is clear and the completion writer takes its DONE. A job number is therefore reused only after every transaction that carried it has its response.

An OPEN waits in the dispatcher until no job of its context is in the table. This keeps the context table entry unchanged while earlier jobs of the context, in particular a CLOSE, still write into the old buffers. A CLOSE clears the open flag of the context table entry when it retires, so the write guard accepts writes of the CLOSE itself and of the jobs before it.

Completion order
----------------

PIC and DONE entries share one queue into the completion writer. When both wait in the same cycle the PIC entry goes first, because ``ntv_dpb`` reports a FLUSH only after it has handed over the FLUSH's last PIC entry. The writer uses one AXI ID, so responses return in order and CPL_TAIL simply counts good responses. ``cmpl.pic_done`` pulses with the response of each PIC entry. After a fatal error the writer stops, and PIC entries are taken and dropped with an immediate ``pic_done`` so that the front end can finish its jobs and the block can drain.

Context reset fence
-------------------

An error response on a job (``memstat.err_valid`` without ``err_host``) marks the job BUS_ERROR and queues its context for a fence. A TIMEOUT result from ``ntv_dpb`` does the same. One fence runs at a time. ``ctxrst.req`` is held with ``ctxrst.ctx`` until ``nal_done``, ``dpb_done``, ``mbsyn_done`` and ``be_done`` are all high, ``memstat.ctx_busy`` for the context is clear and the stream engine is not sending a job of the context. The dispatcher does not start a command of a queued or fenced context. When the fence completes, every job of the context that ``ntv_dpb`` has not reported ends ABORTED (BUS_ERROR for the failing job) and the request drops for at least one cycle. Units must keep accepting stream beats of a fenced context while they drop them, because the DECODE that failed may still be streaming.

``ntv_mem`` sends the error report of a response one or two cycles after it counts the response down, and ``ctx_busy`` stays high until the reports of the context have been sent. Every report of a transaction that the fence waited for therefore reaches the job table while the fence is active. It marks its job BUS_ERROR and does not queue the context again, so an error on the last outstanding read or write of the context cannot start a second fence. A result of a job of the context that ``ntv_dpb`` presents during the fence is taken, and it ends the job with its own status unless the fence has already ended it. ``ntv_dpb`` presents no result of a job of the context after the fence. A command of the context that was fetched during the fence starts after it and runs normally.

The checker keeps a flag per job number, set at fence completion for every job of the context in the table and cleared when the number is allocated again. ``a_fence_final`` fails if an error report or a TIMEOUT result names a flagged job, and ``a_fence_no_late_work`` fails if any result, job beat or bitstream read of a flagged job is offered. ``a_fence_no_dispatch`` checks that no command of a queued or fenced context is allocated, ``a_fence_stream_drained`` that a fence completes with no bitstream read of its context offered, and ``a_fence_pic_offered`` that after the first cycle of a fence a PIC entry of its context is offered only if it was already offered in the cycle before.

The stream engine does not look at the fence. A DECODE of the context that it had started before the fence is read to the end of its buffer, and the fence waits for it, so the fence of a large DECODE lasts as long as reading the rest of its buffer.

Drain
-----

``memstat.hold`` is raised one cycle after the block has drained. With the enable cleared, drained means no command read offered or outstanding, no entry waiting in the store, the dispatcher empty, the stream engine idle, the job table empty and no completion write outstanding. After a fatal error it means every job in the table has finished with no traffic left, no command read offered or outstanding, the stream engine idle and no completion write outstanding. STATUS.IDLE is ``hold`` together with ``memstat.idle``.

Testbench
---------

``make test-host`` runs ``dv/host/tb_host.sv`` with one seed per case, and ``make test-host-long`` runs ten seeds. The testbench joins ``ntv_host`` to ``ntv_mem``, the AXI4 memory model and the AXI4-Lite host model. A stand-in front end checks every job beat and stream byte against the command ring and memory, answers with PIC entries and job results after a random delay, drops the results of a context under a fence and acknowledges the fence after 20 cycles. A stand-in back end issues reference reads (client ``RD_REFC``) and pixel writes (client ``WR_DBF_PIXEL``) for one job. Every case also checks that the DONE entries arrive once each, in ring order and with the expected status, and that the PIC entries arrive in the order the front end gave them.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - What it runs
   * - ``regs``
     - Register reset values, strobes, read-only and unmapped registers, the interrupt, and a read offered in the first cycle after reset.
   * - ``basic``
     - Four contexts with 60 random DECODE and FLUSH commands, then CLOSE.
   * - ``bad``
     - A refused command for each field rule, between good commands. Only the good ones reach the front end.
   * - ``small_rings``
     - Two-entry rings, context 15 and a tag of 0xFFFFFFFF.
   * - ``cpl_full``
     - A four-entry completion ring that is read slowly. The writer stalls and drops nothing.
   * - ``bus_error``
     - A DECERR on the bitstream of one DECODE. It ends BUS_ERROR, the earlier DECODE of the context that has not finished ends ABORTED, the DECODE behind it runs after the fence and ends OK, the context is fenced once and the other context is not affected.
   * - ``bus_error_late``
     - An error on the last bitstream burst of a DECODE whose result comes at once, six times. Each DECODE ends BUS_ERROR with its own fence.
   * - ``bus_error_last_read``
     - Every reference read of a DECODE of context 1 is answered SLVERR, and the last one arrives more than 250 cycles after the fence has begun. A DECODE of context 1 written during the fence must end OK with one PIC entry, and the context must be fenced exactly once.
   * - ``bus_error_last_write``
     - The same with pixel writes answered SLVERR.
   * - ``fatal_guard``
     - A pixel write outside every DPB is dropped, gets an error response and makes the block fatal.
   * - ``fatal_cmd``
     - A read error on a command entry, with a good entry queued behind it. CMD_HEAD stays on the failing entry.
   * - ``fatal_cpl``
     - A write error on a completion entry.
   * - ``drain``
     - The enable is cleared in mid-traffic, the block drains and resumes, then it is reset alone after a drain and takes new commands.
   * - ``reset_mid``
     - A reset together with the memory model in mid-traffic, then new commands.
   * - ``regs_locked``
     - Ring placement writes while enabled, and illegal sizes and indices.
   * - ``enable_wait``
     - The enable is cleared 0 to 130 cycles after CMD_TAIL moves past four DECODE commands. Each drain retires exactly the commands before CMD_HEAD.
   * - ``fatal_wait``
     - The fatal status is set 0 to 130 cycles after CMD_TAIL moves past four commands. Every run reaches the fatal idle state.
