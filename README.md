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

## 1 Block diagram

The units and the paths between them are shown below.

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

## 2 Features

The features of the present revision are listed in the following table.
Features that are not built are listed in the document *Known issues*.

| Feature | State |
|---|---|
| AXI4-Lite register file, rings, doorbells, staged windows, interrupts | Built |
| Weighted round robin into plan slots, shadow loading, epochs, commit checks | Built |
| Memory port: 64 read and 32 write IDs, per-client ID floors and caps, two-stage firewall with scratch page owners, reads up to 1 KiB in 128-byte reorder blocks reserved at the read arbiter from a stream pool, with a block turn for a read short of blocks, and from a control pool for descriptor, plan and chunk table reads, arrival-order clients, per-job write tracking, discard | Built |
| Scratch page allocator: reservations at commit served oldest first, three page lists a job, splice at job end, pool registers | Built |
| Column reader: unaligned chunks, 1/2/4/8-byte columns, validity bitmaps, banked column block pools read as even/odd beat pairs, with two blocks a column reserved for every slot and at most half a pool a slot, four rows a cycle with one to four key columns | Built |
| Key normalizer: order-preserving transforms, join and sort keys, never-match, four-stage hash, an input queue a destination with credits counted at the column reader's pick | Built |
| Hash table: 16 banks, an input queue a slot, 12-entry dispatch window, hazards, walk places and chain engine entries with a floor and a cap a slot, sweep wait before a join's build or partition reads, all six join types on chip, match-bit scan | Built |
| Overflow chains: bucket spill to a chain log in 1 KiB bursts, 256-bit chain filter, chain engine with 64 walks, chain match bits, log scan | Built |
| Sort: 16-record bitonic run generator, run writer, 64-way four-wide merge tree with forecasting, multi-pass merging through run lists | Built |
| Result writer: per-slot packers, 1 KiB bursts in a banked buffer, bounds check, result path shared by rows between joins and sorts and between table and chain matches | Built |
| Job end on exact slot quiet, bank owner table with oldest-first allocation, fence, two pending completion entries a context reserved at the grant | Built |
| Abort of a context's active and shadow jobs | Built |
| Radix partitioner: up to 256 partitions a side, write-combining buffers flushed as 256-byte bursts into 4 KiB scratch pages, partition sequencer and reader for partitioned joins | Built |

The documents of `doc/` are the interface specification, the architecture,
the design review, the model checks, the test plan, the sign-off and the
known issues. Software sees the registers through `sw/mhj_regs.h`.

## 3 Building and testing

The test command is `COVERAGE=1 make lint test coverage elab formal
mutants`. `.ci/run` runs it in continuous integration: it installs make,
g++, Python 3 with NumPy and ccache through apt, runs and times each
phase, and fails at the end if any phase failed. Verilator 5.052, slang, Yosys 0.69 with `read_slang`,
SymbiYosys, eqy and yices must be on the path. They are not taken from
Debian's packages, which are older and whose Yosys lacks the slang front
end, so a missing tool fails the run. `JOBS` sets the number of jobs and
follows `nproc`.

The make targets are listed in the following table.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds. Waivers and their reasons are in the Makefile and beside each `lint_off` |
| `make test` | Builds every unit testbench and the top-level testbench of both builds and runs the CI list of the test plan, section 4, on fixed seeds, ending with `N passed, N failed`. A test has a wall-clock limit of 600 s or its own `+wall_seconds=` |
| `make regress` | Runs the CI list and the lines marked `regress` in the tests lists (longer variants, extra seeds, rate variants). A release passes it |
| `make elab` | Yosys reads the whole design of both builds and fails on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | Merges the data of a `COVERAGE=1 dv/run_tests.sh` run and fails below 90% of the RTL's line or branch points, on a missed cover point or on missing or stale data |
| `make formal` | Runs the SymbiYosys proofs of `formal/` side by side and fails if any fails or passes its time limit |
| `make mutants` | Applies each planted fault of `dv/mutants/mutants.tsv` to a copy of the tree and runs the test that kills it |
| `make grant_plant` | Plants a starvation in a copy of the scheduler's grant stage and checks that `a_grant_bound` fires in the small build's scheduler test `random` |
| `make iso_plant` | Plants a hold split across the column reader and the hash table in a copy and checks that `a_iso_hold` fires in the large build's `iso_abort`. `TOP_LOCK` names a lock file for its build |
| `make synth` | Synthesizes the large build with the ASAP7 flow a unit a run and times the joined netlist at the slow corner, outside CI |
| `make pnr` | Lays out the units of the small build one at a time with the ASAP7 flow and checks each routed result (`UNIT=` selects runs by run name or module), outside CI |
| `make gate` | Runs a routed unit netlist from unknown state in Icarus (`UNIT=`, the result multiplexer by default), outside CI |
| `make gate_top` | Runs a small-build top-level test with unit netlists in place of their RTL (`GATE_UNITS=`, `GATE_TEST=`), outside CI |
| `make model` | Runs the Murphi models of `model/` (needs the `rumur` package), outside CI |

