Design review
=============

Each row below is a case that broke the architecture plan, with its severity, the fix that the design carries and the tests or runs that check it. Rows 1 to 18 come from reviews of the plan, rows 19 to 22 from the review of the change that checks stores ahead of retire and adds the fill pin, rows 23 to 27 from the snoop side, worked against the plan and :doc:`protocol_models`, rows 28 to 31 from the review of the change that drains the store buffer beside the pipes, and rows 32 to 35 from the change that adds the load pipe.

.. list-table::
   :header-rows: 1
   :widths: 4 36 10 28 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Checked by
   * - 1
     - Dirty victims fill both victim entries, the next grant waits in the fill buffer for a victim entry, and the PutAcks that would free them queue behind it. Every core that wants those lines hangs.
     - hang
     - The victim is chosen and evicted when the request is sent, and a request with a dirty victim waits for a free victim entry, so a grant never waits.
     - ``mshr.all_dirty`` and ``mshr.all_dirty_one_set`` unit tests, ``top.dirty_victims_grants_first``, message model in ``make model``
   * - 2
     - Store buffering with fences on two cores: each load performs early as the oldest load, its mark is exempt, and both loads return 0.
     - ordering violation
     - A load younger than a FENCE with W before and R after is not eligible until the fence has written back.
     - ``sb.fences`` unit test, the LQ barrier proof in ``make formal-lq``, ``top.cluster_litmus_sb_fences``, ``top.cluster_litmus_fences`` and ``top.atomic_fence``
   * - 3
     - An AMO or SC followed by a load to the same word: the load forwards the atomic's operand or reads the old value and retires a value never stored.
     - data corruption
     - SC and AMO entries never forward. A younger overlapping load waits until the atomic has written the L1, and atomics are value-checked with the bytes they write.
     - ``sb.amo_ops``, ``sb.lr_sc`` and ``sb.check_stall`` unit tests. ``top.atomic_then_load``, ``top.atomic_in_flight`` and ``top.kernel_hash_update_amo``
   * - 4
     - A PTE is rewritten and SFENCE.VMA follows, but younger accesses translate with the stale DTLB entry before the fence commits.
     - data corruption
     - No load or store address younger than an SFENCE.VMA enters a pipe until it has written back.
     - ``tlb.sfence`` unit test. ``top.sfence_remap`` and ``top.sfence_forms`` at the top level
   * - 5
     - Three page-crossing loads, the oldest issued last: the two younger ones hold both side-table entries and the oldest never gets one.
     - hang
     - The last free side-table entry goes only to the oldest unretired operation of its queue.
     - ``sq.split_stores``, ``agu.random`` and ``lq.random`` unit cases, the side table properties of ``formal-lq`` and ``formal-sq``, and ``top.page_cross_youngest_first``
   * - 6
     - A store coalesces into the store buffer entry whose drain has already fixed its doublewords, the entry is freed and the store never reaches the L1.
     - lost store
     - An entry stops accepting stores in the cycle its drain starts, and an entry offered for a start takes stores only into the doublewords it already holds.
     - ``sb.coalesce_start`` unit test, store-once checker in the store buffer testbench, ``top.coalesce_drain``
   * - 7
     - Message passing with fence r,r: the younger load is ready before the invalidation that marks it and retires a stale value.
     - ordering violation
     - A mark withdraws readiness within two cycles, and the status is final for the store check only.
     - pipeline model in ``make model``, ``top.cluster_litmus_mp_fences`` and ``top.cluster_litmus_fences``, ``top.cluster_litmus_mp`` and ``top.cluster_litmus_iriw``
   * - 8
     - A clean S line under upgrade is evicted silently by another fill in its set, and the data-less GrantM then names a line the cache no longer holds.
     - data corruption or hang
     - A way with an upgrade in flight, or reserved for another fill, is never chosen as a victim.
     - ``mshr`` unit tests on victim exclusion, the upgrade variant of the message model in ``make model``
   * - 9
     - A two-entry load status window and a registered round trip cap retirement at one load per cycle.
     - target missed
     - The status port gives a ready index below which every load may retire.
     - ``top.ops_per_cycle`` measurement in ``make test``
   * - 10
     - Two dispatch reads and a read-modify-write update need four accesses a cycle from one-port banks, so updates are dropped and colors never relax.
     - requirement not met
     - Two 1R1W register-file banks with a bit write mask, and an update that changes nothing is not made.
     - ``mdp.three_ports`` and ``mdp.success_equal`` unit tests, predictor update counts in ``top.kernel_spill_loop``
   * - 11
     - A two-cycle retire check that reads the SQ shows a store's effect too late for the status latency.
     - timing failure
     - The check takes one cycle, with the two oldest uncommitted stores staged in registers.
     - ``rchk.back_to_back`` unit test, ``top.retire_store_then_load``. ``make synth``
   * - 12
     - The plan's own fields exceed the per-unit flip-flop guides.
     - budget
     - The guides are set to the counted figures and add up to 23,400, about 600 under the budget.
     - ``make synth`` flip-flop report per unit
   * - 13
     - A drain holds its line in E at TAG and writes it at WB, while a miss to the same set evicts that line silently in between. The drain writes into a way that no longer holds the line, and the committed store is lost.
     - lost store
     - A way with a drain between its TAG lookup and its write is never chosen as a victim.
     - ``dc.drain_victim_tag``, ``dc.drain_victim_data`` and ``dc.drain_victim_wb`` unit tests, pipeline model in ``make model``
   * - 14
     - A dirty line waits in the victim buffer while a load to it misses and sends GetS ahead of the PutM. The L2 still lists this core as owner and grants its old copy, so the load misses the core's own stores.
     - data corruption
     - A GetS or GetM for a line in a victim entry is held until that line's PutAck arrives.
     - ``mshr.victim_hold`` unit test, message model in ``make model``
   * - 15
     - A load crossing a line performs its first part, then waits on a miss for the second. An older store to the first part retires in between and is not checked against the unperformed load.
     - data corruption
     - Each part counts as performed once its bytes are read, and its lanes are checked and marked while the other part waits. The LQ keeps the performed part's lanes and its page number in a side table entry, and the other part replays alone. Both doublewords of a performed split load are checked and both lines are marked, and split loads issue by color. Part 0 of a split load that issued by color retries beside a store in WB that writes one of its bytes. A part performs alone only when the side table has room for its page number, and otherwise the whole load waits and replays.
     - ``rchk.split_load``, ``rchk.part_load``, ``rchk.random``, ``lq.split_part``, ``formal-rchk``, ``formal-lq``, ``agu.split_load``, ``top.misalign_color_random``, ``top.cluster_split_inv_first``, ``top.cluster_split_inv_second``, ``top.misalign_evict_second``, ``top.misalign_store_check``, ``top.misalign_store_check_second`` and ``top.misalign_evict_first``
   * - 16
     - A core spinning on LR keeps renewing the hold on a snoop to the reserved line, so the store that would release the lock never becomes visible.
     - hang
     - An LR does not extend the hold of a snoop that is already waiting, and the snoop is answered when the hold ends.
     - ``dc.snoop_resv`` unit test, pipeline model in ``make model``, ``top.cluster_lr_spin_release``
   * - 17
     - A load after SC.aqrl gets the oldest-at-perform exemption while the store before the SC is still in the store buffer, and retires a value that acquire order forbids.
     - ordering violation
     - The oldest-at-perform bit is set only when no older load is unretired and every older LR, SC and AMO has performed and written back.
     - ``top.cluster_litmus_mp_sc_aqrl`` and ``top.cluster_litmus_sb_sc_aqrl``
   * - 18
     - A core evicts an S line silently and later sends GetM. The L2 takes it for an upgrade, answers without data, and the MSHR waits for data that never comes.
     - hang or data corruption
     - GetM carries a holds-shared bit, and the L2 omits data only when the bit is set and the requester is still listed as a sharer.
     - ``top.getm_after_silent_evict``, L2 model protocol check in ``make test``, message model in ``make model``
   * - 19
     - A store has its data and is next to check. A younger load to its address passes TAG in the cycle before the store's address is written, reads the old value and records it only after the store was checked, so it stays clean and retires a stale value.
     - data corruption
     - A store is checked no earlier than the second cycle after its address writeback, and a load that overlaps a store written back in its TAG cycle retries.
     - ``top.check_issue_offsets``, and ``sq.random_traffic`` and ``sq.atomics``
   * - 20
     - Stores checked ahead of retire set a bit on an older load, or an older store's set bit on a load between two stores is cleared by the younger one.
     - data corruption, spurious flushes
     - A store's check applies only to loads younger than it, and in a pair the younger store's result stands only for loads younger than both.
     - ``top.check_store_load_store``, ``top.check_older_load``, ``rchk.pair_same_byte``, ``rchk.boundary_age`` and ``formal-rchk``
   * - 21
     - The check pointer waits for an AMO to perform, but only checked stores move to the store buffer, so the AMO never performs.
     - hang
     - SC and AMO leave for the store buffer at commit unchecked, the check waits behind each until the buffer presents it performed, and LR is passed at once.
     - ``sq.atomics``, ``top.cluster_lock_lrsc``, ``top.cluster_lock_amo_release`` and ``top.cluster_amoadd_counter``. ``top.atomic_amo_ops``, ``top.atomic_lr_sc`` and ``top.atomic_random``
   * - 22
     - Two cores spin on LR/SC to one line. Each fill's pin holds the other core's snoop, the LR then performs, and a rule that a held snoop is not held again turns off the LR hold, so the snoop takes the line before the SC and both cores fail forever.
     - livelock
     - A waiting snoop counts pin holds and LR holds apart, at most 16 and 64 cycles, so an LR served by the fill still gets its hold.
     - ``dc.snoop_pin_lr`` and ``dc.snoop_resv`` unit tests, ``top.cluster_lock_lrsc_2`` and ``top.cluster_lock_lrsc`` and ``top.cluster_lock_busy``
   * - 23
     - A snoop arrives while a store buffer drain of its line is between TAG and its write. The snoop reads the line and invalidates it, and the drain then writes a line this core no longer owns.
     - lost store
     - No drain is granted in TAG from the cycle a snoop is offered, and the snoop's line slot waits while a granted drain is in DATA, so the drain writes before the snoop compares.
     - ``dc.snoop_drain`` unit test, ``top.cluster_snoop_drain``
   * - 24
     - A snoop meets a dirty line in the victim buffer, after its read and before or after its PutM left, or in the cycles between the victim choice and the read.
     - data corruption
     - A victim entry answers from the read until its PutAck with its data, and the L2 treats the later PutM as stale. A snoop that takes the line before the read cancels the eviction's PutM.
     - ``mshr.snoop_victim``, ``mshr.snoop_cancel`` and ``dc.snoop_victim`` unit tests, ``top.cluster_snoop_victim``
   * - 25
     - SnpInv hits an S line with an upgrade in flight and a performed load to it. The upgrade's GetM still claims the S copy, and the load keeps a value the other core is about to overwrite.
     - data corruption
     - The invalidation clears the MSHR's holds-shared bit and that of a GetM for the line waiting in the request port skid or entering the port (a GetM already offered is answered with data by the L2), and marks every performed load to the line and those in TAG, DATA and WB.
     - ``mshr.snoop_upgrade_same_cycle``, ``mshr.snoop_upgrade_offered``, ``mshr.snoop_upgrade_stalled`` and ``dc.snoop_states`` unit tests, ``top.cluster_inv_mshr_load`` and ``a_req_upgrade_still_shared`` in every top-level run
   * - 26
     - A fill is evicted again, or snooped away, before the oldest load waiting on it has replayed, and the load misses again forever.
     - hang
     - The filled way is pinned for 16 cycles. It is no victim, and snoops to its set wait for at most 16 cycles.
     - ``dc.snoop_pin`` unit test, ``top.cluster_snoop_fill_pin``, ``top.cluster_livelock``
   * - 27
     - SnpShared takes the data of an M line, and a local store then drains into the line as if it still held M.
     - lost store
     - SnpShared leaves the line in S, so the drain sees S in TAG and asks for an upgrade.
     - ``dc.snoop_states`` unit test, ``top.cluster_shared_then_store``
   * - 28
     - A SnpShared for a line in E reads the tags, and the store buffer head that holds the line's way starts its drain before the snoop's state write. The E to M write and the snoop's S write collide, so the store lands in a line that is later dropped silently, or the line stays M while the requester holds S. An eviction of that way chosen in the start cycle overwrites the head's bytes with the fill.
     - lost store, two writable copies
     - The head's known way is no victim, and a drain does not start while a snoop is between its acceptance and its data read. A started drain keeps the snoop slot and the line slot closed until its last doubleword is written.
     - ``dc.drain_pipeline`` unit test, the drain assertions of ``rtl/assert/rdl_dc_checker.sv``, ``top.drain_head_snoop``, ``top.drain_head_victim``, ``top.drain_contested_random``
   * - 29
     - A store's SQ entry holds way 2 of set 9. In the cycle the store moves to a new buffer entry, the eviction of that way is reported, the SQ entry drops its way, but the buffer entry is written with it. Another line fills way 2 in S, and the drain writes the store's bytes into it. The same can happen on the coalescing path and on the head's own lookup.
     - data corruption, lost store
     - Every path that carries a way compares it with the drop report of its cycle and writes it as unknown on a match.
     - ``sq.way_drop``, ``agu.way_drop``, ``sb.way_drop`` and ``sb.lookup_merge`` unit tests, and the way drop property of ``formal-sq``, ``top.drain_way_behind``, ``top.drain_way_coalesce``, ``top.drain_way_lookup``
   * - 30
     - An sd at line offset 0x3C hits way 2 of set s with its first part and way 6 of set s+1 with its second, which overwrites the single way field, so both buffer entries take way 6 and the set-s entry writes its bytes into an unrelated line.
     - data corruption, lost store
     - A store whose two parts lie in different lines records no way, and its entries take a lookup.
     - ``agu.random`` and ``agu.way_drop`` unit cases, ``top.drain_split_store_resident``, ``top.drain_split_store_random``, ``top.drain_way_lookup``, ``top.drain_contested_random``
   * - 31
     - Stores of one word to a new line every third op need a start, a bank read and a merged write each, so one head at a time drains at most a store every three cycles and the mix runs near 1.0 ops a cycle.
     - target missed
     - The drain is a pipeline (start, read, write) that takes a new entry each cycle, in order, and an entry that needs a bank the entry ahead still writes waits a cycle.
     - ``sb.back_to_back`` and ``dc.drain_pipeline`` unit tests, ``top.ops_per_cycle_mixed``, ``top.drain_ops_per_cycle_new_line``
   * - 32
     - The worst path of the synthesis estimate already runs from the DTLB tags through TAG and the victim choice into the PLRU bits. A third pipe adds a comparator load on every DTLB entry, a PLRU touch and a bank mux input, so TAG no longer closes at 400 MHz with a four-cycle load-to-use.
     - timing failure
     - Bank grants use the bank bits known in AG, the ages and the registered hints, never a hit, and PLRU touches are registered and applied in DATA, so TAG ends at the hit way. The DTLB match moves into AG if synthesis still misses.
     - ``make synth`` and ``make pnr`` on the load pipe tree, ``top.load_to_use`` on every slot
   * - 33
     - In basic mode, with dispatch full at two memory ops a cycle and one load held by its color, pipe 2 is idle in every cycle. A monitor that counted its slot would reach the threshold in every window, raise the global color and flush more with the load pipe on than off.
     - spurious flushes, target at risk
     - In each cycle with a color-held load the monitor counts two less the operations entering the pipes, when that is positive.
     - ``agu.monitor`` and ``mdp.monitor_rate`` unit cases, the kernels in basic and aggressive mode with the load pipe on and off (``top.kernel_flush_rate``, ``top.kernel_load_pipe``)
   * - 34
     - Moving ROB tags into 1R1W register files to save flip-flops needs one copy per reader and shows a check at the status port only in the third cycle.
     - area, status latency
     - ROB tags stay in flip-flops. The flip-flops are found by reading snoop data half a line per beat straight into the snoop response register, without a snoop line buffer.
     - ``make synth`` flip-flop count (at most 24,000), ``top.retire_store_then_load``, ``dc.snoop_backpressure``, ``top.pipe2_snoop_backpressure``
   * - 35
     - A young replay takes pipe 0, a store address is parked, a younger load on slot 1 takes pipe 1 and the oldest load, on slot 2, takes pipe 2. Both loads want one bank, pipe order gives it to the younger, and the oldest load retries behind it.
     - starvation of the oldest load
     - Of two loads on one bank the younger yields, by LQ age compares made in AG.
     - ``agu.bank_age`` and ``dc.bank_order`` unit cases, ``top.pipe2_bank_order``
