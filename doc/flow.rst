Implementation flow
===================

Ronda-LSU is synthesized as one block, ``rdl_top``, at the ASAP7 slow corner with a 400 MHz clock (2.5 ns on ``clk_i``). The 32 data and tag RAMs, the two predictor register files and the eight register files that hold the MDP index of the LQ and SQ entries are platform macros that synthesis treats as library cells, and each unit stays a module of its own in the netlist so that flops and area can be counted per unit. Eight instances sit on each chip, so flop count and area are tracked as closely as timing. The tool behind each step is listed in ``tools/README.rst``.

Running the flow
----------------

You run every step from the repository root. ``BUILD`` defaults to ``build``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Command
     - What it does
   * - ``make lint``
     - Verilator with ``-Wall`` and slang on ``rtl/rdl_top.f``, and Verilator again on the simulation file list with the checkers bound
   * - ``make elab``
     - reads the design with the chip rules of synthesis and refuses latches, combinational loops, undriven nets and nets with several drivers
   * - ``make synth``
     - full-size synthesis into ``$(BUILD)/synth``, then a summary of the reports
   * - ``make equiv``
     - proves the synthesis netlist equal to the RTL
   * - ``make pnr``
     - placement and routing of the synthesis netlist with the settings in ``syn/config.mk``, into ``$(BUILD)/pnr``
   * - ``make equiv-routed``
     - proves the routed netlist of ``make pnr`` equal to the RTL
   * - ``make gates-sim``
     - one top-level test of the harness on the synthesis netlist, into ``$(BUILD)/netlist``
   * - ``make gates-reset``
     - the synthesis netlist from an unknown state through reset, with every control output checked

``make synth`` takes about a minute on two threads of an idle machine, and eight to ten minutes on a machine shared with other jobs. It reads the file list in ``RTL_F`` (``rtl/rdl_top.f`` by default), so every synthesizable source must be listed there. The macro simulation models in ``rtl/models`` are never read by synthesis.

By default each unit is built as written, with the ports of its text, so a unit's flop count does not depend on whether its neighbours read all its outputs. Set ``SYNTH_KEEP=used`` to let flops go whose outputs nothing reads in the assembled design, as the layout does. The difference shows fields that are stored but never read.

``make equiv`` needs the netlist of ``make synth`` and the same sources. It fails when a source listed in ``RTL_F`` or the constraints changed after synthesis, when the proof finds a difference, and when the proof is not decided within ``EQ_WALL`` seconds (1,800 by default). Places where the RTL leaves a value open (a read past the end of an array, for example) let the netlist take any value there, and the job prints them.

``make equiv-routed`` needs a finished ``make pnr`` whose netlist came from the current ``make synth``, and the same sources. It keeps the rules of ``make equiv`` (limit ``EQ_ROUTED_WALL``, 1,800 s by default), and ``tools/README.rst`` says how the routed netlist is prepared.

``make pnr`` needs the netlist of ``make synth``. Set ``PNR_TARGET=grt`` to stop after global routing, which is the sensible limit for a two-core machine, and ``PNR_TARGET=finish`` (the default) to go to GDS.

Constraints
-----------

``syn/rdl_top.sdc`` serves synthesis and layout alike.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Constraint
     - Value
   * - clock ``clk_i``
     - 2500 ps, uncertainty 100 ps for setup and 20 ps for hold, transition 20 ps
   * - input delay, every input but ``clk_i``
     - max 1000 ps, min 200 ps
   * - output delay, every output
     - max 1000 ps, min 0 ps
   * - input drive
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 3 fF

The minimum input delay includes the latency of the clock tree, because the logic that drives the inputs sits on the same tree and launches about 170 ps after the source edge at the fast corner. The hold uncertainty is kept at 20 ps, since the setup uncertainty already holds the margin for the layout. A layout with 100 ps for both and a 50 ps minimum input delay inserted over 22,000 hold buffers, mostly on short paths between flops.

The only exception is a false path from ``rst_ni``. Before placement the reset is one unbuffered net that reaches every control flop, so its recovery and removal timing would be meaningless. The block therefore requires that ``rst_ni`` is released synchronously to ``clk_i`` by the reset controller outside it. Data pins are timed from the start.

