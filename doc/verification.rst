Verification
============

Every unit has a testbench, described on its unit page. The top-level testbench ``rdl_tb`` is built by Verilator around ``rdl_top`` with assertions and runs single-core tests, kernel traces and cluster tests of up to four instances. Proofs cover the MSHRs, both queues, the store buffer and the retire check, and mutants show that the tests catch faults. ``make test`` runs all of it with coverage, and every run ends with one result line::

    TEST <group>.<name> PASS
    TEST <group>.<name> FAIL <reason>

``dv/tests/known_failures*.txt`` lists the tests that fail on the current design, with their reasons.

Running the tests
-----------------

``make test-top`` builds the harness in ``build/dv`` and runs the lists ``dv/tests/top_tests*.txt`` two tests at a time (half the cores under ``make test``), each under a 600 s time-out. A test must finish within 150 s when run alone, because it can take twice as long under ``make test``, so longer tests are split into list entries. Each log ends with ``WALL top.<name> <seconds> s``, and the summary of ``make test`` lists the ten longest tests. ``make test-kernels`` runs the kernel traces and ``make test-unit-<unit>`` one unit testbench. You can run one top-level test by hand::

    build/dv/obj/rdl_tb rand_large --seed 31
    build/dv/obj/rdl_tb random_init --seed 91 +verilator+rand+reset+2 +verilator+seed+91
    build/dv/obj/rdl_tb kernel --trace build/kernels/quicksort.trace --name quicksort

The options below help you triage a failure. ``test-top`` uses none of them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Option
     - Effect
   * - ``--continue-on-assert``
     - goes on after a design assertion fires, to show whether the functional checks fail too
   * - ``--clean-upgrades``
     - the L2 model answers every upgrade from a listed sharer with GrantM_CLEAN
   * - ``--status-grace N``
     - lets ``ready_index`` pass the LQ tail for N cycles after a flush instead of one
   * - ``--log-ports FROM TO``
     - prints the core port traffic of each cycle from FROM to TO
   * - ``--as NAME``
     - changes the name on the result line

A failed assertion gives its file and line on the result line. Measurements add ``MEASURE <name> <value> target <target>`` and kernels ``KERNEL <name> cycles <n> loads <n> flushes_per_1000_loads <x>``. The harness is built with ``--x-assign unique --x-initial unique``, so ``+verilator+rand+reset+2`` gives a random initial state. You run one unit case by naming it (``make test-unit-dc DC_UNIT_CASES=drain_victim_data``, ``make test-unit-mshr MSHR_UNIT_RUNS=victim_hold:91``). :doc:`design_review` gives the tests of each reviewed case.

Top-level testbench
-------------------

The testbench holds three models in ``dv/harness``, written from :doc:`interface` alone: a core model on the core ports, an L2 directory model on the cluster channels, and a reference model that gives the expected value of every load. ``dv/rdl_top_sim.f`` adds the memory models and bound checkers to ``rtl/rdl_top.f``.

An output that changes after the inputs of a cycle are applied fails the test. The bench also checks that the tails equal the core model's after two idle cycles, that ``ready_index`` passes the LQ tail only in the cycle after a flush, and that each CSR response comes two cycles after its request and matches a register model. The random tests read the PMP registers in about one cycle in a hundred.

Core model
~~~~~~~~~~

The core model dispatches an op stream in order, up to two a cycle with reused ROB tags, issues operands in random order from the cycle after dispatch and retires by the interface rules. It flushes on traps, replays, random points and after wrong-path bursts, half of the flushes with a dispatch, and changes the translation context only while no op is in flight. A directed test can force a flush at an op (``flushAt``) and fix operand delays (``addr_delay``, ``data_delay``).

Each ready address goes to a random free slot that may take it, and a plain load tries slot 2 first in a share of the cycles (``load_slot_prob``, 0.3 by default). A test can ask for one slot (``preferred_slot``), keep to slots 0 and 1 (``address_slots``, or ``--address-slots 2`` for a run) or hold addresses until dispatch has run ahead (``holdAddresses``). A test fails when slot 2 carries an SQ pointer or an entry without a plain load, or a writeback after the load pipe has been off for 16 cycles.

The model fails a test on a writeback, exception, cause, ``tval`` or load value that the interface does not allow for the op, on non-zero store data, and on dispatch ready while fewer than two ops fit. A committed op must not write back before its commit, take an exception after it or be named by a replay, and no younger load or access may write back before an ordering FENCE or an SFENCE.VMA.

An out-of-range fault may report the value its entry keeps (VA bits 47:0 with bits 63:48 set to the inverse of bit 47, or to ones when untranslated) instead of the exact VA. The model requires the kept value when the interface holds the operand in its entry for certain, which is behind an SFENCE.VMA that has not written back, for a load behind a committed FENCE with W before R, and on slot 2 with the load pipe off in the issue cycle and the next. Otherwise it accepts either value, because the model does not follow every hold of the interface. A part 1 that leaves the range behind an in-range part 0 must report its exact VA.

Reference model
~~~~~~~~~~~~~~~

The reference model keeps the committed image, written at retire, and atomics perform on it at their commit. A load is checked at writeback against that image overlaid with every older store in flight (wrong-path stores included, none behind a trapping op), at retire against the image, and in a kernel against Spike too. An SC must fail without a reservation, to another line, or after a PutM of the reserved line or a Get for it without a shared copy. Either outcome is accepted after a Get in the reserved set, and otherwise the SC must succeed. A load behind an SC with an open outcome is checked at its retire only. Under translation the image is kept by physical address.

Each test ends by waiting for the LSU and the L2 to go idle and reading back every touched doubleword. Most random tests then load 16 lines into each of the 64 sets and compare the L2 memory with the image, so every committed store must have reached memory once and in order.

L2 model
~~~~~~~~

The L2 model is an inclusive directory for up to four cores that serializes each line until its GrantAck. A lone reader gets GrantE, or GrantS in 30 % of the cases so that stores need upgrades (kernels and measurements always get GrantE). An upgrade from a listed sharer gets GrantM_CLEAN or GrantM at random. Every channel has random backpressure and every response a random delay. The model fails a test on a request or snoop response withdrawn or changed while not taken, a Get ``txn_id`` outside 0 to 7 or a PutM one outside 8 to 9, a reused ``txn_id``, split PutM beats, a Get that the interface forbids, a GrantAck or snoop response without its cause, a line writable at one core while listed at another, a GetM with ``holds_shared`` set that is first offered after the response to a SNOOP_INV of its line and before a new grant of it, and a stale PutM with one core unless the phantom requester was used. The single-core bench passes the responses to the snoops a test shows to this check.

``snoop_stall_prob`` holds snoops back, and ``grants_before_put_acks`` draws PutAck delays from 40 to 200 cycles. The single-core snoop tests use a phantom requester without a port, which takes a line as GetM and writes one doubleword.

Single-core tests
-----------------

