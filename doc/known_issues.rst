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
which the test runner reads. A listed test is run and reported, and its
failure does not fail ``make test``. Where a figure below was last measured
before the present revision, the entry says so, and the sign-off document
gives the figures of the present revision.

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
   * - 3.0 probes a cycle with 12-byte keys, large build
     - ``top/probe_rate_k12``
     - 2.60, before this revision
     - ``make regress``
     - Chain node reads hold their read ID 220 to 230 cycles and column
       reads 225 to 315. The two clients can hold 60 of the 64 read IDs,
       because the other clients' floors stay reserved, and about 64 are
       needed at 3.0 probes a cycle. The chain engine fills, and the column
       reader has no destination credit on 31% of the cycles
   * - 3.0 probes a cycle with 16-byte keys, large build
     - ``top/probe_rate_k16``
     - 2.29, before this revision
     - ``make regress``
     - The read channel carries 0.87 beats a cycle. Sixteen bytes of key
       and about 8.3 bytes of node reads a probe allow about 2.6 probes a
       cycle, and about 74 read IDs would be needed at 3.0
   * - 3.0 probes a cycle as a full outer join, scan included, large build
     - ``top/probe_rate_full``
     - 2.49, before this revision
     - ``make regress``
     - The log scan reads the chain log in 1 KiB bursts but is bound by the
       40 chain engine entries it may hold, one a node for about 230
       cycles. Reading the log takes at least 1,526 cycles of the read
       channel, so a faster scan alone would give about 2.8
   * - One probe a cycle, small build (test plan, section 2)
     - ``top_small/probe_rate_k8``, ``top_small/probe_rate_k12``,
       ``top_small/probe_rate_k16``, ``top_small/probe_rate_full``
     - 0.99 with 8-byte keys on this revision. 0.99, 0.99 and 0.94 for the
       other three, before this revision
     - ``make test`` (``probe_rate_k8``), ``make regress``
     - Latency at the start and drain at the end cost about 0.35% of the
       run. The rest is lost inside the probe stream and was not found. As
       a full outer join the build also waits for its log scan
   * - Stall of at most 32 cycles by one event, hold checker
     - ``iso_abort``, ``iso_part`` and ``abort_spill`` of both builds
     - 3 cycles large and 2 small in ``iso_commit`` on this revision. The
       tests named here were not run on it
     - ``make test``, ``make regress``
     - Every test of the CI list stays within the bound on both builds, and
       ``multi_ctx``, in which ``a_iso_hold`` charged a shadow load with 33
       cycles before this revision, passes. The tests that only ``make
       regress`` runs have not been run on this revision, and the large
       build's ``iso_abort`` last stopped on a stage bound (section 3). The checker
       counts every cycle within 16 cycles of a hold in which the other slot
       waits at a place that passes only the event slot's beats, so a slot
       that waits for its own reasons near a one-cycle hold adds to the
       count. Whether the earlier counts of 33 were real holds was not found
   * - Stall of at most 32 cycles, differential measure
     - ``top/iso_diff``
     - 236 cycles (abort in probe) on this revision
     - ``make test``
     - The measure compares two runs whose sharing of the engine diverges
       after the first events (test plan, section 3.3), so the charge is
       not shown to be a stall. The hold checker counted at most one cycle
       in the same run. The small build's ``iso_diff`` passes, with 28
       cycles at the abort in probe
   * - 400 MHz at the slow corner, large build
     - None
     - -729.3 ps worst setup slack, 13,524 failing endpoints, before this
       revision
     - ``make synth``
     - Every failing endpoint was in the merge tree, on a path from the
       leaf feed's pick into a pool RAM write register. The feed and fetch
       now choose on registers only, and the merge tree alone, with its
       cells as black boxes, meets 2.5 ns with +84.6 ps (``run_synth.sh
       mhj_merge_tree``, sign-off, section 6). The whole design has not
       been synthesized since, because a run needs about 17 GB and more
       than the time left beside the other runs. The path from a cell's
       ready through the feed's valid to the leaf record that reaches all
       64 leaves is timed only in a whole-design run. The hash table alone
       meets 2.5 ns with +218.6 ps (``run_synth.sh mhj_hash_table``,
       sign-off, section 6)
   * - Continuous integration in half an hour, and in the design review's
       20 minutes with 8 jobs and 90 minutes with 2 (R4-5)
     - None
     - 24 min 14 s with 8 jobs, mutants 2 min 3 s, on this revision. Not
       measured with 2 jobs
     - ``.ci/run``
     - The half hour is kept with 8 jobs and the 20 minutes is not. The test
       phase took 20 min 17 s, of which the large build's top-level
       testbench took 917 s to build before its first test could start.
       Other simulations ran beside the run at the lowest priority. The run
       with 2 jobs has not been timed

3 Failing tests
===============

