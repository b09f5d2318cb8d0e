Verification
============

The top-level testbench is one C++ program, ``rdl_tb``, built by Verilator around ``rdl_top`` with assertions enabled. It holds three models that stand in for the world around the LSU: a core model on the core ports, an L2 directory model on the four cluster channels and a transaction-level reference model that gives the expected value of every load. The models are written from :doc:`interface` and never read a value from inside the design. A run selects one test by name and seed, prints its progress and ends with one result line.

Running the tests
-----------------

From the repository root::

    make test-top        # build in build/dv, run every top-level test and measurement
    make test-kernels    # run the kernel traces (builds them first, see kernels)

``test-top`` runs the list in ``dv/tests/top_tests.txt`` two tests at a time, each under a time-out of 240 s, and fails if any test fails or prints no result line. A whole run takes about two minutes on two cores, most of it the Verilator build. You can run one test by hand::

    build/dv/obj/rdl_tb rand_large --seed 31
    build/dv/obj/rdl_tb random_init --seed 91 +verilator+rand+reset+2 +verilator+seed+91
    build/dv/obj/rdl_tb kernel --trace build/kernels/quicksort.trace --name quicksort

Failures seen on the current design are described, with the command that reproduces each, in ``dv/FAILURES.md``. The options below help you to triage a failure. None of them is used by ``test-top``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Option
     - Effect
   * - ``--continue-on-assert``
     - the test goes on after an assertion in the design has fired, so that you can see whether the functional checks fail as well. The test still fails at the end.
   * - ``--clean-upgrades``
     - the L2 model answers every upgrade from a listed sharer with GrantM_CLEAN, never with data
   * - ``--status-grace N``
     - lets ``ready_index`` name an entry beyond the LQ tail for N cycles after a flush instead of one
   * - ``--log-ports FROM TO``
     - prints one line per cycle from cycle FROM to TO with dispatch, operand issue, writeback, retire, flush and ``ready_index``
   * - ``--as NAME``
     - changes the name on the result line

A failed assertion is reported with its file and line in the result line, and the simulator's message with the assertion name is in the log.

Every test ends with exactly one of these lines::

    TEST top.<name> PASS
    TEST top.<name> FAIL <reason>

The measurements add ``MEASURE <name> <value> target <target>`` and the kernels add ``KERNEL <name> cycles <n> loads <n> flushes_per_1000_loads <x>``. The simulation file list is ``dv/rdl_top_sim.f``, which adds the memory models and the bound checkers to ``rtl/rdl_top.f``. The harness is built with ``--x-assign unique --x-initial unique``, so ``+verilator+rand+reset+2`` gives a random initial state.

Harness structure
-----------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - File
     - Contents
   * - ``bits.h``, ``ports.h``, ``ports.cpp``
     - packing of every packed structure of ``rdl_pkg``, first field in the most significant bits, and the queue pointer helpers
   * - ``bench.h``, ``bench.cpp``
     - clock and reset, port copies, per-cycle checks, watchdog, read-back, eviction sweep and memory comparison
   * - ``core_model.h``, ``core_model.cpp``
     - dispatch, operand issue, writeback checks, retire, flush and replay
   * - ``l2_model.h``, ``l2_model.cpp``
     - inclusive directory, cluster channel protocol checks
   * - ``ref_model.h``
     - program-order memory, exceptions, load extension
   * - ``program.h``, ``program.cpp``
     - random op generator and kernel trace reader
   * - ``tests.h``, ``tests.cpp``, ``main.cpp``
     - the tests and the command line

Each cycle the bench samples every output, lets the models compute the inputs, applies them and evaluates the design once more before the clock edge. If any output changes at that point, the test fails, because every output must come from a register. The bench also checks every cycle that:

* the tail outputs equal the core model's tails once dispatch and flush have been idle for two cycles,
* ``ready_index`` names no entry beyond the LQ tail, except in the cycle after a flush,
* every CSR response comes exactly two cycles after its request and matches a register model of the LSU's CSRs.

