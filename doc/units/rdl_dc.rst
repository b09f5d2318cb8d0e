rdl_dc
======

``rdl_dc`` holds the arrays of the 32 KB L1 data cache: tags, MESI state, PLRU bits and data, in 64 sets of 8 ways with 64-byte lines. It answers the tag lookups of the three pipes, arbitrates the eight data banks, runs the drain pipeline of the store buffer, chooses victims and carries out the line operations of the MSHRs and the snoops of ``rdl_coh``. The index bits VA[11:6] lie inside the page offset, so the tags are read before translation completes.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Array
     - Built from
     - Contents
   * - tag copies 0 to 2
     - 8 ``rdl_sram_1p`` of 64 x 28 each
     - PA[39:12], one macro per way. Copy p serves pipe p, and every tag write goes to all three. Snoops and evictions read copy 2, or copy 0 while the load pipe is off.
   * - data banks 0 to 7
     - 2 ``rdl_sram_1p`` of 256 x 64 each
     - doubleword PA[5:3] of every line, ways 0 to 3 in the first macro and 4 to 7 in the second, at ``{set, way[1:0]}``
   * - MESI state
     - flip-flops, 2 bits per line
     - reset to ``MESI_I``
   * - PLRU
     - flip-flops, 7 bits per set
     - tree pseudo-LRU, reset to 0

The unit is split into ``rdl_dc`` (arbitration, drains, snoops, line operations), ``rdl_dc_drain`` (drain pipeline stages, start and reserve rules), ``rdl_dc_state`` (state and PLRU flip-flops), ``rdl_dc_pin`` (fill pins), ``rdl_dc_tag_copy``, ``rdl_dc_bank`` and ``rdl_dc_victim``.

Pipe access
-----------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - AG
     - ``agu_dc_tag_read_valid_ag_i[p]`` reads all eight ways of tag copy p. No read may start while ``dc_agu_tag_block_ag_o[p]`` is high.
   * - TAG
     - the tags are compared with ``agu_dc_lookup_tag_tag_i[p]`` and the state flip-flops of the set are read in this cycle, so a state change after the tag read is seen. ``dc_agu_lookup_tag_o[p]`` gives hit, way and state. A bank request is granted in the same cycle and reads at the end of it.
   * - DATA
     - ``dc_agu_read_data_o[p]`` carries the doubleword of a granted load. The banks of a granted pipe drain see no other access, so their outputs still hold what it read in WB.
   * - WB
     - ``agu_dc_drain_write_valid_wb_i`` merges those outputs with ``sb_dc_drain_data_i`` under ``sb_dc_drain_mask_i``, writes the drain's banks and sets the line to M.

The pipe drain path serves atomics and the lookup of a store buffer head without a known way. The unit tracks each granted pipe drain's set, way and banks through DATA and WB, and the WB write must match them.

A granted load makes its way the most recently used of its set. The set and way are registered at the end of TAG and the PLRU bits updated at the end of DATA, so TAG ends at the hit way. Touches of several pipes to one set are applied in pipe order, so pipe 2 wins a shared node. Drains leave the PLRU bits alone. A victim chosen in the cycle after a grant misses that touch, which is harmless, because PLRU only ranks the ways and a load whose line is evicted is marked by the line gone event.

Bank arbitration
----------------

Each request is granted whole or not at all. A load names one bank, a drain the banks it writes, and the store buffer head's way lookup none. The grants are built from registers, the bank hints (``agu_dc_bank_hint_tag_i``) and the ``yields`` bits that the AGU sets from LQ ages, so they wait for no tag compare, and the request valid, which carries the hit, only gates the pipe's own grant at the end. Banks are given in this order:

#. A line operation slot takes all eight banks, and nothing else is granted.
#. The banks of a pipe drain in DATA or WB and the partial banks of the drain write stage are not free.
#. The banks of a snoop beat are taken from its read until the agent has loaded that beat into its response register (see Snoops).
#. A drain read stage takes its banks, whole or not at all, when it reserves them or when no pipe names one of them in its hint.
#. The pipes share what is left. A pipe contends when none of its hinted banks is taken above and it is not a drain held back by a line request or a snoop, so a request that names no bank is always granted unless a line request or snoop holds it back. Of two contending pipes whose hints share a bank, the one that does not yield wins, the lower pipe when neither yields and neither when both do.

