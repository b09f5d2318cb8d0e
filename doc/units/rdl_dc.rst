rdl_dc
======

``rdl_dc`` holds the arrays of the 32 KB L1 data cache: tags, MESI state, PLRU bits and data. It answers tag lookups for both address pipes, arbitrates the eight data banks, writes store buffer drains into the banks, chooses victims and carries out the line operations of the MSHRs. The cache has 64 sets of 8 ways with 64-byte lines. Because the index bits VA[11:6] lie inside the page offset, they equal PA[11:6], so you can read the tags before translation completes.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Array
     - Built from
     - Contents
   * - Tag copy 0 and 1
     - 8 ``rdl_sram_1p`` of 64 x 28 each
     - PA[39:12] of every line, one macro per way. Copy ``p`` serves pipe ``p``.
   * - Data banks 0 to 7
     - 2 ``rdl_sram_1p`` of 256 x 64 each
     - Doubleword PA[5:3] of every line. Ways 0 to 3 sit in the first macro and ways 4 to 7 in the second, at address ``{set, way[1:0]}``.
   * - MESI state
     - flip-flops, 2 bits per line
     - ``mesi_e`` of all 512 lines, reset to ``MESI_I``
   * - PLRU
     - flip-flops, 7 bits per set
     - tree pseudo-LRU, reset to 0

The module is split into ``rdl_dc`` (arbitration, drains, snoops and line operations), ``rdl_dc_drain`` (the stage registers of the drain pipeline and its start and reserve rules), ``rdl_dc_state`` (the MESI state and PLRU flops with their write port and PLRU update), ``rdl_dc_pin`` (the fill pins), ``rdl_dc_tag_copy`` (one tag copy with its port select), ``rdl_dc_bank`` (one data bank) and ``rdl_dc_victim`` (the combinational victim choice).

Store buffer entries drain beside the pipes through a three-stage pipeline in ``rdl_dc_drain``, described below. The pipe path of a drain remains for atomics and for the lookup of a store buffer head whose way is unknown. That path keeps no copy of the doublewords it read. Its banks are held idle in its DATA cycle, so their macro outputs still show those doublewords in WB, where they are merged with the atomic's bytes and written back.

Pipe timing
-----------

Each pipe uses the cache in four stages.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work in ``rdl_dc``
   * - AG
     - ``agu_dc_tag_read_valid_ag_i[p]`` reads all eight ways of tag copy ``p`` at ``agu_dc_tag_read_set_ag_i[p]``. You must not start a read while ``dc_agu_tag_block_ag_o[p]`` is high.
   * - TAG
     - The eight tags are compared with ``agu_dc_lookup_tag_tag_i[p]``, and the state flops of the set are read in this cycle, so a state change made after the tag read is seen. ``dc_agu_lookup_tag_o[p]`` gives hit, way and state. A bank request is granted in the same cycle, and a granted request reads its banks at the end of the cycle.
   * - DATA
     - ``dc_agu_read_data_o[p]`` carries the doubleword of a granted load. A granted drain's banks see no other access, so their outputs hold the doublewords it read.
   * - WB
     - ``agu_dc_drain_write_valid_wb_i`` merges the bank outputs with ``sb_dc_drain_data_i`` under ``sb_dc_drain_mask_i`` (bit ``i`` selects byte ``i`` of the line), writes every bank in ``banks`` and sets the line to ``MESI_M``.

The lookup result is meaningful only in the cycle after a tag read. A lookup hits on a way whose state is not ``MESI_I`` and whose tag matches. The read data is meaningful only in the cycle after a grant of a load.

Bank arbitration
----------------

Every request is granted whole or not at all. A load names exactly one bank, and a drain names the banks it writes. Banks are taken in this order:

#. A line operation slot (see below) takes all eight banks. No request is granted in that cycle.
#. The banks of a pipe drain in its DATA and WB cycles, and the partly written banks of the drain pipeline's write stage, are not free for a read.
#. A drain read stage that reserves its banks takes them next, whole or not at all, and a drain read stage granted by the last item below keeps them from the pipes too.
#. Pipe 0 is granted if its banks are free, then pipe 1 if its banks are free of the above and of pipe 0's.
#. A drain read stage that does not reserve takes its banks if they are free of the first two items and neither pipe names one of them in its hint.

#. A snoop data read in its cycle takes all eight banks, as the slot does.

A drain request is also refused while ``mshr_dc_line_valid_i`` is high, and from the cycle a snoop is offered until its data read. This keeps a drain from looking up a line that the MSHRs are about to evict, and it keeps a dirty line from appearing after its victim state was reported. The drain tries again through AG.

