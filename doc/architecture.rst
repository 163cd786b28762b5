==========================
Morehead-JSE architecture
==========================

1 Design
========

Morehead-JSE runs hash joins and sorts for up to 16 host contexts on one set
of pipelines. Jobs come from per-context submission rings and are granted
into plan slots, where they run side by side. Every beat inside the engine
carries the plan slot and plan epoch of its job. A unit looks up the plan of
the beat it holds, and it drops a beat whose job has ended, so no pipeline is
ever flushed as a whole.

The engine, the AXI4-Lite subordinate and the AXI4 manager share one clock
near 400 MHz, and one synchronous reset clears the whole block. Both builds
come from one RTL. The figures seen at the ports are given in the interface
specification, section 1. The internal sizes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 46 14 14

   * - Size
     - Large
     - Small
   * - Hash banks of 32 KiB (256 buckets of four 32-byte slots)
     - 16
     - 4
   * - Read reorder buffer, in 128-byte blocks (stream and control pools)
     - 16 KiB and 2 KiB
     - 8 KiB and 1 KiB
   * - Scratch pages of 4 KiB
     - 16,384
     - 4,096
   * - Merge tree ways
     - 64
     - 16
   * - Partition write-combining buffers of 256 B
     - 256
     - 64

The large build's dispatch window has twelve entries, its chain engine holds
up to 64 probes and its merge leaf pool has 256 blocks of 256 B.

2 Block diagram
===============

The units and their main paths are drawn below. Every unit reaches memory
only through the memory port, and the slot state of the scheduler is
broadcast to every unit.

::

        AXI4-Lite                                            o_irq
            |                                                  ^
   +--------v--------------------------------------------------+--+
   |  mhj_host_if  registers, rings, doorbells, descriptor fetch, |
   |               staged windows, completion writer, interrupts  |
   +--------+-----------------------------------------^-----------+
            | descriptors                             | completions
   +--------v---------------+  end request  +--------+-----------+
   |  mhj_sched             +-------------->|  mhj_rac           |
   |  round robin, slots,   |<--------------+  job end, abort,   |
   |  commit, sequencers    |    release    |  banks and fence   |
   +--------+---------------+               +--------------------+
            | stream commands, slot state
   +--------v-------+    +--------------+    +-----------------+
   | mhj_col_reader +--->| mhj_key_norm +--->| mhj_partitioner |
   +--------^-------+    +---+------+---+    +--------+--------+
            |                |      |                 |
            | record streams |      |                 | partition pages
            +----------------|------|-----------------+
                             |      |
                  +----------v--+  +v------------+
                  |mhj_hash_    |  | mhj_run_gen |
                  |table        |  +------+------+
                  +------+------+         |
                         |         +------v---------+
                         |         | mhj_merge_tree |
                         |         +------+---------+
                  +------v----------------v--+
                  |    mhj_result_writer     |
                  +------------+-------------+
                               |
   +---------------------------v----------------------------------+
   |  mhj_mem_port  arbitration, IDs, window check, read reorder, |
   |                write tracking, discard, scratch pages        |
   +---------------------------+----------------------------------+
                               |
                          AXI4 manager

3 Units
=======

Each unit is a directory under ``rtl/`` with its own file list. Shared types,
beat headers and memory layouts are in ``mhj_pkg``. RAMs, FIFOs and arbiters
are reached through the wrappers in ``rtl/common``. The units are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Unit
     - Module
     - Function
   * - Host interface
     - ``mhj_host_if``
     - Registers, staged windows, rings and doorbells, descriptor fetch,
       completion writes, interrupts
   * - Job scheduler
     - ``mhj_sched``
     - Weighted round robin into plan slots, shadow and active plans, epochs,
       commit checks, one job sequencer a slot
   * - Memory port
     - ``mhj_mem_port``
     - Client arbitration, ID allocation, window check, read reorder buffer,
       write tracking a job, discard, scratch page allocator
   * - Column reader
     - ``mhj_col_reader``
     - Chunk prefetch, unaligned starts, validity expansion, tuple assembly
       at LANES rows a cycle, scratch record streams
   * - Key normalizer and hash
     - ``mhj_key_norm``
     - Order-preserving transforms, key packing, four-stage hash
   * - Radix partitioner
     - ``mhj_partitioner``
     - Write-combining buffers, page fill, partition page indexes
   * - Hash build and probe
     - ``mhj_hash_table``
     - Banks, dispatch window, hazards, overflow chains, chain engine,
       match-bit scan
   * - Run generator
     - ``mhj_run_gen``
     - 16-record bitonic sorter writing sorted runs
   * - Merge tree
     - ``mhj_merge_tree``
     - Four-wide merge cells, leaf block pool, run lists, merge passes
   * - Result writer
     - ``mhj_result_writer``
     - Join fan-out, record packing, output bounds, write bursts
   * - Reconfiguration and abort controller
     - ``mhj_rac``
     - Job end, abort discard, resource return, bank owner table and fence

3.1 Unit boundaries
-------------------

No combinational path may start at a register of one unit, pass through the
logic of a second unit and end at a register of a third. A valid/ready or
request/grant loop that returns to the unit it started in is allowed, but it
must stay a few gates long. Every instance of ``mhj_top`` counts as a unit
here, the beat arbiter, the result multiplexer and the normalizer's queues
included. The check ``syn/unit_paths.sh`` lists every combinational path
from an input to an output of each unit, on both builds, and follows the
top's wiring to name the units at both ends. The timing report of a
synthesis run lists the worst setup path between two instances, so that a
new crossing shows there.

The signal groups between units are listed below with the side that
registers them. A group registered in its source unit leaves a flip-flop or
a synchronous RAM read port and enters the next unit's logic directly. The
last column names the through-paths the check finds on the group.

.. list-table::
   :header-rows: 1
   :widths: 22 26 14 38

   * - Boundary
     - Signals
     - Registered in
     - Through-path left
   * - Scheduler to every unit
     - ``o_slot_state``, ``o_slot_job``
     - Scheduler
     - Liveness of the offered beat, taken into a valid or ready in the
       normalizer's queues, the hash table and the beat arbiter. Open, see
       below.
   * - Abort controller to every unit
     - ``o_slot_clear``
     - Abort controller
     - As for the slot state, in the same units. Open.
   * - Scheduler to host interface
     - ``o_grant_valid``, ``o_grant_ctx``
     - Host interface (``o_ctx_ready``, ``o_ctx_abort``)
     - Grant from the context's ready, back to the host interface. Allowed
       loop.
   * - Abort controller to host interface
     - ``o_cpl``, ``o_cpl_valid``, ``o_cpl_ready``
     - Abort controller
     - The ready follows the entry. It is read only by an assertion in the
       abort controller.
   * - Scheduler to unit commands
     - ``o_*_cmd``, ``o_*_cmd_valid``, ``o_*_cmd_ready``
     - Scheduler, unit
     - The column reader's command ready follows the command. Allowed loop.
   * - Clients to memory port
     - ``o_rd_req*``, ``o_wr_req*``, ``o_wr_data*``
     - Client
     - The memory port's request ready follows every client's valid. Open.
   * - Memory port to clients
     - Read data, write responses, ``o_own_*``, ``o_err``
     - Memory port
     - None
   * - Clients to page allocator
     - ``o_draw_*``, ``o_next_*``
     - Client
     - The next-page ready follows both clients' valids. Open.
   * - Page allocator to clients
     - ``o_draw_page``, ``o_draw_ready``, ``o_next_resp_*``, ``o_resv_*``
     - Page allocator
     - None
   * - Column reader to key normalizer
     - Beat, ``o_beat_ready``, queue credits (``o_credit``)
     - Column reader, key normalizer, queue
     - None. The normalizer's ready is constant outside reset.
   * - Key normalizer to its queues
     - Beat
     - Key normalizer
     - None
   * - Queues to destinations
     - ``o_valid``, ``o_hdr``, ``o_lane``, ``i_ready``
     - Queue
     - The valid follows the slot state. The destination's ready follows the
       beat. Open.
   * - Queue and partition reader to hash table
     - Beat, ``o_beat_ready``, ``o_slot_open``
     - Beat arbiter (beat), hash table (``o_slot_open``)
     - The table's ready follows the beat and the slot state, and the
       arbiter's two readies follow it and both sources. Open.
   * - Hash table and merge tree to result multiplexer
     - Results and records, ``o_ht_ready``, ``o_rec_ready``
     - Hash table, merge tree, result multiplexer (readies)
     - None
   * - Result multiplexer to result writer
     - Beat, ``o_res_ready``, ``o_slot_idle``
     - Result multiplexer (beat, idle), result writer
     - None
   * - Run generator and merge tree to run writer
     - Records, ``o_rec_ready``
     - Run generator, merge tree
     - None
   * - Units to abort controller and scheduler
     - ``o_slot_idle``, ``o_done*``, ``o_err``, ``o_rows_written``
     - Unit
     - The hash table's idle follows the slot state. Open. The result
       writer's row count follows the slot job, back to the scheduler.
       Allowed loop.
   * - Host interface to every unit
     - ``o_scratch_base``, ``o_scratch_pages``, ``o_ctx_win``, ``o_pool_reset``
     - Host interface
     - None

Outputs named ``o_hold`` go to the hold checker only (section 13.6) and are
not counted.

The through-paths below break the rule and are not yet fixed. The scheduler
and the abort controller both stay registered in every case, so each entry
is a change in the receiving unit.

.. list-table::
   :header-rows: 1
   :widths: 20 34 46

   * - Unit
     - Ports
     - Change needed
   * - Memory port
     - ``i_rd_req_valid`` to ``o_rd_req_ready``, ``i_wr_req_valid`` to
       ``o_wr_req_ready``
     - The round-robin pick takes every client's live valid, and the credit
       state is already registered. A two-entry request buffer a client, with
       the pick among buffered requests and the ready from the buffer's
       registered count, keeps one request a cycle a client
   * - Page allocator
     - ``i_next_valid`` to ``o_next_ready``
     - Registered next-page ready, as for the draw port
   * - Hash table
     - ``i_slot_state``, ``i_slot_clear``, ``i_beat_hdr`` to
       ``o_beat_ready``. ``i_slot_state``, ``i_slot_clear`` to
       ``o_chain_rd_req_valid``, ``o_match_wr_req_valid`` and
       ``o_slot_idle``. ``i_slot_job`` to ``o_log_wr_req``
     - Registered live bit a slot for the ready and the idle, requests
       registered after the liveness check
   * - Beat arbiter
     - ``i_beat_ready``, ``i_slot_state``, ``i_slot_clear``,
       ``i_slot_open``, the other source's valid and header to
       ``o_norm_ready`` and ``o_read_ready``
     - Skid register a source, so that each ready depends only on the
       arbiter's own registers
   * - Key normalizer queue
     - ``i_slot_state`` to ``o_valid``
     - Liveness of the head registered when the head is loaded, with the
       kill taken one cycle later

The result multiplexer takes each source into a two-entry buffer of its own
and picks between the buffer heads. A source's ready is the registered count
of its buffer, and the beat offered to the result writer is a buffer head, so
no path passes the multiplexer. A beat spends one more cycle on the way to
the writer, and a source sending alone still moves one beat a cycle.

The two sources share the writer by rows, not by beats. A row is a join pair
or a sort record, and the row count of each beat is taken as it enters its
buffer. A balance register (``share_r``) holds the rows the hash table has
sent less the rows the merge tree has sent. When both heads are valid, the
source that has sent fewer rows is picked, and a tie goes to the source not
picked last. A beat taken while the source the balance favours has no head
clears the balance, so a source sending alone banks nothing against the
other. A stalled beat keeps its source, and the balance and the turn change
only when a beat is taken. A beat picked alone that stalls until the other
head fills is therefore still taken against the balance, and clears it. The
balance stays between -LANES and LANES x 4 rows (-4 and 16 on the large
build, -1 and 4 on the small build), the most that one beat of each source
carries, and ``a_share_range`` checks it. A join beside a sort thus gets as
many rows as the sort while both are loaded, where alternating beats gave
the sort four records for every join beat of one or two pairs.

The run writer takes its records the same way, through a two-entry buffer
with the ready from its registered count. The liveness check, the generation
match and the page checks act on the buffer head. A record whose job is
killed while it is buffered is dropped at the head, which is the drop the
writer made at its input before. Such a record holds no page, so the writer's
slot idle does not wait for it.

