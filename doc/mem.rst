Memory port
===========

``ntv_mem`` is the one AXI4 master. It serves six read and six write clients, each with its own AXI ID, and records the context and job of every transaction so that errors and outstanding work can be attributed. The burst form, IDs, limits and write guard seen on the bus are specified in the interface document.

A client keeps a request offered, with the same address, until it is taken. A cleared enable, the fatal status, a flush or a context fence never withdraws it. The bound assertions ``a_rd_req_stable`` and ``a_wr_req_stable`` of ``ntv_mem_check`` hold every client to this rule.

Read path
---------

``ntv_mem_rd`` registers its grant. Each cycle it picks the next client from the requests that are still waiting, and in the following cycle the granted client's request is taken if the two-entry address queue in front of AR has room, fewer than 64 reads are outstanding and ``memstat.hold`` is low. The grant is a six-way pick with no dependence on the outstanding table, so the request-to-ready path stays short. ``ntv_refc`` may take up to two grants in a row while other clients wait, which gives it two grants in three under full load.

Read data is registered once and routed by RID. Every client has a 64-entry queue of the context and job of its outstanding reads, popped on RLAST, so error attribution needs no search. A client raises a request only when it has room for both beats, so RREADY is high outside reset.

Write path
----------

``ntv_mem_wr`` grants one client for a whole burst and takes its two beats into a four-beat data store. The next grant is chosen on the last beat, so back-to-back bursts from different clients cost no idle cycle. The address goes through three registered guard stages:

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - Latch address, context, job and client, and the context's entry of the context table.
   * - 2
     - Select the region of the client (completion ring, intermediate buffer or DPB) and form its size, which for the DPB is one 6 x 32-bit product.
   * - 3
     - Compare: the context is open and the whole 64-byte burst lies inside the region.

A burst that passes is issued on AW, and its data follows on W in AW order. A burst that fails is never issued. It waits until its client has no write outstanding, so that the client sees responses in request order, then the client gets a response with ``rsp_err`` set, its data is dropped from the store, ``guard_fault`` pulses and the bound assertion ``a_write_guard`` fires.

Status
------

``ntv_mem_stat`` counts outstanding transactions per job and per context from the cycle after a request (for a write, its first beat) is taken through the cycle in which its client gets the last response. For a write that the guard drops, that is the cycle after ``guard_fault`` pulses. Command fetch and completion writes count only towards ``idle``. Error responses set a pending bit per job, and one pending job (host errors first) is reported on ``memstat.err_valid`` per cycle. Several errors of one job before its report give one report, which is all the host needs to end the job with BUS_ERROR.

``ctx_busy`` of a context and ``job_busy`` of a job are also high in every cycle that follows a cycle in which a client offers a request of that context or job. Command fetch and completion writes are not counted here either. A request that waits for the port, because another client holds the write port, the address queue or the beat store is full, or 64 reads are outstanding, therefore keeps its context and job busy from its second cycle on, and the count takes over in the cycle after it is taken. A context fence and the retire of a job thus also wait for requests that have not reached the bus. The offers are decoded in ``ntv_mem`` and registered in ``ntv_mem_stat``, so the client request path ends at a register and the path from ``ctx_busy`` and ``job_busy`` into ``ntv_host`` keeps its depth. No combinational loop can form through a client whose request depends on the busy flags or on the fence. A request is not covered in the first cycle in which it is offered, so a unit must not raise a request of a context in the cycle in which the fence of that context completes. The bound assertions ``a_rd_offer_busy`` and ``a_wr_offer_busy`` check the coverage for every counted client, and ``a_fence_no_request`` of ``ntv_top_check`` checks that no request of a fenced job is offered from the cycle in which its fence completes until the job number is allocated again.

``memstat.hold`` stops new requests, and ``ntv_host`` sets it one cycle after it has drained. With the enable cleared, a drain needs an empty job table, so no retire is left to wait, and hold falls again when you set the enable. After a fatal error, a drain needs every job in the table to be finished with ``job_busy`` low, so a waiting request of a job in the table is taken before hold rises, and retire has stopped anyway. A request that hold blocks therefore belongs to a job that has already finished or retired. It keeps the fence of its context open until you set the enable again, or after a fatal error until reset, when nothing is dispatched and nothing waits for the fence. ``idle`` counts transactions only, so such a request does not keep it low.

``job_busy`` of a job and ``ctx_busy`` of its context stay high while an error of the job has not yet been reported, and during its report cycle. The host therefore cannot retire a job before it has seen its error, and a context fence that waits for ``ctx_busy`` to fall has already taken the report of every transaction it waited for. The bound assertion ``a_ctx_report_busy`` checks that ``ctx_busy`` of the context is high in the cycle before each report.
