# Top-level failures

Each case gives the command that reproduces it from the repository root after `make -f dv/tb.mk dv-build`, what the interface requires and what the design did. Add `--log-ports FROM TO` to see the core ports cycle by cycle. Cases marked fixed no longer fail with the current design and are kept as regression notes.

## 1. `ready_index` beyond the LQ tail after a flush (fixed)

- Stimulus A: `build/dv/obj/rdl_tb flush --seed 62 --log-ports 318 327`. At cycle 324 the LQ holds one unretired load at 29, `ready_index` is 29 and the core flushes at the LQ tail (`lq_index` 30, no load discarded).
- Expected: `ready_index` may show the state before the flush only in the cycle after it (interface, Flush), and it never names an entry beyond the LQ tail.
- Seen: `ready_index` is 29 at cycle 325 and jumps to 38 (`{1,6}`) at cycle 326, two cycles after the flush, while the tail is 30. The core retires the load at 29 in cycle 326 on that value.
- Stimulus B: `build/dv/obj/rdl_tb exceptions --seed 71`. The load at LQ 1 writes back a misaligned exception, and at cycle 36 the core retires LQ 0 and flushes at LQ 1.
- Seen: `ready_index` is 2 at cycles 36, 37 and 38, two cycles after the flush that moved the tail to 1.
- Also fails: `flush` seed 61 (cycle 725), `flush_storm` seed 66 (cycle 333), `address_edges` seed 72 (cycle 130), and every one of the 123 runs of `flush`, `flush_storm` and `exceptions` on seeds 400 to 440. The 492 runs of the other random tests on those seeds passed.
- With `--status-grace 2` (the status may be stale for two cycles after a flush) all of these pass, so the value is wrong for exactly one cycle more than the interface allows. The wrong value is not the state before the flush either. With `--status-grace 2`, 274 runs of `flush`, `flush_storm`, `exceptions`, `reset_mid_traffic` and `random_init` on seeds 500 and up, from a random initial state, passed.

## 2. GetS or GetM reuses a `txn_id` before its GrantAck has been taken (settled: allowed, GrantAck is matched by line address)

- Stimulus: `build/dv/obj/rdl_tb backpressure --seed 5`. The snoop response channel is ready 30 % of the time.
- Expected: the interface names the MSHR by `txn_id` for the Get, its grant and its GrantAck, and does not say whether the id may be reused while the GrantAck still waits on the snoop response channel. An L2 that keys transactions by `txn_id` would mismatch.
- Seen: four Gets reuse a `txn_id` whose GrantAck has not yet been transferred. The L2 model accepts this, matches GrantAcks in order and counts the reuses in the test summary. Either the interface should allow it in writing, or the MSHR should stay busy until its GrantAck is taken.

## 3. Response ready high during reset (fixed)

- Stimulus: `build/dv/obj/rdl_tb reset_outputs --seed 1`. `rst_ni` is driven low for five cycles with every input low.
- Expected: every valid and ready output low while `rst_ni` is low and in the first cycle after it rises (interface, Reset).
- Seen: `lsu_l2_resp_ready_o` was high while `rst_ni` was low, from the first evaluation on.

## 4. Snoop ready high (fixed)

- Stimulus: any test. The L2 model never sends a snoop.
- Expected: `lsu_l2_snoop_ready_o` stays low, because the snoop channel is not active in this release (interface, Cluster ports).
- Seen: `lsu_l2_snoop_ready_o` was high in every cycle, also while `rst_ni` was low.

## 5. Upgrade answered with data trips `a_fill_into_invalid` (fixed)

- Stimulus: `build/dv/obj/rdl_tb upgrade --seed 1`. Every GetS is answered with GrantS, so each store to a loaded line sends GetM with `holds_shared` set. Four lines get GrantM_CLEAN, the next four get GrantM with two data beats while the directory still lists the core as a sharer.
- Expected: the interface allows either answer, so both complete without an assertion.
- Seen: `rdl_dc_checker.a_fill_into_invalid` failed at cycle 203, on the first GrantM with data for an upgrade. Every value check passed with `--continue-on-assert`, and with `--clean-upgrades` every test passed. Random tests hit it whenever the L2 model chose GrantM with data for an upgrade.

## 6. `a_line_request_held` on the first miss (fixed)

- Stimulus: `build/dv/obj/rdl_tb bank_conflict --seed 12`, warm-up loads to eight lines.
- Expected: no assertion.
- Seen: `rdl_dc_checker.a_line_request_held` failed at cycle 19, in 13 of 20 tests.

## 7. `LQ ready index outside the queue span` (fixed)

- Stimulus: `build/dv/obj/rdl_tb kernel --trace build/kernels/memcpy_overlap.trace --name memcpy_overlap`.
- Expected: no assertion.
- Seen: the LQ checker assertion `LQ ready index outside the queue span` fired from cycle 121 on, and in 7 of 24 top-level tests. Every value check passed.

## 8. `replay_valid` high in the cycle after a replay flush (fixed)

- Stimulus: `build/dv/obj/rdl_tb replay_low_after_flush --seed 211 --log-ports 245 256`. A store retires in cycle 249, the status names LQ 9 for replay in cycle 252 and the core flushes from LQ 9 in that cycle.
- Expected: `replay_valid` low in the cycle after the flush (interface, Flush).
- Seen: `replay_valid` still named LQ 9 in cycle 253, by then the reloaded load dispatched at the flush pointer. A core that trusted the status would have flushed it a second time.

## 9. Oldest load never completes in the read-back of `rand_large` (fixed)

- Stimulus: `build/dv/obj/rdl_tb rand_large --seed 1008 --log-ports 100000 100080`, also seeds 1035, 1041 and 1051, found by the seed sweep.
- Expected: the oldest load misses, is filled and writes back, because it is exempt from eviction replays.
- Seen: `ready_index` stayed on LQ pointer 52 from about cycle 66,650 until the cycle limit, while younger loads to set 0 missed, evicted each other and were replayed about every 18 cycles. The load waited on an MSHR that never got its turn to evict its victim.
