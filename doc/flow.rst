Implementation flow
===================

Ronda-LSU is synthesized as one block, ``rdl_top``, at the ASAP7 slow corner with a 400 MHz clock (2.5 ns on ``clk_i``). The 40 data and tag RAMs, the two predictor register files and the eight register files that hold the MDP index of the LQ and SQ entries are platform macros that synthesis treats as library cells, and each unit stays a module of its own in the netlist so that flops and area can be counted per unit. Eight instances sit on each chip, so flop count and area are tracked as closely as timing. The tool behind each step is listed in ``tools/README.rst``.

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
   * - ``make pnr-check``
     - the slack of each corner and the routed nets of the finished layout, also run at the end of ``make pnr``
   * - ``make equiv-routed``
     - proves the routed netlist of ``make pnr`` equal to the RTL
   * - ``make gates-sim``
     - one top-level test of the harness on the synthesis netlist, into ``$(BUILD)/netlist``
   * - ``make gates-reset``
     - the synthesis netlist from an unknown state through reset, with every control output checked

``make synth`` reads the file list in ``RTL_F`` (``rtl/rdl_top.f`` by default), so every synthesizable source must be listed there. The macro simulation models in ``rtl/models`` are never read by synthesis.

By default each unit is built as written, with the ports of its text, so a unit's flop count does not depend on whether its neighbours read all its outputs. Set ``SYNTH_KEEP=used`` to let flops go whose outputs nothing reads in the assembled design, as the layout does. The difference shows fields that are stored but never read.

``make equiv`` needs the netlist of ``make synth`` and the same sources. It fails when a source listed in ``RTL_F`` or the constraints changed after synthesis, when the proof finds a difference, and when the proof is not decided within ``EQ_WALL`` seconds (1,800 by default). Places where the RTL leaves a value open (a read past the end of an array, for example) let the netlist take any value there, and the job prints them.

``make equiv-routed`` needs a finished ``make pnr`` whose netlist came from the current ``make synth``, and the same sources. It keeps the rules of ``make equiv`` (limit ``EQ_ROUTED_WALL``, 1,800 s by default), and ``tools/README.rst`` says how the routed netlist is prepared.

``make pnr`` needs the netlist of ``make synth``. Set ``PNR_TARGET=grt`` to stop after global routing, which is the sensible limit for a two-core machine, and ``PNR_TARGET=finish`` (the default) to go to GDS.

Constraints
-----------

``syn/rdl_top.sdc`` holds the constraints of the block, and the layout and the timing of the routed design read it alone. Synthesis reads it and then ``syn/rdl_top_synth.sdc``, which adds the one exception.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Constraint
     - Value
   * - clock ``clk_i``
     - 2500 ps, uncertainty 100 ps for setup and 20 ps for hold, transition 20 ps
   * - input delay, every input but ``clk_i``, ``rst_ni`` included
     - max 1000 ps, min 200 ps
   * - output delay, every output
     - max 1000 ps, min -190 ps
   * - input drive, ``rst_ni`` included
     - ``BUFx2_ASAP7_75t_R``
   * - output load
     - 3 fF

The minimum delays at the ports assume that the blocks on both sides of the LSU sit on the same clock tree, with about 170 ps of latency at the fast corner. A neighbour then launches its data 170 ps after the source edge, and its flop adds about 30 ps of clock-to-output delay, which gives the minimum input delay of 200 ps. A neighbour also captures 170 ps after the source edge and needs about 20 ps of hold time there, so an output of the LSU must not change until 190 ps after the edge, which is the minimum output delay of -190 ps. The fast-corner hold time of the positive-edge flops of the library is at most 18 ps at data and clock slews up to 40 ps. If you place the LSU beside blocks with a shorter tree latency, or with flops that need more hold time, you must give their figures in ``syn/rdl_top.sdc``. The hold uncertainty is kept at 20 ps, because 100 ps with a 50 ps minimum input delay made the layout insert over 22,000 hold buffers.

