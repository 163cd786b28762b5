=====================
Morehead-JSE sign-off
=====================

1 Revision
==========

Every figure of this document is given with the make target that measured
it and the revision it was measured on. A cell that says "not measured" has
no run on the present RTL. The targets measured by the testbench are given
in the README, and the issues that remain, with the last figures of missed
targets, in the document *Known issues*.

The figures of sections 2 and 3 come from one run of ``.ci/run`` on
revision de894ed, made from a clean clone with an empty home folder and
``JOBS=8`` on an 8-core machine with no other work on it. In its test phase
568 tests passed and none failed, besides the seven listed failures, which
failed with their expected messages. In the same run every formal task
passed and 32 mutants were killed, with the waivers M39 and M46. ``make
regress`` was run with ``JOBS=8`` on revision 69620a2, whose RTL is that of
de894ed. The present RTL differs from it only in how the memory port names
its control clients and counts a read's blocks (bfde679, no change of
behaviour), and ``.ci/run`` passed on bfde679 in 25 min 32 s with 568 tests
passed and the seven listed failures. There 764 tests passed and every listed failure failed with its
expected message, and one line failed otherwise:
``iso_diff_queued_sort_empty_l19000_s0`` stopped on the sort script's
files, which the lines sharing its test name wrote side by side. De894ed
gives each line a folder of its own, and the line run alone on 69620a2
failed with its expected message. The figures of sections 4 and 5 were
measured on revision c13d75c.

2 Continuous integration
========================

``.ci/run`` installs the packages it uses and then runs ``make lint``,
``make test`` with coverage built in, ``make coverage``, ``make elab``,
``make formal`` and ``dv/mutants/run_mutants.sh``. Lint and elab check their
two builds side by side. Every phase runs after a failed one, and the run
fails at the end if any phase failed. It prints the wall time and CPU
seconds of each phase. ``JOBS`` follows ``nproc``, and ``JOBS=2 .ci/run``
makes the run with two jobs. Nothing is read from or written to the home
folder.

``dv/run_tests.sh`` builds and runs from one pool of ``JOBS`` jobs. Every
build starts before any test, and the tests of a build start as soon as it
ends. The two builds of the engine's top-level testbench start first and
compile their C++ a file at a time on every job. The bus model self-test and
the unit builds follow on two jobs each, at a lower priority, on the cores
that the engine's builds leave idle. Among the tests that are ready, the one
with the longest wall-clock limit goes next. Every testbench is built with
less C++ optimization (``FAST_BUILD=1``), and the unit testbenches whose
tests take less than about 10 CPU seconds in all are built with none,
because their builds take longer than their tests. Every build and test
writes its CPU seconds beside its log.

The top-level testbench runs each test in a process of its own. Its test and
helper tasks, and the register tasks of the AXI4-Lite host model, are
compiled as C++ functions of their own (``no_inline_task``) instead of being
inlined into every process that reaches them. The tasks that drive the
engine's reset stay inlined with their callers, because Verilator's
scheduler does not see a write made inside a task that is not inlined. The
C++ that Verilator writes for the top-level testbench with ``COVERAGE=1``
and ``FAST_BUILD=1`` with the tasks out of line (revision d0a8552) is
compared with that of revision 675c1f5, whose tasks were all inlined, in the
following table. Lines are counted inside function bodies.

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 20 20

   * - Build
     - Lines in functions, tasks inlined
     - Lines in functions, tasks out of line
     - Largest testbench function, tasks inlined
     - Largest testbench function, tasks out of line
   * - Large
     - 3,090,072
     - 1,682,851
     - 144,054 (``iso_diff``)
     - 29,780 (``iso_diff``)
   * - Small
     - 2,274,417
     - 979,480
     - 92,984 (``iso_diff``)
     - 18,354 (``iso_diff``)

With the tasks out of line, the largest functions of the large build are
the coverage set-up (33,498 lines) and a block of the engine's clocked
logic (26,028 lines), which the testbench does not change.

