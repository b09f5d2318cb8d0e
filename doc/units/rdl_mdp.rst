rdl_mdp
=======

``rdl_mdp`` is the memory dependence predictor. It follows the color sets scheme of sections 3 and 4 of *Cost Effective Memory Dependence Prediction using Speculation Levels and Color Sets*. Every load and store PC has a two-bit color, read at dispatch, and a global color is kept beside the table. While older store addresses are unknown, a load may issue only if its color is no higher than the global color, so colors rank loads by risk. The global color follows the load port utilization and the colors of entering stores, and colors are trained at retire.

Table
-----

The table holds 4,096 colors, one per value of the 12-bit ``mdp_index`` that ``rdl_pkg::pc_mdp_index`` folds from the PC. It is split into two banks, each a 64 x 64 ``rdl_rf_1r1w`` with a bit write mask and 32 colors per word.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Index bits
     - Use
   * - word
     - 11:5
     - one word of either bank
   * - bank
     - 5
     - bank 0 or 1
   * - row
     - 11:6
     - register file address in the bank
   * - slot
     - 4:0
     - color bits ``2*slot+1:2*slot``

Neighbouring halfword PCs share a word, so the two dispatch reads of a cycle often fall in one word. The contents are never trusted after reset, because the clear sweep writes them first.

Reads
-----

Up to two reads arrive per cycle on ``top_mdp_read_valid_i`` (slot 0 older, slot 1 may be valid alone), each with the index and the LQ and SQ entries of its op (``mdp_read_t``). The two oldest waiting reads are served each cycle, deferred reads first. A second read is served beside the first when both fall in one word or in different banks, and otherwise it waits in the deferred queue of four reads. At least one read is served in every cycle with one waiting, so the queue grows by at most one read a cycle.

The register file answers a cycle later on ``mdp_top_result_valid_o`` and ``mdp_top_result_o`` with the color and the op's LQ and SQ pointers, in the order served, result 0 older. An entry is not color-eligible until its result has arrived.

``mdp_top_dispatch_ready_o`` comes from a register and is high while the deferred queue holds at most one read. ``rdl_top`` ANDs it and ``!mdp_top_busy_o`` into its registered dispatch ready. A ready seen in cycle t admits ops that reach the predictor in t+2 behind those admitted for t and t+1, so the queue can grow by three reads, which four entries hold.

A flush (``top_mdp_flush_valid_i``, ``flush_t``) drops every deferred read, including one chosen for the bank read in that cycle, and masks every result presented in that cycle, whose LQ pointer (when ``lq_valid``) or SQ pointer (when ``sq_valid``) is not older than the flush pointer. Reads that arrive in the flush cycle belong to the new path and are kept. The dropped reads are always the young end of the queue.

Global color and modes
----------------------

The global color is a two-bit register on ``mdp_top_global_color_o``, reset to 0. The mode comes from ``rdl_mdpctl`` through ``csr_mdp_mode_i``. In conservative mode the table is read and trained and the global color follows the basic policy, but ``mdp_top_color_enable_o`` is low, so the queues ignore colors. Basic and aggressive mode honour colors with their own policy.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Event
     - Basic
     - Aggressive
   * - low port utilization
     - global color plus one, saturating at 3
     - global color set to 3
   * - a store result presented
     - the global color takes the store's color when it is lower
     - a store color of 3 lowers the global color by one, saturating at 0
   * - store retires without exception bits
     - its entry takes the global color
     - no update
   * - load retires without replay, not ordered
     - its entry takes the global color it issued at
     - same as basic
   * - replay caused by exception bits
     - the load gets its issue color plus one (saturating at 3), the store one less than that
     - the load as in basic, the store gets 3

A store is any result with ``sq_valid`` set. Within a cycle the monitor acts first and the store results follow in age order, and a clear sets the global color to 0 over them all.

``top_mdp_idle_slots_i`` gives the slots (0 to 2) left unused in a cycle while some load with its address was held back by its color alone, counted by the AGU against two operations a cycle rather than three pipes, so the window and threshold mean the same with the load pipe on and off. It is registered, and the monitor counts cycles and slots over a window of ``csr_mdp_window_i`` cycles. When the slots reach ``csr_mdp_threshold_i`` it reports low utilization and starts a new window, and when the window ends first it starts a new one silently. The global color changes in the cycle after a report. A threshold of 0 turns the monitor off, and a window of 0 or 1 restarts it in every cycle.

Updates
-------

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Update
     - Fields
     - Entries written
   * - success (``mdp_success_t``)
     - ``mdp_index``, ``store``, ``new_color``, ``dispatch_color``
     - ``new_color`` at ``mdp_index``, except a store under the aggressive policy
   * - collision (``mdp_collision_t``)
     - ``load_index``, ``load_issue_color``, ``store_index``, ``store_dispatch_color``
     - the store's new color, then the load's