Synthesis reports
-----------------

``make synth`` writes these files into ``$(BUILD)/synth``. The netlist is a build product and is never committed.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - File
     - Contents
   * - ``rdl_top.v``
     - the netlist, with the units as modules
   * - ``summary.txt``
     - one figure per line as ``name value``: cells, cell area, flops, latches, worst and total negative slack, macro counts and the area of each module
   * - ``flops.tsv``
     - flip-flops per unit
   * - ``worst_paths.tsv``
     - the ten worst setup endpoints with slack, start point and end point
   * - ``results.txt``
     - the tool's own totals (cells, registers, area, slack)
   * - ``area.txt``
     - total cell area in um2, macros included
   * - ``cells.txt``
     - cells and area by module
   * - ``paths_end.txt``
     - up to 500 setup endpoints, worst first, one line each
   * - ``paths.txt``
     - the ten worst setup paths in full, cell by cell
   * - ``estimate.txt``
     - the layout estimate behind the slack figure of the log
   * - ``registers.tsv``
     - every flop, latch and macro by full instance name and cell
   * - ``synth.log``
     - the log of the run

Flops are counted from ``registers.tsv``. A flop belongs to the top-level instance named before the first ``/`` of its name, and a flop without a ``/`` belongs to ``rdl_top`` itself (its port registers and the channel FIFOs, which are flattened into it). Flops of ``u_agu`` whose register name holds ``tag``, ``data`` or ``wb`` as a word count as pipe registers, and the others as AGU control. The summary fails when the flops listed do not add up to the register count of the tool.

Two slack figures are given. The estimate of the layout includes wires, the clock tree and port buffers, and it decides ``synth.setup``. The slacks of the path reports assume ideal clocks and wire loads by fan-out alone before any repair, so they are more pessimistic on high-fanout nets. The summary names the units each of the ten worst paths passes through.

The summary ends with ``TEST`` lines. ``synth.reports`` fails, and ``make synth`` with it, when a report is missing, empty or holds a line that cannot be parsed. The other lines report the design and do not stop the target:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Passes when
   * - ``synth.flop_budget``
     - flops outside the macros total at most 24,000
   * - ``synth.unit_guides``
     - every unit group is within its guide (below)
   * - ``synth.setup``
     - the estimate of the layout meets the clock
   * - ``synth.macros``
     - there are exactly 16 ``fakeram_256x64``, 16 ``fakeram7_64x28`` and 8 ``fakeregfile_32x46``, and 2 ``fakeregfile_64x64`` once the predictor is built

.. list-table:: Flop guides
   :header-rows: 1
   :widths: 50 30 20

   * - Group
     - Instances
     - Guide
   * - load queue
     - ``u_lq``
     - 6,300
   * - store queue
     - ``u_sq``
     - 3,800
   * - store buffer
     - ``u_sb``
     - 2,550
   * - MSHRs, fill and victim buffers
     - ``u_mshr``
     - 2,000
   * - TLB and PMP
     - ``u_tlb``
     - 3,600
   * - cache state, PLRU and pipe registers
     - ``u_dc``, pipe registers of ``u_agu``
     - 2,500
   * - predictor
     - ``u_mdp``
     - 300
   * - retire check
     - ``u_rchk``
     - 600
   * - AGU, coherence and registered ports
     - other ``u_agu`` flops, ``u_coh``, ``u_csr``, ``rdl_top``
     - 1,750

Layout
------

``syn/config.mk`` sets up the stock OpenROAD flow for the asap7 platform. It takes the synthesis netlist through ``SYNTH_NETLIST_FILES``, adds the LEF and Liberty files of the four macro types, and times the WC and BC corners with the macros in both. The block is taken whole, at full size. The die is 280 um square with a 5 um margin, and the placement density is 0.60. The 42 macros take about 13,900 um2, or 20,700 um2 with their 2 um halos, and the standard cells about 24,600 um2 after synthesis. ``make pnr`` prints the worst setup and hold slack, area, utilization and routing faults from the flow's metrics, and ends with ``TEST pnr.setup``, ``TEST pnr.hold`` and ``TEST pnr.routing``, which fail on negative slack, on routing faults and on a run that stopped before routing.

