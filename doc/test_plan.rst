=========================
Morehead-JSE test plan
=========================

1 Approach
==========

Every unit has a self-checking testbench of its own under ``dv/unit``, and the
engine is tested at its ports by ``dv/top``. The top-level testbench drives the
AXI4-Lite port through a host bus model and answers the AXI4 port with a memory
model that has sparse storage, random latency of 50 to 400 cycles (read data
counted from the AR handshake and a write response from the last W beat), reordering
across IDs, ready backpressure on every channel and SLVERR injection. Expected
join output comes from the reference model in ``dv/top/mhj_ref_pkg.sv`` and is
compared as a multiset, and completions are compared field by field. The
expected order of a sort job comes from NumPy's stable lexsort
(``dv/top/sort_expect.py``). Every test runs on a fixed seed with random initial state, assertions on and a cycle
watchdog.

Every top-level test also checks each completion write at the memory port.
The testbench lists every descriptor it puts on a ring with its context,
index and cookie. A completion write must fall inside the ring of the
context whose completion area it lands in, carry that context's number, and
match a listed job of that context by index and cookie that has not been
written before. A write that matches no listed job, that repeats a written
one, or that belongs to a job whose ring was set up again or that a reset
forgot, fails the test at once, whether or not the host ever reads it. A
failed completion write (SLVERR) counts as written, because it must not be
written again.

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
   * - ``bucket_full``, ``plan_invalid``
     - A bucket filled past four rows, and plans refused at commit
   * - ``multi_ctx``, ``back_to_back``, ``commit_race``
     - Contexts of different weights streaming together, back-to-back jobs with
       plan commits, a commit racing a doorbell on one context
   * - ``weight_turn``
     - WEIGHT written during a turn of context 0 (interface specification,
       section 12.2). Every slot but one holds a long job and a shadow job,
       context 0 takes the last shadow with the turn's first grant and has a
       second job queued, its WEIGHT is rewritten and context 1 rings. Both
       become eligible when the shadow commits. A write from 2 to 1 must
       leave the second grant to context 0 (the turn is not cut short), and
       one from 1 to 2 must give it to context 1 (not lengthened)
   * - ``window_change``, ``window_violation``
     - Staged window writes during a job, and an address outside the window
       that is never issued
   * - ``slverr_col``, ``ring_fault``
     - SLVERR on column reads and output writes, window faults and SLVERR on ring
       and completion traffic
   * - ``ring_rewrite``
     - Rings of three contexts set up again four times each in mid-traffic,
       with a new size and new bases each time, while a fourth context
       streams joins. Each rewrite disables the context and waits for
       STATUS.BUSY to clear, and the descriptors left in the old ring are
       dropped. The collector of context 1 polls CQ_TAIL and those of
       contexts 0 and 2 follow the interrupt, and a read of CQ_TAIL that
       overlaps a rewrite is made again
   * - ``abort``, ``abort_dr1``
     - Abort of a context with an active and a shadow job, and abort of a slot's
       active job while its shadow loads another context's job
   * - ``out_overflow``, ``cq_full``
     - Output buffer overflow, completion ring full then drained
   * - ``cpl_pending``
     - A full completion ring with an active and a shadow job and an abort of
       the active one: slot, pages and memory tags free within 512 cycles of
       the last response, the slot granted to another context, both
       completions written in ring order once the host makes room (R4-1)
   * - ``reset_mid``
     - Reset in mid-traffic, a register access in the first cycle after reset,
       then a clean job
   * - ``probe_rate``
     - Probes a cycle over the probe phase of a 12,288-row on-chip table whose
       keys fit the buckets
   * - ``probe_rate_k8``, ``probe_rate_k12``, ``probe_rate_k16``,
       ``probe_rate_full``
     - The probe target: 64K probes against 12,288 uniform build rows, 25%
       matches, fixed 200-cycle latency, with 8-, 12- and 16-byte keys and as
       a full outer join, with the build time printed (DR-3, R2-4, R3-2,
       R3-3). The small build builds 3,072 rows and must reach one probe a
       cycle
   * - ``probe_rate_k8_s1`` to ``probe_rate_k8_s4``, ``probe_rate_full_s1``
       to ``probe_rate_full_s4`` (large build)
     - The probe target with 8-byte keys and as a full outer join on four
       other uniform key sets of the same shape, drawn after
       ``+key_seed=1`` to ``4`` (a nonzero seed reseeds the random
       generator before the keys are drawn). The target must hold on every
       key set
   * - ``probe_rate_full_floor``, ``probe_rate_full_floor_s1`` to
       ``probe_rate_full_floor_s5`` (small build)
     - The small build's ``probe_rate_full`` against a floor of 0.93 probes
       a cycle, on the default key set and on those of ``+key_seed=1`` to
       ``5``. The floor is the figure this join held before the dispatch
       window's chained count and is kept so that the join does not fall
       below it again while the one-probe target is missed
   * - ``equal_keys``
     - All build keys equal (3,000 rows and more) in one long chain, every
       join type, with random output backpressure
   * - ``chain_dr2``, ``chain_dr4``
     - Chained matches at the end of the build with writes held long and
       reads short (DR-2), and outer joins after scratch pages were filled
       with stale bytes (DR-4)
   * - ``chain_quota``, ``chain_pages``, ``chain_starve``
     - Quota and scratch size one page short of and exactly at the bound
       (R3-1), two contexts whose bounds exceed the pool together (DR-7), and
       a large job behind streams of small ones (R2-3)
   * - ``chain_filter``, ``chain_match_bytes``
     - Absent keys of chained buckets with scratch reads counted (R2-4), and
       outer joins whose chain log passes the 8,192 on-chip match bits (R3-2)
   * - ``chain_slverr``, ``chain_abort``
     - SLVERR on a chain log write and on a chain read, and an abort with 64
       probes walking chains and a chain read outstanding, each followed by a
       check that every page is back. The small build walks 1,024 equal keys
       beside a 1,024-row join, so that both fit the four banks at once
   * - ``sort_sizes``, ``sort_two_pass``, ``sort_keys``
     - Sorts of 0, 1, 16, 17, 1,024 and 1,025 records (DR-6), two and three
       merge passes, and every key format with nulls, NaN and signed zeros in
       both directions, checked record by record against NumPy's stable
       lexsort
   * - ``sort_skew``, ``sort_overflow``, ``sort_slverr``, ``sort_abort``,
       ``sort_mixed``
     - Skewed runs under the cycle watchdog (DR-8), output overflow, SLVERR on
       a run read and a run write, an abort during a merge pass, and a sort
       beside joins on other contexts
   * - ``sort_rate_random``, ``sort_rate_equal``, ``sort_rate_presorted``
     - The sort target: 65,536 records with a key of an 8-byte and a 4-byte
       unsigned column, so 64 runs of 1,024 in the final pass, at fixed
       200-cycle latency with every ready high and nothing reordered.
       Records a cycle are counted from the first to the last W beat of the
       job's output (R2-5, R3-5, DR-9, DR-10)
   * - ``part_f2``, ``part_f16``, ``part_fmax``
     - Partitioned joins of every join type at fan-outs 2, 16 and the build's
       largest (256, or 64 on the small build), random sizes, with partitions
       that are empty, hold rows of one side only, hold one build row, or
       hold one key many times so that their chains spill
   * - ``part_outer_dr4``, ``part_r34``
     - Full and right outer partitioned joins with chains in several
       partitions, over scratch pages holding old bytes and with never-match
       build rows (DR-4), and a chained partition without probe rows whose
       first log burst the memory answers after the next partition's (R3-4)
   * - ``part_abort_spill``, ``part_slverr``
     - Abort while partition spill writes are held outstanding, in the build
       and in the probe side's spill, with an SLVERR on one of those writes
       after the abort. The completion must follow the last write response
       and every page must return. SLVERR on a spill write and on a
       read-back read, and scratch register writes during a spill
   * - ``part_quota``, ``part_mixed``, ``part_rate``
     - The partitioned page bound one page short of and exactly at QUOTA and
       SCRATCH_PAGES, partitioned joins beside on-chip joins and sorts of
       other contexts, and the spill rate at a fixed 200-cycle latency,
       printed with no target
   * - ``credit_part_hold``, ``credit_sort_hold``
     - Destination credits. A partitioned join whose spill writes, or a sort
       whose run writes, the memory model holds for 40,000 cycles, beside an
       on-chip join of another context. The held destination must run out of
       credits, and the on-chip join's column beats must keep moving and its
       completion must arrive while the writes are still held. On the
       small build the two joins are sized so that their bank groups fit in
       its four banks together
   * - ``credit_kill``
     - A kill of a partitioned join in mid-stream while its spill writes are
       held and its queue is full, then an on-chip join, a partitioned join
       and a sort one after the other. Every credit count must be full once
       the engine is idle, and each later job's column beats must run back to
       back for longer than its destination's credit count
   * - ``iso_commit``, ``iso_abort``, ``iso_part``
     - The isolation target. Context 0 commits short jobs of varied plans,
       each doorbell timed to land near the commit of the job ahead of it,
       or has long joins aborted in build and probe, some with a shadow job.
       The other contexts stream on-chip joins and a sort meanwhile
       (``iso_part``: partitioned joins and a sort) at a fixed 200-cycle
       latency. The measure is given in section 3
   * - ``iso_diff``
     - The isolation target judged per event. Contexts 1 to 3 run an
       on-chip join, a sort and a partitioned join (the small build runs
       the join alone) while context 0 commits six jobs of no rows, one of
       each join type, and has one join aborted in build and one in probe.
       Each event is charged with the largest delay of another context's
       beat against a run that leaves out that event alone, inside a window
       that ends 500 cycles after the event's job completes. The largest
       charge must not exceed 32 cycles. The method, its window and limits
       are given in section 3.3
   * - ``iso_diff_plant``
     - Run A up to 500 cycles after the window of one event (commit 1 on
       the large build, commit 4 on the small), the same with the memory
       model held for 64 cycles at that event, and the run without the
       event. The test passes only if the held run matches run A on every
       handshake before the event, run A's charge is at most 32 cycles and
       the held run's charge is more than 32. ``+isodiff_plant=N`` and
       ``+isodiff_plant_event=E`` change the hold and the event
   * - ``iso_sweep``
     - Bank generations wrapped by partition restarts and by grants beside
       another context's probe stream, with no sweep hold (section 3.5)
   * - ``abort_reclaim``, ``abort_spill``
     - The reclaim target. Aborts in build, probe, chain walk, run
       generation, a merge pass and partition spill, the last three with an
       SLVERR on an outstanding scratch write after the abort. PAGES must
       read 0 and the completion write must start within 512 cycles of the
       later of the abort and the job's last response, and never before that
       response. On-chip join streams of other contexts run beside, and the
       isolation measure of section 3 is applied to them
   * - ``reset_busy``, ``reset_busy_part``
     - Reset while a chain walk, an on-chip join and a sort in run generation,
       then in a merge pass, all move data (``reset_busy_part``: also a
       partitioned join reading its partitions back), a register access in
       the first cycle after reset, no memory traffic before a doorbell, then
       a clean on-chip join, chain-spilling join, sort and partitioned join.
       The reset waits until every one of these streams has moved data in the
       last 400 cycles, and the test fails if that does not happen. A
       scratch read counts as read-back when its page starts with a partition
       record whose hash field matches its key
   * - ``commit_race_mixed``
     - Doorbells of one context timed to race the commits of its own jobs,
       while the other contexts stream on-chip joins, partitioned joins and
       sorts, every output checked against the models
   * - ``cq_pending``
     - A context's completion ring of four entries is full and the host stops
       consuming. Its active join and shadow join are aborted while every
       other slot holds an active and a shadow job of another context. PAGES
       of the context must read 0, and a job of another context that waits
       for a slot must be granted in the released slot, each within 512 cycles
       of the later of the abort and the last response of the two jobs, and
       the slot's memory tags must be quiet and the jobs released from the
       scheduler within the same bound. That job completes while STATUS
       reads BUSY and CPL_WAIT, CQ_TAIL does not
       move, a further job of the context is not fetched and the context
       makes no memory access. Once the host makes room, both completions are
       written in ring order with ST_ABORTED. The cycles to PAGES 0, to the
       grant and to each completion are printed
   * - ``hold_spill``, ``hold_sort``
     - An on-chip join without scratch traffic runs alone, and then again on
       the same context beside a partitioned join, or a sort, whose scratch
       writes get no response for 8,000 cycles from their first one, at a
       fixed 200-cycle latency. Beside the held writes the join's build
       reads, and its probe reads with its output, must not stop for more
       than 500 cycles, and its step from build to probe reads must not be
       more than 32 cycles longer than alone (section 6). Every output is
       checked against the models. Both runs are printed phase by phase
   * - ``kill_then_each``
     - An on-chip join, a partitioned join and a sort each run alone, then
       each kind is killed halfway through its column stream and followed by
       the three jobs again, at a fixed 200-cycle latency. Every following
       job must run within 10% of its rate alone. The rates are printed in
       rows a cycle: probe rows over the probe phase of the join, both sides
       over the column reads of the partitioned join and input rows over the
       column reads of the sort
   * - ``id_floors``
     - A walk of 64 probes down a chain of equal build keys (2,000 on the
       large build, 1,024 on the small) and a stream of two-pass sorts,
       beside a stream of on-chip joins and a stream of partitioned joins on
       other contexts, at a fixed 200-cycle latency. The small build runs the
       walk beside joins of 1,000 build rows, so that the walk's two banks
       and the join's two fit its four, then two sorts beside partitioned
       joins. A round lasts until the walk, or the sorts, have ended and
       every job has completed. The requests each client holds are counted
       at the memory port from grant to last read beat or write response.
       The test asks only what the interface specification, section 14.2,
       promises: a client that asks while it holds fewer than its floor is
       granted within 8 cycles, no client holds more than its cap, and a
       direction never holds more requests than its IDs. Each client's
       requests, peak held count, longest and mean wait for a grant, longest
       wait below its floor and cycles spent asking while the shared part
       was full are printed. Every client that the round's jobs use must
       have made requests, and every count must be back at 0 once the engine
       is idle. The match byte client is not used, because no job of the
       test walks past the on-chip match bits
   * - ``walk_isolation``
     - A walk of 64 probes down a chain of equal build keys on context 0,
       beside streams of on-chip joins, partitioned joins and sorts on
       contexts 1 to 3, each kept two jobs deep, at a fixed 200-cycle
       latency. The longest time in which each other context moves nothing,
       on the memory port or at a shared stage, while it has a job running
       is measured over the walk and held to the bound of section 3.8.
       Every output is checked against the models
   * - ``held_out_writes``
     - A left outer on-chip join of 300 build and 3,000 probe rows on
       context 0, whose output write responses the memory model holds from
       its first output write until the test releases them, and an inner
       on-chip join of 60 build and 4,000 probe rows with distinct build
       keys on context 1, at a fixed 200-cycle latency with every ready
       high. The join of context 1 runs alone first. Beside the held writes
       it must complete within twice its time alone, counted from its
       doorbell to its completion write, while context 0 still has output
       writes held and no completion. The margin covers the column reader,
       hash table and memory port that context 0 shares until its output
       stops. Context 0 must complete once the responses are released, and
       both outputs are checked against the models
   * - ``held_cq_writes``
     - Context 1 runs three on-chip joins of 200 by 600 rows and three
       sorts of 300 records in turn, first alone and then while the memory
       model holds every completion write response of context 0, from the
       write after its first completion until the test releases them.
       Context 0 has four more joins queued. Beside the held completion the
       stream of context 1 must complete within twice its time alone plus
       2,000 cycles, while CQ_TAIL of context 0 stays at 1, none of its
       later jobs is counted and no more than one of its completion writes
       is outstanding (interface specification, section 5.2). Once released,
       the four completions of context 0 must arrive within 100,000 cycles.
       Every completion and output is checked against the models, at a
       fixed 200-cycle latency with every ready high
   * - ``kill_held_writes``
     - A full outer join on context 0 whose build rows hold one 8-byte key
       (3,000 rows, 1,024 on the small build), so that its build writes a
       long chain log, while the memory model holds every scratch write
       response. The job is aborted with its log writes held, and 3,000
       cycles later the writes it has outstanding stay held while later
       scratch writes are answered. Context 1 then runs a right outer join
       of 256 equal build keys, which writes a chain log of its own, and it
       must complete within twice its time alone plus 2,000 cycles while
       the writes of context 0 are still held and its aborted job has
       written no completion (interface specification, sections 14.2, 15.1
       and 15.2). Context 0 must then end ST_ABORTED once they are
       released, and every scratch page must be back in the pool. The job
       of context 0 writes no match bytes, because a chain log past the
       8,192 nodes whose match bits stay on chip needs more than 32,768
       build rows and so every bank, which would leave context 1 waiting
       for banks by rule (interface specification, section 13.3). The
       memory model's ``+plant_no_release`` keeps every hold for good, and
       with it both this test and ``held_cq_writes`` fail
   * - ``held_two_slots``
     - Large build only, because it needs four slots. Contexts 2 and 3
       each run an inner on-chip join of 60 build and 4,000 probe rows,
       both at once, alone. Then context 0 and after it context 1 run a
       left outer on-chip join of 300 build and 6,000 probe rows whose
       output write responses the memory model holds from the start. A
       held job counts as settled once its outstanding output writes have
       not changed for 2,000 cycles, and the next job is submitted only
       then. Contexts 2 and 3 then run their joins again, and both must
       complete within twice the longer time alone plus 2,000 cycles while
       contexts 0 and 1 still have writes held and no completion
       (interface specification, sections 14.2 and 19.1). Contexts 0 and 1
       must complete once released. Every output is checked against the
       models and every scratch page must be back in the pool, at a fixed
       200-cycle latency with every ready high
   * - ``held_walk_pairs``
     - An inner join of 1,000 build rows of one 8-byte key on context 0,
       with 16 probes of that key, so that every probe walks the chain and
       emits 1,000 pairs. The memory model holds every output write
       response of context 0 from the start. Context 1 runs an inner
       on-chip join of 60 build and 4,000 probe rows with distinct keys,
       first alone and then once context 0's held writes have settled as
       in ``held_two_slots``. Beside the held walks it must complete within
       twice its time alone plus 2,000 cycles (interface specification,
       sections 14.2 and 19.1). Context 0 must then complete with its
       16,000 pairs once released, and every scratch page must be back in
       the pool
   * - ``held_log_floors``
     - Large build only, because it needs three slots. Context 2 runs an
       inner join of 400 build rows of one 8-byte key, with 4 probes of
       that key and 60 of absent keys, alone. Context 0 then runs a
       partitioned inner join of 8,000 build and 8,000 probe rows at
       fan-out 16 whose keys share their upper five bytes, and the memory
       model holds every scratch write that carries that prefix, which
       holds its partition records and answers its page indexes. Once they
       have settled, context 1 runs the kind of join of context 2 with
       1,000 build rows, and the model holds every scratch write that
       carries its key, which is its chain log. Once those have settled,
       context 2 runs its join again and must complete within twice its
       time alone plus 2,000 cycles (interface specification, sections
       14.2 and 19.1). Contexts 0 and 1 must then complete once released,
       and every scratch page must be back in the pool. The memory model's
       ``hold_marked`` finds a job's writes by an 8-byte word of their
       data in either byte order, because scratch pages come from one pool
       and their addresses show neither the job nor the client
   * - ``kill_held_log``
     - Large build only, because it needs three slots. Context 2 runs the
       join of 400 build rows of ``held_log_floors`` alone. Context 0 then
       runs the same kind of join with 3,000 build rows, whose chain log
       writes the memory model holds by their key. Once they have settled
       the context is aborted, and 3,000 cycles later context 1 runs the
       same kind of join with 1,000 build rows, whose chain log writes are
       held in the same way. Once those have settled, context 2 runs its
       join again and must complete within twice its time alone plus 2,000
       cycles while context 0's aborted job has written no completion
       (interface specification, sections 14.2, 15.1 and 15.2). Context 0
       must end ST_ABORTED and context 1 complete once released, and every
       scratch page must be back in the pool
   * - ``held_sort_out``
     - Context 1 runs an inner on-chip join of 60 build and 4,000 probe
       rows alone. Context 0 then runs a sort of 4,096 records (1,024 on
       the small build) whose output write responses the memory model
       holds from the start, and once they have settled as in
       ``held_two_slots`` context 1 runs its join again. It must complete
       within twice its time alone plus 2,000 cycles while the sort still
       has writes held and no completion (interface specification, section
       19.1). The sort must then complete once released, and every scratch
       page must be back in the pool
   * - ``held_part_spill``
     - Context 1 runs the join of ``held_sort_out`` alone. Context 0 then
       runs a partitioned inner join of 4,000 build and 4,000 probe rows
       (2,000 and 2,000 on the small build) at fan-out 16 whose partition
       records the memory model holds by their key prefix, as in
       ``held_log_floors``. Once they have settled, context 1 runs its join
       again and 20 cycles later context 2 submits a partitioned join of
       the same size with another key prefix, whose partition records are
       held in the same way. The join of context 1 must complete within
       twice its time alone plus 2,000 cycles. 2,000 cycles later context
       2 must hold no partition record and have no completion, because a
       job of another slot waits to start its partitioning while the held
       job keeps the partitioner (interface specification, section 14.2).
       Both partitioned joins must complete once released
   * - ``held_match_bytes``
     - Context 1 runs a sort of 4,096 records (1,024 on the small build)
       alone. Context 0 then runs a right outer join of 48,000 distinct
       build keys (40,000 on the small build), whose chain log passes the
       8,192 nodes that keep their match bits on chip, with 3,000 probes.
       Half the probes draw build keys that lie past node 8,448 in the
       testbench's insert order and the others absent keys. The scratch
       pages that the join writes before its first probe read are its log,
       and once its log writes are answered the memory model holds every
       write to those pages, which are then the match byte writes. Once
       they have settled, context 1 runs its sort again and context 2
       submits an inner on-chip join. The sort must complete within twice
       its time alone plus 2,000 cycles. The join of context 2 must not
       complete, because the held join holds every bank (interface
       specification, section 13.3). All three must complete once
       released
   * - ``held_half_slots``
     - The output write responses of half the slots are held while the
       other half stream. Contexts 2 and 3 (context 1 on the small build)
       each run three joins in turn, alone: an inner on-chip join of 60 by
       2,000 rows, a right outer join of 200 build rows of one key (chain
       log and log scan) and a full outer on-chip join of 100 by 1,000
       rows. Context 0 then runs a sort of 4,096 records (1,024 on the
       small build) and, on the large build only, context 1 an inner join
       of 16 probes down 1,000 equal build keys, each with every output
       response held and each settled before the next. The streams then
       run again, and each must complete within twice the longest time
       alone plus 2,000 cycles while the held jobs have writes held and no
       completion (interface specification, section 19.1). The held jobs
       must complete once released
   * - ``share_long_chains``
     - Contexts 0 and 1 each run four joins in turn, in two rounds
       (``+rounds``), at random latency of 50 to 400 cycles with W ready on
       30% and AW ready on 50% of cycles and every other ready high. Each join has 100 to 700 build rows of one or two
       distinct 8-byte keys, so its chains are long, and 4 to 40 probe rows
       of which 70% draw a build key. Its join type is random, so right and
       full outer joins run their log scan, and the fourth join of each
       context is partitioned at fan-out 4. Every output is checked against
       the models, and every scratch page must be back in the pool after
       each round. The chain engine's entries are bounded to 64 (32 on the
       small build) by its shares (interface specification, section 19.1),
       which the design's own assertions check on the way
   * - ``walk_beat_rate``
     - An inner on-chip join on context 0 whose 1,500 build rows hold one
       8-byte key, with 100 probes of that key (1,024 build rows on the
       small build, so that its two banks and the other join's two fit the
       four). 2,000 cycles after its first column read, context 1 submits
       an inner on-chip join of 1,000 build and 3,000 probe rows with
       distinct random 8-byte keys, no bucket past four rows and a quarter
       of the probes matching, at a fixed 200-cycle latency. The join of
       context 1 runs alone first. Its beats into the hash table are
       counted at the table input, as a rate over the span from its first
       beat to its last. Beside the walk the rate must reach 90% of the
       rate alone, and the time from its descriptor read to its completion
       write must stay within 125% of the time alone. The walk must still
       run when the join completes. The probe column rate and the cycles in
       which the table refused a beat of context 1 are printed. Every
       output is checked against the models, and the judgments follow the
       end-of-test checks
   * - ``iso_diff_abort``, ``iso_diff_commit``
     - The differential measure of ``iso_diff`` on two more workloads, in
       which context 1 raises the events and context 0 streams an on-chip
       join and then a partitioned join of fan-out 8. In
       ``iso_diff_abort`` context 1 runs six sorts of 500 records one
       after the other and each is aborted. In ``iso_diff_commit`` context 1
       rings a sort of zero records and then a full outer join of 10 by 20
       rows while an on-chip join of its own runs, so that both commit
       behind it. The largest charge must not exceed 32 cycles, judged
       after the end-of-test checks (section 3.3)
   * - ``iso_diff_queued``, ``iso_diff_queued_empty``, and the key sets
       ``_s1`` to ``_s3`` of each (``regress``)
     - The differential measure with jobs queued behind a running right
       outer join of context 1 while context 0 streams an inner on-chip
       join and then a left outer join partitioned with fan-out 8. In
       ``iso_diff_queued`` a sort of zero records and a full outer join of
       10 by 20 rows are queued, and in ``iso_diff_queued_empty`` the sort
       alone. The event is their doorbell, and each request of context 0
       is also charged by its address (section 3.3). The largest charge
       must not exceed 32 cycles
   * - ``iso_diff_queued_empty_lead_m10_s4``,
       ``iso_diff_queued_empty_lead0_k16``, and in ``regress``
       ``iso_diff_queued_lead_m10_s4``, ``_lead_m10_s2``,
       ``iso_diff_queued_empty_lead_m10_s2``, ``iso_diff_queued_lead0``,
       ``_lead0_s2``, ``_lead0_s3``, ``_lead0_k8``, ``_lead0_k16``,
       ``iso_diff_queued_empty_lead0``, ``_lead0_s2`` and ``_lead0_k8``
       (on the small build ``iso_diff_queued_empty_lead_m10_s4`` and
       ``iso_diff_queued_empty_lead0_k16``, and in ``regress``
       ``iso_diff_queued_lead0``, ``_lead0_k16``, ``_lead0_k8_s1``,
       ``iso_diff_queued_empty_lead0_s2`` and ``_lead0_k8_s2``)
     - The tests above with context 0 rung 10 cycles ahead of context 1
       (``_lead_m10``) or in the same cycle (``_lead0``), so that the first
       queued job loads its shadow while the first column reads of both
       running joins are in flight. The suffix ``_sN`` names the key set,
       and ``_k8`` and ``_k16`` give the on-chip joins 8-byte and 16-byte
       keys. The ``_k16`` lines also require that the column reads hold
       all but 4 blocks of the stream pool while the queued job's
       descriptor read is in flight (section 3.3). The largest charge must
       not exceed 32 cycles
   * - ``iso_diff_queued_part``, ``iso_diff_queued_sort``,
       ``iso_diff_queued_chain``, the ``_empty`` form of each, and further
       leads and key sets (``regress``)
     - The measure of ``iso_diff_queued`` with one job of another kind on
       context 0: a partitioned inner join whose read-back fills the
       partition reader's buffer with 1 KiB reads, a sort whose merge
       passes hold most of the shared read IDs, and an inner on-chip join
       whose chain walks and column reads hold most of them. The queued
       jobs' shadow load is placed where context 0's reads are densest,
       and context 0's scratch reads and writes are judged as two more
       streams (section 3.3). The largest charge must not exceed 32 cycles
   * - ``iso_diff_abort_sweep`` (``regress`` on the large build)
     - The differential measure applied to aborts of context 1 swept over
       the aborted job's life, beside an on-chip join and a partitioned left
       outer join of context 0. The job is a sort of 500 records and then an
       on-chip join, and each is aborted every 50 cycles from its doorbell
       to its completion write. Each abort is charged by the stream measure
       and by context 0's requests matched by address. No charge may exceed
       32 cycles (section 3.3)
   * - ``ring_fault_cq``
     - Completion ring faults on context 0 while contexts 1 and 2 stream
       joins and context 3 sorts: a job refused at commit whose completion
       also falls outside the window, a live window moved off the ring while
       an active and a shadow job run, and SLVERR on an active job's
       completion write with a shadow behind it. The failed completion is
       never written again, the shadow's completion waits in its entry while
       FAULT is set, with STATUS reading BUSY and FAULT, and lands in the
       slot the failed one missed once the host fixes the ring and sets
       ENABLE. A doorbell overrun follows, the ring is set up again, and
       more jobs run on every context between two idle periods of 40,000
       cycles, in which no completion write may appear and every CQ_TAIL
       must equal the completions taken
   * - ``kill_full_rate``
     - An on-chip join killed halfway through its probe column stream, then
       an on-chip join, a partitioned join and a sort on the same context
       and on another one, each alone at a fixed 200-cycle latency and at
       the conditions of the rate targets (64K probes against 12,288 uniform
       build rows with 25% matches, and a sort of 65,536 records whose last
       pass merges 64 runs). On the large build the join must reach 3.0
       probes a cycle and the sort 3.5 records a cycle at the merge root
       (interface specification, section 19). On both builds every job must
       reach 90% of the rate its kind reached alone before the kill. The
       small build, for which the specification sets no rate, runs 16,384
       probes against 3,072 build rows and a sort of 4,096 records whose
       last pass merges 16 runs
   * - ``axil_reset``
     - Resets of one, two and eight cycles, a reset with a write address
       accepted and its data held back, with a read response not taken, and
       with a write and a read response both pending. After each, a read and
       a write are presented in the first cycle after reset and must be
       accepted no earlier than the second, the read returns the reset value
       and clean accesses follow, then a join runs. The host model fails on a
       ready or valid output of the port that is high in reset after the
       first edge that samples it, or in the first cycle after reset, and on
       a response to a transfer from before the reset
   * - ``sort_last_beat``
     - Context 1 queues three on-chip joins of random join types, and
       context 0 sorts 1 to 40 records beside them, at random latency of 50
       to 400 cycles, for 16 rounds. The first round has joins of 300 by 300
       rows and one sort of 33 records. Each later round has joins of 300
       build rows and 6,000 probe rows (2,000 on the small build) with 30%
       matches, whose beats of one or two pairs hold the result writer while
       six sorts pass, so that a sort's last record beat can wait in the
       result path when its flush comes. Every sort is checked against the
       lexsort order, every join against the model, and every round must
       end within 200,000 cycles. The large build runs ``+seed=2``
   * - ``sq_head_reuse``
     - A host that writes each descriptor as soon as SQ_HEAD shows its ring
       slot free, at a fixed 200-cycle latency. First a ring of one entry
       with AR ready held low for 400 of every 460 cycles (8 jobs), then a
       ring of two entries with AR ready on 15% of the cycles (40 jobs).
       Every completion must carry the cookie of the job written for its
       ring index, and every job must complete once
   * - ``window_rows``
     - The window ends at a 4 KiB boundary inside an output buffer, at a
       fixed 200-cycle latency. A sort of 64 records with a 1,024-byte buffer
       960 bytes below the boundary, and a left join whose pair buffer runs
       at least 64 bytes past it on another context. Both end ST_WINDOW,
       nothing at or past the boundary is written, and rows count exactly
       the whole records in front of it (interface specification, sections
       6.5 and 15.4), which must match the lexsort order or be pairs of the
       model
   * - ``scan_beside_walk``
     - Context 0 walks 64 probes down a chain of 2,000 equal 8-byte build
       keys (1,024 on the small build, where 2,000 would take all four banks)
       as an inner on-chip join at a fixed 200-cycle latency with no output
       backpressure. Once the memory holds 48 of its chain reads at once (16
       on the small build), context 1 rings a right outer join of 512 build
       rows, 32 keys of 12 equal rows that chain and that no probe matches
       and 128 single keys, and 96 probes, half of them single keys and
       none in a bucket that walks. The same kind of job runs alone on
       context 1 first. Beside the walk it must complete within its time
       alone plus 800 cycles for every group of its chain nodes as large as
       its slot's floor of chain engine entries (2 large, 4 small), plus
       5,000 cycles, because the floor then serializes its log scan bursts.
       The walk must still run when it completes. Both outputs are checked
       against the model (design review, R5-4)
   * - ``fetch_beat_fault``
     - After one join on context 0, the memory answers the first beat of the
       next descriptor read with SLVERR and the second with OKAY (one beat
       carrying SLVERR on the large build, whose descriptor read has one).
       The fault must be raised once with no completion and no plan read,
       SQ_HEAD must read one past the faulted descriptor once every beat has
       returned, and the next descriptor must run and complete with its own
       index after CTRL.ENABLE is written (interface specification, sections
       5.1 and 5.4, design review R5-5)
   * - ``fetch_window_fault``
     - As ``fetch_beat_fault``, with the ring outside the window of the
       faulted descriptor's grant, so that the read is refused and never
       issued
   * - ``chaos``
     - Random jobs of every kind on every context at once, with random
       doorbell timing, weights, aborts, completion ring holds and memory
       patterns, each completion checked against its job and every context
       held to a progress bound (section 7). ``+seed=N`` selects the seed
   * - ``selftest``
     - The bus models and the reference model against values of the interface
       specification