The run generator takes liveness from a copy of the slot state and the slot
clears registered in the generator, one cycle old, for its ready, its record
valid and its held group alike. A kill therefore reaches the generator one
cycle late. A record offered in that cycle is dropped by the run writer's own
check, and a beat taken in that cycle joins the held group, which the
generator drops in the next cycle. A new epoch's first beat arrives many
cycles after its commit, so the late copy never drops a live beat. The
generator asserts this, and its testbench opens a job a cycle before its
first beat.

The partitioner's input side uses the same late copy for its beat ready and
its drop, while the job's own kill still acts at once on the queue, the
buffers and the page writer. A beat of a job killed in the cycle it is taken
is pushed into the input queue in the edge that flushes the queue on the
kill, so it is discarded there, and its credit returns when it leaves the
normalizer's queue as before.

4 Data flow
===========

The column reader turns chunk tables into tuples of up to four key columns
at LANES rows a cycle and feeds the key normalizer. The normalizer sends each
beat to the hash table, the partitioner or the run generator, as the kind of
the beat selects. Partition pages are read back by the partition reader as
normalized beats, which enter the hash table beside the normalizer's. The
hash table, the run generator and the merge tree feed the result writer,
which writes the output buffer.

Each key column has a pool of 32 blocks of 512 B on the large build (16 on
the small build), shared by the slots. A stream reads one block at a time
into a free block of its column's pool and returns each block when its pick
passes the block's last beat, or all of them when its slot finishes or is
cleared. Every slot keeps two blocks of each pool reserved, because a group
of rows spans at most two blocks. A stream takes a block beyond its own two
only while the free blocks still cover every other slot's reservation, and
it never holds more than half a pool. A stream whose destination gives no
credit therefore stops with at most half of each pool, and a job started
beside it gets its two blocks at once and, as blocks free up, the other
half less the reservations of the remaining slots. Half a pool is what one 8-byte column needs in flight to
keep four rows a cycle at 200 cycles of memory latency, so the cap costs a
stream running alone nothing. The RAM cost of the pool size is given in
section 15.

A pool whose free blocks exceed the reservations by at most one is short.
While a pool is short, a stream beyond its own two blocks is not eligible for
a read while another slot's stream of that column is eligible beyond its own
two and holds fewer blocks. The freed block then goes to the stream that
holds the fewest, not to the one the round robin happens to reach. Without
this rule, a stream of a slow consumer that sits at half the pool and a
stream that holds few blocks took turns at every freed block, and an event
of a third context that moved the cycle in which a block freed moved the
slower stream's read by up to one block's consumption (interface
specification, section 19.1).

Column blocks land in banked pools and a group of rows that straddles two
beats is read as an even/odd beat pair, so only the output slice is held in
flops. Validity bitmaps are read from their own RAM in 32-bit chunks, and a
group of LANES rows never spans two chunks. Slot liveness is registered a bit a
slot, and an issue stage separates the pick from the bank reads, so a killed
job's group can still leave one cycle after the kill. The group goes on
through the normalizer to its destination's input queue, which drops it by its
epoch (section 6).

5 Jobs and plan slots
=====================

The descriptor fetch holds one entry for each plan slot, because a slot
loads one shadow job at a time. An entry checks its context's ring, queues its
read for the memory port and waits for the data on its own, so the reads of
different slots are in flight together and no context's read waits for the
return of another's. Each read carries its slot in the user field, and the
port returns the reads of the host client in request order with the beats of
one read together, so one data register assembles them all. A context has at
most one job being loaded, so it has at most one entry and one read.

The entries' reads leave through one request register in round-robin order.
The host read client has a cap of one read a slot (interface specification,
section 14.2), so no entry's read waits at the port for the return of
another context's read.

An entry advances SQ_HEAD on the last beat of its read, or on the error
response that faults it, and not when the memory port takes the request,
because the request can wait there and on the AR channel for any number of
cycles and the host may write every slot that SQ_HEAD has passed. While a
read is outstanding the context is eligible only if its ring holds a further
descriptor. A check that fails gives an error descriptor without a read, and
it waits one cycle when a last beat takes the descriptor output in the same
cycle.

The plan and chunk table reads of a shadow load go through the scheduler's
read client. Each slot's loader issues them without waiting for another
slot, and the responses return to it by the slot and table in the user field.
A load reads the plan and the build chunk table, and a join also the probe
chunk table, so a slot holds up to three of these reads. The scheduler client
may hold three reads for every slot (interface specification, section
14.2), so the table reads of one
slot never wait for an ID held by another slot's load.

A context runs its jobs one at a time in ring order, so its completions are
also in ring order. A plan slot holds one active job and at most one shadow
job. The scheduler grants a shadow job while the active one runs. At the
grant the shadow job gets its own epoch (the active epoch plus one) and a
copy of its context's live window and weight. Its descriptor, plan and chunk
tables are then read into the slot's shadow registers under its own tag.
When the active job has ended and the slot is released, the shadow commits
and starts. A job is named everywhere by its tag, the slot and epoch, and
every memory request also carries the context. A context whose job is active
in a slot can only be granted that slot's shadow.

The host interface keeps two pending completion entries a context, one for
each job the context can have granted. The scheduler's grant reserves one, the
job end fills it and the response to the completion write frees it. A context
is eligible only while it has a free entry, so every granted job has a place
for its completion before it starts, and a job never holds its slot or its
resources while its context's completion ring is full. The entries of a
context form a queue in grant order, which is ring order, and the completion
writer serves only its head. A job whose descriptor fetch fails gives its entry
back when the fetch ends. It is always the youngest entry of its context,
because a context has at most one job being fetched. STATUS.BUSY is taken
from the entries alone, so it falls in the cycle after a failed fetch gives
its entry back, although the job still leaves its shadow over the next
cycles.

A ring fault frees no entry by itself. A granted job whose fetch is checked
after the fault gets an error descriptor without a read and gives its entry
back, and a job already loaded runs and fills its entry. The writer selects
no entry of a faulted context, and a selection made before the fault is
withdrawn unless its write has already been requested from the memory port.
Filled entries are therefore held until the host enables the context again
and are then written in ring order to the ring as configured at that time.

A write of RING_LOG2 sets up both rings again. The completion writer marks a
write already requested as stale, so its response only frees the entry. The
descriptor fetch marks a fetch that has passed its check in the same way. It
still issues a read that is waiting for the memory port, and when the data
returns it gives an error descriptor with no fault and leaves SQ_HEAD of the
new ring at 0, so the job gives its entry back and never runs. A descriptor taken
from the old ring would be whatever the host has left at that address.

The host writes a window in four registers that are staged in the host
interface. A write of the last one moves all four to the live window in one
cycle, so a grant never copies a window that is half written. Window and
weight changes take effect from the context's next grant and never touch a
granted job or another context.

Each slot has a job sequencer that steps its job through the phases below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Job
     - Phases
   * - On-chip join
     - Bank allocation, build, probe, scan for right and full outer joins,
       drain, completion
   * - Partitioned join
     - Bank allocation, partition the build side, partition the probe side,
       then for each partition clear, build, probe and scan, then drain and
       completion
   * - Sort
     - Run generation, merge passes until one pass can write the output,
       drain, completion

AXI4 gives no read-after-write order across IDs. A phase that reads scratch
data therefore starts only after every write of the phase that produced it
has its response. The probe phase is the one exception. Bucket lookups may
follow the last insert at once, but chain reads wait until the build's chain
log writes are acknowledged.

A partitioned join holds the partition lock from its first phase until its
slot is released, so the partitioner and the partition reader serve one job
at a time and a killed job has left both before the next one starts. Each
side is read by the column reader with kind KIND_PART_BUILD or
KIND_PART_PROBE, and the normalizer sends those beats to the partitioner.
The sequencer then walks the partitions in order. For each it looks up the
record count of both sides in the partitioner and skips a partition from
which no pair can come. The lookups are issued one a cycle and run up to four
partitions ahead of this decision, so an empty partition costs two cycles.
Otherwise it clears the table for it, unless it is
the first partition read, and sends the reader one command for the build side
and one for the probe side. To clear, the sequencer waits until every chain
log write of the previous partition has its response and no log page is
being drawn, bumps the generation of the job's bank group, and returns list
0 to the job's reservation, holding the log's page draws until the list is
back. The next partition's log therefore starts on a fresh page, and its
first write follows every write of the previous one. Reader beats and
normalizer beats share the hash table input and alternate beat by beat, so
joins and sorts on the other slots keep running. Never-match build rows of
right and full outer joins are emitted by the hash table when the reader
delivers them, as for on-chip joins.

A job reserves scratch pages at commit. The sequencer computes the job's page
bound from its row counts, fan-out and type, with the formula of the
interface specification, section 13.2. A bound larger than the whole scratch
region or than the context's quota ends the job at commit. A bound larger
than the free pool makes the job wait, holding no pages. Waiting jobs are
served oldest first, and no later job takes pages while an older one waits,
so a large job cannot be starved by a stream of small ones. Pages drawn
inside a job come from its reservation and never fail. Bank groups are
allocated by the same oldest-first rule.

A sort of zero records completes at once with zero rows. A sort whose run
generation leaves no more runs than the tree has ways, one run included,
passes them through the tree once, straight to the output.

6 Beats and flow control
========================

Units pass beats with valid/ready handshakes. A beat holds up to LANES
records and a header with the slot, the epoch, the stream kind and a last
flag. A unit drops a beat whose epoch is not live in its slot.

The key normalizer has no ready from its destinations. The stream kind of a
beat selects one of three: the run generator takes KIND_SORT, the partitioner
takes KIND_PART_BUILD and KIND_PART_PROBE, and the hash table takes the rest.
Each destination receives the normalizer's beats in its own input queue, and
the column reader keeps each destination's credits by slot. The pick takes a
slot's group only while that slot may take a credit of its stream's
destination, and the slot's count rises by one at the pick. A queue returns
the credit of a beat's slot, registered, when the beat leaves it. The
normalizer therefore never waits, and its ready is constant outside reset. A
held partitioner or run generator stops only the streams of its own kind, and
the joins of other slots keep their column beats moving.

The credits of a destination are shared as the read IDs of the memory port
are (section 7). Each slot has a floor that only it uses, and the credits
that slots hold above their floors count against a shared part. A slot may
take a credit while it holds fewer than its floor, or fewer than its cap
while the shared part has room. The counts and the eligibility of every slot
are kept at the pick (``mhj_col_reader_credit``). The figures are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 18 22 10 10 12 14 14

   * - Destination
     - Input queue
     - Floor
     - Cap
     - Shared part
     - Credits, large
     - Credits, small
   * - Hash table
     - ``mhj_ht_in_queue``
     - 2
     - 14
     - 24
     - 32
     - 28
   * - Partitioner
     - ``mhj_key_norm_queue``
     - 0
     - 14
     - 14
     - 14
     - 14
   * - Run generator
     - ``mhj_key_norm_queue``
     - 0
     - 14
     - 14
     - 14
     - 14

The partitioner and the run generator serve one job at a time, so a single
count of 14 and a queue of 14 beats in arrival order are enough for them. The
hash table serves every slot, and it closes a slot whose walks have no place
left (``o_slot_open``) while it goes on taking the beats of other slots. A
slot held closed keeps at most its cap of 14 credits, 12 of them from the
shared part. The other 12 shared credits and the floors then give the other
slots a whole loop, so they can still send one beat a cycle between them.
With two or more slots held, each other slot keeps at least its floor and
moves at least two beats a loop.

The loop from the pick back to the pick is listed below. A credit taken by
a pick in cycle 0 can be taken again in cycle 14, so a cap of 14 lets one
slot send one beat a cycle to any destination.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Cycle
     - Stage
   * - 0
     - Pick, credit taken
   * - 1
     - Issue stage, bank reads
   * - 2
     - Bank data, slice cut from the pair
   * - 3
     - Output slice, lane expansion
   * - 4
     - Column reader output, normalizer input
   * - 5
     - Plan lookup
   * - 6
     - Key transform
   * - 7
     - Key packing
   * - 8 to 11
     - Four hash stages, queue write
   * - 12
     - Queue head, beat leaves
   * - 13
     - Credit return
   * - 14
     - Credit counted at the pick

