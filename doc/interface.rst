Interface
=========

Ronda-LSU has one clock, ``clk_i``, and one asynchronous active-low reset, ``rst_ni``. Every input is captured in a register before any logic uses it, and every output comes straight from a register. Widths, structures and encodings are defined in ``rdl_pkg``. A packed structure is laid out with its first field in the most significant bits.

Reset
-----

While ``rst_ni`` is low, every valid and ready output is low. In the first cycle after ``rst_ni`` rises they stay low, because they come from registers that were reset. ``lsu_core_dispatch_ready_o`` stays low while the predictor table is cleared after reset, which takes 64 cycles, and rises in the 66th cycle after reset at the earliest. Inputs are ignored while ``rst_ni`` is low. The block has one reset domain, so there is no partial reset. A reset in mid-traffic discards every queued operation, every miss in flight and the contents of the store buffer. The cache state is reset to invalid, so the cache is empty after reset, and the L2 must treat every line of this core as absent.

After reset both queue pointers are zero and ``rdl_mdpctl`` selects conservative mode.

Core ports
----------

Dispatch
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_dispatch_valid_i[1:0]``
     - in
     - slot valid; slot 0 is older than slot 1, and slot 1 may be valid alone
   * - ``core_lsu_dispatch_op_i[1:0]``
     - in
     - ``dispatch_op_t``: ``rob_tag``, ``pc``, ``opcode``
   * - ``lsu_core_dispatch_ready_o``
     - out
     - both slots are accepted in this cycle
   * - ``lsu_core_lq_tail_o``
     - out
     - LQ allocation pointer
   * - ``lsu_core_sq_tail_o``
     - out
     - SQ allocation pointer

A dispatch transfer takes place in a cycle in which ready is high. Ready is high only when two more operations of any kind fit, so both slots are always accepted together. Ready is also low while the predictor table is being cleared (see ``rdl_mdpctl``) and while the predictor's queue of deferred reads is nearly full. The ``opcode`` field is ``mem_opcode_t``.

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - ``op``
     - LQ entry
     - SQ entry
     - This release
   * - ``MEM_LOAD``
     - yes
     - no
     - supported
   * - ``MEM_STORE``
     - no
     - yes
     - supported
   * - ``MEM_LR``, ``MEM_SC``, ``MEM_AMO``
     - yes
     - yes
     - address to the LQ entry, data (SC and AMO only) to the SQ entry
   * - ``MEM_FENCE``
     - yes
     - no
     - no operands
   * - ``MEM_SFENCE``
     - yes
     - yes
     - ``rs1`` as the address to the LQ entry (``base``, offset 0), ``rs2`` as data to the SQ entry

An operation that holds an LQ entry has its address issued to the LQ entry (``target`` is ``QUEUE_LQ``), and a store to its SQ entry. LR has no data operand. A FENCE carries its predecessor and successor sets in ``fence_pred`` and ``fence_succ`` (bit 0 W, bit 1 R, bit 2 O, bit 3 I), and FENCE.TSO is a FENCE with R and W in both sets and ``amo`` equal to 1 (``FENCE_MODE_TSO``). An SFENCE.VMA sets ``fence_pred`` bit 0 when its ``rs1`` is not ``x0`` and bit 1 when its ``rs2`` is not ``x0``. Its address and data operands are issued even when the register is ``x0``, with any value.

Entries are assigned in dispatch order and are consecutive. An LQ pointer (``lq_ptr_t``) is an index from 0 to 31 with a wrap bit above it. An SQ pointer (``sq_ptr_t``) is an index from 0 to 23 with a wrap bit. Each pointer advances by one per entry taken, and the wrap bit toggles when the index passes its last value. You must keep your own copy of both tails, because every later transfer names the operation by its pointer. After a flush the tails equal the flush pointers. The tail outputs show the LSU's own tails with a delay of two cycles, so they match your copies once dispatch has been idle for two cycles.

Operand issue
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_addr_valid_i[1:0]``
     - in
     - address slot valid
   * - ``core_lsu_addr_i[1:0]``
     - in
     - ``addr_issue_t``: ``target`` (``QUEUE_LQ`` or ``QUEUE_SQ``), ``index`` (the pointer), ``base``, ``offset`` (12-bit, sign-extended)
   * - ``core_lsu_data_valid_i``
     - in
     - store-data slot valid
   * - ``core_lsu_data_i``
     - in
     - ``data_issue_t``: ``index`` (SQ pointer), ``data`` (register value, the low bytes are stored)

The operand slots have no ready signal, because every operation already owns its entry. Each operand of an operation must be issued exactly once, no earlier than the cycle after the operation's dispatch transfer, in any order and in any slot. The address is ``base + offset`` on 64 bits.

Writeback
~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``lsu_core_wb_valid_o[1:0]``
     - out
     - writeback slot valid
   * - ``lsu_core_wb_o[1:0]``
     - out
     - ``writeback_t``: ``rob_tag``, ``exception``, ``cause``, ``data``