``rst_ni`` is asynchronous at the flops, and its release must be synchronous to ``clk_i`` outside the block. It comes from a flop on the same clock tree, so it has the input delays of the data inputs, and the layout and the final timing check its recovery and removal at every reset pin at both corners. Synthesis, and the layout from the floorplan through placement (``syn/rdl_top_reset_untimed.tcl``), treat it as a false path, because until placement has buffered it the reset is one net that reaches about 3,700 flops, and timing it there only upsizes cells. The clock tree stage removes the exception (``syn/rdl_top_reset_timed.tcl``), so the clock tree repair, routing and the final timing check its recovery and removal. Data pins are timed from the start.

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
     - there are exactly 16 ``fakeram_256x64``, 24 ``fakeram7_64x28`` (a tag copy of eight ways for each of the three pipes) and 8 ``fakeregfile_32x46``, and 2 ``fakeregfile_64x64`` once the predictor is built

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

``syn/config.mk`` sets up the stock OpenROAD flow for the asap7 platform. It takes the synthesis netlist through ``SYNTH_NETLIST_FILES``, adds the LEF and Liberty files of the four macro types, and times the WC and BC corners with the macros in both. The block is taken whole, at full size. The die is 280 um square with a 5 um margin, and the placement density is 0.60. The 50 macros take about 14,600 um2, or 22,200 um2 with their 2 um halos, and placement starts with about 30,900 um2 of standard cells. ``make pnr`` prints the worst setup and hold slack, area, utilization and routing faults from the flow's metrics, and ``TEST pnr.setup``, ``TEST pnr.hold`` and ``TEST pnr.routing``, which fail on negative slack, on routing faults and on a run that stopped before routing. The metrics give one slack over both corners, so a run to ``finish`` ends with ``make pnr-check``, which times the final layout with its extracted parasitics at each corner (``TEST pnr.corners``). ``TEST pnr.reset_release`` gives the worst recovery and removal slack of each corner with its pin, and fails on a negative slack or on a corner where no such check was found. ``TEST pnr.nets`` fails when a signal net that joins two or more pins has no wire. ``make pnr-check`` fails when any of the three fails.

Netlist checks
--------------

``make gates-sim`` and ``make gates-reset`` run the synthesis netlist in the simulator, with the ASAP7 standard-cell models of the installed platform (``$FLOW_HOME/platforms/asap7/verilog/stdcell``, RVT) and the SRAM models in ``rtl/models``. They belong to the release flow with ``make equiv`` and ``make pnr``, outside ``make test``. The netlist keeps the flat ports of ``rdl_top``, so the harness binds to it without a wrapper, but the bound checkers of ``rtl/assert`` are left out, because the names they read are gone. Every run prints the digest of ``$(BUILD)/synth/sources.sha256`` and copies the file into ``$(BUILD)/netlist``, so a result can be traced to its RTL, and says so when the tree no longer holds those sources.

``make gates-sim``
   Builds the harness on the netlist in ``$(BUILD)/netlist/obj`` and runs each test of ``GATES_TESTS`` (``rand_small`` by default) with the seed and options of its line in ``dv/tests/top_tests.txt``, each under ``GATES_TIMEOUT`` seconds (600 by default). The simulation has two states, so unknown values are left to ``make gates-reset``.

