rdl_coh
=======

``rdl_coh`` is the MESI agent between ``rdl_mshr``, ``rdl_dc`` and the cluster port buffers in ``rdl_top``. It passes requests and responses through as wires, answers snoops one at a time, and holds the LR reservation in ``rdl_coh_resv``. The rules at the cluster port are given under Cluster ports in :doc:`../interface`.

Snoop pipeline
--------------

A snoop stays at the head of the snoop port buffer in ``rdl_top`` until its response has been handed to the snoop response port buffer, so the agent keeps no copy of it. The cache reads the set on the tag copy of pipe 1, which is blocked for that cycle.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Step
   * - S0
     - the head is not held and the line buffer is free, so ``coh_dc_snoop_valid_o`` rises and drains are refused. The cache opens its slot in the next cycle unless a line operation or a pipe drain in DATA holds it.
   * - S1
     - tag copy 1 reads the snoop's set
   * - S2
     - tags compared, and the new state written: I for ``SNOOP_INV``, S for ``SNOOP_SHARED``
   * - S3
     - the agent gets the old state and the victim entry match, and an M line is read on all banks
   * - S4
     - the line is taken from the banks or the victim entry into the 512-bit line buffer, and the first response transfer is pushed

With the port buffer empty, a snoop that reaches the head in cycle A + 1 is pushed in A + 5 and is on the port in A + 6. The second beat of ``SRESP_SNOOP_ACK_DATA`` is pushed in the next cycle with room, and GrantAck waits until it is. The port buffer keeps only headers and reads the data from the line buffer, which stays busy until beat 1 has left (``top_coh_sresp_data_done_i``). A new snoop starts only when the line buffer is free.

A ``SNOOP_INV`` that finds the line valid reports it on the cache's line gone output in S3, as an eviction does in the cycle after its slot. Both reach ``rdl_rchk`` as one line event, and never in one cycle, because the snoop keeps the slot closed until its data read. The same event clears the holds-shared bit of an MSHR for the line.

Holds and reservation
---------------------

The head snoop waits before S0 while the cache reports a pin in its set (``dc_coh_snoop_pinned_i``) or the reservation's hold window covers its line. Each hold has its own count, 16 cycles for pins and 64 for LR holds, and ends when its count is used up. Both counts clear when the snoop leaves. The drain hold needs no count, because no drain passes TAG from S0 on and the slot waits for a drain already in DATA.

``rdl_coh_resv`` holds the reserved line, a valid bit and the hold window. An LR from the store buffer sets it, unless its line leaves in the same cycle. An SC, a line gone event for the line and reset clear it, and ``SNOOP_SHARED`` leaves it. The window opens with each LR and lasts 64 cycles or until the reservation is cleared. An LR does not extend the hold of a snoop already waiting, so the snoop is answered when its count ends.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Meaning
   * - ``coh_dc_snoop_valid_o``, ``coh_dc_snoop_o``, ``dc_coh_snoop_accept_i``
     - out, in
     - snoop offered to the cache, slot in the next cycle
   * - ``dc_coh_snoop_pinned_i``
     - in
     - the snoop's set holds a pinned line
   * - ``dc_coh_snoop_result_valid_i``, ``dc_coh_snoop_state_i``, ``dc_coh_snoop_data_i``
     - in
     - state found in S3, line in S4
   * - ``dc_coh_line_gone_valid_i``, ``dc_coh_line_gone_i``
     - in
     - a line left by eviction or ``SNOOP_INV``
   * - ``coh_mshr_snoop_line_o``, ``mshr_coh_victim_hit_i``, ``mshr_coh_victim_data_i``
     - out, in
     - victim entry match for the head snoop, and the victim lines
   * - ``sb_coh_lr_valid_i``, ``sb_coh_lr_line_i``, ``sb_coh_sc_valid_i``
     - in
     - LR and SC performed at the store buffer
   * - ``coh_sb_resv_valid_o``, ``coh_sb_resv_line_o``
     - out
     - the reservation
   * - ``coh_top_sresp_data_o``, ``top_coh_sresp_data_done_i``
     - out, in
     - line buffer, and beat 1 left the port

The agent holds the line buffer (512 flip-flops), its busy bit and the phase, beat and outcome of the snoop (7), the hold counts (12) and the reservation (42). The cache adds 9 flip-flops of snoop stages and 115 of pins, and ``rdl_top`` a snoop port buffer of two 35-bit entries and three bits per entry of the snoop response buffer.

Checker and testbench
---------------------

``rtl/assert/rdl_coh_checker.sv`` asserts the pass-through, that GrantAck waits while a snoop response is sent, the response opcode, line and beats, that a lookup starts only from idle without a hold and answers three cycles after acceptance, that a line is never both in the cache and in a victim entry, that every hold ends within 80 cycles and that the hold window implies a reservation.

``make test-unit-dc`` runs ``tb_rdl_coh_snoop`` on seeds 5 and 6, which joins ``rdl_dc`` and ``rdl_coh``, drives the line port, a pipe drain, the victim entries, LR and SC and the snoop channel, and checks every response against its model. ``make test-unit-mshr`` tests the MSHR side of the agent (see :doc:`rdl_mshr`).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Checks
   * - ``snoop_states``
     - both snoops on M, E, S and I lines with and without backpressure, the state after, the line gone event, the idle latency of 4 cycles from head to push (``MEASURE coh.snoop_latency_internal``), and ``SNOOP_SHARED`` of an M line followed by both snoops of the S copy
   * - ``snoop_victim``
     - a line in a victim entry answers both snoops with its data, and misses once the entry is freed
   * - ``snoop_pin``
     - a fill pins its way for 16 cycles and holds a snoop to its set as long, and a second fill does not hold the waiting snoop again
   * - ``snoop_drain``
     - a drain between TAG and its write finishes before the snoop reads the line, and a drain offered while a snoop waits is refused
   * - ``snoop_drain_pair``
     - two drains in consecutive cycles on other banks of one line, with a ``SNOOP_INV`` offered at each cycle around them
   * - ``snoop_resv``
     - LR sets and SC clears the reservation, ``SNOOP_SHARED`` keeps it, ``SNOOP_INV`` and eviction clear it, the hold lasts 64 cycles or until an SC, and an LR every 20 cycles does not hold a snoop past 64 cycles
   * - ``snoop_pin_lr``
     - a snoop held by a fill pin still waits for the LR that the fill served until its SC
   * - ``snoop_pin_lr_spin``
     - LR and SC repeated on a pinned line while a ``SNOOP_INV`` waits, answered within the pin and one LR hold (16 + 64 cycles, the idle latency of 4 and 8 of slack)