The random tests send a CSR access in about one cycle in a hundred, alongside the memory traffic, and ``reset_mid_traffic`` checks that a reset restores the CSR reset values.

Core model
----------

The core model takes an op stream in program order and keeps its own LQ tail, SQ tail and ROB tag counter. It dispatches up to two ops a cycle while ``lsu_core_dispatch_ready_o`` is high, sometimes one op (on either slot) and sometimes none. Address and store-data operands are issued from the cycle after dispatch, in random order and slots and after a random delay. An operand whose producer is a load (``dep_base`` or ``dep_data``) waits until that load has written back. A test can make store data late on purpose.

Retire follows the rules of the interface. A load retires after its writeback while its pointer is older than ``ready_index``, and a store retires after its writeback once its data was issued at least one cycle earlier. When the LQ is full, ``ready_index`` equals the head with the other wrap bit, so two pointers with equal indices and different wrap bits are ordered by their distance, not by ``lq_ptr_older``. ``ready_index`` and the replay fields are ignored in the cycle after a flush.

The model flushes in four ways:

* a trap, when the oldest op wrote back an exception: the op is dropped and the program goes on after it,
* a replay, when ``replay_valid`` names a live load,
* a branch-style flush at a random point, after which the same ops are dispatched again,
* a wrong-path burst: a few random ops are dispatched and issued, then flushed, and must never change memory.

ROB tags are reused after a flush, as a real core would do, and half of the flushes come with a dispatch in the same cycle. A writeback in the cycle after a flush that names a discarded tag is ignored.

The core model reports an error for a writeback that names no live op, a second writeback, a writeback before the address was issued, a wrong exception, cause or ``tval``, a store writeback with non-zero data, a load value that differs from the reference model, dispatch ready while more ops are in flight than two more could fit, and any walker request.

Reference model
---------------

The reference model keeps the committed memory image. A store enters it when it retires. The expected value of a load at its writeback is the committed image overlaid with every older store still in flight, in program order, including wrong-path stores that are older than the load. It is sign- or zero-extended from the load size. Loads younger than an op that will trap are not checked at writeback, because they are discarded. At retire, every load is checked again against the committed image alone, which is the rule that each load byte equals the youngest older store to that byte or memory. A kernel load is also compared with the value Spike computed.

Exceptions follow the interface: an access that crosses an 8-byte boundary is misaligned (cause 4 or 6), and in Bare mode an address with any of bits 63:40 set is an access fault (cause 5 or 7). The ``tval`` is the full virtual address.

At the end of every test the bench waits until the LSU and the L2 are idle and checks that the tail outputs equal the core model's tails. It then reads back every touched doubleword with 8-byte loads. Most random tests then evict every line by loading 16 distinct lines into each of the 64 sets, and compare every written byte in the L2 memory with the reference image. This shows that every committed store reached the cache exactly once and in program order, and that every dirty line left with the right data.

L2 model
--------

The L2 model is an inclusive directory for up to four cores. It serializes each line, and after a grant it starts nothing else on that line until the GrantAck has arrived. GetS is answered with GrantS when another core holds the line. Otherwise it is answered with GrantE, or with GrantS in 30 % of the cases, so that stores to loaded lines need upgrades (the kernels and the measurements get GrantE). GetM is answered with GrantM and data, or with GrantM_CLEAN (chosen at random) when ``holds_shared`` is set and the directory still lists the requester as a sharer. PutM writes memory when the requester owns the line and is acknowledged with PutAck. A stale PutM is an error with one core and is acknowledged without a write with several. Snoops are issued to other holders when more than one core is attached.

Every channel has random backpressure, and every response a random delay, so grants overtake PutAcks. The model fails a test on:

* a request or snoop response that is withdrawn or changed while not taken,
* a Get with ``txn_id`` outside 0 to 7, or a PutM outside 8 to 9,
* a reused ``txn_id`` whose grant or PutAck is still in flight,
* a PutM whose two beats are not consecutive transfers,
* a Get for a line whose PutM has not yet been acknowledged, or a second Get for a line whose grant is in flight,
* a GrantAck without a delivered grant, or naming another line,
* a snoop response without a snoop,
* a line writable at one core while listed at another.

A Get may reuse the ``txn_id`` of a grant whose GrantAck has not yet been taken from the snoop response channel. The model then matches GrantAcks to grants in order and counts such reuses in the test summary.

Reset in mid-traffic keeps the L2 memory. The directory forgets this core, and the reference model takes its image from the L2 memory, because dirty lines in the cache are lost.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``self_check``
     - faults planted in the testbench are caught: a wrong byte in the reference model (read-back), a wrong byte in the L2 memory (memory comparison), a flipped bit in a load writeback (value check) and a lost writeback (watchdog)
   * - ``l2_model``
     - the L2 model alone with two scripted cores: GrantE to a lone reader, a snoop of the owner before GrantS, an upgrade that invalidates the other sharer and gets GrantM_CLEAN, dirty data taken from a snooped owner, and a reported protocol error
   * - ``reset_outputs``
     - no valid or ready output high while ``rst_ni`` is low or in the first cycle after, snoop ready never high, dispatch ready rises within 40 cycles, tails zero, a second reset while idle
   * - ``first_cycle_access``
     - ops dispatched in the very first cycle with dispatch ready high
   * - ``csr``
     - every LSU CSR and several invalid addresses against a register model: reset values, write of mode 3 ignored, PMP writes ignored, ``rdata`` before a write, ``error``, response exactly two cycles later, accesses spaced and back to back
   * - ``load_to_use``
     - an L1 hit in every bank writes back exactly four cycles after its operand issue
   * - ``ops_per_cycle``
     - 10,000 bank-disjoint load hits retired through the ready index at 1.9 ops per cycle or more, each written back four cycles after issue
   * - ``forwarding``
     - full cover, inner part, partial cover, several byte stores under one load and youngest-store-wins, with store data late, then random ops over two doublewords
   * - ``bank_conflict``
     - pairs of loads to one bank issued in the same cycle, with store pairs between them
   * - ``upgrade``
     - lines granted in S and then stored to, with the upgrade answered first by GrantM_CLEAN and then by GrantM with data
   * - ``rand_small``
     - random mix over four lines (hits and forwarding)
   * - ``rand_large``
     - random mix over 4,096 lines and 24 lines of one set (misses, evictions of dirty lines)
   * - ``rand_conflict``
     - store-heavy mix over 40 lines in two sets
   * - ``backpressure``
     - random mix with ready low 70 % of the time on request and snoop response, response valid held back, delays up to 40 cycles
   * - ``flush``
     - random branch-style flushes and wrong-path bursts
   * - ``flush_storm``
     - a flush in a quarter of all cycles, many back to back, with wrong-path bursts
   * - ``queue_full``
     - slow retire and late store data, so that both queues fill and dispatch ready drops
   * - ``exceptions``
     - misaligned and access-fault loads and stores mixed with normal traffic, traps and the program going on
   * - ``address_edges``
     - loads and stores of every size at physical address 0 and just below 2\ :sup:`40`, offsets of -2048 and 2047, addresses at and above 2\ :sup:`40`, and a base plus offset that wraps past 2\ :sup:`64`
   * - ``reset_mid_traffic``
     - four resets at random points of random traffic, with random values on every input while ``rst_ni`` is low and random CSR accesses, then a full run, read-back and eviction
   * - ``random_init``
     - random traffic from a random initial state, with random values on every input during reset
   * - ``mode_basic``, ``mode_aggressive``
     - random mix after selecting the other predictor modes, which behave as conservative mode in this release
   * - ``getm_after_silent_evict``
     - in four sets, a line granted in S is evicted silently by loads to sixteen other lines of its set and then stored to. Its GetM must carry ``holds_shared`` = 0 and be answered with data, although in this test the L2 model answers every upgrade from a listed sharer without data. A pass of loads to eight other lines of the set without a Get shows that the line was gone. A store to a line still held in S must send GetM with ``holds_shared`` = 1.
   * - ``dirty_victims_grants_first``
     - 512 stores make every way of every set dirty, then 576 loads miss with grant and PutAck delays drawn from 1 to 300 cycles. It must see eight loads to lines never used before waiting for data at once, which holds every MSHR, and a grant while both victim entries wait for their PutAcks.
   * - ``coalesce_drain``
     - 80 streams of eight overlapping stores of mixed sizes into one line, with 0 to 9 load hits between the stores and up to six before them, so that the drain wins its slot at different points of the stream. The streams must retire over at least eight different spans, including one of 16 cycles or more, which the drain's slot guarantee splits across store buffer entries, and one below 8 cycles.
   * - ``retire_with_flush``
     - branch-style flushes and traps in random traffic. At least 20 flushes must fall in a cycle that retires a store, 20 in a cycle that retires a load, and one in a cycle that retires two ops.
   * - ``first_cycle_csr``
     - CSR accesses from the first cycle after ``rst_ni`` rises, each answered two cycles later, then a short program. It runs once from reset values and once from a random initial state.

