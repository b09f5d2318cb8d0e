Protocol models
===============

Two Murphi models check the coherence protocol of the cluster and the parts of the load-store pipeline that depend on it. The message model (``dv/model/rdl_mesi_msg.m``) holds several L1 caches, the inclusive L2 directory and the four channels between them, with the fill pin, the LR reservation and the LR hold of each cache. The pipeline model (``dv/model/rdl_lsu_pipe.m``) holds one L1 cache and its pipeline, clocked cycle by cycle, beside a remote core that writes through snoops. Both are explored exhaustively with rumur.

``make model`` runs them outside CI (``dv/model/model.mk``). For each run ``dv/model/run_model.sh`` applies the run's constant overrides, generates and compiles the checker and runs it on two threads within ``MODEL_TIME_LIMIT`` seconds (300 by default), keeping the output and any counterexample in ``build/model/<run>.log``. A run fails on an invariant, assertion, ``error`` statement, deadlock or liveness violation, a cover not hit, the time limit, or output without a state count, and the target stops at the first failing run. The last five runs each drop one rule and pass only when the checker still finds its counterexample. They run on one thread, so that the search is breadth first and the trace is the shortest, and ``make model-holes`` runs them alone. Most of the run time goes into the liveness check, so raise the limit for ``mesi_msg_two_lines`` on a loaded machine.

.. list-table:: Runs of ``make model``
   :header-rows: 1
   :widths: 30 34 36

   * - Run
     - Configuration
     - Expected result
   * - ``mesi_msg``
     - 3 caches, 1 line, pin, LR and SC
     - pass
   * - ``mesi_msg_two_lines``
     - 2 caches, 2 lines, no pin, no LR and SC
     - pass
   * - ``lsu_pipe``
     - two loads, pin and LRs
     - pass
   * - ``lsu_pipe_three_loads``
     - three loads, no pin, no LRs
     - pass
   * - ``mesi_msg_unpinned_upgrade``
     - ``PIN_UPGRADE_COPY=false``
     - GrantM without data but the S copy is gone
   * - ``mesi_msg_hold_again``
     - ``HOLD_ONCE=false``
     - snoop held more than once by a pin and once by an LR hold
   * - ``lsu_pipe_evict_unmarked``
     - ``EVICT_MARKS_LOADS=false``
     - flag new but data old after fence r,r
   * - ``lsu_pipe_snoop_during_drain``
     - ``SNOOP_WAITS_FOR_DRAIN=false``
     - a drained store is never lost
   * - ``lsu_pipe_victim_under_drain``
     - ``PROTECT_DRAIN_WAY=false``
     - a drained store is never lost

Message model
-------------

Each cache has one way for the modelled lines, one MSHR, one victim entry and a one-line fill buffer. The way stands for the set of the modelled lines with one way left for them, and an eviction may happen at any time, standing for a replacement by an unmodelled line. A miss evicts the line in the way when its request is sent, dropping a clean line and moving a dirty one to the victim entry, so a miss with a dirty victim waits for a free entry.

Each channel is a one-message slot, so a full slot stalls its sender. The L2 takes the head request only when its line is idle, and a PutM only when it can place the PutAck. A cache moves a grant into its fill buffer only when the buffer is free. The snoop response channel carries SnpAck, SnpAckData and GrantAck and is never blocked by requests. The directory keeps per line a state (I, S or EM), a holder bit per cache, the L2 data and the current transaction. Data is 0 or 1, every store writes either value, and ``last_store`` records the last completed store to each line.

A cache pins the line it has just filled: the line is no victim and a snoop to it waits. An LR needs the line in E or M, sets the reservation and starts the LR hold, during which a snoop to the line waits too, and a later LR restarts it. An SC succeeds only while the reservation is set, and it clears the reservation and ends the hold. The pin and the hold each end by a rule that can fire at any step, which stands for the bounded time of the RTL. A waiting snoop is held at most once by a pin and once by an LR hold. A store, LR or SC to a line waits while a snoop to the line waits unheld, and may go ahead of a snoop that a pin or hold holds.