``make gates-reset``
   Runs ``dv/netlist/rdl_top_reset_tb.sv`` in four states with every flop and RAM word unknown. It holds ``rst_ni`` low for 5 clocks with idle inputs, releases it between two edges and samples the control outputs below once a cycle until the end of the run. After release the testbench selects the basic predictor mode and waits for the 64-cycle predictor sweep. It then runs two passes of a loop of 16 operations, which commits FENCE, FENCE.TSO, LR, SC, AMO and SFENCE.VMA in LQ entries that no load has used, each kind once alone in retire slot 0 and once in slot 1 behind a store. Last come four stores, each with a younger load whose predictor index aliases that of a committed fence, and the first of these loads reads ahead of a store to its bytes, replays and is dispatched again. Then six stores run in basic mode and six more after a switch to aggressive mode. Each is dispatched with a younger load whose address is issued 24 cycles ahead of the store address, and in those cycles the load may perform only when its color is no higher than the global color. Four of the loads alias the predictor index of a committed FENCE, FENCE.TSO, SC or AMO and two use other indexes, and the three that read bytes of their store replay when they perform early and are dispatched again. A small L2 in the testbench answers GetS with GrantE, GetM with GrantM and PutM with PutAck. Every step waits at most 400 cycles, and the check runs on for 100 quiet cycles after the last retire. ``TEST gates.reset_known`` fails and names every output that was ever unknown, and it also fails when a step of the traffic was not reached. The SRAM and register file models of ``rtl/models`` make every word that an access with an unknown enable or address may write unknown, so an unknown state that reaches a macro only through its write enable is carried on to the outputs. A second run with ``+skip_reset`` must fail (``TEST gates.reset_unknown_seen``), which shows that the check sees an unknown state.

.. list-table:: Control outputs checked by ``make gates-reset``
   :header-rows: 1
   :widths: 45 15 40

   * - Output
     - Bits
     - Meaning
   * - ``lsu_core_dispatch_ready_o``
     - 1
     - dispatch ready
   * - ``lsu_core_lq_tail_o``, ``lsu_core_sq_tail_o``
     - 6 each
     - tails with wrap bit
   * - ``lsu_core_wb_valid_o``
     - 3
     - writeback valid of the three pipes
   * - ``lsu_core_retire_status_o``, ``ready_index`` (bits 19 to 14) and ``replay_valid`` (bit 13)
     - 7
     - retire status
   * - ``lsu_core_csr_valid_o``, ``lsu_ptw_req_valid_o``
     - 1 each
     - CSR response and walk request valid
   * - ``lsu_l2_req_valid_o``, ``lsu_l2_resp_ready_o``, ``lsu_l2_snoop_ready_o``, ``lsu_l2_sresp_valid_o``
     - 1 each
     - cluster valids and readies

The payloads are not judged, because they may stay unknown until their valid is first asserted, and the testbench prints how many bits of them are still unknown at the end.

Flop budget
-----------

The MDP index of every LQ and SQ entry (12 bits) is held in register files rather than flops, because it is written at allocation and read by index only. The fields that the pipes read in AG or that are compared across entries, and the LQ setter index and issue color, which can be written in many entries in one cycle, stay in flops. Each copy (``rdl_rf_pair``) is an even and an odd bank, because the two allocations of a cycle always name one even and one odd entry, and a read returns an entry and the next one a cycle later. ``rdl_rf_1r1w`` maps a bank to a ``fakeregfile_32x46`` macro when it is larger than its user's flop limit (64 bits for the queues, so the four-entry proof builds keep flops) and fits 32 words of 46 bits. A macro has one registered read port, so each reader with its own address has a copy of its own. :doc:`units/rdl_lq` and :doc:`units/rdl_sq` give the copies, their readers and their bypass registers. The four copies hold in 8 macros what would take 684 flops, and add 79 bypass and parity flops.

Measured figures
----------------

The figures below were measured on commit 6bf2e18, whose RTL logic, constraints and layout settings are those of this tree. Since then, only the bound checkers, which synthesis does not read, and one comment have changed under ``rtl/``. ``make synth SYNTH_THREADS=3`` ran first, and ``make pnr PNR_CORES=4`` (which ends with ``make pnr-check``), ``make gates-reset``, ``make equiv``, ``make equiv-routed`` and ``make gates-sim`` then ran on its netlist and layout.