The last five tests count their events from the ports. They read the core and cluster ports around every clock edge, outputs before it and inputs after it, so a test can tell, for example, which GetM belongs to which line and which grant answered it.

The random tests use 600 to 4,000 ops each, and the whole list runs in under a minute once the harness is built. Each random test prints a line of what it saw (loads served by in-flight stores, upgrades with and without data, cycles with dispatch ready low, flushes together with a dispatch), and fails with ``never reached`` when the case it exists for did not happen, for example no dirty eviction in ``rand_large`` or fewer than 100 cycles with dispatch ready low in ``queue_full``. Every test has a watchdog that fails it when no dispatch, writeback, retire or cluster transfer has taken place for 5,000 cycles (20,000 under heavy backpressure and for kernels), and a cycle limit. A test also fails on any assertion in the design, on an exception inside the harness and on a missing result line.

Design review cases
-------------------

The cases of :doc:`design_review` that can be run in this release have directed tests, listed below. To run one unit case alone, name it on the command line, for example ``make test-unit-dc DC_UNIT_CASES=drain_victim_data`` or ``make test-unit-mshr MSHR_UNIT_RUNS=victim_hold:91``.

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Row
     - Case
     - Test
   * - 1
     - dirty victims with grants ahead of held PutAcks
     - ``top.dirty_victims_grants_first``, ``mshr.all_dirty``, ``mshr.all_dirty_one_set``
   * - 6
     - a store stream into a line whose drain wins its slot
     - ``top.coalesce_drain``, ``sb.coalesce_grant``
   * - 13
     - a victim query in the TAG, DATA or WB cycle of a drain to the only allowed way or to the PLRU way
     - ``dc.drain_victim_tag``, ``dc.drain_victim_data``, ``dc.drain_victim_wb``
   * - 14
     - a miss to a line whose PutM is held by request backpressure
     - ``mshr.victim_hold``
   * - 18
     - GetM after a silent eviction from S, and GetM from S
     - ``top.getm_after_silent_evict``

Kernels
-------

``rdl_tb kernel`` runs a trace from :doc:`kernels` through the LSU. The L2 memory is loaded from the ``mem`` records, every load writeback is checked against both the reference model and the trace value, and the run ends with the read-back and the eviction sweep. The core issues each operand as soon as its producer has written back, without random stalls, so the cycle count is a measure of the LSU. A trace with atomics or fences is refused, because this release does not accept them.

What is not covered
-------------------

