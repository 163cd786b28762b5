# Morehead-JSE

Morehead-JSE is a hash-join and sort offload engine shared by up to 16 host
contexts. Jobs arrive on per-context submission rings in host memory, are granted
by weighted round robin into four plan slots and run side by side on one set of
pipelines. Every beat inside the engine carries its plan slot and epoch, so a
commit or an abort on one context never flushes another context's work. All
memory traffic goes through one AXI4 manager with a per-job window firewall.

The large build has 16 contexts, four plan slots, four lanes, a 512 KiB hash table
in 16 banks and a 512-bit AXI4 manager. The small build (four contexts, two slots,
one lane, four banks, 256-bit AXI4) comes from the same RTL through the top
parameter `BUILD`. One clock (400 MHz target on ASAP7) and one synchronous
active-low reset serve the whole block.

## Block diagram

```
      AXI4-Lite (32-bit)                              o_irq[contexts]
          |                                                ^
  +-------v------------------------------------------------+------+
  | mhj_host_if   registers, rings, staged windows, completions   |
  +-------+--------------------------------------^----------------+
          | descriptors                          | completions
  +-------v-----------------+   end / release  +-+----------------+
  | mhj_sched  round robin, +<---------------->+ mhj_rac  job end, |
  | slots, commit, sequencer|                  | banks, fence      |
  +-------+-----------------+                  +-------------------+
          | stream commands, slot state broadcast
  +-------v--------+   +--------------+   +------------------+   +-------------------+
  | mhj_col_reader +-->| mhj_key_norm +-->| mhj_hash_table   +-->| mhj_result_writer |
  +-------^--------+   +--+--------+--+   | chains, chain    |   +---------^---------+
          |               |        |      | engine, log      |             |
          |               |        |      +--------^---------+             |
          |               |        v               | partition records     |
          |               |  +-----------------+   +-----------------+     |
          |               |  | mhj_partitioner +-->| mhj_part_reader |     |
          |               |  +-----------------+   +-----------------+     |
          |               v                                                |
          |        +-------------+   +---------------+   +-----------------+-+
          |        | mhj_run_gen +-->| mhj_run_writer|<--+ mhj_merge_tree    |
          |        +-------------+   +---------------+   +-------------------+
          | reads                                                        | writes
  +-------+--------------------------------------------------------------v---------+
  | mhj_mem_port   arbitration, credits, firewall, IDs, reorder blocks, tracking   |
  | mhj_page_alloc scratch pages: reservations, page lists, owners                 |
  +-------------------------------------+------------------------------------------+
                                        |
                                AXI4 manager (512-bit)
```

## Features

| Feature | State |
|---|---|
| AXI4-Lite register file, rings, doorbells, staged windows, interrupts | Built |
| Weighted round robin into plan slots, shadow loading, epochs, commit checks | Built |
| Memory port: 64 read and 32 write IDs, per-client ID floors and caps, two-stage firewall with scratch page owners, reads up to 1 KiB in 128-byte reorder blocks, arrival-order clients, per-job write tracking, discard | Built |
| Scratch page allocator: reservations at commit served oldest first, three page lists a job, splice at job end, pool registers | Built |
| Column reader: unaligned chunks, 1/2/4/8-byte columns, validity bitmaps, banked column block pools read as even/odd beat pairs, with two blocks a column reserved for every slot and at most half a pool a slot, four rows a cycle with one to four key columns | Built |
| Key normalizer: order-preserving transforms, join and sort keys, never-match, four-stage hash, an input queue a destination with credits counted at the column reader's pick | Built |
| Hash table: 16 banks, 12-entry dispatch window, hazards, all six join types on chip, match-bit scan | Built |
| Overflow chains: bucket spill to a chain log in 1 KiB bursts, 256-bit chain filter, chain engine with 64 walks, chain match bits, log scan | Built |
| Sort: 16-record bitonic run generator, run writer, 64-way four-wide merge tree with forecasting, multi-pass merging through run lists | Built |
| Result writer: per-slot packers, 1 KiB bursts in a banked buffer, bounds check | Built |
| Job end on exact slot quiet, bank owner table with oldest-first allocation, fence, two pending completion entries a context reserved at the grant | Built |
| Abort of a context's active and shadow jobs | Built |
| Radix partitioner: up to 256 partitions a side, write-combining buffers flushed as 256-byte bursts into 4 KiB scratch pages, partition sequencer and reader for partitioned joins | Built |

The interface specification, the architecture, the design review, the model
checks and the test plan are in `doc/`. Software sees the registers through
`sw/mhj_regs.h`.

## Running

The test command is `make lint test elab`. It needs Verilator 5.052, slang and
Yosys 0.69 with `read_slang` on the path.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds; waivers and their reasons are in the Makefile and beside each `lint_off` |
| `make test` | Builds every unit testbench and the top-level testbench of both builds and runs the CI list of tests on fixed seeds, ending with `N passed, N failed`; each test has a wall-clock limit of 600 s, or its own `+wall_seconds=` |
| `make regress` | Runs every test, the CI list and the lines marked `regress` in the tests lists (longer variants, extra seeds, rate variants), outside CI |
| `make elab` | Yosys reads the whole design of both builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | Merges the coverage data of a `COVERAGE=1 dv/run_tests.sh` run, annotates the sources and fails below 90% of the RTL's line or branch points, on a missed cover point or on missing or stale data (test plan, section 5) |
| `make mutants` | Applies each planted fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs the tests that kill it |
| `make formal` | Runs the SymbiYosys proofs of `formal/` side by side and fails if any fails or runs past its time limit |
| `make grant_plant` | Plants a starvation in the scheduler's grant stage of a copy and checks that `a_grant_bound` fires in the small build's scheduler test `random` |
| `make iso_plant` | Plants a hold split across the column reader and the hash table in a copy and checks that `a_iso_hold` fires in the large build's `iso_abort` test; `TOP_LOCK` names a lock file for its build |
| `make synth` | Synthesizes the large build with the ASAP7 flow (`syn/`), a run a unit, and times the joined netlist at the slow corner |
| `make pnr` | Lays out units of the small build one at a time with the ASAP7 flow and checks each routed result (`UNIT=<module>` for one), outside CI |
| `make gate` | Runs a routed unit netlist from unknown state in Icarus (`UNIT=`, the result multiplexer by default), outside CI |
| `make gate_top` | Runs a small-build top-level test with unit netlists in place of their RTL (`GATE_UNITS=`, `GATE_TEST=`), outside CI |
| `make model` | Runs the Murphi models of `model/` (needs the `rumur` package), outside CI |

The test lists and the tests only in `make regress` are given in the test
plan, section 4. A release passes `make regress`.

## Continuous integration

`.ci/run` runs `apt-get update` and installs the packages it uses, then runs
`make lint`, `make test` with coverage built in, `make coverage`, `make elab`,
`make formal` and the mutants. Lint and elab check their two builds side by
side. It prints the wall time and CPU seconds of each phase, goes on after a
failed phase and fails at the end if any phase failed. `JOBS` follows
`nproc`, and `JOBS=2 .ci/run` makes the run with two jobs. Nothing is read
from or written to the home folder, so a clean clone with an empty one works.

`make test` runs the CI list of the test plan, section 4. `dv/run_tests.sh`
builds and runs from one pool of `JOBS` jobs. Every build starts before any
test, the top-level ones first, and a variant's tests start as soon as its own
build ends, so unit tests and the small build's tests run while the large top
level still compiles. Among the tests that are ready, the one with the longest
wall-clock limit goes next. The top-level builds split their C++ into four
groups, because more would need over 20 GB with both compiling at once. Unit testbenches are built with less
C++ optimization (`FAST_BUILD=units`), because their builds take longer than
their tests, and those whose tests take less than about 10 s of CPU in all
and 3 s in one are built with none. That halves their builds and makes their tests about six times
slower, which costs less. Every build and test writes its CPU seconds
(`build.cpu`, `<test>.cpu`) beside its log.

