rdl_rchk
========

``rdl_rchk`` decides whether a speculatively performed load read the right value. Stores issue fully out of order, and loads may perform ahead of older stores whose address is unknown. Instead of searching the LQ when a store address arrives, every store is compared with the performed loads once it holds its address and data, in program order and ahead of its retire. For each byte that the store and a younger performed load both touch, a different value sets the load's exception bit for that byte and an equal value clears it, and a load left with a set bit replays at retire. A store that rewrites the value a load already read causes no flush. This is the delayed exception handling with value matching of *Dynamic Memory Disambiguation in the Presence of Out-of-Order Store Issuing*, section 3.

The unit also marks performed loads whose line is invalidated or evicted, and computes the replay decision of every LQ entry. Only the two staged stores are registers, and the port types are in ``rdl_rchk_pkg``.

Staged stores
-------------

Each cycle the SQ drives, oldest first, the stores checked in the next cycle (``sq_rchk_stage_valid_i``, ``sq_rchk_stage_i``, ``sq_rchk_stage_lanes_i``), with data written in the current cycle applied. They are held in registers so that the compare path never reads the SQ. Slot 1 is valid only with slot 0 and holds the younger store, or the second doubleword of a split store in slot 0. Both parts carry the same pointer, so a load is younger than both or neither, and no load byte is written by both. A flush needs no port, because a flushed store has checked only loads that are flushed with it.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Field
     - Bits
     - Meaning
   * - ``sq_ptr``
     - 6
     - SQ pointer with wrap bit, for the age test
   * - ``dw_addr``
     - 37
     - doubleword address PA[39:3]
   * - ``byte_mask``
     - 8
     - bytes the store writes
   * - ``mdp_index``
     - 12
     - predictor entry of the store
   * - lanes
     - 8 x ``BYTE_WIDTH``
     - store data, lane i is byte i of the doubleword

``sq_rchk_check_valid_i`` names the staged slots checked in the current cycle, bit 1 never without bit 0. The SQ drives it from a register that repeats the staging bits, so it never depends on the retire port. The unit holds 256 flip-flops (two valid bits, reset, and two records of 63 bits and 64 lane bits, not reset).

The check
---------

The LQ drives one record per entry (``lq_rchk_load_i``, ``lq_rchk_load_lanes_i``): performed bit, ``sq_boundary``, doubleword address and mask of the first part, mask of the second part, page-crossing flag, side table entry, part field and the value read. A free entry must drive ``performed`` low. A store affects a load only when the load is performed and ``sq_ptr_older(store sq_ptr, load sq_boundary)`` holds.

A byte in ``byte_mask`` belongs to the first part and one in ``second_mask`` to the second. The masks never share a lane, and ``second_mask`` is 0 for a load inside one doubleword. A store touches a first-part byte when it names the load's doubleword, and a second-part byte when it names the next doubleword, or for a page-crossing load doubleword 0 of the page in side table entry ``side`` (``lq_rchk_side_ppn_i``).

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - Byte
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
   * - not written, or load older or not performed
     - 0
     - 0
     - none

A split load with one part performed alone has ``part.valid`` (and ``part.second`` for the second part), ``performed`` high and a zero mask for the other part. Its side table entry holds the performed part's page, and ``dw_addr`` names the other part's doubleword, whose page offset is valid even while it is a VA. The performed part is then doubleword ``dw_addr[8:0] - 1`` (a first part) or ``dw_addr[8:0] + 1`` (a second part) of the side table page, modulo 512. Once the other part has performed, its mask is given and ``dw_addr`` is its PA.

When two stores are checked together and both write a byte of a load younger than both, the younger store's result stands, and a load between the two takes the older store's result alone. This is what checking them one after the other would give. The LQ applies ``bits = (bits & ~clear) | set``. ``rchk_lq_setter_o`` is valid when any bit of the entry is set and carries the MDP index of the youngest checked store that set one, which the LQ keeps as the store to blame. ``rchk_mdp_store_set_o`` is high for a checked store that set a bit in any entry, counting only bytes on which its result stands, and ``rchk_mdp_store_index_o`` gives each staged store's MDP index.

Each staged store gives one decrement of its doubleword address with a prefix borrow, a 9-bit increment of its page offset and a match of its page number against each side table entry, so a load entry compares its own address with the store's and the decremented one in parallel. The marks decrement the event's line address in the same way. The compare runs from the staged registers and the LQ entry flip-flops to the LQ's exception bit flip-flops, which the LQ must write at the end of the check cycle, within a budget of about 1.9 ns, which leaves 600 ps of the clock for the LQ's update and setup. The slowest output is ``rchk_mdp_store_set_o``, which reduces over all entries. A load whose performed bit is written in the check cycle or later is not seen by that check, because it passed TAG after the store's address was written and took the store's bytes by forwarding.

