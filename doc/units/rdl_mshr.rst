rdl_mshr
========

``rdl_mshr`` tracks the misses of the L1 data cache with eight MSHRs, a one-line fill buffer and two victim entries for dirty lines on their way to the L2. For each miss it chooses and evicts a victim way, asks the L2 for the line, writes the granted line into the cache and acknowledges the grant. A load or drain that misses on a line already being fetched merges into its MSHR. The cluster messages pass through ``rdl_coh``.

Allocation and merging are built in ``rdl_mshr_alloc``, the victim query and line operation register in ``rdl_mshr_line``, the fill buffer in ``rdl_mshr_fill`` and the victim entries in ``rdl_mshr_victim``, with the types in ``rdl_mshr_pkg``. ``rdl_mshr`` keeps the MSHR entries, the eviction history and the message selects, and reads the other modules through nets named after their registers (``victim_phase_q``, ``fill_state_q``, ``line_op_q`` and so on), so that the checker and the proof read them by those names.

.. list-table:: MSHR entry
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - ``phase_q``
     - 3
     - phase, below (reset)
   * - ``settle_q``
     - 2
     - cycles since the fill's done pulse, saturating at 2 (reset)
   * - ``ack_pending_q``
     - 1
     - the GrantAck is still to be sent (reset)
   * - ``line_addr``
     - 34
     - PA[39:6]
   * - ``want_m``
     - 1
     - the first requester needs M, so GetM is sent
   * - ``holds_shared``
     - 1
     - upgrade of a line held in S
   * - ``way_q``
     - 3
     - the shared way of an upgrade, else the evicted way the fill will use

A victim entry holds ``victim_phase_q`` (``VICTIM_FREE``, ``VICTIM_READ``, ``VICTIM_PUT`` or ``VICTIM_ACK``, reset), the set written when the eviction is taken, and the tag and 512 data bits from the eviction response. Data fields have no reset, because the phase tells when they are valid.

Life of a miss
--------------

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Phase
     - Waits for
     - Then
   * - ``MSHR_IDLE``
     - a request for a line no MSHR holds
     - ``MSHR_GET`` for an upgrade, else ``MSHR_VICTIM``
   * - ``MSHR_VICTIM``
     - its ``LINE_EVICT`` to be taken
     - ``MSHR_GET``, with the evicted way reserved
   * - ``MSHR_GET``
     - its GetS or GetM to be taken
     - ``MSHR_GRANT``
   * - ``MSHR_GRANT``
     - a data grant in the fill buffer and its ``LINE_FILL`` taken, or ``RESP_GRANT_M_CLEAN``
     - ``MSHR_WRITE`` or ``MSHR_UPGRADE``
   * - ``MSHR_UPGRADE``
     - its ``LINE_UPGRADE`` to be taken
     - ``MSHR_WRITE``
   * - ``MSHR_WRITE``
     - ``dc_mshr_line_done_i``
     - ``MSHR_SETTLE`` with the GrantAck pending
   * - ``MSHR_SETTLE``
     - two cycles after the done pulse and the GrantAck handshake
     - ``MSHR_IDLE``

Requests and merging
--------------------

Each of the three pipes can send a miss in DATA (``mshr_req_t``), answered in the same cycle by an 8-entry line compare, a compare of the three request lines with each other and a pick of the two lowest free entries. For each pipe, in order:

#. a busy MSHR holding the line accepts the request with its id,
#. an MSHR that holds the line but is no longer busy, because its GrantAck has not left, refuses it,
#. a pipe asking for the same new line as a lower pipe gets the answer of the lowest such pipe, and one MSHR is allocated with that pipe's fields,
#. otherwise the first new line of the cycle, counted from pipe 0, takes the lowest free MSHR and the second the second lowest, and a third new line, or one that finds no free MSHR, is refused.

No two MSHRs therefore hold one line, and at most two are allocated in a cycle. A third line refused while an MSHR is still free waits on ``WAIT_MSHR_FREE``, which is released at once because a busy bit is low, and replays. ``mshr_busy_o[id]`` rises in the cycle after the allocation and falls in the third cycle after ``dc_mshr_line_done_i``, so a request up to two cycles after the done pulse still merges. The entry is free again once busy is low and the GrantAck has entered the snoop response register.

An upgrade (``want_m`` and ``holds_shared``) reserves ``shared_way``, evicts nothing and sends GetM with ``holds_shared`` set. A pipe reads its tags two cycles before it asks, so an upgrade whose shared way is offered for eviction in the same cycle, or was evicted in one of the two cycles before, is treated as an ordinary GetM miss with its own victim. The eviction history keeps one valid bit per cycle for this, and the set and way are read from the line operation register and its owner, because no operation is offered in the cycle after an eviction is taken.

Victims and line operations
---------------------------

