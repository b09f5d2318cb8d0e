Protocol models
===============

The coherence protocol of the cluster and the parts of the load-store
pipeline that depend on it are checked with two Murphi models. The message model
(``dv/model/rdl_mesi_msg.m``) contains several L1 caches, the inclusive L2
directory and the four channels between them, with the fill pin, the LR
reservation and the LR hold of each cache. The pipeline model
(``dv/model/rdl_lsu_pipe.m``) contains one L1 cache and its pipeline, clocked
cycle by cycle, with a remote core that writes through snoops. Both models are
explored exhaustively with rumur.

Running the models
------------------

You run every check with ``make model`` from the top of the repository. The
target is defined in ``dv/model/model.mk`` and is not part of CI. For each run
the script ``dv/model/run_model.sh`` applies the constant overrides of the
run, generates the checker with rumur, compiles it with ``cc -O2 -mcx16`` and
runs it with two threads and a limit of five minutes. It prints the progress
every 15 seconds, the cover results and a one-line verdict. The full output of
each run, including any counterexample trace, is kept in
``build/model/<run>.log``.

A run fails when rumur reports an invariant, assertion, ``error`` statement,
deadlock or liveness violation, when a cover is not hit, when the time limit
is reached or when the output has no state count. The target stops at the
first failing run. You can set ``BUILD`` to move the build folder and
``MODEL_TIME_LIMIT`` (seconds) to change the limit.

The last five runs are variants that each drop one rule of the protocol. They
pass only if the checker still finds the counterexample for that rule, which
shows that the properties can fail. They run on one thread so that the search
is breadth first and the trace is the shortest one. ``make model-holes`` runs
only these variants.

The table gives the state and rule counts of one run of ``make model``. Most of the run time goes into the
liveness check, and on a loaded machine ``mesi_msg_two_lines`` can reach the
five-minute limit before that check ends, so raise ``MODEL_TIME_LIMIT`` there.
Every run of the pipeline model is cut down from the full model, which did
not finish within five minutes (see what the pipeline model leaves out).

.. list-table:: Runs of ``make model``
   :header-rows: 1

   * - Run
     - Configuration
     - Expected result
     - States
     - Rules fired
   * - ``mesi_msg``
     - 3 caches, 1 line, pin, LR and SC
     - pass
     - 48 998
     - 219 596
   * - ``mesi_msg_two_lines``
     - 2 caches, 2 lines, no pin, no LR and SC
     - pass
     - 706 577
     - 3 528 312
   * - ``lsu_pipe``
     - two loads, pin and LRs
     - pass
     - 497 518
     - 2 134 069
   * - ``lsu_pipe_three_loads``
     - three loads, no pin, no LRs
     - pass
     - 119 359
     - 562 692
   * - ``mesi_msg_unpinned_upgrade``
     - ``PIN_UPGRADE_COPY=false``
     - GrantM without data but the S copy is gone
     - 12 620
     - 50 395
   * - ``mesi_msg_hold_again``
     - ``HOLD_ONCE=false``
     - snoop held more than once by a pin and once by an LR hold
     - 1 410
     - 6 871
   * - ``lsu_pipe_evict_unmarked``
     - ``EVICT_MARKS_LOADS=false``
     - flag new but data old after fence r,r
     - 417 153
     - 1 830 247
   * - ``lsu_pipe_snoop_during_drain``
     - ``SNOOP_WAITS_FOR_DRAIN=false``
     - a drained store is never lost
     - 5 918
     - 18 674
   * - ``lsu_pipe_victim_under_drain``
     - ``PROTECT_DRAIN_WAY=false``
     - a drained store is never lost
     - 8 136
     - 21 001

Message model
-------------

Contents
~~~~~~~~

Each cache has one way for the modelled lines, one MSHR, one victim entry and
a one-line fill buffer. The way stands for the set that the modelled lines map
to, with one way left free for them. An eviction can happen at any time and
stands for a replacement by a line that is not modelled. A miss evicts the
line in the way when the request is sent. A clean line is dropped silently and
a dirty line is moved to the victim entry, so a miss with a dirty victim waits
for a free victim entry.