A beat of a killed job still passes the column reader and the normalizer.
Its queue drops it at the head, whatever the destination's ready, and
returns its credit, so a kill loses no credit. In the queues of the
partitioner and the run generator a head that was already offered when its
job ended stays offered until the destination takes it, because their valid
is never withdrawn, and the destination drops it by its epoch. The hash
table's queue drops such a head at once. No slot holds a credit whenever
the engine is idle.

The hash table's input queue (``mhj_ht_in_queue``) keeps one list of beats a
slot, so a closed slot holds back only its own beats. The lanes of every beat
are written to two single-port RAM banks, and the header, the link to the
next beat of the same slot and the free bit of each place are kept in flops.
Each slot also keeps its first and second places with their headers, its
last place and its count in registers, so the pick reads no table. A write
goes to the bank that the read of its cycle leaves alone. Each bank has a
place for every credit, so it always has a free one and the queue needs no
skid buffer.

The queue offers one beat at a time from an output stage. Each cycle a round
robin over the slots picks the beat that the stage takes next: the first beat
of a slot, or its second while its first is in the stage and offered or
dropped. A slot is picked while it is open or its next beat is dead. The RAM
is read before the destination's ready is known, and the data is dropped if
the offered beat stays. A beat that arrives for a slot with nothing else
waiting goes to the stage in the cycle of its write, so the queue adds no
cycle to the loop. A beat in the stage is offered in each cycle in which
its slot is open and its job live. If the slot closes before the beat
arbiter takes it, whether the beat was offered in an earlier cycle or not,
the offer is withdrawn and the beat stays first in its list. In the cycle in
which a beat of another slot can be picked, the closed slot's beat leaves
the stage and the picked beat enters it in the next cycle. Until then the
beat waits in the stage and is offered again as soon as its slot opens. A
dead beat leaves the stage without being offered and returns its credit.

The withdrawal keeps a slot that is closed for a long time from holding the
stage, which all slots share. The terms of the open flag are listed below,
with what each protects and how long it can stay low.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Term
     - Protects
     - Stays low
   * - Walk places
     - A chosen beat finds places for one beat at the table's port, so the
       beat arbiter's output register never waits there for places
     - While the slot's walks wait, for example for its output room or
       match byte room
   * - Chain log room
     - Every insert the slot can still have in flight fits its log regions
       (section 8.3)
     - While the slot's chain log writes wait for their responses
   * - Output room
     - Every result the slot can still produce fits ``ROOM_UNITS``
       (section 8.5)
     - While the slot's output writes wait for their responses
   * - Chained entries
     - At most four chained entries of the slot, and eight free entries for
       the other slots (section 8.2)
     - A few cycles a chained lookup, until its older write issues

The output room and the chain log room each count two beats chosen before
the flag falls, so the arbiter could take an offered beat of such a slot.
The walk places and the chained entries allow no beat chosen after the flag
falls. Such a beat could wait at the table's port for places, where it
would hold the arbiter's output register, or pass the bound of four chained
entries. The queue therefore withdraws an offered beat whichever term falls,
and the arbiter never takes a beat of a closed slot. A beat that left the
stage for another slot's beat costs its slot one cycle for the repeated pick
and RAM read when the slot opens again.

The queue's cost is listed below, beside a queue of 14 beats in flops, as
Yosys counts it for the module alone.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Build
     - Beat lanes
     - ``mhj_ht_in_queue``
     - 14 beats in flops
   * - Large
     - 776 bits
     - 2,360 flops and 8 fakeram7_64x256 at half depth (12,448 um2)
     - 11,093 flops
   * - Small
     - 194 bits
     - 1,668 flops and 2 fakeram7_64x256 at half depth (3,112 um2)
     - 2,935 flops

The 32 places of a bank fit the 64 words of the macro at half depth. A queue
of 32 beats in flops would need about 25,300 flops on the large build.

The hash table takes the beats of every slot through one input, fed by the
beat arbiter (``mhj_ht_beat_arb``) from the key normalizer's queue and the
partition reader. A probe that enters the table must hold a walk place of its
slot (section 8.3), so the table tells its upstream which slots it can take a
beat of. The signals of the table's input are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 10 14 54

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``i_beat_valid``
     - in
     - 1
     - A beat is offered
   * - ``i_beat_hdr``, ``i_beat_lane``
     - in
     - beat
     - Header and LANES rows of the offered beat
   * - ``o_beat_ready``
     - out
     - 1
     - The table takes the offered beat in this cycle
   * - ``o_slot_open``
     - out
     - SLOTS
     - Bit s is set while slot s holds walk places for two more beats and
       chain log room, and its chained window entries allow a beat (section
       8.2). Registered except for the close in the cycle a beat is
       written with a chained lookup

The table takes a beat when its window has room and the beat's slot holds
walk places for one beat, or when the beat's epoch is no longer live, in
which case it drops the beat. Its ready therefore depends on the slot of the
offered beat. The upstream keeps to the rules below.

* It chooses a beat only of a slot whose ``o_slot_open`` bit is set, or a
  beat whose epoch is dead.
* Once it offers a beat, it keeps offering the same beat until the table
  takes it. The valid is never withdrawn.

Only the table takes places from a slot, and it takes at most one beat a
cycle, so a beat chosen in cycle t while its slot's bit is set still finds
places for one beat in cycle t + 1, even if a beat of the same slot was taken
in cycle t. An upstream that registers its choice, as the beat arbiter does,
therefore has its beat taken as soon as the window has room. A slot near
its bound of chained lookups (section 8.2) is also closed in the cycle its
beat is written with one, which only keeps a second beat of it upstream. A
slot without
places stops only its own beats. The beat arbiter applies the rule to the
beats of both its sources. The table's input queue keeps a list a slot,
chooses only among the slots whose bit is set and offers its beat only while
the beat's bit is set in the same cycle, so the beats of other slots pass a
closed slot, and the arbiter never refuses a beat of the queue for its slot.
The partition reader serves one job at a time and keeps a refused beat
offered, and the arbiter then takes the queue's beats past it.

The memory port cannot deadlock because of three rules:

* A client issues a read only against buffer space it has reserved, so read
  data never waits for a client. The reorder blocks of an in-order read are
  reserved before its ID, so a read never waits for blocks while holding the
  issue stage.
* A client requests a write burst only with all of its data buffered, so W
  beats wait for a client at most the few cycles of its buffer's read.
* Each client has a floor and a cap on outstanding reads and writes, and the
  floors of a direction are reserved out of its IDs, so no client can hold
  every ID and none waits on another for its floor.

The SRAM macros have one port. A RAM that must take a write and give a read
in the same cycle at full rate (the reorder buffer, the column buffers, the
leaf pool, the result writer's burst buffer) is built from at least two
beat-interleaved banks with a small skid buffer for the cycles when both land
on one bank. The hash table's input queue picks the bank of each write
instead.

7 Memory port
=============

Clients send read and write requests with the job tag, the context, a
scratch flag and the ``above_floor`` bit. The port arbitrates round robin,
checks the window, allocates an AXI ID and issues the request. Clients split
their requests at 4 KiB boundaries.

Each arbiter (one for reads, one for writes) keeps two counts a client, its
requests held in the floor and those held in the shared part, and a total of
the shared counts. Three room flags a client are registered from the next
counts: room in the floor, room in the shared part, and room for a request
with ``above_floor`` at 0, which is either of the two. An accepted request
is therefore already counted when the next cycle's flags are formed. The
request's bit, masked to the clients that give their slots floors, selects
between the last two flags, so the rule adds one multiplexer in front of the
round robin. A take goes into the floor when the request's bit is 0 and the
floor has room, and otherwise into the shared part. The arbiter's stage
carries that choice to the issue stage in the request's ``above_floor``
field, and the reorder buffer and the write response path keep it with the
ID. The credit return of a request then names the count it leaves, so a
floor is never refilled by a return from the shared part, nor the shared
part by a return from a floor. The floors, caps and shared parts are in the
interface specification, section 14.2.

A credit returns only after its ID is freed, and a request takes its ID after
its credit, so the IDs held never exceed the credits held, which the floors
and the shared part keep within the IDs. The ID pool therefore never runs
dry, and a request that reaches the issue stage finds an ID. Without floors
the chain engine and the merge tree could between them hold nearly every read
ID for a whole final merge pass or chain walk, and starve every other
context's column reads. The floors of the result writer, the chain log and
the match bytes are the sums of their slot floors. Because each of them
marks the requests of slots that already hold their own floor, a slot below
its floor always finds room in its client's floor, whatever the other slots
and clients hold.

The write arbiter also keeps a reserve of the shared part for the result
writer. Each client's shared room flag is formed against the shared part
less the reserve that the other clients do not hold, which the arbiter
derives from their next shared counts, so the flag of the reserving client
sees the whole shared part and every other flag sees it less the unused
reserve. The partitioner and the run writer can each hold the shared part
for a memory round trip, and without the reserve a join slot's second output
write would wait for one of their returns, or not, depending on the cycle its
burst closes. The reserve's size is in the interface specification, section
14.2.

The port sees one request of each client at a time and keeps no queue of a
client's requests, so the order in which the writes of a client's slots
reach it is the client's own choice. An accepted write takes its ID at the
issue stage without waiting, and its response frees that ID alone, so no
write in the port waits for the response of another write. A client that
serves several slots divides its cap among them (section 8.3 for the chain
log).

Every outstanding transaction has its own 6-bit ID, so memory may answer in
any order. Reads are up to 1 KiB. Read data of an ordered client lands in a
reorder buffer of 16 KiB in two beat-interleaved banks, allocated in 128-byte
blocks from a free list, so a read takes as many blocks as it carries. The
descriptor, plan and chunk table reads of the host interface and the
scheduler take their blocks from a control pool of their own, one block for
each read their caps allow (16 on the large build, 8 on the small build),
which sits in the same banks above the stream pool and costs no macro,
because the block area fills only half of each bank. An
ordered client receives its data in request order. The chain engine and the
merge tree receive their data in arrival order, each beat with its request's
user field and beat index, and need no reorder blocks because they reserved
their own buffer space. A write response decrements its job's
outstanding-write count.

Reorder blocks are reserved at the read arbiter, so the issue stage never
waits for them and a read short of blocks holds no read behind it. Each pool
has its own free list, which keeps up to eight free blocks ready for the
issue stage and refills them at one a cycle, and a freed block goes back to
the list of its pool by its number. The arbiter keeps a registered budget
for each pool, the ready blocks less those reserved by reads between the
arbiter and the issue stage. A take
lowers the budget by its read's blocks, a refill raises it by one, and a read
refused by the window check gives its reservation back. An in-order read is
eligible only if its blocks, computed from its own length in the cycle it is
offered, fit the budget. The check is a 4-bit compare against a register in
front of the round robin, so it adds no cycle to a floor's wait. Reads that
reach the issue stage therefore always find their blocks ready.

A read short of blocks could starve behind a stream of smaller reads that
fit, so each in-order client counts the block reservations of other clients
of its own pool that pass its waiting read. A control read never asks for
the turn and is never held by it, because its pool has a block for every
read its client may hold. At 4 the read asks for the block turn, a second
round robin over the asking clients grants the turn, and while it is held
the arbiter accepts no other read that needs blocks of the stream pool. The
turn ends when its
read is taken, or when its client's credit count stops it taking an ID,
because blocks saved for a read that waits on a credit would stop every other
in-order client for up to a memory round trip. Arrival-order reads are never
held by the turn. The bound
this gives is in the interface specification, section 14.2.

The window check runs before issue against the window copy of the request's
tag. A host address must lie inside the host window and outside the scratch
region. A scratch address must lie in a page whose owner entry names the
issuing tag. A request that fails is not issued, and its job ends. The
outcome of every write check is reported to the write client, registered,
with the request's user field (``o_wr_check_valid``, ``o_wr_check_pass``,
``o_wr_check_user``), in the order the client's requests were taken. A
refused write is still drained from its client and answered with an error
response, but that response is discarded once the kill has reached the slot,
so only the check report tells the client reliably which bursts were
written.

A response to a job that has ended is discarded, and its ID is freed only
then, so an ID is never reused while a response to it can still arrive. An
error response ends its job, unless the job has already ended, in which case
it is discarded with the rest. Completion writes belong to the host
interface. They carry the context and its live window, their responses are
counted per context, and no slot discard touches them.