Line operations go to the cache one at a time, ``LINE_FILL`` first when the fill buffer holds both beats, then ``LINE_UPGRADE`` for the lowest MSHR whose clean GrantM has arrived, then ``LINE_EVICT`` for the next MSHR in ``MSHR_VICTIM``, round robin.

For the eviction candidate the unit drives ``mshr_dc_victim_set_o`` and ``mshr_dc_victim_exclude_o``, which holds the way of every MSHR in that set between ``MSHR_GET`` and ``MSHR_WRITE``. The eviction is offered when the answer is valid and, for a victim in M, a victim entry is free. Otherwise the pointer moves on, so a miss with a dirty victim waits without blocking misses with clean victims. The pointer passes an entry when its eviction is taken or it cannot be offered, so every waiting MSHR is tried before another evicts twice.

Once offered, the operation is held in the line operation register until ``dc_mshr_line_ready_i``, and the next one waits for its end. The cache must send exactly one eviction response per eviction. A dirty victim claims the lowest free victim entry when its eviction is taken and copies tag and data from the response. A fill ends with the done pulse, and the fill buffer is free from the cycle after the fill is taken. The victim answer must depend only on the set, the exclude mask and the cache state, because ``mshr_dc_line_valid_o`` follows it combinationally and does not wait for ready.

Cluster messages
----------------

A victim entry in ``VICTIM_PUT`` sends PutM as two consecutive transfers with ``txn_id`` = ``TXN_VICTIM_BASE`` + entry, ahead of any Get. Gets go round robin among MSHRs in ``MSHR_GET`` with ``txn_id`` = MSHR id. A Get is held while its line is in a victim entry, until that PutAck, and every Get to a set is held while a victim entry of that set waits for its eviction response and has no tag yet. A message not taken is offered again unchanged.

``mshr_coh_resp_ready_o`` is high for a PutAck and a clean GrantM in every cycle, and for a data beat whenever its half of the fill buffer is empty, so grants and PutAcks never wait for each other. The beats of two grants must not interleave, but a PutAck may come between them. A PutAck frees its victim entry. After the done pulse of a fill or upgrade the MSHR sends ``SRESP_GRANT_ACK`` with its id and line, lowest id first.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Grant
     - State written
   * - ``RESP_GRANT_S``, ``RESP_GRANT_E``, ``RESP_GRANT_M``
     - S, E, M with the line data
   * - ``RESP_GRANT_M_CLEAN``
     - M by ``LINE_UPGRADE``, no data

A victim entry keeps its data from the eviction response until the PutAck, and ``mshr_top_victim_data_o`` shows it to the request port skid in ``rdl_top``, which holds no data and reads a waiting PutM beat again from the entry. The response port in ``rdl_top`` keeps one entry, because the fill buffer already holds both beats. Merging the two would save 256 flip-flops but would need the MSHRs to predict ``lsu_l2_resp_ready_o`` a cycle ahead.

Snoops
------

* A ``SNOOP_INV`` that removed a line (``dc_mshr_snoop_inv_valid_i``) clears the holds-shared bit of the MSHR for that line, which then fills the way it kept from a GetM with data. It also clears the bit of an upgrade request for the line in the same cycle, which then chooses a victim. The bit is cleared even while the GetM is stalled on ``mshr_coh_req_o``, which is the one field of a stalled request that can change. Whether the L2 has seen the GetM is decided at the request port in ``rdl_top_cluster``, which keeps a GetM that it already offers unchanged and clears the bit of any other GetM for the line (see :doc:`rdl_coh`). The L2 answers a GetM that was offered with the bit set with data.
* ``mshr_coh_victim_hit_o`` marks the victim entry holding ``coh_mshr_snoop_line_i`` from the cycle its tag is read until its PutAck, and the agent answers from ``mshr_top_victim_data_o``. The PutM still leaves.
* An eviction whose response state is not M frees its victim entry without a PutM, because a snoop took the dirty data between the victim choice and the read.

The MSHRs have no flush or retire input. A flushed load's miss still completes.

Ports and registers
-------------------

