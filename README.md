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
| Column reader: unaligned chunks, 1/2/4/8-byte columns, validity bitmaps, banked column block pools read as even/odd beat pairs, four rows a cycle with one to four key columns | Built |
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
| `make grant_plant` | Plants a starvation in the round robin of a copy and checks that `a_grant_bound` fires in the small build's `multi_ctx` test |
| `make synth` | Synthesizes the large build with the ASAP7 flow (`syn/`), a run a unit, and times the joined netlist at the slow corner |
| `make model` | Runs the Murphi models of `model/` (needs the `rumur` package), outside CI |

The test lists and the tests only in `make regress` are given in the test
plan, section 4. A release passes `make regress`.

## Continuous integration

`.ci/run` installs the packages it uses, then runs `make lint`, `make test`
with coverage built in, `make coverage`, `make elab`, `make formal` and the
mutants, prints the wall time of each phase and fails if any phase fails.
`JOBS` follows `nproc`. Unit testbenches are built with less C++
optimization (`FAST_BUILD=units`), because their builds take longer than their
tests, and the top-level testbenches are built first with their C++ split
into four groups, because they take longest. Mutant copies are built with
less C++ optimization too. Without any, a fault that hangs a test reached the
wall-clock limit of 600 s, which is no kill, before the cycle watchdog.

Each mutant row names the tests that kill it, and only their build variants
are built and run. Those tests must pass on the unmodified tree. A row whose
named tests no longer kill it, or that names none, runs against its whole
suite; most rows still name none. The surviving rows are either waived
(`dv/mutants/waivers.tsv`) or proved equivalent. A proof is recorded in
`dv/mutants/proved.tsv` (generated by `dv/mutants/record_proofs.sh`) with the
sha256 of the mutated file and of the row's old and new text, and is run again
only when either changes. A proof run again that fails or does not finish
fails CI. Surviving rows are not simulated in CI, because their proof or
waiver already says that no test can kill them;
`dv/mutants/run_mutants.sh --suite` runs every row against its whole suite and
`--find` finds each row's shortest killing test.

`.ci/run` was run once on a clean clone with an empty home folder and 8
jobs, on the revision before the top-level builds were moved to the front and
before the mutant copies went back to some C++ optimization, while the machine
also ran a whole-design synthesis and another engineer's simulations (load
average 9 to 22). Its phase times are in the following table. The run was
stopped in its mutant phase, so it has no total. The aim of 20 minutes with 8
jobs is missed, and the aim of under 90 minutes with 2 jobs was not measured.

| Phase | Wall time, 8 jobs |
|---|---|
| lint | 1 min 30 s, passed |
| test, with coverage (406 passed, 14 listed as known) | 72 min 51 s, passed |
| coverage | 0 min 14 s, failed on the listed failing tests, which write no data; passed on the same data once they were left out |
| elab | 2 min 39 s, passed |
| formal | 0 min 35 s, passed |
| mutants | stopped after 38 minutes, with copies built without C++ optimization, in which hash table faults that hang a test ran to the 600 s wall-clock limit |

The top-level testbench builds took 1,994 s (large) and 1,425 s (small) of
that run, and the longest test was `equal_keys` on the large build (1,073 s).

## Measured results

The figures below were measured by the testbenches named in the last column.