The scratch page allocator (``mhj_page_alloc``) serves 4 KiB pages of the
scratch region. Free pages form a linked list in an on-chip next-pointer RAM,
with a high-water mark for pages never yet used, so reset needs no sweep. A
job holds its pages in up to three lists drawn from its reservation, linked
through the same RAM in draw order. A reader that crosses a page end asks the
allocator for the next page of the list, one RAM read a page. At job end the
job-end controller returns every list to the free list in one splice each,
together with the unused part of the reservation. A sort returns one list in
the middle of the job, after the merge pass that consumed it. A separate owner
RAM (``mhj_page_alloc_owner``) names the tag that drew each page, and the
firewall reads it for every scratch request. Owner entries are written at draw
and not cleared at release, which no sweep would allow in constant time.

The uses of the three lists are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Job
     - List
     - Contents
   * - Join
     - 0
     - Chain log, 32 nodes of 128 B a page
   * - Sort
     - 0 and 1
     - Runs of even and of odd generations, 16-byte records in run order
   * - Sort
     - 2
     - Run lists of every generation, 16-byte entries, each generation from
       a fresh page

8 Hash table
============

8.1 Banks and slots
-------------------

A bank holds 256 buckets in four 256x256 macros, one for each slot position,
so a bucket read returns all four slots and an insert writes one macro. A
slot holds the 16-byte normalized key, the row id, the match bit and an 8-bit
generation, which leaves 87 spare bits. The spare bits of slot 0 hold the
bucket header with the chain head and the filter index (hash bits 19:12) of
each of the four rows in the bucket. The spare bits of slots 1 to 3 hold a
256-bit chain filter, indexed by hash bits 19:12. A bank is cleared by
bumping its generation, and it is swept once after reset and again when the
generation wraps. The header and the filter count only while slot 0 is live,
and the first insert into an empty bucket writes all four slots, so a bumped
bucket's old chain is dropped without a sweep.

A join gets an aligned group of 1, 2, 4, 8 or 16 banks, sized from its build
rows. The bank owner table gives each bank to at most one slot. A bank
returns to the free pool only after the fence shows that no access of its old
owner remains in the bank pipeline.

A bump that takes a bank from the last generation back to the first starts
its sweep of 256 cycles, at a group grant or at a partition restart. The
owning job's sequencer therefore sends its build command, or the partition's
read commands, only once every bank of its group reports swept. Its lookups
then never wait in the dispatch window on a sweep, where they would take the
places that the lookups of other slots need (section 13). The job-end
controller reports a group swept from the cycle after its last bump shows in
the banks' ready flags, so a sequencer never starts on a group whose sweep is
still to begin.

8.2 Dispatch window
-------------------

LANES lookups a cycle enter a dispatch window of twelve entries, accepted only
when a registered count shows LANES free entries. Each cycle the window
issues at most one access a bank and at most LANES in all, oldest first. A
lookup that loses its bank stays and tries again. Entries keep fixed places
with an age matrix, and their bank and same-bucket matches are computed when
they are written, so the issue loop holds only the per-bank pick and the
grant count.

An insert reads its bucket, picks a slot in the next cycle and writes it two
cycles after the read. A probe of an outer join writes its match bits the
same way. The hazard rules are listed below.

* A lookup waits while an older write of its bucket (an insert, or a probe
  of an outer join) is still in the window.
* When that write issues, the wait turns into an in-flight wait that ends
  with the registered broadcast of the slot write, so the lookup reads its
  bucket three cycles after the write issued at the earliest.
* A lookup written into the window in the cycle an older write of its bucket
  issues starts with that in-flight wait (rule HT-2).
* No bucket read is issued to a bank in the cycle that bank takes a slot
  write (rule HT-1). A two-bit shift register a bank marks those cycles.

These rules cover build-build, build-probe and probe-probe hazards on one
bucket, so the probe phase can start right behind the build on the same
banks.

A lookup written with a wait on an older write of its bucket is marked
chained. A run of equal build keys chains every insert, and the bucket then
takes one insert about every three cycles, so more than one beat of such a
slot in the window only takes room from the lookups of other slots. Each
slot's chained entries are therefore counted the way the room is, with the
new entries of the cycle added and its granted entries taken as leaving,
and the table is open to a slot (``o_slot_open``) only while that count
leaves room for a beat within four entries. A winner beyond the cycle's
LANES grants stays in the window, so it still counts. On the large build a
slot with a chained entry is closed until it has none. The count and its
flag are registered, so the issue pick gains no logic.

The upstream picks its next beat in the cycle the port takes the last one,
before the flag can show that beat, so a second beat could follow. A second
registered flag (``chain_near_r``) is set while the count is within two
beats of the bound, that is while it exceeds four less 2 x LANES (always on
the large build, and from three chained entries on the small build). While
it is set, the table closes the slot in the cycle its beat is written with a
chained lookup, from the window's unregistered count of the cycle's new
chained entries. While it is clear, the beat chosen in that cycle still fits
within the bound, and the flag counts the written beat one cycle later.
A beat chosen in cycle t is therefore written on top of at most 4 - LANES
chained entries, and a slot never holds more than four
(``a_chained_bound``). Its beats never wait at the port for these rules,
because the port's ready does not check them. Other slots keep at least
eight entries, two beats on the large build, which a stream of one beat a
cycle needs when its lookups issue in the cycle after they enter. The close
puts the window's same-bucket compare of the new lookups on the path to
``o_slot_open``.

A probe of a right or full outer join is a writer because it may set a
match bit, so a probe whose bucket holds an older probe in the window is
chained. With uniform keys few probes are, and on the small build such a
probe closes its slot only while the slot already holds three chained
entries.

8.3 Overflow chains
-------------------

An insert into a full bucket spills it. The four slots become one 128-byte
chain node whose next pointer is the old chain head. The node is appended to
the job's chain log, the new row takes slot 0, the header points at the node,
and the filter gains the bits of the four keys that moved, read from the
filter indexes in slot 0, so no key is hashed again. The spill writes all
four macros, with slots 1 to 3 emptied but keeping the filter. An insert into
slots 1 to 3 also rewrites slot 0 to record its filter index. Chain nodes are
therefore always full, an insert never reads memory, and the log leaves the
table as write-combined bursts of up to 1 KiB into the job's chain pages.
The log writer (``mhj_ht_log``) draws a job's first chain page at its first
build beat and keeps one page drawn ahead, within the job's bound of B / 128
+ 1 pages. A spill waits only while no page is in hand. The node pointer is
assigned in the bank's decision cycle from population counts of that cycle's
spills, and the node enters the log buffer one register stage later, where
its log index is added. The log's last partial burst is flushed when the
build ends, and the log starts again for each partition.

The log buffer has LANES banks of 256 nodes, and each slot owns a region of
256 / SLOTS rows in every bank (64 on the large build, 128 on the small
build). The spills of one cycle take consecutive banks from a rotating bank
pointer, so no two share a bank, and each takes the next row of its slot's
region in its bank. A queue for each slot, in flops, records the bank of
each of its nodes in log order. A slot's inserts are granted only while each
of its regions has room for the spills of six cycles, one a cycle. The table
is open to a slot's beats (``o_slot_open``) only while each region also has
room for every insert the slot can still have in flight when it closes: a
full window, two beats chosen before the close, and six cycles of flag lag
and pipeline (36 inserts on the large build, 18 on the small build). A slot
whose log writes wait therefore keeps its beats upstream, and its inserts
never fill the window while they wait for log room. Because the spills of
other slots can place every spill of one slot in the same bank, the room is
counted for each bank and not for the region as a whole. A slot building
alone fills its banks evenly and holds up to 88 nodes on the large build
before it closes.

The burst stage (``mhj_ht_log_burst``) drains each slot's queue in runs of
up to eight nodes of one aligned segment of the log, so a run is one write
that never crosses a page. A run is closed when it reaches the end of its
segment, when its slot's build has ended, or when its slot's queue is half
full. While a node of a run is sent, the run's next node is read from the
buffer, so a run leaves at one beat a cycle. Each time the stage is free it picks, round robin, a slot whose head
run is closed and which may take another write, or a slot whose job has
ended, whose nodes it drops at one a cycle. It counts each slot's writes in
flight and gives each slot a floor of one write and a cap of the client's
cap less the other slots' floors (interface specification, section 14.2).
A slot whose writes wait for their responses therefore keeps its runs in its
own queue, and the runs of other slots pass it.

Each slot keeps a floor bit and a count of its writes above the floor, in
an instance of ``mhj_ht_write_share`` that the match bytes use as well. A
run's ``above_floor`` bit is the slot's floor bit as it stands in the cycle
before the request is raised, and the bit is also placed in the top bit of
the request's user field, which returns with the response and says which
count to lower. The port discards a killed job's responses without showing
them, so the bit and the count of a killed slot fall only at the slot clear.
The job-end controller clears a slot only when the slot is quiet, which
includes the port's count of the tag's requests, and the burst stage keeps
the slot busy while it holds a request of the slot. No write of the slot is
therefore held at the port when its counts restart. Only a live slot's
writes keep the slot busy, because a killed slot's writes are already
covered by the port's count of the tag.

A run above its slot's floor can wait at the port for a shared ID while the
port's shared part is full, which another client can hold for a memory round
trip. The stage withdraws such a request when the port has not taken it
after 8 cycles and another slot has a closed run and no floor write, and the
round robin then reaches the other slot. The withdrawn run's nodes stay at
the head of its queue, and its head does not step until a run is sent. A
request sent below the floor stays until the port takes it. The port's
arbiter must accept the withdrawal of a request marked above the floor that
it has not taken.

The normalizer marks a row never-match when a key column is null or NaN. A
never-match build row is not inserted, and right and full outer joins emit it
at once. A never-match probe row skips the table and is emitted as unmatched
by left outer, full outer and anti joins.

A probe compares all four slots at once. If the bucket has a chain and the
filter bit of the probe's hash is set, the probe moves to the chain engine,
which follows chains from memory with up to 64 probes in flight (32 on the
small build). Chain reads wait until the build's log writes are
acknowledged. Right and full outer joins record chain matches. The first
8,192 nodes of each slot's log keep their match bits on chip, and a match in
a later node sets the node's match bytes with one strobed write. The match
byte writes wait in a queue of two for each slot and leave one at a time,
picked round robin over the slots that may take another write, under a
floor and a slot cap for each slot as for the chain log's writes. They are
counted, marked and withdrawn in the same way as the chain log's runs, and a
withdrawn write stays at the head of its slot's queue. A node whose match bytes
find its slot's queue full is not stepped. Its walk returns to wait on the
same node, emits nothing, and is read again once the queue has room, one
such walk of a slot at a time. The node pipeline therefore never waits for
match byte room, and a slot whose match writes wait for their responses
holds only its own walks. A node that would emit a pair of a slot without
output room (section 8.5) is not stepped either, whether it belongs to a
walk or to a log scan. It returns to wait in the same way, and every such
node of the slot is read again as soon as the room is back. A scan node
read again is read alone, not with its burst. Semi joins
stop at the first match, and anti joins decide after the whole chain. The
scan of section 8.4 reads the log through the same engine.

A probe holds a walk place of its slot from the cycle it enters the dispatch
window until its bank result shows that it does not walk, or until its walk
enters the chain engine. A dead probe gives its place back when it leaves the
window or its result leaves the bank. Inserts, scan lookups and never-match
rows hold no place. Walks wait in a walk store with one entry for every
place, so a walk always finds an entry and the window never issues against a
credit. The store is not kept in order. Each cycle it offers the chain engine
one waiting walk whose slot the engine accepts, round robin over the entries,
because the walks of one probe stream are independent and their results form
a multiset. The offer is registered, and the engine takes it only while its
slot is still accepted.

