===========================
Morehead-JSE design review
===========================

1 Review of the plan
====================

The plan was reviewed before design work against the requirements alone.
Every finding was shown with a concrete failing case, and the plan was
changed before any RTL was written. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 33 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - A slot's shadow job of another context fetched under the active job's
       tag. Its reads were checked against the wrong window, an abort of the
       active context discarded them, and completion writes issued after the
       slot was released lost their error responses
     - High
     - The shadow job gets its own epoch and window copy at grant. Requests
       carry the tag and the context, and completion writes are host
       interface traffic counted per context
     - Tests ``abort_dr1`` and ``ring_fault`` (top), ``shadow_tag`` (scheduler), ``fault_cpl`` (host interface)
   * - DR-2
     - A probe right behind the last insert read a chain node whose write was
       still outstanding, and memory answered the read first
     - High
     - Bucket lookups may follow the build at once, but chain reads wait for
       every chain log write response
     - Tests ``chain_dr2`` (top) and ``chain_order`` (hash table), ``ack_wait`` (chain engine)
   * - DR-3
     - One 32-byte write for each chained entry allowed only 0.16 writes a
       cycle, stretching a 12K-row build from about 3,100 to about 8,300
       cycles
     - Medium
     - A full bucket spills as one 128-byte node into a chain log written in
       bursts of up to 1 KiB
     - Tests ``probe_rate_k8`` (top, build time printed) and ``build_rate`` (hash table)
   * - DR-4
     - The outer scan read uncleared scratch bytes of a partly written node,
       and a partitioned full outer join scanned the first partition's chain
       pages again
     - High
     - Nodes are written whole, the scan stops at the log's write pointer,
       and the log restarts for each partition
     - Tests ``chain_dr4`` and ``part_outer_dr4`` (top), ``log_scan`` (hash table) and ``joins`` (chain engine)
   * - DR-5
     - Null and NaN keys normalized to equal keys and matched each other,
       adding pairs to inner joins and dropping unmatched rows from outer
       joins
     - High
     - Such rows are marked never-match. Build rows are not inserted, probe
       rows skip the table, and each join type emits them as unmatched
     - Tests ``null_nan`` and ``join_types`` (top), ``joins`` (hash table), ``directed`` (key normalizer)
   * - DR-6
     - A sort of one to sixteen records ran no merge pass and wrote nothing,
       and a sort of zero records had no end
     - High
     - Zero records complete at once with zero rows. Up to 64 runs go through
       the tree in one pass straight to the output
     - Test ``sort_sizes`` (top)
   * - DR-7
     - A large commit on one context emptied the page pool, so another
       context's running join failed a page allocation
     - Medium
     - The pool grows to 16,384 pages. A job reserves its page bound at
       commit, fails only against its own quota, waits holding nothing if
       the pool is short, and never fails an allocation afterwards
     - Tests ``chain_pages`` (top) and ``exhaust`` (page allocator)
   * - DR-8
     - A leaf that borrowed merge-pool blocks left the leaf with the smallest
       keys without a block, so the root stopped and the tree hung
     - High
     - Two blocks a leaf are reserved and never lent
     - Tests ``sort_skew`` (top) and ``skew`` (merge tree)
   * - DR-9
     - A reorder buffer of two side-by-side single-port macros moved one beat
       a cycle in or out, half of what filling and draining needs
     - High
     - Every RAM read and written at full rate in one cycle uses at least two
       beat-interleaved banks with a skid buffer
     - Tests ``tput``, ``tput_long`` and ``tput_arrival`` (memory port), ``rate`` and ``rate_mix`` (column reader), ``probe_rate`` and ``sort_rate_random`` (top)
   * - DR-10
     - Merge output in 256-byte writes needed about 45 writes outstanding
       against 32 IDs, capping the root near 2.5 records a cycle
     - High
     - The result writer stages bursts of up to 1 KiB, and consecutive runs
       share bursts. Partition spill keeps 256-byte bursts at about 1.25
       records a cycle
     - Tests ``throughput`` (result writer), ``sort_rate_random`` (top, writes outstanding printed) and ``part_rate`` (top, spill rate printed)
   * - DR-11
     - The dispatch window's issue loop came to about 29 gate levels, about
       3.5 ns
     - Low
     - Fixed entry places with an age matrix, matches computed at entry
       write, registered hazard bits and a registered upstream ready
     - ``make synth`` timing of the hash table at the slow corner