Three caches with one line cover every race on one line. Two caches with two lines add the victim entry holding one line while a miss to the other is filled, where dirty victims and grants could block each other. The two-line run has neither pin nor LR and SC (``PIN_FILLS=false LR_SC=false``), because with either, and with three caches and two lines, it does not finish within the limit.

A message its receiver does not expect stops the search with an ``error`` statement: a PutAck without a PutM, a grant without a matching MSHR or of the wrong kind, a GrantM without data when the S copy is gone, a SnpShared to a cache in S, a GrantAck without a grant and a snoop response without a snoop.

.. list-table:: Properties of the message model
   :header-rows: 1
   :widths: 75 25

   * - Property
     - Kind
   * - At most one cache holds a line in E or M, and then no other cache holds it in S.
     - invariant
   * - Every valid copy holds ``last_store`` of its line.
     - invariant
   * - The L2 data equals ``last_store`` whenever the directory state is not EM.
     - invariant
   * - The directory lists every cache with a valid copy, and lists the line as EM when the copy is E or M.
     - invariant
   * - An SC succeeds only when no other cache has written the line since the LR.
     - ``error`` statement
   * - A waiting snoop is held at most twice, once by a pin and once by an LR hold.
     - assertion
   * - From every reachable state, a state with every MSHR, victim entry and fill buffer free and no snoop waiting can be reached.
     - liveness
   * - No state is reached where every enabled rule leaves the state unchanged.
     - deadlock (stuttering)

Every cover must be hit: a snoop finds an MSHR on its line, a snoop invalidates the S copy of a pending upgrade, that upgrade receives GrantM with data, a GetM without ``holds_shared`` from a listed cache receives data, the L2 sends GrantM without data, a snoop is answered from the victim entry, a stale PutM is acknowledged and dropped, a miss to the line in the victim entry is held, a fill is written while the victim entry waits for its PutAck (two-line run), a snoop arrives while a pin holds its line, a store performs while a pin holds a snoop, a snoop is held by an LR hold after a pin, an SC succeeds while its LR hold holds a snoop and also after a pin held it first, and an LR performs while a snoop whose hold has ended waits and leaves it unheld. The pin, LR and SC covers count as hit in the two-line run.

The model leaves out the following:

* One MSHR per cache, so a grant queued behind another grant in the response channel is not covered.
* One way, so replacement across ways and the victim choice are not modelled.
* No L2 request buffer and no directory eviction, so no back-invalidation.
* PutM as one message rather than two beats, no AMOs, and no failing SC, which changes nothing.
* Pin and hold without length. The model shows the protocol safe with either ending at any time, and the pipeline model checks the lengths and the snoop's bound.
* Fairness. The liveness property shows that completion is always possible, not that two caches spinning on LR/SC cannot starve each other, which the hold bound excludes.
* In the two-line run, a pin that keeps the way of one line from a miss to the other.

Pipeline model
--------------

One rule fires per cycle. Its parameters choose what enters TAG (a load, the store drain, an LR or nothing) and one external event (a remote store, a grant, an eviction or nothing). Every stage reads the registers of the start of the cycle, and every write takes effect at its end.

The cache holds two lines, ``flag`` and ``data``, each in its own way. The core's program is ``ld flag``, ``fence r,r``, ``ld data``, in a load queue in program order, and ``lsu_pipe_three_loads`` adds a second ``ld data`` (``LOAD_COUNT=3``). The store buffer holds one committed store to another word of the data line. The remote core stores ``data`` and then ``flag`` (0 to 1 each). When the directory lists this cache, the store first sends a SnpInv and memory takes the value when the snoop is answered, and otherwise at once.