Netlist checks
--------------

Two targets run the synthesis netlist of ``make synth`` in the simulator, with the ASAP7 standard-cell models of the installed platform (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, RVT) and the SRAM models in ``rtl/models``. They belong to the release flow beside ``make equiv`` and ``make pnr``, and ``make test`` does not run them. The netlist keeps the flat ports of ``rdl_top`` with their names and widths, so the harness and the testbench bind to it without a wrapper. The bound checkers of ``rtl/assert`` are not part of these runs, because the names they read do not exist in the netlist.

Every run prints the digest of ``$(BUILD)/synth/sources.sha256`` (the first 16 hex digits of its SHA-256) and copies that file into ``$(BUILD)/netlist``, so a result can be traced to the RTL it was built from. When the tree no longer holds those sources, a note says so and the result holds for the netlist only.

``make gates-sim``
   Builds the C++ harness of ``dv/harness`` on the netlist in ``$(BUILD)/netlist/obj`` and runs each test named in ``GATES_TESTS`` (``rand_small`` by default) with the seed and options of its line in ``dv/tests/top_tests.txt``. Expected values come from the reference model of the harness, as in the RTL runs. Each test ends with ``TEST gates.<name> PASS`` or ``TEST gates.<name> FAIL <reason>``, and a missing result line, a non-zero exit or the time-out of ``GATES_TIMEOUT`` seconds (600 by default) fails. The harness is rebuilt when the netlist or a harness source changes. This simulation has two states, as the RTL runs do, so unknown values are the concern of ``make gates-reset`` alone.

``make gates-reset``
   Runs ``dv/netlist/rdl_top_reset_tb.sv`` on the netlist in four states, with every flop and RAM word unknown at the start. The testbench holds ``rst_ni`` low for 5 clocks with every input at its idle value (valids and readies low, payloads zero, machine mode with bare translation), releases it between two edges and then samples the control outputs in the middle of each of the next 200 cycles. It prints ``TEST gates.reset_known PASS`` when none of them was ever unknown, and otherwise names each output with the number of unknown cycles and the first one. The 200 cycles cover the 64-cycle clear sweep of the predictor, after which ``lsu_core_dispatch_ready_o`` rises. The target then runs the same testbench with ``+skip_reset``, which keeps ``rst_ni`` high. That run must fail, which shows that the check sees an unknown state (``TEST gates.reset_unknown_seen``).

.. list-table:: Control outputs checked by ``make gates-reset``
   :header-rows: 1
   :widths: 45 15 40

   * - Output
     - Bits
     - Meaning
   * - ``lsu_core_dispatch_ready_o``
     - 1
     - dispatch ready
   * - ``lsu_core_lq_tail_o``
     - 6
     - LQ tail with wrap bit
   * - ``lsu_core_sq_tail_o``
     - 6
     - SQ tail with wrap bit
   * - ``lsu_core_wb_valid_o``
     - 2
     - writeback valid of each pipe
   * - ``lsu_core_retire_status_o``, ``ready_index`` (bits 19 to 14)
     - 6
     - retire ready index
   * - ``lsu_core_retire_status_o``, ``replay_valid`` (bit 13)
     - 1
     - replay valid
   * - ``lsu_core_csr_valid_o``
     - 1
     - CSR response valid
   * - ``lsu_ptw_req_valid_o``
     - 1
     - walk request valid
   * - ``lsu_l2_req_valid_o``
     - 1
     - cluster request valid
   * - ``lsu_l2_resp_ready_o``
     - 1
     - cluster response ready
   * - ``lsu_l2_snoop_ready_o``
     - 1
     - snoop ready
   * - ``lsu_l2_sresp_valid_o``
     - 1
     - snoop response valid

The payloads beside them (writeback data, request lines, CSR data and the replay fields) are not judged, because they may stay unknown until their valid is first asserted. The testbench prints how many bits of the cluster request and the writebacks are still unknown at the end.

Flop budget
-----------