The oldest load therefore reads and younger loads on its bank retry, whichever pipes they are in, and a load hinted on a bank but missing still keeps younger loads off it. A pipe drain request is refused while ``mshr_dc_line_valid_i`` is high and from the cycle a snoop is offered until the agent holds both beats of its data, so no drain looks up a line the MSHRs are about to evict and no dirty line appears after its victim state was reported.

Drain pipeline
--------------

The store buffer offers its next entry with a known way on ``sb_dc_drain_start_valid_i`` (``dc_drain_start_t``: set, way, ``full_banks``, ``partial_banks``, ``reserve``, ``fresh``). ``dc_sb_drain_start_ready_o`` is combinational, and entries start in buffer order, at most one a cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - start
     - the line's state is written to M, and the store buffer closes the entry to coalescing
   * - read
     - the entry takes its full and partial banks from the arbiter, writes its full doublewords and reads its partial ones, and retries the next cycle when refused
   * - write
     - the partial doublewords, still on the macro outputs, are merged with ``sb_dc_drain_data_i`` and written, and ``dc_sb_drain_done_o`` frees the head. The stage never waits.

The entry in the write stage is always the head, and the read stage holds the head, or the entry after it when the write stage is busy, taking its bytes from ``sb_dc_drain_next_data_i``. The read stage refuses banks that the write stage writes, so doublewords are written in entry order. An entry without partial banks passes the write stage without an access.

A start is ready when the read stage is free or moves on, and no snoop is between its acceptance and its data read, no line operation holds the slot, no eviction reports its way drop, no fill writes its tags and state, no pipe drain writes the state in WB and ``mshr_dc_line_valid_i`` is low. Once a snoop has waited three cycles, not counting cycles in which an earlier snoop holds the slot, starts are refused except a ``fresh`` one. ``fresh`` marks a head right after its own lookup found the line in E or M, and from the DATA cycle of that lookup until the drain's last write the line operation slot and the snoop slot stay closed, so the head keeps the line it was just granted. While any stage holds an entry the two slots are not opened.

The read stage reserves its banks when ``reserve`` was set at the start (store buffer full, a fence or atomic waiting), when a snoop or line operation waits, or after 8 cycles of waiting. Loads that meet reserved banks retry.

Way drops
---------

``dc_way_drop_o`` reports the set and way of every line that leaves its way or loses E or M: a fill and a snoop hit of either kind in the cycle of their state write, and an eviction one cycle after its state write, from registers, because the eviction's request arrives late from the victim choice. A store in TAG in the eviction cycle meets the report in DATA, and no drain starts in the cycle of a report, so no way of an evicted line is used after the write. At most one report falls in a cycle, and a drain's own write to M and an upgrade are not reported.

Line operations
---------------

The MSHRs send one operation at a time on ``mshr_dc_line_valid_i`` (``dc_line_req_t``) and hold it stable until ``dc_mshr_line_ready_o``. Ready is a register, raised in the cycle after the request is first seen unless a pipe drain is in DATA, and never in two consecutive cycles. The accept cycle A is the line operation slot, which owns all eight banks.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Operation
     - Effect
   * - ``LINE_EVICT``
     - state I at the end of A. Tag copy 2 (copy 0 while the load pipe is off) is read in A, and the banks are read when the line was M. The response in A+1 carries the tag, the old state and the data, which is valid only for M.
   * - ``LINE_FILL``
     - the 512 data bits are written in A, the tag into all three copies and the state in A+1, and ``dc_mshr_line_done_o`` pulses in A+2
   * - ``LINE_UPGRADE``
     - state M at the end of A, done in A+1

``dc_agu_tag_block_ag_o`` comes from registers. Bit 2 is high in the accept cycle of an eviction (bit 0 while the load pipe is off), and all three bits in the tag write cycle of a fill. The copy is chosen from ``top_dc_load_pipe_enable_i`` when the slot is granted and kept until the eviction response, so a change of the enable never splits an eviction or a snoop between copies. A fill writes its data before the tag that validates the way, and a pipe whose tag read came before A+1 still sees the old state, so no load hits a half-written line.