Walk places and chain engine entries are shared among the slots in the way
the memory port shares its IDs (section 7). Each slot has a floor that no
other slot uses and a cap on all it holds, and the shared part is what the
floors leave. A slot may take a place or an entry while it holds fewer than
its floor, or fewer than its cap while the shared part has room. The table
takes a beat of slot s only while s may take LANES more places, and it sets
``o_slot_open[s]`` while s may take twice as many (section 6). The chain
engine takes a walk only while its slot may take one more entry. A log scan
burst counts its nodes against its slot. Its size is the largest of 8, 4, 2
and 1 nodes that the slot may take, that a free aligned group of entries
allows and to which the burst's place in the log is aligned. A slot held to
its floor therefore keeps 2 scan nodes in flight on the large build and 4 on
the small build. Each processed node frees its entry at once, so such a scan
mostly reads one node a burst, as soon as an entry is free. The floors and caps are listed below.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16

   * - Limit
     - Large
     - Small
   * - Walk places, one walk store entry each
     - 96
     - 24
   * - Walk place floor of each slot
     - 8
     - 4
   * - Walk place cap of each slot
     - 40
     - 12
   * - Chain engine entries
     - 64
     - 32
   * - Chain engine entry floor of each slot
     - 2
     - 4
   * - Chain engine entry cap of each slot
     - 58
     - 28

Places and entries are each counted by an instance of ``mhj_ht_share``,
which gives a registered flag for each size of take its decisions ask about
(one and two beats of probes for places, bursts of one to eight nodes for
entries). The sizes double from the first, which each instance sets as a
parameter, so no instance takes a list of sizes.
Registers hold the count of each slot and the part of it above the slot's
floor. They are updated from the takes and returns of each cycle, so a count
held is never formed over the walk store or the engine entries. Only the
entries that a kill frees in one cycle are counted, from registers, and the
one entry that a node update may free is added after that count, because it
comes late through the update's liveness check. The shared count is summed
from the slots' parts when the flags are formed, because a register of its
own would add that sum to the path of the returns. At most one slot takes in
a cycle: a beat's probes take places, and a walk or a scan burst takes
entries. The flags a decision reads are registered. They are formed from the
count registers with the cycle's take added, so a take is counted before the
next cycle's decision. Because the take is known late in the cycle, the
margins of every slot are formed from the registers alone, and the take only
selects between the margin for a take by the slot itself and the margin for
a take by another slot, less the part of that take above the taking slot's
floor. The returns of a cycle show in the flags one cycle later than the
take would, which keeps them off the path to the flags. A place or an entry
is therefore free for a decision two cycles after it is given back.

A slot whose walks hold all the engine entries it may take keeps its further
walks in the store. Once those hold its places, its lookups no longer enter
the window, and its beats wait upstream. The other slots keep at least their
floors of both, so their lookups still enter the window and their walks
still enter the engine. A slot alone reaches its caps, which cover the
probe target's walks (section 14). A floor of places covers two beats on the
large build and four on the small build, so a slot held to its floor still
keeps more than one beat in flight.

A probe holds its place from window entry to its bank result even when it
does not walk, so a slot's lookups in flight need places as well as its
walks. At one probe beat a cycle a slot holds at most 24 places on the large
build and 11 on the small build (hash table unit test ``iso_walk_rate``),
within its cap. There are as many places as two caps and the floors of the
other slots (96 = 2 x 40 + 2 x 8 on the large build, 24 = 2 x 12 on the
small build), so a slot whose walks hold its cap leaves every other slot
room for its cap, and another slot's lookups keep one beat a cycle. A
check at elaboration in ``mhj_ht_walks`` enforces the count. Chain engine
entries are taken only by walks as they enter the engine, so lookups in
flight hold none, and the floors and caps of the entries need no such room.
The walk store keeps its free entries as a ring of indexes that wraps at
the count of places, which is not a power of two. It keeps each walk's key
apart from the rest of the walk, so that no array of flops passes 4,096 bits
at the small build's sizes.

8.4 Outer scan
--------------

Right and full outer joins scan every owned bucket and, at the same time,
the chain log from its start to its write pointer. Every node in the log was
written whole, so the scan never meets stale bytes. The scan starts after
every match-bit write of the probe phase has retired.

The log scan reads the log in bursts of 1, 2, 4 or 8 nodes, up to 1 KiB,
each aligned to its size within a page, so no burst crosses a page. The
last burst of the log can hold fewer nodes than its size. A burst takes one
read ID and an aligned group of engine entries of its size, one entry for
each of its nodes, and its beats go to the entry of their node. Walks take
the lowest free entry and the scan takes the highest free group, so walks
reach the scan's groups last. The size is chosen at the grant (section
8.3), so a scan with entries to spare reads eight nodes a burst. A group
counts against the scan until the last of its scan nodes has been
processed. The scan's entries lie in at most five aligned groups of eight
on the large build. On the small build they lie in at most three groups
while no other slot has a walk in the engine or on offer at its input, and
in at most two otherwise. The scan then takes no further group until it
holds fewer than two, so the third group drains with its burst. The scan
therefore holds at most 40 engine entries (24 on the small build) and one
read ID for each burst, within the chain engine's read cap and the slot's
entry cap. A node read holds its entry for about 270 cycles at 200 cycles
of latency, so 16 entries scan a node every 16 cycles and 24 a node every
11 cycles. Another slot whose walks start while the scan holds three groups
has its floor of four entries and four of the shared part until the third
group drains, at most one burst read later.

Each bank keeps a mark for every group of two buckets, 128 marks a bank in
flops (2,048 on the large build and 512 on the small build). An insert sets
the mark of its bucket's group, whether its job is still live or not, and
the generation bump that clears the bank clears its marks, at the group
grant and at each partition restart. The bucket scan reads only the marked
groups of its banks. It takes the group numbers in order and, within a
group, its two bucket indexes in order. At each index it reads the bucket in
every bank of the job whose group is marked, LANES banks a take in bank
order, so no take reads one bank twice and its lookups can all issue in the
cycle after they enter. A take with fewer marked banks than LANES leaves its
other lanes empty. For each group number the scan therefore takes the write
port 2 x ceil(n / LANES) times, where n is the number of the job's banks
with that group marked, which is never more than twice the number of build
rows. A full table of 16 banks needs 1,024 takes, a full table of one bank
256, and a join of 10 build rows on one bank at most 20. The marks are
registers, so the search for the next marked group is a priority pick over
128 bits and never reads the banks.

The bucket scan takes every other cycle of the window's write port while
input beats wait, so a busy stream cannot starve it. Each slot keeps a flag that the first build beat inserting a row
sets and that the slot clear and each partition restart clear, together with
the table. A scan of a slot whose flag is clear finishes its bucket part as
it starts and never uses the write port, because none of the slot's buckets
can hold a row of the job. Its log scan still runs and finds no node. An
outer join with an empty build side, or with only never-match build rows,
therefore leaves the other slots' lookups undisturbed.

8.5 Result output
-----------------

Each port has a result queue of eight results, filled from its banks and
from the never-match path, and a credit a result is taken when a lookup
issues. The output register forms one beat a cycle. Its lead is the lowest
live queue head, or the chain engine's oldest pair, and every queue head of
the lead's tag and kind joins the beat. Dead heads leave at once.

The chain engine sends its results one pair at a time into a queue of eight
pairs. A beat takes the run of up to four pairs of one tag and kind at the
front of that queue and packs them into the lowest lane that the table heads
leave empty, whether the chain leads the beat or its pairs have the lead's
tag and kind.

Table matches and chain matches share the output by rows. A balance register
(``share_r``) holds the pairs the queues have sent less the pairs the chain
has sent. The chain leads when it has sent fewer pairs, or on a tie when the
table led the last beat. A beat whose lead is not the source the balance
favours, because that source had nothing live, clears the balance. The
balance is kept between -4 and LANES x 4 pairs (-4 and 16 on the large
build, -4 and 4 on the small build). A beat that carries pairs of both
streams, which are then of one slot, could pass these limits, so the sum is
clamped to them, and ``a_share_range`` checks the range.

While the table leads, the chain's pairs wait in their queue, so a chain
beat carries up to four pairs. A walk of one slot beside a table join of
another therefore takes about as many pairs a cycle as the join, where
alternate beats of one chain pair each took half the output beats.

The output is not held by slot. Instead a slot is admitted at the table's
input only while the result writer reports room for it (section 11), joined
into ``o_slot_open`` with the walk places and chain log room, and the outer
scan issues a slot's lookups only while it has room. Once the room is
withdrawn the slot can still have two input beats on their way, the 12
entries of the dispatch window and, for each port, the 8 lookups its result
credits allow, and each of these produces at most one result of four pairs.
The writer's ``ROOM_UNITS`` covers them together with the output register,
so no result of a slot without room ever waits in a shared queue head or in
the output register. The chain engine is held at its node step instead. A
node that would emit a pair of a slot without room is not stepped, and no
log scan burst is granted to that slot (section 8.3). Once the room is
withdrawn, the slot can still have 33 chain pairs past the step: the node
stepped in the cycle the room falls, the four nodes queued at the serializer
and its current node, four pairs each, the serializer's output pair and the
eight pairs of the chain queue above. ``ROOM_UNITS`` covers them as well
(``ROOM_PAIRS`` in ``mhj_ht_chain_pkg``).

9 Partitioning
==============

The fan-out (2 to 256, a power of two) selects the top hash bits, which are
disjoint from the bank, bucket and filter bits. The partitioner writes
32-byte records (normalized key, row id, hash, flags) into a write-combining
buffer of 256 B a partition. A full buffer is written as one 256-byte burst
into the partition's current page. The build and probe sides are partitioned
one after the other through the same buffers. Each partition keeps an index
of its pages in scratch, so the reader can fetch a partition's pages ahead
without following a pointer a page. The partitioner serves one job at a
time.

Rows enter at LANES a cycle. A fill table in flops holds a 3-bit count and a
closed bit for each partition and gives every row its place in its
partition's buffer. Rows of one partition in a beat take consecutive places
in lane order. The buffers are held in eight bank RAMs of one record a
partition, and bank b holds place (b - p) mod 8 of partition p. The rows of
one partition in a beat therefore never share a bank, and the eight records
of a buffer are read out in one cycle. A bank takes one write a cycle. A
second row aimed at the same bank waits in that bank's one-entry skid, and
the placed rows wait while a bank can take neither.

A buffer that reaches its eighth record is closed, and later rows of its
partition wait in the input beat until it has been read out, so every
partition keeps its rows in arrival order. Closed buffers queue in a 16-entry
queue. A page sequencer takes one at a time. It reads the partition's state
word, draws a record page on list 1 when the burst starts a page and an index
page on list 2 when the partition has none or its index page is full, queues
the index writes and the burst, and writes the state word back. Without a
draw this takes three cycles a buffer, less than the four write beats of a
burst. A queued burst is read out of the banks once no row of its buffer
waits in a skid, into one of two staging segments in flops, and leaves on the
write client WR_PART as one write of 256 B. After the side's last beat has
been placed, a sweep over the fan-out closes every partly filled buffer, which
leaves as a shorter burst. Each index entry is written by itself as one beat
with four byte strobes when its record page is drawn. A full index page gets
its link entry when the next index page is drawn. The side is done when every
burst and index write has its response.

The state word of a partition is kept for each side in one RAM, so both
sides can be looked up until the job's slot is cleared. A lookup has
priority over the page sequencer and is answered two cycles later. A bit a
side and partition in flops marks the words written since the side started,
so no sweep of the RAM is needed. The fields of the word are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 10 66

   * - Field
     - Bits
     - Contents
   * - bursts
     - 29
     - Full bursts written, so the records are 8 × bursts + tail
   * - tail
     - 3
     - Records of the side's last, partly filled burst
   * - page
     - 14
     - Record page being filled
   * - first_index
     - 14
     - First index page, returned by the lookup
   * - index_page
     - 14
     - Index page being filled
   * - index_count
     - 10
     - Entries used in that index page

A kill or a slot clear of the job empties the input queue, the fill table,
the closed queue and the placed rows at once. A write request already raised
is completed with its data. Staged bursts not yet requested are dropped, and
a draw in progress is held until the allocator answers. The memory port
discards the responses of a dead job, so the count of outstanding writes
starts again. The unit reports the slot idle once it holds no request, data
or draw of the job.

Spill is limited by the write channel, one beat a cycle, which carries two
records a cycle on the large build and one on the small build. With its write
cap of 18 and 200 cycles of latency the memory port allows about 0.7 records
a cycle. Rows aimed at a closed buffer stop the input until its read-out, which
costs most at small fan-outs, where every partition closes every few cycles.

