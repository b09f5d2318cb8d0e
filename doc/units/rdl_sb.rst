Store buffer (rdl_sb)
=====================

The store buffer holds committed stores between the store queue and the data cache. It has four line entries kept in commit order in a ring, with the head at the oldest entry and the tail at the next free one. Stores to the same line coalesce into the youngest entry, and only the head drains into the cache.

Head and tail are kept by ``rdl_ring_ptr``, the pointer helper of the store queue (see :doc:`rdl_sq`), with a pop for each finished drain, a push for each allocation and no rewind. Its pointers carry a wrap bit above the 2-bit index, so a full ring differs from an empty one without a valid register per entry. An entry is valid exactly when it lies between head and tail. The buffer is empty when the two pointers are equal and full when only their wrap bits differ.

Entry fields
------------

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Contents
   * - ``line_q``
     - 34
     - line address, PA bits 39:6
   * - ``data_q``
     - 512
     - line bytes, meaningful where the mask is set
   * - ``mask_q``
     - 64
     - bytes written by the coalesced stores

The drain state belongs to the head only:

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Register
     - Bits
     - Contents
   * - ``u_ring.head_q``, ``u_ring.tail_q``
     - 3 each
     - ring pointers with wrap bit (reset)
   * - ``head_closed_q``
     - 1
     - the head's drain has won a pipe slot, so from the next cycle on it takes no more stores
   * - ``drain_state_q``
     - 2
     - ``DRAIN_REQUEST``, ``DRAIN_FLIGHT``, ``DRAIN_WAIT_FILL`` or ``DRAIN_WAIT_FREE``
   * - ``drain_fill_id_q``
     - 3
     - MSHR id of a ``WAIT_FILL``

Commit and coalescing
---------------------

A store arrives on ``sq_sb_commit_valid_i`` as a doubleword address, a byte mask and lanes. The buffer merges it into the youngest entry when that entry holds the same line and may still take the store, and newer bytes replace older ones. Otherwise it allocates a new youngest entry at the tail. When neither is possible, because the buffer is full and the youngest entry cannot take the store, ``sb_sq_commit_ready_o`` is low.

An entry that is not the head takes every store to its line. The head takes stores as follows:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Head state
     - Store to the head's line
   * - drain requested, never granted
     - merges only into a doubleword that already holds a byte of the entry, otherwise it takes a new entry
   * - granted at least once (``head_closed_q``)
     - takes a new entry until the head is freed, also when the drain is retried

The merge decision does not look at the grant of the same cycle (``agu_sb_drain_grant_ag_i``), which arrives late in AG. A grant fixes the drain's banks from the request of that cycle, and the cache writes those banks at WB from the head's bytes of the WB cycle. A store merged in the grant cycle into a doubleword that is already in the request therefore reaches the cache, and the doubleword rule keeps every merge of that cycle inside the granted banks. From the next cycle on the entry is closed by ``head_closed_q``.

Drain
-----

``sb_agu_drain_valid_ag_o`` asks for a pipe slot while the head is valid and in ``DRAIN_REQUEST``. The request carries the head index, its line address and ``banks``, one bit per doubleword with any byte set. ``sb_agu_drain_urgent_ag_o`` is set while all four entries are valid.

A grant moves the head to ``DRAIN_FLIGHT``, and it waits for its result at WB. ``sb_dc_drain_data_o`` and ``sb_dc_drain_mask_o`` show the head entry's bytes and mask combinationally, and the cache merges them in the WB cycle of the drain.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Result
     - Next
   * - ``done``
     - the head is freed at the end of the WB cycle and the next entry becomes the head
   * - ``WAIT_RETRY``
     - request again from the next cycle
   * - ``WAIT_FILL`` with an MSHR id
     - request again once ``mshr_sb_busy_i[id]`` is low
   * - ``WAIT_MSHR_FREE``
     - request again once any ``mshr_sb_busy_i`` bit is low

A wait is released by the busy levels in every cycle, including the WB cycle that reports it, so a release in that cycle is not missed.

Forwarding
----------

You send a lookup in TAG on ``agu_sb_fwd_valid_tag_i[p]`` and get the answer on ``sb_agu_fwd_data_o[p]`` in DATA, as for the store queue. Every buffer entry is older than any load in flight, so the boundary is not used. The youngest valid entry whose line matches and whose bytes in the load's doubleword overlap the load is chosen.

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Youngest matching entry
     - ``overlap``
     - ``hit``
     - ``wait_on``
   * - none
     - 0
     - 0
     - ``WAIT_NONE``
   * - covers every load byte
     - 1
     - 1
     - ``WAIT_NONE``
   * - covers the load in part
     - 1
     - 0
     - ``WAIT_SB_DRAIN``, entry index