No test provokes a scratch window or page violation during a spill. The
scratch registers ignore writes while any context is enabled, and every
scratch address is formed by the engine, so the host has no way to cause one.
``part_slverr`` checks that such register writes are ignored.

Every top-level and scheduler test checks the grant bound of the interface
specification, section 12.2, with the assertion ``a_grant_bound`` of the
scheduler's grant stage. It is computed from the host's ready, the abort and
the slot occupancy, not from the registered eligibility that feeds the round
robin. ``make grant_plant`` applies a starvation to a copy of the tree, in
which the grant stage offers context 1 to the round robin only while no other
context is eligible, and runs the scheduler unit test ``random`` on the small
build. The run must stop on ``a_grant_bound``.

3 Isolation measure
===================

3.1 Hold checker
----------------

The isolation tests are judged by the hold checker of the architecture,
section 13.6. Every shared stage drives a hold vector a slot whose bits name
the causes of that slot's events, and the top level counts, for each event
and each other slot, the cycles in which a stage raises a bit of the event
while work of the other slot waits at the place that bit holds. A slot that
waits for its own credits, reads or destination is not counted. The
assertion ``a_iso_hold`` fails the run when one count exceeds 32, and
``a_hold_bound`` fails it when one bit of one stage stays raised for more
than 32 cycles in a row. Both are on in every top-level test, so every test
that runs two contexts checks isolation too. The plusarg
``+iso_held_trace`` prints every cycle in which a stage holds another
slot's work, with the stage and bits.