A run aims at 20 minutes with 8 jobs and under 90 minutes with 2 jobs
(design review, R4-5). The run on revision de894ed took 28 min 8 s with 8
jobs, over that aim and within the half hour of the requirements, and its
test phase ran 575 tests. The run with 2 jobs has not been timed. The phase
times are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Phase
     - Wall time, 8 jobs
     - CPU seconds, 8 jobs
     - Wall time, 2 jobs
   * - lint
     - 0 min 24 s
     - 37
     - not measured
   * - test
     - 21 min 55 s
     - 10,407
     - not measured
   * - coverage
     - 0 min 16 s
     - 17
     - not measured
   * - elab
     - 1 min 11 s
     - 113
     - not measured
   * - formal
     - 0 min 12 s
     - 36
     - not measured
   * - mutants
     - 4 min 10 s
     - 1,121
     - not measured
   * - Whole run
     - 28 min 8 s
     - 11,734
     - not measured

3 Coverage
==========

``make coverage`` merges the data of a ``COVERAGE=1`` run of the CI list and
judges it as the test plan, section 5, describes. The target is 90% of the
line points and 90% of the branch points of ``rtl/``, with every cover point
of the test plan hit. The run on de894ed took the data of 568 tests.
The seven listed failures stop before they write their data and are left
out, so ``iso_diff_commit`` and ``iso_diff_queued_chain_empty`` of both
builds, the large build's ``iso_diff_queued_sort_empty``, the small
build's ``probe_rate_k8`` and the hash table's unit test ``iso_sweep`` add
no points. The
figures are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 25 25 25 25

   * - Unit
     - Line points
     - Branch points
     - Excluded
   * - col_reader
     - 208 of 212 (98.1%)
     - 188 of 188 (100%)
     - 0
   * - common
     - 33 of 34 (97.1%)
     - 72 of 72 (100%)
     - 0
   * - hash_table
     - 533 of 538 (99.1%)
     - 636 of 640 (99.4%)
     - 0
   * - host_if
     - 130 of 131 (99.2%)
     - 141 of 142 (99.3%)
     - 0
   * - key_norm
     - 85 of 93 (91.4%)
     - 120 of 120 (100%)
     - 8
   * - mem_port
     - 137 of 144 (95.1%)
     - 207 of 210 (98.6%)
     - 0
   * - partition
     - 179 of 183 (97.8%)
     - 247 of 250 (98.8%)
     - 0
   * - rac
     - 48 of 49 (98.0%)
     - 48 of 48 (100%)
     - 0
   * - result_writer
     - 110 of 110 (100%)
     - 141 of 142 (99.3%)
     - 0
   * - sched
     - 177 of 180 (98.3%)
     - 322 of 324 (99.4%)
     - 0
   * - scratch
     - 84 of 86 (97.7%)
     - 76 of 76 (100%)
     - 0
   * - sort
     - 288 of 289 (99.7%)
     - 462 of 470 (98.3%)
     - 0
   * - top
     - 52 of 52 (100%)
     - 73 of 74 (98.6%)
     - 0
   * - All of ``rtl/``
     - 2,064 of 2,101 (98.2%)
     - 2,733 of 2,756 (99.2%)
     - 8
   * - Cover points of the test plan hit
     - 53 of 53
     -
     -

4 Formal proofs
===============

