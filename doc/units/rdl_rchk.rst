rdl_rchk
========

``rdl_rchk`` decides whether a speculatively performed load read the right value. Stores issue fully out of order and loads may perform ahead of older stores whose address is still unknown. Instead of searching the LQ when a store address arrives, every store is compared with the performed loads once it holds its address and data, in program order and ahead of its retire. For each byte that the store and a younger performed load both touch, a different value sets the load's exception bit for that byte and an equal value clears it. A load that ends up with a set bit is replayed at retire. Stores therefore need no ordering among themselves, and a store that rewrites the value a load already read causes no flush. The mechanism is the delayed exception handling with value matching of "Dynamic Memory Disambiguation in the Presence of Out-of-Order Store Issuing", section 3.

The unit also marks performed loads when their line is invalidated or evicted, and it computes the replay decision of every LQ entry from the state that the LQ keeps.

Structure
---------

.. list-table::
   :header-rows: 1
   :widths: 26 16 58

   * - Block
     - Copies
     - Job
   * - staged stores
     - 2
     - the two oldest unchecked stores, held in registers so that the checked stores are never read out of the SQ on the compare path
   * - entry compare (``rdl_rchk_entry``)
     - one per LQ entry
     - age, doubleword and byte match against both staged stores, set and clear masks, setter
   * - line compare
     - one per LQ entry and pipe stage
     - mark on an invalidation or eviction
   * - retire decision
     - one per LQ entry
     - replay bit from exception bits, mark and oldest-at-perform bit

Everything except the staged stores is combinational. The types of the ports are in ``rdl_rchk_pkg``.

Staged stores
-------------

Each cycle the SQ drives, oldest first, the stores that it checks in the next cycle (``sq_rchk_stage_valid_i``, ``sq_rchk_stage_i``, ``sq_rchk_stage_lanes_i``), with any data written in the current cycle applied. A slot is written when its valid bit is high. Slot 1 can be valid only when slot 0 is, and it must hold the younger store, or the second doubleword of a split store whose first doubleword is in slot 0. The two parts of a split store carry the same pointer and different doubleword addresses, so a load is younger than both or than neither, and no load byte is written by both. A flush needs no port of its own, because a checked store that is flushed has checked only loads that are flushed with it.

.. list-table:: Staged store record (``rchk_store_t`` and lanes)
   :header-rows: 1
   :widths: 22 12 66

   * - Field
     - Bits
     - Meaning
   * - ``sq_ptr``
     - 6
     - SQ pointer with wrap bit, used for the age test
   * - ``dw_addr``
     - 37
     - doubleword address PA[39:3]
   * - ``byte_mask``
     - 8
     - bytes of the doubleword that the store writes
   * - ``mdp_index``
     - 12
     - predictor entry of the store
   * - lanes
     - 8 x ``BYTE_WIDTH``
     - store data in byte lanes (lane *i* is byte *i* of the doubleword)

``sq_rchk_check_valid_i`` names the staged stores checked in the current cycle. Bit 0 checks staged slot 0 and bit 1 checks slot 1, and bit 1 is never set without bit 0. A check of an empty slot is ignored. The SQ drives it from a register that repeats the staging valid bits, so it never depends on the retire port.

The check
---------

The LQ drives one record per entry (``lq_rchk_load_i`` and ``lq_rchk_load_lanes_i``): the performed bit, ``sq_boundary``, the doubleword address and byte mask of the first part, the byte mask of the second part, the page-crossing flag, the side table entry, the part field and the value read, in byte lanes. An empty entry must drive ``performed`` low. A checked store affects a load only when the load is performed and younger than the store, which is tested as ``sq_ptr_older(store sq_ptr, load sq_boundary)``.

A load byte belongs to the first part when it is in ``byte_mask`` and to the second part when it is in ``second_mask``. The two masks never share a lane, and ``second_mask`` is 0 for a load inside one doubleword. A store touches a first-part byte when it names the load's doubleword, and a second-part byte when it names the doubleword after it. For a page-crossing load (``page_cross``), the second doubleword is doubleword 0 of the page held in side table entry ``side`` (``lq_rchk_side_ppn_i``) instead. For every byte that the store writes and the load touches in this way, the result is:

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Byte values
     - Set
     - Clear
     - Setter
   * - store byte differs from the loaded byte
     - 1
     - 0
     - this store
   * - store byte equals the loaded byte
     - 0
     - 1
     - none
   * - byte not written, or load older or not performed
     - 0
     - 0
     - none

A split load with one part performed alone sets ``part.valid``, and ``part.second`` when that part is the second. Its ``performed`` bit is high and the mask of the part that has not performed is 0. The side table entry ``side`` then holds the page number of the performed part, and ``dw_addr`` names the doubleword of the other part, whose page offset is valid even while it holds a VA. The performed first part is doubleword ``dw_addr[8:0] - 1`` and the performed second part doubleword ``dw_addr[8:0] + 1`` of the side table page, both modulo the 512 doublewords of a page. Once the other part has performed, its mask is given and ``dw_addr`` is its PA, so that part is matched on ``dw_addr`` like the first part of any other load.