Each of the four channels of a cache is a one-message slot, so a full slot
stalls its sender. The L2 accepts the request at the head of a request slot
only when its line is idle, and it accepts a PutM only when it can place the
PutAck. The cache moves a grant into the fill buffer only when the buffer is
free. The snoop response channel carries SnpAck, SnpAckData and GrantAck and
is never blocked by requests.

The L2 directory keeps, for each line, a state (I, S or EM), one holder bit
per cache, the L2 copy of the data and the current transaction. Data is a value
of 0 or 1, and every store writes either value. The variable ``last_store``
records the value of the last completed store to each line.

.. list-table:: Messages
   :header-rows: 1

   * - Channel
     - Direction
     - Messages
   * - request
     - cache to L2
     - GetS, GetM (with ``holds_shared``), PutM (with data)
   * - response
     - L2 to cache
     - GrantS, GrantE, GrantM (with data), GrantM without data, PutAck
   * - snoop
     - L2 to cache
     - SnpInv, SnpShared
   * - snoop response
     - cache to L2
     - SnpAck, SnpAckData (with data), GrantAck

A cache pins the line it has just filled. While the pin lasts, the line is no
victim and a snoop to it waits in the snoop channel. An LR needs the line in E
or M. It sets the reservation and starts the LR hold, and while the hold lasts
a snoop to the reserved line waits too. A later LR restarts the hold. An SC
succeeds only while the reservation is set, and it clears the reservation and
ends the hold. The pin and the hold each end by a rule of their own that can
fire at any time, which stands for the bounded time of the RTL. A waiting
snoop is held at most once by a pin and at most once by an LR hold, so an LR
that performs after the snoop's own LR hold has ended leaves it unheld. A
store, LR or SC to a line waits while a snoop to the line waits unheld, and
it may go ahead of a snoop that a pin or an LR hold holds.

Two configurations are run. Three caches with one line cover every race on
one line. Two caches with two lines add the victim entry holding one line
while a miss to the other line is filled, which is where dirty victims and
grants could block each other. The two-line run has neither the pin nor LR
and SC (``PIN_FILLS=false LR_SC=false``). With both, or with the pin alone, the
two-line run did not finish within five minutes, and neither did three caches
with two lines, so those configurations are not run.

Checks
~~~~~~

A message that its receiver does not expect stops the search with an
``error`` statement. The unexpected cases are a PutAck without a PutM, a
grant without a matching MSHR, a grant of the wrong kind, a GrantM without
data when the S copy is gone, a SnpShared to a cache that holds S, a GrantAck
without a grant and a snoop response without a snoop.

.. list-table:: Properties of the message model
   :header-rows: 1

   * - Property
     - Kind
   * - At most one cache holds a line in E or M, and no other cache holds it
       in S beside it.
     - invariant
   * - Every valid copy in a cache holds ``last_store`` of its line, so every
       load of a valid line reads the last completed store.
     - invariant
   * - The L2 data equals ``last_store`` whenever the directory state is not
       EM.
     - invariant
   * - The directory lists every cache that holds a valid copy, and lists the
       line as EM when the copy is E or M.
     - invariant
   * - An SC succeeds only when no other cache has written the line since the
       LR.
     - ``error`` statement
   * - A waiting snoop is held at most twice, once by a pin and once by an LR
       hold.
     - assertion
   * - From every reachable state a state can be reached where every MSHR,
       victim entry and fill buffer is free and no snoop waits.
     - liveness
   * - No state is reached where every enabled rule leaves the state
       unchanged.
     - deadlock (stuttering)

The liveness property shows that completion is always possible from every
state. It does not show that completion happens under every fair schedule, so
starvation of one cache by the others is not excluded.

The covers make sure the required races are reached. Each one must be hit or
the run fails.

* A snoop finds an MSHR on its line.
* A snoop invalidates the S copy of a pending upgrade.
* The upgrade that lost its S copy receives GrantM with data.
* A GetM without ``holds_shared`` from a cache that the directory still lists
  receives data (GetM after a silent S eviction).
* The L2 sends a GrantM without data.
* A snoop is answered from the victim entry.
* A stale PutM is acknowledged and its data dropped.
* A miss to the line in the victim entry is held.
* A fill is written while the victim entry waits for its PutAck (two-line
  configuration).
* A snoop arrives while a pin holds its line.
* A store performs while a pin holds a snoop to its line.
* A snoop is held by an LR hold after a pin has held it.
* An SC succeeds while its LR hold holds a snoop, and also after a pin held
  that snoop first.