The page allocator's unit testbench checks its ``pages`` and ``list`` bits
in every test. A release holds for its pick, three splices and its finish,
and a list return for its pick, one splice and its finish (architecture,
section 13.2), each span ending with the operation's done pulse. In those
cycles the bit must be raised exactly while a draw of another slot or a
next-page lookup waits, and outside them it must stay low. The unit test
``holds`` drives each operation with another slot's draw waiting through all
of it, with only the slot's own draw waiting, and alone.

The results printed by each isolation test are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Result
     - Meaning
   * - ``hold_max``
     - Largest count of one event on one other context, for each event type
       and each other context, with the events of the type and those that
       met another stream. It must not exceed 32
   * - ``stage_hold``
     - Longest hold of each stage and cause. A hold above its bound in the
       architecture, section 13.2, fails the test
   * - ``hold``
     - Largest ``hold_max`` of the test, its isolation figure. The test
       fails when no job end met another stream
   * - ``issue_stall_run``, ``dead_issue_run``
     - Longest run of issue stalls at the column reader, and longest stay
       of a group of a killed slot in the issue stage, printed beside the
       column reader's kill hold and not judged

3.2 Bus measures
----------------

The bus measures below come from the AXI4 port alone and are printed beside
the checker's results for comparison. They are not judged, except that an
event must meet a steady span (``judged``).