A partition is read back by the partition reader (``mhj_part_reader``),
which sits beside the column reader on its own read client, RD_PART. It
reads the partition's index pages one beat at a time and its record pages in
index order, in reads of up to 1 KiB that never cross a page. The data
returns in request order into a buffer of 256 beats in four interleaved
banks, and a read is issued only against buffer space reserved for it. The
records leave as beats with lanes filled from lane 0, which enter the hash
table beside the normalizer's beats, and the partition's last beat carries
the last flag. An empty partition gives one beat with no valid lane. Memory
delivers one beat a cycle, so a read-back streams two rows a cycle on the
large build and one on the small build, and a buffered backlog drains at
four rows a cycle. After a read error the reader drops the rest of the
command's beats and goes idle, and the memory port ends the job.

10 Sort
=======

The normalizer builds 16-byte records from the 12-byte sort key and the
4-byte row id. Ordering whole records makes the sort stable. A plan whose key
does not fit 12 bytes for a sort or 16 for a join is rejected at commit.

The sort path (run generator, run writer and merge tree) serves one job at a
time. A sort job takes the sort path when it reaches run generation and keeps
it until the job is released, so a killed sort has left every sort unit
before the next one starts. Joins on the other slots run meanwhile.

The job sequencer drives a sort through generations. Generation 0 is written
by the run generator, which sorts groups of 16 records with a bitonic network
and passes each group to the run writer as a run of 16 records. The run
writer packs the records of a generation contiguously into pages of the
generation's list, in bursts of up to 1 KiB, and appends one 16-byte entry a
run (start page, byte offset in that page, record count) to the run list.
When every write of the generation has its response, the sequencer starts a
merge pass over it. The merge tree reads the run list and merges its runs in
groups of up to 64, each group into one run of the next generation. A pass
whose input has 64 runs or fewer is the last, and its records go through the
result writer to the output buffer. After each pass the input generation's
list returns to the job's reservation. A sort of zero rows reserves nothing
and completes at once.

The leaf feed reads a leaf's beats from the pool ahead of the cell tree and
commits the leaf's position, block list and block frees only when the tree
takes a beat. A beat that waits because its leaf has stopped draining is
dropped and read again later, so it never blocks the leaf that streams.

Inside the merge tree a record carries a sentinel bit above its key. A leaf
pads its run with sentinels to whole beats and sends sentinels after it, so
every beat in the cell tree is full, and the root's first sentinel marks the
end of the group.

Every merge cell and every leaf is four records wide. A cell holds at most
24 records: a two-entry queue a lane on each input, one output beat and its
skid. In a step the cell compares lane i of input A with lane 3 - i of input
B and keeps the smaller of each pair, which leaves the four smallest records
as a rotated bitonic sequence. Both half-cleaner steps of a bitonic merger
sort them in the same cycle, and the result is written to the output beat.
The step waits only on the registered skid flag, so the ready of the cell
above reaches the skid alone. An input is ready when every lane queue of it
has a free entry or frees one by the step of the same cycle. A beat moves up
one level every two cycles, so the first beat of a group reaches the root 12
cycles after it enters a leaf on the large build and 8 on the small build.
One leaf path can carry four records a cycle on its own. This matters for
equal keys, where ties broken by row id empty the runs one after another, and
for presorted keys, which do the same.

Leaves are fed from a 64 KiB pool of 256 blocks of 256 B. Two blocks a leaf
are reserved and never lent, so every leaf with data left can refill. The
other 128 blocks are shared, and a leaf that drains fast may borrow them. A
leaf asks for its next block whenever it holds fewer blocks, buffered or in
flight, than its reservation plus its share.

The feed chooses one leaf a cycle among the leaves whose cell input has
room. Room is set when every lane queue of that input has a free entry and
comes from flops only. A cell's ready is not used for the choice, because it
follows the cell's compares of the same cycle. The choice reads registered
state alone. It updates the leaf's read-ahead position and beats in flight
as it is made, and it registers the claim with the leaf's two front blocks.
The pool is read from that register in the next cycle. The next choice can
take the same leaf, because the leaf's read-ahead state already counts the
claim, and the claim register counts as one of the feed's six buffer places,
as the read data register does. The blocks of a claim stay in the leaf's list
until its records are committed, which is after the read, so a read never
reaches a block that its leaf has given back. The read data goes straight to
its leaf cell when the cell is ready and no buffered beat leaves in that
cycle, and joins the buffer otherwise. A leaf's older beat is never passed,
because a ready leaf's buffered beat would leave first.

The stages of a leaf beat and of a block read are listed below, counted
from the choice or the pick. The pool read and the request register are the
added stages.

.. list-table::
   :header-rows: 1
   :widths: 28 14 58

   * - Stage
     - Cycle
     - Registered at its end
   * - Leaf choice
     - 0
     - Claim and its two blocks, read-ahead position, beats in flight
   * - Pool read
     - 1
     - Pool RAM output (read data)
   * - Offer of the read data
     - 2
     - Commit of a taken beat, or a buffer place
   * - Offer of a buffered beat
     - 3 or later
     - Commit of the taken beat
   * - Block pick
     - 0
     - Pick register, leaf's pick bit, block event to the feed
   * - Leaf fetch state update
     - 1
     - Run position, page and blocks held of the picked leaf
   * - Request register
     - 1 or later
     - Loaded when empty, cleared by the port's grant

The bypass keeps the loop from a choice to the leaf cell at two cycles, as
it was when the pool was read in the choice cycle. A leaf that streams
therefore holds at most three beats between choice and cell, and its
read-ahead spans at most 12 records beyond its committed position, which the
two front blocks hold. The pool's fill queue holds six memory beats, and the
feed pauses its choices while the queue holds three or more, one fewer than
when the pool was read in the choice cycle, because a claim made before the
pause still reads the RAM a cycle later and can hold a write back.

The fetch unit picks one block read at a time into its pick register. The
pick reads flops only, and the picked leaf's fetch state follows a cycle
later from that leaf's own bit of the registered pick, so the pick reaches
the 64 leaves through 64 flops rather than one net. The leaf is not picked
again in that cycle, and a lend picked in the previous cycle counts against
the shared blocks. The pick moves into the tree's request register, which run
list reads share, once that register is empty. A request is loaded only into
an empty register, so the port's grant, which follows the other clients'
requests of the same cycle, clears the valid flop and drives nothing else.
The next pick can be made in the cycle its predecessor moves on, so a read
can still be offered every other cycle. A block read of 256 B is four beats
on the large build, so that rate leaves the merge tree twice the read rate it
needs. The block's event reaches the feed a cycle after the pick, and the
request leaves a cycle after that at the earliest, one cycle later than when
the pick loaded the request register. A memory port credit is held from the
port's accept, so the added cycle holds no credit, and the read cap of
interface specification, section 14.2, is unchanged. The data comes back
later still.

The tree registers its slot liveness a bit a slot, so it sees a kill one
cycle after the slot state shows it. A read picked or moved in the kill
cycle can still be offered, and its data is discarded by the memory port as
for any read of a killed job.

When the root has passed every record of a group, the tree clears the
network from the root down, one level a cycle. Each cell registers the clear
of the cell above it, so every clear register drives one cell and its two
children. A cell closes its ports in its clear cycle, and a clearing flag
keeps a cleared cell's ports closed until the leaf level has cleared, so no
sentinel of the old group enters a cleared cell. The feed starts the next
group only after the leaf level has cleared, which is 7 cycles after the
clear leaves the tree's control on the large build and 5 on the small build.

11 Result writer
================

The result writer has one packer a slot. Join pairs are 8 bytes and sort
records 16 bytes. The packers fill beats, set strobes on partial beats and
stage bursts of up to 1 KiB in a banked burst buffer, never across a 4 KiB
boundary. Consecutive runs are contiguous and share bursts. Every write is
checked against the output buffer size, and a write past it ends the job
with an output overflow and the rows that fit.

A slot's flush, flush done and idle report never pass a beat of that slot
still between the result producers and the packer. The hash table and the
merge tree report a stream done once its last beat has left them, and the
sequencer flushes the slot a few cycles later. That beat can still wait in a
source buffer of the result multiplexer while beats of the other source go
first, so the multiplexer counts the beats of each slot in its two buffers
(``held_r``, at most four) and reports the slot idle when the count is zero.
The packer counts the slot's beats in its input queue and split register
(``queued_r``) and checks its piece register. A beat leaves the
multiplexer's count in the edge in which it enters the packer's, so every
beat is counted in one of them in every cycle. The packer takes a flush only
when the multiplexer's idle flag is set and neither its count nor its piece
register holds a beat of the slot, so the flush closes the burst after the
slot's last beat. The idle flag is a register, and no ready waits on it. The
multiplexer's idle is joined to the writer's for the job end (section 12).
An output overflow closes the slot's burst at once, because its later beats
are dropped.

Closed bursts wait in one list a slot, kept as a queue of segment numbers,
and the descriptor of each burst is held by its segment. The heads of dead
jobs are dropped at once. The writer keeps the floor flag and the count above
the floor of each slot in a write share module of the same kind as the chain
log's (``u_share``), fed by the port's acceptance and by the response, whose
user field carries the ``above_floor`` bit beside the slot and epoch. A list
head may be sent as a floor request while its slot's flag is clear, and
above the floor while the share allows it (interface specification, section
14.2). A round robin over the slots picks among the heads that may be sent
as floor requests, or among those that may be sent above the floor when
there is none, and the pick is loaded into a request register
(``offer_r``) that drives the port. The offered slot takes no part in the
pick until its request is accepted or withdrawn. The head stays in its list
until the port accepts the request, and only then is it popped and its
burst queued in the read-ahead queue (``u_sent``) and the check queue, so
the W order is the order of acceptance. A floor request stays on the port
until it is accepted. A request above the floor is replaced in any cycle in
which the pick holds a floor request of another slot, and it is dropped when
its job dies or its own slot's floor flag clears, so a request that waits
for the port's shared part never stands ahead of another request. The
register is loaded only while the read-ahead and check queues have room,
which no other push can take while the request waits, and it is not loaded
in the cycle of an acceptance, so the share's counts are up to date for
every pick. One request can therefore leave every other cycle.

The read-ahead reads an accepted burst's beats from the buffer into the
four-beat W queue and stays ahead of the W pulls up to the burst's last
beat. A burst's first beat is presented on W three cycles after its request
is accepted, ahead of the port's first data pull, which comes about seven
cycles after the request (``a_w_soon``). A burst accepted while the one before it
streams is read on at once, so W carries a beat every cycle from one burst
to the next.

The writer's input is shared by every slot, so a beat that waited in it for
a segment held by a slot's unsent bursts would stop all slots. The writer
therefore reports a room flag a slot (``o_slot_room``), registered, that the
hash table and the result multiplexer use to admit that slot's results. The
above-floor demand of a slot (``above_demand``) is its count above the floor
plus its closed bursts in the list plus its open burst, less one while its
floor flag is clear and it has a burst, because that burst will take the
floor. The room of a live join slot is set while the sum of these demands
over the slots is at most the writer's requests above the floors less
``ROOM_BURSTS`` (11 on the large build and 3 on the small build), and that
of a sort slot while it is at most that share less ``SORT_ROOM_BURSTS`` (13
and 4). The room of a slot is also set while it holds no request and no
closed burst, or while its job is not live.

A join slot also counts the cycles in which it has held requests since its
last write response (``quiet_r``). The count stops at ``ANSWER_WINDOW``
(1,024), and the slot clear sets it there. While the count is at the window,
the slot's room is further limited to an above-floor demand below
``JOIN_SHARE``, the join limit divided by the slot count and rounded up (3
on the large build, 2 on the small build). A join whose output responses are
held from its start thus parks only its share and the bursts that follow its
falling room, and the other slots keep room within the sum. A full outer
join near the probe rate needs more writes in flight than the share (in the
top-level test ``probe_rate_full`` of the large build, run by
``make regress``, the memory held 4.1 of its writes on average and 9 at the
peak),
so its first response lifts the limit and the sum alone applies while
responses keep returning. The count stands still while the slot holds no
request, so a slow join that sends a burst now and then keeps the lifted
limit. The share only ever withdraws room, so every argument below for the
sum still holds. A sort slot has no share, because only one sort runs at a
time.