* An LR performs while a snoop whose LR hold has ended waits, and the snoop
  stays unheld.

The covers of the pin, LR and SC count as hit in the two-line run, which
has none of them.

What it leaves out
~~~~~~~~~~~~~~~~~~

* Each cache has one MSHR. The RTL has several, at most one per line. With
  several MSHRs a grant could queue behind another grant in the response
  channel, and that case is not covered.
* A cache has one way for the modelled lines, so replacement across ways and
  the choice of the victim way are not modelled here.
* The L2 has no request buffer and never evicts a line from the directory, so
  back-invalidations are not modelled.
* PutM is one message, and the two beats on the wire are not modelled.
* AMOs are not modelled, and a failing SC is not modelled because it changes
  nothing.
* The pin and the LR hold have no length. Each may end at any step, so the
  model shows that the protocol is safe and can always complete with either
  ending at any time. The length of the pin and the bound on a snoop's wait
  are checked by the pipeline model.
* The liveness properties say that completion is always possible. Because
  rumur checks no fairness, they do not show that two caches spinning on
  LR/SC cannot starve each other. The hold bound above is what excludes that
  livelock.
* The two-line run has no pin and no LR and SC, so a pin that keeps the way
  of one line from a miss to the other is not covered.

Pipeline model
--------------

Contents
~~~~~~~~

One rule fires per clock cycle. The rule parameters choose what enters the
TAG stage (one of the loads, the store drain, an LR or nothing) and one
external event (a store from the remote core, a grant, an eviction or
nothing). Every stage reads the registers as they were at the start of the
cycle, and every write takes effect at the end of the cycle.

The cache holds two lines, ``flag`` and ``data``, each in its own way. The
program of the core is ``ld flag``, ``fence r,r``, ``ld data``, held in a
load queue in program order. The run ``lsu_pipe_three_loads`` adds a second
``ld data`` (``LOAD_COUNT=3``). The store buffer holds one
committed store to another word of the data line. The remote core stores
``data`` and then ``flag`` (0 to 1 each). When the directory lists this cache
for the line, the store first sends a SnpInv, and memory takes the new value
only when the snoop is answered. Otherwise memory takes the new value at once.

.. list-table:: Pipeline operations
   :header-rows: 1

   * - Operation
     - TAG
     - DATA
     - WB
   * - load
     - reads the line state, a miss leaves the pipeline and requests GetS
     - reads the data, sets oldest-at-perform when no older load is
       unretired
     - records the load as performed in the load queue
   * - store drain
     - needs E or M, otherwise leaves and requests GetM
     - reads the line
     - writes the word and sets M
   * - LR
     - needs a valid line
     - reads the line
     - sets the reservation and starts the snoop hold

A grant goes to the fill buffer. The next cycle writes the line data, and the
cycle after that writes the tag and state and ends the miss. The directory
sends no snoop for the line between the grant and the tag write.

A snoop invalidation marks every performed load to its line and every load to
its line in TAG, DATA or WB. The ready index of the load queue is computed
from the queue and passes through two registers before retirement uses it, so
a new mark withdraws readiness two cycles late. The oldest load retires when
it is performed and below the ready index. When it is not ready but performed,
marked and without oldest-at-perform, it is replayed.

After an LR, a snoop to the reserved line is held for ``HOLD_CYCLES`` cycles
(2 in the model), counted from the cycle after the LR leaves WB. Every LR
restarts the hold. The tag and state write of a fill of the data line pins
the line for ``PIN_CYCLES`` cycles (1 in the model). The line is not evicted,
and a snoop to it waits. The waiting snoop counts the cycles it was held by a pin and by an
LR hold apart, and neither kind holds it once its count has reached the
kind's limit. A drain or an LR may enter TAG while the snoop is held by a pin
or an LR hold, and neither does while the snoop is otherwise waiting.

Checks
~~~~~~

