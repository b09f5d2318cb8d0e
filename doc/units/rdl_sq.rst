Store queue (rdl_sq)
====================

The store queue holds 24 stores from dispatch until they move to the store buffer. It is a ring of flip-flop entries named by ``sq_ptr_t`` pointers, whose index runs from 0 to 23 and whose wrap bit toggles each time the index passes 23.

.. list-table::
   :header-rows: 1
   :widths: 20 24 56

   * - Pointer
     - Register
     - Points to
   * - head
     - ``u_ring.head_q``
     - oldest entry not yet moved to the store buffer
   * - retire pointer
     - ``retire_ptr_q``
     - oldest entry not yet committed
   * - stage pointer
     - ``stage_ptr_q``
     - oldest entry not yet handed to the store check
   * - check pointer
     - ``check_ptr_q``
     - oldest entry whose check is not complete (``sq_lq_check_ptr_o``)
   * - tail
     - ``u_ring.tail_q``
     - next entry to allocate

Entries from the head up to the retire pointer are committed and the rest are speculative, and a flush never reaches a committed entry. Head and tail are kept by ``rdl_ring_ptr`` in ``rtl/common``, which the store buffer also uses. It advances the head on ``pop_i``, moves the tail back to ``rewind_ptr_i`` and then forward by ``push_count_i``, and gives the pointers, the first pushed pointer (``push_base_o``), the next tail, the count of used entries, the valid mask ``live_o`` and the mask ``kept_o`` of valid entries that this cycle's rewind keeps. An entry is valid exactly when it lies between head and tail, so there is no valid register per entry.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Module
     - Contents
   * - ``rdl_sq``
     - ring, entry fields and address states, allocation, data, parks and results, info reads, replay candidate readout
   * - ``rdl_sq_pick``
     - replay candidate register and its picks, oldest unknown address register
   * - ``rdl_sq_cross``
     - page-crossing side table
   * - ``rdl_sq_fwd``
     - forwarding search in TAG, held pick, answer in DATA
   * - ``rdl_sq_stage``
     - stage and check pointers, staged stores, atomic check handshake, check colors and ``set_bits_q``
   * - ``rdl_sq_commit``
     - retire pointer, commit to the store buffer, predictor fields of the leaving store, operand read for the store buffer
   * - ``rdl_sq_pkg``
     - types and helpers, lanes and second doubleword of a split store

Entries
-------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Field
     - Bits
     - Contents
   * - ``addr_state_q``
     - 3
     - address state, with the fault flag of a parked VA (reset)
   * - ``data_valid_q``
     - 1
     - store data present (reset)
   * - ``info_q``
     - 31
     - ``sq_info_t`` without the fence sets: ROB tag, opcode, MDP index
   * - ``addr_q``
     - 48
     - VA while the address is unknown, then the PA in bits 39:0
   * - ``data_q``
     - 64
     - register value, low bytes significant
   * - ``set_bits_q``
     - 1
     - the store's check set an exception bit
   * - ``way_q``
     - 4
     - ``store_way_t``, the line's way while held in E or M (reset)

Each entry also keeps its predictor color, written by the color result and cleared at allocation. The fence sets are not stored, because no operation that takes an SQ entry carries them, and they read as zero on the info ports. The byte mask is recomputed from the size and PA[2:0], and the checker asserts that every ``done`` result carries exactly that mask. An entry's wrap bit follows from the head: a valid entry at or above the head index has the head's wrap bit, and one below it the other. Without these savings a valid bit, a fault bit and a full ``sq_info_t`` per entry would add 240 flip-flops.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Address state
     - Meaning
   * - ``ADDR_PENDING``
     - allocated, fresh operand neither parked nor back from a pipe
   * - ``ADDR_PARKED``
     - VA held, a replay candidate
   * - ``ADDR_FLIGHT``
     - replay granted, result not yet back
   * - ``ADDR_KNOWN``
     - PA recorded, the store forwards and can commit
   * - ``ADDR_FAULT``
     - exception reported, never forwards or commits
   * - ``ADDR_PARKED_VA_FAULT``, ``ADDR_FLIGHT_VA_FAULT``
     - as parked and in flight, for a VA parked with ``addr_fault`` set