Snoops
------

``rdl_coh`` offers a snoop on ``coh_dc_snoop_valid_i`` and holds it until answered. The snoop takes the line slot ahead of an MSHR request. ``dc_coh_snoop_accept_o`` is high in S0, the cycle before the slot. The snoop reads tag copy 2 and blocks pipe 2's tag read, or copy 0 and pipe 0 while the load pipe is off.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Effect
   * - S1
     - the tag copy reads the set
   * - S2
     - tags compared, and a hit writes I for ``SNOOP_INV`` or S for ``SNOOP_SHARED``. No other state write or slot falls in S2.
   * - S3
     - ``dc_coh_snoop_result_valid_o`` with the old state (I on a miss). A hit in M reads banks 0 to 3 (beat 0), and a ``SNOOP_INV`` hit raises ``dc_top_line_gone_valid_o`` and ``dc_mshr_snoop_inv_valid_o``.
   * - S4
     - banks 4 to 7 are read (beat 1), and ``dc_coh_snoop_data_o[255:0]`` carries beat 0
   * - S5
     - ``dc_coh_snoop_data_o[511:256]`` carries beat 1

The banks of a beat are not accessed again until the agent reports the beat taken on ``coh_dc_snoop_data_wait_i`` (bit b for beat b, from registers), so the macro outputs hold the beat while the response register is held and no line buffer is needed. Loads to those banks retry meanwhile, and loads to the other four banks are served. Without backpressure banks 0 to 3 are taken in S3 only and banks 4 to 7 in S4 and S5. The line slot and the snoop slot stay closed until the agent holds both beats, because a line operation or a drain would overwrite the bank outputs. A snoop that finds no M line opens the next slot in S4 at the earliest. A pipe in TAG in S2 still hits with the old state, and the line gone event marks it in DATA. The line gone output also reports evictions of valid lines, in the cycle of the eviction response.

Each fill pins its set and way for 16 cycles from the cycle after its tag and state write. A pinned way is never a victim, and ``dc_coh_snoop_pinned_o`` is high while the snoop's set holds one. Eight pins are used in turn, enough because fills are at least two cycles apart.

Victim choice
-------------

The victim answer is combinational from the state and PLRU of ``mshr_dc_victim_set_i``. A way is excluded when it is set in ``mshr_dc_victim_exclude_i``, pinned, the known way of the store buffer head (``sb_dc_head_way_i``), the way of a pipe drain from its TAG request to its WB write, or the way of an entry in the drain pipeline.

#. The lowest allowed invalid way is chosen if there is one.
#. Otherwise the PLRU tree is walked from the root (node 0, nodes 1 and 2 for ways 0 to 3 and 4 to 7, nodes 3 to 6 for the pairs). A node bit of 1 points at the upper half, and the walk turns to the other half where the pointed one holds no allowed way.
#. Valid is low when every way is excluded.

A touch of way w sets node 0 to ``~w[2]``, node ``1 + w[2]`` to ``~w[1]`` and node ``3 + w[2:1]`` to ``~w[0]``.

Registers and RAMs
------------------

.. list-table::
   :header-rows: 1
   :widths: 58 20 22

   * - Register
     - Reset
     - Bits
   * - ``state_q``
     - ``MESI_I``
     - 1,024
   * - ``plru_q``
     - 0
     - 448
   * - pipe drain tracking (``drain_data_q``, ``drain_wb_q``)
     - valid bits
     - 36
   * - ``fill_tag_q``
     - valid bit
     - 40
   * - ``u_drain``: read stage, write stage, snoop wait count
     - valid bits and counts
     - 51
   * - ``plru_touch_data_q``, ``plru_set_data_q``, ``plru_way_data_q``
     - valid bits
     - 30
   * - ``tag_set_tag_q``, ``data_bank_data_q``, bank macro select
     - none
     - 35
   * - ``evict_resp_q``, ``evict_set_q``
     - valid bit
     - 12
   * - ``line_slot_q``, ``tag_block_q``, ``line_done_q``
     - 0
     - 5
   * - ``side_copy_q``, tag copy of the snoop or eviction
     - 0
     - 2
   * - snoop stages, ``snoop_slot_q`` to ``snoop_result_valid_q``
     - 0
     - 5
   * - ``snoop_state_q``, ``snoop_way_q``
     - none
     - 5
   * - pins: valid, timer and next, set and way
     - valid, timer, next
     - 115
   * - total
     -
     - 1,808