Every entry of ``dv/known_failures.txt`` is listed in the following table,
a row an entry or a group of entries with one reason. The tests that only
``make regress`` runs were not run on this revision, so their entries keep
the figures of their last run.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Test
     - Reason
   * - ``top/probe_rate_k12``, ``top/probe_rate_k16``,
       ``top/probe_rate_full``
     - Probe target missed with 12-byte keys (2.60 a cycle), 16-byte keys
       (2.29) and as a full outer join (2.49), before this revision
       (section 2)
   * - ``top_small/probe_rate_k8``, ``top_small/probe_rate_k12``,
       ``top_small/probe_rate_k16``, ``top_small/probe_rate_full``
     - Below one probe a cycle. 0.99 with 8-byte keys on this revision,
       and 0.99, 0.99 and 0.94 for the other three before it (section 2)
   * - ``top/iso_abort``
     - The column reader's kill hold lasted 2 cycles against its bound of 1
       in the architecture's table of holds (section 6.2, kill hold at the
       issue stage). The checker's largest count was 9 of 32. A group of a
       dead slot no longer reads or waits at the issue stage (unit test
       ``kill_stall``), and the test has not been run at the top level since
   * - ``top/iso_diff``
     - The differential measure charged the abort in probe with 236 cycles
       against run B, while the hold checker counted at most 1 in run A
       (section 2)
   * - ``top_small/hold_spill``, ``top_small/hold_sort``
     - Gaps of 525 and 515 cycles against the test bound of 500 (test plan,
       section 6). No client issues a request in the gap, which is the
       join's own step from build to probe reads at one row a cycle. The
       large build passes
   * - ``top/id_floors``
     - No measure. A chain walk of 64 probes down 2,000 equal keys holds the
       chain engine for about 140,000 cycles, and no cycle has every heavy
       client active. No client waited past 8 cycles below its floor or held
       more than its cap
   * - ``top/iso_diff_plant``
     - The planted 64-cycle hold moves the abort in probe out of its phase,
       so the test stops at its phase check
   * - ``top/iso_sweep``, ``top/walk_isolation``, ``top/kill_full_rate``
     - Added with this revision and run only by ``make regress``, so no run
       has finished on it. They stay listed until a run shows them passing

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
     - 79 Verilator ``lint_off`` comments in 47 RTL files, each with its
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
       ``grant_bound`` ``prove_large``: undecided after 10 minutes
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
     - M39 and M46, with their reasons in ``dv/mutants/waivers.tsv``. M39's
       proof passed on the small build and did not finish within an hour
       on the large one. M39's line now lies in a liveness function of
       ``mhj_pkg`` that every unit calls, so the row changes all of them,
       while its proof was made through the partitioner's harness. No legal
       input shows M46, but eqy cannot use that invariant
   * - Recorded mutant proofs
     - A proof is keyed to the sha256 of the mutated file alone. The
       proofs of M10 and M39 also read other files, and a change to those
       alone does not run them again
   * - Mutant table
     - M28 was drawn onto a line of a property, not of logic. The sort rows
       were drawn with the unit name ``sort``, and their suite was set by
       hand to the merge tree's suite
   * - Design review of the log scan bursts
     - The outer log scan's reads of the chain log in 1 KiB bursts, at most
       five outstanding (two on the small build), have had no design review
   * - Layout (``make pnr``)
     - Not complete, and no unit has a run on this revision. A run of the
       page allocator was stopped in detailed routing to free memory for
       the continuous-integration run. At the small build's sizes the
       scheduler (43,179 cells), memory port (104,046), partitioner
       (62,466), hash table (137,375), column reader (83,133) and merge
       tree (167,351) are past 40,000 cells and must be laid out by their
       submodules, which ``pnr/run_pnr.sh`` cannot yet do (it has no
       blocks). The column reader's buffer (44,499 cells of its own), the
       merge tree's fetch (43,650) and the run generator (131,967) have no
       submodule to lay out alone and need an RTL split first. These
       counts are from ``syn/run_synth.sh`` with the small build's
       parameters on a revision before this one's boundary changes.
       The hash table's input queue (10,049 cells) is not in the layout
       list
   * - Whole-design synthesis (``make synth``)
     - Not run on this revision (section 2)
   * - Unit timing with black boxes
     - ``syn/run_synth.sh`` with ``MHJ_BLACKBOXES`` fails in its timing
       step, because the black-box instances keep their parameter lists
       (STA-0171) and have no master (ORD-2013). The merge tree's figure
       was timed from a copy of its netlist with the parameters stripped
       and an empty merge cell module, as ``syn/synth_design.sh`` joins
       the whole design
   * - Design review of this revision's changes
     - The registered boundaries of the result multiplexer, run writer,
       run generator and partitioner, the column reader's dead group at
       the issue stage and the completion writer's stale writes across a
       ring rewrite have had no design review. The run generator's and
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
       is not in this revision, because a client could then hold more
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
       slot job to the log write request
   * - Hash table beat arbiter
     - Table ready, slot state, slot clear, open vector and the other
       source's beat to both source readies
   * - Key normalizer queue
     - Slot state to the queue's valid. A head judged on slot state a
       cycle old was built and is not in this revision, because no
       top-level test has run on it