A stall of the shared path stops every context at once, while the pacing gaps
of different streams do not line up, so the bus measures take the other
contexts together. A cycle is idle when no
handshake moves on any of the five channels for a request addressed to another
context. A request belongs to the context whose memory region holds its
address. Scratch requests belong to the other contexts, except in
``abort_reclaim`` and ``abort_spill``, where only the aborted jobs use scratch.

Idle cycles count only while at least one other context streams steadily,
which is from 500 cycles after the first beat of one of its column read or
output write streams to 500 cycles before the last. Outside that span a job
waits on its own descriptor, plan and table reads or on its last write
responses. An idle run near an event overlaps the window from 100 cycles
before to 400 cycles after an event of the event context. The events are its
descriptor reads, completion writes, the responses to its plan and chunk
table reads, each abort write and each aborted job's last response.

The results printed by each test are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Result
     - Meaning
   * - ``stall``
     - Longest idle run near an event
   * - ``away``
     - Longest idle run away from events, printed for comparison
   * - ``judged``
     - Events whose window meets a steady span. The test fails when it is 0
   * - ``stream_stall``
     - The longest gap of one stream near an event less its longest gap away
       from events. It counts the stream's own pacing and is not judged

3.3 Differential measure
------------------------

The differential measure of ``iso_diff`` judges each event of context 0 on
its own, against a run that leaves out that event alone. Run A applies all
eight events: six commits of jobs with no rows, one of each join type, and
two joins aborted in build and in probe. For each event k one more run
applies every event except k. A commit left out is not submitted, and an
abort left out lets its job run to the end. Every run starts from a reset
with the same jobs, doorbells and register writes at the same cycles, and
the memory model's random picks are reseeded from the cycle of the run. A
run without event k must therefore match run A on every AXI4 handshake
before the cycle of event k, which the test checks. The memory model runs
at a fixed 200-cycle latency, in order and with every ready high.

A stream is one key column or output buffer of another context, and its
beats are numbered in the order in which they pass the AXI4 port. The delay
of beat i is its cycle in run A less the cycle of beat i of the same stream
in the run without event k. The window of event k runs from the event to
500 cycles after the completion write of the event's job in run A. The
charge of event k is the largest delay of any beat that the run without the
event moves inside the window, over every stream of the other contexts. The
isolation figure (``stall``) is the largest charge of the eight events, and
it must not exceed 32 cycles. An event whose window holds no beat of
another context fails the test.

Every hold of an event falls between its start and the end of the event's
job (architecture, section 13.1), so the window covers them. The 500 cycles
after the completion write cover the transit of the last hold to the end of
a stream's path, which is at most one round trip at the fixed latency and
the stages from the read port to the output write. After the window the runs
differ in the event's own traffic and the sharing it changes, so later
beats are not charged.

The measure has the following limits.

* Inside the window the charge still holds the change of sharing as well as
  any stall. The zero-row job of a commit takes its own descriptor, plan,
  table and completion turns at the memory port, and a job left unaborted
  keeps its share of the column reader and the hash table input, where the
  other streams then take different turns. The charge is therefore an upper
  bound of the stall.
* A stall whose gap reaches a stream only after the window is not charged.
* Scratch traffic of the partitioned join and the sort is not a stream, so
  their spill, read-back and merge reads count only through the output
  writes and column reads they delay. The tests of context 0's other kinds
  of stream below are the exception.

Each abort falls where half of its job's key column has been read in the
run without that abort. That run matches run A up to the abort, so the abort
lands in the middle of its phase in run A as well. The run without the abort
in build runs first and also sets the doorbell of the second aborted job, 500
cycles after the first job's completion, rounded up to a multiple of 100.
Each of these two runs stops when its unaborted job ends. Run A then runs
every job to its end, and each run without a commit stops at the end of that
commit's window. Every job that completes in any run is checked against the
models, and run A ends with the pool free, no slot busy and no memory
transaction outstanding. The hold checker's results of section 3.1 are
printed for run A.

The large build makes nine runs of about 190,000 cycles in all, which took
50 s of wall time without coverage (``make test`` line of ``iso_diff``) and
12 s on the small build. The time with coverage built in has not been
measured.

The tests ``iso_diff_abort``, ``iso_diff_commit`` and ``iso_diff_queued``
apply the same runs, windows and charges to events of context 1, while
context 0 streams an on-chip join and then a partitioned join of fan-out 8,
from cycle 1,500 of each run unless stated. Context 1's jobs and events are
listed below.

* ``iso_diff_abort``: six sorts of 500 records, the first rung at cycle
  3,000. The abort of sort k (from 0) is placed in the run without that
  abort, 100 cycles before a beat of context 0, between 1/14 of the sort's
  time from doorbell to completion write and the completion write. It is
  the first such point at or after (k + 1)/7 of that time, or the last
  before it where none follows. Every abort window therefore holds a beat
  of context 0, also while the partitioned join reads its partitions back
  and writes no output, and a sort during which context 0 moves no beat
  stops the test. That run sets
  the next doorbell 9,000 cycles after this one on the small build and 10,000
  on the large, or 500 cycles after the completion write if that is
  later, rounded up to a multiple of 100, so that the aborts fall in every
  phase of context 0's streams. The runs without each abort come first, in
  order, and each stops 1,000 cycles after its sort's completion write.
  Run A comes last and runs every job to its end.
* ``iso_diff_commit``: an on-chip join rung at cycle 3,000, then a sort of
  zero records at cycle 4,500 and a full outer join of 10 by 20 rows at
  4,800. Both doorbells must fall before the running join completes. Run
  A comes first, and each run without a commit stops at the end of that
  commit's window.

* ``iso_diff_queued`` and ``iso_diff_queued_empty``: context 1 rings a
  right outer join at cycle 1,500 and its queued jobs right after it, so
  that they are granted as its shadow and commit when it ends. Context 0
  rings its inner join and its partitioned join 700 cycles later, which
  places the shadow load of the first queued job just ahead of the
  descriptor read of context 0's first job. ``+isocase_lead=N`` sets the
  lead (negative to ring context 0 first) and ``+key_seed=N`` the key set.
  Run A comes first, and the run without the queued jobs stops at the end
  of their window. Context 0's doorbells are written in the same cycle of
  both runs. A lead shorter than the register writes of the queued jobs'
  doorbells (about four cycles each) would otherwise ring context 0 later
  in run A than in the run without them, and the measure would charge
  that shift of context 0's own stream to the event. The run without the
  queued jobs therefore waits for the cycle of run A, and the test fails
  if the two cycles differ. Beside the charge by beat order, every AR and AW
  request of context 0's watched ranges is matched by address, the n-th
  request of an address in one run with the n-th in the other, and
  charged its delay. The test judges the larger of the two charges.
  ``+isocase_key_bytes=N`` gives both on-chip joins keys of 4 bytes (the
  default), 8 bytes, or 16 bytes in two columns of 8.

  After the charge the test prints three port observations. The first is
  the cycle of the AR that reads the first queued job's descriptor in run
  A, and of its last data beat. The second is the most reorder blocks held
  by the column reads of the three joins at any column AR of the run
  without the queued jobs while that descriptor read is in flight. A read
  is counted with one block for every 128 bytes from its AR to its last
  data beat, and the blocks of other in-order reads and the refill of freed
  blocks at one a cycle are left out, so the figure is a lower bound. The
  third is the first read of context 0 whose cycle differs between the
  runs, matched by address. With ``+isocase_fill`` the test fails when no
  descriptor read of the queued job follows the doorbell, or when the
  column reads never come within 4 blocks of the stream pool (124 of 128
  blocks on the large build, 60 of 64 on the small build). Such a run
  shows that the queued job loads its shadow while another context's
  column reads hold all but a few blocks.

* ``iso_diff_queued_part``, ``iso_diff_queued_sort`` and
  ``iso_diff_queued_chain``, each with an ``_empty`` form that queues the
  sort of zero records alone: the runs of ``iso_diff_queued`` with one job
  on context 0, a partitioned inner join, a sort of 8-byte keys or an
  inner on-chip join whose build rows fall only into every sixth bucket of
  its bank group, about 12 to a bucket. Context 0 rings its job at cycle
  1,500 and context 1 rings its jobs ``-N`` cycles later for
  ``+isocase_lead=N``, so that the shadow load falls in the partition
  read-back, in a merge pass or in the probe phase. Context 1's running
  right outer join and its full outer join of 10 by 20 rows put at most
  four rows in a bucket and write no chain log, so every scratch access
  is context 0's. Context 0's scratch reads and writes are then judged as
  two more streams, and its requests to scratch are matched by address
  with the others. An address that the run without the event requests more
  than once is left out of the request charge, because its n-th request
  need not be the same request in both runs. A chain node is read once for
  every walk that reaches it, so its reads count only as beats of the
  scratch read stream. The request charge with such addresses is printed
  and not judged. The lead and key set of each kind's ``make test`` line
  are those of the largest charge found on the RTL before the control
  pool. These lines took 27 to 34 s of wall time each on the large build
  and 6 to 7 s on the small build, without coverage.