Synthesis runs the whole large build. Layout runs unit by unit at the small
build's sizes from one configuration and SDC (`syn/config.mk`,
`syn/constraint.sdc`), because the whole design is far past the 40,000
cells a run may hold, and a unit past 40,000 cells is laid out by its
submodules.

## 4 Measured results

The targets of the requirements and the other rates that the testbenches
print are given in the following table, each with the make target and test
that measure it and the revision it was measured on. The memory model counts
a write response from the write's last W beat (interface specification,
section 19). The large build is meant unless the figure says otherwise.
The runs of `make regress` on revision 69620a2 and of `.ci/run` on
revision de894ed differ from the present RTL only in how the memory port
names its control clients and counts a read's blocks (bfde679, no change
of behaviour), on which `.ci/run` passed in 25 min 32 s.

| Figure | Requirement | Measured | Make target | Revision |
|---|---|---|---|---|
| Probes a cycle, 64K probes against 12,288 uniform rows, 25% matches, 200-cycle latency, 8-byte keys, over five key sets | at least 3.0 | 2.989 to 3.220, 3.212 on the default key set (missed by 0.011 on one key set) | `make test` (top `probe_rate_k8`), `make regress` (top `probe_rate_k8_s1` to `probe_rate_k8_s4`) | 69620a2 |
| The same with 12-byte keys, 16-byte keys, and as a full outer join with its outer scan over five key sets | at least 3.0 | 2.746, 2.411 and 2.428 to 2.584 (missed) | `make regress` (top `probe_rate_k12`, `probe_rate_k16`, `probe_rate_full`, `probe_rate_full_s1` to `probe_rate_full_s4`) | 69620a2 |
| Probes a cycle, small build, 8-, 12- and 16-byte keys and full outer join | one a cycle (test plan, section 2) | 0.993, 0.990, 0.990 and 0.946 (missed), and 0.945 to 0.949 as a full outer join over six key sets | `make test` (top_small `probe_rate_k8`, `probe_rate_full_floor`), `make regress` (top_small `probe_rate_k12`, `probe_rate_k16`, `probe_rate_full`, `probe_rate_full_floor_s1` to `_s5`) | 69620a2 |
| Records a cycle at the merge root, 64 runs of 1,024, 12-byte keys, 200-cycle latency, random keys | at least 3.5 | 3.667 (met), with 0.900 read and 0.917 write beats a cycle and 12.4 output writes outstanding over the final pass | `make test` (top `sort_rate_random`) | 69620a2 |
| The same with all keys equal and with presorted keys | at least 3.5 | 3.656 and 3.656 (met) | `make regress` (top `sort_rate_equal`, `sort_rate_presorted`) | 69620a2 |
| Largest count of the hold checker for one event on another context (architecture, section 13.6), both builds | at most 32 cycles | 5 large and 1 small in `iso_commit`, 1 and 4 in `abort_reclaim`, 2 and 1 in run A of `iso_diff`; `make regress`: 2 and 3 in `iso_abort`, 4 and 4 in `iso_part`, 2 and 2 in `abort_spill`, 3 and 2 in `iso_sweep` (met) | `make test` (top `iso_commit`, `abort_reclaim`, `iso_diff`), `make regress` (top `iso_abort`, `iso_part`, `abort_spill`, `iso_sweep`) | 69620a2 |
| Largest delay of another context's beat charged to one commit against a run without that commit alone, both builds | at most 32 cycles | 33 large and 40 small for the commit of a full outer join behind a running join (missed on both builds), 20 large and 2 small over the commits of `iso_diff` | `make test` (top and top_small `iso_diff_commit`, `iso_diff`) | 69620a2 |
| The same for jobs queued behind a running join, both builds | at most 32 cycles | at most 14 large and 4 small over leads, key sets and key widths with the control pool of reorder blocks (144 on d5242dd before it); not bounded by the design | `make test` (top and top_small `iso_diff_queued_empty_lead_m10_s4`, `iso_diff_queued_empty_lead0_k16`), `make regress` (their other lines) | 69620a2 |
| The same for a job queued behind a running join beside a merge pass or the chain walks of another context, both builds | at most 32 cycles | 2,976 large beside a sort, 1,749 large and 207 small beside a chained join (missed on both builds, the same without the control pool); beside a partition read-back at most 29 large and 6 small (met), except 106 small for a queued full outer join at one lead (missed) | `make test` (top `iso_diff_queued_sort_empty`, top and top_small `iso_diff_queued_chain_empty`, `iso_diff_queued_part_empty`, top_small `iso_diff_queued_part`), `make regress` (their `_l` lines) | 69620a2 |
| The same for an abort, both builds | at most 32 cycles | 0, the largest charge at any abort of `iso_diff_abort` and of `iso_diff_abort_sweep`, which aborts a sort and a join every 50 cycles of their lives | `make test` (top and top_small `iso_diff_abort`, top_small `iso_diff_abort_sweep`), `make regress` (top `iso_diff_abort_sweep`) | 69620a2 |
| Cycles from an aborted job's last response to PAGES reading 0 and its completion write, both builds | at most 512 | 116 large and 96 small in `abort_reclaim`; `make regress`: 31 and 184 in `iso_abort`, 69 and 122 in `iso_part`, 24 and 24 in `abort_spill` (met) | `make test` (top `abort_reclaim`), `make regress` (top `iso_abort`, `iso_part`, `abort_spill`) | 69620a2 |
| Partition spill records a cycle | none | 0.55, where the result writer's reserve of 2 shared write IDs leaves the partitioner 16 of its cap of 18 writes | `make regress` (top `part_rate`) | 69620a2 |
| Records a cycle at the merge tree's output alone, and under the memory port's merge read cap | none | 3.73, and 3.55 with reads held 235 cycles and 54 read credits (small build 0.99 alone) | `make test` (merge tree `rate_random`, `rate_port_random`) | c13d75c |
| Lookups a cycle in the hash table alone | none | 3.62 (small build 1.00) | `make test` (hash table `throughput`) | c13d75c |
| Column reader rows a cycle, one to four key columns, and beside a slot whose destination gives no credit | 3.0 large, 0.95 small beside a held slot (test plan, section 6) | 4.00 aligned and 3.89 to 4.00 unaligned (small build 1.00), 3.42 large and 1.00 small beside a held slot (met) | `make test` (column reader `rate`, `rate_mix`, `rate_held`) | c13d75c |
| Memory port read beats a cycle at 200-cycle latency | none | 1.000 with 256-byte, 1 KiB and arrival-order reads (small build 0.982 with 256-byte reads, 1.000 with the others) | `make test` (memory port `tput`, `tput_long`, `tput_arrival`) | c13d75c |
| Run generator records a cycle | none | 4.00 (small build 1.00) | `make test` (run generator `throughput`) | c13d75c |
| Result writer W beats a cycle, alone and with the memory port's request path | none | 0.956 and 0.951 (small build 0.963 and 0.961) | `make test` (result writer `throughput`, `throughput_port`, `small_throughput`, `small_throughput_port`) | 310c4ba |
| Result path shared by rows: join and sort rows a cycle through the result multiplexer, and table and chain pairs a cycle at the hash table's output | none | 0.944 and 0.941 with full join beats against one-record sort beats; 0.748 and 0.748 with four-pair results and the writer ready a quarter of the cycles | `make test` (result writer `mux_share`, hash table `out_share`) | c13d75c |
| Partition read-back rows a cycle | none | 1.998 (small build 0.989) | `make test` (partition reader `rate`) | c13d75c |

The figures of synthesis, layout, gate-level runs, coverage, formal proofs,
mutants and continuous integration are given in the document *Sign-off*.

## 5 Known issues

Missed targets, failing tests, waived or incomplete checks, features not
built and known weaknesses are listed in the document *Known issues*, a line
and a reason each. The failing tests are also listed in
`dv/known_failures.txt`, which the test runner reports without failing the
run.
