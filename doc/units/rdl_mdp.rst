rdl_mdp
=======

``rdl_mdp`` is the memory dependence predictor of Ronda-LSU. It follows the color sets scheme described in sections 3 and 4 of *Cost Effective Memory Dependence Prediction using Speculation Levels and Color Sets*. Every load and store PC is given a two-bit color, read when the op is dispatched. A global scheduling color is kept beside the table. When older stores still lack their addresses, the queues let a load issue only if its color is no higher than the global color, so colors order loads by how risky they are. The global color moves with the load port utilization and with the colors of the stores that enter. Loads and stores train their colors at retire.

The unit is instantiated in ``rdl_top`` (see `Connection`_).

Table organization
------------------

The table holds 4,096 colors, one for each value of the 12-bit ``mdp_index`` that ``rdl_pkg::pc_mdp_index`` folds from the PC. It is split into two banks. Each bank is a 64 x 64 ``rdl_rf_1r1w`` with one read port, one write port and a bit write mask, and each 64-bit word holds 32 colors.

.. list-table::
   :header-rows: 1
   :widths: 25 20 55

   * - Field
     - Index bits
     - Use
   * - word
     - 11:5
     - one 64-bit word of either bank
   * - bank
     - 5
     - bank 0 or bank 1 (word bit 0)
   * - row
     - 11:6
     - register file address in the bank (word bits 6:1)
   * - slot
     - 4:0
     - color bits ``2*slot+1:2*slot`` of the word

Neighbouring halfword PCs share a word, so the two dispatch reads of one cycle often fall in the same word. The register file contents are never trusted after reset, because a sweep clears them first (see `Clear sweep`_).

Reads
-----

Up to two reads arrive in each cycle on ``top_mdp_read_valid_i``, slot 0 being the older. Slot 1 may be valid alone. A read carries the index and the LQ and SQ entries of its op (``mdp_read_t``). An op can own an LQ entry, an SQ entry or both.

The two oldest waiting reads are served in each cycle. Deferred reads are older than new ones, so they go first. A second read is served beside the first when both fall in the same word or in different banks. Otherwise it waits in the deferred queue, which holds four reads in order, and is served in a later cycle. At least one read is served in every cycle in which any is waiting, so the queue grows by at most one read a cycle.

The register file answers one cycle after the read. In that cycle ``mdp_top_result_valid_o`` and ``mdp_top_result_o`` give the color with the LQ and SQ pointers of the op, in the same order as the reads were served. Result 0 is older than result 1. An LQ or SQ entry has no color, and is not color-eligible, until its result has arrived.

.. list-table:: Read timing
   :header-rows: 1
   :widths: 15 85

   * - Cycle
     - Event
   * - t
     - reads arrive, the two oldest waiting reads are chosen and the banks are read
   * - t
     - reads that were not served are written into the deferred queue
   * - t+1
     - colors of the reads served in cycle t are presented

Dispatch ready
~~~~~~~~~~~~~~

``mdp_top_dispatch_ready_o`` comes from a register and is high in every cycle in which the deferred queue holds at most one read. ``rdl_top`` must AND it into its own registered dispatch ready. A ready that ``rdl_top`` sees in cycle t is registered there and admits ops that reach the predictor in cycle t+2, behind the reads already admitted for cycles t and t+1. The queue can grow by three reads over those cycles, so a limit of one leaves room for all of them in four entries. A read that arrives without such a ready is flagged by the checker.

Flush
~~~~~

A flush (``top_mdp_flush_valid_i`` with a ``flush_t``) drops every deferred read and every result whose LQ pointer (when ``lq_valid`` is set) or SQ pointer (when ``sq_valid`` is set) is not older than the flush pointer. Two places are affected:

* deferred reads, including one chosen for the bank read in the flush cycle, whose result is then not presented
* the results presented in the flush cycle, which are masked

Reads that arrive in the flush cycle are never dropped. ``rdl_top`` allocates them at the flush pointers, so they belong to the new path. The dropped reads are always the young end of the queue, because reads enter it in program order.

Global color and modes
----------------------

The global color is a two-bit register that resets to 0 and is presented on ``mdp_top_global_color_o``. The mode comes from ``rdl_mdpctl`` through ``csr_mdp_mode_i``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Behaviour
   * - conservative
     - the table is read and trained and the global color follows the basic policy, but ``mdp_top_color_enable_o`` is low, so the queues ignore colors
   * - basic
     - basic policy, colors are honoured
   * - aggressive
     - aggressive policy, colors are honoured

The two policies differ as follows.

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
     - if its color is below the global color, the global color takes it
     - if its color is 3 (a colliding store), the global color drops by one, saturating at 0
   * - store retires without exception bits
     - its entry takes the global color
     - no update
   * - load retires without replay, not ordered
     - its entry takes the global color it issued at
     - same as basic
   * - replay caused by exception bits
     - load gets its issue color plus one (saturating at 3), the store one less than that
     - load as in basic, the store gets 3

