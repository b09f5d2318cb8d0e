rdl_mshr
========

``rdl_mshr`` tracks the misses of the L1 data cache. It holds eight miss status holding registers (MSHRs), a fill buffer for one line and two victim entries for dirty lines on their way to the L2. For each miss it chooses and evicts a victim way, asks the L2 for the line, writes the granted line into the cache and acknowledges the grant. Loads and store buffer drains that miss on a line already being fetched are merged into the MSHR that fetches it. The cluster messages pass through ``rdl_coh``.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 24 18 58

   * - Block
     - Size
     - Job
   * - MSHR entries
     - 8
     - one line each, from the miss until the grant is acknowledged
   * - Fill buffer
     - 1 line
     - collects the two data beats of a grant before its ``LINE_FILL``
   * - Victim entries
     - 2 lines
     - keep an evicted M line until its PutAck arrives
   * - Line operation register
     - 1
     - the operation offered to the cache or in flight there
   * - Request and GrantAck selects
     - 1 each
     - keep a stalled message unchanged until it is taken

The allocation and merge of misses are built in ``rdl_mshr_alloc``, and the victim query, the choice of fill, upgrade or eviction and the line operation register in ``rdl_mshr_line``. The fill buffer is built in ``rdl_mshr_fill`` and the victim entries in ``rdl_mshr_victim``, where one function makes both the free-entry pick and the PutM pick. The types are in ``rdl_mshr_pkg``. ``rdl_mshr`` keeps the MSHR entries, the eviction history and the message selects, and reads the other modules through nets that carry the names of their registers (``victim_phase_q``, ``victim_q``, ``fill_half_valid_q``, ``fill_owner_q``, ``fill_state_q``, ``fill_data_q``, ``line_present_q``, ``line_busy_q``, ``line_op_q``, ``line_owner_q``, ``line_way_q``, ``line_dirty_q`` and ``line_victim_q``), so that the bound checker and the proof harness read them by the same names.

Every field of an MSHR entry and a victim entry is listed below. The phase and its counters are reset. The data fields have write enables and no reset, because they are only read while the phase says they are valid.

.. list-table:: MSHR entry
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - ``phase_q``
     - 3
     - where the miss stands (see below)
   * - ``settle_q``
     - 2
     - cycles since the fill's done pulse, saturating at 2
   * - ``ack_pending_q``
     - 1
     - the GrantAck is still to be sent
   * - ``line_addr``
     - 34
     - PA[39:6], kept as tag PA[39:12] and set PA[11:6]
   * - ``want_m``
     - 1
     - the first requester needs M, so GetM is sent
   * - ``holds_shared``
     - 1
     - the miss is an upgrade of a line held in S
   * - ``way_q``
     - 3
     - the shared way of an upgrade, else the evicted way that the fill will use

.. list-table:: Victim entry
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Meaning
   * - ``victim_phase_q``
     - 2
     - ``VICTIM_FREE``, ``VICTIM_READ``, ``VICTIM_PUT`` or ``VICTIM_ACK``
   * - ``set``
     - 6
     - set of the evicted line, written when the eviction is taken
   * - ``tag``
     - 28
     - tag from the eviction response
   * - ``data``
     - 512
     - line data from the eviction response

Life of a miss
--------------

An MSHR moves through the phases below. Each phase has exactly one way out, except ``MSHR_GRANT``, which ends with either a data grant or a clean GrantM.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Phase
     - Waits for
     - Then
   * - ``MSHR_IDLE``
     - a request for a line that no MSHR holds
     - ``MSHR_GET`` for an upgrade, else ``MSHR_VICTIM``
   * - ``MSHR_VICTIM``
     - its ``LINE_EVICT`` to be taken by the cache
     - ``MSHR_GET``, with the evicted way reserved
   * - ``MSHR_GET``
     - its GetS or GetM to be taken on the request channel
     - ``MSHR_GRANT``
   * - ``MSHR_GRANT``
     - a data grant to fill the buffer and its ``LINE_FILL`` to be taken, or ``RESP_GRANT_M_CLEAN``
     - ``MSHR_WRITE`` or ``MSHR_UPGRADE``
   * - ``MSHR_UPGRADE``
     - its ``LINE_UPGRADE`` to be taken
     - ``MSHR_WRITE``
   * - ``MSHR_WRITE``
     - ``dc_mshr_line_done_i``
     - ``MSHR_SETTLE``, with the GrantAck pending
   * - ``MSHR_SETTLE``
     - two cycles after the done pulse and the GrantAck handshake
     - ``MSHR_IDLE``

