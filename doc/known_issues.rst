==========================
Morehead-JSE known issues
==========================

1 State of the revision
=======================

Every unit of the requirements is built on both builds. The issues that
remain are listed here, each with its reason: targets that are missed,
tests that fail, checks that are waived or have not run, features that are
not built and weaknesses found by probes or by reasoning.

The failing tests are also listed one a line in ``dv/known_failures.txt``,
which the test runner and the coverage report read. A line holds the build
variant and test, the message the failing line of the log must contain and
the reason, separated by bars (test plan, section 4). A listed test is run
and reported. Its failure does not fail ``make test`` when the failing line
matches the expected message, and any other failure of it does.

Every figure below names the revision it was measured on. The runs of
``make regress`` on revision 69620a2 and of ``.ci/run`` on revision de894ed
differ from the present RTL only in how the memory port names its control
clients and counts a read's blocks (bfde679, no change of behaviour), on
which ``.ci/run`` passed in 25 min 32 s.

2 Missed targets
================

The targets that are missed or not yet shown to be met, with the last
figure measured and the make target that measures it, are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 18 14 14 18 36

   * - Target
     - Test
     - Last figure
     - Make target
     - Reason
   * - 3.0 probes a cycle with 8-byte keys on every key set, large build
     - ``top/probe_rate_k8_s4``
     - 2.989 on 69620a2
     - ``make regress``
     - Missed by 0.011 on the key set of ``+key_seed=4``. The same run
       gives 3.212 on the default key set and 3.073 to 3.220 on the three
       others. The key set gave 3.003 on a4d7b12, before the write floors
       of one a slot, the chain engine room and the outer scan marks. Not
       traced
   * - 3.0 probes a cycle with 12-byte keys, large build
     - ``top/probe_rate_k12``
     - 2.746 on 69620a2
     - ``make regress``
     - Chain node reads held their read ID 220 to 230 cycles and column
       reads 225 to 315 on e8ae25c. The two clients can hold 60 of the 64
       read IDs, because the other clients' floors stay reserved, and about
       64 are needed at 3.0 probes a cycle. The chain engine fills, and the
       column reader waits for destination credit
   * - 3.0 probes a cycle with 16-byte keys, large build
     - ``top/probe_rate_k16``
     - 2.411 on 69620a2
     - ``make regress``
     - The read channel carried 0.87 beats a cycle on 626cb02. Sixteen
       bytes of key and about 8.3 bytes of node reads a probe allow about
       2.6 probes a cycle, and about 74 read IDs would be needed at 3.0
   * - 3.0 probes a cycle as a full outer join, scan included, large build
     - ``top/probe_rate_full``, ``top/probe_rate_full_s1`` to
       ``top/probe_rate_full_s4``
     - 2.582 on the default key set and 2.428 to 2.584 on the four other
       key sets, on 69620a2
     - ``make regress``
     - The log scan reads the chain log in 1 KiB bursts but is bound by the
       40 chain engine entries it may hold, one a node for about 230
       cycles. Reading the log took at least 1,526 cycles of the read
       channel on 626cb02, so a faster scan alone would give about 2.8 on
       the default key set. The key sets are those of
       ``probe_rate_k8_s1`` to ``probe_rate_k8_s4``, and the lowest figure
       is on the key set with the most chain node reads
   * - One probe a cycle, small build (test plan, section 2)
     - ``top_small/probe_rate_k8``, ``top_small/probe_rate_k12``,
       ``top_small/probe_rate_k16``, ``top_small/probe_rate_full``
     - 0.993 with 8-byte keys, 0.990 with 12 and 16, and 0.946 as a full
       outer join (0.945 to 0.949 on the key sets of
       ``probe_rate_full_floor`` and ``probe_rate_full_floor_s1`` to
       ``_s5``), on 69620a2
     - ``make test`` (``probe_rate_k8``), ``make regress``
     - Latency at the start and drain at the end cost about 0.35% of the
       run. The rest is lost inside the probe stream and was not found. As
       a full outer join the probe phase ended about 2,380 cycles after its
       last beat entered the table on 2d77d59, bound by the log scan's 24
       chain engine entries (architecture, section 8.4). Within the probe
       stream its slot was closed for walk places in about 340 cycles, and
       its input queue stage was empty in about 770 more. The run made no
       chain node read beyond the model's, so no walk or scan node was read
       again. The revision of the 0.35% figure is not recorded
   * - Stall of at most 32 cycles for a commit, differential measure, both
       builds
     - ``top/iso_diff_commit``, ``top_small/iso_diff_commit``
     - 33 cycles on the large build, on beat 2,208 of context 0's probe
       column, and 40 on the small build, on beat 1,284 of the join output,
       each for the commit of a full outer join of 10 by 20 rows behind a
       running join, on 69620a2
     - ``make test``
     - Each event is charged against a run without it alone (test plan,
       section 3.3). The charge is the committed join's own share of the
       hash table's write port. Its build and probe beats alternate with
       context 0's beats at the beat arbiter, and its bucket scan takes
       every other cycle of the port for the bucket pairs that its build
       marked (architecture, section 8.4). No stage holds a beat of
       context 0 for the commit itself. On the small build the join's own
       30 beats, one a row, are part of the charge, so it cannot fall to 32
       through the scan alone
   * - Stall of at most 32 cycles for the shadow load and commit of a job
       queued behind a running join, both builds
     - ``top/iso_diff_queued_empty_lead_m10_s4``,
       ``top/iso_diff_queued_empty_lead0_k16`` and the other lines of the
       queued commits with little or no lead (test plan, section 2)
     - At most 14 cycles on 69620a2 (met in these tests, not bounded by
       the design). The large build was run over leads of -300, -100, -10,
       0, 100, 300 and 700 cycles with key sets 0 to 3 (0 to 5 at -10) and
       with 8- and 16-byte keys at lead 0, and the small build at lead 0
       with key sets 0 to 3 and 4-, 8- and 16-byte keys and at -10 with
       key sets 2 and 4. On d5242dd, before the control pool, the same
       tests charged 144 and 62 cycles with context 0 rung 10 cycles ahead
       (key sets 4 and 2). Charges of 65, 66 and 133 cycles with every
       doorbell at cycle 0 were found on d5242dd outside the project's
       tests and have not been run again
     - ``make test``, ``make regress``
     - Context 0 runs an on-chip inner join and then a partitioned left
       outer join, and context 1 a right outer join with the queued jobs
       behind it. With 16-byte keys the column reads of the two joins hold
       up to 126 of the 128 stream blocks at the shadow load
       (``+isocase_fill``). The descriptor, plan and chunk table reads take
       their blocks from the control pool (interface specification,
       section 14.2), so they no longer take a block that another
       context's next column read needs. They still take turns of the read
       address channel, the shared part of the read IDs and the reorder
       buffer's delivery, and a shift of one or two cycles in another
       context's reads can grow through the turn orders of the stages the
       two contexts share (next row). The design bounds neither the turns
       nor that growth
   * - Stall of at most 32 cycles for the shadow load and commit of a job
       queued behind a running join, beside a merge pass or the chain walks
       of another context, both builds
     - ``top/iso_diff_queued_sort_empty``,
       ``top/iso_diff_queued_chain_empty``,
       ``top_small/iso_diff_queued_chain_empty`` and the ``regress``
       lines of the first two
     - 2,976 cycles (223 by beat order) beside a sort and 1,749 (54 by
       beat order) beside a chained join on the large build, and 207 (21)
       beside a chained join on the small build, on 69620a2. The same
       figures on d5242dd
     - ``make test``, ``make regress``
     - The queued sort's shadow load reads its descriptor and then its
       plan and chunk table, one beat each. In traces of run A
       and the run without the queued jobs (``+isodiff_trace``) these
       reads take their turns of the read address and data channels, and
       context 0's next reads move by 1 to 2 cycles. No read of context 0
       waits at the port for them, and the control pool changes no cycle
       of these runs. The merge tree's fetch order and the chain engine's
       walk order follow from those cycles, so the difference grows
       through the merge pass or the probe phase, in both directions.
       Beside the sort of ``+key_seed=1`` the beats of context 0 are up to
       223 cycles late and 65 early, and one merge read is made
       2,976 cycles later than without the event. Beside the chained join
       the probe column beats are up to 360 cycles late (key set 2), and
       single node reads up to 1,749. The design bounds no such growth, and the
       differential measure cannot tell it from a stall. The hold checker
       has not been run on these tests
   * - Stall of at most 32 cycles for the commit of a full outer join
       queued behind a running join, beside a partition read-back, small
       build
     - ``top_small/iso_diff_queued_part_l23000_s0``
     - 106 cycles on a partition read of context 0 (52 by beat order), on
       69620a2 and on d5242dd
     - ``make regress``
     - After its commit the full outer join of 10 by 20 rows reads its
       build column, one reorder block of the stream pool, while the
       partition reader of context 0 holds seven reads of 1 KiB, 56 of
       the pool's 64 blocks. The reader's next read of eight blocks then
       waits from cycle 28,779 to 28,891 for blocks to return, where the
       run without the queued jobs takes the same read at cycle 28,793.
       A committed job's own stream reads share the stream pool with the
       other contexts' reads, and the control pool does not change that
   * - 400 MHz at the slow corner, large build
     - None
     - -729.3 ps worst setup slack and 13,524 failing endpoints on
       35b989d, the last run of the whole design. The merge tree of 64 ways
       with its 63 cells meets 2.5 ns with +84.6 ps and no failing
       endpoint on 675c1f5
     - ``make synth``
     - Every failing endpoint was in the merge tree, on a path from the
       leaf feed's pick into a pool RAM write register. The feed and fetch
       now choose on registers only. The merge tree of the large build
       with its cells (``syn/synth_design.sh mhj_merge_tree``, sign-off,
       section 6) has its worst path in the fetch, and the
       merge network's worst path, from a leaf cell's ready through the
       feed's choice to the record that reaches every leaf, has +167.9 ps.
       Both margins are from before placement, and the record net will
       gain buffers and wire in layout. The whole design has not been
       synthesized since 35b989d, because a run needs about 17 GB and more
       than the time left beside the other runs. The hash table has no
       figure. Its run (``run_synth.sh mhj_hash_table``) on 671d6f7 first
       stopped at the flow's memory check, whose limit was below the
       16,384 bits it counts for the walk store's keys, and with the limit
       raised it was stopped after 65 minutes, 43 of them in ABC's mapping
       of the walk store. ABC spends that time in the choice computation
       of the flow's script, about ten minutes each of six times on the
       walk store's 330,000 AND nodes (sign-off, section 6). The walk
       store's netlist is also 146 cells deep before mapping, through the
       priority chain of its dead walk pick, a path that no run has timed
   * - Continuous integration in the design review's 20 minutes with 8
       jobs and 90 minutes with 2 (R4-5)
     - None
     - 28 min 8 s with 8 jobs, test phase 21 min 55 s, on de894ed. Not
       timed with 2 jobs
     - ``.ci/run``
     - The half hour of the requirements is kept with 8 jobs and the 20
       minutes is not. The test phase used 10,407 CPU s for 575 tests,
       about 22 minutes of 8 cores, so it is bound by the tests' own CPU
       time, and the mutants took 4 min 10 s. The run with 2 jobs has not
       been timed