``make formal`` runs the SymbiYosys tasks below side by side, and fails if
any fails or passes its time limit. Every proof is unbounded. On revision
c13d75c the ten tasks passed in 10 s of wall time and 30 CPU seconds. The
simulation assertions that state the same properties are ``a_count_total``
and ``a_out_lanes_ordered`` in the merge cell, ``a_exclusive`` and
``a_grant_free_banks`` in the bank table, ``a_eligible_bound`` in the round
robin and ``a_grant_bound`` in the grant stage. The tasks are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 20 44 12 12 12

   * - Task
     - Property
     - Method
     - Result
     - Revision
   * - ``merge_cell`` ``prove_w2``
     - A merge cell of two lanes and 3-bit keys loses, duplicates and
       reorders no record
     - k-induction
     - Passed in 10 s
     - c13d75c
   * - ``bank_owner`` ``prove_small``, ``prove_large``
     - No bank is owned by two slots, a group is granted only from banks
       that were free and swept, and a slot's banks are released only after
       its hash table has been idle for four cycles during its job end, at
       the sizes of each build
     - PDR
     - Passed in 0 s (small) and 3 s (large)
     - c13d75c
   * - ``grant_bound`` ``prove_small``
     - A context that stays eligible is granted before the other contexts
       receive more grants than the sum of their weights, weights fixed,
       small build
     - k-induction
     - Passed in 3 s
     - c13d75c
   * - ``grant_bound`` ``prove_small_free``
     - The same context is granted within 45 grants when weights change at
       any time, small build
     - PDR
     - Passed in 3 s
     - c13d75c
   * - ``grant_bound`` ``prove_stage_small``
     - The bound over pending work in the grant stage with its round robin,
       with readiness, aborts and slot occupancy free in every cycle,
       weights fixed, small build
     - k-induction
     - Passed in 5 s
     - c13d75c
   * - ``merge_cell`` ``cover_w2``, ``bank_owner`` ``cover_small``,
       ``grant_bound`` ``cover_small``, ``cover_stage_small``
     - Each harness reaches grants, releases, a bank granted again to
       another slot and a wait of the full bound
     - Cover
     - Passed in 0, 1, 0 and 3 s
     - c13d75c

5 Mutants
=========

``dv/mutants/mutants.tsv`` holds 40 planted one-line faults, drawn by
``dv/mutants/draw.sh`` across the units. They are deliberate test bugs,
each applied to a copy of the tree and never to the product. Rows M05, M09,
M13, M18, M20, M34 and M35 left the table because their lines are gone, and
later draws added rows. Each row names
the one test that kills it, on the unit variant that builds fastest, and
the row's copy builds that variant alone and runs that test, which must
pass on the unmodified tree. A copy takes the test phase's objects for its
unchanged files from the compiler cache. A row that names no test, or whose
test no longer kills it, fails the run.