A granted load updates the PLRU bits of the request's set to make its way the most recently used. When both pipes update the same set in one cycle, pipe 1's update is applied on top of pipe 0's. Drains do not change the PLRU bits.

Drains can follow one another in consecutive cycles. The unit tracks each granted drain's set, way and banks through DATA and WB, and the WB write must name the same set, way and banks. Because those banks are busy for reads, a drain in DATA and one in WB never share a bank, and a later drain to the same doubleword reads it only after the earlier drain has written it.

Drain pipeline
--------------

The store buffer offers its next entry whose way is known on ``sb_dc_drain_start_valid_i`` with ``dc_drain_start_t``: set, way, the banks whose doublewords the entry writes in full (``full_banks``), the banks it writes in part (``partial_banks``), ``reserve`` and ``fresh``. ``dc_sb_drain_start_ready_o`` is combinational, and the entry starts in a cycle in which both are high. Entries start in buffer order, at most one a cycle.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - start
     - The state of the line is written to ``MESI_M``. The store buffer closes the entry to coalescing.
   * - read
     - The entry takes the banks in ``full_banks`` or ``partial_banks`` from the arbiter. It writes its full doublewords and reads its partial ones. When the arbiter refuses, the entry stays in the stage and tries again the next cycle.
   * - write
     - The partial doublewords, still on the macro outputs, are merged with ``sb_dc_drain_data_i`` under ``sb_dc_drain_mask_i`` and written. ``dc_sb_drain_done_o`` frees the head entry at the end of the cycle. The stage never waits, because no other access is granted to its banks.

The entry in the write stage is always the store buffer head, and the entry in the read stage is the head when the write stage is empty and the entry after it otherwise. The read stage therefore writes its full doublewords from ``sb_dc_drain_data_i`` or from ``sb_dc_drain_next_data_i``, the bytes of the entry after the head. An entry with no partial bank passes the write stage without an access. The read stage refuses banks that the write stage writes in that cycle, so entries write each doubleword in order, and a later entry reads a doubleword only after the entry ahead has written it.

A start is ready when the read stage is empty or moves on in that cycle, no snoop is between its acceptance and its data read, no line operation holds the slot, no eviction reports its way drop, no fill writes its tags and state, and no pipe drain writes the state array in WB. A start is also refused while ``mshr_dc_line_valid_i`` is high, and once a snoop has waited three cycles, not counting the cycles in which an earlier snoop holds the slot, except when ``fresh`` is set. ``fresh`` marks the head right after its own lookup found the line in E or M. From the DATA cycle of that lookup until the last write of the drain, the line operation slot and the snoop slot stay closed, so the head keeps the line it was just granted.

The read stage reserves its banks when ``reserve`` was set at the start (store buffer full, fence or atomic waiting), when a snoop or line operation waits, or after it has waited 8 cycles. Loads that meet reserved banks get no grant and retry. While any stage holds an entry, the line operation slot and the snoop slot are not opened.

Way drops
---------

``dc_way_drop_o`` reports the set and way of every line that leaves its way or loses E or M: a fill and a snoop that hits (``SNOOP_INV`` and ``SNOOP_SHARED``, whatever state the line had) in the cycle of their state write, and an eviction one cycle after its state write, in the cycle of its response. The eviction's report comes from registers, because the line request arrives late in its cycle from the victim choice. A store in TAG in the cycle of the eviction read the state before the write, and it meets the report in DATA, and no drain starts in the cycle of the report, so no way of the evicted line is used after the write. At most one report falls in a cycle. The drain's own write to ``MESI_M`` and an upgrade are not reported.

Line operations
---------------

The MSHRs send one line operation at a time on ``mshr_dc_line_valid_i`` with ``dc_line_req_t``. You must hold valid and the whole request stable until ``dc_mshr_line_ready_o``. Ready is a register. It is raised in the cycle after the request is first seen, unless a drain is in its DATA cycle, and the operation is taken in the cycle in which ready is high. That cycle is called the line operation slot. The slot owns all eight banks, and a fill writes or an eviction reads in it without waiting on arbitration. Ready never rises in two consecutive cycles, so an operation takes at least two cycles of valid.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Operation
     - Effect, counted from the accept cycle A
   * - ``LINE_EVICT``
     - The line's state becomes ``MESI_I`` at the end of A. Tag copy 1 is read in A, and all eight banks are read in A when the line was ``MESI_M``. ``dc_mshr_line_resp_valid_o`` is high in A+1 with the tag, the old state and the data. The tag is always valid. The data is valid only when the state is ``MESI_M``.
   * - ``LINE_FILL``
     - The 512 data bits are written into the way's macro of all eight banks in A. The tag is written into both copies and the state into the flops in A+1. ``dc_mshr_line_done_o`` pulses in A+2.
   * - ``LINE_UPGRADE``
     - The state becomes ``MESI_M`` at the end of A. ``dc_mshr_line_done_o`` pulses in A+1.