Each mutant row names the one test that kills it, the shortest on the unit
variant that builds fastest, found with `dv/mutants/run_mutants.sh --find`
on copies built with `FAST_BUILD=1`. The row's copy builds that variant alone
and runs that test alone, which must pass on the unmodified tree. A row that
names no test, or whose test no longer kills it, fails the run. A copy is
built with the run's own settings, in CI those of the test phase, and differs
from the unmodified variant in the C++ of a few Verilator output files, so the
compiler cache (`OBJCACHE=ccache`) gives it the test phase's objects for the
rest (a page allocator copy took 66 CPU seconds cold and 4 from the cache).
CI runs one row a job. The surviving rows are
either waived (`dv/mutants/waivers.tsv`, two at most, each with its reason) or
proved equivalent. A proof is recorded in `dv/mutants/proved.tsv` (generated
by `dv/mutants/record_proofs.sh`) with the sha256 of the mutated file and of
the row's old and new text, and is run again only when either changes. A
proof run again that fails or does not finish fails CI. Surviving rows are not
simulated in CI, because their proof or waiver already says that no test can
kill them. A row whose line has moved is applied to the nearest line with its
text, and a tie between two lines fails the row until its line number is set
again. `dv/mutants/run_mutants.sh --suite` runs every row against its whole
suite.

### Run time

The aim is 20 minutes with 8 jobs and under 90 minutes with 2 (design review,
R4-5). The last `.ci/run` of the present CI list, on a clean clone with 8 jobs
and a machine that also ran other simulations (load average about 10), took
45 min 36 s: lint 34 s, test 17 min 38 s, coverage 7 s, elab 1 min 17 s,
formal 13 s and mutants 25 min 47 s. Most of the mutant phase went to four
proofs run again on changed files and to the rows that then ran their whole
suites. A run with 2 jobs was not made.

Since then every mutant row runs its one test, and its copy takes the test
phase's objects from the compiler cache. The parts were measured again in CPU
seconds, as `dv/run_tests.sh` and `dv/mutants/run_mutants.sh` record them, on
a machine shared with other simulations and layout runs (load average 11 to
15 on 8 cores). The parts are given in the following table.

| Part | CPU seconds | How it was found |
|---|---|---|
| lint, both builds side by side | 48 | measured, 52 s wall |
| Unit builds, 34 variants with coverage | 2,680 | measured |
| Unit tests, 326 | 808 | measured |
| Small top-level build with coverage | 2,075 | measured, 1,138 s wall |
| Small top-level tests with coverage, 46 | 948 | measured; longest `chain_match_bytes` 260 and `equal_keys` 133 |
| Large top-level build with coverage | about 2,600 | not measured; 2,148 without coverage |
| Large top-level tests with coverage, 45 | about 2,400 | not measured; taken as 2.5 times the small build's |
| coverage | 12 | measured |
| elab, both builds side by side | 208 | measured, 289 s wall |
| formal | about 60 | not measured again |
| mutants, 33 rows from the test phase's cache | 1,174 | measured, 1,069 s wall a row at a time |
| Whole run | about 13,000 | |

With 2 jobs every phase is bound by its work, so the run takes about half its
CPU seconds, about 110 minutes at these figures. The 8-job run above bounds
the test phase at 8,464 CPU seconds (17 min 38 s on 8 cores) on a less loaded
machine, against about 11,500 here. Scaled by that ratio the run with 2 jobs
takes about 83 minutes. With 8 jobs the test phase is held by its longest
chain, the large top-level build with coverage (785 s in the run above) and
then `equal_keys`, and stays near 18 minutes. With lint and elab side by side
and the mutant rows run eight at a time from the cache, the estimate is about
22 minutes, over the aim. Both figures are estimates, and the timed run with 8
and with 2 jobs replaces them. `.ci/run` prints each phase's wall time and CPU
seconds.

## Measured results

The figures below were measured by the testbenches named in the last column.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Probes a cycle, large build, 64K probes against 12,288 uniform rows, 25% matches, 200-cycle latency, with the AXI read channel's beats a cycle over the probe phase | 3.0 | 3.08 with 8-byte keys (met, read 0.79; 3.25 before the read ID floors); 2.60 with 12-byte (read 0.84), 2.29 with 16-byte (read 0.87), 2.49 as a full outer join counted to its last output write, outer scan included, with the log scan read in bursts (2.53, read 0.71, before the bursts) (missed) | `make test` (top `probe_rate_k8`), `make regress` (top `probe_rate_k12`, `probe_rate_k16`, `probe_rate_full`) |
| Probes a cycle on a 12,288-row table whose keys fit the buckets | none | 3.92 | `make regress` (top `probe_rate`) |
| Records a cycle at the merge root, 64 runs of 1,024, 200-cycle latency, with the AXI read and write channel beats a cycle over the final pass | 3.5 | 3.83 random (met, read 0.94, write 0.96), 3.89 all-equal (met, read 0.93, write 0.97), 3.89 presorted (met, read 0.93, write 0.97); 3.27 random, 3.87 equal and presorted under the earlier merge read cap of 60, before the ID floors and the fetch change; 2.96, 3.03 and 3.03 (read 0.73, write 0.74 to 0.76) when a result burst's request waited for its first beat | `make test` (top `sort_rate_random`), `make regress` (top `sort_rate_equal`, `sort_rate_presorted`) |
| Records a cycle at the merge tree's output alone, same workload, seeds 40 to 42 | none | 3.69 random, 3.76 equal, 3.77 presorted (3.73, 3.73 and 3.66 before the fetch change, 3.67, 3.72 and 3.66 before the merge cell of 24 records) | `make test` (merge tree `rate_random`), `make regress` (merge tree `rate_equal`, `rate_presorted`) |
| Records a cycle at the merge tree's output alone, same workload, reads held 235 cycles under the memory port's merge read cap, seeds 43 to 45 | none | 3.56 random, 3.60 equal, 3.60 presorted under the cap of 54 (3.58, 3.60 and 3.60 before the fetch change, 3.45, 3.47 and 3.47 under a cap of 52, 3.67, 3.81 and 3.80 under the earlier limit of 60) | `make test` (merge tree `rate_port_random`), `make regress` (merge tree `rate_port_equal`, `rate_port_presorted`) |
| Lookups a cycle in the hash table alone, 12-entry window | none | 3.62 | `make test` (hash table `throughput`) |
| Column reader rows a cycle at 200-cycle latency, one to four key columns | none | 4.00 aligned, 3.89 to 4.00 unaligned (3.89 with four 4-byte columns) | `make test` (column reader `rate`, `rate_mix`) |
| Column reader rows a cycle of one 8-byte column beside a slot whose destination gives no credit, 200-cycle latency | 3.0 large, 0.95 small (test plan, section 6) | 3.42 large, 1.00 small | `make test` (column reader `rate_held`) |
| Memory port read beats a cycle at 200-cycle latency, 256 B, 1 KiB and arrival-order reads | none | 1.000 | `make test` (memory port `tput`, `tput_long`, `tput_arrival`) |
| Run generator records a cycle | none | 4.00 | `make test` (run generator `throughput`) |
| Result writer W beats a cycle | none | 0.95 to 0.97; with the memory port's request path modelled as seven cycles from request to first data pull, 0.95 large and 0.96 small (0.71 and 0.82 when a request waited for its first beat) | `make test` (result writer `throughput`, `throughput_port`, `small_throughput_port`) |
| Partition spill records a cycle, 200-cycle latency | none | 0.97 large build, 0.53 small build | `make regress` (top `part_rate`) |
| Partition read-back rows a cycle, 200-cycle latency | none | 2.00 large build, 0.99 small build | `make test` (partition reader `rate`) |
| Partition loop cycles with every partition empty, three-cycle lookup latency | none | 516 for 256 partitions (large build), 132 for 64 (small build) | `make test` (partition sequencer `loop_cost`) |
| Largest count of the isolation hold checker for one event on another context, per event type (architecture, section 13.6) | at most 32 cycles | large build: job end 2, shadow load 2, partition restart 0, merge pass end 1 (`iso_commit` 2, `iso_abort` 2, `iso_part` 2, `abort_reclaim` 2, `abort_spill` 0, run A of `iso_diff` 1); small build not yet run with this checker | `make test` (top `iso_commit`, `abort_reclaim`, `iso_diff`), `make regress` (top `iso_abort`, `iso_part`, `abort_spill`) |
| Longest run of cycles in which no other context moves an AXI beat, near a commit or abort (the longest such run away from events in parentheses), printed beside the checker and not judged | none | large build: 50 (108) `iso_commit`, 43 (71) `iso_abort`, 94 (286) `iso_part`, 78 (221) `abort_reclaim`, 56 (64) `abort_spill`; small build, before the checker: 229 (167), 53 (84), 261 (303), 178 (398), 211 (220) in the same order | `make test` (top `iso_commit`, `abort_reclaim`), `make regress` (top `iso_abort`, `iso_part`, `abort_spill`) |
| Largest rise of another context's beat delay charged to one event, against a rerun without context 0's six zero-row commits and two aborts, fixed 200-cycle latency, responses in the order they fall due | at most 32 cycles | large build 399 (abort in build), commits 20 to 95, with the hold checker at 1 in the same run (divergence of the two runs, test plan, section 3.3); small build not yet run with the memory model in order (missed, see known issues) | `make test` (top `iso_diff`) |
| Cycles from an aborted job's last response to PAGES reading 0 and its completion write | within 512 cycles | large build: build 238, probe 25, chain walk 28, run generation 24, merge pass 24 (`abort_reclaim`), partition spill 24 and 24 (`abort_spill`), six join aborts beside streams 28 (`iso_abort`), three beside partitioned joins 28 to 119 (`iso_part`); small build not yet run in this round | `make test` (top `abort_reclaim`), `make regress` (top `abort_spill`, `iso_abort`, `iso_part`) |