2 Review of later changes
=========================

A second review of the changed plan worked new cases through it. The
findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 33 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - A context with an active job and an already granted shadow job is
       aborted. Only the active job ended, so the shadow job committed later
       on the disabled context and wrote into buffers the host had already
       reused
     - High
     - An abort ends every granted job of the context, active and shadow,
       each with an aborted completion in ring order. A cancelled shadow's
       fetches drain before its tag is reused
     - Tests ``abort`` (top and scheduler)
   * - R2-2
     - The host changed a 64-bit window base with two 32-bit writes, and a
       grant between them copied a base that lay in neither window
     - High
     - The window registers are staged, and a write of the last one moves
       all four to the live window in one cycle. Grants copy only the live
       window
     - Tests ``window_change`` (top) and ``window`` (host interface)
   * - R2-3
     - A join needing all 16 banks, or 10,000 scratch pages, never started
       while smaller jobs of other contexts kept taking banks or pages as
       they freed
     - High
     - Bank and page waits are served oldest first, and no later request
       takes the resource while an older one waits. A page bound larger than
       the whole scratch region is rejected at commit
     - Tests ``oldest_first`` (job-end controller) for banks, ``oldest`` (page allocator) and ``chain_starve`` (top) for pages
   * - R2-4
     - Spills move whole buckets, so a quarter of the build rows live in
       chains. With a 16-bit filter about 10% of probes read memory, 60
       reads in flight at 3.0 probes a cycle, which with the column reads
       exceeds the 64 read IDs and holds the rate near 2.4
     - Medium
     - The filter grows to 256 bits in the spare bits of slots 1 to 3,
       written at each spill. About 6.5% of probes then read memory, about
       59 reads in flight with the column reads
     - Tests ``chain_filter`` (top) and ``filter`` (hash table)
   * - R2-5
     - Merging runs of equal or presorted keys sends all output through one
       leaf path, whose one-record cells held the root at one record a cycle
     - Medium
     - Every merge cell and leaf is four records wide, and the sort target is
       measured on equal and presorted keys as well as random ones
     - Tests ``sort_rate_equal`` and ``sort_rate_presorted`` (top), ``rate_single`` (merge network)

3 Review of the parts built later
=================================

A third review worked cases through overflow chains, scratch pages,
partitioning, sort and abort as the architecture described them before they
were built. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 33 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - The probe-target join committed with a page bound of 0, so its first
       spill drew from an empty reservation and either hung the build or took
       pages another context had reserved
     - High
     - Every join's bound includes its chain log, B / 128 + 1 pages, checked
       against the quota and the scratch size at commit
     - Tests ``chain_quota`` (top, ``make regress``) and ``quota``
       (scheduler)
   * - R3-2
     - A full outer join at the probe target wrote one match byte a chained
       match, about 37 writes outstanding against 32 IDs, and the probe rate
       fell to about 2.4
     - High
     - Only right and full outer joins record chain matches, on chip for the
       first 8,192 nodes of each slot's log and by strobed writes beyond
     - Tests ``probe_rate_full`` and ``chain_match_bytes`` (top), ``match_boundary`` (chain engine)
   * - R3-3
     - One 256-byte reorder entry a read ID capped probes with keys over
       about 10 bytes near 2.5 a cycle
     - Medium
     - The reorder buffer is allocated in 128-byte blocks, a read takes as
       many as it carries, and reads may be up to 1 KiB
     - Tests ``probe_rate_k12`` and ``probe_rate_k16`` (top), ``blocks`` (memory port)
   * - R3-4
     - A restarted chain log of the next partition overwrote the previous
       partition's burst whose response was still outstanding
     - High
     - A partition's first log write waits for every log write of the
       previous partition
     - Test ``part_r34`` (top)
   * - R3-5
     - With equal or presorted keys the idle next leaf asked for blocks only
       once it drained, stalling the root about 185 cycles a run switch
     - High
     - Block reads are issued, and shared blocks lent, in the order of each
       leaf's last buffered record, found by a pipelined tournament
     - Tests ``sort_rate_equal`` and ``sort_rate_presorted`` (top), ``equal`` and ``presorted`` (merge tree)