These tests are listed in ``dv/tests/top_tests.txt`` and ``top_tests_core.txt``. The random tests use 600 to 4,000 ops and fail with ``never reached`` when their case did not happen. Every test fails on a design assertion, a harness exception, a missing result line, a cycle limit, or 5,000 cycles without a dispatch, writeback, retire or cluster transfer (20,000 under heavy backpressure and for kernels).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``self_check``
     - planted testbench faults are caught: a wrong reference or L2 byte, a flipped writeback bit, a lost writeback
   * - ``l2_model``
     - the L2 model alone with two scripted cores
   * - ``reset_outputs``
     - outputs low in reset and the cycle after, dispatch ready low until the 66th cycle and high by the 104th (the test's own limit)
   * - ``first_cycle_access``, ``first_cycle_csr``
     - dispatch, or CSR accesses, from the first cycle with ready high
   * - ``csr``
     - every LSU CSR and invalid addresses against a register model
   * - ``load_to_use``, ``ops_per_cycle``
     - a lone hit in every bank writes back four cycles after issue on each slot (``MEASURE load_to_use_slot<n>``, the worst as ``load_to_use``), and 10,000 bank-disjoint hits run at 1.9 ops per cycle or more
   * - ``load_burst``
     - 30 hits to four lines, held and then issued three a cycle on three banks, all written back within 14 cycles of the first issue (``MEASURE load_burst``)
   * - ``rand_load_slot``
     - 3,000 random ops over 260 lines with heavy backpressure and flushes, loads to slot 2 first in 70 % of the cycles, needing 500 slot 2 addresses and 50 cycles with three
   * - ``rand_lsuctl_toggle``
     - 4,000 random ops over 68 lines, flipping the load pipe in about one cycle in 50, needing 20 writes and 200 slot 2 addresses with the pipe on and with it off
   * - ``forwarding``
     - full, inner and partial cover, several stores under one load, youngest store wins
   * - ``bank_conflict``
     - loads to one bank in one cycle
   * - ``upgrade``
     - stores to lines in S, upgraded with and without data
   * - ``rand_small``, ``rand_large``, ``rand_conflict``
     - random mixes over four lines, over 4,096 lines with evictions, and over 40 lines in two sets
   * - ``backpressure``
     - ready low 70 % of the time, responses delayed up to 40 cycles
   * - ``flush``, ``flush_storm``
     - random flushes and wrong-path bursts, up to a quarter of all cycles
   * - ``queue_full``
     - both queues full, with 100 cycles of dispatch ready low
   * - ``exceptions``, ``address_edges``
     - faulting accesses in traffic, and every size at address 0, around 2\ :sup:`40`, at offsets -2048 and 2047 and wrapping past 2\ :sup:`64`
   * - ``mode_basic``, ``mode_aggressive``
     - the predicted modes, with an early load and a replay of a stale value
   * - ``getm_after_silent_evict``
     - GetM with ``holds_shared`` 0 after a silent eviction from S, and 1 from S
   * - ``upgrade_after_inv``
     - 24 variants of a store upgrade that waits behind a GetS held on the port while SNOOP_INV, queued behind an LR hold, takes the S copy. The GetM must carry ``holds_shared`` 0, and at least one variant must reach a GetM waiting at the snoop response
   * - ``upgrade_inv_deep_wait``
     - 48 variants of the same case in which request ready is low from the LR writeback and the store data comes 4 to 28 cycles late, so two GetS fill the port register and the skid and the GetM waits behind both. The GetM must carry ``holds_shared`` 0, and at least one variant must have two other requests taken between the snoop response and the GetM
   * - ``dirty_victims_grants_first``
     - every way dirty, then 576 misses holding all MSHRs and both victim entries
   * - ``coalesce_drain``
     - 80 streams of overlapping stores into one line, split by the drain start at different points (``sb.coalesce_start`` checks the offsets)
   * - ``retire_with_flush``
     - 20 flushes in cycles retiring a store, 20 retiring a load, and one retiring two ops

Reset tests
~~~~~~~~~~~

Before a reset in traffic a test runs until ops are in flight and a Get waits, and before every other reset until a store buffer GetM waits, for at most 3,000 cycles (``reset_mid_traffic``), 400 (``reset_snoop_first_cycle``) or 2,000 (``reset_predicted_mode``). Inputs are random while ``rst_ni`` is low, and the first dispatch is checked with the core model's first-cycle stall off (``dispatch_first_ready``). A walker or cluster response cannot come before a request, so it has no first-cycle case.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Test
     - In flight at the resets
     - Access right after reset
   * - ``reset_outputs``, ``first_cycle_access``, ``first_cycle_csr``, ``random_init``
     - nothing
     - dispatch or a CSR access
   * - ``reset_mid_traffic``
     - ops, a miss, a GetM and a PutM without its PutAck
     - dispatch in the first cycle with ready high
   * - ``reset_snoop_first_cycle``
     - ops, a miss and a GetM
     - a snoop, taken in the second cycle and answered 6 cycles later with SnpAck
   * - ``reset_predicted_mode``
     - ops, a miss and a GetM in basic (odd seed) or aggressive mode. Before the third reset ``0x103`` is written to ``rdl_mdpctl`` and reset asserted on the cycle of the 64-cycle clear that the seed selects, so any 64 consecutive seeds from an even one cover each cycle once. A read shows bit 8 set two cycles before a reset two or more cycles into the sweep.
     - ``rdl_mdpctl`` read as ``0x100``, then 3,000 ops checked as in conservative mode
   * - ``drain_reset_mid_drain``
     - drains 1 to 16 cycles after their retire, and a missing store at the head
     - a CSR read, a snoop and dispatch
   * - ``drain_reset_walk_in_flight``
     - a walk, a miss and an unanswered snoop
     - dispatch to the page whose walk was cut off
   * - ``cluster_reset_one_core``
     - ops, a Get and a snoop of one core among four
     - dispatch in the first cycle with ready high

Measurements and stall accounting
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/top_tests_perfv.txt`` holds these tests and the two reset tests above. ``stall_accounting`` runs 4,000 random ops with flushes, misses and retire stalls (seeds 3, 4 and 5 in the three modes) and needs every stall class except ``empty``, ``operand``, ``commit``, ``ready_stale``, ``ready_check`` and ``unexplained``. ``store_streams`` prints ops per cycle of load and store patterns on lines in M without a target. ``ops_per_cycle_mixed`` runs 10,000 bank-disjoint hits, one op in three a store, at 1.9 ops per cycle or more.

Progress of the oldest load
~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests (``top_tests_starve.txt``) bound the wait of the oldest load behind victims, pins and contested lines by a sum of interface figures, and each prints its longest wait as a ``MEASURE`` line.

.. list-table::
   :header-rows: 1
   :widths: 22 58 20

   * - Test
     - Traffic and bound
     - Bound in cycles
   * - ``starve_oldest``
     - 1,200 doubleword accesses over twelve lines of set 0, grants after 20 to 60 cycles, PutAcks after 40 to 200. Bound: five rounds of both victim entries (PutAck delay plus 16), two 84-cycle misses, the 16-cycle pin and 32 of slack.
     - 1,296
   * - ``starve_oldest_mixed``
     - 1 to 8 byte accesses, adding a GetM with a dirty victim for each of the 28 SQ and store buffer entries, and the interface count of a load behind a partly covering store (``oldest_counted_wait``)
     - 9,696, and 1,500 counted
   * - ``starve_cluster``
     - four cores over ten shared lines of set 0, snoops stalled 20 % of the time, 200 snoops. Bound: ``starve_oldest`` plus one request of each other core (106-cycle snoop limit and a miss), within 64 cycles of core 0's previous load.
     - 1,930
   * - ``starve_cluster_mixed``
     - 2, 4 and 8 byte accesses, with the 1,500-cycle count of core 0 started at its last retire, slightly stricter than the interface
     - 26,290, and 1,500 counted

Retire check and predictor tests
--------------------------------

These tests (``tests_retire.cpp``) force the retire check cases from the ports. An older miss holds the round's store addresses about 40 cycles while the round's load hits, and each op is checked with and without the late stores. Odd seeds run basic mode and even seeds aggressive mode, and the collision tests run aggressive mode.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``retire_rewrite_match``
     - 24 rounds of a store rewriting equal bytes. No replay, and retire no earlier than the fourth cycle after the store's address writeback.
   * - ``retire_partial_mismatch``
     - 24 rounds sharing one equal and one different byte in six placements, with one replay named no earlier than the second cycle after the address writeback and never passed by ``ready_index``
   * - ``retire_pair_same_byte``
     - 24 rounds of two stores retiring together on a byte of the load, which replays exactly when the younger store's byte mismatches
   * - ``retire_store_then_load``
     - 30 rounds. Equal bytes pass four cycles after the address writeback, a mismatch is named within four, and an ordered load retires in the store's cycle or the next.
   * - ``mdp_alias_collision``, ``mdp_collision_observed``
     - a collision of a load and a store on one predictor index leaves the load's color 1, not the store's 3
   * - ``replay_low_after_flush``
     - ``replay_valid`` is low in the cycle after a replay flush

In the collision tests a load on I must perform early beside a load on an entry J that holds 3 (so I is below 3), and must wait after stores on J have lowered the global color to 0 (so I is above 0). The observing load follows the replay by three cycles, because a read between the collision's two writes returns the store's value.

Store check tests
-----------------

These tests (``tests_check.cpp``) run in basic (odd seeds) or aggressive mode and fail on a replay of a load that wrote back the program-order value.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``check_issue_offsets``
     - load address from 3 cycles before to 3 after the store address, four shapes, both modes, at most one replay
   * - ``check_store_load_store``
     - S1, L, S2 on one doubleword, both stores checked together. L replays exactly when S1 changes its bytes.
   * - ``check_older_load``
     - younger stores never replay an older performed load
   * - ``check_flush``
     - flushes 1 to 12 cycles after the store address, half of them in the cycle of the check
   * - ``check_retire_next``
     - an early-checked store lets an equal load retire in its cycle or the next and replays a differing one once
   * - ``check_random``
     - random traffic with slow retire, with a stale writeback replayed

Atomic and fence tests
----------------------

These tests (``tests_atomic.cpp``) take the values of atomics from the reference model at the commit, and the core model checks the fence rules. Where the mode matters, the seed modulo 3 selects it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``atomic_model``
     - the reference model alone: 21 hand-worked AMO vectors, the SC rules and fault causes
   * - ``atomic_amo_ops``
     - nine AMO functions in both sizes at sign and carry edges, every ``aq`` and ``rl``
   * - ``atomic_lr_sc``
     - SC without LR, to another line or address, after an eviction of the reserved set, after a store, and after a second LR
   * - ``atomic_then_load``, ``atomic_in_flight``
     - loads right behind an AMO and a successful and failed SC, and 60 rounds of atomics among accesses to the same bytes
   * - ``atomic_fence``
     - 42 rounds of FENCE with seven set pairs, FENCE.TSO and SFENCE.VMA in every operand form
   * - ``atomic_misaligned``
     - misaligned atomics and addresses above 2\ :sup:`40` trap with their cause and ``tval``
   * - ``atomic_random``
     - 3,000 ops with 12 % atomics and 3 % fences
   * - ``commit_no_train``
     - FENCE, FENCE.TSO, LR, SC, AMO and SFENCE.VMA retired in slot 0 and slot 1, many beside a retiring plain load, in aggressive mode (seed 470) and from random power-up state in conservative and basic mode (seeds 471, 472), with the top checker's rule that only a retiring plain load or a leaving store sends a predictor success update
   * - ``barrier_pair``
     - 40 rounds of a barrier dispatched with a younger load issued at once, in the three modes on seeds 501 to 503 (``top_tests_timing.txt``)

Translation, PMP and misaligned access tests
--------------------------------------------

These tests write their page tables into the L2 memory before reset, from 4 KB frames at ``0x0100_0000``, and PMP entry 15 grants everything. The walker model walks the committed image, takes a request when its random ready is high (60 % by default), answers after 2 to 24 cycles and reads PTEs as supervisor loads under PMP. It fails a test on a changed request, a second request before the response, or a request while the context does not translate.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``xlate_model``
     - the reference translation and PMP alone, including misaligned atomics and walker access faults
   * - ``rand_sv39``, ``rand_sv48``
     - three address spaces with global pages, synonyms, wide leaves and more pages than the DTLB holds, switching ASID, privilege, SUM and MXR, needing walks ending at every level, 100 walks and non-canonical, permission, A and D faults
   * - ``pmp_random``
     - three rounds of 16 random entries, a quarter locked, written and read back, then accesses in each privilege
   * - ``xlate_errors``
     - one access for each kind of error, and no fault for loads from a page with D clear or an LR from a read-only page
   * - ``sfence_remap``, ``sfence_forms``, ``sfence_walk_in_flight``
     - a PTE rewritten before SFENCE.VMA (design review row 4), nine operand forms on a global and a non-global page, and a commit during a wrong-path walk of the old PTE
   * - ``misalign_random``, ``misalign_in_page``
     - 3,000 split accesses across doublewords, lines and pages with 100 page and 100 line crossings and 20 second-part faults, and 500 split loads inside their page
   * - ``misalign_part_fault``, ``misalign_first_part_fault``
     - one part faults after a long walk while the other hits, and the fault carries the faulting part's address
   * - ``misalign_store_check``, ``_second``
     - a split load with one part performed is replayed by a changing store to that part, not by an equal one
   * - ``misalign_evict_first``, ``_second``
     - a split load whose first or second line is evicted after it performed replays
   * - ``page_cross_youngest_first``
     - design review row 5: three page-crossing loads or stores issued youngest first all finish
   * - ``misalign_color_random``
     - split loads issued by color past a store to either part are replayed, 20 in each part
   * - ``split_hit_latency``
     - a split load hitting in both parts writes back five cycles after issue. The page-crossing latency is printed only.
   * - ``cluster_split_inv_first``, ``_second``
     - MP with fences, one part of the reader's split load invalidated while the other waits
   * - ``tval_kept_bare``, ``tval_kept_sv39``, ``tval_kept_sv48``
     - out-of-range loads and stores alone on every slot report the exact VA, and behind a committed FENCE with W before R, behind an SFENCE.VMA or on slot 2 with the load pipe off the kept value, for addresses worked out by hand (upper bits that differ from the kept value and that match it, a split access leaving the range in its second part, which reports the exact VA of that part, and a canonical unmapped control). Stores behind a committed AMO may report either value. No walk is sent for a page that no in-range access uses

Store buffer drain tests
------------------------

The drain start is not visible at the ports, so most of these tests (``tests_drain.cpp``, ``top_tests_drain.txt``) sweep an event over the cycles after the retire of a store S to a line L. A snoop is placed by holding the snoop channel, and an eviction by reloading seven lines of the set so that the PLRU points at L, which two control rounds with a load in place of S confirm.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``drain_ops_per_cycle_new_line``
     - ``ops_per_cycle_mixed`` with each store to another of 24 lines in M, at 1.9 ops per cycle or more
   * - ``drain_head_snoop``, ``drain_head_victim``
     - snoops at every offset from 0 to 15 cycles after the retire, with both outcomes, and misses at 12 offsets up to 20 cycles
   * - ``drain_way_behind``, ``drain_way_coalesce``, ``drain_way_lookup``
     - the sweeps with S behind a slow head, coalescing into an open entry, or split across two lines that are looked up at the head
   * - ``drain_split_store_resident``, ``drain_split_store_random``
     - line- and page-crossing stores into resident lines, and 3,000 random accesses around line and page ends
   * - ``drain_contested_random``
     - four cores storing over shared lines, with 300 snoops
   * - ``drain_coalesce_offsets``, ``drain_flush_mid_drain``
     - a second store, or a flush, at every offset from 0 to 16 cycles after a retire
   * - ``drain_reset_mid_drain``, ``drain_reset_walk_in_flight``
     - see Reset tests

Load pipe tests
---------------

These directed tests drive slot 2 (``tests_pipe2.cpp``, ``tests_pipe2_xlate.cpp``, and ``tests_pipe2_cluster.cpp`` on two cores of the cluster bench, listed in ``top_tests_pipe2.txt``). A round is repeated with new PCs and lines until every op issued in the cycle and slot it asked for, and fails after 80 attempts (40 in ``pipe2_snoop_stages``). Load values are checked on every attempt.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``pipe2_bank_order``
     - three hits in one cycle, one per slot, in all six age orders, on one bank and on two (24 rounds). The oldest load of each bank writes back 4 cycles after issue, and the younger loads on its bank later.
   * - ``pipe2_miss_merge``
     - three misses to one new line in one cycle, in all six orders, send one GetS. Three misses to three new lines, with 3, 2, 1 and 0 MSHRs free (grants held 200 cycles), send one GetS per line, no more before the first grant than MSHRs were free, and never more than 8 Gets.
   * - ``pipe2_fill_wakes_eight``
     - eight loads of 1 to 8 bytes to one new line, three on slot 2, before the grant (6 rounds), send one GetS and write back after the grant
   * - ``pipe2_forward``
     - a slot 2 load behind an older store or atomic to its bytes, lines in S: full cover, partial cover (written back after the store retires), data 25 cycles late, and an AMO or SC written back first. A load after its store retired, with the upgrade in flight, takes the store's bytes, at least once before the grant.
   * - ``pipe2_alias_offsets``
     - a store address on slot 0 or 1 and a younger load on slot 2 to the same bytes, 3 cycles before to 3 after, four shapes, basic and aggressive mode, retiring the program-order value
   * - ``pipe2_flush_reset``
     - a flush 0 to 5 cycles after a slot 2 hit, with a miss behind it, discards the load. After a 1 to 3 cycle reset 1 to 4 cycles after a slot 2 issue, a load dispatched in the first ready cycle issues on slot 2 in the next.
   * - ``pipe2_lsuctl_toggle``
     - 1,500 loads and stores while ``rdl_lsuctl`` is flipped every 150 to 400 cycles with every bit written, reads returning bit 0 only. A slot 2 writeback while off must belong to an earlier issue, and 20 are needed while off and 20 while on.
   * - ``pipe2_dtlb_miss``
     - in Sv39 with 20 to 30 cycle walks after an SFENCE.VMA, three loads in one cycle on three pages or one, and a slot 2 load to a new page six cycles into a walk, giving one walk at a time, one per page, and no writeback before the first response
   * - ``pipe2_split_pages``
     - split slot 2 loads across a page where either part is unmapped (cause 13), beyond the PA width or denied by PMP (cause 5), ``tval`` at the faulting part's first byte, and four rounds of six page-crossing loads, four on slot 2 in consecutive cycles, that fill the side table and all retire
   * - ``pipe2_snoop_stages``
     - a line in M at core 0, a slot 2 load to it and a SnpInv, SnpShared or eviction 3 cycles before to 5 after the issue. Half the snoops must land at their offset and five evictions send PutM.
   * - ``pipe2_snoop_backpressure``
     - SnpAckData with snoop response ready held low 0 to 5 cycles before and between the beats in seven patterns, carrying core 0's bytes, while core 0's fills for slot 2 loads see beats both adjacent and three or more cycles apart

The port monitor's idle slot count with three pipes is checked by the unit cases ``agu.monitor`` and ``mdp.monitor_rate`` and by the kernels.

Kernels
-------

``rdl_tb kernel`` runs a trace of :doc:`kernels` in each mode, with the load pipe on and then off (``rdl_lsuctl`` written to 0 before the first dispatch, figures marked ``_pipe_off``), and :doc:`kernels` gives the checks. An SC must have Spike's outcome. ``make test-kernels-xlate`` runs the traces under Sv39 and Sv48, and ``make test-kernel-atomics`` runs ``hash_update`` with AMOs. The core model is the four-wide core below, without random stalls.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Step
     - Rule
   * - Dispatch
     - in order, four instructions a cycle, at most two memory ops, which also need dispatch ready
   * - Window
     - 128 instructions, and a retiring entry can take a dispatch in the same cycle
   * - Issue
     - from the cycle after dispatch once the sources are ready, memory ops oldest first through slots 0 and 1, and slot 2 to the oldest ready plain load left over
   * - Latency
     - 1 cycle for ALU ops, jumps, branches and system instructions, 3 for multiplies, 20 for divides, and a loaded value from the cycle after its writeback
   * - Retire
     - in order, four instructions a cycle, at most two memory ops
   * - Flush
     - a replay flushes from the named load, which dispatches again in the same cycle

``core_model_rules`` (``top_tests_coremodel.txt``) runs the sequences of ``dv/tests/cases/core_model/`` against a stand-in LSU that writes back four cycles after the address, and fails when a cycle count differs from the file's header: ``width`` 12, ``latency`` 30, ``window`` 216, ``mem_dispatch`` 44 and ``mem_retire`` 29. Its slot cases check that six loads behind a divide issue three a cycle, that no store goes to slot 2, that 600 random ops use three slots in a cycle, and that the slot check catches every other op planted on slot 2. The drain sweeps keep the core model on slots 0 and 1, because their miss delays were set for two slots.

Stall counters
~~~~~~~~~~~~~~

The core model puts every cycle into one class. A flush cycle is ``flush``, and a cycle that used every retire slot (four instructions in a kernel) is ``bandwidth``. Any other cycle takes the oldest op still unretired after that cycle's retire and goes to the first row below that applies. A kernel run or ``stall_accounting`` fails when the classes do not add up to the cycle count or ``unexplained`` is not zero.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Class
     - The oldest op
   * - ``flush``
     - is wrong-path, faulted, first after a flush, or waits on the status port in the cycle after a flush, or nothing is in flight after a flush
   * - ``empty``
     - does not exist, and no flush came since the last dispatch
   * - ``commit``
     - is a committed atomic or fence not yet written back
   * - ``operand``, ``not_issued``, ``issue``
     - has an operand that waits for its producer (stays zero), is not issued although it could be (in kernels, the dispatch cycle), or is issued in this cycle
   * - ``store``
     - is a store whose address has not written back
   * - ``load_miss``, ``load_wait``
     - is a load not written back, with a Get for its line open (Get to GrantAck transfer) or without one
   * - ``ready_stale``, ``ready_check``, ``ready_other``
     - is above ``ready_index`` after a stale writeback, within 4 cycles of an older store holding its address writeback and data, or otherwise
   * - ``retire_hold``, ``unexplained``
     - could retire with a slot free, and retire was held, or not
   * - ``execute``
     - is a kernel instruction other than a memory op without its result

A kernel run also prints dispatch stalls (``lq_full`` and ``sq_full`` with fewer than two free entries, ``*_near_full`` with fewer than six), slots, replays, early loads and waits without a target on the lines ``MEASURE <name>_retire_stalls``, ``_dispatch_stalls``, ``_slots``, ``_replays``, ``_waits`` and ``_core``.

Cluster tests
-------------

The cluster tests (``top_tests_cluster.txt``, and ``top_tests_atomv.txt`` for atomics and fences) run one, two or four ``rdl_top`` instances on one L2 model, each with a core model whose value checks are replaced by the cluster checker. Memory starts at zero. Every store is aligned, two, four or eight bytes long, and writes a 16-bit store id into each halfword, wrong-path stores included, so a value showing a wrong-path id is an error.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - Load values
     - each halfword of a retired load is zero or a retired store's id, read after that store retired, and never from two stores that both write both halfwords
   * - Coherence order
     - each core's program order, the stores its loads read and the order memory takes values must allow one total order per halfword, checked every 2,000 cycles
   * - Memory side
     - an id reaches memory only after its store retired, and a halfword never returns to zero
   * - Writable copies
     - a core may write a line from the last beat of its grant until it answers a snoop, sends PutM or sends a Get, and no grant reaches a core while another may write
   * - Snoop responses
     - in order, ``txn_id`` zero, beat 0 first, within 106 cycles (100 at the head plus 6) when the response channel is always ready

Every test ends by loading 16 other lines into each used set on every core, repeated up to four rounds while the directory lists a core as owner of a test line, because misses can pick victims from the same PLRU bits. For plain accesses to distinct locations the per-address rules are the whole of RVWMO.

Litmus tests
~~~~~~~~~~~~

A litmus test runs one shape many times, with threads on random cores and each variable a doubleword on one of a few lines. Two thirds of the iterations start the cores within 63 cycles of each other and the rest 250 apart. The outcome must be one that the RVWMO model in ``cluster_litmus.cpp`` allows (coherence, atomicity and preserved program order rules 1 to 8).

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Shape
     - Threads
   * - MP
     - ``st x; st y`` and ``ld y; ld x``
   * - SB
     - ``st x; ld y`` and ``st y; ld x``
   * - LB
     - ``ld x; st y`` and ``ld y; st x``
   * - IRIW
     - ``st x``, ``st y``, ``ld x; ld y`` and ``ld y; ld x``
   * - WRC
     - ``st x``, ``ld x; st y`` and ``ld y; ld x``
   * - CoRR
     - ``st x``, ``ld x; ld x``, ``st x`` and ``ld x; ld x``
   * - CoWR
     - ``st x; ld x`` twice
   * - CoWW
     - ``st x; st x`` and ``ld x; ld x``
   * - 2+2W
     - ``st x; st y`` and ``st y; st x``
   * - MP+swap.rl+lr.aq
     - ``st x; amoswap.rl y`` and ``lr.aq y; ld x``
   * - MP+sc.rl+swap.aq
     - ``st x; lr y; sc.rl y`` and ``amoswap.aq y; ld x``
   * - MP+sc.aqrl+lr.aq
     - ``st x; lr y; sc.aqrl y`` and ``lr.aq y; ld x``
   * - SB+sc.aqrl
     - ``lr x; sc.aqrl x; ld y`` and ``lr y; sc.aqrl y; ld x``
   * - SB+swap.aqrl
     - ``amoswap.aqrl x; ld y`` and ``amoswap.aqrl y; ld x``

An AMO is an ``amoswap.d`` with its own store id, and either result of an SC is accepted. ``cluster_litmus_fences`` runs MP (``fence w,w``, ``fence r,r``), SB (``fence rw,rw``), LB (``fence r,w``), IRIW (``fence r,r``), WRC (``fence rw,rw``, ``fence r,r``) and 2+2W (``fence w,w``), 60 iterations each. ``cluster_litmus_mix`` (seed 350), ``_fence_mix`` (418), ``_atomic_mix`` (419) and ``_atomic_mix_2`` (420) draw 20 shapes from the seed and run each for 30 iterations, listed as five parts of four shapes (``_part1`` to ``_part5``, selected by ``--shapes FIRST COUNT``) because a whole mix takes over 150 s. Every litmus test requires every serial outcome of the named shapes (200 or 150 iterations), two serial outcomes (or the only one) of the other shapes, and the relaxed outcome of SB, the only relaxation the interface lets a core show.

Atomics and locks in the cluster
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cluster checker stands in for the reference model. An ``amoswap`` and a successful SC join their store to the one they read, so a foreign store between them makes a cycle, and a failed SC's value must never be seen. Lines of counts or lock flags can be left out of the id checks. An SC must fail without an LR, to another line, or after a SnpInv answer or PutM of the line between the LR's writeback and the SC's commit. It may also fail after a Get of another line of the set, or of the line without ``holds_shared``, between the LR's commit and the SC's writeback. Otherwise it must succeed.

In the lock tests the n-th critical section must read n and the id of section n-1, and the lock is released by ``fence rw,w`` and ``sw`` or by ``amoswap.w.rl``. In a quarter of the passes the SC's data is delayed 100 to 159 cycles, past the LR hold, and each lock test must see a failed SC and a snoop held over 8 cycles. Each core must finish within a bound built from the figures below on a quiet L2 (1 to 4 cycles a message), and prints ``MEASURE <test>_core_cycles_max``.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Figure
     - Cycles
     - Derivation
   * - line move
     - 121
     - request, snoop and grant (12), snoop answer and line port (8), drain hold (3), pin (16), LR hold (64), beats (2), allowance (16)
   * - committed op
     - 40
     - allowance for an atomic or fence on a held line
   * - lock pass
     - 1,087
     - seven line moves and six committed ops
   * - ``amoadd``
     - 161
     - one line move and one committed op
   * - release seen by a spinning LR
     - 330
     - two line moves, two committed ops and 8 cycles of drain wait
   * - SC stall
     - 160
     - longest delay of a stalled SC's data

``cluster_lock_lrsc`` is bounded by all passes of all cores times a lock pass and an SC stall, and ``cluster_amoadd_counter`` by all AMOs times one ``amoadd`` plus a line move per load.

Reset of one core
~~~~~~~~~~~~~~~~~

``cluster_reset_one_core`` resets one core (seed modulo 4) six times while three others run. The core holds no dirty line at a reset, and alternate resets wait for a snoop to the core or a Get of it. The test needs ops in flight at every reset, a Get and a snoop at one reset each, dispatch in the first cycle with ready high (not before the 66th) and other cores retiring meanwhile.

Cluster test list
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it checks
   * - ``cluster_self_check``
     - the litmus model, the checker and the L2 model against known results and planted faults
   * - ``cluster_private``, ``_2``, ``_3``
     - four cores on their own lines
   * - ``cluster_read_shared``
     - lines always granted in S
   * - ``cluster_random_shared``, ``_backpressure``
     - shared and contested lines with 100 snoops, and with 70 % backpressure
   * - ``cluster_random_lsuctl``
     - four cores on shared lines with flushes, each flipping its load pipe in about one cycle in 100 (40 writes, 200 slot 2 addresses while off, 100 snoops)
   * - ``cluster_inv_mshr_load``
     - a SnpInv meeting an upgrade in flight and a performed load, which replays
   * - ``cluster_snoop_drain``, ``_victim``, ``_fill_pin``
     - snoops against store streams, a dirty victim around its PutM, and a fill pin (at most 16 cycles of delay)
   * - ``cluster_shared_then_store``
     - a line moved between M, S and an upgrade
   * - ``cluster_snoop_latency``
     - 32 snoops answered exactly 6 cycles after their transfer
   * - ``cluster_livelock``
     - four cores on one line, none 3,000 cycles without a retire
   * - ``cluster_lock_lrsc``, ``_lrsc_2``, ``_amo_release``, ``_busy``
     - the lock on four and two cores, with AMO releases, and unbounded on the busy L2
   * - ``cluster_amoadd_counter``
     - every old value taken once and exact final counts
   * - ``cluster_lr_spin_release``
     - a release seen by an LR spin within 330 cycles
   * - ``cluster_sc_after_flush_snoop``
     - an SC flushed around a snoop to its line fails, a kept SC may do either, and without a snoop it succeeds
   * - ``cluster_litmus_*``, ``cluster_reset_one_core``
     - see above

Line and branch coverage
------------------------

Every harness and unit testbench of ``make test`` is built with ``--coverage-line`` and writes its data through ``dv/coverage/run_one.sh``. ``make coverage-report`` merges the data, applies ``dv/coverage/exclusions.txt``, prints the figures per folder of ``rtl/`` and ends with::

    TEST coverage.exclusions PASS <rows> rows
    TEST coverage.lines PASS <percent> target 90
    TEST coverage.branches PASS <percent> target 90
    TEST coverage.cover_points PASS <count> points hit

The percentages are truncated to one decimal, and the holes are written to ``$(BUILD)/coverage/holes.txt``. ``make coverage`` runs the top-level, kernel and unit targets alone, and ``COVERAGE=0`` builds without counters. Verilator places points on about three lines in ten, and none on continuous assignments, ``rtl/models``, ``rtl/assert`` or ``rtl/pkg/rdl_pkg.sv``. The exclusion list is empty, and a row may only remove code that no test can reach.

Cover points
~~~~~~~~~~~~

A cover point is an event that a top-level test must reach for its stimulus to have done its job. ``dv/coverage/cover_points.tsv`` gives each point's test and the log pattern of its count. ``dv/coverage/cover_points.py`` reads the logs of the last ``test-top`` run and prints ``COVER <point> <count> (<test>)``. A point fails when its count is zero, when its log is missing, stale or without a count, or when only one of the table below and ``cover_points.tsv`` names it.

.. list-table::
   :header-rows: 1
   :widths: 28 30 42

   * - Point
     - Test
     - Event
   * - ``forwarded_load``
     - ``rand_small``
     - a load served by an in-flight store
   * - ``dirty_eviction``
     - ``rand_large``
     - a dirty line evicted with PutM
   * - ``conflict_eviction``
     - ``rand_conflict``
     - a dirty line evicted from one of two contested sets
   * - ``upgrade_without_data``
     - ``upgrade``
     - an upgrade answered by GrantM_CLEAN
   * - ``dispatch_ready_low``
     - ``queue_full``
     - a cycle with dispatch ready low
   * - ``backpressure_txn_reuse``
     - ``backpressure``
     - a Get that reuses a txn_id before its GrantAck is taken
   * - ``flush_with_dispatch``
     - ``flush``
     - a flush in a cycle with a dispatch
   * - ``wrong_path_op``
     - ``flush_storm``
     - a wrong-path op dispatched and flushed
   * - ``trap``
     - ``exceptions``
     - a trap of a faulting load or store
   * - ``basic_early_load``
     - ``mode_basic``
     - a load written back before an older store address, basic mode
   * - ``basic_stale_replay``
     - ``mode_basic``
     - a replay of a load that wrote back a stale value, basic mode
   * - ``aggressive_early_load``
     - ``mode_aggressive``
     - a load written back before an older store address, aggressive mode
   * - ``aggressive_stale_replay``
     - ``mode_aggressive``
     - a replay of a load that wrote back a stale value, aggressive mode
   * - ``reset_ops_in_flight``
     - ``reset_mid_traffic``
     - a reset with ops in flight
   * - ``reset_miss``
     - ``reset_mid_traffic``
     - a reset with a Get waiting for its grant
   * - ``reset_store_buffer``
     - ``reset_mid_traffic``
     - a reset with a GetM of the store buffer in flight
   * - ``reset_first_dispatch``
     - ``reset_mid_traffic``
     - a first dispatch in the first cycle with dispatch ready high
   * - ``litmus_mp_serial``
     - ``cluster_litmus_mp``
     - a serial outcome of MP
   * - ``litmus_sb_relaxed``
     - ``cluster_litmus_sb``
     - the store-buffering outcome of SB
   * - ``litmus_lb_serial``
     - ``cluster_litmus_lb``
     - a serial outcome of LB
   * - ``litmus_iriw_serial``
     - ``cluster_litmus_iriw``
     - a serial outcome of IRIW
   * - ``litmus_wrc_serial``
     - ``cluster_litmus_wrc``
     - a serial outcome of WRC
   * - ``litmus_corr_serial``
     - ``cluster_litmus_corr``
     - a serial outcome of CoRR
   * - ``litmus_cowr_serial``
     - ``cluster_litmus_cowr``
     - a serial outcome of CoWR
   * - ``litmus_coww_serial``
     - ``cluster_litmus_coww``
     - a serial outcome of CoWW
   * - ``litmus_2p2w_serial``
     - ``cluster_litmus_2p2w``
     - a serial outcome of 2+2W
   * - ``lock_sc_failure``
     - ``cluster_lock_lrsc``
     - a failed SC of a lock acquire
   * - ``lock_snoop_held``
     - ``cluster_lock_lrsc``
     - a snoop held past the unheld latency by an LR or a drain
   * - ``lock_busy_sc_failure``
     - ``cluster_lock_busy``
     - a failed SC under backpressure and flushes
   * - ``reservation_lost``
     - ``cluster_sc_after_flush_snoop``
     - a reservation lost to a snoop between LR and SC
   * - ``livelock_snoop_held``
     - ``cluster_livelock``
     - a snoop held while the cores contend for a line
   * - ``core_reset_get``
     - ``cluster_reset_one_core``
     - a reset of one core with its Get in flight
   * - ``core_reset_snoop``
     - ``cluster_reset_one_core``
     - a reset of one core with a snoop to it in flight
   * - ``pipe2_buffer_forward``
     - ``pipe2_forward``
     - a slot 2 load served by a committed store in the store buffer
   * - ``pipe2_pipe_off``
     - ``pipe2_lsuctl_toggle``
     - a slot 2 operand that went through pipe 0 or 1 with the load pipe off
   * - ``pipe2_snoop_offset``
     - ``pipe2_snoop_stages``
     - a snoop taken at its offset from a slot 2 load issue

Formal proofs
-------------

The proofs run SymbiYosys by k-induction on each unit's own RTL, from ``dv/formal/<unit>/formal.mk`` into ``$(BUILD)/formal_<unit>``. A target prints ``TEST formal.<proof> PASS`` only when the proof closes by induction and every cover is reached. The harnesses read internal registers by name and must follow changes to them. Each ``-faults`` target plants the faults of its table in a copy of the source (``dv/formal/plant_fault.py``) and passes when the proof fails on every one.

.. list-table::
   :header-rows: 1
   :widths: 24 30 8 8 30

   * - Target
     - Size
     - Depth
     - Cover
     - Time limit
   * - ``formal-mshr``
     - full size, no snoops
     - 5
     - 10
     - 3,600 s wall, 600 s solver
   * - ``formal-lq``
     - four entries
     - 6
     - 10
     - 1,200 s
   * - ``formal-sq``
     - four entries
     - 6
     - 10
     - 2,400 s
   * - ``formal-sb``
     - two entries, bitwuzla
     - 8
     - 12
     - 1,800 s
   * - ``formal-rchk``
     - four LQ entries, 2-bit bytes
     - 3
     - 4
     - 1,200 s
   * - ``formal-mutant_m030``
     - ``rdl_mshr`` miter
     - 4
     - 8
     -
   * - ``formal-mutant_m057``
     - ``rdl_agu``
     - 6
     - 12
     -
   * - ``formal-mutant_m062``
     - LQ harness, four entries
     - 6
     - yes
     - 1,200 s

MSHRs
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rule
     - What is proved
   * - Uniqueness
     - no two MSHRs outside ``MSHR_IDLE`` hold the same line
   * - Answers
     - an accepted request names an MSHR holding its line, busy in the answer's cycle for a merge and from the next for a new entry
   * - Get after PutAck
     - no Get leaves for a line from the cycle its dirty eviction is taken, ``VICTIM_READ`` included, until its PutAck
   * - One line operation
     - once the cache takes a line operation, ``mshr_dc_line_valid_o`` stays low until its eviction response or done pulse

The harness follows one cache slot (a set and way the solver picks) and one dirty eviction of it to its PutAck. It assumes reset in the first cycle, responses only for taken operations, pipe requests consistent with the slot and well-formed cluster responses. The line data is dropped from the proof.

The proof drives three requesting pipes and also proves that at most two entries are allocated in a cycle. The cover run reaches two allocations in one cycle, three pipes missing on one new line with pipe 2 accepted, a third new line refused while more than two entries are free, a merge, an upgrade and the second PutM beat. ``formal-mshr-cover-deep`` (depth 13) reaches a new miss for the followed line while its dirty copy is still in a victim entry. ``formal-mshr-faults`` plants the faults of ``dv/formal/mshr/plant_fault.py``. The proof covers safety only, holds the snoop inputs low and assumes one LSU.

Load and store queues
~~~~~~~~~~~~~~~~~~~~~

``RDL_FORMAL_SMALL``, which no other build defines, sets both queue depths to 4 and ``QUEUE_PTR_WIDTH`` to 3, and SQ data is cut to two bits by an assumption. Every other field is free, so the SQ proof includes split and page-crossing stores, the side table, the two-transfer commit and the walk wait. Atomics are left to the unit testbenches.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - LQ rule
     - What is proved
   * - Order and occupancy
     - head, tail and free count equal the reference, and each live entry holds its own allocation's info
   * - MDP index
     - the head register file copy returns the index of the head and the next entry, and each retiring load trains with its own
   * - Oldest-first select
     - the candidates are the three oldest eligible ``LQ_READY`` entries, with their fields, and the third only when it is a plain load
   * - One entry per pipe slot
     - the candidates are one-hot and distinct, and a granted entry is ``LQ_IN_FLIGHT`` next cycle
   * - Conservative rule
     - with colors off no candidate has an older unknown store address, a store a full lap behind counting as older
   * - Retire status
     - ``ready_index`` lies between head and tail, and a replay names an ``LQ_PERFORMED`` entry
   * - Side table
     - no take is lost, each entry has one page-crossing owner, and with both in use one belongs to the oldest load, LR or AMO
   * - Split load parts
     - part results land on the right entries, and the retire check sees only the performed part's mask
   * - Barriers
     - against a reference that holds an entry while an older live barrier of its kind exists, a FENCE never leaves ``LQ_COMMIT_WAIT``, an SFENCE.VMA never enters a pipe, an atomic never becomes ``LQ_PERFORMED`` and ``ready_index`` never stops at an entry in ``LQ_COMMIT_WAIT``

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - SQ rule
     - What is proved
   * - Order and occupancy
     - head, retire pointer, tail and valid bits equal the reference, and committed entries have a known address
   * - Oldest unknown address
     - ``sq_lq_oldest_unknown_o`` names the oldest live entry with an unknown address
   * - Replay candidate
     - the oldest parked entry not held by the walk or the side table
   * - Forwarding
     - the answer comes from the youngest older overlapping store, both parts of split stores included, with ``hit`` only on full cover with data, and otherwise the wait of :doc:`units/rdl_sq`
   * - Store check
     - the staged stores follow the staging rule, a split store alone with its parts in slots 0 and 1
   * - Commit order
     - the head commits exactly when committed, with data and checked, each part in order
   * - Store way
     - a known way matching the drop report is forgotten
   * - Side table
     - each known page-crossing store holds exactly one entry, freed when it leaves, and with both in use one belongs to a store not younger than the retire pointer

Both harnesses assume well-formed port traffic and the pipes' side table rule: a page-crossing store or performed load takes an entry only when two are free, or one for the oldest unretired store or the oldest live load, LR or AMO, pipe 0 first. The covers reach full queues, wrapped candidates, replays, forwarding hits and partial covers, split pairs, second commit transfers and full side tables.

The LQ harness leaves the lanes, packed wait and address of a split load's part to the unit case ``split_part``. It keeps pipe 2 to plain loads, and its covers reach three candidates across the wrap, three grants in a cycle, a withheld candidate 2 and two side table takes in a cycle, one from pipe 2. The ``-faults`` targets plant the faults of ``dv/formal/lq/faults.tsv`` and ``dv/formal/sq/faults.tsv``, and the SQ faults from ``fwd_partial_covers`` to ``flush_spares_tail`` were run only on a harness without split stores.

The proofs leave out the index wraps of the full-size queues, that ``ready_index`` is the oldest entry that may not retire, the wait release rules, the retire check and predictor fields, the SQ colors and staged lanes, atomic and SFENCE.VMA entries in the SQ, and liveness.

Store buffer
~~~~~~~~~~~~

``formal-sb`` proves that ``rdl_sb`` writes every committed store into the banks once, in commit order and in the way that holds its line. It runs with ``SB_DEPTH`` 2 and two data bits per byte, and keeps a shadow FIFO of store groups.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Check
     - What is proved
   * - Merge
     - a store merges only into an unstarted group of its line, within the banks of a start in the same cycle
   * - Room
     - a store that opens a group finds fewer than two groups
   * - Start
     - a start names the oldest unstarted group with its set and known way
   * - Bank write
     - only after a start, with exactly the oldest group's bytes and values, which the group then leaves
   * - Empty
     - no group is left when the unit reports empty

It assumes drain handshakes that follow the cache's drain stages, no way dropped while a stage holds an entry, and one known way per line. ``formal-sb-faults`` plants the faults of ``dv/formal/sb/faults.tsv``. The proof leaves out atomics, fences, forwarding, reset in traffic and liveness.

Retire check
~~~~~~~~~~~~

``formal-rchk`` proves ``rdl_rchk`` at ``LQ_ENTRIES`` = 4 and ``BYTE_WIDTH`` = 2 with bitwuzla, because yices does not finish the base case in time. The harness computes the expected result from the youngest checked store of each byte, and proves the rules of the twin table below. It assumes only a reset in the first cycle, checks that name staged slots in order, and a slot 1 holding the younger store or the second doubleword of slot 0. The load records are free, so split loads, page-crossing loads and parts performed alone are included, and the covers reach each of them.

Proof assertions in the simulator
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each proved rule is also a concurrent assertion in its unit's bound checker, so it runs at full size in every simulation. ``make test-twins`` runs the unit benches of the ``SIM_BENCHES`` hooks in ``dv/unit/*/unit.mk`` clean, where no assertion or warning may fire, and then each row of ``dv/formal/twins.tsv`` with its fault planted by ``dv/formal/twin_runs.py``, where its row's assertion must fire. The LQ bench runs seed 2, because seed 1 misses two side table cases.

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Proof
     - Rule
     - Concurrent twin
     - Planted fault
   * - ``formal-lq``
     - Order and occupancy
     - ``a_head_advance``
     - ``retire_slot0_only``
   * - ``formal-lq``
     - Oldest-first select
     - ``a_first_candidate_oldest``
     - ``lq_wrapped_first``
   * - ``formal-lq``
     - One entry per pipe slot
     - ``a_grant_in_flight``
     - ``grant_ignored``
   * - ``formal-lq``
     - Conservative rule
     - ``a_candidate_conservative``
     - ``stores_ignored``
   * - ``formal-lq``
     - Retire status (ready index)
     - ``a_ready_inside``
     - ``lq_ready_past_tail``
   * - ``formal-lq``
     - Retire status (replay)
     - ``a_replay_performed``
     - ``lq_replay_not_ready_entry``
   * - ``formal-lq``
     - Side table
     - ``a_side_owner``
     - ``lq_side_never_released``
   * - ``formal-lq``
     - Load pipe candidate
     - ``a_load_pipe_candidate_plain``
     - ``load_pipe_offers_atomic``
   * - ``formal-sq``
     - Order and occupancy
     - ``a_valid_matches_pointers``
     - ``flush_spares_tail``
   * - ``formal-sq``
     - Oldest unknown address
     - ``a_unknown_oldest``
     - ``unknown_picks_youngest``
   * - ``formal-sq``
     - Replay candidate
     - ``a_issue_side_held``
     - ``side_table_last_to_any``
   * - ``formal-sq``
     - Forwarding
     - ``a_fwd_hit``
     - ``fwd_partial_covers``
   * - ``formal-sq``
     - Store check
     - ``a_stage_split_pair``
     - ``split_not_paired``
   * - ``formal-sq``
     - Commit order
     - ``a_commit_payload``
     - ``second_commit_first_lanes``
   * - ``formal-sq``
     - Side table
     - ``a_cross_owner_live``
     - ``side_table_keeps_flushed``
   * - ``formal-mshr``
     - Uniqueness
     - ``a_line_unique``
     - ``alloc_line_pipe0``
   * - ``formal-mshr``
     - Answers
     - ``a_new_entry_holds_line``
     - ``alloc_line_flipped``
   * - ``formal-mshr``
     - Get after PutAck
     - ``a_get_after_put_ack``
     - ``get_ignores_victims``
   * - ``formal-mshr``
     - One line operation
     - ``a_one_line_operation``
     - ``line_op_ignores_busy``
   * - ``formal-mshr``
     - Three requesters
     - ``a_same_line_same_answer``
     - ``same_line_skips_pipe0``
   * - ``formal-rchk``
     - Set and clear masks
     - ``a_set``
     - ``rchk_differ_inverted``
   * - ``formal-rchk``
     - Older or unperformed load untouched
     - ``a_untouched``
     - ``rchk_unperformed_checked``
   * - ``formal-rchk``
     - Load older than both stores
     - ``a_before_untouched``
     - ``rchk_boundary_ignored``
   * - ``formal-rchk``
     - Setter
     - ``a_setter_younger``
     - ``rchk_setter_first_slot``
   * - ``formal-rchk``
     - Per-store result
     - ``a_store_set``
     - ``rchk_store_set_touch``
   * - ``formal-rchk``
     - Mark rule
     - ``a_mark``
     - ``rchk_mark_unperformed``
   * - ``formal-rchk``
     - Replay rule
     - ``a_replay``
     - ``rchk_replay_oldest_marked``
   * - ``formal-mutant_m057``
     - Split order bits
     - ``a_split_order_match``
     - ``second_part_order_inverted``
   * - ``formal-sb``
     - Drain order
     - ``a_drain_in_order``
     - ``merge_after_start``

The faults from ``lq_wrapped_first`` on in the LQ, every RCHK fault, ``alloc_line_pipe0``, ``alloc_line_flipped`` and ``second_part_order_inverted`` come from ``dv/formal/twin_faults.tsv``. ``head_entry_younger``, ``merge_skips_line_compare``, ``pipes_skip_same_line`` and ``pipe1_gets_own_id`` fail their proofs but no checker assertion, because the bench reports its own error first. The ``VICTIM_READ`` part of the PutAck rule is proved only.

Mutants
-------

The rows of ``dv/mutants/mutants.tsv`` are deliberate test bugs. Each changes one RTL line, and ``dv/mutants/run.py`` applies it to a copy in ``$(BUILD)/mutants/<id>`` and runs the row's target there. A row passes (``TEST mutant.<id> PASS``) when a test that passes on a clean copy fails on the mutant, and :doc:`flow` describes how rows are drawn. Every row must be killed except five, whose reasons ``dv/tests/known_failures.txt`` gives: m008 and m009 are equivalent by inspection, m057 and m062 are proved equivalent, and m030 is proved equivalent inside the LSU but not at the ports of ``rdl_mshr``. Rows m079 to m097 are the load pipe's share, drawn with the seed ``load-pipe`` from the lines changed since release 1.0. The killing test's prefix names its target (``top.`` for ``test-top``, ``<unit>.`` for ``test-unit-<unit>``).

.. list-table::
   :header-rows: 1
   :widths: 7 20 30 30 13

   * - Row
     - Line
     - Old text
     - New text
     - Killing test
   * - m001
     - ``agu/rdl_agu_slot.sv:507``
     - ``if (drain_first && !taken[DRAIN_PIPE] && !dc_agu_tag_block_ag_i[DRAIN_PIPE]) begin``
     - ``if (drain_first || !taken[DRAIN_PIPE] && !dc_agu_tag_block_ag_i[DRAIN_PIPE]) begin``
     - ``agu.load_to_use``
   * - m003
     - ``agu/rdl_agu_wb.sv:84``
     - ``wb_load_valid_q  <= '0;``
     - ``wb_load_valid_q  <= '1;``
     - ``agu.load_to_use``
   * - m004
     - ``mshr/rdl_mshr.sv:308``
     - ``req_stall_q <= mshr_coh_req_valid_o && !coh_mshr_req_ready_i;``
     - ``req_stall_q <= mshr_coh_req_valid_o || !coh_mshr_req_ready_i;``
     - ``mshr.single.seed11``
   * - m006
     - ``mshr/rdl_mshr.sv:292``
     - ``mshr_coh_req_o.op = entry_q[req_mshr].want_m ? REQ_GET_M : REQ_GET_S;``
     - ``mshr_coh_req_o.op = !(entry_q[req_mshr].want_m) ? REQ_GET_M : REQ_GET_S;``
     - ``mshr.snoop_upgrade_same_cycle.seed3``
   * - m007
     - ``top/rdl_top_core.sv:252``
     - ``sq_alloc_count = sq_alloc_count + {1'b0, top_sq_alloc_valid[slot]};``
     - ``sq_alloc_count = sq_alloc_count + {1'b1, top_sq_alloc_valid[slot]};``
     - ``top.bank_conflict``
   * - m008
     - ``mdp/rdl_mdp_read.sv:175``
     - ``defer_head_q <= '0;``
     - ``defer_head_q <= '1;``
     - none
   * - m009
     - ``agu/rdl_agu_slot.sv:477``
     - ``vaddr: XLEN'({sb_agu_drain_ag_i.line_addr, {LINE_OFFSET_WIDTH{1'b0}}}),``
     - ``vaddr: XLEN'({sb_agu_drain_ag_i.line_addr, {LINE_OFFSET_WIDTH{1'b1}}}),``
     - none
   * - m010
     - ``agu/rdl_agu_slot.sv:633``
     - ``select_lq_any[pipe] |= select_lq[candidate][pipe];``
     - ``select_lq_any[pipe + 1] |= select_lq[candidate][pipe];``
     - ``agu.split_load``
   * - m011
     - ``mdp/rdl_mdp.sv:58``
     - ``sweep_busy_q <= 1'b1;``
     - ``sweep_busy_q <= 1'b0;``
     - ``mdp.three_ports``
   * - m012
     - ``lq/rdl_lq_status.sv:81``
     - ``!(lq_state_complete(entry_state_i[entry]) &&``
     - ``!(lq_state_complete(entry_state_i[entry]) ||``
     - ``lq.full_queue.seed1``
   * - m014
     - ``mshr/rdl_mshr.sv:446``
     - ``if (req_fire && !req_put && (req_mshr == mshr_id_t'(k))) begin``
     - ``if (req_fire && !req_put && (req_mshr != mshr_id_t'(k))) begin``
     - ``mshr.snoop_upgrade_same_cycle.seed3``
   * - m015
     - ``agu/rdl_agu_outcome.sv:79``
     - ``miss_o = 1'b1;``
     - ``miss_o = 1'b0;``
     - ``agu.flush``
   * - m016
     - ``sq/rdl_sq.sv:648``
     - ``color_q[i] <= '{valid: 1'b1, color: color_value};``
     - ``color_q[i + 1] <= '{valid: 1'b1, color: color_value};``
     - ``sq.random_traffic.seed1``
   * - m017
     - ``dc/rdl_dc_victim.sv:60``
     - ``~(|half_allowed[QUARTER_WAYS-1:0]);``
     - ``~(|half_allowed[QUARTER_WAYS-2:0]);``
     - ``dc.basic.seed1``
   * - m018
     - ``sb/rdl_sb.sv:270``
     - ``for (int dw = 0; dw < LINE_DW_COUNT; dw++) begin``
     - ``for (int dw = 1; dw < LINE_DW_COUNT; dw++) begin``
     - ``sb.random_traffic.seed1``
   * - m019
     - ``sq/rdl_sq.sv:267``
     - ``for (int p = 0; p < ADDR_PIPE_COUNT; p++) begin``
     - ``for (int p = 1; p < ADDR_PIPE_COUNT; p++) begin``
     - ``sq.random_traffic.seed1``
   * - m021
     - ``mshr/rdl_mshr.sv:248``
     - ``get_found = 1'b1;``
     - ``get_found = 1'b0;``
     - ``mshr.snoop_upgrade_same_cycle.seed3``
   * - m022
     - ``rchk/rdl_rchk_entry.sv:83``
     - ``set_o   = '0;``
     - ``set_o   = '1;``
     - ``rchk.random``
   * - m023
     - ``mshr/rdl_mshr_victim.sv:94``
     - ``victim_phase_q[v] <= VICTIM_PUT;``
     - ``victim_phase_q[v + 1] <= VICTIM_PUT;``
     - ``mshr.single.seed11``
   * - m024
     - ``lq/rdl_lq_entries.sv:176``
     - ``for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin``
     - ``for (int pipe = 1; pipe < PIPE_COUNT; pipe++) begin``
     - ``lq.full_queue.seed1``
   * - m025
     - ``lq/rdl_lq_issue.sv:135``
     - ``entry_issue[entry].info = entry_info_i[entry];``
     - ``entry_issue[entry + 1].info = entry_info_i[entry];``
     - ``lq.full_queue.seed1``
   * - m026
     - ``mdp/rdl_mdp_update.sv:94``
     - ``for (int k = 0; k < PUSH_WIDTH; k++) begin``
     - ``for (int k = 1; k < PUSH_WIDTH; k++) begin``
     - ``mdp.alias_collision``
   * - m027
     - ``sb/rdl_sb.sv:498``
     - ``for (int i = 0; i < SB_DEPTH; i++) begin``
     - ``for (int i = 1; i < SB_DEPTH; i++) begin``
     - ``sb.random_traffic.seed1``
   * - m029
     - ``lq/rdl_lq_issue.sv:78``
     - ``entry_color_held[entry] = (entry_state_i[entry] == LQ_READY) &&``
     - ``entry_color_held[entry] = (entry_state_i[entry] != LQ_READY) &&``
     - ``lq.full_queue.seed1``
   * - m030
     - ``mshr/rdl_mshr.sv:197``
     - ``evict_history_q <= '0;``
     - ``evict_history_q <= '1;``
     - none
   * - m031
     - ``sb/rdl_sb.sv:524``
     - ``if (!rst_ni) begin``
     - ``if (!(!rst_ni)) begin``
     - ``sb.random_traffic.seed1``
   * - m032
     - ``mshr/rdl_mshr.sv:210``
     - ``request_stale = mshr_dc_line_valid_o && (line_op == LINE_EVICT) &&``
     - ``request_stale = mshr_dc_line_valid_o && (line_op != LINE_EVICT) &&``
     - ``mshr.random_s1.seed81``
   * - m033
     - ``top/rdl_top_csr.sv:79``
     - ``resp_d.error = 1'b1;``
     - ``resp_d.error = 1'b0;``
     - ``top.self_check``
   * - m035
     - ``sb/rdl_sb_amo.sv:60``
     - ``AMO_MIN, AMO_MINU: result = less ? old_wide : operand_wide;``
     - ``AMO_MIN, AMO_MINU: result = !(less) ? old_wide : operand_wide;``
     - ``sb.amo_ops.seed1``
   * - m036
     - ``sb/rdl_sb_atomic.sv:92``
     - ``&& slot_q.opcode.fence_succ[FENCE_R] && (slot_q.opcode.amo != amo_op_e'(FENCE_MODE_TSO));``
     - ``&& slot_q.opcode.fence_succ[FENCE_R] && (slot_q.opcode.amo == amo_op_e'(FENCE_MODE_TSO));``
     - ``sb.fences.seed1``
   * - m037
     - ``sb/rdl_sb_atomic.sv:162``
     - ``vaddr_given: slot_q.opcode.fence_pred[SFENCE_RS1_GIVEN],``
     - ``vaddr_given: slot_q.opcode.fence_pred[SFENCE_RS1_GIVEN + 1],``
     - ``sb.fences.seed1``
   * - m038
     - ``coh/rdl_coh.sv:130``
     - ``(lr_wait_q != LR_WAIT_WIDTH'(LR_WAIT_CYCLES));``
     - ``(lr_wait_q == LR_WAIT_WIDTH'(LR_WAIT_CYCLES));``
     - ``dc.snoop_resv.seed5``
   * - m039
     - ``coh/rdl_coh.sv:147``
     - ``if (pin_hold) begin``
     - ``if (!(pin_hold)) begin``
     - ``dc.snoop_pin.seed5``
   * - m041
     - ``coh/rdl_coh_resv.sv:53``
     - ``window_q <= (timer_q != '0);``
     - ``window_q <= (timer_q == '0);``
     - ``dc.snoop_resv.seed5``
   * - m042
     - ``tlb/rdl_tlb.sv:172``
     - ``if (!rst_ni) begin``
     - ``if (!(!rst_ni)) begin``
     - ``tlb.pmp``
   * - m043
     - ``tlb/rdl_tlb_perm.sv:38``
     - ``&& (fault_entry || priv_fault || (store_i ? write_fault : read_fault));``
     - ``|| (fault_entry || priv_fault || (store_i ? write_fault : read_fault));``
     - ``tlb.perm``
   * - m044
     - ``tlb/rdl_tlb_entries.sv:119``
     - ``free_pick = '0;``
     - ``free_pick = '1;``
     - ``tlb.perm``
   * - m045
     - ``lq/rdl_lq_status.sv:78``
     - ``entry_replay[entry] = entry_ordered[entry] ?``
     - ``entry_replay[entry] = !(entry_ordered[entry]) ?``
     - ``lq.full_queue.seed1``
   * - m046
     - ``lq/rdl_lq_status.sv:136``
     - ``if (not_ready_valid) begin``
     - ``if (!(not_ready_valid)) begin``
     - ``lq.full_queue.seed1``
   * - m047
     - ``lq/rdl_lq_status.sv:163``
     - ``store_index: entry_setter_i[entry],``
     - ``store_index: entry_setter_i[entry + 1],``
     - ``lq.full_queue.seed2``
   * - m048
     - ``lq/rdl_lq_status.sv:157``
     - ``for (int entry = 0; entry < LQ_DEPTH; entry++) begin``
     - ``for (int entry = 1; entry < LQ_DEPTH; entry++) begin``
     - ``lq.random.seed1``
   * - m049
     - ``sq/rdl_sq_stage.sv:229``
     - ``check_ptr_q   <= stage_flushed ? top_sq_flush_index_i : stage_ptr_q;``
     - ``check_ptr_q   <= stage_flushed ? top_sq_flush_index_i : stage_ptr_d;``
     - ``sq.random_traffic.seed1``
   * - m050
     - ``sq/rdl_sq_fwd.sv:148``
     - ``if (fwd_pick_q[p].overlap && !fwd_pick_q[p].covers) begin``
     - ``if (fwd_pick_q[p].overlap || !fwd_pick_q[p].covers) begin``
     - ``sq.random_traffic.seed1``
   * - m051
     - ``sq/rdl_sq_cross.sv:99``
     - ``for (int k = 0; k < CROSS_ENTRIES; k++) begin``
     - ``for (int k = 1; k < CROSS_ENTRIES; k++) begin``
     - ``sq.random_traffic.seed1``
   * - m052
     - ``sq/rdl_sq_stage.sv:246``
     - ``sq_top_check_color_o[slot] = '0;``
     - ``sq_top_check_color_o[slot + 1] = '0;``
     - ``sq.random_traffic.seed1``
   * - m054
     - ``agu/rdl_agu_addr.sv:129``
     - ``if (negative == carry) begin``
     - ``if (negative != carry) begin``
     - ``agu.load_to_use``
   * - m057
     - ``agu/rdl_agu_data.sv:318``
     - ``merged.ordered = first.ordered && stage.ordered;``
     - ``merged.ordered = first.ordered || stage.ordered;``
     - none
   * - m058
     - ``agu/rdl_agu_addr.sv:153``
     - ``return negative ? all_zero : only_low_clear;``
     - ``return !(negative) ? all_zero : only_low_clear;``
     - ``agu.range_edges``
   * - m059
     - ``agu/rdl_agu_addr.sv:66``
     - ``return {carry_out[OFFSET_WIDTH-1], half_sum ^ {carry_out[OFFSET_WIDTH-2:0], 1'b0}};``
     - ``return {carry_out[OFFSET_WIDTH-2], half_sum ^ {carry_out[OFFSET_WIDTH-2:0], 1'b0}};``
     - ``agu.priority``
   * - m060
     - ``lq/rdl_lq_entries.sv:349``
     - ``state_d = release_level ? LQ_READY : LQ_WAITING;``
     - ``state_d = !(release_level) ? LQ_READY : LQ_WAITING;``
     - ``lq.full_queue.seed1``
   * - m061
     - ``lq/rdl_lq_entries.sv:287``
     - ``if (park_hit[pipe]) begin``
     - ``if (park_hit[pipe + 1]) begin``
     - ``lq.full_queue.seed1``
   * - m062
     - ``lq/rdl_lq_entries.sv:368``
     - ``entry_ordered_q[entry] <= 1'b0;``
     - ``entry_ordered_q[entry + 1] <= 1'b0;``
     - none
   * - m063
     - ``lq/rdl_lq_cross.sv:139``
     - ``dispatched_valid_d = 1'b1;``
     - ``dispatched_valid_d = 1'b0;``
     - ``lq.full_queue.seed1``
   * - m064
     - ``lq/rdl_lq_cross.sv:90``
     - ``ppn_q[k]   <= write_ppn[k];``
     - ``ppn_q[k + 1]   <= write_ppn[k];``
     - ``lq.full_queue.seed1``
   * - m065
     - ``common/rdl_rf_pair.sv:44``
     - ``for (int port = 0; port < WRITE_COUNT; port++) begin``
     - ``for (int port = 1; port < WRITE_COUNT; port++) begin``
     - ``lq.full_queue.seed1``
   * - m066
     - ``rchk/rdl_rchk.sv:65``
     - ``return line_addr_t'(dw_before({line, DW_LINE_LSB'(0)}) >> DW_LINE_LSB);``
     - ``return line_addr_t'(dw_before({line, DW_LINE_LSB'(1)}) >> DW_LINE_LSB);``
     - ``rchk.random``
   * - m067
     - ``rchk/rdl_rchk.sv:219``
     - ``(lq_rchk_marked_i[e] && !lq_rchk_oldest_i[e]);``
     - ``(lq_rchk_marked_i[e] || !lq_rchk_oldest_i[e]);``
     - ``rchk.random``
   * - m069
     - ``agu/rdl_agu_wb.sv:69``
     - ``sb_wb_take[pipe] = 1'b1;``
     - ``sb_wb_take[pipe + 1] = 1'b1;``
     - ``agu.store_writeback``
   * - m070
     - ``sb/rdl_sb.sv:539``
     - ``sb_agu_fwd_data_o[p].hit = fwd_pick_q[p].overlap & fwd_pick_q[p].covers;``
     - ``sb_agu_fwd_data_o[p].hit = fwd_pick_q[p].overlap | fwd_pick_q[p].covers;``
     - ``sb.random_traffic.seed1``
   * - m071
     - ``sb/rdl_sb.sv:475``
     - ``way_q[i] <= agu_sb_drain_way_wb_i;``
     - ``way_q[i + 1] <= agu_sb_drain_way_wb_i;``
     - ``sb.random_traffic.seed1``
   * - m072
     - ``dc/rdl_dc.sv:532``
     - ``snoop_hit = snoop_compare_q && (|snoop_hit_ways);``
     - ``snoop_hit = snoop_compare_q || (|snoop_hit_ways);``
     - ``dc.snoop_states.seed5``
   * - m073
     - ``sq/rdl_sq.sv:226``
     - ``entry_wrap[i] = upper[i] ? head.wrap : ~head.wrap;``
     - ``entry_wrap[i] = !(upper[i]) ? head.wrap : ~head.wrap;``
     - ``sq.random_traffic.seed1``
   * - m074
     - ``sq/rdl_sq.sv:679``
     - ``info_q[i] <= keep_info(alloc_info[i]);``
     - ``info_q[i + 1] <= keep_info(alloc_info[i]);``
     - ``sq.random_traffic.seed1``
   * - m075
     - ``dc/rdl_dc_drain.sv:65``
     - ``snoop_wait_q <= '0;``
     - ``snoop_wait_q <= '1;``
     - ``dc.drain_pipeline.seed1``
   * - m076
     - ``dc/rdl_dc_drain.sv:98``
     - ``read_valid_q <= 1'b0;``
     - ``read_valid_q <= 1'b1;``
     - ``dc.drain_pipeline.seed1``
   * - m078
     - ``agu/rdl_agu_data.sv:88``
     - ``if (tag_load_live_i[pipe] || tag_store_live_i[pipe] || ((pipe == DRAIN_PIPE) && tag_drain_valid_i)) begin``
     - ``if (tag_load_live_i[pipe] || tag_store_live_i[pipe] || ((pipe != DRAIN_PIPE) && tag_drain_valid_i)) begin``
     - ``agu.priority``
   * - m079
     - ``coh/rdl_coh.sv:177``
     - ``beat_data = mshr_coh_victim_data_i[v][beat_index*BEAT_WIDTH+:BEAT_WIDTH];``
     - ``beat_data = mshr_coh_victim_data_i[v + 1][beat_index*BEAT_WIDTH+:BEAT_WIDTH];``
     - ``dc.snoop_victim.seed5``
   * - m080
     - ``dc/rdl_dc.sv:471``
     - ``tag_block_d[side_copy_d] = 1'b1;``
     - ``tag_block_d[side_copy_d + 1] = 1'b1;``
     - ``dc.snoop_resv.seed5``
   * - m082
     - ``agu/rdl_agu_slot.sv:598``
     - ``if (lq_agu_color_held_ag_i && (entered_count < SUSTAINED_OPS)) begin``
     - ``if (lq_agu_color_held_ag_i || (entered_count < SUSTAINED_OPS)) begin``
     - ``agu.load_to_use``
   * - m083
     - ``coh/rdl_coh.sv:197``
     - ``sresp_valid_q <= 1'b1;``
     - ``sresp_valid_q <= 1'b0;``
     - ``dc.snoop_states.seed5``
   * - m084
     - ``dc/rdl_dc.sv:349``
     - ``if ((other != pipe) && contend_tag[other] && !wins_tag[pipe][other] &&``
     - ``if ((other == pipe) && contend_tag[other] && !wins_tag[pipe][other] &&``
     - ``dc.snoop_drain.seed5``
   * - m085
     - ``mshr/rdl_mshr_alloc.sv:104``
     - ``request_rank[p] = request_rank[p] + ALLOC_RANK_WIDTH'(request_new[q]);``
     - ``request_rank[p + 1] = request_rank[p] + ALLOC_RANK_WIDTH'(request_new[q]);``
     - ``mshr.single.seed12``
   * - m086
     - ``agu/rdl_agu_slot.sv:161``
     - ``if (pipe < ADDR_PIPE_COUNT) begin : g_address``
     - ``if (!(pipe < ADDR_PIPE_COUNT)) begin : g_address``
     - ``agu.faults``
   * - m087
     - ``agu/rdl_agu_slot.sv:543``
     - ``&& ((pipe < ADDR_PIPE_COUNT) || lq_replay_plain[candidate])) begin``
     - ``|| ((pipe < ADDR_PIPE_COUNT) || lq_replay_plain[candidate])) begin``
     - ``agu.load_to_use``
   * - m089
     - ``dc/rdl_dc.sv:330``
     - ``contend_tag[pipe] = ((agu_dc_bank_hint_tag_i[pipe] & outside_busy_tag) == '0) &&``
     - ``contend_tag[pipe] = ((agu_dc_bank_hint_tag_i[pipe] & outside_busy_tag) != '0) &&``
     - ``dc.snoop_drain.seed5``
   * - m091
     - ``dc/rdl_dc_state.sv:70``
     - ``set_touch[pipe] = plru_touch_i[pipe] && (plru_set_i[pipe] == set[SET_INDEX_WIDTH-1:0]);``
     - ``set_touch[pipe] = plru_touch_i[pipe] && (plru_set_i[pipe] != set[SET_INDEX_WIDTH-1:0]);``
     - ``dc.basic.seed1``
   * - m092
     - ``lq/rdl_lq_select.sv:54``
     - ``result[bit_index] = count_add(shifted[bit_index-shift], shifted[bit_index]);``
     - ``result[bit_index + 1] = count_add(shifted[bit_index-shift], shifted[bit_index]);``
     - ``lq.full_queue.seed1``
   * - m093
     - ``dc/rdl_dc.sv:733``
     - ``if (load_grant_tag[pipe]) begin``
     - ``if (!(load_grant_tag[pipe])) begin``
     - ``dc.basic.seed1``
   * - m096
     - ``dc/rdl_dc_state.sv:69``
     - ``for (int pipe = 0; pipe < PIPE_COUNT; pipe++) begin``
     - ``for (int pipe = 1; pipe < PIPE_COUNT; pipe++) begin``
     - ``dc.basic.seed1``
   * - m097
     - ``dc/rdl_dc.sv:330``
     - ``contend_tag[pipe] = ((agu_dc_bank_hint_tag_i[pipe] & outside_busy_tag) == '0) &&``
     - ``contend_tag[pipe] = ((agu_dc_bank_hint_tag_i[pipe] & outside_busy_tag) != '0) &&``
     - ``dc.snoop_drain.seed5``

``formal-mutant_m030`` compares ``rdl_mshr`` with its mutant copy. They differ at the ports two cycles after reset, and the proof closes with one added assumption, that no request claims a shared copy in those two cycles, which holds because every line is invalid after reset. ``formal-mutant_m057`` proves that a second part and the held first part it merges with have equal ``ordered`` bits, so AND and OR agree. ``formal-mutant_m062`` proves that nothing reads entry 0's unreset ``ordered`` bit before its first write. Both first check with ``run.py --stale`` that the row still names its line.

Seed sweep
----------

``make soak`` runs the random top-level tests outside ``make test`` on many more seeds, from reset values and from a random initial state, reports every failing run with its command line and ends with ``N passed, N failed``. Logs go to ``$(BUILD)/soak_run``::

    make soak BUILD=build/soak SOAK_FIRST=5000 SOAK_COUNT=50 SOAK_TESTS="rand_large backpressure"

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Variable
     - Default
     - Meaning
   * - ``SOAK_FIRST``
     - 1000
     - first seed
   * - ``SOAK_COUNT``
     - 200
     - number of seeds
   * - ``SOAK_TESTS``
     - the random tests
     - ``rand_small``, ``rand_large``, ``rand_conflict``, ``random_init``, ``reset_mid_traffic``, ``backpressure``, ``mode_basic``, ``mode_aggressive``, ``retire_with_flush``, the four ``retire_*`` tests, both ``mdp_*`` tests and ``reset_predicted_mode``
   * - ``SOAK_VARIANTS``
     - ``plain randinit``
     - initial states
   * - ``SOAK_TIMEOUT``
     - 240
     - seconds per run
   * - ``SOAK_SEEDS``
     - empty
     - list of seeds in place of ``SOAK_FIRST`` and ``SOAK_COUNT``

``make soak-reset-predicted`` runs ``reset_predicted_mode`` on seeds 600 to 663, which place the reset on each cycle of the clear once and include the list seeds 611 and 612, with logs in ``$(BUILD)/soak_reset_predicted``. It takes ``SOAK_VARIANTS`` as ``make soak`` does.