## Coverage

`COVERAGE=1 dv/run_tests.sh` builds the testbenches with Verilator line and
cover-point coverage and writes each test's data beside its log, and
`make coverage` merges and judges it (test plan, section 5). The target is 90%
of the line points and 90% of the branch points of `rtl/`, with every
cover point of the test plan hit. A unit is a folder of `rtl/`. A listed
failing test stops before it writes its data and is left out, and a shortfall
listed in `dv/known_failures.txt` is reported without failing the run.

The figures below come from `make coverage` on the data of every unit suite
and of the small build's top-level CI list, run with coverage on this revision
(369 data files). The large build's top-level tests were not run, so the run
itself failed on their missing data. The figures are given in the following
table.

| Unit | Line points | Branch points | Excluded |
|---|---|---|---|
| col_reader | 199 of 203 (98.0%) | 184 of 184 (100%) | 0 |
| common | 33 of 34 (97.1%) | 72 of 72 (100%) | 0 |
| hash_table | 371 of 375 (98.9%) | 458 of 460 (99.6%) | 0 |
| host_if | 106 of 107 (99.1%) | 110 of 110 (100%) | 0 |
| key_norm | 53 of 61 (86.9%) | 66 of 66 (100%) | 8 |
| mem_port | 105 of 112 (93.8%) | 175 of 176 (99.4%) | 0 |
| partition | 175 of 180 (97.2%) | 245 of 248 (98.8%) | 0 |
| rac | 46 of 47 (97.9%) | 46 of 46 (100%) | 0 |
| result_writer | 77 of 77 (100%) | 120 of 120 (100%) | 0 |
| sched | 177 of 180 (98.3%) | 322 of 324 (99.4%) | 0 |
| scratch | 84 of 86 (97.7%) | 76 of 76 (100%) | 0 |
| sort | 254 of 255 (99.6%) | 420 of 428 (98.1%) | 0 |
| top | 41 of 41 (100%) | 63 of 64 (98.4%) | 0 |
| All of `rtl/` | 1,721 of 1,758 (97.9%) | 2,357 of 2,374 (99.3%) | 8 |

The eight missed key normalizer points are the case items of `width_mask` and
`sign_bit` in `mhj_key_norm_lane`. Every width is used by the tests, but
Verilator 5.052 counts 0 for a case item whose statement is a `return`. They
stay in the figures, because they are reachable. The eight exclusions are the
CRC constant functions of `mhj_key_hash`, which run only at elaboration.

All 53 cover points of the test plan were hit in that run. `c_sort_no_records`
is written on the end of a sort job with status OK and zero rows, because a
sort of zero records makes no run, and `sort_sizes` hit it 3 times.
`c_commit_doorbell_race` was hit once, by `iso_commit`, and
`c_match_bits_spill` 1,311 times, by `chain_match_bytes`. The report fails
when the cover points of the test plan's table and of
`dv/coverage/mhj_top_cover.sv` differ.

## Formal proofs

`make formal` runs the SymbiYosys proofs of `formal/`, each unbounded, in
under four minutes. The merge cell loses, duplicates and reorders no record
(two lanes, 3-bit keys, k-induction). Hash bank ownership is proved on the job
end controller with its bank table at the sizes of both builds (PDR). No bank
is owned by two slots, a group is granted only from banks that were free and
swept, and a slot's banks are released only after its hash table has been
idle for four cycles during its job end. On the small build, a context that
stays eligible is granted before the other contexts receive more grants than
the sum of their weights (weights fixed, k-induction), and within 45 grants
when weights change at any time (PDR). The same bound holds over pending work
for the scheduler's grant stage with its round robin, with readiness, aborts
and slot occupancy free in every cycle (small build, weights fixed,
k-induction). Cover tasks show that each harness reaches grants, releases, a
bank granted again to another slot and a wait of the full bound. The simulation assertions that state the same properties are
`a_count_total` and `a_out_lanes_ordered` in the merge cell, `a_exclusive`
and `a_grant_free_banks` in the bank table, `a_eligible_bound` in the round
robin, and `a_grant_bound` in the grant stage. The last applies the bound to
pending work (interface specification, section 12.2), computed from the host's
ready, the abort and the slot occupancy rather than from the round robin's
eligible input.

## Synthesis

`make synth` (`syn/synth_design.sh`) synthesizes the large build with the
ASAP7 flow (Yosys with the slang front end, hierarchical) one unit a run, four
runs at a time. Each unit of `mhj_top` is a run of its own with the parameters
the top gives it, the merge cell is one run for the 63 alike in the merge
network, and the top is a run with the units as black boxes. The netlists are
then joined and the whole design is timed by OpenSTA at the slow corner
against a 2.5 ns clock, with 500 ps maximum and 50 ps minimum delay on every
data port. Logic is not optimized across unit boundaries. The figures come
from before placement, with an ideal clock and no wire load, and hold is not
yet meaningful. Flip-flops are the DFF cells of the netlist, and area is the
footprint of cells and macros.

The whole large build was last synthesized on the revision with the merge
cell of 24 records and the registered clear, before the pending completion
entries, destination credits and result burst queue were added, with the
figures below. The Yosys runs took 202 minutes and the timing run about 20
minutes and 17 GB, on a machine shared with simulations (load average 10 to 30),
so neither time is that of a quiet machine.

| Quantity | Value |
|---|---|
| Cells, macros included | 3,251,006 |
| Flip-flops | 450,581 |
| Macros | 96 fakeram7_256x256, 53 fakeram7_64x256, 16 fakeram7_2048x39 |
| Area | 841,845 um2 |
| Worst setup slack, slow corner | -686.1 ps (merge tree, see below) |
| Total negative slack | -5,050,824.5 ps |
| Failing endpoints | 15,029, all in the merge tree |

The flip-flops and worst setup slack of each unit in that run, read from
every endpoint of the joined netlist, are listed in the following table.

| Unit | Flip-flops | Worst setup slack | Failing endpoints |
|---|---|---|---|
| Merge tree (`u_merge_tree`), network of 63 cells included | 245,007 | -686.1 ps | 15,029 |
| Hash table (`u_hash_table`) | 65,442 | +242.4 ps | 0 |
| Memory port (`u_mem_port`) | 29,133 | +416.3 ps | 0 |
| Scheduler (`u_sched`) | 17,360 | +525.2 ps | 0 |
| Column reader (`u_col_reader`) | 17,234 | +362.2 ps | 0 |
| Host interface (`u_host_if`) | 14,864 | +283.2 ps | 0 |
| Run generator (`u_run_gen`) | 12,782 | +537.5 ps | 0 |
| Result writer (`u_result_writer`) | 12,734 | +945.4 ps | 0 |
| Partitioner (`u_partitioner`) | 11,836 | +561.4 ps | 0 |
| Key normalizer (`u_key_norm`) | 8,737 | +832.7 ps | 0 |
| Run writer (`u_run_writer`) | 6,885 | +285.0 ps | 0 |
| Partition reader (`u_part_reader`) | 4,488 | +870.0 ps | 0 |
| Page allocator (`u_page_alloc`) | 1,667 | +880.6 ps | 0 |
| Reconfiguration and abort controller (`u_rac`) | 1,617 | +1,226.1 ps | 0 |
| Hash table beat arbiter (`u_ht_beat_arb`) | 792 | +1,579.0 ps | 0 |
| Result multiplexer (`u_result_mux`) | 3 | +1,619.1 ps | 0 |