4 Review of the decisions for closure
=====================================

A fourth review worked cases through the decisions taken for closure. The
findings are listed below. R4-9 and R4-11 were found later, when the ring
fault case was worked through the host interface, and R4-10 when a unit
test of the memory port held reorder blocks behind long reads. R4-12 was
found when a host that writes every slot SQ_HEAD has passed was worked
through the descriptor fetch with the AR channel held, and R4-13 when a join of one
context was run beside a long walk of another. R4-14 was found when a join
was run beside a context whose output write responses were held, and R4-15
when the join of R4-13 was traced beside the build of that walk's equal keys.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 33 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R4-1
     - A context whose completion ring is full and whose host has stopped
       has two jobs end into pending entries, a third is granted because
       one entry looked free, and it must then hold its slot or drop its
       completion
     - High
     - A pending entry is reserved at the grant and freed by the
       completion write's response, a context is granted only with a free
       entry, and STATUS.BUSY stays set while an entry is held (interface
       specification, sections 5.2 and 12.1)
     - ``cq_pending``, ``cpl_pending`` and the host interface unit test
       ``pending``
   * - R4-2
     - Credits sized for the normalizer alone give about 7 beats against a
       loop of at least 10 cycles, capping probes near 2.8 a cycle
     - High
     - Each destination's credits cover the whole loop from the column
       reader's pick back to the pick (architecture, section 6), a cap of 14
       credits a slot. The partitioner and the run generator have 14 credits
       and a queue of 14 beats. The hash table's 32 credits (28 on the small
       build) are kept by slot with a floor and a shared part, and its queue
       keeps a list a slot. Beats of a killed slot reach their destination,
       are dropped and return their credits
     - ``probe_rate_k8`` and ``credit_kill``; ``kill_then_each``,
       ``kill_full_rate``, ``hold_spill`` and ``hold_sort`` in ``make
       regress``
   * - R4-3
     - The clear copied a level a cycle lets a sentinel from a level still
       clearing enter a cleared cell, and the next group loses the runs
       under that input
     - High
     - A clearing flag travels with the clear and closes every cell's
       handshakes while any level clears, and the leaf feed starts the next
       group only after the last level has cleared
     - Merge tree ``two_groups``, top ``sort_rate_random`` and
       ``sort_two_pass``
   * - R4-4
     - An abort holds another slot's pick for 30 cycles and its fence holds
       the hash window for 30 more, so each stage meets its bound and the
       stream stops for 66 cycles
     - Medium
     - The bound of 32 cycles applies to the sum of one event's holds
       along a stream's path. Each shared stage drives a hold vector a
       slot, and a checker at the top level counts the cycles in which a
       stage holds another slot's waiting work by a cause of the event
       (architecture, section 13.6). ``a_iso_hold`` fails a run past 32
     - Top ``iso_commit``, ``iso_abort``, ``iso_part``, ``abort_reclaim``,
       ``abort_spill`` and ``iso_diff`` on both builds, and ``make
       iso_plant`` (two holds of 20 cycles after a kill, in the column
       reader and the hash table)
   * - R4-5
     - A CI run of 30 minutes on 8 cores is 240 core-minutes, the whole
       two-hour CI limit on a 2-core machine before the mutant equivalence
       proofs (about 29 minutes) and the formal proofs, so one more test would
       stop every landing
     - Medium
     - CI runs a list that covers every unit suite and every feature, error,
       reset and corner case once on each build, plus the target
       measurements, and aims at 20 minutes on 8 cores and under 90 minutes
       with 2 jobs. Longer variants are marked for ``make regress`` (test
       plan, section 4). Each build variant's tests start when its own build
       ends, and unit testbenches with short tests are built without C++
       optimization. A mutant row builds one unit variant and runs the one
       test that kills it, and copies of the same variant share their
       unchanged objects through the compiler cache. A recorded equivalence
       proof is run again only when its file or row changes
     - ``.ci/run`` timed on a clean clone with 8 jobs and with 2 jobs. Not
       yet timed on the present CI list (document *Sign-off*, section 2)
   * - R4-6
     - A generation bump that wraps a bank starts a sweep of 256 cycles
       while the owner's lookups still enter the dispatch window. They fill
       its 12 places on the held bank, and another slot cannot enter for
       about 180 cycles (the 255th grant of one bank at 50-cycle latency)
     - High
     - A job's sequencer waits for its bank group to finish sweeping before
       it sends the build or the partition read commands (architecture,
       sections 8.1 and 13)
     - Hash table unit ``iso_sweep``, top-level ``iso_sweep`` (``make
       regress``)
   * - R4-7
     - One context's walk of 64 probes down a chain of 2,000 equal keys
       fills the chain engine's 64 entries, and its later walks wait in the
       hash table's walk queues. One credit covers the walk queues of every
       lane, so the table's input stays closed to every slot (118,179 of
       147,600 cycles), the key normalizer's output stalls, and the other
       contexts' column reads and merge passes stop
     - High
     - A probe holds a walk place of its slot from window entry until it is
       known not to walk or its walk enters the chain engine, and walk
       places and engine entries have a floor and a cap a slot. The table
       takes a beat only while its slot has places, and its upstream
       chooses only beats of slots the table is open to (architecture,
       sections 6 and 8.3). The table's input queue keeps a list a slot
       and withdraws an offered beat whose slot closes before the arbiter
       takes it, so a beat of a slot without places or room holds only the
       beats of its own slot
     - Hash table unit ``walk_floors`` and ``iso_walks``; input queue unit
       ``shown_close``; top ``held_two_slots``; ``id_floors`` (``make
       regress``)
   * - R4-8
     - With the sweep wait and walk limits in, ``ring_fault`` on the large
       build stopped on a completion that no job wrote (cookie 0, status
       ST_OK, rows 0, index 0), two cycles after the testbench set up the
       ring again following the completion-outside-window fault. No
       completion write had been issued. The testbench's collector had read
       CQ_TAIL of the old ring while the ring was reset, and compared it
       with its own count, already set back to 0. The same case showed two
       faults of the completion writer. A context selected for a write just
       before a fault still had its write issued with FAULT set, and
       STATUS.BUSY stayed 1 for three cycles after a failed fetch gave its
       entry back
     - Medium
     - The collectors read CQ_TAIL again when the ring was reset during the
       read. The writer withdraws a selection whose context faults before
       the write is requested from the memory port, and BUSY is taken from
       the entries alone (interface, sections 5.2 and 5.4). An assertion
       checks that every completion write comes from a filled entry that a
       grant reserved
     - ``ring_fault`` (top, both builds, and the large build with the walk
       limits), ``fault_held`` and ``pending`` (host interface)
   * - R4-9
     - The fault recovery of the interface specification lets the host set
       up a completion ring again while a completion write of the old ring
       is on its way to memory. Its response then advances CQ_TAIL of the
       new ring and raises the interrupt, so the host reads an entry that
       no job of the new ring wrote (cookie 0, status ST_OK, rows 0, index
       0)
     - High
     - A write in flight at the ring's reset is marked stale, and its
       response frees its entry and moves neither CQ_TAIL nor the interrupt
       (interface, section 5.4). ``a_stale_inflight`` checks it
     - Host interface ``ring_rewrite``; top ``ring_fault`` on both builds
   * - R4-10
     - An in-order read that passed the firewall waited at the single issue
       stage until the reorder buffer had its blocks. A column read of
       1 KiB facing seven free blocks, with partition reads of another
       context holding the rest for 3,000 cycles, held every read behind
       it, so chain engine and merge tree reads, which take no blocks, and
       the scheduler's one-block reads waited about 2,840 cycles
     - High
     - Blocks are reserved at the read arbiter against a registered budget,
       and an in-order read is eligible only while its blocks fit. A read
       short of blocks lets 4 reservations pass and then holds the block
       turn (interface, section 14.2, and architecture, section 7).
       Assertions check that the budget and the reserved blocks add up to
       the ready blocks and that the issue stage always finds them
     - Memory port ``floor_blocks`` and ``blocks`` (both builds); top
       ``id_floors`` on the small build
   * - R4-11
     - A descriptor fetch of a context checks FAULT and SQ_HEAD, then waits
       for the memory port while the host disables the context after a
       fault and rewrites RING_LOG2. The read is issued at the old ring's
       address and advances SQ_HEAD of the new ring to 1, so the new ring's
       first descriptor is never run, and the old descriptor starts a job
       whose completion lands in the new ring. A read already issued at the
       rewrite also starts a job from memory the host may have reused
     - High
     - A fetch marks itself stale when its ring is rewritten after its
       check. It still issues its read, without advancing SQ_HEAD, and ends
       with an error descriptor and no fault, so the job frees its entry and
       never runs (interface, section 5.4). ``a_desc_current_ring`` checks
       that every descriptor that starts a job lies just below SQ_HEAD
     - Host interface ``fetch_rewrite``
   * - R4-12
     - A context has a ring of one entry and the memory holds the AR
       channel. The fetch advanced SQ_HEAD when the memory port took its
       read request, so SQ_HEAD read 1 while the read still waited. The host
       wrote the next descriptor into slot 0, and the read returned it for
       index 0, so that job ran twice and the one written for index 0 never
       ran
     - High
     - SQ_HEAD advances on the last beat of the descriptor read, or when a
       read that fails raises its fault, and a read of a ring set up again
       advances nothing (interface, section 5.1). A descriptor under read
       still counts as taken for eligibility. ``a_advance_on_data`` checks
       that SQ_HEAD moves only on a last read beat
     - Host interface ``fetch_hold``, top ``sq_head_reuse``
   * - R4-13
     - Beside a walk of 100 probes down 1,500 equal keys on one context, an
       on-chip join of another took 13,303 cycles against 4,226 alone. A
       probe holds its walk place through its lookup whether it walks or
       not, and with the walking slot near its cap and two idle slots keeping
       their floors of 8, the join's slot could hold about 14 of the 64
       places, so its beats entered the table at about 0.09 a cycle
     - High
     - The walk places are as many as two caps and the floors of the other
       slots, 96 on the large build and 24 on the small build, so another
       slot keeps its cap, which carries one beat a cycle (interface,
       section 19.1, and architecture, section 8.3)
     - Hash table unit ``iso_walk_rate`` (both builds), top
       ``walk_beat_rate`` (both builds)

   * - R4-14
     - Context 0 runs a left outer join of 300 by 3,000 rows and the memory
       holds its output write responses. Once it held its slot's 9 requests
       on the small build, its further closed bursts filled the 4 segments
       of the burst buffer, the writer's shared input stopped, and the inner
       join of context 1 wrote nothing until the responses were released
     - High
     - The writer reports room a slot, set while the slot's requests,
       unqueued bursts and open burst leave enough requests for every result
       still on its way. The hash table admits a slot's beats and outer scan
       lookups, and the result multiplexer its record beats, only with room,
       so a closed burst never waits for an ID (interface, section 14.2, and
       architecture, sections 8.5 and 11). Chain walk pairs are not covered
     - Result writer ``held_room`` (both builds), top ``held_out_writes``
       (both builds)

   * - R4-15
     - Context 0 builds 1,500 equal keys on the large build while an
       on-chip join of context 1 runs. The inserts wait on each other in
       the dispatch window and left it about one every three cycles, but
       context 0 held about 5 of the 12 entries and its beats waited at the
       port for room in 1,188 cycles, so context 1's beats entered the table
       at 0.253 a cycle against 0.355 alone
     - Medium
     - A slot's lookups that wait on an older write of their bucket may
       hold at most 4 entries with the next beat, and a beat written with
       such a lookup closes its slot in that cycle while the slot is near
       the bound (interface, section 19.1, and architecture, section 8.2)
     - Hash table unit ``iso_window_rate`` (both builds), top
       ``walk_beat_rate`` (both builds)