A survivor is either proved equivalent by ``dv/mutants/equiv.sh`` (eqy on
the mutated module, or for a row of ``dv/mutants/proofs.tsv`` a sequential
miter checked by ABC's ``dprove``) or waived in ``dv/mutants/waivers.tsv``,
two rows at most. A passed proof is recorded in ``dv/mutants/proved.tsv``
(generated by ``dv/mutants/record_proofs.sh``) with the sha256 of the
mutated file and of the row, and is run again only when either changes. A
row whose line has moved is applied to the nearest line with its text, and
a tie between two lines fails the row. On revision c13d75c the six proofs
were taken from ``dv/mutants/proved.tsv`` without running again, and the
phase took 1 min 47 s and 608 CPU seconds, 579 of them in the copies' builds
and tests. The results are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Rows
     - Count
     - Revision
   * - Killed by their named test
     - 32
     - c13d75c
   * - Proved equivalent (M10, M14, M30, M31, M32, M36)
     - 6
     - c13d75c
   * - Waived (M39, M46)
     - 2
     - c13d75c
   * - Not killed, not proved and not waived
     - 0
     - c13d75c

6 Synthesis
===========

``make synth`` (``syn/synth_design.sh``) synthesizes the large build with
the ASAP7 flow, Yosys with the slang front end, one unit a run and four runs
at a time. Each unit of ``mhj_top`` is a run with the parameters the top
gives it, the merge cell is one run for the 63 alike in the merge network,
and the top is a run with the units as black boxes. The netlists are joined
and timed by OpenSTA at the slow corner against a 2.5 ns clock, with 500 ps
maximum and 50 ps minimum delay on every data port. Logic is not optimized
across unit boundaries. The figures come from before placement, with an
ideal clock and no wire load, so hold is not judged. Flip-flops are the DFF
cells of the netlist, and area is the footprint of cells and macros.
``syn/run_synth.sh <module>`` synthesizes and times one unit alone with the
same configuration and constraints. ``syn/synth_design.sh mhj_merge_tree``
treats the merge tree as ``make synth`` treats the whole design. The merge
cell and the tree, with its cells as black boxes, are one run each, and the
joined netlist is timed with every cell in it.

Every timing report lists, for each instance at the top of the timed
design, the worst setup slack and the failing and unconstrained endpoints,
and the worst setup path from a register of one instance to a register of
another. ``syn/run_synth.sh`` fails if either section is missing, if a line
does not parse or if its counts do not add up to the report's totals. The
last run of the whole design, on 35b989d, is given in the following table.
The section of its report for each unit came out empty, and the whole
design has not been synthesized since.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Quantity
     - Value
     - Revision
   * - Cells, macros included
     - 3,382,766
     - 35b989d
   * - Flip-flops
     - 476,594
     - 35b989d
   * - Macros
     - 165
     - 35b989d
   * - Area
     - 861,151 um2
     - 35b989d
   * - Worst setup slack, slow corner
     - -729.3 ps
     - 35b989d
   * - Total negative slack
     - -3,845,333.2 ps
     - 35b989d
   * - Failing endpoints
     - 13,524
     - 35b989d
   * - Worst path between two instances
     - not measured
     -

The flip-flops and worst setup slack of each unit, read from every endpoint
of the joined netlist, are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Unit
     - Flip-flops
     - Worst setup slack
     - Failing endpoints
   * - Merge tree (``u_merge_tree``)
     - not measured
     - not measured
     - not measured
   * - Hash table (``u_hash_table``)
     - not measured
     - not measured
     - not measured
   * - Memory port (``u_mem_port``)
     - not measured
     - not measured
     - not measured
   * - Scheduler (``u_sched``)
     - not measured
     - not measured
     - not measured
   * - Column reader (``u_col_reader``)
     - not measured
     - not measured
     - not measured
   * - Host interface (``u_host_if``)
     - not measured
     - not measured
     - not measured
   * - Run generator (``u_run_gen``)
     - not measured
     - not measured
     - not measured
   * - Result writer (``u_result_writer``)
     - not measured
     - not measured
     - not measured
   * - Partitioner (``u_partitioner``)
     - not measured
     - not measured
     - not measured
   * - Key normalizer (``u_key_norm``) and its queues
     - not measured
     - not measured
     - not measured
   * - Run writer (``u_run_writer``)
     - not measured
     - not measured
     - not measured
   * - Partition reader (``u_part_reader``)
     - not measured
     - not measured
     - not measured
   * - Page allocator (``u_page_alloc``)
     - not measured
     - not measured
     - not measured
   * - Reconfiguration and abort controller (``u_rac``)
     - not measured
     - not measured
     - not measured
   * - Hash table beat arbiter (``u_ht_beat_arb``)
     - not measured
     - not measured
     - not measured
   * - Result multiplexer (``u_result_mux``)
     - not measured
     - not measured
     - not measured

``syn/unit_paths.sh`` reads each unit of ``mhj_top`` alone with Yosys, with
the parameters the top gives it, lists every combinational path from an
input to an output port and follows the top's wiring to tag each as
breaking the unit boundary rule of the architecture, section 3.1, as a loop
back to its own unit, or as open at one end. It fails if it cannot read a
unit. The paths it finds are listed in the document *Known issues*.

The merge tree of the large build (64 ways, 63 merge cells, four lanes,
512-bit data, 256 pool blocks) was synthesized and timed whole, with its
cells, by ``syn/synth_design.sh mhj_merge_tree`` with ``SYN_JOBS=2`` and
``NUM_CORES=2`` on revision 675c1f5. The two Yosys runs took 29 minutes, and
the timing step held about 12 GB. Its figures are given in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - Instances, cells included
     - 1,701,537
   * - Flip-flops
     - 245,260
   * - Macros
     - 16 fakeram7_256x256
   * - Area
     - 279,154 um2
   * - Worst setup slack, slow corner
     - +84.6 ps
   * - Total negative slack, failing endpoints
     - 0.0 ps, 0
   * - Worst path
     - From the pool's fill read pointer through the feed's key forecast
       to the fetch's forecast key register

The flip-flops and worst setup slack of each instance of the merge tree in
the same run are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Instance
     - Flip-flops
     - Worst setup slack
     - Failing endpoints
   * - Fetch (``u_fetch``)
     - 23,606
     - +84.6 ps
     - 0
   * - Merge network (``u_net``)
     - 196,377
     - +167.9 ps
     - 0
   * - Feed (``u_feed``)
     - 17,368
     - +363.6 ps
     - 0
   * - Merge tree's own logic
     - 450
     - +768.2 ps
     - 0
   * - Output (``u_out``)
     - 1,060
     - +1,401.1 ps
     - 0
   * - Pool (``u_pool``)
     - 6,399
     - +1,500.8 ps
     - 0

The worst path into the merge network was read from the same netlist with
OpenSTA (``report_checks -through`` the network's leaf input pins). It
starts at a lane queue head of a leaf cell, passes the cell's lane compare
to its input ready (957 ps), the feed's choice of the leaving beat by that
ready and the beat select, and ends at a lane queue register of another
leaf cell (2,263 ps). The last gate of the beat select drives the 128 lane
queue registers of one record bit, 395 ps unbuffered. The worst path
through the leaf room flags has +382.3 ps. The margins of the fetch (3.4%
of the period) and of the merge network (6.7%) are small before
placement, and the record net that reaches every leaf will gain buffers
and wire in layout. The merge tree has not been laid out.

The hash table is synthesized and timed alone on the large build by
``syn/run_synth.sh mhj_hash_table``, a unit run and not a run of the whole
design. The walk store keeps the keys of its 96 walks, 128 bits each, in
flip-flops. Yosys sizes that array at 128 rows, so the flow's memory check
counts 16,384 bits, and the script raises the flow's memory limit to that
figure for this unit alone. With the earlier limit of 12,288 bits the run on
revision 671d6f7 stopped at the memory check, before mapping. The run with
the raised limit, on the same RTL, was stopped after 65 minutes on a shared
machine, 43 of them in ABC's mapping of the walk store (``mhj_ht_walks``),
so the hash table has no figures. The walk store has changed since
671d6f7.

The walk store alone was taken through the flow's Yosys steps up to ABC
on revision 675c1f5, and its ABC input was then mapped by ABC with the
flow's script (``abc_speed.script``) and the slow-corner libraries, with a
timer after each step. The store reaches ABC as 148,999 cells, of which
104,014 are two-input multiplexers and 20,097 are flip-flops, which gives
about 330,000 AND nodes. The time goes to the script's choice computation,
which runs six times (``&dch`` once and ``&synch2`` in each of five
later rounds). The ``&dch`` step took 690 s and the first two ``&synch2``
steps 568 and 471 s, while no other step took more than 23 s, so the six
choice steps come to about an hour for this module alone. The run was
stopped after 30 minutes. The size comes from the store's 96 entries of
196 bits (the key and 68 bits of walk state), each of which any of the four
lanes can write, which takes three multiplexers a bit, and from the
196-bit read of the offered entry by its index. The write cone alone is
about 123,000 AND nodes and took 208 s in ``&dch``. The same netlist is
146 cells deep in Yosys's gate netlist, on the path from the slot state
through the liveness of each entry, the 96-entry priority chain of the
dead walk pick (``drop_idx``), the slot of that walk and the slot returns
into the share counters. ABC's first two rounds brought it to 54 AND levels.
Whether that path meets 2.5 ns is not known until the hash table is timed.
The quantities the hash table's run would give are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Quantity
     - Value
   * - Instances
     - not measured
   * - Flip-flops
     - not measured
   * - Area
     - not measured
   * - Worst setup slack, slow corner
     - not measured
   * - Total negative slack, failing endpoints
     - not measured
   * - Worst path
     - not measured

7 Layout
========

``make pnr`` (``pnr/run_pnr.sh``) takes the units of ``mhj_top`` one at a
time through the stock OpenROAD flow on ASAP7, with the configuration
(``syn/config.mk``) and constraints (``syn/constraint.sdc``) of ``make
synth``. The whole design is far past the 40,000 cells a run may hold, so
every unit is laid out alone at the small build's sizes. A unit past 40,000
cells is laid out by its submodules, and its own logic between them is not
laid out. The run table at the head of ``pnr/run_pnr.sh`` names each run,
its module and the instance of the small build's ``mhj_top`` whose
parameters it takes. ``pnr/instance_params.py`` reads those parameters from
slang's elaborated design and hands them to the flow as a slang command
file, so a submodule gets exactly what its parent gives it. Of two or more
instances with the same parameters, one is laid out (a hash table bank for
the four, a merge cell for the fifteen). A submodule often has more ports
than its die edge holds at the table's utilization. Such a run is
floorplanned again at 90% of the utilization that gives the perimeter the
pin placer asks for. ``UNIT=`` selects runs by run name or module,
``PNR_WORK`` names the work folder and ``NUM_CORES`` defaults to 2.

One 2.5 ns clock serves the engine and both AXI ports. Every input has
500 ps maximum and 50 ps minimum delay, and every output 500 ps maximum and
-50 ps minimum delay, counted from the clock pin of one of the unit's own
flip-flops (``-reference_pin``), because in the whole design every unit port
is driven and sampled by flip-flops of the same clock tree. A fixed latency
on a virtual clock cannot follow the tree at both corners (122 to 146 ps at
WC and 68 to 87 ps at BC in the routed result multiplexer). The 50 ps clock
uncertainty applies to setup and hold. Setup and hold are timed at the slow
(WC) and fast (BC) corners. Hold is repaired to a 25 ps margin after clock
tree synthesis, where the repair is called again while hold still fails, up
to four times (``pnr/cts_repair.tcl``), and again after global routing.
Both repairs time the wires from estimates. In the routed result
multiplexer the extracted wires left the fast-corner hold slack of the
endpoints near failing between 12.6 ps below and 8.2 ps above the estimate
of the first repair, so a 10 ps margin left one output 2.6 ps short. The
25 ps margin only adds delay cells and relaxes no check. Arrays over 4,096
bits are fakeram macros behind the RAM wrapper.

The hold budget of a path between two units laid out apart is split at the
boundary as follows. The driving unit's output check asks that its output
change no earlier than 100 ps after the reference edge (the 50 ps of the
negated minimum output delay and the 50 ps uncertainty). The receiving
unit's input check assumes a change no earlier than 50 ps after its own
reference edge and adds the 50 ps uncertainty to its flip-flops' hold. The
two checks therefore add up with 50 ps to spare for the skew between the two
units' reference pins, so a boundary that passes both checks passes hold in
the joined design.

Hold repair of the result multiplexer pads every output to the 100 ps of the
output check and the flip-flop to flip-flop paths of its queue entries,
whose hold slack is about 2 ps with the 50 ps uncertainty. With the 10 ps
margin the repair added 941 delay cells after clock tree synthesis, and
with the 25 ps margin it adds 2,215.

``pnr/check_pnr.sh`` reads the corner report written from the final
database with extracted parasitics (``pnr/report_corners.tcl``), the
router's DRC report and the flow's metrics, final report and stage times.
It fails on a missing report or section, an unparsed line, an unrouted net,
a router DRC violation or a negative slack.
``make pnr`` also fails while a module of the run table is blocked.

The modules that cannot be laid out without an RTL split are given in the
following table, with their cells from synthesis at the small build's
sizes. They are also listed in the document *Known issues*.

.. list-table::
   :header-rows: 1
   :widths: 28 32 12 28

   * - Module
     - Instance
     - Cells
     - Reason
   * - ``mhj_run_gen``
     - ``u_run_gen``
     - 131,967
     - One module with no submodule
   * - ``mhj_partitioner_buf``
     - ``u_partitioner.u_buf``
     - about 51,600
     - Its own logic beside the write stage
   * - ``mhj_col_reader_buffer``
     - ``u_col_reader.u_buffer``
     - 44,499
     - One module with no submodule
   * - ``mhj_merge_tree_fetch``
     - ``u_merge_tree.u_fetch``
     - 43,650
     - One module with no submodule
   * - ``mhj_ht_chain``
     - ``u_hash_table.u_chain``
     - about 40,000
     - Its own logic beside the emit, match, node and scan stages
   * - ``mhj_mem_port_rob``
     - ``u_mem_port.u_rob``
     - about 35,000 of its own
     - Past 40,000 with its block lists, which are laid out alone

The finished runs are given in the following table, each with the revision
it was taken on. Cells exclude fill and tap cells, and run time is the sum
of the flow's stage times. Every run listed passed ``pnr/check_pnr.sh`` with
the present constraints and the 25 ps hold margin. For every row, the module
as elaborated with the parameters that ``pnr/instance_params.py`` gives it
is the same on the row's revision as in the present RTL, so every row is of
the present RTL. Two packages that these runs read have changed in parts
that the runs do not use. ``mhj_pkg.sv`` has gained the request's
``above_floor`` bit since 675c1f5, which no module of the 675c1f5 rows
uses. ``mhj_mem_port_pkg.sv`` has changed since cebe23f in the read caps and
the size of the control pool, which the firewalls do not use. The rows of the
memory port's arbiters (``mhj_mem_port_arb_rd`` and
``mhj_mem_port_arb_wr``) were taken on revision 434ebd8 and are of the
memory port arbiter with the control pool of reorder blocks. The
scheduler's loader (``mhj_sched_loader``) failed global routing with
congestion (GRT-0116) at its lowered utilization of 25%, and the page
allocator's run was stopped unfinished. A row of the run table that is not
listed here has no finished run on the present RTL.

.. list-table::
   :header-rows: 1
   :widths: 22 9 9 9 9 9 9 8 8 8

   * - Run
     - Cells
     - Area (um2)
     - WC setup (ps)
     - WC hold (ps)
     - BC setup (ps)
     - BC hold (ps)
     - Router DRC
     - Run time
     - Revision
   * - ``mhj_sched_sort``
     - 1,365
     - 138.6
     - +1,081.9
     - +65.0
     - +1,285.4
     - +19.0
     - 0
     - 4 min
     - cebe23f
   * - ``mhj_sched_part_lock``
     - 1,521
     - 152.0
     - +1,071.9
     - +62.8
     - +1,280.8
     - +23.4
     - 0
     - 3 min
     - cebe23f
   * - ``mhj_rac``
     - 3,554
     - 403.4
     - +1,243.4
     - +49.4
     - +1,355.2
     - +19.7
     - 0
     - 7 min
     - cebe23f
   * - ``mhj_result_mux``
     - 7,704
     - 894.0
     - +1,133.2
     - +47.3
     - +1,340.8
     - +18.7
     - 0
     - 21 min
     - 675c1f5
   * - ``mhj_ht_beat_arb``
     - 2,959
     - 308.5
     - +1,008.3
     - +53.0
     - +1,240.4
     - +23.4
     - 0
     - 6 min
     - cebe23f
   * - ``mhj_sched_issue``
     - 9,478
     - 983.0
     - +976.5
     - +46.1
     - +1,291.5
     - +18.6
     - 0
     - 38 min
     - cebe23f
   * - ``mhj_sched_grant``
     - 2,401
     - 234.4
     - +680.3
     - +44.7
     - +1,100.8
     - +23.1
     - 0
     - 5 min
     - cebe23f
   * - ``mhj_sched_part_0``
     - 7,074
     - 874.7
     - +1,159.0
     - +44.5
     - +1,341.7
     - +20.7
     - 0
     - 19 min
     - 675c1f5
   * - ``mhj_sched_part_1``
     - 7,101
     - 876.4
     - +1,154.6
     - +51.7
     - +1,333.0
     - +19.0
     - 0
     - 14 min
     - cebe23f
   * - ``mhj_sched_seq_0``
     - 19,013
     - 1,984.7
     - +500.5
     - +53.1
     - +962.3
     - +13.8
     - 0
     - 52 min
     - 675c1f5
   * - ``mhj_sched_seq_1``
     - 18,606
     - 1,953.3
     - +618.3
     - +28.2
     - +1,031.1
     - +16.0
     - 0
     - 40 min
     - 675c1f5
   * - ``mhj_mem_port_arb_rd``
     - 3,928
     - 418.6
     - +533.7
     - +46.2
     - +1,017.3
     - +20.8
     - 0
     - 8 min
     - 434ebd8
   * - ``mhj_mem_port_arb_wr``
     - 3,936
     - 406.7
     - +737.7
     - +52.4
     - +1,112.9
     - +20.9
     - 0
     - 7 min
     - 434ebd8
   * - ``mhj_mem_port_issue_rd``
     - 1,918
     - 214.0
     - +1,218.9
     - +48.3
     - +1,342.2
     - +22.8
     - 0
     - 5 min
     - 675c1f5
   * - ``mhj_mem_port_issue_wr``
     - 1,756
     - 194.1
     - +1,196.8
     - +47.1
     - +1,331.6
     - +22.3
     - 0
     - 4 min
     - 675c1f5
   * - ``mhj_mem_port_fw_rd``
     - 9,090
     - 1,064.0
     - +934.1
     - +55.7
     - +1,474.7
     - +20.8
     - 0
     - 21 min
     - cebe23f
   * - ``mhj_mem_port_fw_wr``
     - 9,772
     - 1,109.7
     - +874.4
     - +52.4
     - +1,503.5
     - +16.3
     - 0
     - 20 min
     - cebe23f

The runs were made by ``make pnr`` with ``UNIT=`` naming them, ``PNR_WORK``
set and ``NUM_CORES=2``, one after another beside other builds.

8 Gate-level runs
=================

``make gate`` (``dv/gate/run_gate.sh``) runs a routed netlist of ``make
pnr`` in Icarus with the ASAP7 ``*RVT*.v`` cell models, ``empty.v`` and the
fakeram models, with every flip-flop starting unknown. The testbench holds
reset for four cycles with known inputs and checks that every control output
is known in the last reset cycle and every cycle after it. The result
multiplexer and the reconfiguration and abort controller have testbenches of
their own. For every other unit the bench is derived from the netlist's
ports (``dv/gate/gate_bench.py``) with the control outputs of
``dv/gate/control_outputs.txt``, and drives idle inputs for 50 cycles after
reset and then random inputs for 600.

``make gate_top`` (``dv/gate/run_gate_top.sh``) runs one top-level test of
the small build (``smoke`` by default, ``GATE_TEST=`` for another) in
Verilator with unit netlists in place of their RTL, each flattened by Yosys
and wrapped in the unit's RTL header (``dv/gate/netlist_wrapper.py``). Cell
models are written from the functions of the ASAP7 Liberty files, and
flip-flops start from random values. It replaces only the run generator, the
page allocator, the reconfiguration and abort controller, the beat arbiter
and the result multiplexer, because the testbench's checks and the engine's
assertions reach into the other units by hierarchical name.

The runs are given in the following table.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Run
     - Result
     - Make target
     - Revision
   * - Every routed unit from unknown state
     - not measured on this revision
     - ``make gate UNIT=<module>``
     -
   * - Small-build top-level test on unit netlists
     - not measured on this revision
     - ``make gate_top``
     -