Requests and merging
--------------------

Both pipes can send a miss in DATA (``mshr_req_t``). The answer comes back in the same cycle from an 8-entry line address compare and a pick of the two lowest free entries. The rules are applied to each pipe in this order:

#. If a busy MSHR holds the line, the request is accepted with that MSHR's id.
#. If an MSHR that is no longer busy still holds the line, because its GrantAck has not left yet, the request is refused.
#. If pipe 1 asks for the same new line as pipe 0 in the same cycle, it gets pipe 0's answer. Only one MSHR is allocated, with pipe 0's request fields.
#. Otherwise the lowest free MSHR is allocated (the second lowest for pipe 1 when pipe 0 also allocates). With no free MSHR the request is refused.

A request that is accepted waits on ``WAIT_FILL`` with the id and replays when that busy bit falls. It can miss again, for example when it needs M and the fill brought S. Because a request for a held line is either merged or refused, no two MSHRs ever hold the same line.

``mshr_busy_o[id]`` rises in the cycle after the allocation. It falls in the third cycle after ``dc_mshr_line_done_i``, so a request sent in DATA up to two cycles after the done pulse still merges. The entry is free for a new allocation from the cycle after the busy bit is low and the GrantAck has been taken. With a GrantAck that is taken at once, the busy bit and the entry are freed in the same cycle.

An upgrade is a request with ``want_m`` and ``holds_shared``. The pipe hit the line in S in ``shared_way``, so the MSHR reserves that way, evicts nothing and sends GetM with ``holds_shared`` set. A pipe reads its tags two cycles before it asks for an MSHR, so the way may have been evicted in between. An upgrade is therefore treated as an ordinary GetM miss, with its own victim, when its shared way is offered for eviction in the same cycle or was evicted in one of the two cycles before.

Victims and line operations
---------------------------

Line operations go to the cache one at a time, in this priority order:

#. ``LINE_FILL`` when the fill buffer holds both beats,
#. ``LINE_UPGRADE`` for the lowest MSHR whose clean GrantM has arrived,
#. ``LINE_EVICT`` for the next MSHR in ``MSHR_VICTIM``, taken round robin.

For the eviction candidate the unit drives ``mshr_dc_victim_set_o`` and ``mshr_dc_victim_exclude_o``. The exclude mask holds the way of every MSHR in that set that is between ``MSHR_GET`` and ``MSHR_WRITE``, which covers both ways reserved for fills and ways with an upgrade in flight. The cache answers in the same cycle. An eviction is offered when the answer is valid and, if the victim is in M, a victim entry is free. Otherwise the round robin pointer moves on, so a miss whose victim is dirty waits for a free victim entry without blocking misses with clean victims. The pointer moves past an entry when its eviction is taken, even when the cache held the request for some cycles first, and past an entry that is tried but cannot be offered. Every MSHR that waits for its eviction is therefore tried before any other MSHR evicts twice, so a miss to a quiet set is never starved by a stream of misses to a busy one.

Once offered, the operation, its way and its dirty flag are held in the line operation register until ``dc_mshr_line_ready_i``, because the cache needs the whole request stable. The data field is zero except for ``LINE_FILL``. After the operation is taken the unit waits for its end before it offers the next one.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Operation
     - End and effect
   * - ``LINE_EVICT``
     - The cache must send exactly one ``dc_mshr_line_resp_valid_i`` for every eviction, with the old tag, state and data. A dirty victim claims the lowest free victim entry when the eviction is taken and copies the tag and data from the response.
   * - ``LINE_FILL``
     - Ends with ``dc_mshr_line_done_i``. The fill buffer is free from the cycle after the operation is taken.
   * - ``LINE_UPGRADE``
     - Ends with ``dc_mshr_line_done_i``.

Cluster requests
----------------

A victim entry in ``VICTIM_PUT`` sends PutM as two consecutive transfers, beat 0 (line bytes 0 to 31) and then beat 1, with ``txn_id`` = ``TXN_VICTIM_BASE`` + entry. PutM goes ahead of any Get. Gets are taken round robin among MSHRs in ``MSHR_GET``, with ``txn_id`` = MSHR id.

A Get is held while its line is in a victim entry, until that line's PutAck arrives. Otherwise a miss could overtake its own PutM and fetch stale data. While a victim entry waits for its eviction response, its tag is not known yet, so every Get to that set is held for those few cycles.

A message that is not taken is offered again unchanged in the next cycle. The GrantAck channel follows the same rule.