.. list-table:: Properties of the pipeline model
   :header-rows: 1

   * - Property
     - Kind
   * - The drained store is written to the cache at most once.
     - invariant
   * - Once drained, the store is in the coherent copy of the data line (the
       cache when M, memory otherwise).
     - invariant
   * - A valid line in the cache holds the current memory value.
     - invariant
   * - When ``ld flag`` retires 1, ``ld data`` after the fence retires 1.
     - assertion at retirement
   * - The second ``ld data`` never retires an older value than the first
       (three-load run).
     - assertion at retirement
   * - A snoop is held for at most ``SNOOP_WAIT_LIMIT`` cycles (the pin and
       LR limits plus 8, so 11).
     - assertion
   * - From every reachable state the program can retire, the store can drain
       and both remote stores can complete.
     - liveness

The covers require a snoop held after an LR, a snoop held by a fill pin, a
snoop held by an LR after a pin (in the runs with pins and LRs), a snoop held by a drain or LR in the
pipeline, an eviction that marks a performed load, a marked load that
retires because it was oldest at perform, a marked load that replays and a run
where ``flag`` and ``data`` both retire the new value.

The stuck-state deadlock check is used because the final state of the program
has only idle cycles left. The liveness property replaces the stuttering
check there.

What it leaves out
~~~~~~~~~~~~~~~~~~

* Each line has its own way, so a way is never refilled with another line. A
  load that hits in TAG and reads another line's data in DATA after a refill is
  not modelled.
* A dirty eviction writes memory in the same cycle. The victim entry and the
  PutM race are checked by the message model only.
* The remote core only stores, so SnpShared is not modelled in the pipeline.
* There is one store, no store-to-load forwarding, no SC and no fill bypass
  to loads.
* One operation issues and one load retires per cycle.
* The model was cut down to finish within five minutes. The run with the pin
  and the LRs (``lsu_pipe``) has two loads, so it does not check the order of
  two loads to one address under pins and LR holds. The run with three loads
  (``lsu_pipe_three_loads``) checks that order, but without pins and LRs.
  A run with three loads, the pin and the LRs did not finish within five
  minutes, with or without the liveness check.
* The snoop hold is scaled down to 2 cycles and the pin to 1 cycle, and the
  flag line is never pinned. A run with two loads and both lines pinned
  (``PIN_FLAG_LINE=true``) passed, but it took longer than the limit.
* A pin holds snoops to its line only. The RTL holds snoops to every line of
  the pinned set, which only delays them within the same bound.
* The pin does not end early when the waiting loads have replayed. The RTL
  does not either.
* There is no SC, so the model does not show that the LR hold gives the SC
  its line. The livelock of two cores spinning on LR/SC needs two pipelines
  and is not modelled. The unit test ``dc.snoop_pin_lr`` checks the order of
  the pin and the LR hold instead.

Rules for the RTL
-----------------

The description of the protocol leaves the following points open. The models
settle each of them as a rule, and the RTL must follow it.

Coherence agent and directory
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. The S copy of a line with a pending upgrade (GetM with ``holds_shared``
   set) must never be chosen as a victim until the grant has been written.
   Without this rule the protocol loses data (see the first counterexample).
2. The L2 writes PutM data only when its directory lists the sender as the
   owner in EM. Every other PutM is stale and is answered with PutAck while
   its data is dropped.
3. A GetS or GetM from a cache that the directory lists as owner in EM means
   that the cache dropped a clean E line. The L2 removes the entry, sends no
   snoop to the requester and answers from its own data.
4. A SnpShared leaves the former owner listed as a sharer, even when it
   answered from its victim entry or missed. The entry stays stale until the
   line is requested again.
5. The L2 writes the data of a SnpAckData only when the directory state is EM.
   A SnpAckData from a listed sharer (a victim entry that already answered a
   SnpShared) carries the same data, and writing it is also safe.
6. GrantE is sent only when no other cache is listed, stale entries included.
7. GrantM with data for an upgrade overwrites the S copy, and GrantM without
   data is accepted only when the S copy is still present.
8. The dirty victim of a miss is moved to the victim entry before the request
   is sent, so a grant in the fill buffer never waits for a victim entry or a
   PutAck.
9. The L2 holds the head of a request channel while the line of that request
   is busy, and a PutM waits for a free response slot. Neither causes a
   deadlock, because snoop responses and GrantAck use their own channel.

Pipeline
~~~~~~~~

10. Every eviction marks the performed loads and the loads in TAG, DATA and WB
    to the victim line, exactly as a snoop invalidation does. A dirty victim
    removes the cache from the directory, so no later snoop would mark them
    (see the second counterexample). The model marks on every eviction. Clean
    evictions could skip it, because the stale directory entry still brings
    the snoop.
