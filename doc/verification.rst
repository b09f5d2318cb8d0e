Verification
============

The top-level testbench is one C++ program, ``rdl_tb``, built by Verilator around ``rdl_top`` with assertions enabled. It holds three models that stand in for the world around the LSU: a core model on the core ports, an L2 directory model on the four cluster channels and a transaction-level reference model that gives the expected value of every load. The models are written from :doc:`interface` and never read a value from inside the design. A run selects one test by name and seed, prints its progress and ends with one result line.

Running the tests
-----------------

From the repository root::

    make test-top        # build in build/dv, run every top-level test and measurement
    make test-kernels    # run the kernel traces (builds them first, see kernels)

``test-top`` runs the lists in ``dv/tests/top_tests*.txt``, two tests at a time by default and on half the cores under ``make test``, each under a wall-clock time-out of 600 s, and fails if any test fails or prints no result line. The time-out only guards against a stuck process. A hang of the design is caught by the harness's cycle watchdog, because a loaded machine can make a test several times slower. You can run one test by hand::

    build/dv/obj/rdl_tb rand_large --seed 31
    build/dv/obj/rdl_tb random_init --seed 91 +verilator+rand+reset+2 +verilator+seed+91
    build/dv/obj/rdl_tb kernel --trace build/kernels/quicksort.trace --name quicksort

Tests that fail on the current design are listed with their reasons in ``dv/tests/known_failures*.txt``, and ``make test`` counts them as known issues. The options below help you to triage a failure. None of them is used by ``test-top``.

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
     - dispatch, operand issue, writeback checks, retire, flush and replay, of memory ops alone or of every instruction of a kernel on the four-wide core
   * - ``l2_model.h``, ``l2_model.cpp``
     - inclusive directory, cluster channel protocol checks
   * - ``ref_model.h``
     - program-order memory, exceptions, load extension
   * - ``program.h``, ``program.cpp``
     - random op generator and kernel trace reader
   * - ``walker_model.h``, ``walker_model.cpp``
     - page table builder, table walk and the walker on the walker port
   * - ``xlate_model.h``, ``xlate_model.cpp``
     - reference translation, permission checks and the PMP registers and checks
   * - ``xlate_env.h``, ``xlate_env.cpp``
     - address spaces of one test, context changes, and the remapping of kernel traces
   * - ``tests.h``, ``tests.cpp``, ``main.cpp``
     - the tests and the command line
   * - ``tests_retire.cpp``, ``tests_check.cpp``, ``tests_atomic.cpp``
     - directed tests of the retire check, the store check ahead of retire, and atomics and fences
   * - ``tests_xlate.cpp``, ``tests_misalign.cpp``
     - translation, PMP, SFENCE.VMA and misaligned access tests
   * - ``tests_perf.cpp``, ``tests_reset.cpp``
     - the stall counter report and its accounting test, store stream measurements, and the reset tests of snoops and predictor modes
   * - ``tests_wide.cpp``
     - the hand-counted sequences of the four-wide core model
   * - ``port_rig.h``
     - the port tracker that follows every op of a directed test through the core ports, and the helpers that build its rounds
   * - ``cluster_bench.h``, ``cluster_bench.cpp``
     - several ``rdl_top`` instances on one L2 model, with a core model each
   * - ``cluster_checker.h``, ``cluster_checker.cpp``
     - load values, coherence order, writable copies and snoop responses across the cluster
   * - ``cluster_litmus.h``, ``cluster_litmus.cpp``, ``cluster_tests.cpp``
     - litmus shapes with their allowed, interleaved and serial outcomes, and the cluster tests
   * - ``cluster_common.h``, ``cluster_common.cpp``
     - settings, random shared traffic and helpers used by every cluster test
   * - ``cluster_atomics.cpp``, ``cluster_reset.cpp``
     - the lock, counter and reservation tests, and the reset of one core in cluster traffic
   * - ``cluster_misalign.cpp``
     - cluster tests of split loads against invalidations, with their outcomes from the litmus enumerator
   * - ``tests_drain.cpp``
     - store buffer drains against snoops, evictions, split stores, flushes and resets, on one core and on the cluster bench

Each cycle the bench samples every output, lets the models compute the inputs, applies them and evaluates the design once more before the clock edge. If any output changes at that point, the test fails, because every output must come from a register. The bench also checks every cycle that:

* the tail outputs equal the core model's tails once dispatch and flush have been idle for two cycles,
* ``ready_index`` names no entry beyond the LQ tail, except in the cycle after a flush,
* every CSR response comes exactly two cycles after its request and matches a register model of the LSU's CSRs.

The random tests send a CSR access in about one cycle in a hundred, alongside the memory traffic, and only read the PMP registers, and ``reset_mid_traffic`` checks that a reset restores the CSR reset values.

Core model
----------

The core model takes an op stream in program order and keeps its own LQ tail, SQ tail and ROB tag counter. It dispatches up to two ops a cycle while ``lsu_core_dispatch_ready_o`` is high, sometimes one op (on either slot) and sometimes none. Address and store-data operands are issued from the cycle after dispatch, in random order and slots and after a random delay. An operand whose producer is a load (``dep_base`` or ``dep_data``) waits until that load has written back. A test can make store data late on purpose.

Retire follows the rules of the interface. A load retires after its writeback while its pointer is older than ``ready_index``, and a store retires after its writeback once its data was issued at least one cycle earlier. When the LQ is full, ``ready_index`` equals the head with the other wrap bit, so two pointers with equal indices and different wrap bits are ordered by their distance, not by ``lq_ptr_older``. ``ready_index`` and the replay fields are ignored in the cycle after a flush.

The model flushes in four ways:

* a trap, when the oldest op wrote back an exception, which drops the op and lets the program go on after it,
* a replay, when ``replay_valid`` names a live load,
* a branch-style flush at a random point, after which the same ops are dispatched again,
* a wrong-path burst, in which a few random ops are dispatched and issued, then flushed, and must never change memory.

ROB tags are reused after a flush, as a real core would do, and half of the flushes come with a dispatch in the same cycle. A writeback in the cycle after a flush that names a discarded tag is ignored.

LR, SC, AMOs, FENCE and SFENCE.VMA are committed rather than retired. An atomic takes an LQ and an SQ entry, its address goes to the LQ entry and the data of an SC or AMO to the SQ entry. A FENCE takes an LQ entry and has no operands. An SFENCE.VMA takes both entries and issues ``rs1`` as its address and ``rs2`` as its data. The core model commits such an op with one retire slot that names all of its entries, once every older op has retired, its operands were issued at least one cycle earlier and its LQ pointer is older than ``ready_index``. It then retires nothing younger until the op has written back, and it never flushes a committed op. A directed test can also ask for a flush from a given op in the next cycle (``flushAt``), and can fix the cycle of an operand issue after the dispatch (``addr_delay`` and ``data_delay`` of an op).

The core model reports an error for a writeback that names no live op, a second writeback, a writeback before the address was issued, a wrong exception, cause or ``tval``, a store writeback with non-zero data, a load value that differs from the reference model, dispatch ready while more ops are in flight than two more could fit, and a walker request while the context does not translate. For the ops that commit it also reports a writeback before the commit (an exception excepted), an exception after it, a value that differs from the reference model, a replay that names such an op, a load that writes back before an older FENCE (not FENCE.TSO) with W in its predecessor set and R in its successor set has written back, and any load or store that writes back before an older SFENCE.VMA has.

The translation context is driven from the core model and changes only while no op is in flight. A test that translates gives the core model the exceptions of the reference translation instead of the Bare rules.

Reference model
---------------

The reference model keeps the committed memory image. A store enters it when it retires. The expected value of a load at its writeback is the committed image overlaid with every older store still in flight, in program order, including wrong-path stores that are older than the load. It is sign- or zero-extended from the load size. Loads younger than an op that will trap are not checked at writeback, because they are discarded. At retire, every load is checked again against the committed image alone, which is the rule that each load byte equals the youngest older store to that byte or memory. A kernel load is also compared with the value Spike computed.

Exceptions follow the interface. In Bare mode an address with any of bits 63:40 set is an access fault (cause 5 or 7). The ``tval`` is the full virtual address. A load or store that crosses an 8-byte boundary is split, and its second part, which starts at the next doubleword, gets the same range check with that doubleword address as ``tval``. An atomic must be naturally aligned. LR takes the load causes and SC and AMOs the store causes. FENCE and SFENCE.VMA never fault.

Atomics perform on the committed image when the core commits them. LR and AMOs give the old value, sign-extended from a word, and an AMO writes its result there and then. The word functions use the low 32 bits of the operand, and MIN and MAX compare signed. An SC writes back 0 on success and 1 on failure, and writes only on success. The model keeps the reservation of the last committed LR, and every SC clears it. The outcome of an SC is checked when it writes back:

* it must fail without a reservation, or when its address lies in another line than the reservation,
* it must succeed when its address lies in the reserved line and nothing can have evicted the line since the LR,
* either outcome is accepted after a Get for another line of the reserved line's set, because that Get may have evicted the reserved line.

A PutM of the reserved line, or a Get for it without a shared copy, after the LR has written back shows that the line was evicted, and the SC must then fail. A store of this core to the reserved line does not clear the reservation. A load that writes back while an older AMO is uncommitted is expected to see the AMO's result, and a load behind an SC whose outcome is still open is checked at its retire only.

A test that translates attaches the reference translation. The reference model then keeps its image by physical address, and each byte of a load or store is translated through the page tables in the committed image, so synonyms and pages that cross are handled byte by byte. Exceptions then follow the translation rules of the interface: an access that crosses an 8-byte boundary is split into two parts, each part is translated and checked against PMP on its own, and the first part that faults gives the cause and the ``tval`` (the access address for part 0, the next doubleword for part 1). The read-back at the end runs in machine mode without translation, at the physical addresses of every touched doubleword.

At the end of every test the bench waits until the LSU and the L2 are idle and checks that the tail outputs equal the core model's tails. It then reads back every touched doubleword with 8-byte loads. Most random tests then evict every line by loading 16 distinct lines into each of the 64 sets, and compare every written byte in the L2 memory with the reference image. This shows that every committed store reached the cache exactly once and in program order, and that every dirty line left with the right data.

L2 model
--------

The L2 model is an inclusive directory for up to four cores. It serializes each line, and after a grant it starts nothing else on that line until the GrantAck has arrived. GetS is answered with GrantS when another core holds the line. Otherwise it is answered with GrantE, or with GrantS in 30 % of the cases, so that stores to loaded lines need upgrades (the kernels and the measurements get GrantE). GetM is answered with GrantM and data, or with GrantM_CLEAN (chosen at random) when ``holds_shared`` is set and the directory still lists the requester as a sharer. PutM writes memory when the requester owns the line and is acknowledged with PutAck. A stale PutM is an error with one core, unless a test used the phantom requester (see Cluster tests), and is acknowledged without a write with several. Snoops are issued to other holders when more than one core is attached.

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

A reset of one core keeps the L2 memory and removes the core from every sharer and owner record. The L2 model drops every message queued for the core and every request of the core that has not started. A snoop to the core that was queued or not yet answered counts as answered without data, so the request that sent it goes on. A request of the core that still waits for snoops of other cores ends without a grant when they have been answered. Memory takes the data of a SnpAckData only when both beats have arrived, so a reset between the beats leaves the older copy whole. In the single-core tests the reference model then takes its image from the L2 memory, because dirty lines in the cache are lost.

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
     - no valid or ready output high while ``rst_ni`` is low or in the first cycle after, snoop ready never high, tails zero, a second reset while idle. After both resets dispatch ready must stay low until the 66th cycle after reset, as :doc:`interface` requires, and must be high by the 104th cycle, 40 cycles after the last cycle of the sweep. The interface gives no latest cycle, so that limit is the test's own.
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
     - four resets at random points of random traffic, with random values on every input while ``rst_ni`` is low and random CSR accesses, then a full run, read-back and eviction. The traffic includes sixteen lines of one set, so that misses there evict dirty lines. Every reset in traffic must find ops in flight, at least one a Get without its grant, one a GetM (a store buffer entry) and one a PutM whose PutAck has not been delivered. Before every other reset the test runs on, for at most 3,000 more cycles, until a PutM waits as well. The first dispatch after every reset must come in the first cycle with dispatch ready high.
   * - ``random_init``
     - random traffic from a random initial state, with random values on every input during reset. The run must have a random initial state (``+verilator+rand+reset+2``) and dispatch in the first cycle with dispatch ready high.
   * - ``mode_basic``, ``mode_aggressive``
     - random mix after selecting the other predictor modes. At least one load must write back while an older store has no address writeback, and at least one load that wrote back a stale value must be replayed.
   * - ``starve_oldest``
     - 1,200 doubleword loads and stores, half of them stores, over twelve lines of set 0, with grants after 20 to 60 cycles, PutAcks after 40 to 200 cycles and request ready at 80 %. One load in eight has its address issued 30 to 59 cycles late, so younger misses to the set reach the MSHRs first. The oldest unretired load must write back within 1,296 cycles of being both oldest and issued: five rounds of the two victim entries (PutAck delay plus 16), two misses of 84 cycles, the 16-cycle pin and 32 cycles of slack. The test prints the longest wait as ``MEASURE top.starve_oldest.seed<N>.longest_oldest_wait`` and fails unless a quarter of the loads waited as the oldest and 100 PutMs were sent.
   * - ``starve_oldest_mixed``
     - the same with accesses of 1 to 8 bytes. A load covered in part by an older store waits until that store is written into the L1, behind every older drain, so the bound grows by one GetM with a dirty victim for each of the 28 SQ and store buffer entries, to 9,696 cycles. Its seeds are those on which waits of this kind passed 1,296 cycles. It also checks the bound of :doc:`interface` on the oldest load behind a partly covering store. From the cycle in which the load is the oldest unretired load, its address is issued and every older store has retired, at most 1,500 cycles may pass before its writeback in which the cluster port has no request offered, no Get waiting for its grant, no PutM waiting for its PutAck and no snoop being answered. It prints the longest such count as ``oldest_counted_wait``.
   * - ``starve_cluster``
     - four cores on the same slow L2, with snoops stalled 20 % of the time, 1,000 doubleword loads and stores each, half of them stores, over the ten shared lines of set 0. Core 0 also uses four lines of its own in that set. No load of core 0 may retire more than 1,930 cycles after its previous load, which adds to the bound of ``starve_oldest`` a wait at the L2 behind one request of each other core (the 106-cycle snoop limit and one miss) and 64 cycles for issue and retire. It prints the longest gap and needs 200 snoops.
   * - ``starve_cluster_mixed``
     - the same with accesses of 2, 4 and 8 bytes. A load covered in part by an older store then waits until that store is written into the L1, behind every older drain, so the bound grows by one GetM with a dirty victim and the wait at the L2 for each of the 28 SQ and store buffer entries, to 26,290 cycles. It also checks the 1,500-cycle count of ``starve_oldest_mixed`` on core 0, read from its cluster port. The cluster bench does not see operand issue, so the count starts at the last retire of core 0 and includes the load's address delay, which makes it slightly stricter than the interface rule.
   * - ``getm_after_silent_evict``
     - in four sets, a line granted in S is evicted silently by loads to sixteen other lines of its set and then stored to. Its GetM must carry ``holds_shared`` = 0 and be answered with data, although in this test the L2 model answers every upgrade from a listed sharer without data. A pass of loads to eight other lines of the set without a Get shows that the line was gone. A store to a line still held in S must send GetM with ``holds_shared`` = 1.
   * - ``dirty_victims_grants_first``
     - 512 stores make every way of every set dirty, then 576 loads miss with grant and PutAck delays drawn from 1 to 300 cycles. It must see eight loads to lines never used before waiting for data at once, which holds every MSHR, and a grant while both victim entries wait for their PutAcks.
   * - ``coalesce_drain``
     - 80 streams of eight overlapping stores of mixed sizes into one line, with 0 to 9 load hits between the stores and up to six before them, so that the drain starts at different points of the stream. The streams must retire over at least eight different spans, including one of 16 cycles or more, which a drain start splits across store buffer entries, and one below 8 cycles.
   * - ``retire_with_flush``
     - branch-style flushes and traps in random traffic. At least 20 flushes must fall in a cycle that retires a store, 20 in a cycle that retires a load, and one in a cycle that retires two ops.
   * - ``first_cycle_csr``
     - CSR accesses from the first cycle after ``rst_ni`` rises, each answered two cycles later, then a short program. It runs once from reset values and once from a random initial state.

The last five tests count their events from the ports. They read the core and cluster ports around every clock edge, outputs before it and inputs after it, so a test can tell, for example, which GetM belongs to which line and which grant answered it.