Responses and the fill buffer
-----------------------------

``mshr_coh_resp_ready_o`` is high for a PutAck and a clean GrantM in every cycle, and for a data beat whenever its half of the fill buffer is empty. A grant therefore never waits behind a PutAck, and a PutAck never waits behind a grant. The beats of one grant must not be interleaved with those of another grant, but a PutAck may come between them.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Grant
     - Line state written
   * - ``RESP_GRANT_S``
     - ``MESI_S``
   * - ``RESP_GRANT_E``
     - ``MESI_E``
   * - ``RESP_GRANT_M``
     - ``MESI_M``
   * - ``RESP_GRANT_M_CLEAN``
     - ``MESI_M`` by ``LINE_UPGRADE``, no data

A PutAck frees its victim entry. After the done pulse of a fill or upgrade, the MSHR sends ``SRESP_GRANT_ACK`` with its id and line address. GrantAcks of several MSHRs go out lowest id first.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Use
   * - ``agu_mshr_req_valid_data_i``, ``agu_mshr_req_data_i``
     - in
     - miss requests of both pipes in DATA
   * - ``mshr_agu_resp_data_o``
     - out
     - ``{accepted, id}`` per pipe, same cycle
   * - ``mshr_busy_o``
     - out
     - one bit per MSHR, from registers
   * - ``mshr_dc_victim_set_o``, ``mshr_dc_victim_exclude_o``
     - out
     - victim query, from registers
   * - ``dc_mshr_victim_valid_i``, ``dc_mshr_victim_way_i``, ``dc_mshr_victim_state_i``
     - in
     - victim answer in the same cycle
   * - ``mshr_dc_line_valid_o``, ``mshr_dc_line_o``, ``dc_mshr_line_ready_i``
     - out, in
     - line operation, held until ready
   * - ``dc_mshr_line_resp_valid_i``, ``dc_mshr_line_resp_i``
     - in
     - eviction response
   * - ``dc_mshr_line_done_i``
     - in
     - fill or upgrade complete
   * - ``mshr_coh_req_*``
     - out
     - GetS, GetM and PutM toward ``rdl_coh``
   * - ``coh_mshr_resp_*``
     - in
     - grants and PutAcks from ``rdl_coh``
   * - ``mshr_coh_grant_ack_*``
     - out
     - GrantAck toward ``rdl_coh``
   * - ``mshr_top_victim_data_o``
     - out
     - data of both victim entries, from registers, read by the request port skid in ``rdl_top``

The victim answer must depend only on the set, the exclude mask and the cache's own state. ``mshr_dc_line_valid_o`` depends on it combinationally, and the unit does not look at ``dc_mshr_line_ready_i`` before it raises valid.

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 50 20 30

   * - Register
     - Reset
     - Bits
   * - MSHR phase, settle count, GrantAck pending
     - yes
     - 48
   * - MSHR line address, ``want_m``, ``holds_shared``, way
     - none
     - 312
   * - Victim entry phase
     - yes
     - 4
   * - Victim entry set, tag, data
     - none
     - 1,092
   * - Fill buffer half valid bits, owner, state
     - yes
     - 7
   * - Fill buffer data
     - none
     - 512
   * - Line operation register
     - yes
     - 12
   * - Eviction history, two cycles
     - yes
     - 2
   * - Round robin pointers, request and GrantAck selects
     - yes
     - 17
   * - Total
     -
     - 2,006

The eviction history keeps only a valid bit per cycle. No line operation is offered in the cycle after an eviction is taken, so the line operation register still holds the owner and way of that eviction in both cycles the history covers, and the set is read from the owner's entry.

A victim entry keeps its data from the eviction response until the PutAck, and ``mshr_top_victim_data_o`` shows it. The request port skid in ``rdl_top`` depends on this, because it holds no data and reads a waiting PutM beat again from the entry.

The victim and fill data (1,536 bits) make up most of the flip-flops of ``rdl_mshr``, which :doc:`../flow` counts against their guide. The response port in ``rdl_top`` keeps one entry, because the fill buffer already holds both beats of a grant. With a full fill buffer waiting for the cache, the port register still takes one more transfer. Merging the two would save another 256 flops, but the MSHRs would then have to predict ``lsu_l2_resp_ready_o`` from the fill buffer a cycle ahead.

Assertions
----------