The result multiplexer, the run writer, the run generator and the
partitioner are registered at their boundaries in this revision. After
those changes ``syn/unit_paths.sh`` listed 27 rule-breaking paths on both
builds, on a tree without this revision's column reader and host interface
changes, which touch no boundary; it has not been run on this revision.

6.2 Isolation and progress
--------------------------

The weaknesses of isolation and progress are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Weakness
     - Effect and state
   * - Kill hold at the column reader's issue stage
     - A group of a slot that is no longer live now leaves the issue stage
       without reading a bank or waiting for a forced write, and the column
       reader's unit test ``kill_stall`` shows a hold of at most one cycle.
       At the top level the kill hold reached 1 cycle, its bound, in
       ``iso_diff`` and ``abort_reclaim`` on both builds on this revision.
       ``iso_abort`` has not been run with this change
   * - Destination hold
     - A held partitioner or run generator stopped the column streams of
       every slot through the normalizer's ready (architecture, section
       13.5). Destination credits and the reservations and cap of the
       column block pools are built in this revision for it.
       ``credit_part_hold``, ``credit_sort_hold`` and ``credit_kill`` pass
       on both builds on this revision. On the small build ``hold_spill``
       and ``hold_sort`` last exceeded their bound (section 3)
   * - Head-of-line beats at the key normalizer queue
     - Walk places and chain engine entries have a floor and a cap a slot,
       and the table takes a beat only while its slot has places. The queue
       still offers its beats in order, so a head beat of a slot without
       places holds the beats of every other slot behind it until the
       slot's walks give places back. ``id_floors`` and ``walk_isolation``
       measure it. Both pass on the small build on this revision, and on
       the large build they run only in ``make regress`` and are listed
   * - Outer log scan beside long walks
     - A log scan burst needs an aligned group of eight free chain engine
       entries, which the floors do not keep free, so an outer join's log
       scan can wait while another slot's walks hold the engine
       (architecture, section 13.4)
   * - Outer scan and lookups
     - A right or full outer join's scan takes every other cycle of the
       window's write port, which halves the other slots' lookup rate for
       about 1,000 cycles on a 16-bank group
   * - Completion ring faults
     - With the sweep wait and walk limits, ``ring_fault`` on the large
       build once took a completion that no job wrote (cookie 0, status OK,
       0 rows, index 0). The testbench's collector had read CQ_TAIL of the
       old ring during its reset, and the completion writer kept a
       selection whose context faulted before its write (design review,
       R4-8). A completion write in flight when the ring is set up again
       no longer counts in the new ring (interface specification, section
       5.4, unit test ``ring_rewrite``). That case gives the same entry,
       but the test waits for STATUS.BUSY to clear before it sets the ring
       up again, so it is not shown to be the cause. The collector can
       still take a CQ_TAIL read that shows the reset ring if the response
       lands before it counts the reset, and a descriptor read in flight
       when the submission ring is set up again has not been examined for
       the same hole. ``ring_fault`` and ``ring_fault_cq`` pass on both
       builds on this revision
   * - Walk isolation on the large build
     - Beside a walk of 64 probes down 2,000 equal keys, the on-chip join
       of another context went 659 cycles and the partitioned join 632
       cycles without a move, against the test's 500 (``walk_isolation``,
       on a build that differed from this revision only by a memory port
       change that is not in it). The cause has not been found
   * - Merge tree feed drop path
     - The drop of a beat already read from the pool (``s1_drop``) is not
       reached by the unit test ``claim_stage`` on either build

6.3 Rate and size
-----------------

The weaknesses of rate and size are listed in the following table. The
figures were measured before this revision unless the row names this
revision.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Weakness
     - Effect
   * - Merge tree read credits
     - The sort target is met with a thin margin. Over the final pass the
       merge tree holds 51.7 of its 54 read credits on average and all 54
       on 71% of the cycles. In its own testbench it gives 3.55 records a
       cycle with reads held 235 cycles under 54 read credits on this
       revision (``rate_port_random``). At 250 and 270 cycles of read hold
       it gave 3.37 and 3.14 (``rate_random`` with ``+credit_limit=54``),
       because a leaf's forecast key does not move while its lent blocks
       are in flight
   * - Run writer requests
     - The run writer raises a write request with its burst's first beat,
       which limits run generation and intermediate merge passes but not
       the final pass
   * - Chain engine
     - Processes one node every two cycles (three on the small build) and
       runs one log scan at a time over all slots
   * - Hash table build
     - A 12,288-row build takes 4,017 cycles in the hash table alone on
       this revision (unit test ``build_rate``),
       against the architecture's estimate of about 3,100, and builds in
       several slots share one log buffer and make short bursts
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
       them in the 63 merge cells of 24 records of 129 bits
   * - Unsynthesized storage
     - The three destination queues of 14 beats each (about 33,000 flops on
       the large build) and the column block pools of 32 blocks have not
       been synthesized
   * - Run generator on the small build
     - Keeps the same 12,500 flops as on the large build