Every writeback must be accepted. A load writes back once, when it has its value, with ``data`` sign-extended or zero-extended from its size as RISC-V defines for ``rd``. A store writes back once, when its address has been translated without fault, with ``data`` zero. An exception carries the cause and the full 64-bit virtual address in ``data`` (``tval``). The two slots carry no order between them.

A load that hits in the L1, meets no older store with an unknown address and wins its data bank writes back exactly four cycles after the cycle of its operand-issue transfer.

Retire and load retire status
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_retire_valid_i[1:0]``
     - in
     - retire slot valid; slot 0 is older
   * - ``core_lsu_retire_i[1:0]``
     - in
     - ``retire_op_t``: ``lq_valid``, ``lq_index``, ``sq_valid``, ``sq_index``
   * - ``lsu_core_retire_status_o``
     - out
     - ``retire_status_t``: ``ready_index``, ``replay_valid``, ``replay_index``, ``replay_rob_tag``

Operations retire in program order, up to two per cycle. A retire names the LQ entry, the SQ entry, or both, that the operation holds. The rules for retiring are:

* A load can be retired after its writeback, while its LQ pointer is older than ``ready_index``. Every load entry older than ``ready_index`` may retire without a further check.
* A store can be retired after its writeback, and only if its data was issued at least one cycle earlier. A retired store is committed. It reaches the L1 later, exactly once and in program order.
* An operation that wrote back an exception is never retired. You take the trap and flush it.

Stores are checked against the performed loads in program order, ahead of their retire and independently of it. A store is checked once it holds its translated address and its data, no earlier than the second cycle after its address writeback, and up to two stores are checked per cycle. An SC or AMO is checked when it performs at the head of the store buffer, with the bytes it writes (none for a failed SC), and younger stores wait for that check. An LR is passed without a check. A store that faulted stops the checks until you flush it.

A load's status is final once every older store has been checked against it. A load that performed after every older store address was known (an ordered load) took its bytes from the right store or from memory, so its status is final as soon as it performs. ``ready_index`` only passes a load that has performed (or faulted), whose status is final, and that needs no replay. The check of a store shows at this port no later than the second cycle after the check, so a load that is not ordered can retire no earlier than the fourth cycle after the address writeback of its youngest older store. A retired store is moved to the store buffer only after its check.

When ``replay_valid`` is high, the load at ``replay_index`` must not retire. You flush from that load, inclusive, and dispatch it and everything younger again. A load replays when an older store, at its check, writes a byte that differs from the byte the load read, or when its line was evicted after it performed and it was not the oldest unretired load at that time. An eviction that arrives after a load became ready withdraws its readiness within two cycles. In conservative mode a load never reads a wrong value, because it performs only when every older store address is known, but it can still replay after an eviction.

Flush
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_flush_valid_i``
     - in
     - flush
   * - ``core_lsu_flush_i``
     - in
     - ``flush_t``: ``lq_index``, ``sq_index``

A flush names a point in program order by the first LQ entry and the first SQ entry at or after it, or by the tail when the queue holds no entry after that point. Every entry from those pointers to the tails is discarded. A flush must never discard a retired operation. Operations dispatched in the same cycle as the flush are younger than it and are kept, and take their entries from the flush pointers.

In the cycle after a flush, a writeback can still name a discarded operation, and ``ready_index`` can still show the state before the flush. You must ignore both. ``replay_valid`` is low in that cycle.

Translation context
~~~~~~~~~~~~~~~~~~~

``core_lsu_xlate_ctx_i`` (``xlate_ctx_t``) holds the effective privilege for data accesses, the satp mode and ASID, SUM and MXR. It may change only while no memory operation is in flight. In this release only Bare mode is built. In Bare mode an address with any of bits 63:40 set raises an access fault. Under Sv39 and Sv48 a non-canonical address raises a page fault, and translation itself is not built.

CSR access
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``core_lsu_csr_valid_i``
     - in
     - access valid, one per cycle at most
   * - ``core_lsu_csr_i``
     - in
     - ``csr_req_t``: ``write``, ``addr``, ``wdata``
   * - ``lsu_core_csr_valid_o``
     - out
     - response valid, two cycles after the access
   * - ``lsu_core_csr_o``
     - out
     - ``csr_resp_t``: ``error``, ``rdata`` (the value before a write)

The registers are listed below under Registers.

Page-table walker
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 10 55

   * - Signal
     - Dir
     - Meaning
   * - ``lsu_ptw_req_valid_o``, ``lsu_ptw_req_o``, ``ptw_lsu_req_ready_i``
     - out, out, in
     - ``walk_req_t``: ``vpn``, ``is_store``
   * - ``ptw_lsu_resp_valid_i``, ``ptw_lsu_resp_i``
     - in
     - ``walk_resp_t``: ``pte``, ``level``, ``page_fault``, ``access_fault``

The walker port is not active in this release. The request valid stays low and a response is ignored.

Cluster ports
-------------