``rtl/assert/rdl_mshr_checker.sv`` is bound into ``rdl_mshr``. It checks that no two MSHRs hold one line, that both pipes asking for one line get one answer, that an allocation takes a free entry and two allocations differ, and that a busy bit rises only after an allocation. On the cache side it checks that a line request stays stable until ready, that no MSHR waiting for its eviction sees eight evictions of other MSHRs before it is tried, that a new eviction uses the offered and allowed way, that only one operation is in flight, that responses and done pulses match it, and that the evicted state agrees with the dirty decision. On the cluster side it checks stable requests and GrantAcks under backpressure, adjacent PutM beats, that no Get goes out for a line in a victim entry, that a PutAck is always taken and names a victim entry waiting for it, that a grant names an MSHR waiting for it, that grant beats come in order, and that a victim entry's data does not change between its eviction response and its PutAck.

Testing
-------

Run ``make -f dv/unit/mshr/unit.mk test-unit-mshr`` from the repository root. It builds ``rdl_mshr`` and ``rdl_coh`` with both checkers into ``$(BUILD)/unit_mshr`` and runs each case with two fixed seeds (four for random traffic) and random initial state. Every run prints progress and ends with one ``TEST mshr.<case>.seed<N>`` line, and the target fails on a FAIL, a missing line or a non-zero exit.

The testbench has its own cache model (tags, states, line data, dirty lines, ready that follows the cache's timing) and an L2 directory model (memory, line locks until GrantAck, random grant kinds and delays, PutAck delays, backpressure on every channel). The pipes read a view of the cache that is two cycles old, as real pipes do, so stale misses and stale upgrades occur. Every cycle the model checks each answer to a pipe, every busy bit and the exclude mask. It checks that every eviction was needed and offered, that every fill writes the right line, state and data into a way evicted for it, that dirty lines leave with PutM carrying their data, that no Get is sent for a line before its PutAck, that GrantAcks follow the done pulse, and that grants and PutAcks are taken when they should be. A watchdog fails the run after 3,000 cycles without progress.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Traffic and required events
   * - ``single``
     - sparse misses without backpressure
   * - ``merge``
     - two sets, both pipes on one line, must merge in the same cycle and later
   * - ``full``
     - misses on many lines with slow grants, must refuse requests with all MSHRs in use and drain to empty
   * - ``dirty``
     - mostly dirty lines and slow PutAcks, grants ahead of PutAcks, must fill while a PutAck is pending
   * - ``all_dirty``
     - every line of the cache in M, eight misses in eight sets at once, PutAcks held for 300 cycles behind grants
   * - ``all_dirty_one_set``
     - the same with all eight misses in one set and the oldest way always chosen, so eight dirty lines queue for two victim entries
   * - ``reset``
     - random traffic with reset in the middle, the unit must be idle afterwards and keep working
   * - ``random_s1`` to ``random_s4``
     - random traffic with backpressure, must see dirty evictions, upgrades and merges
   * - ``snoop_victim``
     - a dirty victim matches a snoop from its read until its PutAck, with its data, and its PutM still leaves (testbench ``rdl_mshr_snoop_tb``)
   * - ``snoop_cancel``
     - an eviction offered dirty and read back in S frees its victim entry and sends no PutM
   * - ``snoop_upgrade_same_cycle``
     - an upgrade request that meets a ``SNOOP_INV`` of its line leaves as GetM without ``holds_shared``
   * - ``snoop_upgrade_offered``
     - a GetM already offered keeps ``holds_shared`` through the snoop, and the data grant fills the upgrade's own way

The MSHRs have no flush or retire input. A flushed load's miss still completes, so flush cases do not apply to this unit.

Snoops
------

The MSHRs see snoops in three places.

* A ``SNOOP_INV`` that removed a line (``dc_mshr_snoop_inv_valid_i``) clears the holds-shared bit of the MSHR for that line, which then fills the way it kept from a GetM with data. It also drops the bit from an upgrade request for the line in the same cycle, whose pipe read the S copy before the snoop wrote I, and that request chooses a victim like any other miss. An MSHR whose GetM is being offered keeps the bit, so the request stays stable, and the L2 answers the stale bit with data.
* ``mshr_coh_victim_hit_o`` marks the victim entry whose tag and set equal ``coh_mshr_snoop_line_i``, from the cycle its tag is read until its PutAck. The agent answers the snoop from ``mshr_top_victim_data_o``, and the PutM still leaves.
* An eviction whose response state is not M frees its victim entry at once instead of sending PutM, because a snoop took the dirty data between the victim choice and the read.

The proof in ``dv/formal/mshr`` holds the snoop inputs low, so it does not cover these paths. The random testbench holds them low too. The four ``snoop_*`` cases below test them.