A store is any result with ``sq_valid`` set. When several events fall in one cycle, the monitor acts first and the store results then act in age order. A clear request sets the global color to 0 and overrides them all.

Port monitor
------------

``top_mdp_idle_slots_i`` gives, in each cycle, the number of pipe slots (0 to 2) that went unused while some load had its address and was held back only by its color. The input is registered, so the monitor sees it one cycle later.

The monitor counts cycles and slots over a window of ``csr_mdp_window_i`` cycles. When the slot count reaches ``csr_mdp_threshold_i`` it reports low utilization and starts a new window. When the window ends first, it starts a new window without a report. The global color changes in the cycle after the report. A threshold of 0 turns the monitor off, and a window of 0 or 1 restarts it in every cycle. The reset values in ``rdl_mdpmon`` are a window of 64 cycles and a threshold of 16 slots.

Updates
-------

The retire side sends two kinds of updates.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Update
     - Fields
     - Entries written
   * - success (``mdp_success_t``)
     - ``mdp_index``, ``store``, ``new_color``, ``dispatch_color``
     - ``new_color`` at ``mdp_index``, unless it is a store under the aggressive policy
   * - collision (``mdp_collision_t``)
     - ``load_index``, ``load_issue_color``, ``store_index``, ``store_dispatch_color``
     - the store's new color, then the load's new color

For a success update the retire side chooses ``new_color`` (the issue color of a load, or ``mdp_top_global_color_o`` for a store). The predictor computes both colors of a collision update from the mode. An update whose new color equals the color the op read at dispatch is not made. A collision update carries no dispatch color for the load, so the load's write is always made.

Updates wait in a four-entry queue and are written in order. A collision update is taken when ``mdp_top_collision_ready_o`` is high, that is when two entries are free at the start of the cycle. It must be held with its fields unchanged until it is taken. A success update is never held. It is queued after the collision of the same cycle if an entry is left, and otherwise it is dropped and counted. Because the store's write is queued before the load's, a load and store that share an index leave the load's color in the table. The two writes can be a cycle or more apart, because an update waits while its word is read, so a dispatch read that falls between them returns the store's color.

Each update is one masked write of two bits on the write port of its bank. It does not compete with the reads, and waits only when its word is read in the same cycle, because the register file returns an unknown word when one word is read and written on the same edge. Two reads and one update can therefore all be served in one cycle. The queue is not drained while the sweep runs.

Clear sweep
-----------

After reset and after each pulse on ``csr_mdp_clear_i``, a sweep writes 0 to all 64 rows of both banks in parallel, one row a cycle. ``mdp_top_busy_o`` is high for the 64 cycles of the sweep, starting in the cycle after the pulse. A pulse during a sweep starts it again from row 0. While ``mdp_top_busy_o`` is high, ``rdl_top`` must hold every input port not ready. Reads admitted before the sweep began can still arrive in its first cycles. They are not sent to the banks and their results carry color 0, which is the value the sweep leaves.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Signal
     - Dir
     - Meaning
   * - ``top_mdp_read_valid_i[1:0]``
     - in
     - dispatch read valid, slot 0 older
   * - ``top_mdp_read_i[1:0]``
     - in
     - ``mdp_read_t``: ``mdp_index``, ``lq_valid``, ``lq_index``, ``sq_valid``, ``sq_index``
   * - ``mdp_top_dispatch_ready_o``
     - out
     - registered, the deferred queue has room for dispatch admitted now
   * - ``mdp_top_result_valid_o[1:0]``
     - out
     - color result valid, result 0 older
   * - ``mdp_top_result_o[1:0]``
     - out
     - ``mdp_result_t``: ``color`` and the pointers of the read
   * - ``top_mdp_flush_valid_i``, ``top_mdp_flush_i``
     - in
     - flush with its LQ and SQ pointers (``flush_t``)
   * - ``csr_mdp_mode_i``
     - in
     - ``mdp_mode_e`` from ``rdl_mdpctl``
   * - ``csr_mdp_window_i``, ``csr_mdp_threshold_i``
     - in
     - monitor window in cycles and threshold in slots, from ``rdl_mdpmon``
   * - ``csr_mdp_clear_i``
     - in
     - one-cycle clear request
   * - ``mdp_top_busy_o``
     - out
     - registered, the sweep is running
   * - ``mdp_top_global_color_o``
     - out
     - registered global color
   * - ``mdp_top_color_enable_o``
     - out
     - the mode is basic or aggressive
   * - ``top_mdp_idle_slots_i``
     - in
     - slots lost to color alone in this cycle, 0 to 2
   * - ``top_mdp_success_valid_i``, ``top_mdp_success_i``
     - in
     - success update (``mdp_success_t``)
   * - ``top_mdp_collision_valid_i``, ``top_mdp_collision_i``
     - in
     - collision update (``mdp_collision_t``)
   * - ``mdp_top_collision_ready_o``
     - out
     - the collision update is taken in this cycle
   * - ``mdp_top_deferred_count_o``
     - out
     - see `Counters`_
   * - ``mdp_top_update_count_o``
     - out
     - see `Counters`_
   * - ``mdp_top_drop_count_o``
     - out
     - see `Counters`_