A park moves a pending entry to a parked state and a grant to the matching flight state. A result at WB gives ``ADDR_KNOWN`` on ``done``, ``ADDR_FAULT`` on ``exception`` and ``ADDR_PARKED`` on any wait. A wait result must carry the VA, because a fresh operand that went straight into a pipe was never written into the entry. A store waiting on ``WAIT_WALK`` is kept out of the replay pick while ``tlb_lq_walk_busy_o`` is high.

LR, SC, AMO and SFENCE.VMA keep their address in the LQ entry and stay in ``ADDR_PENDING``. LR and SFENCE.VMA never count as unknown addresses. An SC or AMO counts as unknown in the queue, and after it has left for the store buffer its pointer is shown as the oldest unknown address until its check, so that no load that performs past it is taken as ordered.

Allocation, data, retire and flush
----------------------------------

A flush applies first: the tail becomes ``top_sq_flush_index_i`` and the entries from there to the old tail are dropped. The valid slots of ``top_sq_alloc_valid_i`` then take consecutive entries in slot order, so slot 1 takes the flush index itself when slot 0 is idle. Allocation resets the address state, data flag and way, and overrides any park, result or data for the same index. Each valid retire slot advances the retire pointer by one. The retire indices must name the next uncommitted entries in order and be older than a flush of the same cycle, which only assertions check. ``sq_top_free_count_o`` is 24 less the distance from head to tail and excludes this cycle's allocation and commit.

``top_sq_data_valid_i`` writes the data and sets the flag at any time after the allocation cycle, before or after the address. ``sq_lq_data_valid_o`` shows the flag of every valid entry.

Replay candidate and oldest unknown address
-------------------------------------------

``sq_agu_issue_ag_o`` presents the oldest parked entry with its pointer, info, VA and fault flag. Its pointer is held in ``issue_ptr_q``, loaded with the oldest entry that is parked in the next cycle: two picks are made over the entries that stay parked, with and without the current candidate, the grant chooses between them late in the cycle, and a fresh operand parked in the cycle replaces the pick when it is older. The worst path of the design with ideal clocks ends in this register, and taking a parked store into the pick a cycle after its park would remove the merge.

``sq_lq_oldest_unknown_o`` names the oldest valid store, SC or AMO with an unknown address. It comes from a register loaded with the same pick over the next cycle's unknown mask, formed from the flush and the WB results only, because parks and grants keep an address unknown and only a committed head, whose address is known, can leave. When no remaining entry is unknown, the register takes the first allocated store, SC or AMO, or clears its valid bit. When the stage pointer will lie behind the head, it takes the stage pointer. Every pick uses a prefix OR tree over two laps of the queue.

Split stores
------------

A store that crosses an 8-byte boundary keeps one entry. Its address is the PA of the first part, and whether it is split or crosses a page follows from the size and PA[11:0]. The data is rotated left by PA[2:0], so the first part takes the lanes from PA[2:0] up and the second the lanes below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Part
     - Doubleword
   * - first
     - PA[39:3]
   * - second, same page
     - {PA[39:12], PA[11:3] + 1}
   * - second, next page
     - {side table PPN, 0}

The side table has two entries of valid, owner index and second-part PPN (34 bits). ``rdl_sq_cross`` writes an entry when a ``done`` result arrives for a page-crossing store, from ``second_ppn``, pipe 0 first, into an entry free at the start of the cycle, and frees it when the owner leaves or is flushed. The AGU lets such a store finish only when the table has room, so a take always finds an entry. ``sq_agu_cross_free_o`` gives the free entries after this cycle's takes and ``sq_agu_retire_ptr_o`` the oldest unretired store. A refused store comes back as ``WAIT_SIDE_TABLE``, and a parked page-crossing store is not offered as the candidate unless two entries are free, or one is and the store is at the retire pointer. An entry freed by a leaving store counts as free one cycle later, so the commit handshake stays off the candidate register. A store parked in the current cycle is offered without this test, and if granted while the table is full it waits again.

