rdl_coh
=======

``rdl_coh`` is the MESI agent between ``rdl_mshr``, ``rdl_dc`` and the cluster ports. It passes requests and responses through as wires, answers snoops one at a time through its snoop response register, and holds the LR reservation in ``rdl_coh_resv``. The rules at the cluster port are given under Cluster ports in :doc:`../interface`.

Snoop pipeline
--------------

A snoop waits at the head of the snoop port buffer in ``rdl_top`` until its last response transfer has been loaded into the snoop response register, so the agent keeps no copy of it. The cache reads the set on the tag copy of pipe 2, which is blocked for that cycle, or on pipe 0's copy while the load pipe is off.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Step
   * - S0
     - the head is not held, so ``coh_dc_snoop_valid_o`` rises and drains are refused. The cache opens its slot in the next cycle unless a line operation or a drain holds it.
   * - S1
     - the tag copy reads the snoop's set
   * - S2
     - tags compared, and the new state written: I for ``SNOOP_INV``, S for ``SNOOP_SHARED``
   * - S3
     - the agent gets the old state and the victim entry match, and an M line has banks 0 to 3 read
   * - S4
     - banks 4 to 7 are read, and the SnpAck, or beat 0 of the SnpAckData from the banks or the victim entry, is loaded into the response register
   * - S5
     - the first transfer is valid on the port, and beat 1 is loaded when beat 0 is taken

The response register is the port register of the snoop response channel, 297 bits of ``cluster_sresp_t`` and a valid bit. It is loaded when it is empty or being taken and holds its transfer until ``top_coh_sresp_ready_i``. A beat of an M line is loaded straight from the bank outputs, which the cache keeps until ``coh_dc_snoop_data_wait_o`` reports the beat taken, and a victim entry's beat from ``mshr_coh_victim_data_i``. The victim entry stays valid until its PutAck, which the L2 sends only after it has taken beat 1.

A GrantAck is loaded only into an empty register while no snoop response is due (before S4 of an accepted snoop), so the two beats stay together and the L2's ready does not reach into the MSHRs. ``coh_mshr_grant_ack_ready_o`` comes from registers. A snoop that reaches the head in A + 1 has its first transfer valid in A + 6, and beat 1 follows in A + 7 when beat 0 is taken in A + 6. The next snoop reaches the agent in the cycle after the last transfer is loaded.

A ``SNOOP_INV`` that finds the line valid reports it on the cache's line gone output in S3, as an eviction does in the cycle after its slot. Both reach ``rdl_rchk`` as one line event, and never in one cycle, because the snoop keeps the slot closed until its data read. The same event clears the holds-shared bit of an MSHR for the line.

Upgrades meeting a snoop
------------------------

A GetM with ``holds_shared`` set must not be offered to the L2 after a ``SNOOP_INV`` has taken the S copy of its line. The cache writes the state in S2, one cycle before the MSHRs see the line gone event in S3, and a GetM can already have left the MSHR for the request port, so the port clears the bit as well. ``coh_top_snoop_inv_o`` is high from S1 to S3 of a ``SNOOP_INV``, and the port compares the line of the head snoop with the GetM that is being loaded into its port register or skid and with the GetM in its skid. On a match the bit is cleared. The GetM in the port register is already offered, so it is left unchanged and the L2 answers it with data. In S1 the cache still holds the S copy, so a GetM that enters the port in S1 is sent for data although it could have kept the bit. This costs a data transfer and keeps the window to one phase of the agent.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Where the GetM waits in S1 to S3
     - ``holds_shared`` at the port
   * - port register, valid on ``lsu_l2_req_valid_o``
     - kept, and answered with data
   * - skid, or moving from the skid to the port register
     - cleared
   * - MSHR output, entering the port register or the skid
     - cleared
   * - MSHR output, stalled because the skid is full
     - cleared in the MSHR entry at S3
   * - MSHR, not yet offered
     - cleared in the MSHR entry at S3

``rtl/assert/rdl_top_checker.sv`` asserts that a GetM shown for the first time on ``lsu_l2_req_o`` with ``holds_shared`` set finds the way its MSHR kept still in S (``a_req_upgrade_still_shared``).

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
   * - ``dc_coh_snoop_result_valid_i``, ``dc_coh_snoop_state_i``
     - in
     - state found in S3
   * - ``dc_coh_snoop_data_i``, ``coh_dc_snoop_data_wait_o``
     - in, out
     - bank outputs, beat 0 in the lower half from S4 and beat 1 in the upper half from S5, and the beats of an M line not yet loaded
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
   * - ``coh_top_snoop_inv_o``
     - out
     - a ``SNOOP_INV`` is between S1 and S3, for the request port
   * - ``coh_top_sresp_valid_o``, ``coh_top_sresp_o``, ``top_coh_sresp_ready_i``
     - out, in
     - the snoop response register with the beat's data, and the L2 takes it

The agent holds the snoop response register (297 bits and a valid bit), the phase and outcome of the snoop (5), the beats still to be taken from the banks (2), the hold counts (12) and the reservation (42), 359 flip-flops in all. The cache adds 10 flip-flops of snoop stages and copy select and 115 of pins, and ``rdl_top`` a snoop port buffer of two 35-bit entries.

Checker and testbench
---------------------

``rtl/assert/rdl_coh_checker.sv`` asserts the pass-through, that the response register holds its transfer while it is not taken and is loaded only when empty or being taken, that a GrantAck enters only an empty register while no snoop response is due, the response opcode, line, beat and ``txn_id``, that beat 1 is valid in the cycle after beat 0 is taken, that the snoop leaves the port buffer with its last transfer, that bank beats are waited for only for an M line and in order, that a lookup starts only from idle without a hold and answers three cycles after acceptance, that a line is never both in the cache and in a victim entry, that every hold ends within 80 cycles and that the hold window implies a reservation.

``make test-unit-dc`` runs ``tb_rdl_coh_snoop`` on seeds 5 and 6, which joins ``rdl_dc`` and ``rdl_coh``, drives the line port, a pipe drain, the victim entries, LR and SC and the snoop channel, and checks every response against its model. ``make test-unit-mshr`` tests the MSHR side of the agent (see :doc:`rdl_mshr`).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Case
     - Checks
   * - ``snoop_states``
     - both snoops on M, E, S and I lines with and without backpressure, the state after, the line gone event, the idle latency of 5 cycles from the head to the first valid transfer (``MEASURE coh.snoop_latency_internal``), and ``SNOOP_SHARED`` of an M line followed by both snoops of the S copy
   * - ``snoop_copy``
     - sixteen snoops, alternately with the load pipe on and off, while every pipe with a free tag port reads another set each cycle. Exactly one tag port is blocked for one cycle per snoop, pipe 2's when on and pipe 0's when off, and every response and state matches the model.
   * - ``snoop_backpressure``
     - SnpAckData of an M line with beat 0, and then beat 1, held for 1, 2, 5 and 9 cycles. The data must match the line, loads to banks 4 to 7 must be refused and loads to banks 0 to 3 granted while beat 0 is held, and every bank serves loads while beat 1 is held.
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