.. list-table:: Synthesis (``make synth``)
   :header-rows: 1
   :widths: 40 60

   * - Figure
     - Value
   * - cells
     - 245,311
   * - cell area, macros included
     - 45,270 um2
   * - flops
     - 23,914 (budget 24,000)
   * - latches
     - 0
   * - macros
     - 16 ``fakeram_256x64``, 24 ``fakeram7_64x28``, 8 ``fakeregfile_32x46``, 2 ``fakeregfile_64x64``
   * - slack by the layout estimate
     - -151 ps
   * - worst slack, ideal clocks
     - -383 ps, from the load barrier register ``u_lq/u_barrier.queued_load_valid_q`` into the bank yield bits of ``u_agu/u_tag``

.. list-table:: Flops by group (``make synth``)
   :header-rows: 1
   :widths: 60 20 20

   * - Group
     - Flops
     - Guide
   * - load queue
     - 6,019
     - 6,300
   * - store queue
     - 3,673
     - 3,800
   * - store buffer
     - 2,720
     - 2,550
   * - MSHRs, fill and victim buffers
     - 2,006
     - 2,000
   * - TLB and PMP
     - 3,244
     - 3,600
   * - cache state, PLRU and pipe registers
     - 3,127
     - 2,500
   * - predictor
     - 307
     - 300
   * - retire check
     - 256
     - 600
   * - AGU, coherence and registered ports
     - 2,562
     - 1,750
   * - total
     - 23,914
     - 24,000

Five groups are over their guides: the store buffer, the MSHRs, the cache state with the pipe registers, the predictor and the port group. The cache group holds the 1,806 flops of ``rdl_dc`` and the 1,321 pipe registers of ``rdl_agu``, which stage three pipes. The port group holds the port registers of ``rdl_top`` (1,401 flops), 3 other flops of ``rdl_agu``, the coherence agent (359), which has no snoop line buffer, and the CSR block (799). Against release 1.0 the tree has 367 more flops and 8 more tag macros.

The ten worst paths with ideal clocks (-383 to -340 ps) all start at the load barrier register ``u_lq/u_barrier.queued_load_valid_q``, which holds fresh loads in AG. Two end in the bank yield bits of ``u_agu/u_tag``, six in the snoop and eviction tag set register ``u_dc/tag_set_tag_q`` and two at the enable of pipe 1's tag copy macros.

.. list-table:: Netlist checks and layout
   :header-rows: 1
   :widths: 24 58 18

   * - Step
     - Result
     - Make target
   * - equivalence
     - equivalent, 50 macros compared at their pins, in 220 s with a limit of 1,800 s
     - ``make equiv``
   * - routed netlist equivalence
     - equivalent, with the clock tree, hold and repair buffers proved as logic, in 341 s
     - ``make equiv-routed``
   * - routed netlist with a planted fault
     - not equivalent (exit 1) with an inverter in place of the output buffer of ``lsu_core_wb_valid_o[2]``, and the check named that output, in 1,203 s. This ran on the layout of ce6420e, whose RTL differs from this tree in two selects of ``rdl_tlb_walk`` and ``rdl_dc``.
     - ``make equiv-routed``
   * - netlist test
     - ``rand_small`` (seed 21) passes in 5,175 cycles with 3,076 writebacks checked against the reference model
     - ``make gates-sim``
   * - reset from unknown
     - all 12 control outputs, the three writeback valids among them, known in every cycle of the 995-cycle traffic with fences, atomics and color-held loads and the quiet cycles after it, and the run without reset fails as it must
     - ``make gates-reset``
   * - layout, setup
     - +10.3 ps at WC and +863.0 ps at BC
     - ``make pnr-check``
   * - layout, hold
     - +48.6 ps at WC and +7.6 ps at BC
     - ``make pnr-check``
   * - layout, recovery and removal of ``rst_ni``
     - recovery +504.1 ps at WC and +989.3 ps at BC, removal +168.7 ps at WC and +153.6 ps at BC, 3,738 reset pins
     - ``make pnr-check``
   * - layout, area
     - 48,952 um2 of instances, 67.2 % of the core
     - ``make pnr``
   * - layout, routing
     - 286,204 signal nets, each with a wire, 0 routing rule faults
     - ``make pnr``, ``make pnr-check``