``ROOM_BURSTS`` (5 on the large build, 4 on the small build) follows from
``ROOM_UNITS``, the result units of a join slot that can still reach the
buffer once its room is withdrawn, the chain engine's pairs past its node
step included. Those units fill at most ``ROOM_BEATS`` beats (47 and 41),
which touch one 1 KiB window more than they fill, and one burst more covers
the register's cycle. A sort slot's records meet the room at the
multiplexer, so only two beats in its record buffer, two in the packer's
input queue, the split register and the packer's three beats follow a
falling room, 104 units on the large build and 32 on the small build, and
``SORT_ROOM_BURSTS`` follows from them in the same way. A sort at 3.5
records a cycle keeps about 12 output writes in flight, which the join's
figure of 11 above the floor would not leave it. A slot's above-floor demand
can thus grow by its own figure after its room falls, which the sum leaves
free. A held slot reaches at most the writer's whole above-floor share, so
each burst it closes is accepted once the other slots' requests return, and
its segments are only its open burst and bursts on their way out. While the
sum is above the limit, a slot that holds nothing takes results until its
first burst closes, and those results, at most ``ROOM_BURSTS`` bursts, leave
through its floor one request at a time.

The results past the gates of several join slots share the dispatch window,
the result credits and the stages to the writer, so together they fill few
more bursts than one slot's ``ROOM_UNITS``, about one more for each further
slot for the windows they touch. Two held slots whose rooms fall together
can thus leave about two bursts in the buffer beyond the requests above the
floors, and those wait there, beside the held slots' open bursts, until the
responses return. On the large build the remaining segments still give each
other slot its open burst.

The record path waits at the multiplexer's input: a record beat enters its
buffer only while its slot has room. The merge tree serves one sort at a
time at its root, so this holds back only that sort. The hash table's path
is admitted further upstream (section 8.5), and the multiplexer takes its
beats without looking at the room, because they are already covered by it.

A request's records are added to its slot's rows when the memory port
reports the window check's result for it (``i_wr_check_valid``), not when the
port takes the request, because a refused burst is taken and drained like
any other. The port reports the checks of one client in its request order,
so the writer keeps the slot and record count of each request taken in a
four-entry queue and offers no request while the queue is full. A refusal
stops the slot's count until the slot clear, and a slot stays busy while one
of its requests waits for its check, so the rows are final when the slot is
quiet.

12 Job end and abort
====================

A job ends explicitly. After its last phase the sequencer flushes the
result writer and then waits until the slot is quiet: the memory port holds
nothing of the job's tag, neither a request nor an error event still to be
sent, and every unit reports the slot idle. Each unit raises its job errors
before it reports idle, so the sequencer has seen the job's last error when
the slot turns quiet, and it takes the status and the rows then. An abort or
error instead raises a discard for the slot's epoch at once. Units drop the
slot's beats and stop issuing for it, issued bursts finish and their
responses are discarded. Result bursts whose requests the writer had queued
are still written, so a killed job also waits for quiet before its rows are
taken.

The reconfiguration and abort controller then takes the end request, never
waiting for the completion ring. It frees the job's banks behind the fence,
clears the slot's state in every unit and asks the page allocator to splice
the job's page lists back. The slot is released once the pages are back, one
slot a cycle, and only then is the completion handed to the host interface,
into the pending entry its context reserved at the grant (section 5). Every
step after the quiet slot takes a fixed number of cycles, so all resources
are free within 512 cycles of the job's last AXI response, and no step stalls
another slot's beats. The top level asserts that every pool (pages, reorder
blocks, AXI IDs, credits, walk places, chain engine entries, leaf blocks and
burst segments) is full whenever the engine is idle.

Quiet is exact, so the fence is passed in the cycle after the end request is
taken. Every unit counts a beat of the slot in its idle flag from the cycle it
takes the beat until the next unit has taken it. Two stages between units
belong to neither of them: the beat arbiter in front of the hash table, which
merges normalizer and partition reader beats, and the result multiplexer.
Each reports its own idle flag, which is joined to that of the unit it feeds
(the hash table and the result writer).

A host abort clears the context's enable bit and ends every granted job of
the context, active and shadow. The active job is discarded as above. The
shadow job is cancelled. Its outstanding fetches drain, so its tag is not
reused while a response can still arrive, and when the slot is released it
commits and ends at once without running. Both completions are written in
ring order with the aborted status.

13 Isolation
============

An event of one slot may hold a shared stage for a few cycles, and a stream
of another slot that needs the stage in those cycles loses them. Every such
hold is listed in this section with its bound. The limit of 32 cycles in the
interface specification, section 19.1, applies to the sum of the holds of one
event along the path of any other slot's stream, with the transit between
stages included. Waits for a resource before a job starts are not holds
(section 13.4).

13.1 Events
-----------

The events of a slot s are listed below. An event starts and ends as the
table gives, and every hold that the slot's stages raise in that time belongs
to it. An abort of a context with an active and a shadow job is one job end
event, which covers both releases.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Event
     - Starts
     - Ends
   * - Job end
     - End request or kill of the active job of s
     - First column command, or end, of the next job committed in s. The
       fence, slot clear, page release, completion write, commit checks,
       reservation and bank grant fall inside it
   * - Shadow load
     - Grant of a job into the shadow of s
     - Last response to its descriptor, plan and chunk table reads
   * - Partition restart
     - Clear of the table between two partitions of s
     - Read commands of the next partition
   * - Merge pass end
     - List return after a merge pass of s
     - The allocator's done pulse for the list
   * - Window or weight change
     - Register write of a context that has a job in s
     - Same cycle. It holds no stage

13.2 Holds
----------

The holds found in the RTL are listed below, with their bounds once the
changes of section 13.5 are made. A hold counts only in cycles in which work
of another slot waits on the stage because of the cause. The bound is the
longest such run for one cause of one event, in cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 18 9 9 42

   * - Stage
     - Cause
     - Bit
     - Bound
     - Why
   * - Column command port (``mhj_sched`` command arbiter, ``mhj_col_reader``
       intake)
     - Column command of s
     - cmd
     - 4
     - The intake takes a command every two cycles. A command of a killed job
       already in the port waits two more cycles, until the slot's streams
       are reset and its unit reports idle
   * - Column reader issue stage (``mhj_col_reader_assembler``)
     - Kill of s
     - kill
     - 1
     - The group picked in the kill cycle leaves the issue stage in the next
       cycle and is dropped downstream
   * - Key normalizer output (``mhj_key_norm``, destination select in
       ``mhj_top``)
     - Beat of s waiting for its destination
     - none
     - 0
     - With destination credits (section 6) the output has no ready, so no
       beat waits there and the stage drives no hold vector
   * - Hash table input queue (``mhj_ht_in_queue``)
     - Beat of s while the table has closed s
     - none
     - 0
     - The beat waits in the list of s, and the beats of other slots leave
       past it. A beat of s offered before s closed is withdrawn to the
       list. The credits s holds come out of its floor and the shared part,
       which leaves the other slots a whole loop
   * - Dispatch window room (``mhj_ht_window``)
     - Kill of s
     - kill
     - 2
     - Dead entries leave at once, but the registered liveness and room
       count still include them for two cycles
   * - Dispatch window room
     - Sweep of a bank of s
     - sweep
     - 0
     - The owner sends no lookup before its banks are swept (section 8.1)
   * - Page allocator list sequencer (``mhj_page_alloc``)
     - Page release of s
     - pages
     - 5
     - Pick, three list splices and the finish. Draws wait for the whole
       operation and next-page lookups for the three splices
   * - Page allocator list sequencer
     - List return of s (partition restart, merge pass end)
     - list
     - 3
     - Pick, one splice and the finish
   * - Result writer output stage (``mhj_result_writer_pack``)
     - Flush of s at its job end
     - flush
     - 1
     - A flush takes the output stage for one cycle ahead of waiting pieces
   * - Memory port read arbiter and delivery (``mhj_mem_port``)
     - Shadow load of s
     - load
     - 8
     - Descriptor, plan and two chunk table reads of 64 bytes, one
       arbitration turn a request and one delivery pick a beat. The small
       build's 256-bit beats make it 12
   * - Memory port write arbiter and W channel
     - Completion write of a job of s
     - cpl
     - 2
     - One request and one beat

The stages below were read and hold nothing of another slot:

* The grant, the fence and the release order serve job ends and grants only,
  and never a beat.
* The beat arbiter in front of the hash table alternates beat by beat, and
  its output register holds only a beat chosen while its slot was open,
  which finds walk places at the table (section 6). The
  result mux and the hash table's output share by rows (sections 3.1 and
  8.5), so while both of their sources are loaded neither sends more rows
  than the other by more than one beat's worth.
* The banks of a group are touched only by their owner, and a generation bump
  or a slot clear changes nothing of another slot.
* A killed walk frees its chain engine entry at once, or when its read
  returns, which is never later than a live walk would.
* Dead chain log nodes leave their slot's queue in the log buffer at one a
  cycle, faster than they would drain. A restart waits in the sequencer for the slot's own log to
  be acknowledged and holds only the slot's own page draws.
* Match bits, fill tables and partition state words of a slot are cleared in
  flops in one cycle.
* A read short of reorder blocks waits at the read arbiter, not at the issue
  stage, so it holds no read that needs no blocks, and smaller in-order reads
  pass it until it takes the block turn (section 7).
* Dead results, dead burst requests and dead reorder buffer deliveries leave
  their queues one a cycle, no slower than live ones, and a discarded
  response takes the same R or B beat that a live one would.
* Window copies and weights are flops written at the grant, so a window or
  weight write holds no stage.
* A column block pool keeps two blocks of each column for every slot and
  gives no slot more than half of it (section 4). A slot whose destination
  gives no credit stops only its own streams, and another slot's stream
  keeps at least its two blocks whatever the held slot has fetched. A short
  pool serves the stream that holds the fewest blocks first, so a freed
  block does not go to a stream by the phase of the round robin.
* The partitioner, partition reader, run generator, run writer and merge tree
  serve only the job that holds their lock. The cycles they lose to the page
  allocator are the allocator's holds.

13.3 Paths
----------

A hold upstream reaches the end of a path as a gap of its own length one
transit later, and the holds of one event add, so their sum bounds the gap
that the event leaves in another slot's stream. The worst event is the job
end of an abort with a shadow job: a dead command (4), the kill at the issue
stage (1) and in the window (2), two page releases (10) and two completion
writes (4). A normal end with the next commit gives at most 10 (flush,
release, completion write and the new command), and a shadow load 8 on the
large build and 12 on the small. The sums of the worst event along each
stream's path are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 40 14 28

   * - Stream
     - Holds on the path
     - Sum
     - RTL as built
   * - On-chip join
     - cmd, kill (issue, window), sweep, pages, list (own chain log draws,
       and draws of a slot whose inserts fill the window), flush, cpl
     - 21
     - Unbounded (dest)
   * - Partitioned join, sides
     - cmd, kill (issue), pages and list (partitioner draws), cpl
     - 19
     - Unbounded (dest)
   * - Partitioned join, read-back
     - kill (window), sweep, pages and list (chain log draws), flush, cpl
     - 16
     - 16
   * - Sort, run generation
     - cmd, kill (issue), pages and list (run writer draws), cpl
     - 19
     - Unbounded (dest)
   * - Sort, merge pass
     - pages and list (next-page lookups, three cycles a release), flush,
       cpl
     - 10
     - 10
   * - Chain walk
     - kill (window), cpl
     - 6
     - Unbounded (dest), through the window once the walks in flight have
       ended

13.4 Waits before a job starts
------------------------------

A job can wait at admission behind the jobs of other slots. Page
reservations and bank groups are served oldest first (interface
specification, section 13.3), the sort path and the partition units serve
one job at a time, and on the large build a third and fourth shadow load in
flight at once wait for one of the host client's two read IDs (section 5). These waits
delay the first beat of a job and never a beat of a running stream, and their
length is set by the jobs ahead, not by a count of cycles, so they are not
holds and the checker does not count them. A job end never waits for a
completion ring, because the job's pending completion entry was reserved at
its grant (section 5).

The read and write IDs are shared by the traffic of every job, which is not a
hold either. The floors of section 7 bound the wait of a client below its
floor to 8 cycles.

Walk places and chain engine entries are shared in the same way, and a walk
is not an event. The floors of section 8.3 keep places and entries for every
slot, so the long walks of one slot stop only its own lookups, and the count
of places leaves another slot its cap, so its lookups keep one beat a cycle. A log scan
burst reads only as many nodes as its slot may take entries and the free
entries allow. Beside another slot's long walks an outer join's log scan
therefore goes on with its floor of entries, 2 nodes in flight on the large
build and 4 on the small build.