Only one LSU is attached, so the snoop path of the L2 model is exercised by ``l2_model`` alone and the coherence of several LSUs is not tested. Translation is Bare only and the walker port is held idle. The basic and aggressive predictor modes are run, but no replay has been seen, so the core model's replay handling has only been exercised by flushes. Line and branch coverage are not collected by this testbench.

The drain's pipe slot cannot be seen at the ports, so ``coalesce_drain`` infers that a stream was split from how long it took to retire, and the exact slot offsets are covered by ``sb.coalesce_grant``. The L2 model draws the delays of grants and PutAcks from one range, so in ``dirty_victims_grants_first`` a PutAck is held back only when its delay happens to be long. The counts in the test summary show how often that occurred.

Formal proof of the MSHRs
-------------------------

``dv/formal/mshr/`` proves four rules of ``rdl_mshr`` with SymbiYosys by k-induction (depth 5), on the unit's own RTL. From the repository root::

    make -f dv/formal/mshr/formal.mk formal-mshr

The top Makefile includes the fragment, so ``make test`` runs it too. The work folder is ``$(BUILD)/formal_mshr``. The proof and a cover run take about two minutes together, and each run is stopped after 300 s. ``TEST formal.mshr PASS`` is printed only when the proof closes by induction and every cover is reached. A failed assertion, an undecided proof, a proof that did not use induction or a time-out prints ``TEST formal.mshr FAIL`` with the reason and the log.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Rule
     - What is proved
   * - Uniqueness
     - No two busy MSHRs hold the same line address. A helper assertion extends this to every MSHR that is not in ``MSHR_IDLE``.
   * - Answers
     - An accepted request names an MSHR that holds the requested line. For a merge, the MSHR is busy in the cycle of the answer. For a new entry, it is busy from the next cycle.
   * - Get after PutAck
     - No GetS or GetM leaves for a line from the cycle in which its dirty eviction is taken until the PutAck of its PutM. This includes the cycles in ``VICTIM_READ``, before the tag has come back.
   * - One line operation
     - Once the cache has taken a line operation, ``mshr_dc_line_valid_o`` stays low until its eviction response or done pulse.

Harness
~~~~~~~

``rdl_mshr_formal.sv`` instantiates the unit with every input free and keeps its own record of the environment from the ports. The cache is represented by one watched slot: the solver picks a set and a way, which stay fixed for the run, and the harness follows the tag and state held there through evictions, fills, upgrades and store drains. Its contents of one, two and three cycles earlier stand for the pipes' tag reads. Because the slot is arbitrary, every rule about it holds for every way of the cache. The solver also picks one dirty eviction of the slot, and the harness follows that line until the PutAck of its PutM. The third rule is checked on that line. Counters of Gets, grant beats and PutM beats in flight complete the record.

The environment rules below are the only assumptions. Each is written as an ``assume`` with its reason in the harness.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Interface
     - Assumption
   * - Reset
     - ``rst_ni`` is low in the first cycle. It is free afterwards, and the harness record is reset with the unit.
   * - Line operations
     - An eviction response comes only after an eviction has been taken, and a done pulse only after a fill or upgrade, once each. Any delay is allowed.
   * - Victim answer
     - The way is never excluded. For the watched slot, the state is the state held there.
   * - Eviction response
     - The state is M exactly when the victim answer was M, because drains wait while an eviction is offered. For the watched slot, the tag and state are those held there. The followed line is not returned by another way before it is filled again.
   * - Pipes
     - An upgrade that names the watched slot found its line there in S two cycles earlier. Any other request in that set did not find its line in the slot.
   * - Cluster responses
     - Responses use the five defined kinds. A grant answers a Get in flight, and ``RESP_GRANT_M_CLEAN`` answers only a GetM with ``holds_shared``. Data beats come as beat 0 and then beat 1 of the same grant, with no other grant between them. A PutAck answers a PutM whose two beats have been sent.