The MDP index of every LQ and SQ entry (12 bits) is held in register files rather than flops. It is written at allocation and read by index only, never compared across entries. The ROB tag, the opcode and the SQ boundary stay in flops, because the pipes read them in the AG cycle through the issue picks, and the boundary and opcode are compared across entries. The setter index and the issue color of an LQ entry also stay in flops, because the retire check can write many entries in one cycle and two pipes can write two entries of the same parity, while a 1R1W macro takes one write per cycle.

Each copy (``rdl_rf_pair``) is an even and an odd bank, so that the two allocations of a cycle, which always name one even and one odd entry, need one write port each. A read names one entry and returns it and the next one a cycle later. Each bank is a ``fakeregfile_32x46`` macro, of which 16 (LQ) or 12 (SQ) words and 12 bits are used. The wrapper ``rdl_rf_1r1w`` maps an array to that macro when it is larger than the flop limit that its user gives and fits 32 words of 46 bits. The queues give a limit of 64 bits, so the four-entry build of the proofs keeps its banks in flops with the same registered read. The macro's LEF and Liberty files are listed in ``syn/config.mk``, and its simulation model is ``rtl/models/fakeregfile_32x46.sv``. A macro has one registered read port, so every reader with an address of its own has a copy. The readers and their read times are given below and in the unit pages (``doc/units/rdl_lq.rst``, ``doc/units/rdl_sq.rst``).

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Copy
     - Read address
     - Read time
   * - LQ ``u_head_mdp_index``
     - next head
     - every cycle, for the retire training and the committed entry, which read the head or the entry after it
   * - LQ ``u_collision_mdp_index``
     - replay index, on the predictor's take
     - a cycle after the take, together with the valid of the held collision. The macro output stands in for the load index register of the held collision, so the load index is not part of ``lq_top_collision_o``.
   * - SQ ``u_stage_mdp_index``
     - next stage pointer
     - every cycle, for the two staged stores
   * - SQ ``u_head_mdp_index``
     - head
     - every cycle, for the leave training. The next head is the head or the entry after it, so the commit handshake stays off the read address.

The pipes never read the index, so the info ports of the pipes carry zero in its place. The head and stage copies hold a bypass register per bank (13 flops) that returns a word written on the edge of the read, which the macro leaves unknown. The four copies hold in 8 macros what would otherwise take 684 flops (384 in the LQ, 288 in the SQ and the 12 of the collision register), and they add 79 bypass and parity flops and the bank decode.

Measured figures
----------------

The figures below were measured on commit 5bd6ae3. ``make synth SYNTH_THREADS=4`` ran first, and ``make pnr PNR_CORES=4``, ``make equiv``, ``make gates-reset`` and ``make gates-sim`` then ran on its netlist. ``make equiv-routed`` ran on a copy of that layout. The synthesized sources of release 1.0 (``rtl/rdl_top.f``, every file it lists, and the constraints) are the same as those of 5bd6ae3, which you can check with ``sha256sum --check build/synth/sources.sha256`` after a ``make synth``.

.. list-table:: Synthesis (``make synth``)
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - cells
     - 216,131
   * - cell area, macros included
     - 40,937 um2
   * - flops
     - 23,547 (budget 24,000)
   * - latches
     - 0
   * - macros
     - 16 ``fakeram_256x64``, 16 ``fakeram7_64x28``, 8 ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``
   * - slack by the layout estimate
     - -262 ps, latest path from the DTLB tags ``u_tlb/u_entries.tag_q`` through the TAG stage of ``u_agu`` and the victim choice of ``u_dc`` into the PLRU bits ``u_dc/u_state.plru_q``, over six unit borders
   * - worst slack, ideal clocks
     - -568 ps, from the WB register ``u_agu/u_wb.wb_q`` through the SQ replay pick into ``u_sq/u_pick.issue_ptr_q``, where one WB bit drives the age compares of every load before any repair

.. list-table:: Flops by group (``make synth`` on 5bd6ae3)
   :header-rows: 1
   :widths: 60 20 20

   * - Group
     - Flops
     - Guide
   * - load queue
     - 6,019
     - 6,300
   * - store queue
     - 3,664
     - 3,800
   * - store buffer
     - 2,712
     - 2,550
   * - MSHRs, fill and victim buffers
     - 2,006
     - 2,000
   * - TLB and PMP
     - 3,155
     - 3,600
   * - cache state, PLRU and pipe registers
     - 2,651
     - 2,500
   * - predictor
     - 307
     - 300
   * - retire check
     - 256
     - 600
   * - AGU, coherence and registered ports
     - 2,777
     - 1,750
   * - total
     - 23,547
     - 24,000