The worst path starts at a slot epoch register of the scheduler, runs through
the hash table's chain liveness compare and the memory port's read grant into
a buffer tree of the merge tree's fetch unit that
fans out to every leaf, and ends in the feed's `second_filled_r` flags, 3.12 ns
after the clock. The merge tree's slot liveness must be registered a bit a
slot, as the column reader's is. The hash table, host interface and run writer
meet timing with less than the aimed 10% of the period.

The whole large build was synthesized again by `make synth` on the revision
with the merge tree's fetch choosing the next block read only after the port
takes the last, and its block event registered with the request, on a quiet
machine: Yosys runs 20 minutes, 3,382,766 cells, 476,594 flip-flops, 165
macros, 861,151 um2, worst setup slack -729.3 ps, total negative slack
-3,845,333.2 ps and 13,524 failing endpoints, all in the merge tree; every
other unit met timing (worst: run writer +268.1 ps, hash table +237.6 ps, host
interface +211.6 ps). The worst path of that run starts at the feed's
`taken_leaf_r` and ends in a pool RAM's `forward_data_r`; only that worst path
was read, so whether fetch paths still fail in that run is not known. The
report's per-unit flip-flop section came out empty in that run and the script
did not fail on it. The section now ends in a closing line, and
`syn/run_synth.sh` fails if it is missing, if a line does not parse or if its
counts do not add up to the flip-flop total (checked on a run of the
reconfiguration and abort controller alone). `syn/synth_design.sh` also lists
the flip-flops of each unit netlist after the Yosys runs. A third run on the
same revision was stopped in its Yosys phase because the machine ran out of
memory. The worst setup slack of each unit in the second run is given in the
following table, with the flip-flops of the three unit netlists that the third
run finished. This is the second attempt at the clock, and the miss is listed
under known issues.

| Unit | Flip-flops | Worst setup slack |
|---|---|---|
| Merge tree (`u_merge_tree`) | 63 merge cells of 3,114 each, the rest not counted | -729.3 ps |
| Hash table (`u_hash_table`) | not counted | +237.6 ps |
| Memory port (`u_mem_port`) | 28,663 | +371.8 ps |
| Column reader (`u_col_reader`) | 17,258 | +346.8 ps |
| Host interface (`u_host_if`) | not counted | +211.6 ps |
| Run writer (`u_run_writer`) | not counted | +268.1 ps |
| Run generator (`u_run_gen`) | not counted | +520.6 ps |
| Partitioner (`u_partitioner`) | not counted | +520.7 ps |
| Scheduler (`u_sched`) | not counted | +637.8 ps |
| Page allocator (`u_page_alloc`) | not counted | +880.6 ps |
| Partition reader (`u_part_reader`) | not counted | +919.7 ps |
| Result writer (`u_result_writer`) | not counted | +1,032.2 ps |
| Reconfiguration and abort controller (`u_rac`) | not counted | +1,266.9 ps |
| Key normalizer (`u_key_norm`) | not counted | +1,446.5 ps |

The previous whole-design run, before the merge cell of 24 records, gave
3,377,296 cells, 515,521 flip-flops (309,954 in the merge tree), 868,123 um2,
-1,989.9 ps and 91,556 failing endpoints.
Timed alone from the netlists of the earlier run, with the same port delays,
these units met timing: key normalizer +1,335.3 ps, reconfiguration and
abort controller +1,275.8 ps, result writer +1,026.7 ps, run generator
+903.0 ps, partition reader +887.4 ps, page allocator +836.6 ps, scheduler
+820.7 ps, run writer +618.0 ps, host interface +599.2 ps, partitioner
+492.7 ps and memory port +369.0 ps.

Units were also synthesized and timed alone with the same configuration and
constraints by `syn/run_synth.sh <module>`, with the results in the following
table.

| Unit | Revision | Cells | Flip-flops | Macros | Area (um2) | Worst setup slack | Failing endpoints |
|---|---|---|---|---|---|---|---|
| Column reader | bitmap windows in flops | 222,207 | 24,067 | 20 fakeram7_64x256 | 57,334 | -792.9 ps | 6,464 |
| Column reader | bitmaps read in 32-bit chunks | 175,086 | 17,033 | 20 fakeram7_64x256 | 51,021 | -526.1 ps | 6,464 |
| Column reader | registered slot liveness and an issue stage (this revision) | 174,289 | 17,234 | 20 fakeram7_64x256 | 51,026 | +362.2 ps | 0 |
| Hash table | chain log counted in the decision cycle | 491,623 | 62,419 | 83 | 272,185 | -198.1 ps | 687 |
| Hash table | registered spill flags and log stage (this revision, before its one-term busy change) | 465,583 | 65,438 | 83 | 270,476 | +212.1 ps | 0 |
| Memory port | this revision | 184,530 | 29,133 | 4 fakeram7_256x256 | 35,714 | +369.0 ps | 0 |
| Partitioner | this revision | 121,862 | 11,836 | 10 fakeram7_256x256 | 42,150 | +492.7 ps | 0 |
| Merge cell | 32 records, merger in three stages | 22,736 | 4,148 | none | 3,332 | +1,285.7 ps | 0 |
| Merge cell | 24 records, pick and merger in one cycle (this revision) | 20,612 | 3,114 | none | 2,905 | +692.4 ps | 0 |

The column reader before its first rework, whose assembler kept three beats a
column a slot in flops (about 33,000), was not synthesized alone. The
assembler went from 11,234 to 4,034 flip-flops with the bitmap change, the
buffer holds 7,704, the fetch 3,075 and the bitmap reader 1,570. The 6,464
failing endpoints all started at the `i_slot_state` input and ran through the
liveness check, the pick, the bank address and the write schedule into the
buffer RAM, and register-to-register paths from the rows left through the pick
failed by about 500 ps as well. Slot liveness and reset are now registered a
bit a slot, and an issue stage sits between the pick and the bank reads; the
worst path now runs from the rows left through the pick into the buffer's
landing flags. The hash table's ten worst paths also start at `i_slot_state` and end in the output
queues. Its dispatch window loop (`valid_r` to `wait_r`) has +1,312.4 ps. The
memory port's worst path runs from the slot epochs into the tracker's pending
errors, and the arrival-order pick in its reorder buffer has +990.1 ps. The
partitioner's worst path runs from the slot state through the kill and the
placed rows' ready into the closed-buffer queue.

The merge cell's pick and both half-cleaner steps run in one cycle. Its worst
path runs from a lane queue head through the lane compare and both merger
steps into the output beat and arrives 1,737.5 ps after the clock, which
leaves 28% of the period before placement, so no register sits between the
pick and the merger. The earlier cell's worst path was its ready output, and
its register-to-register paths had +1,504.9 ps.

Every timing report also lists, for each instance at the top of the timed
design, the worst setup slack and the number of failing and unconstrained
endpoints, read from every endpoint of the netlist. `syn/run_synth.sh`
fails if a line of that list does not parse or if its failing endpoints do
not add up to the report's violation count.

The report then gives the worst setup path from a register of one instance
to a register of another, with its slack, its start and end points and the
instances it passes. Such a path crosses a net of the top itself, so it is
taken from the 1,000 worst paths through those nets, three per endpoint, and
ports do not count as an instance. `syn/run_synth.sh` fails if
the section is missing, if a line does not parse, or if the start and end lie
in one instance or differ from the first and last instance passed.
`MHJ_CHECK_REPORT=<report> syn/run_synth.sh` runs these checks alone on a
report already written, and `syn/check_report_cases.sh` runs them on the
hand-written reports in `dv/tests/cases/timing_report` (two that pass, six
that must fail). The same script runs the section's Tcl
(`syn/report_crossing.tcl`) in OpenROAD on a netlist of three instances and
checks that it finds the path from the first through the second into the
third. The section has not yet been run in a synthesis run.

`syn/unit_paths.sh` reads each unit of `mhj_top` on its own with Yosys, with
the parameters the top gives it, and prints every combinational path from an
input port to an output port, with flip-flops and RAM ports as cut points.
It then follows the top's wiring and tags each such path as breaking the
unit boundary rule of the architecture (section 3.1), as a loop back to the
unit it started in, or as open at one end. It fails if it cannot read a
unit. It takes about a minute a build.