Store way
---------

A ``done`` result writes the way that the pipe sends on ``agu_sq_way_wb_i[p]``, which is known when the store found its line in E or M, its parts lie in one line and no drop met it in the pipe. An entry whose known way, set and address bits 11:6 match ``dc_way_drop_i`` clears ``known`` at the end of that cycle. The commit transfer carries the head's way, so the store buffer sees the same drops in the same cycle.

Forwarding
----------

A lookup in TAG on ``agu_sq_fwd_valid_tag_i[p]`` gives the load's ``sq_boundary``, PA and byte mask, and the answer comes on ``sq_agu_fwd_data_o[p]`` in DATA. A store is a candidate when its address is known, it is older than the boundary and the lanes of its part in the load's doubleword overlap the load. The youngest candidate is chosen and its cover tested on that part's lanes. The second doubleword of a store inside a page is matched by decrementing the lookup's PA[11:3], and that of a page-crossing store by comparing with the side table entries. Each of the three pipes has its own search. Pipe 2 carries no store operand, so the unit reads entry fields, parks, results and ways of pipes 0 and 1 only (``ADDR_PIPE_COUNT``), drives ``sq_agu_info_ag_o[2]`` to zero and keeps nothing for pipe 2 beyond its forwarding pick (9 flip-flops). The checker asserts that the AGU holds lane 2 of those inputs at zero.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Youngest candidate
     - ``overlap``
     - ``hit``
     - ``wait_on``
   * - none
     - 0
     - 0
     - ``WAIT_NONE``
   * - covers every load byte, data present
     - 1
     - 1
     - ``WAIT_NONE``
   * - covers every load byte, no data
     - 1
     - 0
     - ``WAIT_STORE_DATA``, store pointer
   * - covers the load in part
     - 1
     - 0
     - ``WAIT_SQ_LEAVE``, store pointer

On a hit ``lanes`` holds the store data rotated into its doubleword lanes. The age test compares each entry's constant index with the boundary, and an entry whose wrap bit differs from the boundary's counts as older when its index is equal or higher, which covers a full queue whose boundary equals the tail. The pick and the cover test are made in TAG from the state at the start of the cycle and held in a register, and data and offset are read in DATA, which is safe because the entry cannot be rewritten before the end of DATA. Data written in the TAG cycle is not seen. Committed stores forward until they leave.

An SC or AMO is never a candidate, because its SQ entry holds no address, and it counts as an unknown address until its check. In conservative mode a younger load therefore reads the L1 after the atomic has written it. By color the load can pass the atomic, read the old value and be replayed by the atomic's check, and only the store buffer holds it back, from the commit until the write (see :doc:`rdl_sb`). Holding it earlier would need the atomic's PA in the SQ entry, which the WB stage cannot deliver because it does not carry the atomic's SQ pointer.

Store check
-----------

Each cycle the queue offers the entries at the stage pointer and the next one on ``sq_rchk_stage_o`` and ``sq_rchk_stage_lanes_o``, with ``sq_rchk_stage_valid_o`` marking those checked in the next cycle, and ``sq_rchk_check_valid_o`` repeats the valid bits a cycle later, in the cycle of the check. The stage pointer advances by the number staged, and the check pointer takes the old stage pointer a cycle later. A flush that drops entries at or before either pointer pulls it back to the flush pointer. A flushed store that was already checked needs no undo, because every load it checked is younger and flushed too.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Entry at the stage pointer
     - Staged
   * - store
     - once its address is known and its data present (data of the same cycle counts), never after a fault
   * - LR, SFENCE.VMA
     - at once, with an empty byte mask
   * - SC, AMO
     - from the store buffer, below

Slot 1 is staged only with slot 0. A split store is staged alone, its first part in slot 0 and its second in slot 1 with the same pointer, and a split store behind a store in slot 0 waits a cycle. The two parts name different doublewords, so the pair rule of ``rdl_rchk`` never applies to them. A store address written back in cycle t is staged in t+1 at the earliest and checked in t+2, by which time every load that passed TAG in t-1 or earlier is recorded in the LQ.