The tests below are listed in ``dv/tests/top_tests_perfv.txt``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``stall_accounting``
     - the stall classes add up to the cycle count in random traffic with flushes, wrong-path bursts, misses and random stalls (see `Stall counters`_). Seeds 3, 4 and 5 run the three modes.
   * - ``store_streams``
     - streams of 1,200 hits to lines held in M: loads, stores to one, two and eight lines, and two loads to a store on one and two lines. It prints the stall counters and ``MEASURE store_streams_<pattern>_ops_per_cycle`` without a target, and checks the values by a read-back.
   * - ``ops_per_cycle_mixed``
     - 10,000 bank-disjoint hits over four lines, one op in three a store, at 1.9 ops per cycle or more (``MEASURE ops_per_cycle_mixed``)
   * - ``reset_snoop_first_cycle``
     - a snoop offered from the first cycle after reset, once after an idle reset and four times after a reset of 1 to 4 cycles in mid-traffic, to lines the LSU held in M. The first must be taken in the second cycle after reset, when snoop ready rises, and answered exactly 6 cycles later. A second snoop follows at once. Every answer must be one SnpAck beat, because the cache is empty after reset. Loads then read what the L2 holds, with random values on every input during reset. The resets in traffic have the cover of ``reset_mid_traffic``, except the first dispatch, because the first access after each of them is the snoop.
   * - ``reset_predicted_mode``
     - resets of 1 to 4 cycles in basic-mode (odd seed) or aggressive-mode (even seed) traffic, one of them while a predictor clear requested by ``rdl_mdpctl`` runs. That reset must fall in the 64 cycles of the sweep, which starts in the third cycle after the request, or the test fails with ``never reached``. ``rdl_mdpctl`` read in the first cycle after each reset must give ``0x100`` (conservative, sweep running), and 3,000 ops after the last reset run with stale load writebacks counted as errors, as in conservative mode. The four resets in traffic have the cover of ``reset_mid_traffic``, except the first dispatch, because the first access after each of them is the CSR read.

The ``reset_`` tests above exercise the snoop port and the predictor mode in the first cycle after reset. Dispatch and CSR accesses in that cycle are tested by ``first_cycle_access`` and ``first_cycle_csr``. A walker response or a cluster response cannot come before a request, so the first cycle after reset has no case for them. A reset of one core while the other cores of its cluster run is tested by ``cluster_reset_one_core`` (see Cluster tests).

The cover of a reset is read from the ports. An op is in flight when it was dispatched and has neither retired nor been flushed, so it holds a queue entry. A miss is a GetS or GetM whose grant has not been fully delivered. A GetM stands for a store buffer entry, because only a committed store or atomic at the store buffer asks for ownership. Before each reset in traffic the tests run on until ops are in flight and a Get waits for its grant (before every other reset a GetM), for at most 3,000 cycles in ``reset_mid_traffic``, 400 in ``reset_snoop_first_cycle`` and 2,000 in ``reset_predicted_mode``. ``reset_mid_traffic`` then runs on for at most 3,000 more cycles, before every other reset, until a PutM waits for its PutAck as well. The tests that check the first dispatch run the core model without a dispatch stall in the first cycle with dispatch ready high (``dispatch_first_ready``).

The block has one reset domain, so every test below resets the whole block. The list shows which of them reset it in mid-traffic, what was in flight at those resets, and which access each makes in the first cycle after reset ends.

.. list-table::
   :header-rows: 1
   :widths: 28 40 32

   * - Test
     - Reset in mid-traffic with
     - Access right after reset
   * - ``reset_outputs``, ``first_cycle_access``, ``first_cycle_csr``, ``random_init``
     - idle resets only
     - dispatch (``first_cycle_access``, ``random_init``) or a CSR access (``first_cycle_csr``)
   * - ``reset_mid_traffic``
     - ops, a miss, a store buffer GetM and a PutM waiting for its PutAck
     - dispatch in the first cycle with ready high
   * - ``reset_snoop_first_cycle``
     - ops, a miss and a store buffer GetM
     - a snoop from the first cycle
   * - ``reset_predicted_mode``
     - ops, a miss and a store buffer GetM, in a predicted mode and once during a table clear
     - a CSR read in the first cycle
   * - ``drain_reset_mid_drain``
     - store buffer drains of hit stores, 1 to 16 cycles after their retire, younger ops and a miss, and in half of the resets a missing store at the head of the buffer, whose GetM must be in flight at one reset at least
     - a CSR read and a snoop from the first cycle, and dispatch in the first cycle with ready high
   * - ``drain_reset_walk_in_flight``
     - a page-table walk, ops, a miss, a store buffer GetM (every other reset) and a snoop taken and not yet answered
     - a CSR read in the first cycle, and dispatch in the first cycle with ready high of an access to the page whose walk the reset cut off
   * - ``cluster_reset_one_core``
     - ops, a Get and a snoop to the reset core, while three other cores run
     - dispatch in the first cycle with ready high

The random tests use 600 to 4,000 ops each. Each random test prints a line of what it saw (loads served by in-flight stores, upgrades with and without data, cycles with dispatch ready low, flushes together with a dispatch), and fails with ``never reached`` when the case it exists for did not happen, for example no dirty eviction in ``rand_large`` or fewer than 100 cycles with dispatch ready low in ``queue_full``. Every test has a watchdog that fails it when no dispatch, writeback, retire or cluster transfer has taken place for 5,000 cycles (20,000 under heavy backpressure and for kernels), and a cycle limit. A test also fails on any assertion in the design, on an exception inside the harness and on a missing result line.

Retire check and predictor tests
--------------------------------

These directed tests force the retire check and predictor cases from the ports, in ``tests_retire.cpp``. A round starts with a load that misses to a line never used before. The store addresses of the round are issued only after that miss has written back, so they stay unknown for about 40 cycles, while the round's load hits a line that was loaded beforehand. After a reset the predictor table and the global color are 0, so every load is color-eligible in basic and aggressive mode and performs at once. Every round follows each op through the core ports and checks the outcome explicitly. The expected values come from the reference model, with and without the stores whose addresses were unknown. The core model also checks every writeback and retire as in the other tests. Every test ends with the read-back and the eviction sweep. Odd seeds select basic mode and even seeds aggressive mode, except in the two collision tests, which always run in aggressive mode.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``retire_rewrite_match``
     - 24 rounds in which the store writes the bytes the load already read with equal values. The load must write back before the store address is issued, read the L1 value, never be named for replay, cause no flush, and retire no earlier than the fourth cycle after the store's address writeback.
   * - ``retire_partial_mismatch``
     - 24 rounds in which the store and the load share exactly two bytes, one equal and one different, in six placements and both orders. The load must write back the L1 value before the store address, be named for replay no earlier than the second cycle after the store's address writeback, never be passed by ``ready_index``, and retire the program-order value after exactly one flush.
   * - ``retire_pair_same_byte``
     - 24 rounds with two stores whose addresses wait on the same miss, so they retire in one cycle, and which both write a byte of the load. The cases cover both orders of an equal and a different byte, both different, and pairs where the younger store writes only part of the older one's bytes. The load must replay exactly when its bytes differ from program order, that is when the younger store's result on a shared byte is a mismatch. The test fails unless every pair retired in one cycle.
   * - ``retire_store_then_load``
     - 30 rounds of a store followed by a load, in three kinds. A load that performed before the store address and read equal bytes must see ``ready_index`` pass it exactly four cycles after the store's address writeback. With a mismatch, the replay must be named within four cycles of the writeback and ``ready_index`` must never pass it. A load that issued after the store address was known (ordered) must retire in the store's cycle or the next.
   * - ``mdp_alias_collision``
     - a load and a store whose PCs give the same predictor index collide in aggressive mode, and the entry must hold the load's new color 1 rather than the store's 3. See below.
   * - ``mdp_collision_observed``
     - the same sequence with the store on an index of its own, which shows that the observing loads tell the colors apart
   * - ``replay_low_after_flush``
     - the rounds of ``retire_partial_mismatch``, failing when ``replay_valid`` is high in the cycle after the replay flush

Four cycles after a store's address writeback is the status latency that the interface allows when the store's data is present. The store is checked no earlier than the second cycle after the writeback, and the check shows at the status port no later than two cycles after that.

The collision tests first make one predictor entry (J) hold 3 with a collision between a store on J and a load on another index. A second collision then pairs a store and a load on one index (I). A load on J placed after that load is held by its color until the port monitor sets the global color to 3. The test requires that this load writes back at least 12 cycles after its issue, because the monitor needs 16 idle slots at two a cycle, and before the store address is issued. Once it has written back, a write of ``0x40`` to ``rdl_mdpmon`` turns the monitor off. After the replay, the stores on J that are dispatched again lower the global color to 2 and, after eight younger loads, to 0. The addresses of these stores wait for the replayed load, whose partial overlap with the committed store keeps it waiting for the store's upgrade (the L2 model grants every line in S in these two tests), so the entry is observed before that load retires and trains it. Each index lies in a predictor word that no other op of the test reads, so that dispatch reads never delay the collision's two writes. The test checks the following:

* A load on I, dispatched and issued in the same cycle as a load on J, performs before the older store address while the load on J waits for it. The global color is then below 3, and the entry on I is no higher than the global color, so it does not hold the store's 3.
* A load on I that follows the last lowering store waits for the store address, so the entry is above 0 and the collision did write the load's color.

The store's write of a collision is made before the load's, and an update waits while its word is read, so a read that falls between the two writes returns the store's 3. The observing load on I is therefore dispatched at least three cycles after the replay.

Store check ahead of retire tests
---------------------------------

These tests in ``tests_check.cpp`` follow the ops of each round through the core ports, as the retire check tests do, and run in a predicted mode so that a load performs before an older store address is known. Odd seeds select basic mode and even seeds aggressive mode, and ``check_issue_offsets`` runs both. A load that is named for replay after it wrote back the program-order value fails the test as a spurious replay.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``check_issue_offsets``
     - a store and a younger load to the same bytes, dispatched together, with the store data issued in the next cycle and the load address issued from 3 cycles before to 3 cycles after the store address, in four shapes and in both predicted modes. The offsets must be met exactly, and the load must retire the program-order value after at most one replay.
   * - ``check_store_load_store``
     - S1, L and S2 to one doubleword, where S1's address waits on a miss, L performs at once and S2 (younger than L) has its address and data early, so both stores are checked together. L must replay exactly when S1 changes a byte that L read, whatever S2 writes, and must never replay because of S2.
   * - ``check_older_load``
     - a load that performed while an older miss is outstanding, then a younger store (or two) to its bytes whose address is issued at least 8 cycles before the miss retires. No replay and no flush is allowed.
   * - ``check_flush``
     - a store whose address is issued 10 cycles after dispatch, a load of its doubleword that performed before it and a narrower load, all held unretired by an older miss. A flush is forced from 1 to 12 cycles after the store address, once from the load and once from the store, so that one falls in the cycle of the store's check. Every retired value is checked, and at least half of the flushes must fall in their chosen cycle (a replay may come first).
   * - ``check_retire_next``
     - a store checked long before its retire, because an older miss holds it, and a load that performed before the store address. When the bytes are equal the load must retire in the store's retire cycle or the next. When one byte differs the load must be replayed once.
   * - ``check_random``
     - random loads and stores over two hot lines and four far lines in a predicted mode, with slow retire and branch-style flushes, so that stores are checked while older loads are unretired. A stale writeback must have been replayed at least once.

Atomic and fence tests
----------------------