## Layout

`make pnr` (`pnr/run_pnr.sh`) takes units of `mhj_top` one at a time through
the stock OpenROAD flow on ASAP7, with the configuration (`syn/config.mk`) and
constraints (`syn/constraint.sdc`) that `make synth` uses. The whole design is
far past the 40,000 cells a run may hold, so each unit is laid out alone with
the small build's parameters (`BUILD=BUILD_SMALL`). A unit past 40,000 cells is
laid out by its submodules, each with the parameters its parent gives it.
One 2.5 ns clock serves the engine and both AXI ports, and every input and
output has 500 ps maximum and 50 ps minimum delay. Setup and hold are timed
at the slow (WC) and fast (BC) corners. Arrays over 4,096 bits are fakeram
macros behind the RAM wrapper (architecture, section 15). `UNIT=<module>`
runs one unit, `PNR_WORK` names the work folder (`build/pnr` by default) and
`NUM_CORES` defaults to 2.

The port delays count from the clock at one of the unit's own flip-flops
(`-reference_pin`), because in the whole design every port of a unit is
driven and sampled by flip-flops on the same clock tree. Before the clock
tree is built this is the ideal edge, so synthesis timing is unchanged.
After it, the reference follows the tree's latency at each corner, which is
about 140 ps at the slow corner and 70 ps at the fast one on the
reconfiguration and abort controller. One fixed latency cannot serve both
corners. With 140 ps on a virtual I/O clock, 141 outputs of that controller
failed hold at the fast corner by up to 7.2 ps after routing. Counted from
the ideal edge, as before, hold repair put delay cells on nearly every input
path (1,678 cells in the hash table beat arbiter, 56% of its area).

After the flow, `pnr/report_corners.tcl` reads the final database with its
extracted parasitics and reports the cells, the area, the unrouted nets and
the worst setup and hold slack and failing endpoints at each corner.
`pnr/check_pnr.sh` reads that report, the router's DRC report and metrics, the
flow's final report and its stage times. It prints the figures and fails on a
missing report or section, a line it cannot parse, an unrouted net, a router
DRC violation or a negative slack. The flow's timing repair after clock tree
synthesis runs with the largest buffer budget the resizer takes, and is
called again while hold still fails, up to four times (`pnr/cts_repair.tcl`).
The fakeram Liberty files have one corner, so a macro's timing is the same
at both corners.

The runs are listed in the following table. Cells exclude fill and tap
cells, slack is the worst at each corner, and the run time is the sum of the
flow's stage times with NUM_CORES=4 on a machine shared with other builds
(load average 10 to 16), so it is not that of a quiet machine.

| Unit | Parameters | Cells | Area (um2) | WC setup | WC hold | BC setup | BC hold | Router DRC | Run time | Result | Make target |
|---|---|---|---|---|---|---|---|---|---|---|---|
| Result multiplexer (`mhj_result_mux`) | `BUILD_SMALL`, core utilization 15% for its 700 pins | 1,140 | 102.5 | +855.9 ps | +30.1 ps | +1,177.1 ps | +9.8 ps | 0 | 5 min 15 s | passed | `make pnr UNIT=mhj_result_mux` |
| Reconfiguration and abort controller (`mhj_rac`) | `BUILD_SMALL` | 2,109 | 299.3 | +1,218.9 ps | +18.0 ps | +1,351.3 ps | +1.5 ps | 0 | 10 min 7 s | passed | `make pnr UNIT=mhj_rac` |
| Hash table beat arbiter (`mhj_ht_beat_arb`) | `BUILD_SMALL` | 1,335 | 186.4 | +1,216.9 ps | +29.3 ps | +1,349.4 ps | +7.2 ps | 0 | 11 min 44 s | passed | `make pnr UNIT=mhj_ht_beat_arb` |
| Page allocator (`mhj_page_alloc`) | `BUILD_SMALL`, `NEXT_PORTS=2` | 6,997 | 14,462.8 | +1,074.6 ps | +37.3 ps | +1,308.7 ps | -0.8 ps (1 endpoint) | 0 | 56 min 37 s | failed on fast-corner hold, run again with the 10 ps hold margin | `make pnr UNIT=mhj_page_alloc` |

Every net of the passing runs is routed, and none has a failing endpoint at
either corner. The page allocator's four fakeram7_2048x39 macros set a die of
191 um square, so its detailed routing took 36 minutes and 8.6 GB and went
from 1,727 violations after the first pass to none. One path failed hold at
the fast corner after routing, from `next_port_r[1]` through one AND gate to
`o_next_resp_valid[1]` (0.8 ps short), which the repair after the clock tree
had met with estimated wires. The layout flow now repairs hold to a 10 ps
margin (`HOLD_SLACK_MARGIN`), and the runs after this one use it. With the port delays counted from a flip-flop's clock, hold
repair after the clock tree found no failing endpoint in the result
multiplexer and the beat arbiter and three in the controller, where it added
five buffers. The controller went from 3,368 to 2,109 cells and the beat
arbiter from 3,013 to 1,335 against the runs with the ideal reference. In the
page allocator the repair found 228 failing endpoints and added 335 buffers,
against 2,309 hold cells in the earlier run.

The units not laid out are listed below with their reasons. Cell counts are
from the flow's synthesis of the unit alone at the small build.

| Unit | Cells at the small build | Reason |
|---|---|---|
| Key normalizer (`mhj_key_norm`) | 14,029 | Running |
| Partition reader (`mhj_part_reader`) | 11,112 | Queued |
| Key normalizer output queue (`mhj_key_norm_queue`, three in the top) | 15,288 | Queued |
| Host interface (`mhj_host_if`) | 27,156 | Queued |
| Run writer (`mhj_run_writer`) | 22,816 | Queued |
| Result writer (`mhj_result_writer`) | 31,662 | Queued |
| Scheduler (`mhj_sched`) | 43,040 | Past 40,000 cells. Its grant, issue, loader, sequencer, partition and sort stages and partition lock are queued, each alone with the parameters the scheduler gives it (sequencer and partition stage of slot 0) |
| Partitioner (`mhj_partitioner`) | 62,466 | Past 40,000 cells. Its page and buffer stages are queued, each alone. Its two input and write queues and its own logic are not laid out |
| Run generator (`mhj_run_gen`) | 131,967 | Past 40,000 cells and has no submodule. Its other parameter sets the compare levels a pipeline stage, which would change the design the top uses |
| Memory port (`mhj_mem_port`) | not synthesized | 184,530 cells at the large build (`syn/run_synth.sh`) |
| Column reader (`mhj_col_reader`) | not synthesized | 174,289 cells at the large build (`syn/run_synth.sh`) |
| Hash table (`mhj_hash_table`) | not synthesized | 465,583 cells at the large build (`syn/run_synth.sh`) |
| Merge tree (`mhj_merge_tree`) | not synthesized | 245,007 flip-flops at the large build (`make synth`). The small build's 16-way tree has 15 merge cells, and one cell of the large build has 20,612 cells alone |

`make gate` (`dv/gate/run_gate.sh`) runs a routed netlist of `make pnr` in
Icarus with the ASAP7 `*RVT*.v` cell models, `empty.v` and the fakeram
models, from the unknown state in which every flip-flop starts. The
testbench holds reset for four cycles with known inputs and checks that
every control output is known in the last reset cycle and in every cycle
after it. The result multiplexer and the controller have testbenches of
their own. For every other unit the bench is derived from the netlist's
ports (`dv/gate/gate_bench.py`), with the control outputs listed in
`dv/gate/control_outputs.txt`. It drives idle inputs (zero, ready inputs
one) for 50 cycles after reset and then random inputs for 600.

The gate-level runs are listed in the following table.

| Unit | Stimulus after reset | Checked | Result | Make target |
|---|---|---|---|---|
| Result multiplexer | 400 cycles of random valids, ready and data (102 hash table and 111 record beats taken) | control outputs known, valid is the OR of the sources, one source taken a beat, a hash table beat passed through unchanged | passed | `make gate` |
| Reconfiguration and abort controller | 20 idle cycles, then 600 cycles of random job ends with busy and idle inputs, page releases answered the next cycle (112 job ends taken, 111 completions) | control outputs known, an idle slot takes a job end, job ends complete | passed | `make gate UNIT=mhj_rac` |
| Hash table beat arbiter | 50 idle cycles, then 600 cycles of random inputs | control outputs known | passed | `make gate UNIT=mhj_ht_beat_arb` |
| Page allocator (netlist of the run above with one hold failure) | 50 idle cycles, then 600 cycles of random inputs | control outputs known | passed | `make gate UNIT=mhj_page_alloc` |