The layout kept the die, halo and density of ``syn/config.mk``, and little area is left at this die size for more cells. The estimate of synthesis misses the clock where the layout meets it, because the estimate gives each border of a kept unit a guessed share of the period, while the layout times the block as a whole.

No routed netlist and no cell delays were simulated.

Timing
------

Several paths are cut in the RTL, none of them by a timing exception:

- The SQ replay pick counts the side-table entry that a leaving store frees as free one cycle later, so the commit handshake of the store buffer does not reach the candidate register. A page-crossing store can wait one cycle longer for its replay. The SQ checker and the unit model apply the same rule.
- The predictor registers the count of deferred reads and of dropped updates before adding it, so both event counters show an event one cycle late (3 flops).
- The SQ keeps the mask of entries at or above the head index in a register, which follows the head on each commit, instead of comparing every index with the head pointer at the start of the picks (22 flops). The checker asserts that the register matches the compare.
- The dispatch port register holds the queues that each op takes, decoded from the opcode at the port, so no decode follows the opcode register (4 flops).
- The side-table take does not test allocation. Allocation never reaches a live entry, which the SQ checker asserts (``a_alloc_fits``).
- The barrier pointers of the LQ select the oldest barrier among the entries that stay, and the oldest barrier of the dispatched pair is registered beside them (20 flops). Every allocated entry is younger than every entry that stays, so the queued barrier is used when there is one, and the dispatched one otherwise. A load or store address issued in the first cycle that the interface allows after its barrier's dispatch is held, and ``barrier_pair`` checks exactly that case.