``dc_agu_tag_block_ag_o`` is driven from registers. Bit 1 is high in the accept cycle of an eviction, and both bits are high in the tag write cycle of a fill. A fill writes its data in A, before the tag that makes the way valid, and a pipe whose tag read came before A+1 still sees the old state in TAG, so it cannot hit on a half-written line.

Snoops
------

``rdl_coh`` offers a snoop on ``coh_dc_snoop_valid_i`` and holds ``coh_dc_snoop_i`` stable until the snoop has been answered. The snoop takes the line slot ahead of an MSHR request, which then waits. ``dc_coh_snoop_accept_o`` is high in the cycle before the slot, S0 below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Effect
   * - S1
     - The slot. Tag copy 1 reads the whole set, and pipe 1's tag read is blocked.
   * - S2
     - The tags are compared with the state flops. A hit writes I for ``SNOOP_INV`` and S for ``SNOOP_SHARED`` at the end of S2. No other state write and no slot can fall in S2.
   * - S3
     - ``dc_coh_snoop_result_valid_o`` is high with the old state, I on a miss. A hit in M reads all eight banks. A ``SNOOP_INV`` that hit raises ``dc_top_line_gone_valid_o`` and ``dc_mshr_snoop_inv_valid_o`` with the snoop's line.
   * - S4
     - ``dc_coh_snoop_data_o`` carries the line read in S3.

The next slot opens in S4 at the earliest. A pipe in TAG in S2 still hits the line with its old state and reads it, and it is marked by the line gone event in S3, when it is in DATA.

The line gone output also reports evictions, in the cycle of ``dc_mshr_line_resp_valid_o``, when the evicted line was valid.

Fill pins
---------

Each fill pins its set and way for 16 cycles, starting in the cycle after its tag and state write. A pinned way is excluded from the victim choice, and ``dc_coh_snoop_pinned_o`` is high while the set of ``coh_dc_snoop_i`` holds a pinned way. Eight pins are taken in turn, which is enough because fills are at least two cycles apart.

Victim choice
-------------

``dc_mshr_victim_valid_o``, ``dc_mshr_victim_way_o`` and ``dc_mshr_victim_state_o`` are combinational from the state and PLRU flops of ``mshr_dc_victim_set_i``. A way is allowed unless it is set in ``mshr_dc_victim_exclude_i``, is pinned, is the known way of the store buffer head (``sb_dc_head_way_i``), is the way of a pipe drain between its TAG lookup and its WB write, or is the way of an entry in the drain pipeline. The pipe drain in TAG is taken from the bank request, whether it is granted or not.

#. If any allowed way is invalid, the lowest such way is chosen.
#. Otherwise the PLRU tree is walked from the root. Node 0 is the root, nodes 1 and 2 cover ways 0 to 3 and 4 to 7, and nodes 3 to 6 cover the way pairs in order. A node bit of 1 points at the upper half of its subtree. Where the pointed half holds no allowed way, the walk turns to the other half.
#. Valid is low when every way is excluded.

A touch of way ``w`` sets node 0 to ``~w[2]``, node ``1 + w[2]`` to ``~w[1]`` and node ``3 + w[2:1]`` to ``~w[0]``.

Ports
-----

The port list is the one wired in ``rdl_top``.