``mdp_top_result_valid_o`` and ``mdp_top_collision_ready_o`` depend on the flush input and on the queue count in the same cycle. The other outputs come from registers.

Counters
--------

The counters are 16 bits wide, wrap around, and are reset only by ``rst_ni``. Deferred reads and dropped updates are counted one cycle after the event, because both are decided late in the cycle. The update counter counts in the cycle of the write.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Counter
     - Counts
   * - ``mdp_top_deferred_count_o``
     - new reads written into the deferred queue
   * - ``mdp_top_update_count_o``
     - update writes made into the table (the sweep is not counted)
   * - ``mdp_top_drop_count_o``
     - success updates dropped because the update queue was full

Flip-flops
----------

Outside the two register file macros the RTL holds 308 flip-flops, against a guide of 300. Synthesis merges bit 0 of the update counter with bit 0 of the update queue head, which always equal each other.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Block
     - Bits
     - Contents
   * - deferred queue
     - 110
     - four reads of 26 bits, head, count, dispatch ready
   * - read stage
     - 43
     - two served reads with their pointers, bank and slot, and the sweep flag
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
     - three 16-bit counters, and the registered deferred and drop events

Assertions
----------

``rtl/assert/rdl_mdp_checker.sv`` is bound to ``rdl_mdp``. It checks that reads arrive only two cycles after a dispatch ready, that neither queue exceeds four entries, that a ready is given only with room for three cycles of growth, that a held collision update stays unchanged until taken, that the idle slot count is at most 2, that no word is read and written on one edge, that the sweep runs alone on the write ports and ends on row 63, and that the reads a flush drops are the young end of the deferred queue.

Unit testbench
--------------

``make test-unit-mdp`` first lints the unit and its checker (``TEST mdp.lint``). It then builds ``dv/unit/mdp/tb_rdl_mdp.sv`` with the simulator into ``build/unit_mdp`` and runs each case once with its own fixed seed and a random initial state. A model of the table, the deferred and update queues, the global color and the monitor runs beside the design and every color result, the global color, the collision ready, the busy flag and the counters are compared in every cycle. The model also fails a run if its deferred queue would need a fifth entry, which checks the dispatch ready. Each case prints one ``TEST mdp.<case>`` line.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Traffic
   * - ``three_ports``
     - two reads in different banks and one update in every cycle for 200 cycles, all served in their cycle
   * - ``alias_collision``
     - a collision whose load and store share an index keeps the load's color under both policies, and neighbours in one word keep both colors
   * - ``success_equal``
     - a success update equal to the dispatch color is not made, and neither is a store success under the aggressive policy
   * - ``policies``
     - global color steps of both policies from the monitor and from entering stores
   * - ``random_pairs``
     - read pairs in one word, in one bank and across banks, with flushes
   * - ``random_updates``
     - success and collision updates in most cycles, so the queue fills and success updates are dropped
   * - ``random_flush``
     - a flush in one cycle of five at a random op boundary
   * - ``random_mode``
     - frequent mode changes and monitor reports
   * - ``random_clear``
     - clear requests in the middle of traffic
   * - ``random_reset``
     - resets in the middle of traffic

Each random case also fails if it never reached the events it exists for (deferred reads, drops, flushed reads, clears, resets or monitor reports).

Connection
----------

``rdl_top`` computes the read fields from its dispatch registers and ANDs ``mdp_top_dispatch_ready_o`` and ``!mdp_top_busy_o`` into its dispatch ready. The color results go to the LQ and SQ entries named in them. The mode, window, threshold and the clear pulse (``rdl_mdpctl`` bit 8) come from ``rdl_top_csr``. The AGU supplies the idle slot count, and ``rdl_top_train`` builds the success and collision updates at retire. A load that retires with its ordered bit set gives no success update. It issued with every older store address known, so it never tested its color, and writing the global color would undo the raise of its last collision. Without this rule the quicksort scan load collided again after each swap, because it was trained back to color 0 by the ordered issues in between. Only one success update is sent per cycle, the oldest retiring op whose update would change its entry, so a second one in the same cycle is lost. The dispatch color of the store named in a collision is taken from the younger retiring store when its MDP index equals the setter's, and from the older one otherwise.