For a success the retire side chooses ``new_color`` (a load's issue color, or the global color for a store), and the predictor computes both colors of a collision from the mode. An update equal to the color read at dispatch is not made, except the load's write of a collision, which carries no dispatch color.

Updates wait in a four-entry queue and are written in order. A collision is taken when ``mdp_top_collision_ready_o`` is high, that is when two entries are free at the start of the cycle, and must be held unchanged until then. A success is never held: it is queued behind the collision of its cycle if an entry is left and otherwise dropped and counted. Because the store's write goes first, a load and store sharing an index leave the load's color, and a dispatch read between the two writes returns the store's color.

Each update is one two-bit masked write on its bank's write port and waits only while its own word is read in that cycle, because the register file returns an unknown word when one word is read and written on the same edge. Two reads and an update can therefore be served in one cycle. The queue is not drained during the sweep.

Clear sweep
-----------

After reset and after each ``csr_mdp_clear_i`` pulse, a sweep writes 0 to all 64 rows of both banks, one row a cycle. ``mdp_top_busy_o`` is high for its 64 cycles from the cycle after the pulse, and a pulse during a sweep restarts it. While it is high ``rdl_top`` must hold every input port not ready. Reads admitted before the sweep can still arrive in its first cycles, and their results carry color 0, the value the sweep leaves.

Connection
----------

``rdl_top`` computes the read fields from its dispatch registers and routes the results to the LQ and SQ entries they name. The mode, window, threshold and clear pulse come from ``rdl_top_csr``, the idle slot count from the AGU, and the updates from ``rdl_top_train`` at retire. A load retiring with its ordered bit set gives no success update, because it never tested its color, and writing the global color would undo the raise of its last collision. An LR, SC, AMO, FENCE or SFENCE.VMA gives none either, because it tested no color, and its LQ entry can hold the issue color of an earlier load. Only one success update is sent per cycle, for the oldest retiring op whose update would change its entry. The dispatch color of the store named in a collision is taken from the younger retiring store when its MDP index equals the setter's, and from the older one otherwise.

Ports and registers
-------------------

.. list-table::
   :header-rows: 1
   :widths: 36 8 56

   * - Signal
     - Dir
     - Meaning
   * - ``top_mdp_read_valid_i[1:0]``, ``top_mdp_read_i[1:0]``
     - in
     - dispatch reads, slot 0 older
   * - ``mdp_top_dispatch_ready_o``
     - out
     - registered, room for dispatch admitted now
   * - ``mdp_top_result_valid_o[1:0]``, ``mdp_top_result_o[1:0]``
     - out
     - colors with the pointers of their reads, result 0 older
   * - ``top_mdp_flush_valid_i``, ``top_mdp_flush_i``
     - in
     - flush
   * - ``csr_mdp_mode_i``, ``csr_mdp_window_i``, ``csr_mdp_threshold_i``, ``csr_mdp_clear_i``
     - in
     - mode, monitor window and threshold, one-cycle clear
   * - ``mdp_top_busy_o``, ``mdp_top_global_color_o``, ``mdp_top_color_enable_o``
     - out
     - sweep running, global color (both registered), basic or aggressive mode
   * - ``top_mdp_idle_slots_i``
     - in
     - slots lost to color alone, 0 to 2
   * - ``top_mdp_success_valid_i``, ``top_mdp_success_i``
     - in
     - success update
   * - ``top_mdp_collision_valid_i``, ``top_mdp_collision_i``, ``mdp_top_collision_ready_o``
     - in, out
     - collision update and its take
   * - ``mdp_top_deferred_count_o``, ``mdp_top_update_count_o``, ``mdp_top_drop_count_o``
     - out
     - 16-bit wrapping counters of deferred reads, table updates (not the sweep) and dropped successes

``mdp_top_result_valid_o`` and ``mdp_top_collision_ready_o`` depend on the flush and the queue count of the same cycle, and the other outputs come from registers. The counters are reset only by ``rst_ni``. Deferred reads and drops are counted a cycle after the event, because both are decided late in the cycle.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Block
     - Bits
     - Contents
   * - deferred queue
     - 110
     - four reads of 26 bits, head, count, dispatch ready
   * - read stage
     - 43
     - two served reads with pointers, bank and slot, sweep flag
   * - update queue
     - 61
     - four writes of 14 bits, head, count
   * - port monitor
     - 34
     - idle slots, cycle and slot counts
   * - global color and sweep
     - 9
     - global color, busy flag, sweep row
   * - counters
     - 51
     - three counters and the registered deferred and drop events

The 308 flip-flops outside the two macros compare with a guide of 300. Synthesis merges bit 0 of the update counter with bit 0 of the update queue head, which always equal each other.

Checker and testbench
---------------------

``rtl/assert/rdl_mdp_checker.sv`` asserts that reads arrive only two cycles after a dispatch ready, that neither queue exceeds four entries, that ready is given only with room for three cycles of growth, that a held collision stays unchanged, that the idle slot count is at most 2, that no word is read and written on one edge, that the sweep runs alone on the write ports and ends on row 63, and that a flush drops the young end of the deferred queue.

``make test-unit-mdp`` lints the unit (``TEST mdp.lint``) and runs each case once with its own seed from a random state. A model of the table, both queues, the global color and the monitor is compared with every output in every cycle, and it fails a run whose deferred queue would need a fifth entry.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Traffic
   * - ``three_ports``
     - two reads in different banks and one update in every cycle for 200 cycles
   * - ``alias_collision``
     - a collision whose load and store share an index keeps the load's color under both policies
   * - ``success_equal``
     - an update equal to the dispatch color, or a store success under the aggressive policy, is not made
   * - ``policies``
     - global color steps of both policies
   * - ``random_pairs``
     - read pairs in one word, one bank and across banks, with flushes
   * - ``random_updates``
     - updates in most cycles, so successes are dropped
   * - ``monitor_rate``
     - in basic mode, 400 cycles with two or three ops entering leave the global color at 0, ten cycles with one op entering raise it to 1 at a threshold of 10, and 20,000 cycles of zero to three ops entering, a held load in 60 % of them, follow the model
   * - ``random_flush``, ``random_mode``, ``random_clear``, ``random_reset``
     - flushes at op boundaries, mode changes and monitor reports, clears and resets in traffic

Each random case fails unless it reached the events it exists for.