Every ready input is free. Note that the slot shows a fill from the cycle after it is taken, one cycle before a real tag read would see it. The pipe rule for a miss therefore accepts the copy of three cycles earlier as well, so that no request that a real pipe can send is excluded.

About 60 helper assertions make the induction close. They tie the fill buffer to the grant beats, the line operation register and victim entries to the operations and PutM beats at the ports, and the MSHR phases to the watched slot. For example, a line in E or M has no MSHR before ``MSHR_WRITE``, a reserved way holds nothing or its own MSHR's line, and only one MSHR reserves a given way. They are proved like the four rules, not assumed. The harness reads internal registers by hierarchical name and repeats the phase encodings of ``rdl_mshr``, so it must follow any change to them.

The 256-bit beats and the 512-bit lines feed none of the assertions. The proof's netlist therefore drops the victim and fill data without any change to the RTL or the harness.

A cover run (depth 10) shows that the assumptions leave the interesting cases open. It reaches two allocations in one cycle, a merge, an upgrade taken by the cache and the second PutM beat of the followed line (9 cycles after reset). One more cover is kept out of ``formal-mshr`` because its run takes about twelve minutes: a new miss for the followed line that waits in ``MSHR_GET`` while the dirty copy is still in its victim entry. It is reached 12 cycles after reset by::

    make -f dv/formal/mshr/formal.mk formal-mshr-cover-deep

Planted faults
~~~~~~~~~~~~~~

To see that the proof can fail, run ``make -f dv/formal/mshr/formal.mk formal-mshr-faults``. It writes a copy of ``rdl_mshr.sv`` with one fault into ``$(BUILD)/formal_mshr/faults/<fault>`` and runs the proof on it. The faults are listed in ``dv/formal/mshr/plant_fault.py``. A fault passes its test (``TEST formal.mshr_fault.<fault> PASS``) when the proof fails, either with a trace from reset in the five base-case cycles or in the induction step. The real RTL is never edited.

.. list-table::
   :header-rows: 1
   :widths: 28 42 30

   * - Fault
     - Change
     - Result
   * - ``merge_skips_line_compare``
     - a request never matches a held line
     - uniqueness fails from reset in 3 cycles
   * - ``pipes_skip_same_line``
     - both pipes allocate for one new line
     - uniqueness fails from reset in 2 cycles
   * - ``pipe1_gets_own_id``
     - pipe 1 is answered with its own free id on a shared line
     - answer rule fails from reset in 2 cycles
   * - ``get_ignores_victims``
     - a Get is not held for victim entries
     - Get after PutAck fails in the induction step
   * - ``read_hold_skipped``
     - a Get is not held while a victim entry waits for its tag
     - Get after PutAck fails in the induction step
   * - ``victim_freed_at_put``
     - a victim entry is freed after PutM instead of PutAck
     - a victim entry helper fails in the induction step
   * - ``line_op_ignores_busy``
     - a new line operation is offered while one is in flight
     - one line operation fails from reset in 3 cycles

Shortening the settle count (busy falling two cycles after the done pulse instead of three) was also tried, and the proof still closes. The settled MSHR refuses requests for its line until it is free, and by then a tag read shows the fill. The third cycle only turns that refusal into a merge.

The uniqueness, line operation and PutAck rules were already concurrent assertions in ``rtl/assert/rdl_mshr_checker.sv`` (``a_line_unique``, ``a_one_line_operation`` and ``a_get_after_put_ack``). The answer rule is written there as ``a_merge_holds_line`` and ``a_new_entry_holds_line``. The ``VICTIM_READ`` part of the third rule is covered by the proof only, because a simulation checker does not know the tag before the response.

What the proof does not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proof covers safety only. It does not show that a miss is ever served, and it does not check data values. Requests are constrained against the watched slot only, so an upgrade may name any other way, which admits more traffic than real pipes send. Snoops are not built, and a single LSU is assumed.