SC and AMO leave for the store buffer at commit unchecked, and the stage pointer stops at each. Once such an entry has left, the stage pointer lies behind the head and ``sq_sb_atomic_check_ready_o`` is high. The store buffer presents the performed atomic on ``sb_sq_atomic_check_valid_i`` with ``atomic_check_t`` (SQ pointer, doubleword address, bytes written, lanes, MDP index), whose pointer must equal the stage pointer. The handshake stages it in slot 0, and it is checked in the next cycle. A failed SC has an empty mask.

Each check result is kept in ``set_bits_q`` from ``rchk_sq_store_set_i``, and ``sq_top_check_color_o`` gives the dispatch colors of the entries checked in the cycle, for the LQ's setter color.

Commit
------

When the head is committed, has its data and is checked (older than the check pointer), ``sq_sb_commit_valid_o`` offers ``dw_addr`` (PA[39:3]), the byte mask, the lanes and the way. An SC or AMO head needs no check and an LR head no data, and the store buffer drops every transfer that is not a store. On ``sb_sq_commit_ready_i`` the head advances, one store per cycle. A split store leaves as two transfers, first part first, and its entry is freed after the second (``commit_second_q``). The payload is held while ready is low. When a store leaves, ``sq_top_leave_valid_o`` and ``sq_top_leave_train_o`` give its MDP index, dispatch color and check result, and its predictor update is made then, because the check may come after the retire.

Predictor index
---------------

The 12-bit MDP index sits in register files behind ``rdl_rf_pair``, which replaces 288 flip-flops with four macros and 52 bypass flip-flops. Each copy has an even and an odd bank of 12 words, because the two allocations of a cycle name one even and one odd entry, and a read returns the named entry and the next one a cycle later. Each bank is a ``fakeregfile_32x46``, and the four-entry proof build uses flip-flops.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Copy
     - Read address
     - Readers
   * - ``u_stage_mdp_index``
     - next stage pointer, every cycle
     - the two staged stores
   * - ``u_head_mdp_index``
     - head, every cycle
     - the leave training of the head, because the next head is the head or the entry after it

The pipe ports carry a zero MDP index. An LR or SFENCE.VMA staged in the cycle after its allocation reads a word written on the same edge, which a macro returns as unknown, so each bank registers such a write (valid and 12 bits) and returns it instead.