The cluster side has four channels with valid and ready. A transfer takes place in a cycle in which both are high. A line travels as two beats of 256 bits, and beat 0 carries bytes 0 to 31 of the line.

.. list-table::
   :header-rows: 1
   :widths: 22 10 20 48

   * - Channel
     - Dir
     - Payload
     - Messages
   * - request
     - out
     - ``cluster_req_t``
     - ``REQ_GET_S``, ``REQ_GET_M``, ``REQ_PUT_M`` (two beats in consecutive transfers)
   * - response
     - in
     - ``cluster_resp_t``
     - ``RESP_GRANT_S``, ``RESP_GRANT_E``, ``RESP_GRANT_M`` (two beats each), ``RESP_GRANT_M_CLEAN`` and ``RESP_PUT_ACK`` (one transfer)
   * - snoop
     - in
     - ``cluster_snoop_t``
     - ``SNOOP_INV``, ``SNOOP_SHARED``
   * - snoop response
     - out
     - ``cluster_sresp_t``
     - ``SRESP_SNOOP_ACK``, ``SRESP_SNOOP_ACK_DATA`` (two beats), ``SRESP_GRANT_ACK``

``txn_id`` names the MSHR (0 to 7) for GetS, GetM, their grant and the GrantAck, and the victim entry (8 or 9) for PutM and its PutAck. ``REQ_GET_M`` with ``holds_shared`` set is an upgrade from S. The L2 may answer it with ``RESP_GRANT_M_CLEAN`` only when its directory still lists the requester as a sharer, and must send data otherwise. After writing a granted line into the cache, the LSU sends ``SRESP_GRANT_ACK`` with the same ``txn_id`` and the line address. The L2 must not snoop that line at anyone before the GrantAck has arrived. An MSHR can be given a new line, and send a new GetS or GetM with its ``txn_id``, while the GrantAck of its previous line still waits on the snoop response channel, so the L2 must match a GrantAck by its line address.

The LSU evicts S and E lines silently and M lines with PutM. It sends no GetS or GetM for a line whose PutM has not yet received its PutAck. The L2 must send a PutAck only after it has taken both beats of its PutM, because the LSU frees the victim entry on the PutAck. Responses are accepted in any order, and a grant never waits for a PutAck. In this release the snoop channel is not active: its ready stays low, so only one LSU may be attached to an L2.

Registers
---------

The LSU owns the CSRs below. An access to any other address answers with ``error`` set and changes nothing. The C header ``sw/include/rdl_csr.h`` gives the addresses and fields.

.. list-table::
   :header-rows: 1
   :widths: 14 18 14 54

   * - Address
     - Name
     - Reset
     - Fields
   * - ``0x7C0``
     - ``rdl_mdpctl``
     - 0
     - bits 1:0 predictor mode (0 conservative, 1 basic, 2 aggressive), a write of 3 leaves the mode unchanged. Bit 8 clears the predictor table: a write of 1 starts a sweep and bit 8 reads 1 while it runs
   * - ``0x7C1``
     - ``rdl_mdpmon``
     - ``0x0010_0040``
     - bits 15:0 port monitor window in cycles, bits 31:16 threshold in idle slots
   * - ``0x3A0``, ``0x3A2``
     - ``pmpcfg0``, ``pmpcfg2``
     - 0
     - PMP is not built in this release; reads return 0 and writes are ignored
   * - ``0x3B0`` to ``0x3BF``
     - ``pmpaddr0`` to ``pmpaddr15``
     - 0
     - as above

The predictor sweep takes 64 cycles. It runs from the first cycle after reset, and from the third cycle after the request cycle of a write that sets bit 8 (a write during a sweep starts it again). A read reports the sweep state of the cycle after its request. Write ``0x103`` to clear the table without changing the mode. Dispatch ready is low while the sweep runs, and the other ports keep working.

In basic and aggressive mode a load may perform before older store addresses are known, when its predicted color is no higher than the global color. Its writeback can then carry a stale value, which is corrected by a replay before the load retires.

Meeting on one address or resource
----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - load and older store to the same bytes
     - the load returns the store's bytes. It waits for the store's address, then for its data if the store covers the load, or until the store is written into the L1 if it covers the load only in part
   * - load and younger store to the same bytes
     - the load never sees the younger store
   * - two stores to the same bytes
     - they reach the L1 in program order, so the younger one's bytes remain
   * - two loads to one data bank in one cycle
     - the load in pipe 0 reads, the load in pipe 1 retries in a later cycle; both return correct data, and only latency differs
   * - a fill and a load to one set
     - the fill takes every bank for one cycle and the load retries; a load that missed the line before the fill's tag write merges into the same MSHR and replays
   * - a store buffer drain and a load to one line
     - the load takes the committed store's bytes from the store buffer until the cycle in which they are written into the L1, and from the L1 after it
   * - retire and flush in one cycle
     - the retire applies to the older operations and the flush to the younger ones
   * - two loads to the same address
     - they may perform in any order; both return the same value when no store intervenes in program order
   * - misses to the same line
     - they share one MSHR, so at most one request per line is outstanding