These tests in ``tests_atomic.cpp`` send LR, SC, AMOs, FENCE and SFENCE.VMA through the core ports. The expected values of atomics come from the reference model when the core commits them, and the fence rules are checked by the core model (see Core model). Where a test depends on the predictor mode, the seed modulo 3 selects conservative, basic or aggressive mode. 

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``atomic_model``
     - the reference model alone, without the design: 21 AMO vectors worked out by hand (every function, both sizes, words in both halves of a doubleword, operand bits above bit 31), the SC rules after LR, another address of the line, another line, a Get in the reserved set, an upgrade and a PutM of the reserved line, and the fault causes of atomics
   * - ``atomic_amo_ops``
     - each of the nine AMO functions as a word and a doubleword, on three pairs of old value and operand at the sign and carry edges, with word operands that carry other bits above bit 31 and words in both halves of a doubleword. Each AMO is followed by a load of its bytes and of its doubleword, and aq and rl take every combination.
   * - ``atomic_lr_sc``
     - in four rounds, an SC without LR, an LR and SC pair, an SC to another line followed by an SC to the reserved address, an SC after 16 loads to other lines of the reserved line's set (the line was written first, so its eviction leaves with PutM), LR.aq and SC.rl around a store and a load, a store to the reserved line between LR and SC, an SC to another address of the reserved line, and a second LR that moves the reservation. The test counts the SC successes and failures of every step.
   * - ``atomic_then_load``
     - in 16 rounds, amoadd.w followed at once by loads of the same word, its doubleword, a byte and a halfword inside it, amoadd.d followed by its upper word, a younger store and a load, a successful SC followed by loads of its bytes and its doubleword, and a failed SC followed by loads of its bytes.
   * - ``atomic_in_flight``
     - 60 rounds of an AMO, LR or LR and SC with older loads and stores still in flight (the last one a store to the atomic's bytes) and six younger loads and stores to the same and nearby bytes, one of them waiting on the atomic's value, with random operand delays and late store data.
   * - ``atomic_fence``
     - 42 rounds of a store and a load, then a FENCE with one of seven set pairs (FENCE.TSO among them) or an SFENCE.VMA with each combination of ``rs1`` and ``rs2``, then loads and a store to the same bytes.
   * - ``atomic_misaligned``
     - LR, SC and AMOs of both sizes at every misalignment of a word and at three of a doubleword, and at an address with bit 40 set, between aligned atomics. Each must trap with its cause and ``tval``.
   * - ``atomic_random``
     - 3,000 random ops over five lines, two of them in one set, with 12 % atomics (most SCs take the address of the last LR), 3 % fences, rare misaligned accesses, branch-style flushes and wrong-path bursts.
   * - ``barrier_pair``
     - 40 rounds of a store and a load, then a FENCE (RW,RW, W,R, TSO or R,R) or an SFENCE.VMA dispatched in one pair with a younger load, then a store and a load. The younger addresses are issued in the first cycle the interface allows, so they meet the barrier in the cycle after it took its entry. The core model checks that nothing the barrier orders writes back before it, and the test requires that half the rounds reach the pair. Seeds 501 to 503 (``dv/tests/top_tests_timing.txt``) run the conservative, basic and aggressive modes.

Design review cases
-------------------

The cases of :doc:`design_review` listed below have directed tests. To run one unit case alone, name it on the command line, for example ``make test-unit-dc DC_UNIT_CASES=drain_victim_data`` or ``make test-unit-mshr MSHR_UNIT_RUNS=victim_hold:91``.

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
     - a store stream into a line whose drain starts, also with drains of older entries still in the drain pipeline
     - ``top.coalesce_drain``, ``sb.coalesce_start``, ``sb.back_to_back``
   * - 3
     - loads to the same and overlapping bytes right behind an AMO, a successful SC and a failed SC
     - ``top.atomic_then_load``, ``top.atomic_in_flight``
   * - 11
     - a store's retire check shown at the status port in time for the load after it
     - ``top.retire_store_then_load``, ``top.check_retire_next``
   * - 13
     - a victim query in the TAG, DATA or WB cycle of a drain to the only allowed way or to the PLRU way
     - ``dc.drain_victim_tag``, ``dc.drain_victim_data``, ``dc.drain_victim_wb``
   * - 14
     - a miss to a line whose PutM is held by request backpressure
     - ``mshr.victim_hold``
   * - 18
     - GetM after a silent eviction from S, and GetM from S
     - ``top.getm_after_silent_evict``
   * - 22
     - a snoop held by a fill pin, then by the LR that the fill served, and an LR spinning against one snoop
     - ``dc.snoop_pin_lr``, ``dc.snoop_resv``
   * - 23
     - a snoop arriving while a drain is between TAG and its write, a drain offered while a snoop waits, and a snoop offered at each cycle around two back-to-back drains
     - ``dc.snoop_drain``, ``dc.snoop_drain_pair``
   * - 28
     - drain starts on lines held in E or M beside loads, misses and evictions, with the head's way kept from a victim choice that would take it
     - ``dc.drain_pipeline``, ``top.drain_head_snoop``, ``top.drain_head_victim``, ``top.drain_contested_random``
   * - 29
     - way drops aimed at SQ entries and the commit port, at stores in TAG, DATA and WB, at buffer entries, coalescing stores and the head's lookup
     - ``sq.way_drop``, ``agu.way_drop``, ``sb.way_drop``, ``sb.lookup_merge``, ``formal-sq``, ``formal-sb``, ``top.drain_way_behind``, ``top.drain_way_coalesce``, ``top.drain_way_lookup``
   * - 30
     - split stores across a line, which must carry no way
     - ``agu.random``, ``agu.way_drop``, ``top.drain_split_store_resident``, ``top.drain_split_store_random``, ``top.drain_way_lookup``
   * - 31
     - entries starting in consecutive cycles, and bank-disjoint hits with one store in three
     - ``sb.back_to_back``, ``dc.drain_pipeline``, ``top.ops_per_cycle_mixed``, ``top.drain_ops_per_cycle_new_line``
   * - 24
     - a snoop against a dirty victim after its read, before and after its PutM, and before its read
     - ``mshr.snoop_victim``, ``mshr.snoop_cancel``, ``dc.snoop_victim``
   * - 25
     - SnpInv of the S copy of an upgrade in flight, in the request cycle and after the GetM was offered
     - ``mshr.snoop_upgrade_same_cycle``, ``mshr.snoop_upgrade_offered``, ``dc.snoop_states``
   * - 26
     - a snoop and a victim query meeting a freshly filled way
     - ``dc.snoop_pin``
   * - 27
     - SnpShared of an M line, then SnpShared and SnpInv of its S copy
     - ``dc.snoop_states``

Translation, PMP and misaligned access tests
--------------------------------------------

These tests build their own address spaces. The page tables are written into the memory behind the L2 before the reset, from a pool of 4 KB frames at physical ``0x0100_0000``, and the walker model on the walker port walks them in the committed image of the reference model. It takes a request only when ready is high, which is drawn at random (60 % by default), answers each walk after 2 to 24 cycles, reads every PTE as a supervisor load under PMP, and reports the page and access faults of the interface. It fails a test on a request that is withdrawn or changed while not taken, on a second request before the response to the first, and on any request while the context does not translate. The PMP registers are modelled behind the CSR port as the interface specifies them, and every CSR response is checked against that model. Supervisor and user mode need a PMP entry, so each test first makes entry 15 grant everything. The tests in this section that fail on the current design are listed with their reasons in ``dv/tests/known_failures_xlate.txt``.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - What it checks
   * - ``xlate_model``
     - the reference translation and PMP against cases worked out by hand, without the design: every page size including the 512 GB Sv48 leaf, a table pointer beyond 2\ :sup:`40`, each permission, A and D rule, SUM, MXR, non-canonical addresses, leaves above 2\ :sup:`40`, misaligned superpages, split accesses faulting in either part, misaligned atomics, and PMP write legalization, locking, TOR and NAPOT regions and the machine-mode rules
   * - ``rand_sv39``, ``rand_sv48``
     - three address spaces that map the same virtual pages to their own frames with their own flags, plus global pages. Each space has 42 pages of 4 KB, five of 2 MB and two of 1 GB (and one of 512 GB under Sv48), more than the DTLB holds. Pages are drawn with random R, W, X and U bits, some with A or D clear, some mapped twice (synonyms) and some with a leaf beyond the physical address width. Ten phases of 400 random ops each switch ASID, privilege, SUM and MXR between phases, with ops to unmapped and non-canonical addresses, branch-style flushes and wrong-path ops. The test must see walks ending at every level, 100 walks, load and store page faults, access faults from wide leaves, a load under MXR, a supervisor access to a user page, two address spaces and a held walk request.
   * - ``pmp_random``
     - three rounds of 16 random PMP entries (OFF, TOR and NAPOT over 128 KB at the 8-byte granule, a quarter locked), written through the CSR port. Locked entries are written again and all unlocked entries cleared and set once more, and every register is read back. Then 400 ops each in machine, supervisor and user mode without translation, half of them at region edges. A reset ends each round, because locks hold until reset.
   * - ``misalign_random``
     - 3,000 loads and stores of 2, 4 and 8 bytes across doublewords and lines of a 2 MB page and across 4 KB pages, some of which fault (unmapped, read-only, leaf beyond 2\ :sup:`40`, locked PMP entry), with branch-style flushes. A third of the loads lie inside one of the last two stores generated before them, across the same boundary when that store crosses one, because two random accesses at one boundary seldom cover each other. It must see 100 page crossings, 100 line crossings, 20 faults in the second part and 20 loads served by in-flight stores.
   * - ``misalign_in_page``
     - 3,000 ops in a 2 MB page and in 4 KB pages: split loads that stay inside their page, among aligned loads and stores of every size, with branch-style flushes and no faults. A third of the loads that are not split read inside one of the two stores last generated before them. It must see 500 split loads, 50 of them across a line, and 20 loads served by in-flight stores. This is the part of ``misalign_random`` that does not need split stores or page crossings.
   * - ``misalign_part_fault``
     - 28 rounds of a load or store across a page whose second part faults (page fault, permission fault, PA width and PMP), after an SFENCE.VMA emptied the DTLB and the first part's page and line were made to hit. Walks take 60 to 80 cycles, so the first part has performed long before. The fault must carry the second part's address and arrive no earlier than 60 cycles after issue. In every load round the first part must hit, which the test sees as no Get on the cluster port and no walk of the first part's page during the round.
   * - ``misalign_first_part_fault``
     - as ``misalign_part_fault``, with the first part on the faulting page and the second part in the open page after it, where it hits and performs first. The fault must carry the access address, and the second part must hit in every load round.
   * - ``misalign_store_check``
     - 16 rounds in basic (odd seeds) or aggressive mode, each after an SFENCE.VMA and with PCs of its own: a split load from the last line of the 2 MB page into the first 4 KB page, whose first part hits while its second part waits for a 150-cycle walk, behind an older 2-byte store to the first part whose address waits on a miss. A store that rewrites equal bytes must not replay the load. A round whose store changes the bytes reaches its case when the load writes back the old bytes, which shows that it read its first part before the store was known, and such a load must replay. Half of the changing rounds must reach the case.
   * - ``misalign_store_check_second``
     - as ``misalign_store_check``, with the store to the second part while the first part waits for the walk of the 2 MB page. The older miss lies in a 4 KB page that stays in the DTLB, so that it does not wait for the same walk.
   * - ``misalign_evict_first``
     - eight rounds, each after an SFENCE.VMA, of a split load whose first part hits in the last line of a 2 MB page and whose second part waits for a 200-cycle walk, behind an older load that misses, while 16 younger loads fill the first part's set. The younger loads evict each other and replay as well, so the test counts the split load's own writebacks, and a second one shows its replay. A Get for the first line during the round shows its eviction, because the split load reads that line again either way. At least one round must evict the line, and at least one must replay the split load.
   * - ``misalign_evict_second``
     - eight rounds of a split load across two lines of the 2 MB page, both in the cache, so that it performs whole and writes back after five cycles. An older hit has its address issued 400 cycles after dispatch, so the split load is not the oldest when it performs, and 16 younger loads fill the set of the second line. A load of the second line after the round shows by its Get whether the line was evicted. Half of the rounds must evict it, and the split load must replay in every round that does.
   * - ``page_cross_youngest_first``
     - design review row 5: twelve rounds of three page-crossing loads or three page-crossing stores whose addresses issue youngest first (the oldest waits on a miss, the middle one on a hit). Ten rounds, five of them of loads, must keep that order, and every round must finish. An op that has written back holds a side-table entry of its queue until it retires, so no more than two of the three may have written back and not retired at any cycle. The test takes both cycles of each op from its retire.
   * - ``misalign_color_random``
     - about 750 groups in basic (odd seeds) or aggressive mode, each of a load that misses, a store whose base waits for that load, up to two other ops and a split load across one doubleword of the store, with the store in its first or second part at random. The boundaries are doublewords and lines of the 2 MB page, the 2 MB page into the first 4 KB page, and a run of adjacent 4 KB pages. A split load that issues by color writes back the old bytes of the part that holds the store, and the retire check must replay it before it retires. The test sorts the stale writebacks of split loads by the part whose bytes differ, and must see 20 of each.
   * - ``cluster_split_inv_first``
     - on the four-core cluster bench, 40 rounds of message passing with a FENCE W,W at the writer and a FENCE R,R at the reader, where the data is read by the first part of a split load across two lines. The reader's flag load has its address issued 100 to 160 cycles after dispatch, and the second part waits for the data of a store of the reader between the fence and the split load, issued 220 cycles after dispatch. The data line is in the reader's cache, so the first part hits, and the writer's store invalidates it while the second part waits. The flag load retires before that data arrives, so the split load is the oldest load when its second part performs, and it may not be exempt from the mark, because it was not the oldest when its first part read. Each part counts as a load of its own after the fence, and the outcome of every round is checked against the RVWMO outcomes of that shape from the litmus enumerator. Half of the rounds must read the new flag with the invalidation in that window, seen at the reader's ports.
   * - ``cluster_split_inv_second``
     - as ``cluster_split_inv_first``, with the data in the second part of the split load and no older store at the reader, so that the split load hits in both lines and writes back the old data before the writer's store invalidates the second line.
   * - ``split_hit_latency``
     - split loads that hit in both halves, one at a time. Across a doubleword and across a line, inside one page, each must write back exactly five cycles after issue (``MEASURE split_hit_latency_dword_cycles`` and ``_line_cycles``, target 5). The page-crossing latency is printed only.
   * - ``xlate_errors``
     - one access for each kind of error, each alone after an SFENCE.VMA: non-canonical addresses, a store, an AMO and an SC without write permission or with D clear, a load with A clear, leaves beyond 2\ :sup:`40`, PMP denial, misaligned AMO and LR, split accesses whose part 1 is unmapped or read-only, and walker page and access faults. Loads from a page with D clear and an LR from a read-only page must not fault.
   * - ``sfence_remap``
     - design review row 4: twelve rounds of a store that rewrites a PTE through a mapping of the table pool, SFENCE.VMA in each operand form that covers the page, then loads and a store to the remapped page with their operands issued at once. Every value must come from the new frame, and every round must walk the page again.
   * - ``sfence_forms``
     - each of nine operand forms against a global and a non-global page in the DTLB. With three pages in use no entry is replaced, so a page must walk again exactly when the form removes its entry.
   * - ``sfence_walk_in_flight``
     - a wrong-path load starts a 150-cycle walk that reads the old PTE, then a store rewrites the PTE and SFENCE.VMA commits while that walk is in flight. Each round dispatches that one wrong-path load ahead of its program and no other, and first loads the table page again, because the SFENCE.VMA of the round before removed it and a PTE store that misses would wait behind the wrong-path walk. The next loads must see the new frame. Two of eight rounds must have the walk in flight at the commit, which the test takes from the walker model in the cycle the core commits the SFENCE.VMA.

Each kind of error that translation and misaligned accesses can raise is checked at the ports by ``xlate_errors``, and also by the tests below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Tests
   * - non-canonical VA
     - ``rand_sv39``, ``rand_sv48``
   * - permission or A/D fault
     - ``rand_sv39``, ``rand_sv48``
   * - PMP or PA-width fault
     - ``pmp_random``, ``misalign_part_fault``, ``rand_sv39``, ``rand_sv48``
   * - misaligned atomic
     - ``xlate_model``, and the Bare-mode atomic tests
   * - split access, part 1 faults
     - ``misalign_part_fault``, ``misalign_random``
   * - walker page fault
     - every test above with unmapped pages
   * - walker access fault
     - ``xlate_model``

Store buffer drain tests
------------------------

These tests, in ``tests_drain.cpp`` and the list ``dv/tests/top_tests_drain.txt``, exercise the store buffer drains that run beside the address pipes (design review rows 28 to 31). The single-core tests check every load against the reference model and end with the read-back and the eviction sweep, which shows that every committed store reached memory exactly once and in program order. The cluster tests run on the cluster bench, whose checker follows every store by its id and fails on a second writable copy of a line, and they end with an eviction of their sets and the check of the final memory image.

Most of them sweep an event over the cycles after the retire of a store S to a line L, because the drain start cannot be seen at the ports. A snoop is placed in its cycle by queueing its request at the L2 model before S retires and holding the snoop channel low until the chosen offset. SnpShared comes from a load of L on core 1, SnpInv from a store of the L2's phantom requester to another doubleword of L. Each test prints the offsets at which the snoops were shown, and whether the answer (the data of the SnpAckData, or the value core 1 read) held S or not.

An eviction of L is aimed at its way. L and seven other lines are filled one after the other into an empty set, and after S the seven others are loaded again in the same order, so that the tree PLRU points at L's way whatever ways the fills took. A load to a ninth line of the set then misses. The test steps S's data, and so its retire, from 28 cycles to 1 cycle after dispatch, in two passes with the miss issued 22 and 24 cycles after dispatch (one pass for a split store, which takes two sets a round), and prints the offsets from S's retire at which the Get of the miss left and whether L was evicted (its PutM). Two control rounds first run the same sequence with a load of L in place of S, and one of them must evict L, which shows that the misses aim at L's way. On the current design the earliest Get of such a miss leaves 6 or 7 cycles after S's retire, so the sweep cannot place a victim choice before that.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``drain_ops_per_cycle_new_line``
     - row 31: ``ops_per_cycle_mixed`` with its stores made one-word stores, each to another of 24 lines held in M. 10,000 bank-disjoint hits, one op in three a store. It prints ``MEASURE drain_ops_per_cycle_new_line`` and fails below 1.9 memory ops per cycle.
   * - ``drain_head_snoop``
     - row 28: S alone in the store buffer, so it becomes the head at once. SnpShared and SnpInv of L are shown at every offset from 0 to 15 cycles after S's retire, with L in M and in E. Every offset must be hit for each kind, and the answers must include both outcomes, without and with S in the line.
   * - ``drain_head_victim``
     - row 28: S alone in the store buffer and a miss in L's set aimed at L's way, 56 rounds after the two control rounds. The misses must leave at 12 offsets up to 20 cycles after the retire and once later.
   * - ``drain_way_behind``
     - row 29: S moves from the SQ into an entry behind a head that waits 60 cycles for the grant of its own line. SnpShared and SnpInv at every offset from 0 to 15 (at least half must find S not yet written), and the eviction sweep of ``drain_head_victim``.
   * - ``drain_way_coalesce``
     - row 29: as ``drain_way_behind``, with S coalescing into an entry opened by an earlier store to L.
   * - ``drain_way_lookup``
     - rows 29 and 30: S is an 8-byte store at offset 60 of L, so its parts lie in L and the next line, both in M, and its entries take a lookup at the head. The snoop sweep (both outcomes needed) and the eviction sweep act on L. In the eviction sweep S's data comes 35 to 8 cycles after dispatch, 7 cycles later than in the other tests. S retires no earlier than 7 cycles after dispatch, so shorter delays would repeat one round, and the later retire lets the misses leave from the retire on, before and during the head's lookup.
   * - ``drain_split_store_resident``
     - row 30: 32 rounds of line-crossing and page-crossing stores of 2, 4 and 8 bytes, with both lines held in E or M and a different number of other lines placed in each set first, so that the parts tend to sit in different ways. Loads of the part's doubleword, the next line and the split address follow at once, and loads of all 16 doublewords after 40 cycles. At least 12 rounds of each kind must have no Get, so both lines were resident.
   * - ``drain_split_store_random``
     - row 30: 3,000 random loads and stores of 2, 4 and 8 bytes around four page ends and four line ends inside pages, and over ten lines of one set, with branch-style flushes. It needs 200 line-crossing stores, 80 of them across a page, and 20 dirty evictions.
   * - ``drain_contested_random``
     - rows 28 to 30: four cores, 1,200 ops each, two thirds stores, over four adjacent lines shared by all cores (some stores across two of them) and nine lines of one set. It needs 300 snoops, 100 with data and 200 stores across two lines.
   * - ``drain_coalesce_offsets``
     - a second store to the line of a first store retires at every offset from 0 to 16 cycles after it, overlapping it, in another doubleword, or followed by a third store. Loads of the line follow at once and after the drain.
   * - ``drain_flush_mid_drain``
     - two committed stores, then a branch-style flush of a younger store and younger loads 1 to 16 cycles after the second store's retire. Every offset must be hit.
   * - ``drain_reset_mid_drain``
     - a reset of 1 to 4 cycles, 1 to 16 cycles after four hit stores retire, with a miss and younger ops in flight, and in every other round behind a missing store at the head of the buffer. A CSR read and a snoop are offered from the first cycle after reset and a program is dispatched as soon as ready rises, then the lines are loaded from what the L2 holds. It has the cover of ``reset_mid_traffic``, including the first dispatch, and needs every offset.
   * - ``drain_reset_walk_in_flight``
     - six resets in Sv39 traffic over 48 pages, with walks of 40 to 90 cycles. Each reset waits for a walk, a Get (a GetM every other time) and ops in flight, and a SnpShared is taken 3 cycles before it. After reset the PMP and the context are written during the predictor sweep, and the first dispatch (in the first cycle with ready high) goes to the page of the walk that the reset cut off, which must be walked again. It needs a walk at every reset and an open snoop at one.

Each check of these tests other than the rate check was seen to fire with a fault planted in a scratch copy of the harness, in runs with the list seeds, and every run below failed with the reason given. The rate check of ``drain_ops_per_cycle_new_line`` was seen to fail on a design whose drains take a pipe slot.

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - Fault planted
     - Tests
     - Failed with
   * - the reference model drops the bytes of a store that lie in its second line
     - ``drain_split_store_resident``, ``drain_split_store_random``
     - a load writeback that differs from the reference
   * - the reference model drops the second byte of every 2-byte store
     - ``drain_coalesce_offsets``, ``drain_flush_mid_drain``
     - a load writeback that differs from the reference
   * - the reference model is not reloaded from the L2 memory at reset, so it keeps the stores the reset discards
     - ``drain_reset_mid_drain``, ``drain_reset_walk_in_flight``
     - a wrong load value, an unexpected fault
   * - the walk count of the page is taken too high before the access after reset
     - ``drain_reset_walk_in_flight``
     - the page used after reset without a new walk
   * - the L2 model drops the data of SnpAckData
     - ``drain_head_snoop``, ``drain_way_behind``, ``drain_way_coalesce``, ``drain_way_lookup``, ``drain_contested_random``
     - the L2 model's check of later snoop data against memory
   * - the L2 model grants a GetS without snooping the owner
     - ``drain_head_snoop``, ``drain_contested_random``
     - a grant while another core may still write the line
   * - the L2 model drops the data of PutM
     - ``drain_head_victim``
     - a halfword that went back to its initial value after a store
   * - the snoop is released one cycle late
     - ``drain_head_snoop``, ``drain_way_behind``, ``drain_way_coalesce``, ``drain_way_lookup``
     - never reached: a snoop at every offset from 0 to 15
   * - the seven other lines are touched in reverse order
     - ``drain_head_victim``
     - never reached: a control miss that evicts L
   * - the counted bound is 20 cycles instead of 1,500
     - ``starve_oldest_mixed``, ``starve_cluster_mixed``
     - the counted wait past the bound

Kernels
-------

``rdl_tb kernel`` runs a trace from :doc:`kernels` through the LSU. The L2 memory is loaded from the ``mem`` records, every load writeback is checked against both the reference model and the trace value, every load is compared with the trace value again when it retires, and the run ends with the read-back and the eviction sweep. A run fails unless every instruction of the trace retired and every load was compared with the trace at its retire, in each of the three modes and under translation.

For kernels the core model is the four-wide core that the LSU serves. It reads the ``insn`` records of the trace, so every committed instruction takes its place in the core, not only the memory ops. The model follows these rules, without random stalls:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Step
     - Rule
   * - Dispatch
     - In program order, four instructions a cycle, at most two of them memory ops. A memory op also needs dispatch ready, and an instruction that cannot dispatch holds back every younger one.
   * - Window
     - 128 instructions from dispatch to retire. An entry that retires in a cycle can take a dispatch in the same cycle.
   * - Issue
     - From the cycle after dispatch, once the source registers are ready. Any number of instructions other than memory ops can issue in a cycle. Memory ops issue their address and store data through the LSU's two address slots and one data slot, oldest first.
   * - Latency
     - 1 cycle for integer ALU ops, jumps, branches and system instructions, 3 for multiplies and 20 for divides. A value that a load, LR, SC or AMO writes can be used from the cycle after its writeback.
   * - Retire
     - In program order, four instructions a cycle, at most two of them memory ops through the LSU's retire port. An instruction other than a memory op retires from the cycle its result is ready, and a memory op under the rules of the retire port.
   * - Flush
     - A replay flushes the named load and every younger instruction, and dispatch starts again at the load in the same cycle.

The other top-level tests keep the core model of memory ops alone, which issues them in random dataflow order with the stalls and flushes described above.

``core_model_rules`` (in ``dv/tests/top_tests_coremodel.txt``) runs the five sequences of ``dv/tests/cases/core_model/`` on the four-wide core model alone. A stand-in for the LSU holds dispatch ready high, writes every op back four cycles after its address and reports every dispatched load as ready to retire. The header of each file works out its cycle count from the rules above, and the test fails when the model takes another count.

The test was run against copies of the core model with one rule changed at a time: a divide latency of 19, a multiply latency of 4, an ALU latency of 2, a width of 3, a window of 127 or of 129 entries, and one memory op a cycle. It failed on every copy.

.. list-table::
   :header-rows: 1
   :widths: 18 62 20

   * - Case
     - Sequence and the rules it depends on
     - Cycles
   * - ``width``
     - 40 independent ALU ops: dispatch and retire width, ALU latency
     - 12
   * - ``latency``
     - a chain of two multiplies, a divide, an ALU op and a branch
     - 30
   * - ``window``
     - a chain of 200 ALU ops and then seven dependent divides, which dispatch one cycle later for each window entry fewer
     - 216
   * - ``mem_dispatch``
     - six loads behind a divide, then two divides: memory ops per dispatch cycle
     - 44
   * - ``mem_retire``
     - five loads whose oldest waits for a divide: memory ops per retire cycle and the load-to-use rule
     - 29

A trace may hold LR, SC, AMOs and fences. The operand of an AMO is taken from its ``# amo`` comment, and an SC fails where the trace has ``# sc_fail``. The value an LR or AMO writes back is compared with the trace as well as with the reference model, and an SC must have the outcome that Spike gave, because the trace cannot follow another path. ``make test-kernel-atomics`` builds ``hash_update`` with ``HASH_USE_AMO=1`` in ``build/amo`` and runs it in the three modes as ``kernel_hash_update_amo``. ``make test-kernels-xlate`` runs every trace again under Sv39 and under Sv48 on remapped pages, as described in :doc:`kernels`.

Stall counters
~~~~~~~~~~~~~~

The core model counts where the cycles of a run go, from what it sees at the core and cluster ports and from its own state. Every cycle is counted in exactly one class. A cycle in which the core drives a flush is ``flush``, and a cycle that used both retire slots, or in a kernel run retired four instructions, is ``bandwidth``, whatever the next op waits for. Any other cycle takes the oldest op that is still unretired after that cycle's retire, and goes to the first row of the table below whose rule applies. In a kernel run the oldest instruction can be one other than a memory op, and that cycle is ``execute``. The classes therefore add up to the cycle count, and every kernel run and ``stall_accounting`` fail when they do not, when ``unexplained`` is not zero, or when a slot histogram does not add up.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Class
     - Rule
   * - ``flush``
     - no op is in flight and a flush came after the last dispatch, or the oldest op is a wrong-path op, has written back an exception, or is the first op dispatched after a flush and has not yet written back. Also a load or commit whose only wait is the status port in the cycle after a flush, where the port is ignored.
   * - ``empty``
     - no op is in flight and no flush came after the last dispatch
   * - ``commit``
     - a committed atomic, FENCE or SFENCE.VMA that has not written back
   * - ``operand``
     - the address of the oldest op, or the data of a store whose address has written back (of an atomic or SFENCE.VMA in any case), is not issued, because the instruction that produces it has no result yet. The producer is older and has retired by the time the op is the oldest, so this class stays zero. The ``operand_waits`` counter below shows the operand waits of younger ops.
   * - ``not_issued``
     - the same operand is not issued, although its producer has written back or there is none. In kernel runs this is the cycle of dispatch.
   * - ``issue``
     - that operand is issued in this cycle. The operand slots have no ready signal, so an operand is taken in the cycle it is issued, and waiting for an address to be accepted comes down to this one cycle.
   * - ``store``
     - a store whose address was issued and has not written back
   * - ``load_miss``
     - a load that has not written back while a GetS or GetM for its line is open on the cluster port, from the cycle of the Get transfer to that of the GrantAck transfer
   * - ``load_wait``
     - a load that has not written back, with no Get open for its line: the four-cycle pipe, bank conflicts and waits for a store or a free MSHR. A writeback counts from the cycle after it is seen, as for retire.
   * - ``ready_stale``
     - a load that has written back, is not below ``ready_index`` and wrote back a value that differs from program order, so it must replay
   * - ``ready_check``
     - a load that has written back and is not below ``ready_index``, at most 4 cycles after the last cycle in which an older store held both its address writeback and its data. This is the interface's bound for a store's check to show.
   * - ``ready_other``
     - a load, or an atomic or fence before its commit, that has written back or has its operands and is not below ``ready_index``, outside the rows above
   * - ``bandwidth``
     - both retire slots were used in this cycle
   * - ``retire_hold``
     - the oldest op meets every retire rule, and the core model held retire in this cycle (a random stall, never in kernel runs)
   * - ``unexplained``
     - the oldest op meets every retire rule, a retire slot was free and retire was not held. It must stay zero.
   * - ``execute``
     - in a kernel run, the oldest instruction is not a memory op and its result is not ready, because it waits for a source or for its latency

In a stream that retires two ops in every cycle, every cycle is ``bandwidth``. The classes ``load_wait`` and ``ready_other`` include the normal latency of the pipe and of the status port, because a hit writes back four cycles after its issue, and ``ready_index`` passes it in a later cycle.

More counters are kept beside the classes. They are not part of the sum.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Counter
     - Rule
   * - ``wanted``
     - cycles in which the core model has a program op to dispatch, in a kernel run a memory op among the next four instructions
   * - ``lq_full``, ``sq_full``
     - of those, cycles with dispatch ready low while the core model's own count of LQ or SQ entries in flight leaves fewer than two free
   * - ``lq_near_full``, ``sq_near_full``
     - cycles with dispatch ready low while that count leaves fewer than six free. A dispatch and a retire each reach the queues through the port registers, so the LSU's own count can trail the core model's by two dispatches.
   * - ``other``
     - cycles with dispatch ready low although both counts leave six or more free. Retired stores keep their SQ entry until they move to the store buffer, and the predictor's deferred reads and clear sweep hold ready low too. The ports do not show which of these it is.
   * - ``addr_N``, ``data_1``, ``wb_N``, ``retire_N``
     - cycles with N address slots, the data slot, N writeback slots or N retire slots in use
   * - ``replays``
     - flushes for ``replay_valid``, split into ``stale`` (the load wrote back a value that differs from program order), ``matched`` (it wrote back the right value, so the replay came from a mark or from a check that set a bit) and ``unwritten`` (named before its writeback)
   * - ``refetched_ops``
     - ops dispatched again after a flush
   * - ``early_loads``
     - load writebacks while an older store had not yet written back its address, which are the loads that the predictor let go ahead.
   * - ``operand_waits``, ``data_waits``
     - summed over the cycles, the ops in flight whose address or data waits for its producer, and the stores in flight that have written back their address and have no data yet
   * - ``insns``, ``ipc``
     - in a kernel run, the instructions of the trace and the instructions retired per cycle
   * - ``window_full``, ``mem_ready_low``, ``mem_pair``
     - cycles in which the four-wide core stopped dispatch because the window was full, at a memory op while dispatch ready was low, or at a third memory op
   * - ``retire_0`` to ``retire_4`` (``_core`` line)
     - cycles with 0 to 4 instructions retired

Each kernel run prints six lines, with the kernel and mode in the name (``kernel_spill_loop_basic``, for example)::

    MEASURE <name>_retire_stalls cycles <n> empty <n> flush <n> ... unexplained 0
    MEASURE <name>_dispatch_stalls wanted <n> lq_full <n> sq_full <n> lq_near_full <n> sq_near_full <n> other <n>
    MEASURE <name>_slots addr_0 <n> addr_1 <n> addr_2 <n> data_1 <n> wb_0 <n> ... retire_2 <n>
    MEASURE <name>_replays replays <n> stale <n> matched <n> unwritten <n> refetched_ops <n> early_loads <n>
    MEASURE <name>_waits operand_waits <n> data_waits <n>
    MEASURE <name>_core insns <n> ipc <x> window_full <n> mem_ready_low <n> mem_pair <n> retire_0 <n> ... retire_4 <n>

These lines carry no target. ``stall_accounting`` runs 4,000 random ops with flushes, wrong-path bursts, late data, misses and random retire stalls in the mode given by the seed, and it fails unless every class but ``empty``, ``operand``, ``commit``, ``ready_stale``, ``ready_check`` and ``unexplained`` occurs, unless ``operand_waits`` and ``data_waits`` are not zero, and unless the retire slots used match the ops retired.

Cluster tests
-------------

The cluster tests run one, two or four ``rdl_top`` instances in the same ``rdl_tb`` binary, each driven by its own core model, on one L2 model. They are listed in ``dv/tests/top_tests_cluster.txt`` and, for atomics and fences, in ``dv/tests/top_tests_atomv.txt``, and run with the other top-level tests under ``make test-top``. You can run one by hand::

    build/dv/obj/rdl_tb cluster_litmus_mp --seed 341

Each core model issues its program as in the single-core tests, in random dataflow order, with dispatch and issue stalls, flushes and replays. Its own value checks are turned off, because the stores of other cores decide what a load returns, and the cluster checker takes their place. A test fails on any error of the core models, the L2 model or the checker, on an assertion in any instance, on a watchdog of 5,000 cycles (20,000 under heavy backpressure) in which no core makes progress and no cluster transfer takes place, and on a cycle limit.

Store ids
~~~~~~~~~

Memory starts at zero in a cluster test. Every store is naturally aligned and two, four or eight bytes long, and it writes one 16-bit store id into each of its halfwords, so the value of a halfword names the store that wrote it. Loads are naturally aligned and two, four or eight bytes long. The checker therefore works on halfwords. Wrong-path stores get ids too, and since they never retire, a load or a line that shows one is an error. A test can use at most 65,535 stores.

Checks
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - Load values
     - Every halfword of a retired load is zero or the id of a retired store that writes that halfword. A load that read another core's store must have written back after that store retired.
   * - Single access
     - Two halfwords of one load never come from two different stores that both write both halfwords.
   * - Coherence order
     - For each halfword the checker collects edges between stores: the stores of each core and the stores its loads read, in program order (which covers CoRR, CoWR, CoRW and CoWW), then the order in which memory takes new values from PutM and SnpAckData, and at the end every store before the value memory ends with. The edges must allow one total order of the stores. This is checked every 2,000 cycles and at the end, and a cycle is reported with the core and cycle behind each of its edges.
   * - Memory side
     - A store id reaches memory only after its store retired, and a halfword never returns to zero. A store that reaches memory twice or out of program order makes a cycle in the coherence order.
   * - Writable copies
     - A core may write a line from the last beat of a GrantE, GrantM or GrantM_CLEAN until it answers a snoop to the line, sends PutM for it or sends a Get for it. No grant reaches a core while another core may write the line. A PutM is accepted only from a core that may write the line or has given the line away in a SnpAckData since its grant.
   * - Requests
     - A core sends no Get for a line while its previous Get for that line has no grant. A Get may leave after the grant and before the L2 has taken the GrantAck, as the interface allows.
   * - Snoop responses
     - Each snoop is answered in the order the snoops were accepted, with ``txn_id`` zero, starting with beat 0. In the directed tests, whose snoop response channel is always ready, a snoop must be answered within 106 cycles (the 100 cycles the interface allows at the head of the snoop buffer, plus the unheld latency of 6) of becoming the oldest unanswered snoop of its core.

Every test ends by loading 16 other lines into each set it used, on every core, so that every dirty line leaves with PutM. The tree PLRU is updated only by load hits, and several of these misses can choose their victims from the same PLRU bits, so one round can leave a dirty way unchosen. The sweep is therefore repeated with new lines, up to four rounds in all, while the L2 directory lists a core as the owner of a test line in those sets. A clean line that left without a Put stays listed as well, so the count only decides whether to sweep again. The checker then takes the final memory image.

The same-address load-load rule and the per-address coherence order are the whole of RVWMO for loads and stores without fences, dependencies or atomics on non-overlapping locations, because every preserved program order rule that then applies relates two accesses to the same address. The litmus model below covers fences and atomics as well.

L2 model in the cluster
~~~~~~~~~~~~~~~~~~~~~~~

With several cores the L2 model sends SnpShared to the owner of a line for a GetS and SnpInv to every other holder for a GetM, and grants only after every snoop is answered. Memory takes SnpAckData data only from the core that owned the line when it was snooped. The data of a SnpAckData from a listed sharer must equal memory. A PutM from a core that the directory no longer lists as the owner is stale, and it is acknowledged and its data dropped. Two settings are added for the cluster tests: ``snoop_stall_prob`` holds a snoop back before it is first shown, and ``grants_before_put_acks`` draws every PutAck delay from 40 to 200 cycles, so that grants overtake PutAcks.

The single-core snoop tests use a phantom requester, which has no port. It asks for a line as GetM, so every holder is snooped, writes one doubleword into memory when the line is its own and keeps no copy. The checker counts its stores as those of a core of their own.

Litmus tests
~~~~~~~~~~~~

A litmus test runs one shape many times on random timing. In each iteration the threads are placed on random cores, each variable is a doubleword on one of a few lines (in a quarter of the iterations all variables share one line). In two thirds of the iterations each core starts after a random delay of up to 63 cycles, so that the threads race. In the other third the threads start 250 cycles apart in a random order, which is longer than a thread with two misses takes, so that they run one after another. When every thread has retired and the cluster has been quiet for 24 cycles, one core reads every variable for its final value, and the other cores read some of them, which leaves copies in S for the next iteration. The final read relies on every committed store having drained in those 24 quiet cycles, which holds because with the pipes and the snoop channel idle no drain start is held, and a head lookup wins pipe 0 within 8 cycles. The outcome (the store each load read and the last store of each variable) must be one that RVWMO allows for the shape.

The allowed outcomes come from an independent model in ``cluster_litmus.cpp``. It enumerates every SC result, every read-from choice and every coherence order of a shape and keeps the executions for which program order on one address with read-from, coherence order and from-read is acyclic (coherence), preserved program order with external read-from, coherence order and from-read is acyclic (main model), and no store lies between an atomic's write and the store its read took (atomicity). Its preserved program order has rules 1 to 8 of RVWMO: same-address writes and reads, an AMO or SC read by a later load of its thread, the FENCE rule, acquire, release, release before acquire, and a paired LR and SC. The syntactic dependency rules are left out, because the shapes carry no dependencies. ``cluster_self_check`` checks the model against known results, with and without fences and atomics.

.. list-table::
   :header-rows: 1
   :widths: 14 86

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

An AMO in a shape is an ``amoswap.d`` that writes a store id of its own, so it reads one store and is one store. An SC pairs with the latest LR of its thread to the same variable. The design may let an SC fail for reasons the shape cannot see, such as an eviction, so the model accepts either result of every SC, and the outcome records each SC result beside the stores that were read.

``cluster_litmus_fences`` runs MP with ``fence w,w`` and ``fence r,r``, SB with ``fence rw,rw``, LB with ``fence r,w``, IRIW with ``fence r,r`` in both readers, WRC with ``fence rw,rw`` and ``fence r,r``, and 2+2W with ``fence w,w``, 60 iterations each. Each of them forbids the relaxed outcome of its shape. ``cluster_litmus_mix`` runs 20 random shapes of two to four threads with one to three operations each over two variables, 30 iterations each. Every test prints how often each outcome was seen.

The same model also runs each shape as a sequentially consistent machine. It enumerates every interleaving of the threads' operations, with either result of an SC whose LR still holds its reservation, and every order of whole threads one after another, with every such SC succeeding. These give the interleaved and the serial outcomes of the shape. An outcome that RVWMO allows and no interleaving gives is relaxed. Every litmus test prints, for each shape, how many of the serial and interleaved outcomes it saw and in how many iterations the outcome was relaxed, and it requires the following:

* the named shapes (200 or 150 iterations) must show every serial outcome,
* each shape of ``cluster_litmus_fences`` (60 iterations) and of the random mixes (30 iterations) must show two serial outcomes, or one when it has only one,
* SB must show its relaxed outcome.

The interface keeps loads in order by the invalidation marks and lets stores leave only after retire and in program order, so store buffering is the one relaxation a core can show. SB is the only named shape whose relaxed outcome needs nothing else, and the other shapes print their relaxed count without a requirement.

The release and acquire shapes are listed below. Each of them forbids the flag-without-data outcome of MP, or for SB the outcome in which both atomics succeed and both loads read the initial value.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Shape
     - Threads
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

``cluster_litmus_fence_mix`` adds a fence with random non-empty R and W sets before about a third of the operations of a random shape, and ``cluster_litmus_atomic_mix`` also turns about half of the operations into an ``amoswap`` or an LR and SC pair with random ``aq`` and ``rl`` bits. Both run 20 shapes of 30 iterations.

Atomics in the cluster
~~~~~~~~~~~~~~~~~~~~~~

The core model commits LR, SC, AMOs and fences as in the single-core tests, but in the cluster it checks only that an SC writes back 0 or 1 and a fence 0. The cluster checker takes the place of the reference model for atomics:

* An ``amoswap`` is a load of the store it read followed by a store of its own id. Its write must come right after the store it read in the coherence order of each halfword, so the checker joins the two into one node before it looks for a cycle, and two atomics that read the same store are an error.
* An LR is a load and records, for each halfword, the store it read. A successful SC joins its write to that store and to the stores of its own core in between, so a store of another core that falls between them makes a cycle.
* The store id of an SC or AMO is registered when the core commits it, because its line can leave the core before its writeback. The value of a failed SC must never be read or reach memory.
* Lines that hold counts or lock flags rather than store ids can be excluded from the id checks by a test. Their SC results are still checked.

The SC result is checked against the reservation rules of the interface from what the cluster ports of its core showed. The checker notes every SnpInv answer, PutM and Get of the core from the commit of an LR until its SC.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - SC result
     - Rule
   * - must fail
     - no LR since the last SC, an SC to another line than the LR, or a SnpInv answer or PutM of the reserved line after the LR wrote back and before the SC was committed
   * - may fail
     - between the commit of the LR and the writeback of the SC, a SnpInv answer or PutM of the reserved line, a Get of another line in its set (which may evict it), or a Get of the reserved line without ``holds_shared`` after the LR wrote back
   * - must succeed
     - any other case, because only an SC, a SnpInv and an eviction clear the reservation, and a flush leaves it

The test summary counts the SCs whose result the ports left open.

Lock and counter tests
~~~~~~~~~~~~~~~~~~~~~~

The lock tests run a spin lock whose control flow depends on the values the LSU returns. The testbench appends the next operations of a core to its program only when the result they depend on has retired, as a core would after resolving its branch:

1. ``lr.w.aq`` of the lock word, again while it reads non-zero,
2. ``sc.w`` of the core number plus one, back to step 1 on failure,
3. ``ld`` of the counter and of a data doubleword,
4. ``sd`` of a new store id to the data and of the counter plus one,
5. release with ``fence rw,w`` and ``sw`` of zero, or with ``amoswap.w.rl`` of zero, on alternate passes.

The expected results come from the lock's own rules. The n-th critical section in counter order must read n and the data id that section n-1 wrote, so no two sections overlapped and each saw the stores of the one before it. An ``amoswap.rl`` release must read the core's own lock value, an LR may read only zero or a core's lock value, and memory must end with the counter equal to the number of sections and the lock free. ``cluster_amoadd_counter`` runs 24 ``amoadd.w`` of 1 and 24 ``amoadd.d`` of the core number plus one on every core, with a load of the word after every other pair. Every old value of the word must be taken exactly once, from 0 to 95, a core's own AMOs and loads never see the word go back, and memory must end with 96 and with the sum of the doubleword operands.

Each core must finish within a bound that is worked out from the interface figures on the quiet L2 model (1 to 4 cycles per message, no backpressure) and the core model without random stalls. You can find the figures in ``cluster_atomics.cpp``.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Figure
     - Cycles
     - Derivation
   * - one line move
     - 121
     - request, snoop and grant of at most 4 cycles each (12), unheld snoop answer (6) plus a fill on the line port (2), drain hold (3), fill pin (16) and LR hold (64) once each, two grant beats (2), and 16 cycles of testbench allowance for the fill, its GrantAck and the replay
   * - one committed op
     - 40
     - testbench allowance for dispatch, operand issue, commit and writeback of an atomic or fence on a line the core holds
   * - one lock pass
     - 1,087
     - seven line moves (the lock for the LR and for the release, the counter and data lines for the loads and for the stores, and one more lock move lost to a spinning LR) and six committed ops (the LR, the SC, the release fence or AMO, and three more LRs or SCs that spin or fail)
   * - one ``amoadd``
     - 161
     - one line move and one committed op
   * - release seen by a spinning LR
     - 330
     - two line moves (the storing core takes the line back, then the spinning LR), two committed ops and 8 cycles of drain slot wait
   * - SC stall
     - 160
     - the longest data delay of a stalled SC (see below)

The L2 model serves each line in order, and no core can keep a line past the holds above, so some core completes a pass in every lock pass time. An LR/SC lock is not fair, and a core may lose the lock to the others again and again, but it still finishes once every pass of every core is done. The per-core bound of ``cluster_lock_lrsc`` is therefore the number of passes of all cores times one lock pass and one SC stall, and that of ``cluster_amoadd_counter`` the number of AMOs of all cores times one ``amoadd``, plus one line move for each load. Each test prints its slowest core as ``MEASURE <test>_core_cycles_max``.

A lock is only tested when the cores contend for it. In a quarter of the passes the SC gets its data 100 to 159 cycles after its dispatch, which is longer than the LR hold of 64 cycles, so another core can take the lock line between the LR and the SC. Every lock test must see at least one failed SC and one held snoop. A snoop counts as held when its answer shows more than 8 cycles (the unheld latency of 6 and the 2 cycles that a fill, eviction or upgrade on the line port can add) after it became the oldest snoop of its core, and no GrantAck was shown on the snoop response channel in between.

Reservation tests
~~~~~~~~~~~~~~~~~

``cluster_lr_spin_release`` checks that a store releases a lock to a core that spins on LR. Core 1 takes the lock with a store, core 0 spins with ``lr.w``, and after one to six spins core 1 stores zero. Core 0 must read zero no later than 330 cycles after core 1 retired the store, and never before. Each spinning LR renews the reservation, so this is the case in which an LR hold could keep the releasing core's snoop waiting indefinitely.

``cluster_sc_after_flush_snoop`` tests the case of an SC that follows a reservation lost to a snoop during a flush. No single-core test reaches it, because the single-core bench has no snoop source. Core 0 runs ``lr.d``, two loads to other sets, ``sc.d`` to the reserved address and a load of it. A phantom store to the reserved doubleword is sent when the LR retires, and a flush is placed from 1 cycle before the snoop reaches the port to 16 cycles after it, in eight steps. Three variants run eight rounds each:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Variant
     - Expected result
   * - SC flushed, data 150 cycles after dispatch
     - The flush discards the SC, and it is committed again after the snoop was answered, which the LR hold (64 cycles) and the fill pin (16 cycles) allow at most 106 cycles after the snoop becomes the oldest. The SC must fail and the load must read the phantom's store.
   * - SC kept, data 70 cycles after dispatch
     - The flush discards the load behind the SC. The SC may meet the snoop while the LR hold keeps it waiting, so either result is allowed, and the cluster checker judges it from the ports.
   * - flush without a snoop
     - The flush leaves the reservation, so the SC must succeed and the load must read the SC's value.

Reset of one core
~~~~~~~~~~~~~~~~~

``cluster_reset_one_core`` resets one core (the seed modulo 4 selects it) six times while the other three run. The other cores load and store doublewords of four shared lines and, twice as often, of fourteen lines of their own, and get more ops until the last reset is over. Only doubleword accesses are used, because a partly covered load waits for the in-order drain, and retire is in order, so such waits would stop a core for hundreds of cycles. Between two resets the reset core runs one round:

1. four stores to a line of its own, and a ``fence rw,rw``,
2. loads of sixteen other lines of that set, which evict the line with PutM,
3. 300 loads of the shared lines and of 24 lines in two sets that no core writes, which keep missing.

The reset comes in step 3, no earlier than 20 to 169 retired loads into it (drawn per round), once the line of step 1 has left the cache (the L2 no longer lists the core as its owner and no PutM of the core is open) and the core has ops in flight. The interface allows a reset of one core only for lines that it has not written since they were last written back, and the reset core then holds no dirty line. In alternate rounds the reset waits for a snoop to the reset core or for a Get of it to be in flight, unless the round is within 80 ops of its end. The reset lasts 1 to 4 cycles, with random values on every input of the core. The L2 model treats the core as the L2 Model section above describes, and the cluster checker forgets its open port transactions and its reservation, while its program order goes on.

The test checks that no valid or ready output of the core is high during the reset and in the first cycle after it, and that dispatch ready rises no earlier than the 66th cycle after reset. The next round is ready before reset ends. The cluster checker checks every load and the coherence order of every core, and the test ends with the eviction of every line and the check of memory. The test must reach the following:

* ops in flight at every reset,
* a Get of the reset core without its grant at one reset, and a snoop to it at another,
* the first dispatch after every reset in the first cycle with dispatch ready high,
* other cores retiring ops between every reset and that first dispatch.

Tests
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``cluster_self_check``
     - the litmus model against known outcomes of MP, SB (both also with fences), LB, IRIW, CoRR, CoWR, CoWW and 2+2W, the serial and interleaved outcomes of MP, SB and LB, every serial outcome of a named shape an interleaved one and every interleaved one allowed by RVWMO, every fence shape allowing fewer outcomes than its plain shape, MP with ``amoswap.rl`` and ``lr.aq``, SB with ``sc.aqrl``, two AMOs to one address and an LR/SC pair with another thread's store, and faults planted in the checker: two stores read in the wrong order, a store read before it retired, a value never stored, a torn load, a lost store, a store that reaches memory twice, two AMOs that read the same store, an SC that succeeds without an LR, an SC that fails with its reservation intact, an SC that succeeds after a SnpInv took its line, another core's store between an LR and its successful SC, two writable grants and a second Get for one line. Two scripted cores then run the L2 model with the checker: a PutM that loses its line to a snoop must be stale, a phantom store must reach memory after the owner's SnpAckData, neither may raise an error, a reset of an owner that has not answered its SnpInv must let the GetM behind it go on with the L2's copy, a reset between the two beats of a SnpAckData must leave memory as it was, and a PutM from a core that was never granted the line must be caught.
   * - ``cluster_private``
     - four cores on lines of their own, 1,500 ops each with flushes, evictions in one set and L2 backpressure. No snoop is needed. It also runs from a random initial state, and on seeds 1006 and 1031 (``cluster_private_2`` and ``cluster_private_3``), in which the first sweep round leaves a dirty line in the cache that a later round evicts.
   * - ``cluster_read_shared``
     - four cores loading six shared lines that the L2 always grants in S, so no snoop is needed
   * - ``cluster_random_shared``
     - four cores, 1,500 ops each over four shared lines and ten lines of one set, with flushes and wrong-path bursts. It must see 100 snoops.
   * - ``cluster_random_backpressure``
     - the same with ready low 70 % of the time on request and snoop response, snoops and responses held back, and grants ahead of PutAcks
   * - ``cluster_litmus_*``
     - each shape of the table, 200 iterations, the fence shapes and the random shapes
   * - ``cluster_inv_mshr_load``
     - A store upgrades a line held in S while an older miss keeps a performed load to the line unretired. The upgrade is held at the port until the load has written back, and a phantom store then takes the line, so the SnpInv meets the MSHR in flight and the performed load. The load must replay, retire the phantom's value, and the upgrade must be answered with data. 12 rounds, half of which must reach the case.
   * - ``cluster_snoop_drain``
     - 40 streams of committed stores into one line, with a phantom store to the line at a random offset of 0 to 23 cycles after the first store retires
   * - ``cluster_snoop_victim``
     - a dirty line evicted by ten others of its set, snooped while its PutM is held by backpressure, between its two beats, and after it was sent with the PutAck pending. The victim entry must answer with SnpAckData and the PutM must then be stale.
   * - ``cluster_snoop_fill_pin``
     - a phantom store to a line in the cycle its grant is taken, so the snoop meets the fill pin. It may be answered at most 16 cycles later than a snoop of the same line long after its fill.
   * - ``cluster_shared_then_store``
     - two cores: core 0 stores, core 1 loads (SnpShared of the M line), core 0 stores again (an upgrade from S) and both load, 20 rounds
   * - ``cluster_snoop_latency``
     - 32 snoops of lines filled long before, in M, E or S, with nothing else running. Each answer must show exactly 6 cycles after the snoop's transfer, as the interface states, and an M line must answer with data. It prints ``MEASURE cluster_snoop_latency_max`` and ``_mean``.
   * - ``cluster_livelock``
     - four cores, each storing to its own doubleword of one line and loading the others, 300 ops each. No core may go 3,000 cycles without retiring, and the longest gap is printed as ``MEASURE cluster_livelock_longest_gap``. At least one snoop must be held (by a drain or a fill pin).
   * - ``cluster_lock_lrsc``
     - four cores, six passes each through the LR/SC lock with both kinds of release, within the per-core bound of 24 lock passes and SC stalls
   * - ``cluster_lock_lrsc_2``
     - the same on two cores with ten passes each
   * - ``cluster_lock_amo_release``
     - four cores, six passes each, every release an ``amoswap.w.rl``
   * - ``cluster_lock_busy``
     - four cores, eight passes each, on the busy L2 of the litmus tests with random core stalls and branch-style flushes. The bound does not apply, and the results must be exact.
   * - ``cluster_reset_one_core``
     - six resets of one core while the other three run, see Reset of one core. It also runs from a random initial state.
   * - ``cluster_amoadd_counter``
     - four cores, 24 ``amoadd.w`` and 24 ``amoadd.d`` each, exact final counts and every old value taken once. It also runs from a random initial state.
   * - ``cluster_lr_spin_release``
     - 12 rounds of a release store seen by a core spinning on LR within 330 cycles
   * - ``cluster_sc_after_flush_snoop``
     - 24 rounds of an SC after an LR whose line is snooped away around a flush, with the results given above
   * - ``cluster_litmus_mp_fences``, ``cluster_litmus_sb_fences``
     - MP with ``fence w,w`` and ``fence r,r``, and SB with ``fence rw,rw`` on each core, 200 iterations each
   * - ``cluster_litmus_mp_swap_rl``, ``_mp_sc_rl``, ``_mp_sc_aqrl``, ``_sb_sc_aqrl``, ``_sb_swap_aqrl``
     - the release and acquire shapes, 150 iterations each
   * - ``cluster_litmus_fence_mix``, ``cluster_litmus_atomic_mix``
     - random shapes with fences, and with fences and atomics. The atomic mix runs with two seeds.

What is not covered
-------------------

The single-core tests attach one LSU, and the coherence of several LSUs is tested by the cluster tests above. The translation tests run against the walker model. The basic and aggressive predictor modes are run, and the retire check tests and the kernels replay loads through the status port. Line and branch coverage are measured in the same runs, as described below.

The drain start cannot be seen at the ports, so ``coalesce_drain`` infers that a stream was split from how long it took to retire, and the exact start offsets are checked by ``sb.coalesce_start``. The L2 model draws the delays of grants and PutAcks from one range, so in ``dirty_victims_grants_first`` a PutAck is held back only when its delay happens to be long. The counts in the test summary show how often that occurred.

Line and branch coverage
------------------------

Coverage is measured in the runs that ``make test`` makes anyway. The top-level harness and every unit testbench are built with Verilator's line and branch counters (``--coverage-line``) at their usual optimization, and every run of ``test-top``, of the kernel targets (``test-kernels``, ``test-kernels-xlate`` and ``test-kernel-atomics``) and of the ``test-unit-*`` targets writes its own data file into ``$(BUILD)/coverage/data`` through ``dv/coverage/run_one.sh``. When all test targets have finished, ``make test`` runs ``make coverage-report``, which merges the data, applies the exclusions, prints the figures of each folder under ``rtl/``, counts the cover points of the test plan (see below) and ends with::

    TEST coverage.exclusions PASS <rows> rows
    TEST coverage.lines PASS <percent> target 90
    TEST coverage.branches PASS <percent> target 90
    TEST coverage.cover_points PASS <count> points hit

The target is 90 % of the lines and 90 % of the branches of the RTL. The percentages are truncated to one decimal, so 89.96 % is printed as 89.9 and fails. Both lines are always printed. A figure below the target fails its line, and when there is no data, the merge fails or a data line cannot be parsed, both lines fail with the reason. A run that was stopped before it wrote its data (a time-out or a crash) adds nothing to the figures, and the report names it. ``coverage.exclusions`` fails when an exclusion no longer matches the source.

You can also measure coverage without the proofs and mutants, or print the report again from the data of the last run::

    make coverage            # test-top, the kernel targets and test-unit-*, then the report
    make coverage-report     # report only, from $(BUILD)/coverage/data

``COVERAGE=0`` builds every testbench without counters. The mutant runner uses it, because a mutant run needs no coverage. Switching the counters on or off rebuilds every testbench, since each binary depends on ``$(BUILD)/coverage/vflags``. The counters make a test up to a fifth slower and more than double the processor time of the harness build.

The report writes every file's figures to its log (``$(BUILD)/logs/coverage-report.log`` in ``make test``), and each run of missed lines and each missed branch, largest first, to ``$(BUILD)/coverage/holes.txt``. The same figures for the top-level runs alone go to ``$(BUILD)/coverage/top_report.txt`` and ``top_holes.txt``, and their totals are printed with the report.

What is counted
~~~~~~~~~~~~~~~

Verilator places a line point on every procedural block, statement run and case item, and a branch point on each side of every ``if`` and ``?:`` inside a procedural block. The figures count those points only. The following RTL lines carry no point, so no test can hit or miss them:

* continuous assignments (``assign``) and the port connections of instances,
* declarations, parameters, types and generate statements (the procedural blocks inside a generate count),
* every line of ``rtl/pkg/rdl_pkg.sv``, functions included, because Verilator 5.052 places points in package functions but never writes them out,
* the terms of an expression, so a condition of several terms is one branch and a ``?:`` inside a continuous assignment is none,
* the memory models in ``rtl/models`` and the checkers in ``rtl/assert``, which the report leaves out.

About three in ten of the RTL lines that are neither blank nor comments carry a point. Toggle coverage is not collected. The count of a point is summed over its instances and over all runs, so a line is hit when a block or branch that contains it has run at least once in any instance, and a branch is hit when its side has been taken at least once. A case statement that Verilator turns into a lookup table can keep its points at zero, which shows as a hole that no test can close.

Cover points
~~~~~~~~~~~~

A cover point is an event that a top-level test must reach for its stimulus to have done its job. The test counts the event from the ports or from its models and prints the count in its log. ``dv/coverage/cover_points.tsv`` gives for each point the test line that counts it and the pattern of the log line that holds the count, and ``dv/coverage/cover_points.py`` reads the logs of the last ``test-top`` run in ``$(BUILD)/dv/logs``. The report prints one line per point::

    COVER <point> <count> (<test>)

A point with a count of zero fails ``coverage.cover_points``. So does a point whose test was not in that run, whose log is older than the run or holds no count line, and a point that is listed in the table below but not in ``cover_points.tsv``, or the other way round. Most tests also fail on their own when their event is missing (``never reached``), often with a higher threshold, so a point that is not hit normally fails its test as well.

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

The self-checks of the models (``self_check``, ``l2_model``, ``atomic_model``, ``xlate_model`` and ``cluster_self_check``) have no event in the design. The directed tests build their case and check its outcome, so their cases are given in the test tables above and not repeated here.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` removes the points that start on a range of lines. Each row names the file, the range, a piece of text that must appear on the first line of the range and a one-line reason. Code may be excluded only when no test can reach it, for example logic of a feature that the top level ties off. A missing test is never a reason. A row whose text has moved away from its first line, or which removes no point, fails the report, so the list must follow edits of the RTL. The report prints every row with the number of points it removed, and how many of them were hit.

The list is empty, so every hole that the runs of ``make test`` leave counts against the figures.

Formal proof of the MSHRs
-------------------------

``dv/formal/mshr/`` proves four rules of ``rdl_mshr`` with SymbiYosys by k-induction (depth 5), on the unit's own RTL. From the repository root::

    make -f dv/formal/mshr/formal.mk formal-mshr

The top Makefile includes the fragment, so ``make test`` runs it too. The work folder is ``$(BUILD)/formal_mshr``. A loaded machine can make the wall clock many times the processor time, so each task is stopped only after 3,600 s of wall clock (``MSHR_FORMAL_TIMEOUT``), or when a solver has used 600 s of processor time (``MSHR_FORMAL_CPU``). ``TEST formal.mshr PASS`` is printed only when the proof closes by induction and every cover is reached. A failed assertion, an undecided proof, a proof that did not use induction or a time-out prints ``TEST formal.mshr FAIL`` with the reason and the log.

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

``rdl_mshr_formal.sv`` instantiates the unit with every input free and keeps its own record of the environment from the ports. The cache is represented by one watched slot. The solver picks a set and a way, which stay fixed for the run, and the harness follows the tag and state held there through evictions, fills, upgrades and store drains. Its contents of one, two and three cycles earlier stand for the pipes' tag reads. Because the slot is arbitrary, every rule about it holds for every way of the cache. The solver also picks one dirty eviction of the slot, and the harness follows that line until the PutAck of its PutM. The third rule is checked on that line. Counters of Gets, grant beats and PutM beats in flight complete the record.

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

A cover run (depth 10) shows that the assumptions leave the interesting cases open. It reaches two allocations in one cycle, a merge, an upgrade taken by the cache and the second PutM beat of the followed line (9 cycles after reset). One more cover is kept out of ``formal-mshr`` because its run is long: a new miss for the followed line that waits in ``MSHR_GET`` while the dirty copy is still in its victim entry. It is reached 12 cycles after reset, in a run of depth 13, by::

    make -f dv/formal/mshr/formal.mk formal-mshr-cover-deep

Planted faults
~~~~~~~~~~~~~~

To see that the proof can fail, run ``make -f dv/formal/mshr/formal.mk formal-mshr-faults``. It writes a copy of the MSHR source file that holds the fault (``rdl_mshr.sv``, or ``rdl_mshr_victim.sv`` for ``victim_freed_at_put``) into ``$(BUILD)/formal_mshr/faults/<fault>`` and runs the proof on it. The faults and their files are listed in ``dv/formal/mshr/plant_fault.py``. A fault passes its test (``TEST formal.mshr_fault.<fault> PASS``) when the proof fails, either with a trace from reset in the five base-case cycles or in the induction step. The real RTL is never edited.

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

A shorter settle count (busy falling two cycles after the done pulse instead of three) was also tried, and the proof closes with it. The settled MSHR refuses requests for its line until it is free, and by then a tag read shows the fill. The third cycle only turns that refusal into a merge.

The uniqueness, line operation and PutAck rules are also concurrent assertions in ``rtl/assert/rdl_mshr_checker.sv`` (``a_line_unique``, ``a_one_line_operation`` and ``a_get_after_put_ack``). The answer rule is written there as ``a_merge_holds_line`` and ``a_new_entry_holds_line``. The ``VICTIM_READ`` part of the third rule is checked by the proof only, because a simulation checker does not know the tag before the response.

What the proof does not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proof covers safety only. It does not show that a miss is ever served, and it does not check data values. Requests are constrained against the watched slot only, so an upgrade may name any other way, which admits more traffic than real pipes send. Snoops are not built, and a single LSU is assumed.

Formal proof of the load and store queues
-----------------------------------------

``dv/formal/lq/`` and ``dv/formal/sq/`` prove ``rdl_lq`` and ``rdl_sq`` with SymbiYosys by k-induction (depth 6) at four entries. From the repository root::

    make -f dv/formal/lq/formal.mk formal-lq
    make -f dv/formal/sq/formal.mk formal-sq

The work folders are ``$(BUILD)/formal_lq`` and ``$(BUILD)/formal_sq``. Each LQ run is stopped after 1,200 s, and each SQ run after 2,400 s (``SQ_FORMAL_TIMEOUT``). As for the MSHRs, ``TEST formal.lq PASS`` and ``TEST formal.sq PASS`` are printed only when the proof closes by induction and every cover is reached.

Both proofs read the unit's own RTL with ``RDL_FORMAL_SMALL`` defined. That macro makes ``rdl_pkg`` set ``LQ_DEPTH`` and ``SQ_DEPTH`` to 4, the index widths to 2 and ``QUEUE_PTR_WIDTH`` to 3. No other build defines it, so the shipped queues keep 32 and 24 entries. Store data is reduced to two bits by an assumption in the SQ harness (every bit of ``top_sq_data_i.data`` above bit 1 is 0), not by a narrower type, so the data path keeps its full width and shifts. Addresses, sizes and all other fields are free, so the SQ proof includes stores that cross a doubleword or a page, the side table, the two-transfer commit and the walk busy input. A finished store carries the byte lanes of both its parts, as the AGU sends them. Every allocated SQ entry is a store, so atomics are left to the unit testbench. The LQ rules below involve no data, and the lanes of its results are free and unchecked.

Harnesses
~~~~~~~~~

Each harness keeps its own reference queue and compares the unit with it every cycle. Because four is a power of two, a pointer (wrap bit and index) is a 3-bit counter modulo two laps, so the reference computes ages, spans and the flush range with plain subtraction instead of the package's pointer helpers. Elaboration stops with an error if the harness is built at another depth. From the ports alone, the reference applies each cycle's retire, flush and allocation to a live bit per entry and records the dispatch info written by each allocation. The SQ reference also follows the address state, address, fault flag, data flag, two data bits, walk flag and second-part page (``second_ppn`` of the finished result) of every entry through parks, grants, results and store data. It works out the doubleword and lanes of both parts of a store itself, and it moves its head on the last commit handshake of each store. The harnesses read the entry registers by hierarchical name, and the SQ harness repeats the address state encoding of ``rdl_sq``, so both must follow a change to those names.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - LQ rule
     - What is proved
   * - Order and occupancy
     - ``head_q``, ``tail_q`` and ``lq_top_tail_o`` equal the reference, the occupancy is at most 4 and the free count is 4 less the occupancy. An entry is live exactly when it lies between head and tail and exactly when the reference has it live after the cycle's retire, flush and allocation, so nothing is lost or duplicated. A live entry holds the info of its own allocation.
   * - MDP index
     - The head copy of the register file holds the MDP index of every live entry, the pair read at the head returns the index of the head and of the entry after it when they are live, and each retiring load's training fields carry its own index. The bank words are flops at four entries, with the registered read and the bypass of the full-size build.
   * - Oldest-first select
     - Candidate 0 is valid exactly when some ``LQ_READY`` entry is eligible and names the oldest such entry, and candidate 1 names the next oldest. Each candidate carries that entry's pointer (with its wrap bit), info, address and fault flag.
   * - One entry per pipe slot
     - Each candidate's one-hot vector has at most one bit set, and the two vectors never share an entry. A granted candidate is ``LQ_IN_FLIGHT`` in the next cycle unless the flush or an allocation takes its entry.
   * - Conservative rule
     - With colors disabled, no candidate has a store with an unknown address older than its ``sq_boundary``. A store one full lap behind the boundary counts as older. The eligibility used by the select rule also includes the color rule.
   * - Retire status
     - ``ready_index`` lies between head and tail, and a replay names an ``LQ_PERFORMED`` entry with its right wrap bit.
   * - Side table
     - No take is dropped. Each valid entry belongs to an ``LQ_PERFORMED`` page-crossing load or to a split load with one part performed, the two entries have different owners, and every such load owns one. ``lq_agu_oldest_load_o`` names the oldest live load, LR or AMO, found by age. When both entries are in use, one of them belongs to that oldest entry, so the oldest page-crossing load is never shut out.
   * - Split load parts
     - The pipe may report one part of a split load performed alone (a part result), send the held first part's fields, and report the lone part's results, each on an entry in the right state. The harness keeps its own record of the entries with a part performed, set by a part result and cleared by a fault, a retire or a flush, and the queue's part bits equal it. Such an entry shows the retire check its performed bit, its part field and no mask for the part that has not performed, and its replay candidate names the other part.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - SQ rule
     - What is proved
   * - Order and occupancy
     - ``head_q``, ``retire_ptr_q`` and ``tail_q`` (and the ports that show them) equal the reference, the retire pointer lies between head and tail, the valid bits are exactly the span from head to tail and the free count is 4 less the occupancy. Every committed entry has a known address. A live entry holds its own info, address state, data flag, data and, once out of ``ADDR_PENDING``, its address and fault flag.
   * - Oldest unknown address
     - ``sq_lq_oldest_unknown_valid_o`` is high exactly when a live entry has an unknown address, and ``sq_lq_oldest_unknown_o`` is the pointer of the oldest such entry.
   * - Replay candidate
     - The issue candidate is the oldest parked entry that was parked from AG in the last cycle, or that neither waited for a walk while ``tlb_sq_walk_busy_i`` was high in the last cycle nor is refused by the side table, where an entry freed by the last cycle's commit still counts as taken. The registered mask of entries at or above the head index matches a compare with the head. It carries its pointer, info, address and fault flag. The walk flag of every entry matches the reference.
   * - Forwarding
     - The answer in DATA equals a reference computed in TAG from the youngest live store with a known address that is older than the boundary and has a part in the same doubleword with an overlapping byte. Both parts of a split store are matched, the second through the reference's own record of its page. ``hit`` is set only when that store covers every load byte and had its data, so a partly covering store never forwards. On a hit the lanes are its data shifted to its offset. Otherwise the wait kind and store pointer follow the table in :doc:`units/rdl_sq`.
   * - Store check
     - The staged stores, their pointers, doublewords, byte masks and MDP indexes, the check valid bits and the check pointer follow a reference of the staging rule. The stage copy of the register file holds the MDP index of every live entry. A split store is staged alone, its first part in slot 0 and its second part in slot 1, both with its pointer.
   * - Commit order
     - ``sq_sb_commit_valid_o`` is high exactly when the head is committed, has its data and is checked. The payload is the head's doubleword address, byte mask and shifted data, and a split store sends its first part and then its second, each with its own doubleword and byte mask. With the pointer rule, the head moves by one entry on the last handshake of each store, so committed stores leave in program order.
   * - Store way
     - An entry whose known way matches the drop report of a cycle, and that is neither allocated nor written by a result in that cycle, has no known way in the next cycle. The drop report and the ways of the results are free.
   * - Side table
     - No take is dropped. Every store with a known address that crosses a page holds exactly one entry, which holds the page of its second part, and every valid entry belongs to such a store, so an entry is freed when its store leaves or is flushed. When both entries are valid, one belongs to a store that is not younger than the retire pointer, so the oldest unretired store gets an entry once the committed ones have left.

The environment rules below are the only assumptions, besides a reset in the first cycle. The wake-up levels, colors, retire check inputs, forwarding lookups and commit ready are free.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Interface
     - Assumption
   * - Retire
     - No more entries retire than are live (SQ: than are uncommitted). A retiring load is complete and a retiring store has a known address.
   * - Flush
     - The flush index lies between the tail and the head after this cycle's retire (SQ: the retire pointer after this cycle's retire).
   * - Allocation
     - The allocated entries fit in the free entries counted from the head at the start of the cycle.
   * - Parks and results
     - A park names a live entry waiting for its address, and a result a live entry whose address is pending or in flight, each with the right wrap bit. An entry dropped by the flush in that cycle may be named too. The two pipes never name one entry in the same cycle. An LQ result is never both performed and an exception, and names a wait when it is neither.
   * - Grant and data
     - A grant is given only to a valid candidate. SQ store data names a live entry that has no data yet, and only its two low bits can be set.
   * - Side table
     - A finished page-crossing store takes the side table only while it has room: two free entries, or one when the store is the oldest unretired one, pipe 0 before pipe 1. The free entries are counted from the stores that hold one at the start of the cycle. The pipes decide a cycle earlier on ``sq_agu_cross_free_o``, which never counts more.
   * - Page-crossing loads
     - A performed load result whose address and size cross a page is given only when two side table entries are free at the start of the cycle, or one is and the load is the oldest live load, LR or AMO. Pipe 0 is counted first. The pipe applies this rule in DATA with the registered free count and oldest pointer of the LQ.

A cover run (depth 10) reaches, for the LQ, a full queue, a flush with two allocations and two retires in one cycle, two candidates wrapped past the last entry, a replay, loads held back and issued while a store address is unknown, and a full side table. For the SQ it reaches a full queue, a forwarding hit with nonzero lanes, a partial cover, a commit in a cycle with a flush and two allocations, a store exactly one lap behind a boundary equal to the tail, an oldest unknown address below the head index, a split store staged as a pair, the second transfer of a page-crossing store, a forwarding hit from a second part, a full side table, and parked stores held back by a walk and by the side table.

Planted faults
~~~~~~~~~~~~~~

``make -f dv/formal/lq/formal.mk formal-lq-faults`` and ``formal-sq-faults`` plant each fault of ``dv/formal/lq/faults.tsv`` and ``dv/formal/sq/faults.tsv`` (with ``dv/formal/plant_fault.py``) in a copy of the source in ``$(BUILD)/formal_lq/faults`` or ``$(BUILD)/formal_sq/faults`` and run the proof on it, as for the MSHRs. A fault passes its test when the proof fails on it. Every fault below gives a trace from reset within the six base-case cycles, except ``split_leaves_after_first`` and ``second_commit_first_lanes``, for which the induction no longer closes, because a split store needs more than six cycles from reset to reach its commit. The faults name lines of the RTL, so a fault whose text has changed fails as not planted. The seven SQ faults from ``side_table_keeps_flushed`` on, ``fwd_picks_oldest`` and ``fwd_lap_not_older`` were run on the harness with split stores. The other SQ faults were run only on a harness without split stores.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Fault
     - Change
   * - ``lq: stores_ignored``
     - every load counts as eligible
   * - ``lq: flush_spares_tail``
     - the flush also drops the entry at the tail index
   * - ``lq: grant_ignored``
     - a granted entry stays ``LQ_READY``
   * - ``lq: retire_slot0_only``
     - each retire slot counts slot 0
   * - ``lq: alloc_by_slot``
     - slot 1 allocates one past the tail even when slot 0 is idle
   * - ``lq: head_entry_younger``
     - the select treats the head entry as the youngest
   * - ``sq: fwd_picks_oldest``
     - forwarding picks the oldest overlapping store
   * - ``sq: fwd_lap_not_older``
     - a store one lap behind the boundary is not older
   * - ``sq: fwd_partial_covers``
     - a partly covering store forwards
   * - ``sq: commit_without_data``
     - the head commits before its data has arrived
   * - ``sq: unknown_picks_youngest``
     - the youngest unknown address is reported
   * - ``sq: flush_spares_tail``
     - the flush mask includes the tail index
   * - ``sq: side_table_keeps_flushed``
     - a side table entry is freed only when its store leaves
   * - ``sq: side_table_last_to_any``
     - a page-crossing store is offered with one free entry even when it is not the oldest unretired store
   * - ``sq: walk_wait_ignored``
     - a store waiting for a walk is offered while the walk is busy
   * - ``sq: split_leaves_after_first``
     - a split store leaves after its first transfer
   * - ``sq: second_commit_first_lanes``
     - the second transfer carries the byte mask of the first part
   * - ``sq: second_part_same_page``
     - the second part of a page-crossing store stays on the first page
   * - ``sq: split_not_paired``
     - a split store is checked with its first part only

Concurrent assertions
~~~~~~~~~~~~~~~~~~~~~

The rules are also written as concurrent assertions in the bound checkers, at the end of ``rtl/assert/rdl_lq_checker.sv`` and ``rtl/assert/rdl_sq_checker.sv``, and run in every simulation at full size. Rules that the checkers state elsewhere (occupancy, span, free count, candidate order, in-flight grant, oldest unknown entry and wrap, one-hot picks, committed entries known) are not repeated. The LQ assertions of this block are ``a_head_advance``, ``a_tail_advance``, ``a_alloc_info``, ``a_first_candidate_valid``, ``a_second_candidate_valid``, ``a_candidate_entry``, ``a_candidate_conservative``, ``a_first_candidate_oldest`` and ``a_second_candidate_oldest``. The SQ assertions are ``a_issue_parked``, ``a_issue_oldest``, ``a_fwd_overlap``, ``a_fwd_hit``, ``a_fwd_lanes``, ``a_fwd_wait_store``, ``a_commit_advance`` and ``a_commit_payload``, and for split stores ``a_commit_second_split``, ``a_cross_take_placed``, ``a_cross_owner_live`` and ``a_cross_owner_unique``. The side table, walk and pair rules of split stores are ``a_cross_owned``, ``a_cross_page``, ``a_cross_full_oldest``, ``a_issue_walk_held``, ``a_issue_side_held`` and ``a_stage_split_pair``. The checker keeps the ``second_ppn`` of each finished store for them. The forwarding and commit assertions cover both doublewords of a split store. They read entry fields and ports that the checkers have no port for by upward name (``rdl_lq.u_entries.entry_info_q``, ``rdl_sq.addr_q`` and others).

What the queue proofs do not cover
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proofs run at four entries only, so the index wrap of the 24-entry SQ (index 23 back to 0) and the 32-entry select are checked by simulation and the checker assertions alone. The LQ ready index is only shown to lie between head and tail, not to be the oldest entry that may not retire. The wait release rules, the retire check and predictor fields, the collision fields, the info read ports, the SQ colors and the lanes of the staged stores are not proved. The side table rule of the pipes is assumed, because the AGU is not part of the SQ proof, and the SQ proof leaves out SC, AMO, LR and SFENCE.VMA entries and the atomic check port. The proofs cover safety only, so they do not show that a load or store ever issues or commits.

Mutants
-------

``dv/mutants/mutants.tsv`` lists one-line faults of the RTL that the tests must catch. ``make test`` runs every row with ``dv/mutants/run.py``, which applies the fault to a copy of the tree in ``$(BUILD)/mutants/<id>``, builds the row's test target there and runs it. A row passes (``TEST mutant.<id> PASS``) only when a test that passes on the unchanged copy fails on the mutant by a check, an assertion or the cycle watchdog. A build error, a time-out or a row whose line is gone fails it. :doc:`flow` describes how the rows are drawn and how the runner schedules them.

Every row must be killed, except the five listed with their reasons in ``dv/tests/known_failures.txt``. Mutants m008 and m009 are equivalent by inspection, m057 and m062 are proved equivalent below, and m030 is proved equivalent inside the LSU, though not at the ports of ``rdl_mshr``. ``dv/mutants/run.py --rst`` prints the table below from ``mutants.tsv``. Its test column names the test that killed the row, where a run has recorded it with ``run.py --record``, and is ``-`` otherwise.

.. list-table::
   :header-rows: 1
   :widths: 8 34 8 22 28

   * - Row
     - Line
     - Class
     - Fault
     - Target and killing test
   * - m001
     - ``agu/rdl_agu_slot.sv:449``
     - control
     - ``and_or``
     - ``test-unit-agu``, ``agu.load_to_use``
   * - m003
     - ``agu/rdl_agu_wb.sv:82``
     - control
     - ``const_plus_one``
     - ``test-unit-agu``, ``agu.load_to_use``
   * - m004
     - ``mshr/rdl_mshr.sv:308``
     - control
     - ``and_or``
     - ``test-unit-mshr``, ``mshr.single.seed11``
   * - m006
     - ``mshr/rdl_mshr.sv:292``
     - control
     - ``negate_condition``
     - ``test-unit-mshr``, ``mshr.snoop_upgrade_same_cycle.seed3``
   * - m007
     - ``top/rdl_top_core.sv:252``
     - control
     - ``const_plus_one``
     - ``test-top``, ``top.bank_conflict``
   * - m008
     - ``mdp/rdl_mdp_read.sv:175``
     - control
     - ``const_plus_one``
     - ``test-unit-mdp``, -
   * - m009
     - ``agu/rdl_agu_slot.sv:419``
     - control
     - ``const_plus_one``
     - ``test-unit-agu``, -
   * - m010
     - ``agu/rdl_agu_slot.sv:563``
     - control
     - ``index_off_by_one``
     - ``test-unit-agu``, ``agu.split_load``
   * - m011
     - ``mdp/rdl_mdp.sv:58``
     - control
     - ``const_plus_one``
     - ``test-unit-mdp``, ``mdp.three_ports``
   * - m012
     - ``lq/rdl_lq_status.sv:81``
     - control
     - ``and_or``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m014
     - ``mshr/rdl_mshr.sv:436``
     - control
     - ``eq_ne``
     - ``test-unit-mshr``, ``mshr.snoop_upgrade_same_cycle.seed3``
   * - m015
     - ``agu/rdl_agu_outcome.sv:79``
     - control
     - ``const_plus_one``
     - ``test-unit-agu``, ``agu.flush``
   * - m016
     - ``sq/rdl_sq.sv:647``
     - data
     - ``index_off_by_one``
     - ``test-unit-sq``, ``sq.random_traffic.seed1``
   * - m017
     - ``dc/rdl_dc_victim.sv:60``
     - data
     - ``const_plus_one``
     - ``test-unit-dc``, ``dc.basic.seed1``
   * - m018
     - ``sb/rdl_sb.sv:270``
     - data
     - ``const_plus_one``
     - ``test-unit-sb``, ``sb.random_traffic.seed1``
   * - m019
     - ``sq/rdl_sq.sv:266``
     - data
     - ``const_plus_one``
     - ``test-unit-sq``, ``sq.random_traffic.seed1``
   * - m021
     - ``mshr/rdl_mshr.sv:248``
     - data
     - ``const_plus_one``
     - ``test-unit-mshr``, ``mshr.snoop_upgrade_same_cycle.seed3``
   * - m022
     - ``rchk/rdl_rchk_entry.sv:83``
     - data
     - ``const_plus_one``
     - ``test-unit-rchk``, ``rchk.random``
   * - m023
     - ``mshr/rdl_mshr_victim.sv:94``
     - data
     - ``index_off_by_one``
     - ``test-unit-mshr``, ``mshr.single.seed11``
   * - m024
     - ``lq/rdl_lq_entries.sv:176``
     - data
     - ``const_plus_one``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m025
     - ``lq/rdl_lq_issue.sv:119``
     - data
     - ``index_off_by_one``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m026
     - ``mdp/rdl_mdp_update.sv:94``
     - data
     - ``const_plus_one``
     - ``test-unit-mdp``, ``mdp.alias_collision``
   * - m027
     - ``sb/rdl_sb.sv:498``
     - data
     - ``const_plus_one``
     - ``test-unit-sb``, ``sb.random_traffic.seed1``
   * - m029
     - ``lq/rdl_lq_issue.sv:78``
     - data
     - ``eq_ne``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m030
     - ``mshr/rdl_mshr.sv:197``
     - data
     - ``const_plus_one``
     - ``test-unit-mshr``, -
   * - m031
     - ``sb/rdl_sb.sv:524``
     - control
     - ``negate_condition``
     - ``test-unit-sb``, ``sb.random_traffic.seed1``
   * - m032
     - ``mshr/rdl_mshr.sv:210``
     - control
     - ``eq_ne``
     - ``test-unit-mshr``, ``mshr.random_s1.seed81``
   * - m033
     - ``top/rdl_top_csr.sv:72``
     - data
     - ``const_plus_one``
     - ``test-top``, ``top.self_check``
   * - m035
     - ``sb/rdl_sb_amo.sv:60``
     - control
     - ``negate_condition``
     - ``test-unit-sb``, ``sb.amo_ops.seed1``
   * - m036
     - ``sb/rdl_sb_atomic.sv:92``
     - data
     - ``eq_ne``
     - ``test-unit-sb``, ``sb.fences.seed1``
   * - m037
     - ``sb/rdl_sb_atomic.sv:162``
     - data
     - ``index_off_by_one``
     - ``test-unit-sb``, ``sb.fences.seed1``
   * - m038
     - ``coh/rdl_coh.sv:123``
     - control
     - ``eq_ne``
     - ``test-unit-dc``, ``dc.snoop_resv.seed5``
   * - m039
     - ``coh/rdl_coh.sv:140``
     - control
     - ``negate_condition``
     - ``test-unit-dc``, ``dc.snoop_pin.seed5``
   * - m040
     - ``coh/rdl_coh.sv:178``
     - data
     - ``const_plus_one``
     - ``test-unit-dc``, ``dc.snoop_states.seed5``
   * - m041
     - ``coh/rdl_coh_resv.sv:53``
     - data
     - ``eq_ne``
     - ``test-unit-dc``, ``dc.snoop_resv.seed5``
   * - m042
     - ``tlb/rdl_tlb.sv:155``
     - control
     - ``negate_condition``
     - ``test-unit-tlb``, ``tlb.pmp``
   * - m043
     - ``tlb/rdl_tlb_perm.sv:38``
     - control
     - ``and_or``
     - ``test-unit-tlb``, ``tlb.perm``
   * - m044
     - ``tlb/rdl_tlb_entries.sv:119``
     - data
     - ``const_plus_one``
     - ``test-unit-tlb``, ``tlb.perm``
   * - m045
     - ``lq/rdl_lq_status.sv:78``
     - control
     - ``negate_condition``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m046
     - ``lq/rdl_lq_status.sv:147``
     - control
     - ``negate_condition``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m047
     - ``lq/rdl_lq_status.sv:174``
     - data
     - ``index_off_by_one``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m048
     - ``lq/rdl_lq_status.sv:168``
     - data
     - ``const_plus_one``
     - ``test-unit-lq``, ``lq.random.seed1``
   * - m049
     - ``sq/rdl_sq_stage.sv:229``
     - control
     - ``swap_neighbour``
     - ``test-unit-sq``, ``sq.random_traffic.seed1``
   * - m050
     - ``sq/rdl_sq_fwd.sv:148``
     - control
     - ``and_or``
     - ``test-unit-sq``, ``sq.random_traffic.seed1``
   * - m051
     - ``sq/rdl_sq_cross.sv:99``
     - data
     - ``const_plus_one``
     - ``test-unit-sq``, ``sq.random_traffic.seed1``
   * - m052
     - ``sq/rdl_sq_stage.sv:246``
     - data
     - ``index_off_by_one``
     - ``test-unit-sq``, ``sq.random_traffic.seed1``
   * - m054
     - ``agu/rdl_agu_addr.sv:128``
     - control
     - ``eq_ne``
     - ``test-unit-agu``, ``agu.load_to_use``
   * - m057
     - ``agu/rdl_agu_data.sv:315``
     - data
     - ``and_or``
     - ``test-unit-agu``, -
   * - m058
     - ``agu/rdl_agu_addr.sv:152``
     - control
     - ``negate_condition``
     - ``test-unit-agu``, ``agu.range_edges``
   * - m059
     - ``agu/rdl_agu_addr.sv:65``
     - data
     - ``const_plus_one``
     - ``test-unit-agu``, ``agu.priority``
   * - m060
     - ``lq/rdl_lq_entries.sv:349``
     - control
     - ``negate_condition``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m061
     - ``lq/rdl_lq_entries.sv:287``
     - control
     - ``index_off_by_one``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m062
     - ``lq/rdl_lq_entries.sv:368``
     - data
     - ``index_off_by_one``
     - ``test-unit-lq``, -
   * - m063
     - ``lq/rdl_lq_cross.sv:144``
     - control
     - ``const_plus_one``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m064
     - ``lq/rdl_lq_cross.sv:90``
     - data
     - ``index_off_by_one``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m065
     - ``common/rdl_rf_pair.sv:44``
     - data
     - ``const_plus_one``
     - ``test-unit-lq``, ``lq.full_queue.seed1``
   * - m066
     - ``rchk/rdl_rchk.sv:65``
     - control
     - ``const_plus_one``
     - ``test-unit-rchk``, ``rchk.random``
   * - m067
     - ``rchk/rdl_rchk.sv:219``
     - data
     - ``and_or``
     - ``test-unit-rchk``, ``rchk.random``
   * - m069
     - ``agu/rdl_agu_wb.sv:67``
     - data
     - ``index_off_by_one``
     - ``test-unit-agu``, ``agu.store_writeback``
   * - m070
     - ``sb/rdl_sb.sv:539``
     - control
     - ``and_or``
     - ``test-unit-sb``, ``sb.random_traffic.seed1``
   * - m071
     - ``sb/rdl_sb.sv:475``
     - data
     - ``index_off_by_one``
     - ``test-unit-sb``, ``sb.random_traffic.seed1``
   * - m072
     - ``dc/rdl_dc.sv:453``
     - control
     - ``and_or``
     - ``test-unit-dc``, ``dc.snoop_states.seed5``
   * - m073
     - ``sq/rdl_sq.sv:226``
     - control
     - ``negate_condition``
     - ``test-unit-sq``, ``sq.random_traffic.seed1``
   * - m074
     - ``sq/rdl_sq.sv:678``
     - data
     - ``index_off_by_one``
     - ``test-unit-sq``, ``sq.random_traffic.seed1``
   * - m075
     - ``dc/rdl_dc_drain.sv:65``
     - control
     - ``const_plus_one``
     - ``test-unit-dc``, ``dc.drain_pipeline.seed1``
   * - m076
     - ``dc/rdl_dc_drain.sv:98``
     - control
     - ``const_plus_one``
     - ``test-unit-dc``, ``dc.drain_pipeline.seed1``
   * - m077
     - ``dc/rdl_dc.sv:447``
     - data
     - ``eq_ne``
     - ``test-unit-dc``, ``dc.snoop_states.seed5``
   * - m078
     - ``agu/rdl_agu_data.sv:85``
     - control
     - ``eq_ne``
     - ``test-unit-agu``, ``agu.priority``

Equivalence of mutant m030
--------------------------

Mutant m030 changes the reset value of the MSHR eviction history from ``'0`` to ``'1``. Its test does not catch it, and ``dv/formal/mutant_m030/`` checks with a miter whether it is equivalent::

    make -f dv/formal/mutant_m030/formal.mk formal-mutant_m030

``make_copy.py`` applies the m030 row of ``dv/mutants/mutants.tsv`` to a copy of ``rdl_mshr.sv`` in ``$(BUILD)/formal_m030`` (found the same way as by ``dv/mutants/run.py``, even if the line has moved), and renames its module ``rdl_mshr_m030``. The miter drives the original and the copy from the same free inputs and asserts every cycle that the outputs agree. A payload (line operation, cluster request, grant acknowledge, MSHR id of an answer) is compared only while its valid or accepted bit is high, because a payload without valid is never read. Both copies are reset in the first cycle and start from one power-up state. Without that assumption the registers that have no reset would start apart and differ for a reason other than the mutation.

The mutant is not equivalent at the ports of ``rdl_mshr``. A bounded run (depth 8) finds a difference two cycles after reset. In its trace, reset is applied in cycle 0. In cycle 1 both pipes send valid upgrade misses (``want_m`` and ``holds_shared`` set, ``shared_way`` 7), and the one on pipe 1 is for a line in set 63. The reset value of the mutant's history marks way 7 of set 63 as evicted in both history slots, so the mutant drops the claim on the S copy of that request and treats it as a plain GetM miss, while the original keeps it as an upgrade. In cycle 2 the copies present different victim requests to the cache (``mshr_dc_victim_set_o`` is 31 in the original and 63 in the mutant, and ``mshr_dc_victim_exclude_o`` differs). The trace is ``$(BUILD)/formal_m030/m030_ports/engine_0/trace.vcd``.

The mutant is equivalent inside the LSU. The cache resets every line to I, and a pipe sets ``holds_shared`` only after a tag read that hit in S, which needs a fill first, so no request can claim a shared copy in the two cycles after reset. With that rule as the only added assumption (for the two cycles after every reset), the miter is proved by k-induction (depth 4). Helper assertions make the induction close: the registers of the two copies are equal apart from the history, the newer history slot agrees from the first cycle after reset and the whole history from the second. The miter lists the MSHR registers by name and must follow a change to them.

``TEST formal.mutant_m030 PASS`` is printed when the bounded run finds the difference at the ports and the proof in context closes. Anything else, including a bounded run that no longer finds the difference, prints ``TEST formal.mutant_m030 FAIL`` with the reason, because the description above would then be out of date.

Equivalence of mutant m057
--------------------------

Mutant m057 turns the AND of the ``ordered`` bits of the two parts of a split load in ``rdl_agu_data`` into an OR. The AGU testbench does not catch it, because the two bits never differ: the second part of a split access is a copy of the first part's AG stage register, ``ordered`` included, and no later stage changes the bit. ``dv/formal/mutant_m057/`` proves this on ``rdl_agu`` with every input free::

    make -f dv/formal/mutant_m057/formal.mk formal-mutant_m057

A checker bound into ``rdl_agu_data`` asserts on both pipes that a second part and the held first part it merges with have equal ``ordered`` bits. The proof is by k-induction (depth 6), and a cover run (depth 12) reaches the merge of an ordered split load on both pipes in four cycles. The mutant differs from the RTL only in the merged bit, and only where the two bits differ, so the two designs behave alike. A copy in which the second part takes the inverted bit fails the proof from reset in four cycles. The target first checks with ``run.py --stale`` that the row still names its line, and it prints ``TEST formal.mutant_m057 PASS`` only when that holds and the proof closes and both covers are reached.

Equivalence of mutant m062
--------------------------

Mutant m062 moves the reset of the LQ ``ordered`` bit from each entry to the next, so the bit of entry 0 keeps its old value through reset (the reset write of the last entry falls outside the array). The LQ testbench does not catch it, because every path from that bit to a defined output needs the entry to have been written first:

* The replay rules read it only for a performed entry.
* The collision fields read it only for the entry named for replay, which is complete.
* The training fields are defined only for a retiring load, and only a complete entry retires.
* A result writes the bit without reading it unless the entry holds a performed part.

Allocation clears the bit, and a result writes it, so after the first write the two designs hold the same value. The mutant is not equivalent at the ports, though. After reset the first retire slot points at entry 0, so ``lq_top_retire_train_o[0].ordered`` shows the bit that reset left alone while nothing retires.

``dv/formal/mutant_m062/`` proves the argument on the LQ proof harness at four entries, with its assumptions on retire, flush, allocation and results::

    make -f dv/formal/mutant_m062/formal.mk formal-mutant_m062

A checker bound into ``rdl_lq`` tracks entry 0 from reset to the first allocation or result that hits it. In that time it asserts that the entry is empty, holds no part, is not named for replay, and is not retired on either slot. The harness assertions of ``formal-lq`` are checked along with it. A cover run reaches the retire of an ordered load from entry 0. A copy in which reset sets the part bit of every entry fails the checker in the first cycle after reset. The target first checks with ``run.py --stale`` that the row still names its line, and it prints ``TEST formal.mutant_m062 PASS`` only when that holds and the proof closes by k-induction (depth 6) and every cover is reached. Each run is stopped after 1,200 s (``M062_FORMAL_TIMEOUT``).

Formal proof of the store buffer
--------------------------------

``dv/formal/sb/`` proves that ``rdl_sb`` writes every committed store into the banks exactly once, in commit order, and in the way that holds its line. From the repository root::

    make -f dv/formal/sb/formal.mk formal-sb

The proof runs at two entries. The package has no switch for the store buffer depth, so the target writes a copy of ``rdl_pkg.sv`` with ``SB_DEPTH`` 2 and ``SB_INDEX_WIDTH`` 1 into ``$(BUILD)/formal_sb`` and points the proof at it, and it fails if either line is not found. The shipped package is not changed. Store data is reduced to two bits per byte by an assumption (bits 7 to 2 of every byte of ``sq_sb_commit_i.lanes`` are 0), so the entry data keeps its full width. Addresses, byte masks and ways are free. The proof is by k-induction at depth 8 with the bitwuzla solver, and the cover run has depth 12. Each run is stopped after 1,800 s (``SB_FORMAL_TIMEOUT``). ``TEST formal.sb PASS`` is printed only when the proof closes by induction and every cover is reached. The work folder is ``$(BUILD)/formal_sb``.

Harness
~~~~~~~

``rdl_sb_formal.sv`` instantiates the unit with every input free and keeps a shadow FIFO of the committed stores, one group per store buffer entry. A group holds the line, the byte mask and the two-bit value of every byte written by its stores (the later store winning), the way last reported for its line and whether its drain has started. At each commit handshake the store is added to the youngest group when the unit merges it (the harness reads ``rdl_sb.merge``) and starts a new group otherwise. The merge decision is the unit's own choice, so the harness takes it from the unit and checks everything else against its record.

A group takes its way from the store that opens it, from a store with a known way that merges into it while it has none, or from the head's lookup result (which a merging store without a way leaves in place), and forgets it when ``dc_way_drop_i`` names that set and way. The harness also models the cache side of the drain. A start enters a read stage, which leaves when the free input ``read_go`` is high, and the write stage that follows lasts one cycle and raises ``dc_sb_drain_done_i``. Head lookups run through a three-stage pipe, so each grant is answered in WB three cycles later, and a way dropped while the lookup is in the pipe comes back unknown. At each bank write the oldest group is compared with what the unit writes and then dropped.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Check
     - What is proved
   * - Merge
     - A merged store goes to a group that exists, has the store's line and has not started. A store that merges in the cycle in which its entry starts lies within the banks of that start.
   * - Room
     - A store that starts a group finds fewer than two groups after this cycle's bank write.
   * - Start
     - A start names the oldest group that has not started, with that group's set and its known way.
   * - Bank write
     - A bank write comes only while a started group exists. The bytes written (the drain mask within the banks of the start) are exactly the oldest group's bytes, and every written byte has the group's value. The group is then dropped, so no store is written twice and none is passed over.
   * - Empty
     - When the unit reports itself empty, no group is left.

The environment rules below are the only assumptions. Forwarding lookups and the MSHR busy bits are free.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Interface
     - Assumption
   * - Reset
     - ``rst_ni`` is low in the first cycle and high afterwards.
   * - Barriers
     - No atomic, FENCE or SFENCE.VMA arrives (``top_sb_barrier_valid_i`` is low), so every commit handshake is a store.
   * - Drain grant
     - A grant is given only while a lookup is offered.
   * - Lookup result
     - Every grant is answered in WB three cycles later with the head's index, and nothing else is answered. A result that is not done waits for a retry, a fill or a free MSHR. A result with a known way is done, and its way was not dropped while the lookup was in the pipe.
   * - Cache drain
     - A start is taken only when the read stage is empty or leaves in that cycle, and ``dc_sb_drain_done_i`` follows the write stage. No way is dropped while the read or the write stage holds an entry.
   * - Ways
     - A known way given for a line by a store or a lookup equals the known way that a group of that line already holds.

Helper assertions tie the record to the unit: the number of groups equals the distance from head to tail, the started groups are those below the start pointer and match the entries in the read and write stages, the valid bits are the span from the head, and each group matches the line, mask, way and byte values of its entry counted from the head, with the groups beyond the count zero. The banks of the read and the write stage cover the bytes of their entries, and the atomic slot stays idle. They are proved like the rules, not assumed. The harness reads ``head``, ``head_ptr``, ``tail_ptr``, ``start_ptr_q``, ``valid``, ``line_q``, ``mask_q``, ``data_q``, ``way_q``, ``merge``, ``drain_atomic_q``, ``barrier_busy`` and ``barrier_own_entry`` by hierarchical name.

The cover run reaches a merge into the second entry (step 3), a start while the entry ahead is in the write stage (step 4), a lookup answered with a known way (step 5), a merge in the cycle of a start (step 2), and a bank write while both entries hold the same line (step 4).

``make -f dv/formal/sb/formal.mk formal-sb-faults`` plants the faults of ``dv/formal/sb/faults.tsv`` in a copy of ``rdl_sb.sv`` and requires the proof to fail on each, as for the queues.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Fault
     - Change
     - Result
   * - ``merge_outside_banks``
     - a store merges into the offered entry in a doubleword that the entry has not written
     - the merge check on the banks of a start fails from reset in 2 cycles
   * - ``merge_after_start``
     - a store merges into the youngest entry of its line even after that entry has started
     - the merge check fails from reset in 1 cycle (a merge with no group)
   * - ``merge_any_line``
     - a store merges into the youngest open entry whatever its line
     - the merge check fails from reset in 2 cycles (another line)
   * - ``dropped_way_kept``
     - an entry keeps its way when the cache reports that way dropped
     - the start check fails from reset in 3 cycles (a start with no known way), with the helper on the entry's way

The proof leaves out atomics, fences and the atomic drain, the forwarding answers and reset in traffic. It covers safety only, so it does not show that an entry ever drains.

Proved properties in the simulator
----------------------------------

Each rule of the proofs is also a concurrent assertion in the checker of its unit, bound through the simulation file lists, so it runs at full size in every unit and top-level simulation. ``make test-twins`` shows that these assertions hold and can fire. It runs every unit bench of the ``SIM_BENCHES`` hooks in ``dv/unit/*/unit.mk`` in the simulator with the checkers bound, one case and seed each, and then every row of ``dv/formal/twins.tsv``: the fault of the row is planted in a copy of its source file (with ``dv/formal/twin_runs.py``, which reads the proof fault tables and ``dv/formal/twin_faults.tsv``) and the row's bench is run on the copy. It prints one result line per run. A clean run passes when no assertion fires, the simulator prints no warning and the bench passes. A fault passes only when the assertion of its row fires, whatever else fires with it. ``make test`` includes the target. The LQ bench runs with seed 2 because with seed 1 the simulator's random sequence misses two cases that the bench requires (the last side table entry taken by the oldest load, and a full side table).

A simulation checker names only labelled assertions, so the LQ grant, ready index and replay rules, which the checker body states without labels, are restated under labels in the block at the end of ``rdl_lq_checker.sv``. The m057 order rule and the store buffer drain order are assertions at the end of ``rdl_agu_checker.sv`` and ``rdl_sb_checker.sv``. The store buffer checker keeps the same shadow FIFO as the proof at full depth and with full bytes, and it takes the banks and line of each entry's start instead of a pipe model. Every proof below is by k-induction at the depth given. The retire check proof and its cover run (depth 4) are described in :doc:`units/rdl_rchk`.

.. list-table::
   :header-rows: 1
   :widths: 14 20 10 26 30

   * - Proof
     - Rule
     - Depth
     - Concurrent twin
     - Planted fault
   * - ``formal-lq``
     - Order and occupancy
     - 6
     - ``a_head_advance``
     - ``retire_slot0_only``
   * - ``formal-lq``
     - Oldest-first select
     - 6
     - ``a_first_candidate_oldest``
     - ``lq_wrapped_first``
   * - ``formal-lq``
     - One entry per pipe slot
     - 6
     - ``a_grant_in_flight``
     - ``grant_ignored``
   * - ``formal-lq``
     - Conservative rule
     - 6
     - ``a_candidate_conservative``
     - ``stores_ignored``
   * - ``formal-lq``
     - Retire status (ready index)
     - 6
     - ``a_ready_inside``
     - ``lq_ready_past_tail``
   * - ``formal-lq``
     - Retire status (replay)
     - 6
     - ``a_replay_performed``
     - ``lq_replay_not_ready_entry``
   * - ``formal-lq``
     - Side table
     - 6
     - ``a_side_owner``
     - ``lq_side_never_released``
   * - ``formal-sq``
     - Order and occupancy
     - 6
     - ``a_valid_matches_pointers``
     - ``flush_spares_tail``
   * - ``formal-sq``
     - Oldest unknown address
     - 6
     - ``a_unknown_oldest``
     - ``unknown_picks_youngest``
   * - ``formal-sq``
     - Replay candidate
     - 6
     - ``a_issue_side_held``
     - ``side_table_last_to_any``
   * - ``formal-sq``
     - Forwarding
     - 6
     - ``a_fwd_hit``
     - ``fwd_partial_covers``
   * - ``formal-sq``
     - Store check
     - 6
     - ``a_stage_split_pair``
     - ``split_not_paired``
   * - ``formal-sq``
     - Commit order
     - 6
     - ``a_commit_payload``
     - ``second_commit_first_lanes``
   * - ``formal-sq``
     - Side table
     - 6
     - ``a_cross_owner_live``
     - ``side_table_keeps_flushed``
   * - ``formal-mshr``
     - Uniqueness
     - 5
     - ``a_line_unique``
     - ``alloc_line_pipe0``
   * - ``formal-mshr``
     - Answers
     - 5
     - ``a_new_entry_holds_line``
     - ``alloc_line_flipped``
   * - ``formal-mshr``
     - Get after PutAck
     - 5
     - ``a_get_after_put_ack``
     - ``get_ignores_victims``
   * - ``formal-mshr``
     - One line operation
     - 5
     - ``a_one_line_operation``
     - ``line_op_ignores_busy``
   * - ``formal-rchk``
     - Set and clear masks
     - 3
     - ``a_set``
     - ``rchk_differ_inverted``
   * - ``formal-rchk``
     - Older or unperformed load untouched
     - 3
     - ``a_untouched``
     - ``rchk_unperformed_checked``
   * - ``formal-rchk``
     - Load older than both stores
     - 3
     - ``a_before_untouched``
     - ``rchk_boundary_ignored``
   * - ``formal-rchk``
     - Setter
     - 3
     - ``a_setter_younger``
     - ``rchk_setter_first_slot``
   * - ``formal-rchk``
     - Per-store result
     - 3
     - ``a_store_set``
     - ``rchk_store_set_touch``
   * - ``formal-rchk``
     - Mark rule
     - 3
     - ``a_mark``
     - ``rchk_mark_unperformed``
   * - ``formal-rchk``
     - Replay rule
     - 3
     - ``a_replay``
     - ``rchk_replay_oldest_marked``
   * - ``formal-mutant_m057``
     - Split order bits
     - 6
     - ``a_split_order_match``
     - ``second_part_order_inverted``
   * - ``formal-sb``
     - Drain order
     - 8
     - ``a_drain_in_order``
     - ``merge_after_start``

The faults from ``lq_wrapped_first`` on in the LQ, all RCHK faults, ``alloc_line_pipe0``, ``alloc_line_flipped`` and ``second_part_order_inverted`` are in ``dv/formal/twin_faults.tsv`` and were run in the simulator only. The others come from the fault tables of the proofs. The LQ fault ``head_entry_younger`` and the MSHR faults ``merge_skips_line_compare``, ``pipes_skip_same_line`` and ``pipe1_gets_own_id`` fail their proofs but fire no checker assertion in these benches. With each of them the bench reports its own error first (for ``head_entry_younger`` a wrong oldest load from cycle 20) and ends the run. The m030 proof is an equivalence of a mutant with the design, not a rule of the design, so it has no twin.

Seed sweep
----------

The seed sweep runs the random top-level tests on many more seeds than ``test-top`` does, to find failures that the fixed seeds of the list miss. It is not part of ``make test``. From the repository root::

    make soak BUILD=build/soak
    make soak BUILD=build/soak SOAK_FIRST=5000 SOAK_COUNT=50 SOAK_TESTS="rand_large backpressure"

The target builds the harness in ``$(BUILD)/dv/obj`` as ``test-top`` does and runs ``dv/scripts/soak.sh`` on it. Every test is run on every seed twice, once from reset values and once from a random initial state (``+verilator+rand+reset+2 +verilator+seed+N`` with N equal to the seed), two runs at a time and each under a time-out of 240 s. The script prints progress every 50 runs, one line for every failing run with the command that reproduces it, and ends with ``N passed, N failed``. A run that times out or prints no result line counts as failed. The logs and the result of every run are kept in ``$(BUILD)/soak_run``.

.. list-table::
   :header-rows: 1
   :widths: 25 15 60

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
     - see below
     - tests to run
   * - ``SOAK_VARIANTS``
     - ``plain randinit``
     - initial states, from reset values or random
   * - ``SOAK_TIMEOUT``
     - 240
     - time-out of one run in seconds

The default tests are ``rand_small``, ``rand_large``, ``rand_conflict``, ``random_init``, ``reset_mid_traffic``, ``backpressure``, ``mode_basic``, ``mode_aggressive``, ``retire_with_flush``, the four ``retire_*`` tests of the retire check and both ``mdp_*`` tests. No test takes the predictor mode on its command line. The ``rand_*`` tests run in conservative mode, ``mode_basic`` and ``mode_aggressive`` select the other two modes, and the retire check tests alternate between basic and aggressive mode with the parity of the seed.