| Figure | Requirement | Measured | Make target |
|---|---|---|---|
| Probes a cycle, large build, 64K probes against 12,288 uniform rows, 25% matches, 200-cycle latency | 3.0 | 3.08 with 8-byte keys (met, 3.25 before one slot's walks were limited, 3.27 before destination credits); 2.69 with 12-byte, 2.35 with 16-byte, 2.64 as a full outer join counted to its last output write, outer scan included (missed) | `make test` (top `probe_rate_k8`), `make regress` (top `probe_rate_k12`, `probe_rate_k16`, `probe_rate_full`) |
| Probes a cycle on a 12,288-row table whose keys fit the buckets | none | 3.92 | `make regress` (top `probe_rate`) |
| Records a cycle at the merge root, 64 runs of 1,024, 200-cycle latency, with the AXI read and write channel beats a cycle over the final pass | 3.5 | 3.27 random (missed, read 0.80, write 0.82), 3.87 all-equal (met, read 0.93, write 0.97), 3.87 presorted (met, read 0.93, write 0.97); 2.96, 3.03 and 3.03 (read 0.73, write 0.74 to 0.76) when a result burst's request waited for its first beat | `make test` (top `sort_rate_random`), `make regress` (top `sort_rate_equal`, `sort_rate_presorted`) |
| Records a cycle at the merge tree's output alone, same workload, seeds 40 to 42 | none | 3.73 random, 3.73 equal, 3.66 presorted (3.67, 3.72 and 3.66 before the merge cell of 24 records) | `make test` (merge tree `rate_random`), `make regress` (merge tree `rate_equal`, `rate_presorted`) |
| Records a cycle at the merge tree's output alone, same workload, reads held 235 cycles under the memory port's merge read cap, seeds 43 to 45 | none | 3.58 random, 3.60 equal, 3.60 presorted under the cap of 54 (3.45, 3.47 and 3.47 under a cap of 52, 3.67, 3.81 and 3.80 under the earlier limit of 60) | `make test` (merge tree `rate_port_random`), `make regress` (merge tree `rate_port_equal`, `rate_port_presorted`) |
| Lookups a cycle in the hash table alone, 12-entry window | none | 3.62 | `make test` (hash table `throughput`) |
| Longest run of cycles in which another slot's input beat waits while a slot's bank group sweeps after a wrapping bump | at most 32 cycles | 3 large build, 0 small build; 228 and 234 when the owner's beats are sent during the sweep | `make test` (hash table `iso_sweep`) |
| Longest wait of one slot's one-node walks for the chain engine while another slot's 70 probes (30 small) walk one 200-node chain | none | 472 cycles large build, 346 small build, with the walker at its limit of 60 (24) entries; 49,706 on the large build with the limit removed in a copy | `make test` (hash table `iso_walks`) |
| Column reader rows a cycle at 200-cycle latency, one to four key columns | none | 4.00 aligned, 3.89 to 4.00 unaligned (3.89 with four 4-byte columns) | `make test` (column reader `rate`, `rate_mix`) |
| Memory port read beats a cycle at 200-cycle latency, 256 B, 1 KiB and arrival-order reads | none | 1.000 | `make test` (memory port `tput`, `tput_long`, `tput_arrival`) |
| Run generator records a cycle | none | 4.00 | `make test` (run generator `throughput`) |
| Result writer W beats a cycle | none | 0.95 to 0.97; with the memory port's request path modelled as seven cycles from request to first data pull, 0.95 large and 0.96 small (0.71 and 0.82 when a request waited for its first beat) | `make test` (result writer `throughput`, `throughput_port`, `small_throughput_port`) |
| Partition spill records a cycle, 200-cycle latency | none | 0.97 large build, 0.53 small build | `make regress` (top `part_rate`) |
| Partition read-back rows a cycle, 200-cycle latency | none | 2.00 large build, 0.99 small build | `make test` (partition reader `rate`) |
| Partition loop cycles with every partition empty, three-cycle lookup latency | none | 516 for 256 partitions (large build), 132 for 64 (small build) | `make test` (partition sequencer `loop_cost`) |
| Longest run of cycles in which no other context moves an AXI beat, near a commit or abort (the longest such run away from events in parentheses) | at most 32 cycles | large build: 68 (45) `iso_commit`, 66 (84) `iso_abort`, 103 (309) `iso_part`, 61 (159) `abort_reclaim`, 53 (199) `abort_spill`; small build: 229 (167), 53 (84), 261 (303), 178 (398), 211 (220) in the same order (missed, see known issues) | `make test` (top `iso_commit`, `abort_reclaim`), `make regress` (top `iso_abort`, `iso_part`, `abort_spill`) |
| Largest rise of another context's beat delay charged to one event, against a rerun without context 0's six zero-row commits and two aborts | at most 32 cycles | large build 389 (abort in build), commits 4 to 93; small build 211 (abort in probe), commits 2 each (missed, see known issues) | `make test` (top `iso_diff`) |
| Cycles from an aborted job's last response to PAGES reading 0 and its completion write | within 512 cycles | large build: build 80, probe 28, chain walk 31, run generation 27, merge pass 28, partition spill 27 and 28, six join aborts beside streams 27 to 83; small build: build 111, probe 31, chain walk 31, run generation 27, merge pass 27, partition spill 27 and 28, beside streams 27 to 191 | `make test` (top `abort_reclaim`, `chain_abort`), `make regress` (top `abort_spill`, `iso_abort`, `iso_part`) |

## Coverage

`COVERAGE=1 dv/run_tests.sh` builds the testbenches with Verilator line and
cover-point coverage and writes each test's data beside its log, and
`make coverage` merges and judges it (test plan, section 5). The target is 90%
of the line points and 90% of the branch points of `rtl/`, with every
cover point of the test plan hit. A unit is a folder of `rtl/`. A listed
failing test stops before it writes its data and is left out, and a shortfall
listed in `dv/known_failures.txt` is reported without failing the run.

The figures below come from `make coverage` on the data of the CI list run by
`.ci/run` (406 passing tests of both builds).

| Unit | Line points | Branch points | Excluded |
|---|---|---|---|
| col_reader | 197 of 201 (98.0%) | 184 of 184 (100%) | 0 |
| common | 33 of 34 (97.1%) | 72 of 72 (100%) | 0 |
| hash_table | 350 of 353 (99.2%) | 430 of 432 (99.5%) | 0 |
| host_if | 104 of 105 (99.0%) | 108 of 108 (100%) | 0 |
| key_norm | 53 of 61 (86.9%) | 66 of 66 (100%) | 8 |
| mem_port | 93 of 98 (94.9%) | 165 of 166 (99.4%) | 0 |
| partition | 176 of 180 (97.8%) | 245 of 248 (98.8%) | 0 |
| rac | 46 of 47 (97.9%) | 46 of 46 (100%) | 0 |
| result_writer | 75 of 75 (100%) | 120 of 120 (100%) | 0 |
| sched | 165 of 168 (98.2%) | 307 of 308 (99.7%) | 0 |
| scratch | 80 of 82 (97.6%) | 74 of 74 (100%) | 0 |
| sort | 252 of 253 (99.6%) | 416 of 424 (98.1%) | 0 |
| top | 13 of 13 (100%) | 27 of 28 (96.4%) | 0 |
| All of `rtl/` | 1,637 of 1,670 (98.0%) | 2,260 of 2,276 (99.3%) | 8 |

The eight missed key normalizer points are the case items of `width_mask` and
`sign_bit` in `mhj_key_norm_lane`. Every width is used by the tests, but
Verilator 5.052 counts 0 for a case item whose statement is a `return`. They
stay in the figures, because they are reachable. The eight exclusions are the
CRC constant functions of `mhj_key_hash`, which run only at elaboration.

Three of the test plan's cover points were not hit and are listed as known
issues: `c_sort_no_records`, which is written on a run of zero records although
a sort of zero records ends without a run, `c_commit_doorbell_race` and
`c_match_bits_spill`. The other 50 were hit.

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
when weights change at any time (PDR). Cover tasks show that each harness
reaches grants, releases, a bank granted again to another slot and a wait of
the full bound. The simulation assertions that state the same properties are
`a_count_total` and `a_out_lanes_ordered` in the merge cell, `a_exclusive`
and `a_grant_free_banks` in the bank table, and `a_grant_bound` in the round
robin.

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
was read, so whether fetch paths still fail in that run is not known. The per-unit flip-flop section of that run's report came out empty,
so the table above is still the run before. This is the second attempt at the
clock; the miss is listed under known issues.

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

## Known issues

Each line names a feature not built, a missed or unmeasured target, or a weakness,
with its reason. Tests that fail are listed in `dv/known_failures.txt`, which the
test runner reports without failing the run.

- The probe target is met with 8-byte keys (3.08 probes a cycle, down from
  3.25 since one slot's walks were limited, see below) and missed
  with 12- and 16-byte keys (2.69 and 2.35) and as a full outer join (2.64)
  (`probe_rate_k12`, `probe_rate_k16`, `probe_rate_full`), after a second
  attempt (chain read credits raised from 40 to 52, the log scan run beside
  the bucket scan). Column reads of 1 KiB were also tried and gave lower
  figures than 512 B (3.24, 2.56, 2.20, 2.63). With 12- and 16-byte keys the
  column reader runs dry on about a third of the probe cycles, and the cause
  was not found. A node read of 128 B adds about 8.3 B a probe, so
  with a 16-byte key the 64-byte read bus allows at most about 2.6 probes a
  cycle. The full outer join spends about 3,500 cycles on its log scan after
  the probe phase, because a scan reads one 128-byte node an ID. The build of
  12,288 uniform rows takes about 4,400 cycles. The small build reaches 0.99
  probes a cycle against one (0.95 as a full outer join), counted from its
  first column read to its last output write, which includes one memory
  latency.
- The sort target is met with all-equal and presorted keys (3.87 records a
  cycle) and missed with random keys (3.27 against 3.5, `sort_rate_random`).
  The result writer used to raise a burst's request only when the burst's
  first beat was read out of its buffer, so W idled for the memory port's
  request path at every 1 KiB burst and the root was blocked on about 22% of
  the final pass (2.96 random, 3.03 equal and presorted). The writer now
  queues requests up to two bursts ahead, and its W data waits for the port on
  under 2% of the final pass (23% before). With random keys the stall counters
  of `+sort_stats` now show the root starved on 18% of the cycles and blocked
  on none, the merge read credits (60) at their limit on 31% and the merge
  read request waiting on 27%, so the leaf feed is the next limit. The merge
  tree's own testbench reaches 3.67 under the same credit limit
  (`rate_port_random`). The run writer still raises a request with its burst's
  first beat, which limits run generation and intermediate merge passes but
  not the measured final pass.
- Partitioned joins run end to end. The partitioner's page sequencer takes one
  full buffer at a time (three
  cycles without a draw). The
  partition reader's ceiling is one read beat a cycle, two records on the large
  build and one on the small.
- The isolation target is missed after two attempts at measuring it. The
  bus-only tests (`iso_commit`, `iso_abort`, `iso_part`, and the isolation
  check of `abort_reclaim` and `abort_spill`) take the longest run of cycles in
  which no other context moves an AXI beat near an event (test plan, section
  3). They read 53 to 261 cycles, but runs as long or longer occur away from
  events, because one to three streams at 200-cycle latency go quiet together
  while the shared path works through buffered data. A planted 64-cycle hold of
  the memory model (`+iso_plant_stall`) shows as a 64-cycle run on the large
  build, so that measure catches a stall of the shared path but cannot tell a
  shorter one from pacing. The differential test `iso_diff` reruns the same
  streams without context 0's events, compares beat by beat, and charges each
  event with the rise of another context's delay from its last beat before
  the event to its peak before the next. On the small build the six zero-row
  commits are charged 2 cycles each and the delay carried from all events
  peaks at 12, but the abort in probe is charged 211, at a point where run A
  already runs 6,797 cycles ahead of run B. On the large build the commits of
  inner, left, right and full outer, semi and anti joins are charged 4, 6, 20,
  84, 78 and 93 cycles and the aborts 389 and 364, most of them peaking
  hundreds to thousands of cycles after the event, as the two runs' sharing
  diverges. The measure therefore cannot yet tell a stall from divergence
  after the first events. `iso_diff_plant` shows that a planted 64-cycle hold
  of the memory model is caught at one event (148 cycles charged on the large
  build, 64 on the small, against 6 and 2 without it). Before the outer scan
  change, zero-row right and full outer joins were charged about 260 to 330
  cycles each, because their scan covered the whole bank group with no rows.
- The holds that an event of one slot can put on a shared stage are listed
  with their bounds in the architecture, section 13, together with the hold
  vectors each shared stage is to drive and the top-level checker that adds
  one event's holds along a stream's path. Neither is built yet, and the
  top-level tests that need them (`iso_split_plant`, `iso_sweep`) are not
  written. A bump that wraps a bank's generation used to start a 256-cycle
  sweep while the owner's lookups could already reach the dispatch window,
  where they filled its places and stopped every slot's input. A job's
  sequencer now sends its build command, or a partition's read commands, only
  once the job-end controller reports its bank group swept (architecture,
  section 8.1). The hash table's own `iso_sweep` plays the sequencer's part:
  another slot's input waits at most 3 cycles in a row through a wrapping
  sweep on the large build and 0 on the small, against 228 and 234 cycles
  when the owner's beats are sent during the sweep. The top-level form, a
  partitioned join of fan-out 256 and 255 one-bank joins beside a probe
  stream, was not written, so the wait is covered at the top only by the
  sequencer's assertion `a_build_swept` in every join test.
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
  normalizer. A held job still stops jobs started after it, through the
  column reader's block pool (16 blocks of 512 B a column on the large build,
  8 on the small). The held slot keeps fetching until the pool is full and
  frees no block while its destination has no credit, so a later job's
  stream gets no block until the hold ends. The held-writer tests
  (`hold_spill`, `credit_part_hold`, `credit_sort_hold` on both builds,
  `hold_sort` on the large one) and the column reader's `credits_late` fail
  for this reason and are listed as known failures. The pool needs a
  reservation for every slot, which its size does not allow at the probe
  rate, so the fix waits for a decision on the pool size. `kill_then_each`
  (every job within 1.3% of its rate alone after a kill of each kind) and
  `credit_kill` pass on both builds. The three destination queues hold 14
  beats each in flops, about 33,000 on the large build, and have not been
  synthesized.
- `cpl_pending` has not been run on the large build since its check that
  another context takes the released slot was corrected, and stays a known
  failure there until it passes. It passes on the small build, and
  `cq_pending` passes on both.
- The whole large build misses the 400 MHz clock at the slow corner before
  placement (`make synth`) after two attempts. Best worst setup slack
  -686.1 ps (15,029 failing endpoints) on the revision before the pending
  completion entries, destination credits and result burst queue; the latest
  run, with the fetch fix, gives -729.3 ps with 13,524 failing endpoints and
  lower total negative slack, all in the merge tree, worst path from the
  feed's leaf pick into a pool RAM write register (see Synthesis). The
  per-unit flip-flop section of the latest run's report is empty, which the
  report script does not yet treat as a failure.
- The merge tree fetch change was tested by the merge tree's unit suites on
  both builds; the top-level sort and probe rate tests were not run on it.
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
  gave 3.52 to 3.61. The top-level sort rate tests were not run again. The
  top-level test `id_floors` fails on both builds. With one slot's walks
  limited (see the walk limits below, run at the first limit of 52 entries)
  the large build reaches its measure after 40,200 cycles, with 92 column,
  73 partition and 57 result grants while every heavy client was active, and
  the table's issue credit low on 10,904 cycles. It then fails on the merge
  read client, which waited 65 cycles below its floor of 1 against the
  limit of 8, a wait in the memory port that was not investigated. Before
  the walk limits the chain walk of its first round (2,000 equal keys, 64
  probes) held all 64 chain engine entries for about 140,000 cycles. Walks
  that arrived later waited in the hash table's walk queues, and the walk
  credits they held kept the table's issue enable low for every slot
  (118,179 of 147,600 measured cycles), so the joins, the partitioned join
  and the sort's run generation on the other contexts stopped behind the key
  normalizer. No client waited more than 8 cycles below its floor or held
  more than its cap. The interface specification promises the floor only to
  a client that raises a request, so the test's demand for 40 grants of each
  victim during the walk goes beyond it. On the small build the walk's 1,024
  rows take two of the four banks and the other join's 2,000 rows need a
  group of four, so that join waits for banks until the walk ends and the
  test cannot measure as written. The walk's 64 probes there also exceed
  one slot's 24 engine entries and 8 walk queue places.
- The chain engine's 64-way issue pick and free-entry search were not
  looked at in the whole-design timing report, which listed the ten worst
  endpoints only. The report now gives every unit's worst setup slack and
  failing endpoints, but the whole design has not been timed with it yet.
- The merge tree holds 245,007 flip-flops on the large build in the joined
  netlist of `make synth`, the merge network of 63 cells of 24 records of 129
  bits about 196,000 of them, more than the rest of the design together.
- Two RTL files hold more than about 600 lines of logic and are not yet
  split: `mhj_ht_log.sv` and `mhj_page_alloc.sv`.
- Two proofs are left out of `make formal` because they do not finish. The
  four-lane merge cell was undecided after 40 minutes, and a bounded run of it
  checked five steps but not the sixth in 15 minutes. The large build's grant
  bound was undecided after 10 minutes.
- The simulation assertion `a_grant_bound` of the round robin counts only at
  grants, because the scheduler blanks eligibility in the cycle after every
  grant. A context waits while it is eligible at every grant, which needs
  work pending (ENABLE set and the doorbell ahead of the ring head) and a
  slot available (interface specification, section 12.1). A context held
  back by its own slots or by a queued completion starts its count again,
  because the bound of section 12.2 does not apply to it. `make grant_plant`
  shows that a planted starvation fires it in the small build's `multi_ctx`
  test. The round robin cannot see the doorbells themselves, and its ports
  were left as they are.
- A weight written during a context's turn applies from its next turn
  (interface specification, section 12.2), because the turn's length is fixed
  at its first grant. No test checks it yet.
- The column reader keeps 17,033 flip-flops, of which the assembler holds
  4,034 (synthesis of the unit). The validity bitmaps are read from their RAM
  in 32-bit chunks, but 4,096 flip-flops of kept beats and about 2,600 of
  arrival queue in the buffer remain. A version that read the even/odd pair
  straight from the macro outputs, without kept beats, reached only 3.41 to
  3.78 rows a cycle (0.85 to 0.96 on the small build), because a write to a
  bank changes its macro's output, so writes to a bank still being cut wait.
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
- Three cover points of the test plan are not hit by the CI list
  (`c_sort_no_records`, `c_commit_doorbell_race`, `c_match_bits_spill`) and are
  listed in `dv/known_failures.txt`. The first is written on a run of zero
  records, which a sort of zero records never makes, and must be rewritten on
  the job's end. The layout (`make pnr`) is not run.
- Verilator 5.052 counts 0 for a case item ending in `return` inside a
  function, so such items in `mhj_key_norm_lane` (and in any function written
  that way) show as missed although tests reach them.
- `.ci/run` misses its aim of 20 minutes with 8 jobs (see Continuous
  integration for the one timed run, whose mutant phase was stopped), and a
  run with 2 jobs has not been timed. The top-level builds and tests with
  coverage take most of it.
  `dv/mutants/proved.tsv` records the proofs of M10, M14, M30, M31, M32 and
  M36, so CI runs them again only when their files or rows change. Only M07,
  M08 and M44 name their killing tests; the other rows run against their
  whole suite until `run_mutants.sh --find` has named theirs, which was
  started but not run to its end. `make grant_plant` has not yet been run to
  its end. In one run of eight rows, four side by side, the hash table rows
  M19, M21 and M22 were reported as survivors of their whole suites, while
  M19 run alone on the small build failed 14 of its 17 tests; the cause was
  not found, and M21 and M22 were not run alone. M19 now names its killing
  test.
- One slot's chain walks are limited to 60 of the chain engine's 64 entries
  (24 of 32 on the small build) and to 8 of the 12 places of each lane's walk
  queue, and a queued walk leaves whenever the engine accepts its slot
  (architecture, section 8.3). Before this change one walk of 64 probes down
  a chain of 2,000 equal keys filled the engine, and the walks queued behind
  it held the one walk credit of every lane, so no slot's lookup entered the
  table (118,179 of 147,600 cycles in `id_floors` on the large build). The
  hash table's `iso_walks` runs a slot whose 70 probes (30 on the small
  build) walk one 200-node chain beside a join whose walks read one node: the
  walker holds exactly its 60 (24) entries, and the other slot's walks wait
  at most 472 (346) cycles for the engine. With the entry limit removed in a
  copy of the tree, the same test sees a wait of 49,706 cycles on the large
  build and fails. A slot whose waiting walks need more than its entries and
  its 8 places in each lane still leaves its later lookups in the dispatch
  window, where they fill it until its walks end (64 probes of one key on the
  small build, for example). No change is specified for that case. The walk
  queues hold 12 places a lane in flops instead of 8 (about 3,200 more
  flip-flops on the large build), which has not been synthesized. A limit of
  52 entries, the chain read cap of the memory port, was tried first. It cut
  `probe_rate_k8` from 3.25 to 3.06 probes a cycle, because an entry is held
  from the walk's start to its last result, longer than its read ID, and the
  hash table's own chained probe stream (`build_rate`, seeds 58, 91 and 92)
  gave 2.91, 2.92 and 2.95 probes a cycle against 2.94, 2.95 and 2.98
  without a limit. At 60 entries `build_rate` gives 2.94, 2.93 and 2.96, but
  `probe_rate_k8` still gives only 3.08, so most of the loss from 3.25 comes
  from another part of the change (the walk queues without order, the eight
  places a slot or the wait for the sweep), which was not found.
  The top-level `join_types`, `equal_keys`, `chain_dr2` and `chain_abort`
  passed on the large build at the limit of 52 and were not run at 60, and
  no top-level test was run on the small build.
- A recorded mutant proof is keyed to the mutated file alone. The proofs of
  M10 (the whole key normalizer) and M39 (through its harness) also read
  other files, and a change to those alone does not run them again.
- Mutant row M28 was drawn onto a line of a property, not of logic. A survivor
  goes to `dv/mutants/equiv.sh`. By default it runs an eqy proof of the mutated
  module (both builds, RAM macros as black boxes, both sides from the same zero
  state). A row listed in `dv/mutants/proofs.tsv` is checked instead as one
  sequential miter by ABC's `dprove`, on the top named there, with the macros
  (and optionally every submodule) cut into shared inputs and compared outputs.
  M32 is proved with eqy, and M10, M14 and M36 with ABC (on both builds, M10 in
  about 14 minutes, M14 in about 9 and M36 in about 6 under load). CI takes
  their recorded proofs while the mutated file and the row are unchanged. M44 is killed by the scheduler test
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