The sizes of these runs are listed in the following table. Rows are build
and probe rows of one job.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Job
     - Large build
     - Small build
   * - On-chip join of context 0
     - 3,000 and 45,000
     - 1,000 and 15,000
   * - Partitioned join of context 0, fan-out 8
     - 9,000 and 27,000
     - 3,000 and 9,000
   * - Running join of context 1 (``iso_diff_commit``)
     - 1,500 and 24,000
     - 500 and 8,000
   * - On-chip inner join of context 0 (``iso_diff_queued``)
     - 900 and 1,800
     - 300 and 600
   * - Partitioned left outer join of context 0, fan-out 8
       (``iso_diff_queued``)
     - 600 and 1,500
     - 200 and 500
   * - Running right outer join of context 1 (``iso_diff_queued``)
     - 900 and 1,200
     - 300 and 400
   * - Partitioned inner join of context 0 (``iso_diff_queued_part``)
     - 2,000 and 8,000, fan-out 8
     - 1,000 and 4,000, fan-out 4
   * - Sort of context 0 (``iso_diff_queued_sort``)
     - 16,384 records
     - 4,096 records
   * - Chained inner join of context 0, 25% of probes matching
       (``iso_diff_queued_chain``)
     - 4,096 and 16,384
     - 1,024 and 4,096

The test ``iso_diff_abort_sweep`` judges aborts of context 1 at every point
of the aborted job's life. Context 0 rings an inner on-chip join and then a
left outer join partitioned with fan-out 8 at cycle 300 of each run, and
context 1 rings its job right after them. The job is a sort of 500 records of
8-byte keys in one sweep and an inner on-chip join in the other. The run
without the abort runs every job to its end and gives the span of context 1's
job from its doorbell to its completion write. One run is then made for each
abort cycle, every multiple of 50 inside the span, and on the small build
also cycle 2,038 for the sort. A cycle is left out where context 0 moves no
beat of its watched streams within 500 cycles of it in the run without the
abort, because its window would judge nothing. Each run with an abort
stops 1,000 cycles after the abort's completion write, and it must match the
run without the abort on every handshake before the abort.

Each abort has two charges over the window of section 3.3. The stream charge
is that of ``iso_diff``. The request charge matches every AR and AW
handshake of context 0's region by address and occurrence (the k-th request
to an address in one run against the k-th in the other) and takes the
largest delay. The larger of the two must not exceed 32 cycles, and an abort
whose window holds no beat of context 0 fails the test. The plusargs
``+isoabort_kinds=sort`` or ``join`` run one sweep, ``+isoabort_at=N`` makes
the one abort at cycle N, ``+isoabort_step=N`` sets the step, and
``+isoabort_stream_at`` and ``+isoabort_event_at`` move the two doorbells.
``+isoabort_plant=N`` holds every channel of the memory model for N cycles
from each abort, as the planted hold of section 3.4 does, and is used by hand
only. On the small build a hold of 64 cycles at the abort of the sort at
cycle 2,050 is charged 64 cycles by the stream measure and 12 by the request
measure, where the same abort without the hold is charged 0, and the test
fails. On the large build the same hold at the abort of the sort at cycle
1,200 is charged 64 against 0 without it. The trace plusargs of ``iso_diff`` apply. The sizes are listed in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Job
     - Large build
     - Small build
   * - On-chip join of context 0
     - 900 and 1,800
     - 300 and 600
   * - Partitioned left outer join of context 0, fan-out 8
     - 600 and 1,500
     - 200 and 500
   * - On-chip join of context 1, aborted
     - 900 and 3,600
     - 300 and 1,200
   * - Sort of context 1, aborted
     - 500 records
     - 500 records

Each event prints its window, its charge, the stream and beat of the charge
with the cycles of that beat in both runs, the number of beats judged and
the largest advance of any beat. ``+isodiff_event=K`` judges event K alone
(K from 0, the commits first, then the aborts in build and in probe). The
run A and the run without K then stop 500 cycles after the window of K. The
plusarg ``+isodiff_trace=PREFIX`` with ``+isodiff_trace_from`` and
``+isodiff_trace_to`` writes one line a cycle of each run (AXI4 handshakes,
the column reader's pick, credits and issue stage, the hash table input, the
outer scan's claim of the table's write port, the table's result output, the
result mux output and every raised hold bit) to ``PREFIX_A.txt``,
``PREFIX_A-K.txt`` for the run without event K and ``PREFIX_P.txt`` for the
plant run, to be compared cycle by cycle. Each run also writes the cycle of
every beat of every stream, as stream, beat and cycle, to the same name with
``_beats`` added. The plusargs work in ``iso_diff_abort`` and
``iso_diff_commit`` as well.

3.4 Planted holds
-----------------

The plusarg ``+iso_plant_stall`` holds every channel of the memory model for
64 cycles from the third event after the streams are steady. It shows in the
bus measure ``stall`` and not in the hold checker, because the memory model
raises no hold bit. The run is made by hand and is not part of the suite.

The planted hold of two stages checks that the checker adds the holds of
one event along a path. It is a deliberate test bug in two places, kept in
``dv/iso_plant.tsv`` as file, old line and new line, apart from the mutant
table and never counted as a mutant. ``make iso_plant`` applies every row
to a copy of the tree, builds the large build's testbench there (under the
lock file named by ``TOP_LOCK``, if set) and runs ``iso_abort``. In the copy
the column reader issues nothing for 20 cycles after a kill, and the hash
table takes no input beat for 20 cycles from 41 cycles after the kill, each
with the killed slot's ``kill`` bit raised. Each stage stays within its own
32 cycles. The target passes only when the copy stops on ``a_iso_hold`` and
no ``a_hold_bound`` fires. The same test on the product RTL must pass, which
``make regress`` checks.

3.5 Bank sweeps
---------------

``iso_sweep`` runs a partitioned join on context 0 at the build's largest
fan-out (256, or 64 on the small build) with 16 rows a partition on each
side, so that no partition is empty, and then one-bank joins of 40 rows on
the same context until a grant wraps a bank's generation, at most 600. An
on-chip probe stream of context 1 runs beside it at a fixed 50-cycle
latency. On the large build the restarts must wrap the partitioned join's
bank group, and on both builds a grant must wrap a bank. The hold checker
must charge no sweep hold, and the measure of section 3.1 applies.

3.6 Hash table isolation at the unit
------------------------------------

Tests of the hash table's own testbench and of the chain engine's check
the sweep wait, the floors, caps and count of walk places and
chain engine entries, and the floors and slot caps of the chain log and match
byte writes (architecture, section 8.3). The testbench chooses a beat only of a slot whose
``o_slot_open`` bit is set, or of a killed job, and fails when the table
finds no walk places for a live beat it offers. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Purpose
   * - ``iso_sweep``
     - Slot 1 bumps its bank 254 times, then starts a join whose bump wraps
       the bank, while slot 0 streams probes. In the first round slot 1
       waits for its bank to report swept before its first beat, as its
       sequencer does, and slot 0's input may not wait more than 32 cycles
       in a row. In the second round slot 1 sends its beats during the
       sweep, and slot 0's input must then wait longer than 32 cycles, which
       shows that the measure sees the hold
   * - ``walk_floors``
     - Slot 0 probes a chain of 400 equal keys with more probes than its
       caps of entries and places together, until it holds its cap of
       entries and its beats find the table closed. Every other slot then
       runs a join of one-node chains. Slot 0 must reach its cap of entries
       exactly and hold between its cap of places less two beats and that
       cap. While slot 0 holds its cap, no other slot may hold more than its
       floor of entries, and walks of every other slot must enter the engine
   * - ``scan_shared``
     - Slot 0 walks a chain of 400 equal keys with four probes fewer than
       its cap of entries (54 on the large build, 24 on the small), which
       leaves slot 1 room for 6 and 8 entries. Slot 1 then runs a right and
       a full outer join of one-node chains. Its log scans must take bursts
       while slot 0's walks still hold their entries, and the entries held
       past the floors may never exceed the shared part (56 and 24)
   * - ``iso_walks``
     - The same long walks of slot 0, then a join of one-node chains on
       slot 1, which must complete and be checked while slot 0's probes are
       still walking. A beat of slot 1 may wait at most 32 cycles at the
       table input, and slot 1 may keep walks in the store for at most 1,000
       cycles in a row with none of them entering the engine
   * - ``iso_walk_rate``
     - Slot 1 runs an inner join of 1,000 unique build keys and 1,000 probe
       beats, a quarter matching, on the top half of the banks (the top two
       on the small build), first alone and then beside the same long walks
       of slot 0. Its probe beats must enter the table at 0.8 a cycle or
       more both times, and slot 0's probes must still be walking when slot
       1's join completes
   * - ``log_hold``
     - The testbench's memory applies the port's cap of the chain log
       client and holds every write response of slot 0. Slot 0 builds a
       chain of 2,400 equal keys, and 4,000 cycles after its first beat
       slot 1 builds a chain of 400 equal keys in its own banks. Slot 1's
       join must write its log and complete, with its results checked,
       within 60,000 cycles while slot 0's responses are still held
   * - ``out_room``
     - Slot 0 runs a left outer join of 120 by 3,000 rows with distinct
       build keys, and its output room is withdrawn after its first 40
       pairs. Slot 1 then runs an inner join of 100 by 600 rows, which must
       complete within 60,000 cycles. The pairs of slot 0 that leave the
       table after the room fell must not exceed those of two input beats,
       the 12 window entries, 8 result credits a port and the output
       register, 4 pairs each (224 on the large build, 92 on the small)
   * - ``match_hold`` (chain engine)
     - The testbench's memory applies the port's cap of the match byte
       client and holds every write response of slot 0. Slot 0 runs a
       right outer join whose walks cross node 8,192 of its log, so they
       write match bytes, and slot 1 then runs an inner join of 100 walks.
       Slot 1's walks must all be taken and its engine work end within
       50,000 cycles. Slot 0's responses are then released, and both
       joins, with slot 0's outer scan, are checked against the model
   * - ``log_floors``
     - The testbench's memory keeps the port's floor of one chain log write
       a slot and its shared count, takes a write marked ``above_floor``
       only in the shared count, and refuses every such write, as a port
       whose shared part other clients fill. It holds every response of
       slot 0, and the joins of ``log_hold`` run on slots 0 and 1. Slot 0
       must hold exactly its floor write, and slot 1 must write at least
       two log bursts and complete within 60,000 cycles. The memory fails
       the test when a slot sends a second write below its floor, when a
       write above the floor is taken, and when a request changes or one
       below the floor is withdrawn before it is taken
   * - ``log_kill_held``
     - The same memory with the shared part open holds the responses of
       every slot but the last. Slot 0 builds a chain of 2,400 equal keys
       until the memory holds its slot cap of log writes (8 on the large
       build, 4 on the small), and its job is then killed. On the large
       build slot 1 then builds a chain of 800 equal keys. The last slot
       builds a chain of 400 equal keys and must complete within 60,000
       cycles, while the memory still holds slot 0's writes and slot 1
       never holds more than its floor of one. Slot 0 is cleared only once
       the memory has released and discarded its writes
   * - ``match_floors`` (chain engine)
     - The memory of ``log_floors`` for the match byte client, with slot
       0's responses held. Slot 0 runs the right outer join of
       ``match_hold``, and 2,000 cycles after its walks are taken it must
       hold exactly its floor write. Slot 1 then runs the same join, whose
       walks must all be taken, with at least two match writes, within
       50,000 cycles. Both joins and their outer scans are then checked
   * - ``match_kill_held`` (chain engine)
     - The memory of ``log_kill_held`` for the match byte client. Slot 0's
       right outer join runs until the memory holds its slot cap of match
       writes (4 on both builds), and its job is then killed. On the large
       build slot 1 runs the same join with its responses held. The last
       slot's join must take all its walks within 50,000 cycles while slot
       0's writes are still held, and slot 1 may hold no more than its
       floor of one
   * - ``room_hold`` (chain engine)
     - Slot 0 runs a full outer join whose walks follow a chain of 200
       nodes of equal keys, and its output room is withdrawn after its
       first 200 pairs and again after the first 40 pairs of its log scan.
       The testbench's output takes at most 25 pairs of a slot after its
       room fell, the node stepped in that cycle, the serializer's five
       nodes and its output pair, and then no pair of any slot until the
       room is back, as the result writer would. Each time slot 1 runs an
       inner join of 100 walks, which must end within 50,000 cycles while
       slot 0's walks or scan are still under way. Both joins and the scan
       are checked against the model
   * - ``scan_floor`` (chain engine)
     - Slot 0 walks a chain of 600 nodes with keys that match nothing
       until it holds its cap of chain engine entries (58 on the large
       build, 28 on the small). Slot 1 then runs a right outer join of 64
       nodes, and its log scan must end within 30,000 cycles while slot 0
       still holds its cap, in bursts of at most its floor of entries

