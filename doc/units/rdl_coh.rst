rdl_coh
=======

``rdl_coh`` is the MESI agent between ``rdl_mshr``, ``rdl_dc`` and the cluster port buffers in ``rdl_top``. It passes requests and responses through as wires, answers snoops one at a time, and holds the LR reservation in ``rdl_coh_resv``. The rules seen at the cluster port are in :doc:`../interface` under Cluster ports.

Snoop pipeline
--------------

A snoop waits at the head of the snoop port buffer in ``rdl_top`` until its response has been handed to the snoop response port buffer, so the agent keeps no copy of it. The cache reads the set on the tag copy of pipe 1, which is blocked for that cycle, as an eviction does.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Step
   * - S0
     - The head is not held and the line buffer is free, so ``coh_dc_snoop_valid_o`` rises. Drains are refused from this cycle on. The cache opens its line slot for the snoop in the next cycle unless a line operation or a drain in DATA holds it.
   * - S1
     - The tag copy of pipe 1 reads the snoop's set (``dc_coh_snoop_accept_i`` was high in S0).
   * - S2
     - The tags are compared and the new state is written: I for ``SNOOP_INV``, S for ``SNOOP_SHARED``.
   * - S3
     - The agent gets the old state and the victim entry match. An M line is read on all eight banks.
   * - S4
     - The line is taken from the banks, or from the victim entry, into the 512-bit line buffer, and the first response transfer is pushed into the port buffer.

With the port buffer empty, a snoop that reaches the head in cycle A + 1 is pushed in cycle A + 5 and seen on the port in cycle A + 6. The second beat of ``SRESP_SNOOP_ACK_DATA`` is pushed in the next cycle in which the port buffer has room, and GrantAck waits until it is. The port buffer keeps only the header of each transfer and reads the data from the line buffer, which stays busy until beat 1 has left the port (``top_coh_sresp_data_done_i``). A new snoop starts only when the line buffer is free.

A ``SNOOP_INV`` that finds the line valid reports it on the cache's line gone output in S3, as an eviction does one cycle after its slot. Both reach ``rdl_rchk`` as one line event, and they never meet in a cycle because the snoop keeps the line slot closed until its data read is done. The same event clears the holds-shared bit of an MSHR for the line and drops that bit from an upgrade request arriving in that cycle.

Holds
-----

The head snoop is held before S0 while the cache reports a pin in its set (``dc_coh_snoop_pinned_i``) or while the reservation's hold window covers its line. Each has its own cycle count, 16 for pins and 64 for LR holds, and a hold ends when its count is used up. Both counts clear when the snoop leaves. The drain hold needs no count, because no drain passes TAG from S0 on and the slot waits for a drain already in DATA.

The cache keeps eight pins, one per fill in turn. A fill writes its state at most every second cycle, so the ninth fill after a pin comes 16 cycles later at the earliest, when that pin has ended. A pinned way is added to the victim exclusion mask.

Reservation
-----------