.. list-table::
   :header-rows: 1
   :widths: 38 8 54

   * - Port
     - Dir
     - Meaning
   * - ``dc_agu_tag_block_ag_o[p]``
     - out
     - tag copy ``p`` is in use by the cache in this cycle
   * - ``agu_dc_tag_read_valid_ag_i[p]``, ``agu_dc_tag_read_set_ag_i[p]``
     - in
     - tag read in AG
   * - ``agu_dc_lookup_tag_tag_i[p]``
     - in
     - PA[39:12] to compare in TAG
   * - ``dc_agu_lookup_tag_o[p]``
     - out
     - ``dc_lookup_t`` hit, way and state
   * - ``agu_dc_bank_req_valid_tag_i[p]``, ``agu_dc_bank_req_tag_i[p]``
     - in
     - ``dc_bank_req_t`` banks, set, way and drain flag
   * - ``agu_dc_bank_hint_tag_i[p]``
     - in
     - every bank the operation in TAG may request, from registers. A request must lie inside its hint
   * - ``dc_agu_bank_grant_tag_o[p]``
     - out
     - the request reads its banks at the end of TAG
   * - ``dc_agu_read_data_o[p]``
     - out
     - load doubleword in DATA
   * - ``agu_dc_drain_write_valid_wb_i``, ``agu_dc_drain_write_wb_i``
     - in
     - ``dc_drain_write_t`` drain write in WB
   * - ``sb_dc_drain_data_i``, ``sb_dc_drain_mask_i``
     - in
     - store bytes and byte mask of the draining line
   * - ``sb_dc_drain_start_valid_i``, ``sb_dc_drain_start_i``, ``dc_sb_drain_start_ready_o``
     - in, in, out
     - ``dc_drain_start_t`` drain start beside the pipes
   * - ``sb_dc_drain_next_data_i``
     - in
     - bytes of the entry after the head, for a read stage behind the write stage
   * - ``dc_sb_drain_done_o``
     - out
     - the head's last doubleword is written in this cycle
   * - ``sb_dc_head_way_i``
     - in
     - ``dc_way_drop_t`` set and way of the head while its way is known, never a victim
   * - ``dc_way_drop_o``
     - out
     - ``dc_way_drop_t`` line that left its way or lost E or M in this cycle
   * - ``mshr_dc_victim_set_i``, ``mshr_dc_victim_exclude_i``
     - in
     - victim query
   * - ``dc_mshr_victim_valid_o``, ``dc_mshr_victim_way_o``, ``dc_mshr_victim_state_o``
     - out
     - victim answer in the same cycle
   * - ``mshr_dc_line_valid_i``, ``mshr_dc_line_i``
     - in
     - ``dc_line_req_t`` line operation
   * - ``dc_mshr_line_ready_o``
     - out
     - the operation is taken in this cycle
   * - ``dc_mshr_line_resp_valid_o``, ``dc_mshr_line_resp_o``
     - out
     - ``dc_line_resp_t`` eviction response
   * - ``dc_mshr_line_done_o``
     - out
     - fill or upgrade complete
   * - ``coh_dc_snoop_valid_i``, ``coh_dc_snoop_i``
     - in
     - snoop offered by the agent
   * - ``dc_coh_snoop_accept_o``
     - out
     - the snoop takes the slot in the next cycle
   * - ``dc_coh_snoop_pinned_o``
     - out
     - the snoop's set holds a pinned way
   * - ``dc_coh_snoop_result_valid_o``, ``dc_coh_snoop_state_o``
     - out
     - state the snoop found (S3)
   * - ``dc_coh_snoop_data_o``
     - out
     - bank read data (S4 of a snoop)
   * - ``dc_top_line_gone_valid_o``, ``dc_top_line_gone_o``
     - out
     - a valid line was evicted or invalidated by a snoop
   * - ``dc_mshr_snoop_inv_valid_o``, ``dc_mshr_snoop_inv_line_o``
     - out
     - a ``SNOOP_INV`` removed the line

Registers
---------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Register
     - Reset
     - Bits
   * - ``state_q``, MESI state
     - ``MESI_I``
     - 1,024
   * - ``plru_q``, PLRU bits
     - 0
     - 448
   * - ``drain_data_q``, ``drain_wb_q`` and their valid bits
     - valid bits only
     - 36
   * - ``fill_tag_q`` and its valid bit
     - valid bit only
     - 40
   * - ``u_drain``: read stage (valid, reserve, set, way, full and partial banks, wait count), write stage (valid, set, way, banks), snoop wait count
     - valid bits and counts
     - 51
   * - ``tag_set_tag_q``, ``data_bank_data_q``, bank macro select
     - none
     - 26
   * - ``evict_resp_q``, ``evict_set_q`` and the valid bit
     - valid bit only
     - 12
   * - ``line_slot_q``, ``tag_block_q``, ``line_done_q``
     - 0
     - 4
   * - ``snoop_slot_q``, ``snoop_compare_q``, ``snoop_read_q``, ``snoop_result_valid_q``
     - 0
     - 4
   * - ``snoop_state_q``, ``snoop_way_q``
     - none
     - 5
   * - ``pin_valid_q``, ``pin_timer_q``, ``pin_next_q``
     - 0
     - 43
   * - ``pin_set_q``, ``pin_way_q``
     - none
     - 72
   * - Total
     -
     - 1,765