3 Failing tests
===============

Every entry of ``dv/known_failures.txt`` is listed in the following table,
a row an entry or a group of entries with one reason. Unless a row names
another revision, its tests failed with their expected messages after
passing their end-of-test checks in ``.ci/run`` on de894ed (the CI list) and
in ``make regress`` on 69620a2 (the lines marked ``regress``), where 764
tests passed (*Sign-off*, section 1).

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Reason
   * - ``top/probe_rate_k12``, ``top/probe_rate_k16``,
       ``top/probe_rate_full``
     - Probe target missed with 12-byte keys, 16-byte keys and as a full
       outer join (section 2)
   * - ``top/probe_rate_full_s1`` to ``top/probe_rate_full_s4``
     - Probe target missed as a full outer join on the four added key sets
       (section 2)
   * - ``top_small/probe_rate_k8``, ``top_small/probe_rate_k12``,
       ``top_small/probe_rate_k16``, ``top_small/probe_rate_full``
     - Below one probe a cycle with 8-, 12- and 16-byte keys and as a full
       outer join (section 2)
   * - ``top/iso_diff_commit``, ``top_small/iso_diff_commit``
     - The differential measure charges the commit of a full outer join of
       10 by 20 rows behind a running join of context 1 over 32 cycles on
       both builds, through the committed join's own share of the hash
       table's write port (section 2)
   * - ``unit-hash_table/iso_sweep``
     - The planted hold of this test, inserts of slot 1 written into the
       window while their bank is still being swept, held slot 0's input
       for 5 cycles on 1e0a8b8, not over the bound, so the test cannot show
       that its measure sees the hold. It fails on the large build since a
       beat written with a chained lookup closes its slot and the testbench
       reads the open flags after the taken beat has left its wires. The
       small build passes with the owner's keys made distinct. The cause
       on the large build has not been traced
   * - ``top/probe_rate_k8_s4``
     - Probe target missed with 8-byte keys on the key set of
       ``+key_seed=4`` (section 2). The cause has not been traced
   * - ``top/iso_diff_queued_sort_empty`` and its lines
       ``_l25000_s0``, ``_l25000_s2``, ``_l10000_s0``, ``_l19000_s0`` and
       ``_l22000_s0``, ``top/iso_diff_queued_sort_l25000_s0`` and
       ``top/iso_diff_queued_sort_l10000_s0``
     - The differential measure charges the shadow load and commit of a
       sort of zero records queued beside a merge pass of context 0 from
       37 to 2,976 cycles on 69620a2, through the growth of a shift of 1 to
       2 cycles in the merge tree's fetch order (section 2)
   * - ``top/iso_diff_queued_chain_empty`` and its lines ``_l20000_s0``,
       ``_l20000_s1``, ``_l20000_s2``, ``_l8000_s0``, ``_l8000_s1``,
       ``_l8000_s2``, ``_l14000_s0`` and ``_l26000_s0``,
       ``top/iso_diff_queued_chain_l20000_s0``,
       ``top/iso_diff_queued_chain_l8000_s0`` and
       ``top_small/iso_diff_queued_chain_empty``
     - The same for a sort of zero records queued beside the probe phase
       of a chained join of context 0, from 129 to 1,749 cycles on the
       large build and 207 on the small build on 69620a2, through the
       chain engine's walk order (section 2)
   * - ``top_small/iso_diff_queued_part_l23000_s0``
     - The commit of a full outer join queued beside a partition read-back
       of context 0 is charged 106 cycles on 69620a2. The join's first
       column read takes a block of the stream pool that the partition
       reader's next read of 1 KiB needs (section 2)