11. A snoop waits while a drain or LR to its line is between TAG and WB, and no
    drain or LR to the line issues while the snoop waits, except while a pin
    or an LR hold holds it (see the third counterexample).
12. Victim selection skips a way whose line has a drain or atomic between TAG
    and WB (the stated rule, see the fourth counterexample).
13. A miss in TAG is compared with the MSHRs as they were at the start of the
    cycle. A miss whose MSHR writes its tag in the same cycle must not
    allocate a new request (see the fifth counterexample).
14. Oldest-at-perform is set in DATA, where the load reads its data, when the
    load is the oldest unretired load.
15. A snoop is held for at most the pin limit plus the LR hold limit plus
    eight cycles. A drain or LR may enter TAG while a pin or an LR hold holds
    the snoop, and the snoop then waits for it to reach WB, up to four cycles
    after each kind of hold. A limit of the two holds plus four fails on a
    trace with a pin, an LR issued under it, the LR hold and a drain issued
    under that. An LR that performs while a snoop waits restarts the
    hold, and the snoop's own count of LR hold cycles ends it, so a snoop held
    by a pin still gives the LR served by the fill its hold.
16. The ready index may lag a new mark by two cycles. This is safe in the
    model because a newer value reaches the core only through a miss and a
    two-cycle fill. A run by hand with a lag of four cycles also passed. A
    fill bypass to loads would shorten that path, and the lag must then be
    checked again.
17. A waiting snoop is held at most once by a pin and at most once by an LR
    hold. A later LR does not hold it again, even when an SC ended its LR
    hold early (see the counterexample of the message model below).

Counterexamples
---------------

Each counterexample below was found by the models while they were written.
Where a row of :doc:`design_review` concerns the same rule, it names the RTL
tests that check it.

Upgrade loses its S copy
~~~~~~~~~~~~~~~~~~~~~~~~

This is a hole in the protocol as described, which evicts every S line
silently. The variant ``mesi_msg_unpinned_upgrade`` keeps it visible.

#. Cache 1 sends GetS. The L2 answers GrantE, and cache 1 sends GrantAck.
#. Cache 2 sends GetS. The L2 sends SnpShared to cache 1, which goes from E
   to S and answers SnpAck.
#. Cache 1 stores to the line and sends GetM with ``holds_shared`` set.
#. Cache 1 evicts its S copy silently.
#. The L2 sends GrantS to cache 2, and cache 2 sends GrantAck.
#. The L2 takes the GetM of cache 1 and sends SnpInv to cache 2, which
   answers SnpAck.
#. The directory still lists cache 1 as a sharer, so the L2 sends GrantM
   without data.
#. Cache 1 receives a writable grant for a line it no longer holds.

The fix is rule 1. Sending data for every upgrade would also close the hole,
but it costs a data transfer on every upgrade. With rule 1 the protocol passes
in both configurations.

Dirty eviction hides a remote store from a performed load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The variant ``lsu_pipe_evict_unmarked`` keeps this trace visible. The cycle
numbers are those of the trace in the model with three loads, and the variant
can find the same sequence with other cycle numbers.

#. Cycle 1 to 3. The drain misses on ``data`` and sends GetM, and
   ``ld flag`` misses and sends GetS. GrantM for ``data`` arrives in cycle 3.
#. Cycle 5. The fill writes the tag of ``data`` in state M, and ``ld data``
   (the first one) enters TAG.
#. Cycle 6. ``ld data`` hits in TAG. In the same cycle ``data`` is evicted
   with PutM, and the directory no longer lists this cache.
#. Cycle 7 and 8. The remote core stores ``data`` = 1 and then ``flag`` = 1.
   Neither store sends a snoop to this cache. ``ld data`` performs with the
   old value 0 and is not oldest at perform.
#. Cycle 9 to 17. GrantS for ``flag`` arrives in cycle 9 with the value 1.
   ``ld flag`` reads 1 and retires in cycle 17.
#. Cycle 18. ``ld data`` is unmarked and retires 0, so the core sees the new
   flag with old data after ``fence r,r``.