Five groups are over their guides: the store buffer, the MSHRs, the cache state with the pipe registers, the predictor and the port group. The cache group holds the 1,764 flops of ``rdl_dc``, with the drain pipeline, and the 887 pipe registers of ``rdl_agu``. The port group holds the port registers of ``rdl_top`` (1,403 flops), 3 other flops of ``rdl_agu``, the coherence agent with its snoop line buffer (573) and the CSR block (798).

.. list-table:: Netlist checks and layout of 5bd6ae3
   :header-rows: 1
   :widths: 24 58 18

   * - Step
     - Result
     - Make target
   * - equivalence
     - equivalent, 42 macros compared at their pins, registers free, from reset, with a limit of 1,800 s
     - ``make equiv``
   * - routed netlist equivalence
     - equivalent, with the clock tree, hold and repair buffers proved as logic, 42 macros compared at their pins, registers free, from reset, in about 250 s with a limit of 1,800 s
     - ``make equiv-routed``
   * - netlist test
     - ``rand_small`` (seed 21) passes in 5,209 cycles, 3,106 writebacks checked against the reference model
     - ``make gates-sim``
   * - reset from unknown
     - all 12 control outputs known in each of 200 cycles after reset, and the run without reset fails as it must
     - ``make gates-reset``
   * - layout, setup
     - +117.7 ps worst slack over the WC and BC corners, no negative slack
     - ``make pnr``
   * - layout, hold
     - +10.5 ps worst slack over both corners, no violation
     - ``make pnr``
   * - layout, area
     - 43,963 um2 of instances, 60.4 % of the core
     - ``make pnr``
   * - layout, routing
     - every net routed, 0 routing rule faults
     - ``make pnr``

The layout meets the clock with margin where the synthesis estimate misses it. The estimate gives each border of a kept unit a guessed share of the period, and its latest path crosses six such borders, while the layout times the block as a whole.

The equivalence job lets the netlist take any value in the places of ``rdl_top`` that the RTL leaves open (an index and a constant). Both checks were seen to fail on a copy of a netlist with two writeback data bits swapped at the port of ``u_agu``. ``rand_small`` failed with a wrong load value, and the equivalence job found the copy not equivalent at ``lsu_core_wb_o[3]``. That copy was made from the netlist of an older tree, and the check was not repeated on 5bd6ae3.

No simulation of the routed netlist was run, and no simulation with cell delays (the netlist runs use no cell timing). The reset check drives idle inputs only, so it says nothing about an input that is unknown during reset.

Timing
------

Several paths are cut in the RTL, none of them by a timing exception:

- The SQ replay pick counts the side-table entry that a leaving store frees as free one cycle later, so the commit handshake of the store buffer does not reach the candidate register. A page-crossing store can wait one cycle longer for its replay. The SQ checker and the unit model apply the same rule.
- The predictor registers the count of deferred reads and of dropped updates before adding it, so both event counters show an event one cycle late (3 flops).
- The SQ keeps the mask of entries at or above the head index in a register, which follows the head on each commit, instead of comparing every index with the head pointer at the start of the picks (22 flops). The checker asserts that the register matches the compare.
- The dispatch port register holds the queues that each op takes, decoded from the opcode at the port, so no decode follows the opcode register (4 flops).
- The side-table take does not test allocation. Allocation never reaches a live entry, which the SQ checker asserts (``a_alloc_fits``).
- The barrier pointers of the LQ select the oldest barrier among the entries that stay, and the oldest barrier of the dispatched pair is registered beside them (20 flops). Every allocated entry is younger than every entry that stays, so the queued barrier is used when there is one, and the dispatched one otherwise. A load or store address issued in the first cycle that the interface allows after its barrier's dispatch is held, and ``barrier_pair`` checks exactly that case.