.. list-table:: Pipeline operations
   :header-rows: 1
   :widths: 16 28 28 28

   * - Operation
     - TAG
     - DATA
     - WB
   * - load
     - reads the state, a miss leaves and requests GetS
     - reads the data, sets oldest-at-perform when no older load is unretired
     - records the load as performed
   * - store drain
     - needs E or M, otherwise leaves and requests GetM
     - reads the line
     - writes the word and sets M
   * - LR
     - needs a valid line
     - reads the line
     - sets the reservation and starts the hold

A grant goes to the fill buffer, the next cycle writes the data and the cycle after writes tag and state and ends the miss, and the directory sends no snoop for the line in between. A snoop invalidation marks every performed load to its line and every load to it in TAG, DATA or WB. The ready index passes through two registers before retirement uses it, so a mark withdraws readiness two cycles late. The oldest load retires when performed and below the ready index, and is replayed when it is performed, marked, not ready and not oldest at perform.

An LR holds snoops to its line for ``HOLD_CYCLES`` cycles (2 in the model) from the cycle after it leaves WB, and every LR restarts the hold. A fill of the data line pins it for ``PIN_CYCLES`` cycles (1). The waiting snoop counts pin and LR hold cycles apart, and neither kind holds it once its count reaches the kind's limit. A drain or LR may enter TAG while the snoop is held by a pin or hold, and neither may while it otherwise waits.

.. list-table:: Properties of the pipeline model
   :header-rows: 1
   :widths: 75 25

   * - Property
     - Kind
   * - The drained store is written to the cache at most once.
     - invariant
   * - Once drained, the store is in the coherent copy of the data line (the cache when M, memory otherwise).
     - invariant
   * - A valid line in the cache holds the current memory value.
     - invariant
   * - When ``ld flag`` retires 1, ``ld data`` after the fence retires 1.
     - assertion at retirement
   * - The second ``ld data`` never retires an older value than the first (three-load run).
     - assertion at retirement
   * - A snoop is held for at most ``SNOOP_WAIT_LIMIT`` cycles (the pin and LR limits plus 8, so 11).
     - assertion
   * - From every reachable state the program can retire, the store can drain and both remote stores can complete.
     - liveness

The covers require a snoop held after an LR, by a fill pin, and by an LR after a pin (in the runs with pins and LRs), a snoop held by a drain or LR in the pipeline, an eviction that marks a performed load, a marked load that retires because it was oldest at perform, a marked load that replays, and a run in which ``flag`` and ``data`` both retire the new value. The program ends in idle cycles, so the liveness property replaces the stuttering check.

The model leaves out the following:

* Refills of a way with another line, so a load that hits in TAG and reads another line's data in DATA.
* The victim entry: a dirty eviction writes memory at once, and the PutM race is left to the message model.
* SnpShared, because the remote core only stores.
* More than one store, forwarding, SC and a fill bypass to loads, and more than one issue or retire per cycle.
* Pins and LR holds with three loads. ``lsu_pipe`` has two loads and so does not check the order of two loads to one address under pins and holds, and ``lsu_pipe_three_loads`` checks that order without them, because the full model does not finish within the limit.
* Full-length holds. The hold is scaled to 2 cycles and the pin to 1, and the flag line is never pinned (``PIN_FLAG_LINE=true`` runs past the limit).
* Set pins. A pin holds snoops to its line only, where the RTL holds every line of the set, which only delays them within the same bound. Like the RTL, the pin does not end early.
* The LR/SC livelock of two cores, which needs two pipelines. The unit test ``dc.snoop_pin_lr`` checks the order of the pin and the LR hold instead.

Rules for the RTL
-----------------

The protocol's description leaves the points below open. The models settle each as a rule that the RTL must follow, and the variants of ``make model`` show the counterexample that a rule prevents. :doc:`design_review` names the RTL tests of the same cases.