The pair rule and the age rule apply to each byte in the same way, whichever part it belongs to. When two stores are checked in the same cycle and both write a byte of a load that is younger than both, the younger store's result stands for that byte. A load between the two stores takes the older store's result alone. This is the result that the load would have seen had the two stores been checked one after the other. The LQ applies the masks as ``bits = (bits & ~clear) | set``. ``rchk_lq_setter_o`` is valid when any bit of the entry is set in the cycle, and it carries the MDP index of the youngest checked store that set a bit for that entry. The LQ should keep it as the store to blame when the load replays.

For the predictor, ``rchk_mdp_store_set_o`` is high for a checked store that set at least one bit in any entry, counting only the bytes on which its result stands. ``rchk_mdp_store_index_o`` gives the MDP index of each staged store, so the predictor does not need to read it from the SQ.

Timing
------

The second doubleword is not computed for each load. Each staged store instead gives one decrement of its doubleword address, with a prefix borrow, a 9-bit increment of its page offset, and one match of its page number against each side table entry, alone and with doubleword 0 of the page. A load entry then compares its own doubleword address with the store's address and with the decremented address, in parallel, and picks the side table match for a page-crossing load. The marks use a decrement of the event's line address in the same way.

The compare starts from the staged store registers and the LQ's entry flops and ends at the LQ's exception bit flops, so the LQ must write the result at the end of the check cycle. The new bits are then visible from the next cycle, and the status port shows them in the second cycle after the check. A load whose performed bit is written in the check cycle or later is not seen by that check. Such a load passed TAG after the store's address was written, so forwarding or the store buffer gave it the store's bytes.

The check has a budget of about 1.9 ns of the 2.5 ns clock, which leaves 600 ps for the LQ's update logic and setup. The unit is timed with the block by ``make synth``, and no synthesis of the unit alone was run with the shared decrement and the second compare. Its slowest output is ``rchk_mdp_store_set_o``, because it reduces over all entries.

Marks and the retire decision
-----------------------------

An invalidation or eviction arrives as ``dc_rchk_line_event_i`` (valid and line address PA[39:6]). In the same cycle, ``rchk_lq_mark_o`` is high for every performed entry with a part in that line, and the LQ sets its mark bit. The second part of a split load lies in the line after the first part's line when the first doubleword is the last of its line, or in line 0 of the side table page for a page-crossing load. A part performed alone is marked when the event names its side table page and its line there, which is the other part's line or, when the two parts lie in different lines, the line before or after it. The other part of such a load is marked on its own line once it has performed. Loads in the TAG, DATA and WB stages of both pipes are not yet performed, so their line addresses come in on ``agu_rchk_line_valid_i`` and ``agu_rchk_line_i``, indexed by pipe and stage (``MARK_TAG``, ``MARK_DATA``, ``MARK_WB``, and ``MARK_WB_SECOND`` for the second part of a split load in WB). ``rchk_agu_line_mark_o`` returns a mark bit for each, which the pipe carries with the load until it writes back.

``rchk_lq_replay_o`` is computed from the LQ's state alone. An entry replays at retire when any of its exception bits is set, or when it is marked and its oldest-at-perform bit is low. The oldest-at-perform bit is high when no older load, LR or AMO was unretired when the load performed.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 32 8 24 36

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - clock, active-low asynchronous reset
   * - ``sq_rchk_stage_valid_i``
     - in
     - 2
     - staged slot holds a store in the next cycle
   * - ``sq_rchk_stage_i``
     - in
     - 2 x ``rchk_store_t``
     - staged store fields, oldest first
   * - ``sq_rchk_stage_lanes_i``
     - in
     - 2 x 8 x ``BYTE_WIDTH``
     - staged store data
   * - ``sq_rchk_check_valid_i``
     - in
     - 2
     - staged slots checked in this cycle
   * - ``lq_rchk_load_i``
     - in
     - ``LQ_ENTRIES`` x ``rchk_load_t``
     - performed, ``sq_boundary``, doubleword address, both byte masks, page-crossing flag, side table entry
   * - ``lq_rchk_load_lanes_i``
     - in
     - ``LQ_ENTRIES`` x 8 x ``BYTE_WIDTH``
     - loaded bytes
   * - ``lq_rchk_side_ppn_i``
     - in
     - ``SIDE_TABLE_DEPTH`` x 28
     - second page number of each LQ side table entry
   * - ``rchk_lq_set_o``, ``rchk_lq_clear_o``
     - out
     - ``LQ_ENTRIES`` x 8
     - exception bits to set and to clear
   * - ``rchk_lq_setter_o``
     - out
     - ``LQ_ENTRIES`` x ``rchk_setter_t``
     - valid and MDP index of the store that set a bit
   * - ``rchk_mdp_store_set_o``
     - out
     - 2
     - checked store set a bit
   * - ``rchk_mdp_store_index_o``
     - out
     - 2 x 12
     - MDP index of each staged store
   * - ``dc_rchk_line_event_i``
     - in
     - ``rchk_line_event_t``
     - invalidated or evicted line
   * - ``rchk_lq_mark_o``
     - out
     - ``LQ_ENTRIES``
     - mark set for the entry
   * - ``agu_rchk_line_valid_i``, ``agu_rchk_line_i``
     - in
     - 2 x 4, 2 x 4 x 34
     - line address of each pipe stage load
   * - ``rchk_agu_line_mark_o``
     - out
     - 2 x 4
     - mark for each pipe stage load
   * - ``lq_rchk_exception_i``
     - in
     - ``LQ_ENTRIES`` x 8
     - exception bits of each entry
   * - ``lq_rchk_marked_i``, ``lq_rchk_oldest_i``
     - in
     - ``LQ_ENTRIES`` each
     - mark bit and oldest-at-perform bit
   * - ``rchk_lq_replay_o``
     - out
     - ``LQ_ENTRIES``
     - entry must replay at retire