The counts are taken from the RTL. Synthesis merges the fill tag valid bit with bit 0 of ``tag_block_q``, which is the same signal. The eviction set register is part of this unit. The SRAM contents are never relied on. After reset every line is invalid, so nothing read from a macro is used before it was written.

RAM wrappers
------------

``rdl_sram_1p`` (one access per cycle, read data in the next cycle, no write mask) and ``rdl_rf_1r1w`` (one read and one masked write per cycle, read data in the next cycle) map the shapes the design uses onto ASAP7 macros.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Wrapper and shape
     - Macro
     - Use
   * - ``rdl_sram_1p`` 256 x 64
     - ``fakeram_256x64``
     - data banks, 16 instances
   * - ``rdl_sram_1p`` 64 x 28
     - ``fakeram7_64x28``
     - tags, 16 instances
   * - ``rdl_rf_1r1w`` 64 x 64
     - ``fakeregfile_64x64``
     - predictor tables
   * - any other shape up to 4,096 bits
     - flip-flops inside the wrapper
     -

A larger shape without a macro stops elaboration. The simulation models in ``rtl/models`` return unknown data for a word that was never written, for the read port of a single-port macro after a write, and for a register file read of the word written in the same cycle. Do not rely on any of these. The models are for simulation only, and synthesis uses the macros' own libraries.

Assertions
----------

``rtl/assert/rdl_dc_checker.sv`` is bound into ``rdl_dc``. It checks that no tag read starts on a blocked port, that the hit vector is one-hot or empty, that no bank goes to two readers or to a reader while a drain writes it or a line operation owns it, that pipe 0 wins when its banks are free, that a drain in DATA and one in WB never share a bank and the WB write matches the tracked drain, that a line request stays stable until ready, that a fill goes into an invalid way that no drain is using, that no two valid ways of a set hold the same tag after a fill, and that the victim is never an excluded way. For snoops it checks that no drain is granted while one is pending, that the snoop's state write and data read meet no other state write, line operation or bank grant, and that snoop and eviction never report a line in the same cycle. For the drain pipeline it checks that a drain starts only on a line held in E or M, that the read and write stages find their line in M, that their banks are granted to no pipe, pipe drain, line operation or snoop read in their cycle, that a write follows a granted read, that no snoop or line operation meets a drain in the pipeline, and that a way in the pipeline is never the victim. It also checks that every pipe request lies inside its hint.

Testing
-------

Run ``make -f dv/unit/dc/unit.mk test-unit-dc`` from the repository root. It builds the testbenches with Verilator into ``$(BUILD)/unit_dc`` and runs every cache case with seeds 1, 7 and 23 and random initial state. The testbench keeps its own model of tags, states, PLRU bits and line data. It drives random tag reads, lookups and bank requests on both pipes, drains, evictions, fills, upgrades and victim queries, and compares lookups, grants, read data, victims, ready, blocks, responses, done pulses and way drops every cycle. The drain pipeline's grants are taken from the unit in the ``drain_pipeline`` case, and the rules for them are checked by the assertions. Each case fails unless it reaches the events listed for it.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Case
     - Traffic
   * - ``basic``
     - light traffic on four sets
   * - ``conflict``
     - both pipes busy on two sets and two banks, frequent drains
   * - ``line_ops``
     - many misses, evictions, upgrades and excluded ways, line requests held by backpressure
   * - ``random``
     - mixed traffic on sixteen sets
   * - ``reset``
     - mixed traffic with resets in the middle of it
   * - ``drain_pipeline``
     - the testbench acts as the store buffer and opens up to four entries on lines its model holds in E or M, with full and partial doublewords, random reserve and fresh bits, beside loads on three sets. It applies the full doublewords in the cycle the read stage is granted and the merged ones at ``dc_sb_drain_done_o``, so every later load is checked against the written bytes, and it adds the reserved read banks and the write banks to its expected grants. An entry whose way is dropped before it starts is withdrawn. The case fails unless drains start back to back, merge partial doublewords, wait in the read stage and reserve their banks, and unless the head's way was kept from a victim choice that would otherwise have taken it
   * - ``snoop_*``
     - snoops with ``rdl_coh`` (testbench ``tb_rdl_coh_snoop``, seeds 5 and 6), listed in :doc:`rdl_coh`
   * - ``ram``
     - random reads and writes on both wrappers, for the three macro shapes and two flip-flop shapes, checked against a memory model (testbench ``tb_rdl_ram``, one seed)

Limitations
-----------

The random testbench does not send snoops, which have their own testbench. Line operations are taken one at a time, with at least two cycles each. There is no parity or ECC on the arrays.