The fix is rule 10. Depending on the search order, the same hole also shows
up as the second ``ld data`` retiring an older value than the first.

Snoop overtakes a drain
~~~~~~~~~~~~~~~~~~~~~~~

The variant ``lsu_pipe_snoop_during_drain`` keeps this trace visible.

#. Cycle 1 to 3. ``ld data`` misses and sends GetS, and GrantE for ``data``
   arrives in cycle 3.
#. Cycle 5. The fill writes the tag of ``data`` in state E, and the drain
   issues.
#. Cycle 6 and 7. The drain hits E in TAG and reads the line in DATA.
#. Cycle 8. The drain is in WB when a SnpInv for ``data`` arrives. The snoop
   is answered SnpAck from the E line and invalidates it, while the drain
   writes its word into the now invalid way.
#. The store is lost, and neither memory nor any cache holds it.

The fix is rule 11. Any snoop invalidation between the TAG check of a drain
and its write causes the same loss, and a SnpShared in the same window would
leave the store in an S line.

Victim chosen under a drain
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The variant ``lsu_pipe_victim_under_drain`` follows the same steps as the
previous trace, with an eviction of ``data`` in place of the snoop in cycle 8,
when the drain is in WB. The store is lost. This checks that the model
depends on rule 12.

New request on a completing fill
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

This trace appears when the pipeline model compares a TAG miss with the
MSHRs after the update of the cycle.

#. ``ld data`` misses, and the drain hits E after the fill of ``data`` and
   writes the line to M.
#. Another ``ld data`` was in TAG in the cycle the tag of ``data`` was
   written, and saw the line invalid. Its MSHR had just been released, so it
   sent a new GetS.
#. GrantS for ``data`` arrives with the memory data, and the fill overwrites
   the M line, which loses the store.

The fix is rule 13, which the model follows.

Snoop held again by a spinning LR
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The variant ``mesi_msg_hold_again`` drops the rule that a waiting snoop is
held at most once by each kind of hold (``HOLD_ONCE=false``).

#. Caches 1 and 2 send GetS. The L2 answers cache 1 with GrantE, and cache 1
   writes the fill and pins the line.
#. Cache 1 performs an LR, which starts its LR hold, and sends GrantAck.
#. The L2 takes the GetS of cache 2 and sends SnpShared to cache 1, where the
   pin holds it.
#. Cache 1 performs an SC, which ends its LR hold, then another LR and SC,
   and the second LR holds the snoop again.
#. The pin ends, and the snoop has been held three times.

With the rule in place the second LR leaves the snoop unheld, so a core that
spins on LR and SC cannot keep a line that another core asks for. The unit
test ``dc.snoop_pin_lr_spin`` repeats LR and SC to a pinned line while a
SnpInv waits, and requires the response within the pin and one LR hold of
the fill (16 + 64 cycles, plus the idle latency of 4 and 8 cycles of slack).

Snoop hold bound
~~~~~~~~~~~~~~~~

A bound of three cycles fails. A drain is in TAG when the SnpInv
arrives, and in the same cycle an LR issues because issue sees no waiting
snoop yet. The snoop then waits until the LR leaves WB, four cycles after it
arrived. Rule 15 gives the bound the model checks.

Checks of the checks
--------------------

Besides the variants run by ``make model``, the following changes were
tried by hand while the models were written. Each was caught except the one
noted.

.. list-table:: Hand-made model changes
   :header-rows: 1

   * - Change
     - Result
   * - The L2 omits data whenever ``holds_shared`` is set
     - GrantM without data but the S copy is gone
   * - The victim entry answers a snoop with SnpAck
     - L2 data is stale (invariant)
   * - A miss to the line in the victim entry is not held
     - L2 data is stale (invariant)
   * - The L2 writes every PutM
     - directory state does not match the copy (invariant)
   * - The L2 snoops before GrantAck
     - GrantAck without a grant
   * - The L2 writes SnpAckData from sharers too
     - no error, which is rule 5
   * - The ready index ignores the mark
     - younger load returns an older value
   * - Oldest-at-perform is always set
     - flag new but data old
   * - Loads in TAG and DATA are not marked by a snoop
     - younger load returns an older value
   * - An LR restarts the hold while a snoop waits
     - snoop held past its bound
   * - An LR issues while a snoop to its line waits
     - snoop held past its bound