.. list-table::
   :header-rows: 1
   :widths: 44 8 48

   * - Port
     - Dir
     - Use
   * - ``agu_mshr_req_valid_data_i``, ``agu_mshr_req_data_i``, ``mshr_agu_resp_data_o``
     - in, out
     - misses of the three pipes in DATA, ``{accepted, id}`` per pipe in the same cycle
   * - ``mshr_busy_o``
     - out
     - one bit per MSHR, from registers
   * - ``mshr_dc_victim_set_o``, ``mshr_dc_victim_exclude_o``, ``dc_mshr_victim_*``
     - out, in
     - victim query from registers, answer in the same cycle
   * - ``mshr_dc_line_valid_o``, ``mshr_dc_line_o``, ``dc_mshr_line_ready_i``
     - out, in
     - line operation, held until ready
   * - ``dc_mshr_line_resp_valid_i``, ``dc_mshr_line_resp_i``, ``dc_mshr_line_done_i``
     - in
     - eviction response, fill or upgrade done
   * - ``mshr_coh_req_*``, ``coh_mshr_resp_*``, ``mshr_coh_grant_ack_*``
     - out, in, out
     - requests, grants and PutAcks, GrantAcks
   * - ``dc_mshr_snoop_inv_*``, ``coh_mshr_snoop_line_i``, ``mshr_coh_victim_hit_o``
     - in, in, out
     - snoop invalidations and victim entry matches
   * - ``mshr_top_victim_data_o``
     - out
     - data of both victim entries

.. list-table::
   :header-rows: 1
   :widths: 56 16 28

   * - Register
     - Reset
     - Bits
   * - MSHR phase, settle count, GrantAck pending
     - yes
     - 48
   * - MSHR line, ``want_m``, ``holds_shared``, way
     - no
     - 312
   * - victim phase
     - yes
     - 4
   * - victim set, tag, data
     - no
     - 1,092
   * - fill buffer half valid bits, owner, state
     - yes
     - 7
   * - fill buffer data
     - no
     - 512
   * - line operation register
     - yes
     - 12
   * - eviction history
     - yes
     - 2
   * - round robin pointers, request and GrantAck selects
     - yes
     - 17
   * - total
     -
     - 2,006

Checker and testbench
---------------------

``rtl/assert/rdl_mshr_checker.sv`` asserts that no two MSHRs hold one line, that every pair of pipes asking for one line gets one answer, that at most two entries are allocated in a cycle, each free, with distinct ids and lines, that line requests stay stable and only one is in flight, that no waiting MSHR sees eight evictions of others before it is tried, that evictions use the offered way, that requests and GrantAcks stay stable (a stalled Get may only lose ``holds_shared`` to a ``SNOOP_INV`` of its line), that PutM beats are adjacent, that no Get leaves for a line in a victim entry, that PutAcks and grants match a waiting entry, and that victim data does not change before its PutAck.

``make test-unit-mshr`` builds ``rdl_mshr`` and ``rdl_coh`` with both checkers and runs each case on two seeds (four for random traffic) from a random state, each ending with a ``TEST mshr.<case>.seed<N>`` line. The bench models the cache and an L2 directory with random grant kinds, delays and backpressure. The pipes see a view of the cache two cycles old, so stale misses and upgrades occur. It checks every answer, busy bit and exclude mask, that every eviction was needed, that fills land in a way evicted for them with the right line, state and data, that dirty lines leave with PutM, that no Get precedes its line's PutAck, and it fails after 3,000 cycles without progress. The random cases hold the snoop inputs low.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Case
     - Traffic
   * - ``single``
     - sparse misses without backpressure
   * - ``merge``
     - pipes on one line, merging in the same cycle and later
   * - ``same_line3``
     - every pipe copies the line of a lower pipe that has a request, so the three often miss on one new line in one cycle, and one such cycle must allocate one MSHR for all three
   * - ``three_lines``
     - three different new lines in one cycle, heavy and light in turns of 150 cycles, seen with 0, 1, 2 and 3 MSHRs free, and a third line refused while an MSHR is free
   * - ``full``
     - slow grants, refusals with every MSHR in use, drained to empty
   * - ``dirty``
     - mostly dirty lines and slow PutAcks, fills while a PutAck is pending
   * - ``all_dirty``
     - every line in M, eight misses in eight sets, at most two new lines a cycle, PutAcks held 300 cycles behind grants
   * - ``all_dirty_one_set``
     - the same in one set, so eight dirty lines queue for two victim entries
   * - ``victim_hold``
     - a miss to a line still in a victim entry, held until its PutAck
   * - ``reset``
     - reset in traffic, then idle and working again
   * - ``random_s1`` to ``random_s4``
     - random traffic with dirty evictions, upgrades and merges
   * - ``snoop_victim``
     - a victim entry answers a snoop with its data from its read until its PutAck, and its PutM still leaves
   * - ``snoop_cancel``
     - an eviction offered dirty and read back in S frees its entry without a PutM
   * - ``snoop_upgrade_same_cycle``
     - an upgrade request meeting a ``SNOOP_INV`` of its line leaves without ``holds_shared``
   * - ``snoop_upgrade_offered``
     - a GetM taken by the request channel before the snoop leaves with ``holds_shared``, and the data grant fills the upgrade's way
   * - ``snoop_upgrade_stalled``
     - a GetM stalled at the MSHR output while the port is full leaves without ``holds_shared`` after a ``SNOOP_INV`` of its line, and the data grant fills the upgrade's way