`make gate_top` (`dv/gate/run_gate_top.sh`) runs one top-level test of the
small build (`smoke` by default, `GATE_TEST=` for another of
`dv/top/tests_small.txt`) in Verilator with unit netlists in place of their
RTL. A unit takes its routed netlist from `make pnr` where there is one, or
else one synthesized at the small build by `syn/run_synth.sh`. The netlist is
flattened by Yosys, and the unit's RTL header is wrapped around it
(`dv/gate/netlist_wrapper.py`), packing each unpacked array port into the
vector synthesis made of it, element 0 in the top bits. Cell models are
written from the functions in the ASAP7 Liberty files, because Verilator does
not read the PDK's primitive tables. Flip-flops start from random values.

The whole small build's netlist is not used. The testbench's checks and the
engine's own assertions read signals inside the memory port, scheduler,
column reader, key normalizer and its queues, hash table, partitioner,
partition reader, run writer, merge tree, result writer and host interface
by hierarchical name, and a netlist no longer has them. The test therefore
replaces the units that nothing reaches into: the run generator (131,967
cells, synthesized), the page allocator, the reconfiguration and abort
controller, the beat arbiter and the result multiplexer (routed). Its build
was started but has not finished at this revision, so no result is given.

## Known issues

Each line names a feature not built, a missed or unmeasured target, or a weakness,
with its reason. Tests that fail are listed in `dv/known_failures.txt`, which the
test runner reports without failing the run.

- The probe target is met with 8-byte keys (3.08 probes a cycle) and missed
  with 12- and 16-byte keys (2.60 and 2.29) and as a full outer join
  (2.49) (`probe_rate_k12`, `probe_rate_k16`, `probe_rate_full`), after two
  attempts. The best figures were 2.69, 2.35 and 2.64, and 3.25 with 8-byte
  keys, before the read ID floors. The probe phase is
  bound by read IDs. Chain node reads hold their ID 220 to 230 cycles and
  column reads 225 to 315, and the two clients can hold 60 of the 64 read
  IDs, because the floors of the host interface, scheduler, merge tree and
  partition reader stay reserved. With 12-byte keys (`+probe_stats`) chain
  reads held 40.5 IDs and column reads 15.7 on average. The chain engine's
  requests waited at the port on 75% of the cycles, its 64 entries were full
  and walks were refused on 73%, the hash table had no room for the next
  beat on 31% and the column reader had no destination credit on 31%. The
  column reader's empty output (34% of the cycles) is therefore this
  backpressure and not missing column data. At 3.0 probes a cycle and these
  holds, 12-byte keys need about 64 IDs for chain and column reads and
  16-byte keys about 74, so the target needs shorter read holds or more IDs
  for these two clients. Column reads of 1 KiB would halve the column reads'
  share, but they were measured lower before the floors (3.24, 2.56, 2.20
  and 2.63), and the column block pool they draw from is being changed, so
  they were not tried again. With 16-byte keys
  the read channel carries 0.87 beats a cycle, and 16 bytes of key and about
  8.3 bytes of node reads a probe allow at most about 2.6 probes a cycle. No
  RTL change was made for these two cases.
- The outer log scan reads the chain log in 1 KiB bursts, at most five at a
  time (two on the small build), so it holds at most five read IDs where it
  held 40. Its speed is bound by the 40 chain engine entries it may hold,
  one a node in flight for about 230 cycles. Before the bursts the log scan
  of 763 nodes in `probe_rate_full` took 4,574 cycles and the bucket scan
  1,026, both started when the probe stream had left the hash table.
  The bursts leave this bound as it was. With them `probe_rate_full` gives
  2.49 on the large build and 0.94 on the small (2.53 and 0.95 before).
  Reading the log takes at least 1,526 cycles of the read channel,
  so a faster scan alone would bring the full outer join to about 2.8
  probes a cycle at the 8-byte probe rate.
- The log scan in bursts was tested by the chain engine's and the hash
  table's unit suites on both builds. The chain engine's read model checks
  burst size, alignment, page crossing, the log bounds and at most five scan
  reads outstanding (two on the small build), and its test `scan_kill`
  kills full outer joins while their scans have bursts outstanding. At the
  top level, before the hold checker was merged,
  `join_types`, `chain_dr4`, `chain_slverr`, `chain_match_bytes` and
  `part_outer_dr4` pass on both builds with the bursts. The change has not had a design review.
- The small build reaches 0.99 probes a cycle against one with 8-, 12- and
  16-byte keys, and 0.95 as a full outer join. The measured window starts at
  the first probe column read and ends at the last output write. On the
  large build with 8-byte keys that window is 233 cycles longer than the
  span in which the hash table takes probe beats (`+probe_stats`), so the
  memory latency at the start and the drain at the end cost about 233
  cycles. On the small build that is about 0.35% of 65,536 cycles, which
  would give 1.00 when rounded, so most of the missing 1% is lost inside the
  probe stream and was not found, because no small-build binary could be
  made in the time available. As a full outer join the small build also
  waits for its log scan, which may hold 16 engine entries.
- The sort target is met (3.83 records a cycle with random keys, 3.85 with the
  random keys of `+seed=7` and `+seed=11`, 3.89 with all-equal and presorted
  keys), with a thin margin on the merge tree's read credits. Over the final
  pass of `sort_rate_random` the stall counters of `+sort_stats` show the root
  starved on 4.3% of the cycles and blocked on none, and the merge tree
  holding 51.7 of its 54 read credits on average and all 54 on 71% of the
  cycles, each block read holding its credit about 223 cycles. The rate under
  the cap falls with the time a read holds its credit. The merge tree's
  testbench (`rate_random` of `make test`, seed 43, with `+credit_limit=54`
  and `+rate_latency=N`) gives 3.56 records a cycle at 235 cycles, 3.37 at 250
  and 3.14 at 270. Without the cap it gives 3.58, 3.44 and 3.35, because a
  leaf's forecast key is the last record of its last arrived block and does
  not move while the leaf's lent blocks are in flight. The leaf with the
  smallest key then wins every lend until its data returns, and at 270 cycles
  the shared part was full with up to 20 blocks on one leaf while the other
  leaves ran on their two reserved blocks. Moving the key on by the distance
  between the leaf's last two arrived blocks at each issue gave 3.66 instead
  of 3.44 at 250 cycles without the cap, 3.71 instead of 3.72 at 200 cycles
  (3.78 instead of 3.69 with the listed seed 40), and equal and presorted keys
  unchanged, but changed nothing under the cap. Reads of two blocks under one
  ID on top of that step were issued for fewer than one read in ten, most
  likely because the shared part stays full, and gave 3.67 at 235 cycles and
  3.39 at 270 under the cap (3.56 and 3.14 without either change) but 3.66
  instead of 3.71 at 200 cycles without it. Neither change was run at the top
  level, so neither is in the RTL. The rise from the earlier 3.27 came with
  the ID floors and the fetch change, and its cause was not isolated. The run
  writer still raises a request with its burst's first beat, which limits run
  generation and intermediate merge passes but not the measured final pass.
- Partitioned joins run end to end. The partitioner's page sequencer takes one
  full buffer at a time (three
  cycles without a draw). The
  partition reader's ceiling is one read beat a cycle, two records on the large
  build and one on the small.
- The isolation target is judged by the hold checker (architecture, section
  13.6). Each shared stage drives a hold vector a slot, and the checker
  counts a cycle for another slot only while a stage raises a hold bit of the
  event and that slot's work waits at the place the bit holds, so a slot
  waiting for its own credits, reads or destination is not charged. The
  isolation figure is the largest count of one event on another context,
  taken per event type over the isolation tests. On the large build it is 2
  for a job end, 2 for a shadow load, 0 for a partition restart and 1 for a
  merge pass end (`iso_commit`, `iso_abort`, `iso_part`, `abort_reclaim`,
  `abort_spill` and run A of `iso_diff`), and `multi_ctx`,
  `commit_race_mixed` and `weight_turn` pass it. The earlier counts of 33 in
  `iso_diff` and `multi_ctx` came from cycles in which the other slot waited
  for its own reasons near a one-cycle hold.
  The small build's isolation tests have not yet been run with this checker.
  Descriptor and table reads delivered by the reorder buffer are not
  flagged, and the key normalizer drives no hold because its output has no
  ready.
  `make iso_plant` plants two holds of 20 cycles after a kill, in the column
  reader and the hash table, into a copy; it has not yet been run with this
  checker.