These two testbenches and the top-level testbench also check at time zero
that every ``mhj_ht_share`` instance has the take sizes of the architecture, sections 8.3 and 8.4
(``LANES`` and twice ``LANES`` probes for walk places, 1, 2, 4 and 8 nodes
for chain engine entries). The memory port's testbench checks in the same
way that its arbiters, reorder buffer and write path see the floors and
caps that it sets, and the memory port modules assert from the first clock
that each of their array parameters has one value for each client. Its share
model fails a write taken into the shared part by a client without a
reserve while the shared count and the result writer's unused reserve fill
the shared part, and ``floor`` expects the partitioner to fill the write
shared part only up to that reserve.

3.7 Sizes
---------

The isolation tests use the sizes in the following table. Rows are build and
probe rows of one job.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Stream or event
     - Large build
     - Small build
   * - Other contexts streaming
     - 3
     - 1
   * - On-chip join stream
     - 2,000 and 40,000
     - 1,000 and 12,000
   * - Sort stream
     - 16,384
     - 4,000
   * - Partitioned join stream (``iso_part``)
     - 3,000 and 8,000, fan-out 16
     - 3,000 and 6,000, fan-out 16
   * - Aborted joins
     - 4,000 and 40,000
     - 1,000 and 12,000
   * - Events of context 0
     - 24 commits (``iso_commit``), 6 aborts (``iso_abort``), 8 commits
       and 3 aborts (``iso_part``)
     - Same as the large build

3.8 Chain walk beside other contexts
------------------------------------

A chain walk is not an event of the interface specification, section 19.1,
so the hold checker does not charge it, and the specification gives no
figure for the stall that one context's walks may cause on another
context's stream. ``walk_isolation`` therefore holds every other context to
a bound of its own, 500 cycles, the bound of the held writer tests (section
6). At a fixed 200-cycle latency a context that keeps its floor of read IDs
sees its next beat within one round trip, and a step from one phase of a
job to the next costs at most one more.

A context moves when a request, a data beat or a response of its own
passes the AXI4 port, or when a beat of its job passes the column reader
output, a destination queue, the hash table input or output, the result mux
or the merge tree output. A stream that works through rows it has already
read moves nothing on the port, and still moves. Host addresses belong to
the context whose region holds them. A scratch page belongs to the context
whose job wrote it last. A write that holds the walked key is the walk's
chain log, a write that holds a build key of an on-chip join is that join's
chain log, a write of four strobed bytes (a partition index entry) or of partition records whose hash
field matches their key (interface specification, section 9.1) is the
partitioned join's, and any other write is the sort's. Reads of a page are
charged to its writer. A context is measured while it has a job running,
from the job's first column read to its completion write, so the waits of a
job for a slot, banks, pages or the sort and partition units before it
starts are not counted. The walk runs from its first chain read to its
completion write. Each other context must run a job for at least 4,000
cycles of the walk, and the walk must last at least 20,000 cycles, or the
test fails. The test prints, for each other context, the move before and
after its longest gap and the number of chain log bursts of the on-chip
joins, and ``+walk_probes=N`` changes the number of walking probes.

The plusarg ``+walk_trace`` matches each AXI4 request to the client request
that the memory port took for it and counts the scratch requests charged to
another context than the one the engine issued them for. For a gap over the
bound it prints every handshake in the gap and, for the slot of the
context, the cycles in which its read requests, its beats at each shared
stage, its result writes and its slot's open bit were raised. A column read
request carries context 0 whatever its job, so the match is checked for
scratch requests only.

The partitioned join's build keys never put a fifth row in a bucket of
their partition and the on-chip join's never in a bucket of its group, so
neither writes a chain log. The walking context queues a short join behind
the walk, so that the walk's slot holds its shadow and no other context
waits there. The sizes are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Job
     - Large build
     - Small build
   * - Walk: equal build keys, probes of that key
     - 2,000 and 64 (four banks)
     - 1,024 and 64 (two banks)
   * - On-chip join stream, build and probe rows
     - 2,000 and 16,000 (four banks)
     - 1,000 and 6,000 (two banks)
   * - Partitioned join stream, fan-out 16
     - 3,000 and 8,000 (one bank)
     - 2,000 and 4,000 (one bank)
   * - Sort stream
     - 16,384 records, two passes
     - 4,000 records, two passes

The large build runs all four jobs in its four slots with nine of its 16
banks. The small build has two slots, so the three streams take turns in the
slot the walk leaves, and the walk and the job beside it hold at most four
banks.

3.9 Result path at the unit
---------------------------

Two testbenches check that the result mux and the hash table's output share
by rows (architecture, sections 3.1 and 8.5). Each runs on both builds, as
the variants ``mux`` and ``mux_small`` of the result writer suite and
``out`` and ``out_small`` of the hash table suite. A source is loaded when it
has a beat or pair waiting in every cycle of the measure. Every beat and pair
is checked to arrive exactly once, and in order for each source of the mux.
The mux testbench also places the result writer behind the mux, as in the
top level, to check the flush order of architecture section 11. The tests
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - Purpose
   * - ``mux_share``
     - Both sources loaded for 2,000 cycles in three phases: join beats of
       one pair against full record beats, full join beats against record
       beats of one record, and random counts on both. The writer must take
       a beat in every cycle while it is always ready, each source must get
       at least 0.45 of the rows, and the two row counts may not differ by
       more than one beat of each source. A fourth phase stalls a join beat
       picked alone until a record beat waits, then runs random valids and
       writer stalls for 20,000 cycles with ``a_share_range`` on
   * - ``mux_flush``
     - 300 rounds of a short stream in one slot beside a longer stream of
       the other kind in another slot, both sent back to back. Each round
       draws the pairs of its join beats as one a beat, mostly full beats, or
       random counts. The short slot is flushed 0 to 6 cycles after its last beat
       enters the mux, and the long slot likewise at its end. At every
       flush done the rows written must equal the rows sent, and once the
       slot is idle its output must hold every unit sent, in order. At
       least one round in 40 of each kind must have sent its flush while a
       beat of the slot was still in the mux
   * - ``out_share``
     - Table results of slot 0 on every port while credits allow, and chain
       pairs of slot 1 offered every cycle. With the writer ready in a
       quarter of the cycles, for table results of one and of four pairs,
       each stream must get at least 0.45 of the pairs. With the writer
       always ready, the same holds, and on the large build the chain must
       get at least 0.9 pairs a cycle, which is all it offers. The
       output must carry a beat in every cycle that it has a live result
       and the writer is ready

4 Test tiers
============

``make test`` runs the CI list. It holds every unit suite and, on each build,
the top-level tests that cover each feature, join type, key type, error, reset
and corner case once, together with the measurements of the probe, sort,
isolation and reclaim targets (``probe_rate_k8``, ``sort_rate_random``,
``iso_commit``, ``iso_diff`` and ``abort_reclaim``). ``make regress`` runs the
CI list and every test whose line in a tests list ends in ``regress``. These
are further seeds, larger sizes, soaks, rate variants and second tests of a
feature that the CI list already covers on the same build. A release passes
``make regress``.

A test that fails stays in its list and is entered in
``dv/known_failures.txt``, as is a coverage shortfall of section 5. Each
line of that file holds three fields separated by a space, a bar and a
space: the entry, the expected message and the reason. The entry is the
build variant and the test (``top_small/probe_rate_k8``), or
``coverage/line``, ``coverage/branch`` or ``coverage/<cover point>``. The
expected message is an extended regular expression (``grep -E``) that the
failing line must contain, and it holds no bar. The failing line of a test is the first line of its log
that holds ``%Fatal`` or ``%Error``, or ``wall-clock time-out`` where the
runner stopped a test that printed neither. The failing line of a coverage
shortfall is the report's message for it. A listed failure is reported as
known, and does not fail the run, only when its failing line matches. Any
other failure of a listed test is reported as a failure.

A rate or isolation test judges its target only after every end-of-test
check has passed: the scratch pool and page registers where the test checks
them, completions against ``CQ_TAIL``, ``STATUS.BUSY``, ``SLOT_STATUS``,
memory transactions outstanding and accesses outside every window. A missed
target is printed when it is measured and fails the test after those checks,
with the same message.

4.1 Tests only in make regress
------------------------------