5 Review of the per-slot shares
===============================

A fifth review worked cases through the shares that the result writer, the
chain log and the match bytes give each slot, the walk places and chain
engine entries, the advance of SQ_HEAD on the descriptor read, and the
output room and dispatch window room that a slot is given. The findings are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 33 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R5-1
     - On the large build the output write responses of slots 0 and 1 are
       held. Slot 0 reaches its cap of 22 requests and slot 1 takes the last
       2 of the writer's 24. The next burst of slot 2 is below its own cap,
       so it is queued, and it waits at the memory port for an ID that only
       the held responses free. The writer queues nothing behind it, and
       the output of slots 2 and 3 stops until the responses return
     - High
     - Each slot gets a floor of one request at the writer that no other
       slot uses, and a slot cap of the client cap less the other slots'
       floors (17 on the large build, 8 on the small build). A slot holding
       its floor queues a burst only while the writer's requests above the
       floors leave room, and such a request carries ``above_floor``. The
       output room is summed over the slots from the new caps, with a
       figure of its own for a sort. The writer offers one request at a time
       and fixes the W order only at the port's acceptance, so a request
       above a floor that waits for the port's shared part is withdrawn for
       another slot's floor request. A join slot that has held
       requests for 1,024 cycles since its last write response also
       keeps its own demand above the floors below its share of the
       join limit (3 on the large build, 2 on the small build), so
       slots held from their start leave the others room (interface,
       section 14.2, and architecture, section 11)
     - Result writer ``held_slots``, ``held_shared`` and
       ``small_held_shared``, top ``held_two_slots`` and
       ``held_half_slots`` (large build), ``held_out_writes`` (both builds)
   * - R5-2
     - On the large build a partitioned join in slot 0 has its spill
       responses held and holds the partitioner's cap of 26 writes, its
       floor and the whole shared part. Slot 1's join has its chain log
       responses held and holds 1 log write, which is the chain log's whole
       floor at the port. Slot 2's first log run is below its slot floor
       and is offered, the port refuses it for want of a shared ID, the
       burst stage waits on it, and slot 2's log regions fill and close its
       table input until slot 0's responses return. The match bytes (port
       floor 1) and the result writer (port floor 2) fail in the same way.
       With slot 0 held alone, every other join shares one log write, about
       one burst in 230 cycles, where a 12K-row build needs about seven in
       flight
     - High
     - The chain log, the match bytes and the result writer each get a port
       floor of the sum of their slot floors (4 on the large build, 2 on the
       small build). The port keeps a floor count and a shared count a
       client and records with each ID which one its request is in. A
       request marked ``above_floor`` goes only into the shared count, so
       the writes of slots above their own floors never fill the client's
       port floor, and a slot's floor write is accepted within 8 cycles
       (interface, section 14.2). Caps and shared parts are recomputed: 16
       shared write IDs on the large build and 7 on the small build, with
       the partitioner's cap at 18 and 8 and the result writer's at 20 and
       9. The chain log and the match bytes withdraw a write marked
       ``above_floor`` that the port has not taken after 8 cycles while
       another slot waits below its floor (architecture, section 8.3)
     - Memory port unit ``above_floor``, hash table unit ``log_floors`` and
       chain engine unit ``match_floors`` (both builds), top
       ``held_log_floors``
   * - R5-3
     - On the large build slot 0's join holds its chain log cap of 8 writes
       with their responses held, and its context is aborted. The job ends
       at the kill, so slot 0's count drops to 0, while the port counts the
       8 writes against the client's cap of 11 until their discarded
       responses arrive. Slot 1, whose responses are also held, may then
       take 8 by its own count. The port accepts 3, and its fourth run
       waits at the port. Slot 2's run, below its floor, waits behind it in
       the burst stage until the memory answers. The match bytes count
       their writes in the same way
     - Medium
     - A slot holds a chain log or match byte write until its response is
       taken or discarded at the port, or until the slot clear, as the
       result writer counts its requests. As built, the port shows no
       discarded response, so a killed slot's counts fall at the slot clear,
       which waits until the port holds no request of the tag
     - Hash table unit ``log_kill_held`` (both builds), chain engine unit
       ``match_kill_held`` (both builds), top ``kill_held_log``
   * - R5-4
     - On the large build slot 0 walks 64 probes down a chain of 2,000 equal
       keys and holds its cap of 58 chain engine entries, which leaves no
       shared entry. Slot 1's right outer join reaches its log scan, whose
       bursts are granted only while the slot may take eight entries,
       against its floor of 2. The scan waits until slot 0's walks end,
       about 117,000 cycles at 200-cycle latency, and slot 1 writes no
       unmatched build row in that time. The small build's floor of 4 fails
       in the same way
     - Medium
     - A scan burst reads 8, 4, 2 or 1 nodes, the most that its slot may
       take entries for, that a free aligned group of entries of that size
       allows and to which its place in the log is aligned. A slot held to
       its floor keeps 2 scan nodes in flight on the large build and 4 on
       the small build
     - ht_chain unit test ``scan_floor``, top-level test
       ``scan_beside_walk``
   * - R5-5
     - On the small build a descriptor read has two beats. The memory
       answers the first with SLVERR and the second with OKAY. The fault is
       raised with the first beat and advances SQ_HEAD, and the last beat
       advances it again, as the interface specification (section 5.1)
       reads, so the next descriptor is skipped and never runs. A read
       refused by the window check advances SQ_HEAD with no read beat,
       which ``a_advance_on_data`` does not allow
     - Medium
     - An error on any beat is kept with the read, and the fault is raised
       and SQ_HEAD advanced once, with its last beat. A read refused by the
       window check is answered with an error on every beat it names, so its
       advance also comes with its last beat and ``a_advance_on_data``
       holds (interface, sections 5.1 and 14.3). The fetch already behaved
       so, and the fix is to the specification
     - Host interface unit ``fetch_err_beat`` (both builds), top
       ``fetch_beat_fault`` and ``fetch_window_fault`` (both builds)
   * - R5-6
     - On the large build slot 0 runs an inner join of 1,000 equal build
       keys whose probes all walk, with its output write responses held.
       Its output room falls, but each walk already in the chain engine
       still emits up to 1,000 pairs. Once the slot's 22 requests are out,
       its closed bursts fill the 8 segments of the burst buffer, the
       writer's input stops, and slot 1's join writes nothing until slot
       0's responses return. The log scan of an outer join is not held by
       the room either
     - High
     - The chain engine steps no node that would emit a pair of a slot
       without room and grants that slot no log scan burst. The walk or
       scan node returns to wait on its node, as for match byte room, and
       is read again once the room is back. ``ROOM_UNITS`` adds 33 chain
       pairs, which gives 361 result units on the large build and 157 on
       the small build and raises the small build's ``ROOM_BURSTS`` to 4
     - ht_chain unit test ``room_hold``, result writer unit test
       ``held_room``, top-level test ``held_walk_pairs``
   * - R5-7
     - On the large build slot 0's build keys come in groups of twelve rows,
       four distinct keys and then eight equal ones. After each beat of
       distinct keys the slot is no longer serial, and its upstream picks
       both beats of equal keys before the flag shows the first. The slot
       then holds 7 chained entries and frees one about every three cycles,
       so slot 1 keeps 5 entries or fewer, one beat, for about 10 cycles
       of every 26, against the 8 entries that the interface specification
       (section 19.1) gives every other slot
     - Low
     - A slot is closed in the cycle its beat is written with a chained
       lookup, through an unregistered term of ``o_slot_open``, so no
       second beat follows and ``a_chained_bound`` becomes 4. On the small
       build the close applies only while the slot holds three or more
       chained entries, where a second beat could pass the bound
     - Hash table unit ``chain_bound`` (both builds)