- The column reader's kill hold could outlast its bound of one cycle. The
  column buffer stalled an issue for a forced write whatever the group's
  slot, so the group picked in the kill cycle could wait in the issue stage
  (two cycles in an earlier run of `iso_abort` on the large build). A group
  of a slot that is no longer live now neither reads a bank nor waits
  (architecture, section 13.5). The column reader's unit test `kill_stall`,
  which checks the bound on both builds, failed with a hold of two cycles
  before the change and passes with it. `iso_abort` has not been run at the
  top level with the change, so it stays listed.
- The differential measure of `iso_diff` (fixed 200-cycle latency, responses
  in the order they fall due, every ready high) charges the abort in build
  399 cycles and the commits 20 to 95 on the large build, while the checker
  counts at most one cycle for any event of run A. The cycle traces of both
  runs show that the charge is divergence of the two runs' shares of the
  hash table input and the read channel (test plan, section 3.3), so the
  test stays listed. The small build's `iso_diff` has not yet been run with the memory model in order. The bus measures (`stall`) are still
  printed and cannot tell a stall from pacing.
- The sweep hold is not yet fixed and `iso_sweep` is not written. A bump
  that wraps a bank's generation starts a 256-cycle sweep while the owner's
  lookups can already reach the dispatch window, where they fill its places
  and stop every slot's input for up to about 180 cycles at 50 cycles of
  memory latency. The hash table raises its `sweep` bit for it, so the
  checker will charge it. The specified change is that the owner sends no
  lookup before its group is swept (architecture, section 8.1).
- The reclaim target is timed from the bus and the registers only. Banks,
  reorder blocks and IDs are covered through the completion write, which the
  specification places after every resource is free. Every abort reclaims
  within 27 to 191 cycles of its last response (`make test`), the longest
  being aborts in build beside other streams. The
  chain-walk abort case used to stop on the chain engine's
  `a_beat_for_issued`, because the reorder buffer checked a tag's liveness four
  cycles before delivery; it now checks again in the last stage.
- Destination credits at the key normalizer's output are built (architecture,
  section 6), so a held partitioner or run generator no longer stops the
  normalizer. A held job used to stop jobs started after it through the
  column reader's block pool, which it filled and did not free while its
  destination had no credit. The pools now hold 32 blocks of 512 B a column
  on the large build (16 on the small), every slot keeps two blocks of each
  reserved, and no slot holds more than half a pool (architecture, section
  4). The column reader's `credits_late` passes on both builds, and
  `rate_held` streams one 8-byte column at 3.42 rows a cycle beside a held
  slot (1.00 on the small build). A copy with the reservations but no cap
  gives 0.31 rows a cycle in that test, and the earlier pool stops it on its
  check that the held slot left a free block. The rate tests `rate` and
  `rate_mix` give the same figures as with the pool of 16 blocks. At the top
  level, on the revision with the pools and before the hold checker was
  merged, `hold_spill`, `hold_sort`, `credit_part_hold`, `credit_sort_hold`,
  `credit_kill`, `kill_then_each` and `probe_rate_k8` (3.08) pass on the large
  build. On the small build `credit_sort_hold`, `credit_kill` and
  `kill_then_each` pass, while the on-chip join still stops for 524 cycles in
  `hold_spill` and 515 in `hold_sort` (over the tests' 500) and moves no
  column beat beside the held partitioned join in `credit_part_hold`. Those
  three stay listed as known failures, and their cause on the small build
  was not found.
  The three destination queues hold 14 beats each in flops, about 33,000 on
  the large build, and have not been synthesized.
- The whole large build misses the 400 MHz clock at the slow corner before
  placement (`make synth`) after two attempts. Best worst setup slack
  -686.1 ps (15,029 failing endpoints) on the revision before the pending
  completion entries, destination credits and result burst queue; the latest
  run, with the fetch fix, gives -729.3 ps with 13,524 failing endpoints and
  lower total negative slack, all in the merge tree, worst path from the
  feed's leaf pick into a pool RAM write register (see Synthesis). The
  second run's flip-flops by unit were not read, because its report section
  was empty, and the units other than the memory port, column reader and
  merge cell have not been counted on that revision.
- The merge tree fetch change was tested by the merge tree's unit suites on
  both builds and by the top-level sort and probe rate tests
  (`sort_rate_*`, `probe_rate_k8`, `probe_rate_k12`, `probe_rate_k16`).
- Each memory port client has a reserved floor of IDs and a cap, and the caps
  share what the floors leave (interface specification, section 14.2). The
  memory port's unit test (`floor`) shows column reads and result writes
  reach their floors within the bound while the merge tree and the
  partitioner hold the whole shared parts. The floors of the host,
  scheduler, merge tree and partition reader keep four read IDs from the
  chain engine and column reader, which held 60 reads at their peak in
  `probe_rate_k8`, and the probe rate fell from 3.27 to 3.08 a cycle. The
  merge tree's read cap is 54, its floor plus the shared part, which leaves
  floors of 4 for column reads and 3 for chain reads. Under the port model of
  its own testbench the merge tree gave 3.45 to 3.47 records a cycle at a cap
  of 52 and 3.52 to 3.53 at 53, where 5 of 8 other seeds of random keys fell
  below 3.5. At 54 it gives 3.58 to 3.60 (`rate_port_random`,
  `rate_port_equal`, `rate_port_presorted`), and 16 other seeds of random keys
  gave 3.52 to 3.61. The top-level sort rate tests give 3.83 to 3.89 under
  the cap of 54 (see the sort target above). The
  top-level test `id_floors` fails on both builds. On the large build the
  chain walk of its first round (2,000 equal keys, 64 probes) holds all 64
  chain engine entries for about 140,000 cycles. Walks that arrive later wait
  in the hash table's walk queues, and the walk credits they hold keep the
  table's issue enable low for every slot (118,179 of 147,600 measured
  cycles). The key normalizer's one output then holds every column stream,
  so the joins, the partitioned join and the sort's run generation on the
  other contexts stop, and no cycle has both the chain engine and the merge
  tree active. No client waited more than 8 cycles below its floor or held
  more than its cap. The interface specification promises the floor only to
  a client that raises a request, so the test's demand for 40 grants of each
  victim during the walk goes beyond it, while the stall itself is a
  starvation across contexts in the hash table, outside the memory port. On
  the small build the walk's 1,024 rows take two of the four banks and the
  other join's 2,000 rows need a group of four, so that join waits for banks
  until the walk ends and the test cannot measure as written. There the
  walk's 64 probes also exceed the 32 chain engine entries, and its own
  queued walks hold the table's input for 89,612 of the first 100,000
  cycles.
- The chain engine's 64-way issue pick and free-entry search were not
  looked at in the whole-design timing report, which listed the ten worst
  endpoints only. The report now gives every unit's worst setup slack and
  failing endpoints, but the whole design has not been timed with it yet.
- The merge tree holds 245,007 flip-flops on the large build in the joined
  netlist of `make synth`, the merge network of 63 cells of 24 records of 129
  bits about 196,000 of them, more than the rest of the design together.
- Two proofs are left out of `make formal` because they do not finish. The
  four-lane merge cell was undecided after 40 minutes, and a bounded run of it
  checked five steps but not the sixth in 15 minutes. The large build's grant
  bound was undecided after 10 minutes.
- The grant bound over pending work (`a_grant_bound` in the grant stage) is
  proved only on the small build with fixed weights. With weights that change,
  and on the large build, it is checked in simulation alone. The round robin's
  own `a_eligible_bound` counts over its eligible input, so it cannot see a
  fault on the eligibility path. In a copy with context 1 held back from the
  round robin whenever another context is eligible, `a_grant_bound` fails for
  context 1 in 4 of the 13 scheduler unit tests on the large build and 4 of
  10 on the small build, which all pass without the fault. `make grant_plant`
  runs one of them. The top-level `multi_ctx` test on the small build passes
  on the same copy, because its 24 jobs never keep context 1 waiting past
  the bound, so no top-level test shows this fault.