The tests that run only in ``make regress`` are listed in the following
table, with the reason and the CI tests of the same build that cover the
same feature. A test is on both builds unless the table says otherwise.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - Only in ``make regress``
     - Reason
     - CI tests of the same feature
   * - ``random_sizes``
     - Random sizes of every join type, a soak of the on-chip join
     - ``join_types``, ``multi_key``, ``dup_keys``
   * - ``probe_rate``, ``probe_rate_k12``, ``probe_rate_k16``,
       ``probe_rate_full``
     - Rate variants: keys that fit the buckets, longer keys and a full
       outer join
     - ``probe_rate_k8`` (the probe target)
   * - ``probe_rate_k8_s1`` to ``probe_rate_k8_s4``, ``probe_rate_full_s1``
       to ``probe_rate_full_s4`` (large build)
     - The probe target on four more key sets each, with 8-byte keys and as
       a full outer join
     - ``probe_rate_k8`` (the probe target)
   * - ``probe_rate_full_floor_s1`` to ``probe_rate_full_floor_s5`` (small
       build)
     - The full outer join's floor on five more key sets, 11 s each
     - ``probe_rate_full_floor``
   * - ``sort_rate_equal``, ``sort_rate_presorted`` (large build)
     - Rate variants of the sort target
     - ``sort_rate_random``
   * - ``sort_two_pass`` (large build)
     - Three merge passes take 66,000 records on the large build
     - ``sort_sizes`` (1,025 records make 65 runs, so two passes),
       ``sort_rate_random`` (two passes of 64 groups)
   * - ``sort_skew``, ``sort_mixed``
     - Larger skewed sorts under the watchdog, and sorts beside joins
     - ``sort_sizes``, ``sort_keys``, ``commit_race_mixed``
   * - ``sort_abort``
     - A second test of an abort in a merge pass
     - ``abort_reclaim`` (abort in run generation and in a merge pass)
   * - ``chain_abort``
     - A second test of an abort during chain walks
     - ``abort_reclaim`` (abort in a chain walk of equal keys)
   * - ``chain_quota``
     - The chain page bound of equal-key joins one page short of and
       exactly at QUOTA and SCRATCH_SIZE, with long chain walks
     - ``sort_sizes`` (both refusals and the exact bound), scheduler unit
       ``quota``
   * - ``chain_dr4``, ``chain_pages``, ``chain_starve``
     - Stale scratch bytes, page reservations beyond the pool, a large job
       behind small ones
     - ``equal_keys``, ``chain_dr2``, ``chain_filter``, ``part_r34``
   * - ``chain_match_bytes`` (large build)
     - A second build of the match bits written past the on-chip bits
     - ``chain_match_bytes`` on the small build
   * - ``part_f2``, ``part_fmax``, ``part_outer_dr4``, ``part_quota``,
       ``part_mixed``, ``part_rate``
     - Other fan-outs, outer joins over stale pages, page bound, mixed
       streams and the spill rate
     - ``part_f16``, ``part_r34``, ``part_abort_spill``, ``part_slverr``,
       ``credit_kill`` (a partitioned join at the largest fan-out)
   * - ``iso_abort``, ``iso_part``, ``iso_diff_plant``, ``iso_sweep``
     - Further isolation measures, the planted hold that checks the
       differential measure, and bank sweeps at a generation wrap
     - ``iso_commit``, ``iso_diff``, hash table unit ``iso_sweep``
   * - ``iso_diff_queued_lead0``, ``iso_diff_queued_empty_lead0`` and
       the other ``regress`` lines of the queued commits with little or no
       lead (section 2)
     - Queued commits rung with little or no lead on more key sets and
       with 8-byte and 16-byte keys
     - ``iso_diff_queued_empty_lead_m10_s4``,
       ``iso_diff_queued_empty_lead0_k16``
   * - ``abort_spill``, ``reset_busy_part``
     - Abort in partition spill beside streams, reset with a partition
       read-back
     - ``part_abort_spill``, ``reset_busy``
   * - ``commit_race``
     - Doorbells at random times against commits, a second test of the
       race
     - ``commit_race_mixed``
   * - ``out_overflow_s29``, ``reset_mid_s9`` (small build)
     - Extra seeds
     - ``out_overflow``, ``reset_mid``
   * - ``hold_spill``, ``hold_sort``
     - A second test of a held scratch writer beside a join
     - ``credit_part_hold``, ``credit_sort_hold``
   * - ``kill_then_each``
     - A second test of a kill followed by a job of each kind, with rates
     - ``credit_kill``
   * - ``id_floors`` (large build)
     - A round as long as a walk of 64 probes down a chain of 2,000 keys,
       about 220,000 cycles
     - Memory port unit ``floor``, ``id_floors`` on the small build
   * - ``walk_isolation`` (large build)
     - The same walk beside three streams, about 260,000 cycles
     - ``walk_isolation`` on the small build
   * - ``kill_full_rate`` (large build)
     - Seven jobs at the sizes of the rate targets, about 560,000 cycles
     - ``credit_kill``, ``probe_rate_k8``, ``sort_rate_random``
   * - ``scan_beside_walk`` (large build)
     - A walk of 64 probes down 2,000 equal keys, about 245,000 cycles and
       82 s (23 s on the small build)
     - ``walk_beat_rate`` (a join beside a walk)
   * - ``held_match_bytes`` (large build)
     - A build of 48,000 rows, whose scan after the release makes the
       test take 74 s of CPU (``dv/run_tests.sh`` with ``FAST_BUILD=1``)
     - ``held_match_bytes`` on the small build, ``held_part_spill``
   * - ``share_long_chains_s3``, ``share_long_chains_s4``
     - Extra seeds, three rounds each
     - ``share_long_chains``
   * - ``chaos_s2``, ``chaos_s3``, ``chaos_s4``
     - Extra seeds
     - ``chaos``
   * - ``ring_fault_s11`` to ``ring_fault_s16``, ``ring_fault_cq_s11`` to
       ``ring_fault_cq_s16``, ``ring_rewrite_s11`` to ``ring_rewrite_s16``
       and ``chaos_s11`` to ``chaos_s16``
     - Extra seeds, each run held to the completion write check of section
       1 so that a completion that answers no submitted job fails it
     - ``ring_fault``, ``ring_fault_cq``, ``ring_rewrite``, ``chaos``
   * - Result writer ``random_long`` (large build)
     - A longer seed
     - ``random``
   * - Merge tree ``rate_equal``, ``rate_presorted``,
       ``rate_port_equal``, ``rate_port_presorted``, and
       ``rate_port_random`` on the small build
     - Rate variants
     - ``rate_random``, and ``rate_port_random`` on the large build

4.2 Cover points of the CI list
-------------------------------

Every cover point of section 5.3 that any test of the suite reaches is
reached by the CI list, so ``make coverage`` judges the CI list alone. The CI tests that reach
each point are given in the following table. A point counts when it is hit
on either build.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Cover point
     - CI tests that reach it
   * - ``c_join_inner`` to ``c_join_anti``, ``c_outer_scan``
     - ``join_types``
   * - ``c_join_partitioned``, ``c_partition_spill``, ``c_partition_read``
     - ``part_f16``, ``part_r34``
   * - ``c_join_fanout_max``
     - ``credit_kill`` (fan-out 256 on the large build, 64 on the small)
   * - ``c_join_four_keys``, ``c_key_uint8``, ``c_key_sint``,
       ``c_key_float32``, ``c_key_float64``
     - ``multi_key``, ``sort_keys``
   * - ``c_sort_ascending``, ``c_sort_descending``, ``c_null_sort``,
       ``c_nan_sort``, ``c_negative_zero_sort``
     - ``sort_keys``
   * - ``c_null_join``, ``c_nan_join``, ``c_negative_zero_join``
     - ``null_nan``
   * - ``c_bank_conflict``, ``c_bucket_hazard``, ``c_bucket_hazard_wait``
     - ``probe_rate_k8``, ``dup_keys``, ``equal_keys``
   * - ``c_chain_spill``, ``c_chain_walk``
     - ``bucket_full``, ``equal_keys``, ``chain_dr2``, ``chain_filter``
   * - ``c_match_bits_spill``
     - ``chain_match_bytes`` (small build)
   * - ``c_fanout_backpressure``
     - ``equal_keys``, ``out_overflow``
   * - ``c_sort_no_records``, ``c_sort_one_record``,
       ``c_sort_1025_records``
     - ``sort_sizes``
   * - ``c_merge_middle_pass``
     - ``sort_sizes``, ``sort_rate_random``, ``sort_two_pass`` (small
       build)
   * - ``c_abort_active``, ``c_abort_with_shadow``
     - ``abort``, ``abort_dr1``, ``abort_reclaim``
   * - ``c_abort_partition``
     - ``part_abort_spill``, ``credit_kill``
   * - ``c_completion_ring_full``
     - ``cq_full``, ``cpl_pending``
   * - ``c_read_slverr``, ``c_write_slverr``
     - ``slverr_col``, ``sort_slverr``, ``chain_slverr``, ``part_slverr``
   * - ``c_write_slverr_killed``
     - ``abort_reclaim``, ``part_abort_spill``
   * - ``c_reset_busy``
     - ``reset_mid``, ``reset_busy``
   * - ``c_status_ok``, ``c_status_plan_invalid``, ``c_status_window``,
       ``c_status_mem_error``, ``c_status_null_key``,
       ``c_status_out_overflow``, ``c_status_aborted``
     - ``smoke``, ``plan_invalid``, ``window_violation``, ``slverr_col``,
       ``null_key``, ``out_overflow``, ``abort``
   * - ``c_status_quota``, ``c_status_scratch_size``
     - ``sort_sizes``
   * - ``c_commit_doorbell_race``
     - ``iso_commit`` (small build). ``commit_race_mixed`` rings context 0's
       doorbells at random gaps that are not aimed at its commits, and hit
       the point in no run so far

The table is drawn from what each test drives, not from a run of this list.
The line and branch figures rest on the unit suites, which all run in CI and
reach most points of their own units, so moving second tests of a feature
out of the CI list removes few points.

5 Coverage
==========

5.1 Measurement
---------------

``COVERAGE=1 dv/run_tests.sh`` builds every testbench with Verilator's line
and cover-point coverage (``--coverage-line --coverage-user``) and writes one
data file a test beside its log. ``make coverage`` then merges the files of the
coverage list with ``verilator_coverage``, writes annotated sources to
``build/coverage/annotate`` and judges the result. The coverage list is the CI
list of section 4. The run fails when a test of the list has no data, when
its data is older than its simulator or its simulator older than any source
its build read, or when the test failed and is not a known failure.

Only points in ``rtl/`` count, so the testbench, the bus models and the cover
modules are left out. Verilator places a line point on every block and case
item and a branch point on each arm of an ``if``. A point is hit when any
instance in any test of either build reaches it. A unit is a folder of
``rtl/``, and its figures are the hit points over all points of its files.
The target is 90% of the line points and 90% of the branch points of the RTL
as a whole. Every point missed in a unit below 90% is listed in the report.

5.2 Exclusions
--------------

A point is excluded only where no legal input reaches it, for example the
default of a case that decodes every value, or a branch of a generate block
that neither build builds. ``dv/coverage/exclusions.txt`` holds every
exclusion with its file, line, point, text and reason. The report fails when
the text is no longer on that line, when the line has no such point, or when
an excluded point was reached.

5.3 Cover points
----------------

The cover points are cover properties in ``dv/coverage/mhj_top_cover.sv``,
bound into the engine, the hash table's dispatch window and the key
normalizer lanes of the top-level testbench. No RTL file holds cover logic.
Verilator's ``get_coverage()`` returns 0, so the counts are read from the
merged data file. A cover point that is not hit fails ``make coverage``
unless ``exclusions.txt`` waives it with a reason. The cover points are listed
in the following table. A job start is the first cycle of a new epoch in a
slot.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - Event
   * - ``c_join_inner``, ``c_join_left``, ``c_join_right``, ``c_join_full``,
       ``c_join_semi``, ``c_join_anti``
     - A join of each type starts
   * - ``c_join_partitioned``, ``c_join_fanout_max``
     - A partitioned join starts, and one at the build's largest fan-out
   * - ``c_join_four_keys``
     - A join with four key columns starts
   * - ``c_sort_ascending``, ``c_sort_descending``
     - A sort starts in each direction of its first key column
   * - ``c_key_uint8``, ``c_key_sint``, ``c_key_float32``, ``c_key_float64``
     - A job starts whose first key column is a 1-byte unsigned integer, a
       signed integer, a binary32 or a binary64
   * - ``c_null_join``, ``c_null_sort``, ``c_nan_join``, ``c_nan_sort``,
       ``c_negative_zero_join``, ``c_negative_zero_sort``
     - A null, a NaN or a -0.0 in the first key column enters the key
       normalizer in a join and in a sort
   * - ``c_bank_conflict``, ``c_bucket_hazard``, ``c_bucket_hazard_wait``
     - A lookup enters the dispatch window with an earlier lookup of its bank
       in flight, with an earlier writer of its bucket in flight, and with
       that writer granted in the same cycle
   * - ``c_chain_spill``, ``c_chain_walk``, ``c_match_bits_spill``
     - A chain log write, a chain read and a match-bit write are issued
   * - ``c_outer_scan``
     - A match-bit scan starts for a right or full outer join
   * - ``c_fanout_backpressure``
     - The hash table offers a result the result writer does not take
   * - ``c_partition_spill``, ``c_partition_read``
     - A partition spill write and a partition read-back are issued
   * - ``c_sort_no_records``
     - A sort job ends with status OK and zero rows
   * - ``c_sort_one_record``, ``c_sort_1025_records``
     - Run generation ends with 1 and 1,025 records
   * - ``c_merge_middle_pass``
     - A merge pass that is not the final one starts
   * - ``c_abort_active``, ``c_abort_with_shadow``, ``c_abort_partition``
     - A context is aborted while its job is active, while its slot also
       holds a shadow job, and while its slot's partitioner or partition
       reader is busy
   * - ``c_commit_doorbell_race``
     - A doorbell of a context is written within 8 cycles of a job start of
       the same context
   * - ``c_completion_ring_full``
     - A completion waits because its ring is full
   * - ``c_read_slverr``, ``c_write_slverr``, ``c_write_slverr_killed``
     - SLVERR on a read, on a write, and on a write while a slot is being
       killed
   * - ``c_reset_busy``
     - Reset asserted while a context is busy
   * - ``c_status_ok``, ``c_status_plan_invalid``, ``c_status_window``,
       ``c_status_mem_error``, ``c_status_null_key``, ``c_status_quota``,
       ``c_status_out_overflow``, ``c_status_aborted``,
       ``c_status_scratch_size``
     - A job ends with each status the engine reports