Marks and the retire decision
-----------------------------

An invalidation or eviction arrives as ``dc_rchk_line_event_i`` (valid and PA[39:6]), raised in the cycle after the cache accepts an eviction of a valid line, with the tag from its response, or in S3 of a snoop. In the same cycle ``rchk_lq_mark_o`` is high for every performed entry with a part in that line. A split load's second part lies in the next line when its first doubleword ends its line, or in line 0 of the side table page when it crosses a page. A part performed alone is marked on its side table page and line, and the other part on its own line once performed. Loads in TAG, DATA and WB of the three pipes offer their lines on ``agu_rchk_line_valid_i`` and ``agu_rchk_line_i`` (``MARK_TAG``, ``MARK_DATA``, ``MARK_WB`` and ``MARK_WB_SECOND``), and ``rchk_agu_line_mark_o`` returns a mark for each.

``rchk_lq_replay_o`` is high for an entry with any exception bit set, or marked with its oldest-at-perform bit low.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 22 36

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``sq_rchk_stage_valid_i``, ``sq_rchk_stage_i``, ``sq_rchk_stage_lanes_i``
     - in
     - 2 slots
     - stores staged for the next cycle, oldest first
   * - ``sq_rchk_check_valid_i``
     - in
     - 2
     - staged slots checked in this cycle
   * - ``lq_rchk_load_i``, ``lq_rchk_load_lanes_i``
     - in
     - ``LQ_ENTRIES`` records
     - load records and loaded bytes
   * - ``lq_rchk_side_ppn_i``
     - in
     - ``SIDE_TABLE_DEPTH`` x 28
     - page number of each LQ side table entry
   * - ``rchk_lq_set_o``, ``rchk_lq_clear_o``
     - out
     - ``LQ_ENTRIES`` x 8
     - exception bits to set and clear
   * - ``rchk_lq_setter_o``
     - out
     - ``LQ_ENTRIES`` x ``rchk_setter_t``
     - store that set a bit
   * - ``rchk_mdp_store_set_o``, ``rchk_mdp_store_index_o``
     - out
     - 2, 2 x 12
     - per staged store, set a bit and MDP index
   * - ``dc_rchk_line_event_i``
     - in
     - ``rchk_line_event_t``
     - invalidated or evicted line
   * - ``rchk_lq_mark_o``
     - out
     - ``LQ_ENTRIES``
     - mark for each entry
   * - ``agu_rchk_line_valid_i``, ``agu_rchk_line_i``, ``rchk_agu_line_mark_o``
     - in, out
     - 2 x 4
     - lines and marks of the pipe stage loads
   * - ``lq_rchk_exception_i``, ``lq_rchk_marked_i``, ``lq_rchk_oldest_i``
     - in
     - per entry
     - exception, mark and oldest-at-perform bits
   * - ``rchk_lq_replay_o``
     - out
     - ``LQ_ENTRIES``
     - entry must replay at retire

The parameters are ``LQ_ENTRIES`` (default ``LQ_DEPTH``, 32) and ``BYTE_WIDTH`` (default 8, reduced for the proof), which is why the lanes have ports of their own.

Checker and testbench
---------------------

``rtl/assert/rdl_rchk_checker.sv`` checks the staging and check order of the inputs and the set, clear, setter, per-store, mark and replay rules, including both order rules. :doc:`../verification` describes ``formal-rchk``.

``make test-unit-rchk`` runs each case on seeds 1, 7 and 23 from random initial values. Its SQ and LQ models apply the checked stores to each load in program order by sequence number, and every output is compared in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - What it checks
   * - ``random``
     - 20,000 cycles of stores (10 % split), loads (a quarter split, some across a page, two fifths of those with one part performed alone), flushes, checks and line events over few lines and values, with second-part bytes checked and lines marked
   * - ``rewrite_match``
     - an equal store clears a bit, also one set by an earlier store
   * - ``partial_overlap``
     - one equal and one different byte give one clear and one set bit
   * - ``pair_same_byte``
     - two stores checked together on one byte, in both orders of equal and different values
   * - ``boundary_age``
     - only younger performed loads to the doubleword are affected
   * - ``mark_line``
     - a line event marks only performed loads of the line, and the replay decision with and without the oldest bit
   * - ``mark_pipe``
     - pipe stage loads are marked only when valid and on the line, in every stage of pipe 2 beside a load in pipe 0, with one pipe 2 stage on another line
   * - ``back_to_back``
     - stores checked in consecutive cycles, then two together
   * - ``split_pair``
     - both doublewords of a split store checked as a pair, each on its own loads
   * - ``split_load``
     - split loads across a line and a page, checked on each doubleword and marked from each line
   * - ``part_load``
     - a part performed alone is checked and marked on its own lanes and line, and a waiting part is left out