The slack with ideal clocks can move by several hundred picoseconds between runs of ``make synth`` without a change of the logic, because a full-adder output of the AG address sum is sometimes left driving 42 to 53 loads unbuffered.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` lists deliberate one-line faults that the tests must catch, and :doc:`verification` lists its rows. Each row gives its unit, file, line, class, operator, old and new text, the make target of its tests and, in ``test``, the test that kills it, or ``-``. Each is applied to a copy of the tree in ``$(BUILD)/mutants/<id>``, never to the repository.

Drawing rows
~~~~~~~~~~~~

``dv/mutants/draw.sh`` draws candidate lines from the files of ``dv/mutants/units.tsv`` with ``shuf`` and a byte stream made from a seed, so the same tree and seed give the same rows. Blank lines, comments, declarations, enum members and port lists are skipped. Each line gets one fault, as far as it applies: ``==`` and ``!=`` swapped, ``&`` and ``|`` (or ``&&`` and ``||``) swapped, a constant plus one, a condition negated, an index plus one, or a signal swapped for a neighbour of the same width (pipe 0 for pipe 1, a ``_q`` read for its ``_d``). A line is control when it holds a condition or assigns a valid, ready, state or similar signal, and data otherwise. A share for new logic is drawn from its files alone with ``-f``::

    dv/mutants/draw.sh -n 30 -c 15 -s ronda-lsu
    dv/mutants/draw.sh -n 4 -c 2 -s sq-split -f rtl/sq/rdl_sq_cross.sv -f rtl/sq/rdl_sq_commit.sv

Draws only add rows. A row is removed only when it does not build or its line is gone, and the table's header records each such change.

Running rows
~~~~~~~~~~~~

``dv/mutants/run.py`` runs the rows, or those of ``--unit`` or ``--id``. It first checks each target twice. A copy in which every RTL file is broken must fail, which catches a target that reads the repository's ``rtl/`` instead of the copy, and a clean copy must pass. Only a test that passed on the clean copy can kill a mutant, so a known failure never counts as a kill. Each row then gets its own copy of the clean tree, build folder included and file times kept, so make rebuilds only the testbenches that read the changed file. When make would rebuild nothing, the row builds from scratch, so a test never runs the clean binary. Each target is built on its own first (``make dv-build``, or a unit target with ``UNIT_TESTS=none``), and its rows start as soon as it is built. A row is judged once the clean run of its target is done, and stops at its first kill. Results go to ``$(BUILD)/mutants/results.tsv``.

A row that names a test runs that test alone (``make test-top DV_TESTS=<name>``, ``make test-unit-<unit> UNIT_TESTS=<name>``, see :ref:`unit-test-names`), and the clean run of a target runs only the tests its rows name. A row with ``-`` runs every test of its target, and so do new rows and the waived or proved survivors. When the named test passes on a row, the row runs every test of its target before it is judged, and a kill by another test is reported with both names. ``run.py --record`` writes the killing test of each killed row into the table, and ``run.py --whole`` runs every test for every row.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Result
     - Meaning
   * - killed
     - a test that passed on the clean copy failed by a check, an assertion or the cycle watchdog (``TEST mutant.<id> PASS``)
   * - survived
     - every such test passed again (``TEST mutant.<id> FAIL survived``)
   * - build-error
     - a test failed with a reason that starts with ``build``, or the target stopped before every test had reported
   * - timeout
     - the row's wall-clock limit was reached, or a run was stopped by its own limit
   * - stale
     - the old text is neither at its line nor exactly once elsewhere in its file
   * - not-run
     - the target passed on the broken copy, or printed no passing test or timed out on the clean copy

A run counts as timed out when its reason contains ``time-out``, ``timeout``, ``timed out`` or ``exit status 124`` and does not name the cycle watchdog. The clean run of a target may take four times ``--timeout`` (900 s by default), and a row as long as the clean run may. Rows run ``--jobs`` at a time, by default half the cores (``nproc``), because every build and simulation inside them uses two threads. The targets with the most rows start first, the top level ahead of the units, which then simulates ``DV_JOBS`` tests at once, and within a target the rows that run every test come first.

When an edit moves a line, ``run.py`` finds its text if it occurs exactly once in the file. ``run.py --stale`` lists the rows that moved or are gone, and ``run.py --renumber`` writes the new numbers into the table. A line whose text occurs more than once must be renumbered by hand.

A test target must build into ``$(BUILD)``, list every file its testbench reads among its prerequisites, print one ``TEST`` line per run under a name that stays the same across copies and outcomes, run only the named results when ``UNIT_TESTS`` is set, and report a wall-clock time-out with one of the words above.

Test run time
-------------

``make test`` runs its targets on every core counted by ``nproc``, and each target writes its output to ``$(BUILD)/logs/<target>.log``. The mutants start at once with ``MUTANT_JOBS`` jobs of their own. The other targets share ``TEST_JOBS`` slots in the order of ``TEST_ORDER``: the kernel traces, then the targets of ``TEST_LONG``, then the rest. ``test-top`` builds the harness in its own slot, and the kernel targets start after it, so the harness and the traces are built once. Note that make starts a target that waited for another only after every target queued meanwhile, so the first target of ``TEST_LONG`` must wait for nothing. ``.ci/run`` runs ``make lint`` and ``make elab`` beside ``make test`` and must finish within 30 minutes on eight cores.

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

The LQ unit testbench is compiled without optimization. Verilator expands its tasks at every call into one C++ function of about 100,000 lines, which takes far longer to compile at ``-O1`` than the runs save, and every LQ mutant row recompiles it.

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

``dv/tb.mk`` builds the harness in two parts. Verilator writes the model into ``$(BUILD)/dv/obj``, and the harness sources are compiled on their own into ``$(BUILD)/dv/harness`` against a copy of the model's top header, which is replaced only when the ports of ``rdl_top`` change. A change of the RTL therefore recompiles the model alone. Only ``main.cpp`` reads the coverage switch. Both parts are compiled through ccache when it is installed, with the cache in ``$(BUILD)/ccache``, ``CCACHE_BASEDIR`` at the root of each tree and relative paths, so the mutant copies of one run share it. How much of the model a row recompiles depends on how many files Verilator writes differently, which can be most of them when it renumbers its temporaries.