The slack with ideal clocks can move by several hundred picoseconds between runs of ``make synth`` without a change of the logic, because the synthesis sometimes leaves a full-adder output of the AG address sum driving 42 to 53 loads unbuffered. Read that figure together with the path report.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` lists deliberate one-line faults that the unit tests must catch. Each is applied to a copy of ``rtl/`` in ``$(BUILD)/mutants/<id>``, never to the repository.

``dv/mutants/draw.sh`` draws candidate lines from the files in ``dv/mutants/units.tsv`` with ``shuf`` and a byte stream made from a fixed seed, so the same tree and seed give the same rows. Blank lines, comments, declarations, enum members and port lists are skipped. Each line gets one fault from this fixed list, as far as it applies: ``==`` and ``!=`` swapped, ``&`` and ``|`` (or ``&&`` and ``||``) swapped, a constant plus one, a condition negated, an index plus one, and a signal swapped for a neighbour of the same width (pipe 0 for pipe 1, or a ``_q`` read for its ``_d``). A line counts as control when it holds a condition or assigns a valid, ready, state or similar control signal, and as data otherwise. Draws only add rows. A row is removed only when it does not build or its line is gone.

To draw 30 rows, half of them control::

    dv/mutants/draw.sh -n 30 -c 15 -s ronda-lsu

A share for new logic is drawn from its files alone with ``-f``. The shares for the LQ side of atomics and fences, for split stores with the SQ side table, and for the translated replay path of the AGU were drawn with four rows each, two of them control::

    dv/mutants/draw.sh -n 4 -c 2 -s lq-atomics -f rtl/lq/rdl_lq_issue.sv \
        -f rtl/lq/rdl_lq_status.sv -f rtl/lq/rdl_lq_barrier.sv
    dv/mutants/draw.sh -n 4 -c 2 -s sq-split -f rtl/sq/rdl_sq_cross.sv \
        -f rtl/sq/rdl_sq_commit.sv -f rtl/sq/rdl_sq_fwd.sv -f rtl/sq/rdl_sq_stage.sv
    dv/mutants/draw.sh -n 4 -c 2 -s agu-replay -f rtl/agu/rdl_agu_addr.sv \
        -f rtl/agu/rdl_agu_wb.sv -f rtl/agu/rdl_agu_data.sv

Three rows of the AGU share later left the table: m056 because the AGU target does not build with it, and m053 and m055 because their lines were rewritten. Their places were drawn from the same files with the seeds ``agu-replay-2`` (one data row, m057) and ``agu-replay-3`` (one row of each class, m058 and m059).

Each row gives its unit, file, line, class, operator, old and new text, the make target of its tests and, in ``test``, the test that kills it. A new row has ``-`` there until a run has killed it, and ``run.py --record`` writes the killing test of every killed row into the table. A row that names a test runs that test alone, with ``make test-top DV_TESTS=<name>`` at the top level and ``make test-unit-<unit> UNIT_TESTS=<name>`` in a unit (see :ref:`unit-test-names`). The clean run of a target then runs only the tests that its rows name. A row with ``-`` runs every test of its target, and the clean run of that target does too. New rows are written that way, and so are the survivors that are waived or proved equivalent.

When the named test passes on a row, because a change of the design or of a testbench moved the kill to another test, the row runs every test of its target before it is judged, against a clean run of every test that is made once for the target. When another test kills the row, its detail also names the test of the table, and ``run.py --record`` writes the new killing test into the table. ``run.py --whole`` runs every test of the target for every row and for every clean run.

The test plan (:doc:`verification`) lists every row with its target and the test that killed it.

``dv/mutants/run.py`` runs the rows, or only those of ``--unit`` or ``--id``. It first checks each test target twice. A copy in which every RTL file is broken must fail, so that a target which reads ``rtl/`` of the repository instead of the copy is caught. A clean copy must then pass, and its results are kept: only a test that passed on the clean copy can kill a mutant, so a known failure never counts as a kill. Each row then gets its own copy of the clean tree, build folder included, with the fault applied, and ``make TARGET BUILD=build`` runs in that copy. Because the copy keeps the file times, make rebuilds only the testbenches that read the changed file. When make would rebuild nothing, the row builds from scratch instead, so a test never runs the clean binary. Every target of the table is built on its own first, the top level with ``make dv-build`` and a unit with ``UNIT_TESTS=none``, a name that no run has, so that the unit target builds and lints its testbenches and runs nothing. The rows of a target start as soon as it is built and run beside the tests of the clean copy. A row is judged once the clean run of its target is done, and from then on it stops at its first kill, because no later result can change the verdict. Every result goes to ``$(BUILD)/mutants/results.tsv``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - a test that passed on the clean copy failed, by a check, an assertion or the testbench's cycle watchdog (``TEST mutant.<id> PASS``)
   * - survived
     - every test that passed on the clean copy passed again (``TEST mutant.<id> FAIL survived``)
   * - build-error
     - a test failed with a reason that starts with ``build``, or the target stopped before every test had reported
   * - timeout
     - the wall-clock limit of the row was reached, or a single run of the target was stopped by its own wall-clock limit
   * - stale
     - the old text is neither at its line nor exactly once elsewhere in its file
   * - not-run
     - the target passed on the broken copy, printed no passing test on the clean copy or timed out there

A single run counts as timed out when its reason contains ``time-out``, ``timeout``, ``timed out`` or ``exit status 124`` (the status of ``timeout``), and does not name the cycle watchdog. The clean run of a target may take four times ``--timeout`` (900 s by default). A row starts before the clean run of its target has ended, so it may take as long as the clean run may. A target without a build step of its own would queue its rows after its clean run, and each row would then get twice the time of the clean run, but at least ``--timeout``.

Rows and checks run ``--jobs`` at a time, by default half the cores that the process may use (``nproc``), because every build and simulation inside them runs on two threads. The targets with the most rows start first, the top level ahead of the units, and the rows of each target are queued as soon as it is built. Within a target the rows that run every test are queued first, because they take longest. The top-level target is the longest, so it runs with ``DV_JOBS`` set to the job count (at least two) and simulates that many tests at once.

A row names its line by number and text. When an edit moves the line, ``run.py`` finds the text if it occurs exactly once in the file and says so, and ``run.py --stale`` lists the rows that moved or are gone. ``run.py --renumber`` writes the new numbers of the moved rows into the table. A line whose text occurs more than once must be renumbered by hand.

Only a kill counts as a pass. A test target must therefore build into ``$(BUILD)``, list every file its testbench reads among the prerequisites of its build, print one ``TEST`` line per run under a name that stays the same from one copy to the next and from a pass to a failure, run only the named results when ``UNIT_TESTS`` is set (a unit target), and report a wall-clock time-out with one of the words above.

Test run time
-------------

``make test`` runs its targets on every core of the machine, as counted by ``nproc``. The mutants start at once with ``MUTANT_JOBS`` jobs of their own. The other targets share ``TEST_JOBS`` slots in one ``make -j`` run, in the order of ``TEST_ORDER``: the kernel traces (``make kernels``), then the targets of ``TEST_LONG``, which take longest, then the rest. ``test-top`` builds the harness in its own slot. The other targets that run the harness (the kernels) start after ``test-top`` has finished and the traces are built, so the harness and the traces are built once. Note that make starts a target that waited for another only after every target queued meanwhile, so the first target of ``TEST_LONG`` must not wait for anything. ``make test`` prints when each target starts and how many seconds it took, and each target writes its output to ``$(BUILD)/logs/<target>.log``. ``.ci/run`` runs ``make lint`` and ``make elab`` beside ``make test``, and must finish within 30 minutes on a machine with eight cores.

The mutants and the other targets get half the cores each, because every build and simulation inside a job uses two threads. A mutant row runs one test and spends most of its time rebuilding the testbench that reads the changed file. The top-level tests run ``DV_JOBS`` simulations at once inside their slot, one for each core, because they finish last and then have the machine to themselves. You can set these variables on the command line:

.. list-table::
   :header-rows: 1
   :widths: 18 32 50

   * - Variable
     - Default
     - Meaning
   * - ``MUTANT_JOBS``
     - half the cores, at least one
     - rows and checks of ``dv/mutants/run.py`` at once
   * - ``TEST_JOBS``
     - half the cores, at least one
     - slots of the other targets
   * - ``DV_JOBS``
     - every core
     - top-level simulations at once inside ``test-top``
   * - ``TEST_LONG``
     - ``test-top``, the longest proofs and the longest unit targets
     - targets that start first, in this order
   * - ``UNIT_TESTS``
     - empty
     - result names of the unit runs to run, every run when empty

The LQ unit testbench is compiled without optimization. Verilator expands the tasks of the testbench at every call in its initial process, which gives one C++ function of about 100,000 lines. The compiler took about 470 s on that file at ``-O1`` and 25 s at ``-O0``, and the 15 runs take about 85 s at ``-O0`` against 27 s at ``-O1``, so the unoptimized build is far quicker in ``make test`` and in every mutant row of the LQ, which recompiles that function whenever the fault changes the text that Verilator writes for it. Verilator keeps a task as a function of its own only when it reads no variable of the module, which none of these tasks meets.

.. _unit-test-names:

Running named unit tests
~~~~~~~~~~~~~~~~~~~~~~~~

Every unit target takes ``UNIT_TESTS``, a list of result names as the target prints them on its ``TEST`` lines, and runs only the runs with those names. Names of other units are skipped, so that one list can serve several targets, and the lint step of a target runs in every case. For example::

    make test-unit-lq UNIT_TESTS="lq.full_queue.seed1 lq.random.seed1"

A unit target given no name of its own builds and lints its testbenches and runs nothing. The result names have these forms:

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Target
     - Result name
     - Example
   * - ``test-unit-agu``
     - ``agu.<case>``, and ``agu.random_seed<n>`` for the random case, which ``agu.random`` selects with every seed
     - ``agu.random_seed2``
   * - ``test-unit-dc``
     - ``dc.<case>.seed<n>``
     - ``dc.snoop_states.seed5``
   * - ``test-unit-lq``
     - ``lq.<case>.seed<n>``
     - ``lq.full_queue.seed1``
   * - ``test-unit-mdp``
     - ``mdp.<case>``
     - ``mdp.three_ports``
   * - ``test-unit-mshr``
     - ``mshr.<case>.seed<n>``
     - ``mshr.single.seed11``
   * - ``test-unit-rchk``
     - ``rchk.<case>``, one result for all three seeds
     - ``rchk.random``
   * - ``test-unit-sb``
     - ``sb.<case>.seed<n>``
     - ``sb.fences.seed1``
   * - ``test-unit-sq``
     - ``sq.<case>.seed<n>``
     - ``sq.random_traffic.seed1``
   * - ``test-unit-tlb``
     - ``tlb.<case>``, and ``tlb.random_seed<n>`` for the random case, which ``tlb.random`` selects with every seed
     - ``tlb.perm``

Harness builds
~~~~~~~~~~~~~~

The harness is built in two parts by ``dv/tb.mk``. Verilator writes the model's C++ into ``$(BUILD)/dv/obj``, and the harness sources are compiled on their own into ``$(BUILD)/dv/harness``, against a copy of the model's top header in ``$(BUILD)/dv/include``. That copy is replaced only when its text changes, which happens only when the ports of ``rdl_top`` change. The model's makefile then compiles the model and links it with the harness objects. A change of the RTL therefore recompiles the model alone, and a change of the harness recompiles the harness files that include it. Only ``main.cpp`` reads the coverage switch, so every other harness object is the same with and without counters.

The C++ of both parts is compiled through ccache when it is installed (``.ci/run`` installs it). The cache is ``$(BUILD)/ccache``, so a fresh clone starts cold, and every mutant copy of one run uses the cache of that run. ``CCACHE_BASEDIR`` is the root of each tree, and the harness is compiled from that root with relative paths, so the harness objects of one copy hash like those of another. A mutant row starts from the clean build of its target, with the file times kept, so only the testbenches that read the changed file are rebuilt. In a top-level row the harness objects are already up to date and are linked as they are. The model is compiled again, but ccache serves most of its files, because the one-line change of a row leaves most of them as they were.

The time of a rebuild is set by the model files that Verilator writes differently after the change. For some lines that is a few files, and for others most of the model, because Verilator then renumbers its temporaries across the model.