``rdl_coh_resv`` holds the reserved line, a valid bit and the hold window. It is set by an LR from the store buffer and cleared by an SC, by a line gone event for the line (eviction or ``SNOOP_INV``) and by reset. An LR whose line leaves in the same cycle sets nothing. ``SNOOP_SHARED`` leaves the reservation in place. The hold window opens with each LR and lasts 64 cycles, or until the reservation is cleared.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 38 8 54

   * - Port
     - Dir
     - Meaning
   * - ``coh_dc_snoop_valid_o``, ``coh_dc_snoop_o``
     - out
     - snoop offered to the cache, the head of the snoop port buffer
   * - ``dc_coh_snoop_accept_i``
     - in
     - the cache opens its slot for the snoop in the next cycle
   * - ``dc_coh_snoop_pinned_i``
     - in
     - the snoop's set holds a pinned line
   * - ``dc_coh_snoop_result_valid_i``, ``dc_coh_snoop_state_i``
     - in
     - state the snoop found, I on a miss (S3)
   * - ``dc_coh_snoop_data_i``
     - in
     - bank read data, the line in S4
   * - ``dc_coh_line_gone_valid_i``, ``dc_coh_line_gone_i``
     - in
     - a line left the cache by eviction or ``SNOOP_INV``
   * - ``coh_mshr_snoop_line_o``
     - out
     - the head snoop's line, matched against the victim entries
   * - ``mshr_coh_victim_hit_i``, ``mshr_coh_victim_data_i``
     - in
     - victim entry that holds the line after its tag was read, and the lines of both entries
   * - ``sb_coh_lr_valid_i``, ``sb_coh_lr_line_i``
     - in
     - an LR performed at the store buffer head
   * - ``sb_coh_sc_valid_i``
     - in
     - an SC performed, whether it succeeded or not
   * - ``coh_sb_resv_valid_o``, ``coh_sb_resv_line_o``
     - out
     - the reservation, compared with an SC's line by the store buffer
   * - ``coh_top_sresp_data_o``
     - out
     - the line buffer
   * - ``top_coh_sresp_data_done_i``
     - in
     - beat 1 of ``SRESP_SNOOP_ACK_DATA`` left the port

The store buffer drives the LR and SC inputs low until it performs LR and SC.

Registers
---------

The agent holds the line buffer (512 flip-flops), its busy bit and the phase, beat and outcome of the snoop (7), the two hold counts (12) and the reservation (42). The cache adds 9 flip-flops of snoop stages and 115 of pins, and ``rdl_top`` a snoop port buffer of two 35-bit entries and three more bits per entry of the snoop response port buffer.

Assertions
----------

``rtl/assert/rdl_coh_checker.sv`` is bound into ``rdl_coh`` with every signal by name. It checks the pass-through of requests, responses and GrantAck, that GrantAck waits while a snoop response is sent, the response opcode, line and beats, that the snoop leaves the port buffer with its last transfer, that a lookup starts only from idle with no hold, that each lookup answers three cycles after it was accepted, that a line is never both in the cache and in a victim entry, that every hold ends within 80 cycles and that the hold window implies a reservation.

Testing
-------

``make test-unit-dc`` runs ``tb_rdl_coh_snoop``, which connects ``rdl_dc`` and ``rdl_coh`` and drives the line port, a drain pipe, the victim entries, the store buffer's LR and SC and the snoop channel. It checks every response against its own model of the lines it wrote.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - What it checks
   * - ``snoop_states``
     - ``SNOOP_INV`` and ``SNOOP_SHARED`` against M, E, S and I lines, with and without port backpressure, the state after, the line gone event and the idle latency (4 cycles from the head to the push, reported as ``MEASURE coh.snoop_latency_internal``); ``SNOOP_SHARED`` of an M line followed by ``SNOOP_SHARED`` and ``SNOOP_INV`` of the S copy
   * - ``snoop_victim``
     - a line in a victim entry answers both snoops with its data, and misses after the entry is freed
   * - ``snoop_pin``
     - a fill pins its way against victim choice for 16 cycles and holds a snoop to its set for as long, and a second fill in the set does not hold the waiting snoop again
   * - ``snoop_drain``
     - a drain between TAG and its write finishes before the snoop reads the line, and a drain offered while a snoop waits is refused
   * - ``snoop_resv``
     - LR sets and SC clears the reservation, ``SNOOP_SHARED`` keeps it, ``SNOOP_INV`` and an eviction clear it, the hold lasts 64 cycles, an SC ends it, and an LR spinning every 20 cycles does not hold a snoop past 64 cycles
   * - ``snoop_pin_lr``
     - a snoop held by a fill pin still waits for the LR that the fill served until its SC

The MSHR side of the agent is tested with ``rdl_mshr`` by ``make test-unit-mshr`` (see :doc:`rdl_mshr`).