4 Waived and incomplete checks
==============================

The checks that are waived, left out or not complete are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Check
     - State and reason
   * - Lint waivers
     - 87 Verilator ``lint_off`` comments in 49 RTL files, each with its
       reason beside it, and one slang waiver
       (``-Wno-unused-but-set-variable``) with its reason in the Makefile
   * - Coverage exclusions
     - Eight points of the CRC constant functions of ``mhj_key_hash``,
       which run only at elaboration, with their reasons in
       ``dv/coverage/exclusions.txt``
   * - Coverage of ``return`` case items
     - Verilator 5.052 counts 0 for a case item whose statement is a
       ``return``, so the eight items of ``width_mask`` and ``sign_bit`` in
       ``mhj_key_norm_lane`` show as missed although tests reach them. They
       are counted as missed, not excluded
   * - Formal tasks left out of ``make formal``
     - ``merge_cell`` ``prove_w4``, ``prove_w4_narrow`` and ``bmc_w4``: the
       four-lane merge cell was undecided after 40 minutes, and a bounded
       run checked five steps but not the sixth in 15 minutes.
       ``grant_bound`` ``prove_large``: undecided after 10 minutes. Both
       were run on 96868df
   * - Grant bound
     - Proved on the small build only, for the grant stage with fixed
       weights. With changing weights, and on the large build, it is
       checked in simulation alone. ``a_eligible_bound`` counts over the
       round robin's eligible input and cannot see a fault on the
       eligibility path. ``make grant_plant`` shows such a fault in a
       scheduler unit test, and no top-level test shows it
   * - Weight written in the cycle of a turn's first grant
     - Not checked by a top-level test
   * - Waived mutants
     - M39 and M46, with their reasons in ``dv/mutants/waivers.tsv``. On
       c3b302e M39's proof passed on the small build and did not finish
       within an hour on the large one. M39's line now lies in a liveness
       function of ``mhj_pkg`` that every unit calls, so the row changes all
       of them, while its proof was made through the partitioner's harness.
       No legal input shows M46, but eqy cannot use that invariant
   * - Recorded mutant proofs
     - A proof is keyed to the sha256 of the mutated file alone. The
       proofs of M10 and M39 also read other files, and a change to those
       alone does not run them again
   * - Mutant table
     - M28 was drawn onto a line of a property, not of logic. The sort rows
       were drawn with the unit name ``sort``, and their suite was set by
       hand to the merge tree's suite
   * - Design review of the log scan bursts
     - The outer log scan's reads of the chain log in bursts of 1 to 8
       nodes, sized by the chain engine entries its slot may take, have had
       no design review beyond R5-4
   * - Layout (``make pnr``)
     - Not complete (*Sign-off*, section 7). Of the 48 rows of the run table,
       17 have a finished and passing run with the 25 ps hold margin whose
       RTL and parameters are those of the present RTL. Each names the
       revision it was taken on (cebe23f, 675c1f5, and 434ebd8 for the
       memory port's arbiters with the control pool of reorder blocks). The
       scheduler's loader failed global routing with congestion at 25%
       utilization. The other rows have no finished run on the present RTL.
       Six modules are past 40,000 cells at the small build's sizes and need
       an RTL split before they can be laid out: the run generator (131,967
       cells), the partitioner's buffer (about 51,600), the column reader's
       buffer (44,499), the merge tree's fetch (43,650), the hash table's
       chain engine (about 40,000) and the memory port's reorder buffer
       (about 35,000 of its own, past 40,000 with its block lists). ``make
       pnr`` fails while they remain. The own logic of the units laid out by
       their submodules (scheduler, memory port, column reader, hash table,
       partitioner, merge tree and merge network) is not laid out. The cell
       counts are from ``syn/run_synth.sh`` with the small build's
       parameters on an earlier revision
   * - Whole-design synthesis (``make synth``)
     - Not run since 35b989d (section 2)
   * - Unit timing with black boxes
     - ``syn/run_synth.sh`` with ``MHJ_BLACKBOXES`` fails in its timing
       step, because the black-box instances keep their parameter lists
       (STA-0171) and have no master (ORD-2013). ``syn/synth_design.sh``
       strips the parameter lists and joins the black boxes' own netlists,
       which is how the merge tree is timed with its cells
   * - Hash table output timing
     - With the balance and the chain run, the output's deepest path grew
       from 48 to 61 levels of two-input gates (Yosys generic gates, no
       cell library), from the bank result merge through the queue push
       and the slot counts, on 6d7cf77. No later synthesis of the hash
       table has finished, and ``syn/unit_paths.sh`` has not been run since
   * - Design review of later changes
     - The write shares a slot of the result writer, the chain log and the
       match bytes, the walk places, the advance of SQ_HEAD, the output room
       and the window's chained entries were reviewed from the documents
       (design review, section 5), and so were the reorder block pools
       (design review, section 6). Their open findings are listed in
       section 6.2. The outer scan's bucket marks (architecture, section 8.4), the
       sharing by rows at the
       result multiplexer and the hash table's output, the registered
       boundaries of the result multiplexer, run writer, run generator and
       partitioner, the column reader's dead group at the issue stage, the
       completion writer's stale writes across a ring rewrite, and the
       parking of walks on a full match byte queue have had no design
       review. The run generator's and
       partitioner's unit testbenches now open a job a cycle before its
       first beat, as the engine does, and the partitioner now drops a
       beat of a slot cleared a cycle before that it used to stall
   * - Mutant M34
     - Left the table, because the merge tree fetch no longer has its line
   * - Netlist top-level test (``make gate_top``)
     - Has not finished. It replaces only the five units that no testbench
       check or engine assertion reaches by hierarchical name
   * - Macro timing
     - The fakeram Liberty files have one corner, so macro paths are timed
       alike at both corners
   * - Synthesis report
     - The worst path between two instances (``syn/report_crossing.tcl``)
       has been checked on hand-written reports and a netlist of three
       instances, but not yet in a synthesis run
   * - Isolation checker reach
     - Descriptor and table reads delivered by the reorder buffer are not
       flagged, because the port does not show which other client's beat
       waits. The key normalizer drives no hold, because its output has no
       ready
   * - ``make iso_plant``
     - Not yet run with the present hold checker
   * - Reclaim target
     - Timed from the bus and the registers only. Banks, reorder blocks and
       IDs are covered through the completion write, which the
       specification places after every resource is free

5 Features not built
====================

Every unit and feature of the requirements is built. The features not built
are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Feature
     - Reason
   * - Hash group-by aggregation, a tie-break pass for sort keys longer
       than 12 bytes, Bloom-filter pushdown, string predicates, top-k, and
       run-length and dictionary-coded column decode
     - Later work in the requirements, out of scope for this block

6 Weaknesses
============

6.1 Unit boundaries
-------------------

The combinational through-paths in the following table break the unit
boundary rule of the architecture, section 3.1, which gives the change each
needs. ``syn/unit_paths.sh`` lists them.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Unit
     - Open path
   * - Memory port
     - Every client's request valid to its request ready. A two-entry
       request buffer a client with the ready from its count was built and
       left out, because a client could then hold more
       requests than its credits. The partition reader's
       ``a_outstanding_bound`` fired in ``credit_part_hold`` on the large
       build with it, and the clients size their buffers by their credits
   * - Page allocator
     - Next-page valid to next-page ready. A lookup buffer a port failed the
       allocator's hold checks (``random``, ``reset``, ``holds``), whose
       model sees a waiting lookup only at the port, and the merge tree's
       list and fetch lookups share one port, told apart by a busy flag
       that a longer response time would make unsafe
   * - Hash table
     - Slot state, slot clear and beat header to the beat ready, slot
       state to the chain read and match write requests and to the idle,
       slot job to the log write request, beat valid and beat header to the
       slot open flags (a slot whose lookups wait on older writes of their
       bucket is closed while its beat waits at the port)
   * - Hash table beat arbiter
     - Table ready, slot state, slot clear, open vector and the other
       source's beat to both source readies
   * - Result multiplexer
     - Record header to the record ready, because a record beat is taken
       only while the result writer gives its slot room. The room itself is
       a register of the writer
   * - Key normalizer queue
     - Slot state to the queue's valid. A head judged on slot state a
       cycle old was built and left out, because no top-level test has run
       on it

The run writer, the run generator and the partitioner are registered at
their boundaries, and so is the result multiplexer apart from the record
ready above. ``syn/unit_paths.sh`` last listed 27 rule-breaking paths on
both builds, on a tree before 8e25814 whose revision is not recorded, and
it has not been run since.

6.2 Isolation and progress
--------------------------

The weaknesses of isolation and progress are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Weakness
     - Effect and state
   * - Control reads beside other contexts' streams
     - Descriptor, plan and chunk table reads take their reorder blocks
       from the control pool, and the host read client's cap is one read a
       slot, so no descriptor read waits for another context's. The reads
       still share the rest of the read path with other contexts' reads.
       The scheduler's floor is 1, so a join's two chunk table reads go
       into the shared part of the read IDs, and where a merge pass or a
       probe stream has just filled that part they can take its last IDs
       and delay another context's next read until the first return. Each
       control read also takes one turn of the read arbiter, of the R
       channel and of the reorder buffer's one-beat-a-cycle delivery, so
       the reads and block returns of other contexts can move by a cycle
       and a race for stream blocks can go the other way. No test fills
       the shared read IDs at a shadow load, no test makes three shadow
       loads meet, and no test drives a plan or chunk table address whose
       bits 5:0 are not 0
   * - Kill hold at the column reader's issue stage
     - A group of a slot that is no longer live now leaves the issue stage
       without reading a bank or waiting for a forced write, and the column
       reader's unit test ``kill_stall`` shows a hold of at most one cycle.
       At the top level the kill hold reached 1 cycle, its bound, in
       ``iso_diff`` and ``abort_reclaim`` on both builds on 64d03c0, and in
       the large build's ``iso_abort`` and ``abort_spill`` on a962e46
   * - Destination hold
     - A held partitioner or run generator stopped the column streams of
       every slot through the normalizer's ready (architecture, section
       13.5). Destination credits and the reservations and cap of the
       column block pools are built for it. ``credit_part_hold``,
       ``credit_sort_hold``, ``credit_kill``, ``hold_spill`` and
       ``hold_sort`` pass on both builds on 69620a2. On the small build the
       join's step from build to probe reads took 538 cycles beside the
       held writes and 538 alone on e2744d7
   * - Outer log scan beside long walks
     - A log scan held to its slot's floor of chain engine entries keeps 2
       nodes in flight on the large build and 4 on the small build, mostly
       in bursts of one node (design review, R5-4). In the ht_chain unit
       test ``scan_floor`` such a scan read 64 nodes in 5,707 cycles on the
       large build and 2,770 on the small build on b959814. The top-level
       test ``scan_beside_walk`` covers the case and passes on both builds
       on 69620a2
   * - Outer scan and lookups
     - A right or full outer join's scan takes every other cycle of the
       window's write port while beats wait, which halves the other slots'
       lookup rate for about 2,000 cycles on a full table of 16 banks and
       about 512 on a full table of one bank. It reads only the bucket
       pairs that the build marked, at most twice as many takes as build
       rows (architecture, section 8.4). A full table of one bank now needs
       256 takes of one lookup where it needed 64 of four, because no take
       reads one bank twice
   * - Completion ring faults
     - With the sweep wait and walk limits, ``ring_fault`` on the large
       build once took a completion that no job wrote (cookie 0, status OK,
       0 rows, index 0). That failure has not been reproduced, so its cause
       is not known for certain. Three holes that give the same entry are
       closed. A completion write in flight when the ring is set up again
       no longer counts in the new ring (design review, R4-9). A descriptor
       read checked before a write of RING_LOG2 no longer advances SQ_HEAD
       of the new ring or starts a job from the old ring (R4-11, unit tests
       ``fetch_rewrite`` and ``rewrite_held``, both failing without the
       change). The testbench's collector took a CQ_TAIL read that showed
       the new ring while its own count still held the old one, because the
       RING_LOG2 write takes effect before its response returns. The failed
       job's expectation then met a zeroed ring entry, which fits the entry
       seen. A read that overlaps the write is now made again, and a ring is
       set up again only after the collector has checked every completion
       counted in it. No other path was found by which a pending entry is
       written without its job. Assertions now check that every completion
       handed to the host interface answers the oldest descriptor of its
       context that has none, that every descriptor that starts a job lies
       just below SQ_HEAD, and that a response counts in CQ_TAIL only for a
       write built on the ring as it stands. ``ring_rewrite`` sets rings up
       again in mid-traffic, but only once STATUS.BUSY reads 0, so the
       rewrite of a ring whose fetch or write is in flight is covered by
       the unit tests alone. ``ring_fault``, ``ring_fault_cq``, ``cq_full``,
       ``cq_pending``, ``cpl_pending``, ``reset_mid`` and ``ring_rewrite``
       pass on both builds on 69620a2, and ``ring_fault`` and
       ``ring_rewrite`` also on six further seeds
   * - Walk isolation on the large build
     - Beside a walk of 64 probes down 2,000 equal keys, the longest gaps
       without a move of another context's on-chip join, partitioned join
       and sort were 186, 323 and 324 cycles on c13d75c, against the test's
       500 (``walk_isolation``, ``make regress``). A beat of a context's job
       at a shared stage counts as a move. At the memory port alone the two
       joins went 604 and 639 cycles without a move on a962e46, while they
       worked through data already read and the table input took the other
       contexts' beats on only a third of the cycles beside the walk. Why
       it took so few has not been found
   * - Reorder room and the read ID floors
     - Reorder blocks are reserved at the read arbiter, so a read short of
       blocks no longer holds other clients at the issue stage. The free
       list of each pool keeps at most eight blocks ready and refills them
       at one a cycle, so a 1 KiB read needs the whole ready set and, beside a
       stream of column reads, waits for the block turn while the buffer
       has room. Such a wait lies outside the floor bound of the interface
       specification, section 14.2, and ``id_floors`` prints it apart. On
       the large build no client waited more than 2 cycles below its floor
       with its blocks free on c13d75c, and the column reader spent 32,077
       cycles and the partition reader 53,445 short of blocks or behind the
       block turn on d8c8cc6 (``make regress``, top ``id_floors``)
   * - Other slots beside held output writes
     - The result writer's room is summed over the slots, and a join
       slot that has held requests for 1,024 cycles since its last write
       response keeps to its own share of the join limit (interface
       specification, section 14.2). A join held from its start
       therefore parks only its share (3 writes on the large build and 2
       on the small build in ``held_out_writes``). Beside one such slot
       the other context's join of 60 by 4,000 rows took 5,389 cycles,
       as alone, on the large build and 5,490 against 5,470 on the small
       build. Beside two, contexts 2 and 3 took 11,578 and 11,798 cycles
       against 6,108 and 6,308 alone and their bound of 14,616
       (``held_two_slots``). Why they still take nearly twice their time
       alone has not been traced. Two cases still hold every other slot
       to its floor requests while the sum is over the limit. A join
       whose responses stop after it has run with the lifted share keeps
       what it took, up to the limit, and no test holds a join's
       responses in mid-run. A held sort has no share and parks up to
       its own limit, 14 writes in ``held_half_slots``, where the
       streams of contexts 2 and 3 took 24,864 and 25,304 cycles against
       a bound of 43,088. Every new join also starts with the share
       until its first response, so a job that closes more bursts than
       its share within its first write latency waits for that response
       (all figures from the top-level tests named, run alone on b6adbc7)
   * - Result writer room against the port's shared part
     - The room counts the writer's 16 requests above the floors (7 on the
       small build), not the port's shared part of the write IDs. While
       other clients hold that shared part, for example a partitioned join
       whose spill responses are held (design review, R5-2), the writer's
       requests above the floors wait at the port, and slots that have room
       can close bursts until the burst buffer's segments are full. Those
       bursts then leave through the slots' floors, one a write response,
       and the writer's input waits for a segment meanwhile. The unit tests
       ``held_shared`` and ``small_held_shared`` hold the shared part only
       while the held slot's bursts fit in the buffer, and no test holds it
       longer. The result writer's reserve of 2 shared write IDs (1 on the small
       build) is taken by the first requests above the floors of any slot,
       so a sort's output or a held slot can hold it, and the other join
       slots' requests above their floors then wait for the shared part as
       before
   * - Slot floors of the write clients
     - The memory port gives the chain log, the match bytes and the result
       writer a floor of one write a slot and counts a write marked
       ``above_floor`` in the shared part only (design review, R5-2). All
       three mark the writes of a slot past its floor and withdraw such a
       write that waits at the port while another slot has a floor write
       ready. The result writer offers one request at a time and fixes the
       order of its write data only when the port accepts a request, so a
       withdrawn request holds no place (architecture, section 11)
   * - Write floors in ``id_floors``
     - The top-level test ``id_floors`` holds its own copy of the floors and
       caps of the interface specification, section 14.2, and now has the
       present write table. It bounds the wait below a floor only for a
       write sent with ``above_floor`` at 0. It derives each client's shared
       count from its held requests, not from the count the port keeps
       with each ID. It passes on both builds with the present table on
       69620a2 (``make regress``, top_small ``id_floors``, and ``make
       regress``, top ``id_floors``)
   * - Abort charges between the sweep's points
     - The largest charge found at an abort is 0 cycles on both builds on
       69620a2, over the six aborts of ``iso_diff_abort`` and the aborts of
       ``iso_diff_abort_sweep``, which aborts a sort of 500 records and an
       on-chip join of context 1 every 50 cycles of their lives, by the
       stream measure and by context 0's requests matched by address. The
       sweep covers one data set, one doorbell order and one pair of
       workloads on each build. An abort that falls between two points, or
       beside other data or other phases of context 0's streams, is not
       measured, and a charge over 32 cycles there would not be seen. The
       plusargs of the test (test plan, section 3.3) run further points by
       hand
   * - Differential measure on other seeds
     - ``iso_diff`` charges 20 cycles on the large build and 2 on the small
       build on 69620a2, the large build's at commit 3. Run by hand on
       4f5e47e, before the control pool of reorder blocks, with
       ``+verilator+seed+11``, ``12`` and ``13`` it charged 20, 27 and 16
       cycles on the large build. The margin to the bound on these seeds is
       5 to 16 cycles, and no other seed was run. An event moves the phase
       of the other contexts' streams, and where they then meet a shared
       resource that is full, a later beat can wait for a whole memory
       round trip. A freed block of a short column block pool goes to the
       stream of that column that holds the fewest blocks (architecture,
       section 4), but among streams that hold equal counts the round robin
       still decides, so an event can still move a read by the phase of a
       freed block. No unit test of the column reader checks which stream a
       short pool serves first
   * - Merge tree feed drop path
     - The drop of a beat already read from the pool (``s1_drop``) is not
       reached by the unit test ``claim_stage`` on either build
   * - Third log scan group on the small build
     - The small build's log scan takes a third group of eight chain engine
       entries while no other slot walks (architecture, section 8.4).
       Another slot whose walks start meanwhile keeps its floor of four
       entries and four of the shared part until that group drains, about
       one burst read. The ht_chain unit test bounds the scan's nodes in
       flight by 24 only, so no test checks that the scan keeps to two
       groups while another slot walks, and no test measures the other
       slot's walk rate beside a scan