13.5 Faults of the RTL as built
-------------------------------

The cases below exceed the bound of 32 cycles or a stage's bound in section
13.2, or share a stage unevenly between the streams of two slots. Each is
fixed by a change the specification already describes or by the change
named.

.. list-table::
   :header-rows: 1
   :widths: 16 54 30

   * - Fault
     - Case
     - Change
   * - Destination hold
     - The normalizer's ready is its head beat's destination ready, so a
       held partitioner or run generator stops the column streams of every
       slot. A partitioned join whose spill writes get no response for
       8,000 cycles (test ``hold_spill``) stops another slot's on-chip join
       for as long as the writes are held, and the page draws of the
       partitioner and the run writer carry the allocator's holds to every
       slot
     - Destination credits (section 6), and the reservations and cap of
       the column block pools (section 4)
   * - Kill hold at the issue stage
     - The column buffer stalls an issue while a forced write of its full
       arrival queue needs a bank that the group in the issue stage reads
       (``mhj_col_reader_buffer``, ``issue_stall``). The stall does not
       look at the group's slot, so the group picked in the kill cycle can
       wait there, and the column reader's unit tests show runs of two
       stalls in a row. The kill hold then lasts one cycle more for each
       stall (two cycles in ``iso_abort`` on the large build)
     - A group of a slot that is no longer live reads no bank and does not
       wait for a forced write, so it leaves the issue stage in the cycle
       after the kill (``mhj_col_reader_buffer``). The column reader's unit
       test ``kill_stall`` checks the bound of one cycle
   * - Result path shared by beats
     - The result mux alternated beats between the hash table and the merge
       tree, and the hash table's output gave the chain engine every other
       beat, one pair each. A join of one-pair beats beside a sort got 0.5
       pairs a cycle against the sort's 2.0 records (``mux_share`` on the
       former mux), and a chain walk got 0.13 pairs a cycle against the
       table's 0.52 with the writer ready in a quarter of the cycles
       (``out_share`` on the former output). The gap that
       ``walk_isolation`` shows on the large build has another cause
       (document *Known issues*, walk isolation)
     - Sharing by rows at the result mux (section 3.1) and at the hash
       table's output, with chain pairs packed four to a lane (section 8.5)

13.6 Hold signals and checker
-----------------------------

Each shared stage drives one hold vector a slot, ``o_hold[s]`` of type
``mhj_pkg::hold_t``, in which each bit names a cause of an event of slot s.
A bit is raised only while work of another slot waits on the stage because
of that cause. The key normalizer drives none, because its output has no
ready. The bits, from the most significant, are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 26 64

   * - Bit
     - Driven by
     - Raised while
   * - cmd
     - ``mhj_sched``, ``mhj_col_reader``
     - The scheduler's command register holds a command of s that the
       column reader has not taken while a sequencer of another slot
       requests the port, or the column reader's load register holds a
       command of s while a command of another slot is offered
   * - kill
     - ``mhj_col_reader``, ``mhj_hash_table``
     - A group of s whose slot is no longer live occupies the issue stage
       while a group of another slot is ready, or the window has no room,
       an entry of s left it dead in the last two cycles and a beat of
       another slot waits at the table input
   * - sweep
     - ``mhj_hash_table``
     - The window has no room while it holds an entry of s on a sweeping
       bank and a beat of another slot waits at the table input
   * - pages
     - ``mhj_page_alloc``
     - The list sequencer picks or runs a release of s while a draw of
       another slot or a next-page lookup waits
   * - list
     - ``mhj_page_alloc``
     - The list sequencer picks or runs a list return of s while a draw of
       another slot or a next-page lookup waits
   * - flush
     - ``mhj_result_writer``
     - A flush of s takes the output stage while a piece of another slot
       waits
   * - load
     - ``mhj_mem_port``
     - The read arbiter takes a descriptor, plan or chunk table read of s
       while a request of another client waits
   * - cpl
     - ``mhj_mem_port``
     - The write arbiter takes a completion write, or the W channel takes
       its beat, while a request or beat of another client waits. The
       write is charged to every slot whose latest grant was of the
       completion's context

The delivery of descriptor and table reads by the reorder buffer is not
flagged, because the port does not show which other client's beat waits.

The checker is an assertion block at the end of ``mhj_top``. Its events
start and end as listed below, which follows section 13.1 with the signals
that the top level sees.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Event of s
     - Starts
     - Ends
   * - Job end
     - Kill of the active job, or its end request (``o_end_valid``), unless
       a job end of the same epoch is open
     - First column command of s taken by the column reader, or the end
       request of the next job, which starts a new job end
   * - Shadow load
     - A job enters the shadow of s
     - The loader reports the shadow's tables loaded, or the shadow leaves
   * - Partition restart
     - Log restart of s (``o_log_restart``) outside a job end
     - First partition read command of s taken
   * - Merge pass end
     - List return of s outside a job end or partition restart
     - The allocator's done pulse for the list

For each event of s and each other slot t the checker counts, from the
start of the event to 16 cycles after its end, the cycles in which a stage
raises a bit of ``o_hold[s]`` while work of t waits at the place that the bit
holds. The places are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Stage and bit
     - Work of t that waits
   * - ``mhj_sched`` cmd
     - The sequencer of t requests the column command port
   * - ``mhj_col_reader`` cmd
     - A column command of t is offered to the column reader
   * - ``mhj_col_reader`` kill
     - The pick could take rows of t
   * - ``mhj_hash_table`` kill, sweep
     - A beat of t at the table input, in the beat arbiter or at either of
       its sources
   * - ``mhj_page_alloc`` pages, list
     - A page draw of t, or a next-page lookup of the log scan or merge pass
       of t, is not taken
   * - ``mhj_result_writer`` flush
     - A piece of t waits in the output stage
   * - ``mhj_mem_port`` load
     - A column, chain, merge or partition read request of t is not taken
   * - ``mhj_mem_port`` cpl
     - A write request of t is not taken, or the burst next in the W order
       is of t and its data is ready

A cycle counts once, whatever number of stages hold t in it. A hold reaches
the end of the path of t one transit later as a gap no longer than itself,
so the count bounds the stall of section 13.3 with no window for the
transit. A wait of t for its own credits, reads or destination raises no bit
of s and is not counted. The count starts again at every event of s, and the
assertion ``a_iso_hold`` fails the run when a count exceeds 32. The
assertion ``a_hold_bound`` fails it when one bit of one stage stays raised
for more than 32 cycles in a row.

An event meets another stream when it starts while another slot waits at
one of the places below, which are where a stream's beats queue.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Place
     - A slot waits there when
   * - Column reader pick
     - The pick could take rows of the slot
   * - Hash table input
     - A beat of the slot is at the beat arbiter or either of its sources
   * - Hash table results
     - A result of the slot is offered to the result mux
   * - Partitioner input
     - A beat of the slot heads the partitioner's queue
   * - Run generator input
     - A beat of the slot heads the run generator's queue
   * - Merge tree output
     - A record beat of the slot is offered at the merge tree output

The checker keeps, for every event type and context, the largest count, the
number of events of each type and of those that met another stream, and the
longest run of each stage and bit. The isolation tests print
them and fail when a stage holds longer than its bound in section 13.2.

14 Budgets
==========

The targets and the way the design meets them are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Target
     - How it is met
   * - 3.0 probes a cycle, 12K rows, 25% matches, 200-cycle latency
     - Four lanes into 16 banks through a 12-entry window. About 18% of
       buckets spill, giving about 760 nodes that hold about 3,040 rows, a
       quarter of the build. About 6.2% of probes have their match in a
       chain. With four chained keys a bucket, the 256-bit filter passes
       about 1.6% of the other probes of chained buckets, so about 6.5% of
       probes read a node. That is about 0.2 node reads a cycle. A node read
       holds its ID about 234 cycles, so about 47 are in flight, and the chain
       engine may hold up to its cap of 52. Column reads of 512 B add about 13
       with 8-byte keys and about 25 with 16-byte keys at the target rate,
       and the chain engine and column reader can hold 60 read IDs together.
       Inserts and outer probes use their bank for a read and a write (rule
       HT-1), which four lanes on 16 banks absorb
   * - Build of 12K rows
     - About 760 nodes leave as about 100 bursts of 1 KiB, so the build
       runs near four rows a cycle
   * - 3.5 records a cycle at the merge root, random, equal and presorted keys
     - 56 B a cycle of reads at 256 B a read. A read holds its credit about
       235 cycles at 200 cycles of memory latency, so about 52 reads are in
       flight. The leaf feed does not keep every credit busy, so the merge
       tree's read cap is 54, the least at which its own testbench reaches
       3.5 records a cycle under the port model (``make test``, merge tree
       ``rate_port_random``). 56 B
       a cycle of writes in 1 KiB bursts, each held about 218 cycles from
       its acceptance to its response 200 cycles after its last W beat,
       hold about 12 of the 32 write IDs. The result writer lets a sort
       slot's requests, closed bursts and open burst reach 13 above its
       floor request (interface specification, section 14.2).
       Four-wide cells and leaves carry four records a cycle through any one
       leaf path. Reorder buffer and leaf pool are banked so fill and drain
       overlap
   * - Partition spill
     - Fixed 256-byte bursts. 18 writes of 256 B, the partitioner's write
       cap, over about 205 cycles give about 22 B a cycle, 0.7 records a
       cycle. No target is set
   * - Commit or abort stalls another context at most 32 cycles
     - Discard by slot and epoch, with no flush of a shared pipeline. The
       holds of one event sum to at most 21 cycles on any path (section 13)
   * - Resources free within 512 cycles of the last response
     - List splice, generation bump and slot state clear each take constant
       time

15 RAMs
=======

The large build's RAMs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - RAM
     - Size
     - Macros
   * - Hash banks
     - 16 × 32 KiB
     - 64 × fakeram7_256x256
   * - Read reorder buffer
     - 16 KiB and 2 KiB of control blocks
     - Two beat-interleaved 512-bit banks
   * - Result writer burst buffer
     - 8 KiB
     - Two banks
   * - Partition buffers
     - 64 KiB
     - 8 × fakeram7_256x256, one a buffer place
   * - Partition state
     - 512 words of 84 bits
     - 2 × fakeram7_256x256 used at a third of their width
   * - Merge leaf pool
     - 64 KiB
     - 16 × fakeram7_256x256 used at half width, in four record-slot RAMs
       of two beat-interleaved banks each, so a leaf read may start at any
       record
   * - Column reader buffers
     - 256 beats a key column, even and odd banks
     - 16 × fakeram7_256x256 used at half depth, and 4 × fakeram7_64x256
       for validity bitmaps
   * - Chain log buffer
     - 1,024 nodes of 715 bits
     - 12 × fakeram7_256x256, three a bank
   * - Run writer burst buffer
     - 8 KiB
     - 4 × fakeram7_64x256 in two banks
   * - Hash table input queue
     - 64 places of 776 bits
     - 8 × fakeram7_64x256 at half depth, in two banks
   * - Chain match bits
     - 8,192 nodes a slot
     - Through the RAM wrapper, one word of four bits a node
   * - Page next pointers
     - 16,384 pages
     - 8 × fakeram7_2048x39
   * - Page owners
     - 16,384 pages
     - 8 × fakeram7_2048x39

The column pools are twice what one stream needs, so that a slot held at
half a pool leaves the other half to the rest (section 4). A bank of 128
beats of 512 bits takes two fakeram7_256x256 at half depth (5,586 um2),
less than four fakeram7_64x256 (6,224 um2). The 16 buffer macros grow from
24,898 um2 (pools of 16 blocks) to 44,688 um2, and the block tables from
448 to 1,024 flops. A pool of 64 blocks would fill the same macros,
but its block table and the free-block search in the take path would
double again, and one stream needs no more than 16 blocks. The small
build's banks of 128 beats of 256 bits take one fakeram7_256x256 each,
eight in all.

16 Verification
===============

The testbench, the reference model and the tests are described in the test
plan. The memory port's ordering and discard rules and the hash bank
pipeline are model-checked in Murphi, as the document *Model checking*
describes, and the formal proofs at small sizes are listed in the document
*Sign-off*, section 4.
