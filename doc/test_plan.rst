=========================
Morehead-JSE test plan
=========================

1 Approach
==========

Every unit has a self-checking testbench of its own under ``dv/unit``, and the
engine is tested at its ports by ``dv/top``. The top-level testbench drives the
AXI4-Lite port through a host bus model and answers the AXI4 port with a memory
model that has sparse storage, random latency of 50 to 400 cycles, reordering
across IDs, ready backpressure on every channel and SLVERR injection. Expected
join output comes from the reference model in ``dv/top/mhj_ref_pkg.sv`` and is
compared as a multiset, and completions are compared field by field. Every test
runs on a fixed seed with random initial state, assertions on and a cycle
watchdog. ``make test`` runs all of them on both builds.

2 Tests in the suite
====================

The top-level tests and what each one exercises are listed below. Unit tests are
named in each unit's ``tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - Purpose
   * - ``smoke``, ``regs``, ``irq``
     - One join end to end, register reset values and access types, interrupt
       set, clear and enable
   * - ``join_types``, ``multi_key``, ``dup_keys``, ``random_sizes``
     - All six join types on chip, every key type and width, one to four key
       columns, duplicate build keys, random sizes
   * - ``null_nan``, ``null_key``
     - Null, NaN, +0.0 and -0.0 keys on both sides for every join type, and a
       null in a column not marked nullable
   * - ``bucket_full``, ``unsupported``, ``plan_invalid``
     - Jobs that end at commit or on a full bucket
   * - ``multi_ctx``, ``back_to_back``, ``commit_race``
     - Contexts of different weights streaming together, back-to-back jobs with
       plan commits, a commit racing a doorbell on one context
   * - ``window_change``, ``window_violation``
     - Staged window writes during a job, and an address outside the window
       that is never issued
   * - ``slverr_col``, ``ring_fault``
     - SLVERR on column reads and output writes, window faults and SLVERR on ring
       and completion traffic
   * - ``abort``, ``abort_dr1``
     - Abort of a context with an active and a shadow job, and abort of a slot's
       active job while its shadow loads another context's job
   * - ``out_overflow``, ``cq_full``
     - Output buffer overflow, completion ring full then drained
   * - ``reset_mid``
     - Reset in mid-traffic, a register access in the first cycle after reset,
       then a clean job
   * - ``probe_rate``
     - Probes a cycle over the probe phase of a 12,288-row on-chip table
   * - ``selftest``
     - The bus models and the reference model against values of the interface
       specification

3 Planned tests
===============

The cases below wait for units that are not built yet. Each is part of the
specification already and will be added with its unit.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Case
     - Test to add
   * - Chain reads after the build
     - A join with a chained match at the end of the build, with write latency
       held long and read latency short (DR-2)
   * - Chain log throughput
     - The probe rate run on a 12K-row table of uniform keys, with the build time
       reported beside it (DR-3)
   * - Stale scratch bytes
     - Right outer and partitioned full outer joins after a job that left
       nonzero data in the same scratch pages (DR-4)
   * - Chain filter width
     - The probe rate run with the count of chain reads a probe, checked near
       6.5% of probes with the 256-bit filter (R2-4)
   * - Small sorts
     - Sorts of 0, 1, 16, 17, 1,024 and 1,025 records, the last with all keys
       equal (DR-6)
   * - Scratch shortage
     - Two contexts whose page bounds exceed the pool together, with the same
       output as when each runs alone (DR-7), and a job needing most of the pool
       behind streams of smaller jobs, which must start (R2-3)
   * - Merge pool lending
     - A merge pass over skewed runs, one run's keys all below the others' and
       then reversed, under the cycle watchdog (DR-8)
   * - Merge rate
     - The sort rate run on random, all-equal and presorted keys, with writes
       outstanding sampled (DR-9, DR-10, R2-5)
   * - Isolation and reclaim
     - The stall seen by other contexts' streams during a commit or abort, and
       the cycles from an aborted job's last response to its resources being
       free