6.3 Rate and size
-----------------

The weaknesses of rate and size are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Weakness
     - Effect
   * - Merge tree read credits
     - The sort target is met with a thin margin on the read side. Over
       the final pass of ``sort_rate_random`` on e36754e the merge tree
       held 49.6 of its 54 read credits on average and all 54 on 54% of the
       cycles, and the root waited for a leaf on 1.2% of the cycles and for
       the result writer on 7.2% (top ``sort_rate_random`` with
       ``+sort_stats``). In its own testbench the merge tree gave 3.55
       records a cycle with reads held 235 cycles on c13d75c
       (``rate_port_random``), and 3.37 and 3.14 at 250 and 270 cycles on
       64d03c0 (``rate_random`` with ``+credit_limit=54``), because a
       leaf's forecast key does not move while its lent blocks are in
       flight
   * - Sort output beside other output
     - A 1 KiB output burst holds its write ID about 218 cycles, so a sort
       at 3.5 records a cycle keeps about 12 output writes in flight. The
       result writer let one sort hold 12.4 on average and 14 at most over
       the final pass of ``sort_rate_random`` on e36754e. The room is summed over
       the slots, so a sort beside joins whose output writes are in flight,
       or beside a slot whose responses are held, gets fewer and can fall
       below the target. The target is stated for one sort, and no test
       measures a sort beside other output
   * - Partition spill rate
     - The partitioner's cap fell from 26 to 18 writes with the write
       floors of one a slot, and the result writer's reserve of the write
       shared part leaves it 16 while the writer holds no request above its
       floors. ``part_rate`` gives 0.55 spilled records a cycle on 69620a2
       with write responses 200 cycles after the last W beat, and gave 0.23
       on the small build on 46e1461
   * - Run writer requests
     - The run writer raises a write request with its burst's first beat,
       which limits run generation and intermediate merge passes but not
       the final pass
   * - Chain engine
     - Processes one node every two cycles (three on the small build) and
       runs one log scan at a time over all slots
   * - Hash table build
     - A 12,288-row build took 3,917 cycles in the hash table alone on
       a9dfd4d (unit test ``build_rate``), against the architecture's
       estimate of about 3,100
   * - Page allocator
     - One list operation at a time, a draw every three cycles. Owner
       entries are not cleared at release, and a stale entry is taken for
       held only after 65,536 returns of the same list with the same epoch
   * - Partition units
     - The page sequencer takes one full buffer at a time, three cycles
       without a draw. The partition reader reads at most one beat a cycle
   * - Scheduler
     - Grants at most once every two cycles, because eligibility is
       registered
   * - Result writer after a kill
     - Still writes the burst it is reading out and counts its rows
       (interface specification, section 15.4)
   * - Hash table errors
     - The table reports no job error since chains replaced the full
       bucket, so the error input it fed in the scheduler and the job-end
       controller is tied quiet
   * - Merge tree size
     - 245,007 of the large build's 450,581 flip-flops, about 196,000 of
       them in the 63 merge cells of 24 records of 129 bits, in the
       whole-design synthesis recorded at c043bbc
   * - Unsynthesized storage
     - The three destination queues of 14 beats each (about 33,000 flops on
       the large build, an estimate) and the column block pools of 32
       blocks have not been synthesized
   * - Run generator on the small build
     - Keeps the same 12,500 flops as on the large build (recorded at
       85c62ef)

6.4 Array parameters in simulation
----------------------------------

Once any instance of a module overrides an array parameter with an
assignment pattern, Verilator 5.052 gives that parameter the size of its
default in every instance of the module, and its values repeat. slang and
Yosys elaborate the values as written. The hash table's share instances no
longer take an array parameter. The memory port, its arbiter, its reorder
buffer and its write path still take their floors and caps as unpacked
arrays, overridden only by named arrays, and elaborate them as written on
d5242dd (memory port unit tests, both builds). The arbiter is built
for six clients against a default of two, so an assignment pattern given
to either arbiter instance stops the Verilator build on the arbiter's
elaboration check of its floors and caps, as a copy of the memory port with
its write arbiter's caps given as ``'{default: 4}`` showed. The reorder
buffer and the write path have defaults of the sizes they are built with.
Each of these modules also asserts from the first clock that every array
parameter has one value for each client (``a_param_size``), which no run
up to d5242dd has seen fail.