6 Bounds of the held writer tests
=================================

The tests ``hold_spill`` and ``hold_sort`` judge the join beside the held
writer against bounds of their own, because the interface specification
gives no figure for a stream's gaps. The join is measured in three phases:
its build reads, the step from its last build read to its first probe read,
and its probe reads together with its output writes. A stream that moves
sees its next beat within one 200-cycle round trip, so a gap within the
build phase or the probe phase may last at most 500 cycles.

The step is the join's own work and is judged against the same join run
alone. The sequencer sends the probe command only when the build's last
beat has left the column reader, and a stream reads up to half a column
pool (512 rows of 8 bytes) ahead of the rows the table takes. The step
therefore lasts as long as the table takes the rows still buffered at the
last build read, plus the build end, the probe command and one round trip
for the first probe read. The join alone takes 538 cycles for its step on
the small build and 592 on the large build (``make regress``, ``hold_spill``
and ``hold_sort``), so the step cannot be held to the 500 cycles of a gap
within a phase. On the large build the step is shorter beside the held
writes (434 cycles), which fits a stream that reads less far ahead while
the held slot keeps column blocks. Beside the held writes the step may be
at most 32 cycles longer than alone, the requirements' bound on a stall of
another context's stream. A join held behind the other context's writes
stops for the whole hold of 8,000 cycles.

The column reader's unit test ``rate_held`` leaves one slot with four
8-byte columns and no destination credit for 4,000 cycles, then streams one
8-byte column of 16,384 rows on another slot at a fixed 200-cycle latency.
The held slot must leave a free block in every pool, and the stream must
reach the probe target of 3.0 rows a cycle on the large build (0.95 rows
on the small build, which reads one row a cycle). A held slot that kept
every block beyond the reservations would leave the stream two blocks, about
0.3 rows a cycle.

The column reader's unit test ``rate_slot_held`` closes one slot at the hash
table, which then holds its cap of 14 table credits, and streams the same
column on another slot into the table. The stream must never lack a table
credit, and it must reach the rate of ``rate_held``, which the column pools
bound. The unit test of the hash table's input queue checks one beat a cycle
through the 14-cycle loop, alone and beside a closed slot.

The input queue's unit test ``shown_close`` closes one slot for good in the
cycle after its beat was offered and refused, as the beat arbiter refuses a
beat while its register waits at the table. The testbench's consumer takes
no beat of a closed slot, as the arbiter does. The other slots must then
finish their beats within the bound of ``closed``, and the closed slot must
deliver every beat once it opens again. Each slot is closed in turn, and the
test fails if no offered beat of the slot is refused within 20,000 cycles.

The result writer's unit tests ``held`` and ``small_held`` hold every write
response of slot 0 once it has sent one 1 KiB burst more than the writer's
cap at the memory port (20 bursts and 9 on the small build), and then run a
job of 1,500 pairs on slot 1. The testbench's port holds that cap. Slot 1's
job must be written, flushed and answered within the testbench's stall limit
of 20,000 cycles while slot 0's responses stay held, and slot 0's job must
then complete in full. The tests ``held_room`` and ``small_held_room`` drive
the writer as the result producers do. A slot's beats are offered while its
room flag is set, and after the flag falls at most 361 further result units (157 on the small build). Slot 0's responses are held while it sends 16
bursts more than its cap, so its room must fall and stay low. Slot 1's job
of 1,500 pairs must then be written within the stall limit, and slot 0's job
must complete in full once its responses are released.

The testbench's port takes the writer's requests by the rules of the
interface specification, section 14.2, with a port floor of one request a
slot and a floor count and a shared count. It fails a test when a slot holds
two requests below the floor, when a request below the floor is withdrawn or
changed while it waits, or when W stays low for more than 4 cycles with a
burst taken. In ``held_slots`` (large build) the responses of slots 0 and 1
are held while each sends 16 bursts more than the client cap, and once both
rooms have fallen slots 2 and 3 must each write two jobs of 1,500 pairs
within four times the stall limit, while the held slots take no further
unit. Because the held slots are held from their start, they keep to their
join share, and slots 2 and 3 must be seen with their room while they hold
a request in at least one cycle. In ``held_shared`` and ``small_held_shared`` the port's shared part is
left to other clients, so no request above a floor is accepted, and slot 0's
responses are held while it sends two bursts more than the port floor. A
request above the floor must be seen waiting, and slot 1's job of 1,500
pairs must be written through its floor within the stall limit.

The tests ``window`` and ``small_window`` end most jobs
with a window that stops at a 4 KiB boundary inside their output. The
testbench's port refuses every burst that passes the boundary and kills the
job, and the job's rows must equal the units written, all at the start of
its buffer.

The floor check of ``id_floors`` follows the interface specification,
section 14.2. A cycle in which the read arbiter holds a read back because
its reorder blocks are not free or another read holds or asks for the block
turn starts the count of that client's wait again, and such cycles are
printed a client apart. The plusarg ``+floor_trace``
prints each cycle of a wait below a floor that passes 8 cycles, with the
arbiter's, firewall's and issue stages, and the read arbiter's block budget
and the ready blocks of each pool, so that such a wait can be told apart.

The memory port unit test ``floor_blocks`` covers the reads that the
reorder buffer holds back. Column reads with a 3,000-cycle latency take all
but seven blocks of the stream pool, and a partition read of 1 KiB then asks
for eight. While it waits, chain engine and merge tree reads must go on
being accepted, each within 8 cycles of asking below its floor, and the
scheduler's first one-block read must be accepted within 8 cycles. The
partition read must not be accepted before its blocks are free, exactly 4
one-block column reads must pass it before it takes the block turn, the
scheduler's reads must still be accepted while it holds the turn, and it
must be accepted within 3,400 cycles of asking.

The memory port unit test ``ctrl_pool`` runs the case of a queued job's
shadow load beside another context's column reads twice from reset, once
without and once with the load. Column reads hold all but three blocks of
the stream pool, the first of them a one-block read that returns 1,500
cycles before the others, and a column read of 512 bytes then asks for four
blocks. In the second run a scheduler read and a host read of 64 bytes ask
while it waits, with a 2,000-cycle latency that keeps them outstanding past
the first read's return. Each must be accepted within 8 cycles, and the
column read must be accepted in the same cycle after reset in both runs.
Column reads of 1 KiB then hold every block of the stream pool, and as many
one-block scheduler and host reads as the control pool holds must each be
accepted without a cycle short of blocks. The data of every read is checked
as in the other tests.

7 Random multi-context test
===========================

``chaos`` opens every context of the build (16 on the large build, 4 on the
small) with a random ring size of 4 to 16 entries, a random weight and either
interrupts or polling. Each context then submits a stream of jobs of its own.
A job is an on-chip join, a partitioned join, a sort or a join with one piece
outside its window. The kind is random except for the first job of each
context, which is chosen so that every kind runs. On-chip joins take the six
join types in turn and include jobs of up to three build rows, jobs with an
empty side, larger jobs whose groups take several banks, and output
overflows. Partitioned joins use fan-outs of 2 to 16, and 64 for one in ten.
Sorts include 0, 1, 2, 16 and 17 records and jobs of more than one merge pass.
A window violation moves the plan, a key column of either side or the output
buffer to where no window reaches. A job whose plan is moved must end with 0
rows. The others are held to the reference model, which allows a part of the
output before the refused request. The sizes are listed in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Setting
     - Large build
     - Small build
   * - Jobs a context
     - 7
     - 24
   * - On-chip join, build and probe rows
     - Up to 600 each, one in ten up to 3,000 and 6,000
     - Up to 400 each, one in ten up to 1,500 and 3,000
   * - Partitioned join, build and probe rows
     - Up to 800 each
     - Up to 500 each
   * - Sort records
     - Up to 1,000, or 1,025 to 2,048 for two passes
     - Up to 250, or 257 to 512 for two passes

The host acts at random as well. A context rings its doorbell after a random
number of descriptors, waits 0 to 3,000 cycles between jobs, rewrites its
WEIGHT, and stops writing CQ_HEAD for 2,000 to 30,000 cycles so that its
completion ring fills. About one job in eleven is followed by an abort of the
context, written with or without ENABLE. Every 1,000 to 20,000 cycles the
memory model takes a new latency range, a new ready or valid rate of 30% to
100% on each channel and a new interleave rate.

7.1 Checks
----------

Every completion is checked against the oldest job of its context: cookie,
index, context, phase, status, rows and output, joins as multisets against
the reference model and sorts in lexsort order. The completion write check
of section 1 fails a completion that no job wrote or that is written twice.

Every job rung before an abort may end either as the model gives or with
ST_ABORTED. The test waits until the aborted context reads neither BUSY nor
CPL_WAIT. Its SQ_HEAD then gives the jobs that were granted, and CQ_TAIL must
equal it. The jobs that were not granted must end as the model gives once
ENABLE is set again. Within one abort the aborted jobs follow every job that
ended normally, there are at most two, and the second has 0 rows. The rows
of the first are a part of its expected output, and of a sort a prefix of
its sorted records.

At the end every scratch page is back in the pool, no context is busy and no
slot is held. Every kind, every join type, a sort of more than one pass and
an ST_ABORTED completion must have been seen.

7.2 Progress bound
------------------

A context that has a rung job pending must make progress at least once every
200,000 cycles. Progress is a read or write data beat at an address in the
context's own region, which holds its rings, descriptors, plans, columns and
outputs. Scratch beats name no context and are not counted. The count stops
while the test holds the context's completion ring or has the context
disabled after an abort. The bound is far above the longest scratch phase of
a job of the sizes above. When it expires, the test fails and prints the
context, the cycle of its last progress, what its oldest job waits for (a
grant, completion ring space, the end of a granted job, or the host to see a
written completion) and the context's ring, status and page registers.

The plusarg ``+hang_trace`` prints, every ``+hang_every`` cycles (1000) from
cycle ``+hang_from`` to ``+hang_to``, the state of every slot: its sequencer
and partition phase, its loader, the job-end controller and each term of the
slot's quiet flag, its page reservation, walk places and chain engine
entries, and the result writer's flush state. The same lines give the
partition and sort lock owners, the page and bank waits, the table input and
the read arbiter's credits, block budgets and block turn.

The CI list runs seed 1 on each build, and ``make regress`` adds seeds 2, 3
and 4. On the small build, without coverage, the four seeds run 176,000 to
411,000 cycles in 21 to 35 s each, and the longest time without progress
of any context is 24,000 to 115,000 cycles (``make regress``).