- A weight written during a context's turn applies from its next turn
  (interface specification, section 12.2), because the turn's length is fixed
  at its first grant. The scheduler unit test `wrr_weight_turn` checks it on
  both builds with the weights driven at the round robin's input: writes in
  the middle of a turn and between turns give turns of 5, 1, 3, 9 and 2
  grants. A copy whose turn follows the live weight stops on the round
  robin's turn assertion in that test. The top-level test `weight_turn`
  writes WEIGHT through the register port after a turn's first grant, while
  context 0 and context 1 wait for the same shadow. A write from 2 to 1 left
  the next grant to context 0 and a write from 1 to 2 gave it to context 1,
  on the large build (the small build not yet run). The rule for a write in the cycle of a turn's first grant
  is not checked by a top-level test.
- The column reader keeps 17,033 flip-flops, of which the assembler holds
  4,034 (synthesis of the unit). The validity bitmaps are read from their RAM
  in 32-bit chunks, but 4,096 flip-flops of kept beats and about 2,600 of
  arrival queue in the buffer remain. A version that read the even/odd pair
  straight from the macro outputs, without kept beats, reached only 3.41 to
  3.78 rows a cycle (0.85 to 0.96 on the small build), because a write to a
  bank changes its macro's output, so writes to a bank still being cut wait.
- The column block pools hold 32 blocks a column on the large build and 16 on
  the small (architecture, sections 4 and 15). Their banks map to
  fakeram7_256x256 used at half depth, 16 macros on the large build in place
  of 16 fakeram7_64x256, and the block tables grow from 448 to 1,024 flops.
  The column reader has not been synthesized with them, so the flip-flop,
  area and timing figures above are of the pools of 16 blocks.
- In the hash table alone a 12,288-row build takes 3,992 cycles against the
  architecture's estimate of about 3,100 (memory model latency 20 to 200 cycles),
  and builds in several slots at once share one log buffer and make short
  bursts.
- The chain engine processes one node every two cycles (three on the small
  build) and runs one log scan at a time over all slots.
- The run generator has the same 12,500 flops on the small build as on the large
  one, and run-list beats share the run writer's buffer port, so 16-record runs
  are written at about 3.75 records a cycle.
- The page allocator runs one list operation at a time (a draw every three
  cycles). Page owner entries are not cleared at release; each carries a 16-bit
  generation of its list, so a stale entry is only taken for held after 65,536
  returns of the same list with the same epoch.
- The hash table reports no job error since chains replaced the full bucket, so
  the error input it fed in the scheduler and job-end controller is tied quiet.
- A scan for a right or full outer join takes every other cycle of the window's
  write port while it runs, so it halves the other slots' lookup rate for about
  1,000 cycles on a 16-bank group. A scan of a table its build left empty
  finishes at once.
- The scheduler grants at most once every two cycles, because eligibility is
  registered to keep the grant path short.
- After a kill the result writer still writes the burst it is reading out, and
  counts its rows (interface specification, section 15.4).
- The AXI4-Lite ready and valid outputs are registered and low in reset and
  in the first cycle after it (host interface unit tests `reset_traffic` and
  `reset_mid`). The top-level test `axil_reset` checks the same at the top.
- The layout (`make pnr`) is finished for four units (see Layout), and the
  page allocator fails hold by 0.8 ps at the fast corner on one path. The
  other units of the small build are queued or not laid out, each with its
  reason in the Layout section. The top-level test on netlists (`make
  gate_top`) has not finished, and it replaces only the five units that no
  testbench check or engine assertion reaches into by hierarchical name.
- The fakeram Liberty files have one corner, so macro paths are timed alike
  at both corners.
- Verilator 5.052 counts 0 for a case item ending in `return` inside a
  function, so such items in `mhj_key_norm_lane` (and in any function written
  that way) show as missed although tests reach them.
- `.ci/run` is estimated at about 22 minutes with 8 jobs, over the aim of 20,
  and at 83 to 110 minutes with 2 against the aim of 90 (see Continuous
  integration). The present CI list has not been timed with either. With 8
  jobs the large top-level build with coverage and the longest large-build
  test after it hold the test phase near 18 minutes. The large build's
  top-level tests with coverage were not measured, and are estimated from the
  small build's. `equal_keys` on the large build reached its former
  wall-clock limit of 1,800 s in a run without coverage on a machine with
  load average above 30, and now has 3,600 s.
- Every mutant row names its one killing test. In one run of every row, with
  the test phase's build settings and its compiler cache, each of the 33 was
  killed by its test, the six proofs of `dv/mutants/proved.tsv` (M10, M14,
  M30, M31, M32, M36) were taken as recorded, and M39 and M46 are the two
  waived rows. `make grant_plant` ran to its end and passed, with
  `a_grant_bound` failing for context 1 in the planted copy's `random` test.
- A change that makes a job wait for its bank group's sweep before its build
  or partition read commands, and limits one slot's chain walks to 60 of the
  64 engine entries (24 of 32 on the small build) and 8 of the 12 places of
  each lane's walk queue, passed the hash table, chain engine, scheduler and
  job-end controller unit suites on both builds, with the hash table tests
  `iso_sweep` (another slot waits at most 3 cycles through a wrapping sweep,
  228 without the wait) and `iso_walks`. In the CI list of the top level it
  broke `ring_fault` on the large build with an unexpected completion
  (cookie 0, status OK, 0 rows, index 0) after the completion-outside-window
  fault. The stop came at cycle 29,630, within three cycles of the test writing
  RING_LOG2 to restart the context (the 296,295 in the message is simulation
  time, 10 units a cycle), and no completion write was issued. The
  testbench's collector had read CQ_TAIL of the old ring and compared it with
  its own count, already set back to 0. The collectors now read CQ_TAIL again
  when the ring was reset during the read. The change itself is not in this
  revision, so the sweep and walk faults below remain.
- One context's chain walks can close the hash table's input to every slot.
  A walk of 64 probes down a chain of 2,000 equal keys fills the chain
  engine's 64 entries, and its later walks wait in the table's walk queues,
  which share one credit across lanes, so no other slot's lookup enters
  (118,179 of 147,600 cycles in `id_floors` on the large build) and the other
  contexts' column streams stop behind the key normalizer. The walk queues
  need a credit a slot or a bound on one slot's queued walks.
- A recorded mutant proof is keyed to the mutated file alone. The proofs of
  M10 (the whole key normalizer) and M39 (through its harness) also read
  other files, and a change to those alone does not run them again.
- Mutant row M28 was drawn onto a line of a property, not of logic. A survivor
  goes to `dv/mutants/equiv.sh`. By default it runs an eqy proof of the mutated
  module (both builds, RAM macros as black boxes, both sides from the same zero
  state). A row listed in `dv/mutants/proofs.tsv` is checked instead as one
  sequential miter by ABC's `dprove`, on the top named there, with the macros
  (and optionally every submodule) cut into shared inputs and compared outputs.
  M30 and M32 are proved with eqy, and M10, M14, M31 and M36 with ABC (on both
  builds, M10 in about 14 minutes, M14 in about 9, M36 in about 6 and M31 in
  about 4 under load). M31 sets the operation kind in the page allocator's
  draw branch, which only the list return and release sequences read. The
  allocator's hold outputs moved its text two lines from its recorded line,
  to where the list return branch holds the same text equally near, and the
  runner applied the fault there. That fault is not equivalent (and is killed
  by the scratch tests `basic` and `holds`), so the proof failed until the
  row's line was set to the draw branch again. CI takes the recorded proofs
  while the mutated file and the row are unchanged. M44 is killed by the scheduler test
  `seq_merge_first`, which drives a lone sequencer whose pass takes its merge
  command before its run command. M39 and M46 survive and are the two rows
  waived in `dv/mutants/waivers.tsv`. M39's proof through a harness that maps
  tags of slots the build does not have to slot 0 passed on the small build
  and did not finish within an hour on the large one. No legal input shows
  M46, because the next command clears the sweep in the same cycle and every
  fill is zero after the pass. A killed-mutant control (M09, M45) run through
  the same ABC flow is reported not equivalent. The liveness function of M39 is now one
  function in `mhj_pkg` shared by every unit, so the row mutates all of them. Row M35 was removed because its line is
  gone from the merge tree's leaf feed, and row M09 because its line went
  with the key normalizer's input skid, which destination credits made
  unnecessary. The sort rows were drawn with the unit
  name `sort` and their suite set by hand to the merge tree's suite.