Nothing read from a macro is used before it was written, because every line is invalid after reset. ``rdl_sram_1p`` (one access a cycle, no write mask) and ``rdl_rf_1r1w`` (one read and one masked write a cycle) map shapes onto ASAP7 macros, read data in the next cycle, and a larger shape without a macro stops elaboration.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Wrapper and shape
     - Macro
     - Use
   * - ``rdl_sram_1p`` 256 x 64
     - ``fakeram_256x64``
     - data banks, 16 instances
   * - ``rdl_sram_1p`` 64 x 28
     - ``fakeram7_64x28``
     - tags, 24 instances
   * - ``rdl_rf_1r1w`` 64 x 64
     - ``fakeregfile_64x64``
     - predictor tables
   * - up to 4,096 bits
     - flip-flops
     -

The simulation models in ``rtl/models`` return unknown data for a word never written, for a single-port read port after a write, and for a register file read of the word written on the same edge. Synthesis uses the macros' own libraries. The arrays have no parity or ECC.

Checker and testbench
---------------------

``rtl/assert/rdl_dc_checker.sv`` asserts that no tag read starts on a blocked port, that hits are one-hot, that no bank goes to two users, that no load is granted a bank that an older load in another pipe requests, that the AGU orders every pair of requesting loads one way, that the oldest load is granted when nothing outside the pipes holds its bank, that a request naming no bank is granted unless a line request or snoop holds it back, that a fill writes every tag copy and every copy returns the tags the fills wrote, that snoops read the copy the load pipe enable chooses, that the banks of a snoop beat go to no pipe until the beat is taken, that line requests stay stable, that a fill goes into an invalid way that no drain uses and leaves no duplicate tag, that no excluded way is chosen, that snoop state writes and reads meet no other access, that a drain starts only on a line in E or M and finds it in M in its read and write stages, that no snoop or line operation meets a drain in the pipeline, and that every pipe request lies inside its hint.

``make test-unit-dc`` runs every case on seeds 1, 7 and 23 from a random state. The bench models tags, states, PLRU and data, drives the three pipes, drains, line operations and victim queries, and compares every output in every cycle. Each operation carries a random LQ age, from which the bench derives the yields and expects grants by the pair rule. The random cases toggle the load pipe enable and send one drain in four with no bank, and ``line_ops`` must see evictions on tag copies 2 and 0. Each case fails unless it reaches its events.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Case
     - Traffic
   * - ``basic``
     - light traffic on four sets
   * - ``conflict``
     - the three pipes on two sets and two banks, frequent drains
   * - ``line_ops``
     - many misses, evictions, upgrades and excluded ways under backpressure
   * - ``random``
     - mixed traffic on sixteen sets, without snoops
   * - ``reset``
     - mixed traffic with resets
   * - ``drain_pipeline``
     - the bench as store buffer with up to four entries on lines held in E or M, back-to-back starts, partial merges, waiting and reserving read stages, and the head's way kept from a victim choice
   * - ``drain_victim_tag``, ``drain_victim_data``, ``drain_victim_wb``
     - a victim query aimed at the way of a pipe drain in TAG, DATA and WB
   * - ``bank_order``
     - two loads on each pair of pipes and three loads on one bank of a full set, in every age order, six times on random sets and banks. The oldest must be granted with its data checked in DATA, and the others refused.
   * - ``plru_three``
     - three loads to one set on distinct banks in one cycle, 40 times, with the PLRU bits and the victim compared with the model in TAG, DATA and the cycle after
   * - ``snoop_*``
     - snoops with ``rdl_coh`` (``tb_rdl_coh_snoop``), listed in :doc:`rdl_coh`
   * - ``ram``
     - both wrappers in every shape against a memory model (``tb_rdl_ram``)