The lanes are separate ports from the record structures because their width depends on ``BYTE_WIDTH``.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 24 20 56

   * - Parameter
     - Default
     - Meaning
   * - ``LQ_ENTRIES``
     - ``LQ_DEPTH`` (32)
     - number of load entries checked
   * - ``BYTE_WIDTH``
     - 8
     - bits per byte lane, reduced for the formal proof

Flip-flops
----------

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 30

   * - Register
     - Bits
     - Copies
     - Reset
   * - ``stage_valid_q``
     - 1
     - 2
     - cleared
   * - ``stage_q`` (pointer, address, mask, MDP index)
     - 63
     - 2
     - none, written with the valid bit
   * - ``stage_lanes_q``
     - 64
     - 2
     - none, written with the valid bit

The unit holds 256 flip-flops, against a guide of 600. The data fields are not reset because they are read only when their valid bit is set.

Verification
------------

``make test-unit-rchk`` builds the testbench in ``build/unit_rchk`` and runs every case with seeds 1, 7 and 23 and random initial register values. Its models of the SQ and the LQ apply the checked stores to each load in program order, with ages by sequence number rather than SQ pointer, and every output is compared with them in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - What it checks
   * - ``random``
     - 20,000 cycles of random stores (10 % split), loads (a quarter split, some across a page, two fifths of those with one part performed alone), flushes, checks and line events over few lines and values, so that matches and mismatches both occur. It needs second-part bytes checked and lines marked, for parts performed alone too.
   * - ``rewrite_match``
     - an equal store clears the bit, also one set by an earlier store
   * - ``partial_overlap``
     - one equal and one different byte give one clear and one set bit
   * - ``pair_same_byte``
     - two stores checked together on one byte, in both orders of equal and different values
   * - ``boundary_age``
     - only younger performed loads to the same doubleword are affected
   * - ``mark_line``
     - a line event marks only performed loads to the line, and the replay decision with and without the oldest-at-perform bit
   * - ``mark_pipe``
     - pipe stage loads are marked only when valid and on the line
   * - ``back_to_back``
     - stores checked in consecutive cycles, then two together
   * - ``split_pair``
     - both doublewords of a split store checked as a pair, each on the loads of its own doubleword
   * - ``split_load``
     - split loads across a line and a page checked on each doubleword with its own lanes and marked from each line
   * - ``part_load``
     - a part performed alone is checked and marked on its own lanes and line, and a waiting part is left out

``rtl/assert/rdl_rchk_checker.sv`` checks the staging and check order of the inputs and the set, clear, setter, per-store, mark and replay rules, including the two order properties of the proof.

``make formal-rchk`` proves the unit by k-induction (depth 3) at ``LQ_ENTRIES`` = 4 and ``BYTE_WIDTH`` = 2 in ``build/formal_rchk``, with bitwuzla, because yices does not finish the base case within the 1,200 s limit. The harness computes the expected result from the youngest checked store that writes each byte, and finds the second doubleword of a split load and a part performed alone from the side table page by its own arithmetic, not the RTL's. It proves the set and clear masks after one or two checked stores, that older and unperformed loads are untouched, the setter and per-store results, the mark rule for entries and pipe stages, and the replay rule. A load older than both stores is untouched, and a load between them takes the older store's result alone. The only assumptions are a reset in the first cycle, that checks name staged slots in order, and that slot 1 holds the younger store or the second doubleword of the store in slot 0. The load records are free, so parts performed alone are included. The cover run (depth 4) reaches paired checks that set and clear bits of one load, marks, loads between the two stores, split stores and loads in both parts, page-crossing loads through side table entry 1, and parts performed alone set, cleared and marked.

Connection
----------

``rdl_top`` instantiates the unit. The SQ drives the staged stores and the check valid bits, and takes back the per-store results. The line event is raised in the cycle after an MSHR eviction is accepted by the cache, when the victim was valid, with the victim tag from the cache's eviction response. Note that a load whose TAG lookup falls in the cycle in which an older store's address is written back does not see that store through forwarding and could perform after the store's check. The AGU makes such a load retry (``WAIT_RETRY``), and the SQ checks a store no earlier than the second cycle after its address writeback. The first part of a split load is recorded one cycle after the part that follows it passed TAG, so the AGU also makes it retry when a store that writes its bytes is in WB while the first part is in DATA.