Coherence agent and directory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. The S copy of a line with a pending upgrade (GetM with ``holds_shared``) is never chosen as a victim until the grant is written. Without it, a cache that evicts its S copy silently after sending the upgrade receives a data-less GrantM for a line it no longer holds, because the directory still lists it as a sharer (``mesi_msg_unpinned_upgrade``). Sending data on every upgrade would also close the hole, at the cost of a data transfer per upgrade.
2. The L2 writes PutM data only when its directory lists the sender as owner in EM. Any other PutM is stale, and it is acknowledged and its data dropped.
3. A GetS or GetM from a cache listed as owner in EM means that the cache dropped a clean E line. The L2 removes the entry, sends no snoop to the requester and answers from its own data.
4. SnpShared leaves the former owner listed as a sharer, even when it answered from its victim entry or missed, and the stale entry stays until the line is requested again.
5. The L2 writes SnpAckData only when the directory state is EM. SnpAckData from a listed sharer (a victim entry that already answered a SnpShared) carries the same data, so writing it is also safe.
6. GrantE is sent only when no other cache is listed, stale entries included.
7. GrantM with data for an upgrade overwrites the S copy, and GrantM without data is accepted only while the S copy is present.
8. A dirty victim moves to the victim entry before the request is sent, so a grant in the fill buffer never waits for a victim entry or a PutAck.
9. The L2 holds the head of a request channel while its line is busy, and a PutM waits for a free response slot. Neither deadlocks, because snoop responses and GrantAck use their own channel.

Pipeline
~~~~~~~~

10. Every eviction marks the performed loads and the loads in TAG, DATA and WB to the victim line, as a snoop invalidation does. A dirty victim removes the cache from the directory, so no later snoop would mark them, and a load of ``data`` that hit just before the eviction would retire the old value after ``ld flag`` read the new flag (``lsu_pipe_evict_unmarked``, which can also show the second ``ld data`` retiring an older value). Clean evictions could skip the mark, because the stale directory entry still brings the snoop.
11. A snoop waits while a drain or LR to its line is between TAG and WB, and no drain or LR to the line issues while the snoop waits, except while a pin or LR hold holds it. Otherwise a SnpInv that arrives while a drain is in WB invalidates the E line under the drain's write, and the store is lost (``lsu_pipe_snoop_during_drain``). A SnpShared in the same window would leave the store in an S line.
12. Victim selection skips a way whose line has a drain or atomic between TAG and WB. An eviction of the line while the drain is in WB loses the store in the same way (``lsu_pipe_victim_under_drain``).
13. A miss in TAG is compared with the MSHRs as they were at the start of the cycle, and a miss whose MSHR writes its tag in that cycle must not allocate a new request. Otherwise a load that saw the line invalid sends a new GetS after a drain has written the line to M, and the fill overwrites the store.
14. Oldest-at-perform is set in DATA, where the load reads its data, when the load is the oldest unretired load.
15. A snoop is held for at most the pin limit plus the LR hold limit plus eight cycles. A drain or LR may enter TAG while a pin or LR hold holds the snoop, which then waits up to four cycles after each kind of hold for it to reach WB. A bound of the two holds plus four fails on a trace with a pin, an LR issued under it, the LR hold and a drain issued under that, and a bound of three fails when a drain is in TAG as the SnpInv arrives and an LR issues in the same cycle. An LR that performs while a snoop waits restarts the hold, and the snoop's own count of LR hold cycles ends it, so a snoop held by a pin still gives the LR served by the fill its hold.
16. The ready index may lag a new mark by two cycles, which is safe because a newer value reaches the core only through a miss and a two-cycle fill. A fill bypass to loads would shorten that path, and the lag must then be checked again.
17. A waiting snoop is held at most once by a pin and at most once by an LR hold, and a later LR does not hold it again, even when an SC ended the hold early. Without this rule a cache that performs LR, SC and another LR while a pin holds a snoop to the line holds that snoop three times (``mesi_msg_hold_again``), so a core spinning on LR and SC could keep a line that another core asks for. The unit test ``dc.snoop_pin_lr_spin`` repeats LR and SC on a pinned line while a SnpInv waits and requires its answer within the pin and one LR hold (16 + 64 cycles, plus the idle latency of 4 and 8 of slack).