6 Review of the reorder block pools
===================================

A differential isolation test showed a shadow load's reads taking the
reorder blocks of another context's column read. The control pool that
mends it was reviewed against the requirements and the isolation rules of
the interface specification, section 19.1, by working cases through the
plan. The fault and the findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 7 37 9 33 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - On the large build the column reads of two running joins hold 124
       of the 128 reorder blocks. Context 1's queued sort of zero records
       loads its shadow, and its descriptor read takes one block. Context
       0's next 512-byte column read finds three blocks free and waits for
       the first column reads to return, 65 cycles, inside the event's
       window
     - High
     - The descriptor, plan and chunk table reads take their blocks from a
       control pool of one block for every read the host interface and
       scheduler caps allow (16 on the large build, 8 on the small build),
       placed above the stream blocks in the same banks. The block turn
       and its count of passing reservations belong to the stream pool
       alone (interface, section 14.2, and architecture, section 7)
     - Memory port ``ctrl_pool`` and ``floor_blocks`` (both builds), top
       ``iso_diff_queued_empty_lead0_k16`` with ``+isocase_fill``,
       ``iso_diff_queued_empty_lead_m10_s4`` (both builds) and
       ``iso_diff_queued_part_empty`` (large build)
   * - R6-2
     - On the large build a merge pass of context 1 has just taken 50 of
       the 53 shared read IDs and context 0's column reader holds one
       more. Context 2's shadow load sends its plan read into the
       scheduler's floor and its two chunk table reads into the last two
       shared IDs, and context 0's next column reads wait about 100 cycles
       for the first shared return
     - High
     - None. Read IDs of its own for each slot's load would take 2 shared
       IDs from the probe and sort budgets, which need nearly all 64.
       Listed in the known issues
     - None
   * - R6-3
     - On the large build three slots load shadow jobs in consecutive
       cycles. The host read cap of 2 holds the third descriptor read until
       another context's read returns, about 215 cycles, and that
       context's queued job starts as late
     - Medium
     - The host read cap is one read a slot (4 on the large build, 2 on
       the small build), and the control pool follows the cap
     - None that makes three loads meet. Listed in the known issues
   * - R6-4
     - Each control read still takes a cycle of the read arbiter, of the R
       channel and of the reorder buffer's delivery. A stream beat ready
       in that cycle leaves a cycle later, its block returns a cycle
       later, and a column read that needed it can lose a race for blocks
       to another context's partition read and wait up to a round trip
     - Medium
     - None. The cycle is shared by every read on the one AXI port.
       Listed in the known issues, with the growth of such shifts beside
       a merge pass or a chained join
     - Top ``iso_diff_queued_sort_empty`` and
       ``iso_diff_queued_chain_empty`` (listed failures)
   * - R6-5
     - Beside a probe stream at the target, a committed join of another
       context shares the column reader and the shared read IDs for its
       whole run, and the port measure charges the other context's delay
       up to 500 cycles after the committed job's completion write
     - Medium
     - None in the plan. The charges stay in the known issues
     - Top ``iso_diff_commit`` and ``iso_diff_queued_part_l23000_s0``
       (listed failures)
   * - R6-6
     - A column read holds the block turn and a scheduler read is accepted
       into the control pool in the same cycle. The interface said that
       no other read reserves blocks during a turn
     - Low
     - The turn, its passing reservations and its round robin are stated
       for the stream pool alone (interface, section 14.2)
     - Memory port ``floor_blocks`` (both builds)
   * - R6-7
     - A descriptor names a plan at an address ending in 0xFE0. No outcome
       was given, and a read of 64 bytes there would cross 4 KiB
     - Low
     - Bits 5:0 of the plan and chunk table addresses are ignored
       (interface, section 6.1), as the scheduler's loader already did
     - None. Listed in the known issues