On a hit, ``lanes`` is the entry's doubleword. A head being drained stays valid, and therefore visible, through the WB cycle of its ``done`` result.

The pick, cover test, entry index and doubleword number are registered in TAG, and the doubleword is read from the entry in DATA. A freed entry is rewritten no earlier than the end of DATA, so the bytes seen are those of the TAG cycle, with one exception. A store that merges in the TAG cycle can appear in the lanes. It is older than the load, because it has already retired, so its bytes are the ones the load must see.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Use
   * - ``sq_sb_commit_valid_i``, ``sq_sb_commit_i``, ``sb_sq_commit_ready_o``
     - in, out
     - committed store from the store queue
   * - ``sb_agu_drain_valid_ag_o``, ``sb_agu_drain_urgent_ag_o``, ``sb_agu_drain_ag_o``
     - out
     - drain request for a pipe slot
   * - ``agu_sb_drain_grant_ag_i``
     - in
     - drain won a slot in AG
   * - ``agu_sb_drain_result_valid_wb_i``, ``agu_sb_drain_result_wb_i``
     - in
     - drain outcome at WB
   * - ``sb_dc_drain_data_o``, ``sb_dc_drain_mask_o``
     - out
     - head bytes for the drain write
   * - ``agu_sb_fwd_valid_tag_i``, ``agu_sb_fwd_tag_i``, ``sb_agu_fwd_data_o``
     - in, out
     - forwarding lookup in TAG, answer in DATA
   * - ``mshr_sb_busy_i``
     - in
     - MSHR busy levels for ownership waits
   * - ``sb_lq_valid_o``, ``sb_top_empty_o``
     - out
     - entry valid bits by index and empty flag

Size and timing
---------------

Synthesis at the slow corner counts 2,466 flops, against a guide of 2,550. The entries take 2,440 of them (610 each), the ring pointers 6, the drain control 6 and the two forwarding pick registers 14. The merge decision does not depend on the drain grant, so the paths into the data and mask registers start at the commit port and the buffer's own registers. The grant still sets ``head_closed_q`` and ``drain_state_q``, so those two registers are the latest endpoints of the unit (``doc/flow.rst`` gives the figures).

Assertions
----------

``rtl/assert/rdl_sb_checker.sv`` is bound into every instance. It checks that the valid bits match a decode of the ring indexes, that ready is high whenever an entry is free, that a merge only targets the youngest entry and never a closed head, that a merge into a requesting head stays inside the requested banks, that the banks of a granted request do not change in the next cycle, that the head's bytes stay stable while it is closed, that a request is held until granted, that a result arrives only for the in-flight head and names a legal wait, and that the forwarding pick is one-hot.

Unit testbench
--------------

Run ``make test-unit-sb`` from the repository root. The target is defined in ``dv/unit/sb/unit.mk``, and ``BUILD`` sets the build folder (``build`` by default). Each case runs with seeds 1, 7 and 23 and with random initial register values, and it ends with one ``TEST sb.<case> PASS`` or ``FAIL`` line. The testbench model holds the entries in order and predicts ready, the drain request, the head bytes and every forwarding answer in every cycle. Entry indexes, the valid bits and the full and empty flags come from ``ring_model`` in ``dv/unit/common/rdl_ring_model_pkg.sv``, the ring model that the store queue testbench also uses. A separate store-once checker keeps, for every byte address, the list of committed stores that have not drained. Each finished drain must consume exactly the stores merged into that entry, in commit order, and must carry the newest value of each byte. A drained byte outside the banks of the last grant fails as lost, and only bytes inside them reach the drained image. At the end of a case the buffer is drained, every list must be empty and the drained memory image must equal the image of all commits applied in order.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Case
     - Traffic
   * - ``random_traffic``
     - stores to three lines, random grants, every drain outcome, busy MSHRs, forwarding and a rare reset
   * - ``full_urgent``
     - heavy commits with few grants, so the buffer fills and ready drops
   * - ``coalesce_grant``
     - a store stream into one line with the first grant forced at each offset from 0 to 9, then random traffic. The case fails unless a store merged into the head in its grant cycle and a store to a new doubleword of a requesting head took a new entry
   * - ``reset_traffic``
     - resets of one to four cycles in the middle of traffic

Not built yet
-------------

Snoops do not reach the buffer in this single-core release, and atomics and fences do not wait for it to drain. ``sb_top_empty_o`` is the hook that a fence will use.