.. list-table::
   :header-rows: 1
   :widths: 56 12 12 20

   * - Registers
     - Count
     - Width
     - Flip-flops
   * - entries, with the 3-bit color, without the MDP index
     - 24
     - 139
     - 3,336
   * - head, tail, retire, stage and check pointers
     - 5
     - 6
     - 30
   * - check valid bits
     - 1
     - 2
     - 2
   * - replay candidate
     - 1
     - 7
     - 7
   * - forwarding picks
     - 2
     - 9
     - 18
   * - oldest unknown address
     - 1
     - 7
     - 7
   * - side table
     - 2
     - 34
     - 68
   * - second commit transfer, split pair in the check
     - 2
     - 1
     - 2

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Use
   * - ``top_sq_alloc_valid_i``, ``top_sq_alloc_info_i``
     - in
     - allocation per dispatch slot
   * - ``sq_top_tail_o``, ``sq_top_free_count_o``
     - out
     - tail register and free entries
   * - ``agu_sq_info_index_ag_i``, ``sq_agu_info_ag_o``
     - in, out
     - entry info of pipes 0 and 1, read combinationally
   * - ``sq_agu_issue_valid_ag_o``, ``sq_agu_issue_ag_o``, ``agu_sq_issue_grant_ag_i``
     - out, in
     - oldest parked store and its grant
   * - ``agu_sq_park_valid_ag_i``, ``agu_sq_park_ag_i``
     - in
     - parked fresh operand of pipes 0 and 1
   * - ``top_sq_data_valid_i``, ``top_sq_data_i``
     - in
     - store data
   * - ``agu_sq_result_valid_wb_i``, ``agu_sq_result_wb_i``, ``agu_sq_way_wb_i``
     - in
     - address result and way of pipes 0 and 1 at WB
   * - ``agu_sq_fwd_valid_tag_i``, ``agu_sq_fwd_tag_i``, ``sq_agu_fwd_data_o``
     - in, out
     - forwarding lookup and answer of each of the three pipes
   * - ``sq_lq_oldest_unknown_valid_o``, ``sq_lq_oldest_unknown_o``
     - out
     - oldest unknown address
   * - ``sq_lq_data_valid_o``, ``sq_lq_head_o``, ``sq_lq_check_ptr_o``
     - out
     - wake-up levels and check pointer for the LQ
   * - ``sq_rchk_stage_valid_o``, ``sq_rchk_stage_o``, ``sq_rchk_stage_lanes_o``
     - out
     - stores staged for the next cycle's check
   * - ``sq_rchk_check_valid_o``, ``rchk_sq_store_set_i``, ``sq_top_check_color_o``
     - out, in, out
     - stores checked in this cycle, whether each set a bit, their dispatch colors
   * - ``sb_sq_atomic_check_valid_i``, ``sb_sq_atomic_check_i``, ``sq_sb_atomic_check_ready_o``
     - in, out
     - performed SC or AMO for its check
   * - ``top_sq_retire_valid_i``, ``top_sq_retire_index_i``
     - in
     - retire per slot
   * - ``top_sq_flush_valid_i``, ``top_sq_flush_index_i``
     - in
     - flush to a pointer
   * - ``sq_sb_commit_valid_o``, ``sq_sb_commit_o``, ``sb_sq_commit_ready_i``
     - out, in
     - committed store to the store buffer
   * - ``sq_top_leave_valid_o``, ``sq_top_leave_train_o``
     - out
     - predictor fields of the store that leaves
   * - ``sq_agu_cross_free_o``, ``sq_agu_retire_ptr_o``
     - out
     - free side table entries after this cycle's takes, oldest unretired store
   * - ``dc_way_drop_i``
     - in
     - way drops from the cache

Checker and testbench
---------------------

``rtl/assert/rdl_sq_checker.sv`` asserts that the ring's valid mask matches the distance from the head, that the retire pointer lies between head and tail, that allocation never overflows and a flush never drops a committed entry, that retire indices are in order with known addresses, that parks, results and data name live entries in the right state, that picks are one-hot, that the commit payload is stable while ready is low, that only checked stores and atomics leave, that the check pointer trails the stage pointer by at most two, that staging is in order, and that a waiting atomic is the oldest unknown address.

``make test-unit-sq`` runs each case on seeds 1, 7 and 23 from random initial values. The bench keeps its own model of the queue by sequence number, moves the order through ``ring_model`` in ``dv/unit/common/rdl_ring_model_pkg.sv``, acts as the pipes (results three cycles after issue) and as the AGU's side table rule, and compares every output in every cycle, including the cycle in which each store must be staged. Every case splits 10% of the stores, gives 70% of the results a known way and drops ways in 5% of the cycles. Store operands use pipes 0 and 1 and forwarding lookups all three pipes.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Traffic
   * - ``random_traffic``
     - allocation, data, parks, replays, results, retire, flush, backpressure and a rare reset
   * - ``full_empty``
     - the queue filled with the store buffer stalled, then drained empty
   * - ``flush_alloc_retire``
     - flushes to random live pointers, many in the cycle of an allocation and a retire
   * - ``reset_traffic``
     - resets of one to four cycles in traffic
   * - ``atomics``
     - LR, SC and AMO entries, with performed atomics on the check port
   * - ``split_stores``
     - 60% of the stores split, many across a page into one shared page
   * - ``way_drop``
     - drops in 40% of the cycles aimed at entries, the commit port and a store's own result

A case fails when it did not reach what it is about, for example a full queue, a forwarding hit or a wait on data or on a partial cover. Each must see a forwarding hit, a wait for data and a wait on a partial cover on pipe 2, and ``atomics`` a pipe 2 lookup behind a live SC or AMO.
