=====================================
Morehead-JSE model checking
=====================================

1 Models
========

Two Murphi models check the protocols that the memory port and the hash
table must keep. They sit in ``model/`` and run with ``make model``, which
translates each model with rumur, compiles the verifier with
``cc -O2 -mcx16`` and runs it. A run fails on any assertion, invariant or
deadlock, and each model finishes in under five minutes. Idle fields are
undefined, so states differ only in live data. The two models are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Model
     - Checks
     - Size
   * - ``mhj_mem_port.m``
     - Read IDs and write IDs are owned by one job at a time. Each stream
       gets its data in request order and only data of its current job. An
       abort discards the job's responses and frees every ID, and the next
       job reuses them. A completion follows every write response of its
       job. The first error of a job is kept. No deadlock
     - 2 clients with one in-order stream each, 3 read IDs with a credit of
       2 a client, 2 write IDs, 3 reads and 2 writes a job, responses in any
       order across IDs, error responses anywhere, aborts anywhere
   * - ``mhj_hash_pipe.m``
     - Every probe sees every older insert of its bucket, inserts never
       overwrite each other, no row is lost or duplicated by a spill, no
       match bit is lost or set without a match, no bank macro is read and
       written in one cycle. No deadlock
     - Window of 4 places with an age order, 2 lanes, 2 banks of 2 buckets,
       2 slots a bucket, 6 keys over 2 filter fields, 3 inserts followed by
       2 probes of an inner or outer join, arrivals of 0 to 2 lanes a cycle

Each model steps forever, restarting after every job, so a deadlock shows as
a state that cannot move. The memory port model is asynchronous, with one
rule for each message. The hash table model is synchronous, with one rule for
one clock cycle, and it has every table and stage of the bank pipeline.

2 Results
=========

The results on an eight-core machine are listed below. Run times grow about
threefold when the machine is busy with other work.

.. list-table::
   :header-rows: 1
   :widths: 22 20 20 18 20

   * - Model
     - States
     - Rules fired
     - Run time
     - Result
   * - ``mhj_mem_port.m``
     - 3,156,700
     - 19,006,264
     - 41 s
     - No error
   * - ``mhj_hash_pipe.m``
     - 610,294
     - 1,266,370
     - 41 s
     - No error

Each check was also seen to fail on a copy of its model with one rule
removed. Releasing an aborted job before its tag is idle, or ending a job
before its write responses, fails the memory port model. Dropping the
same-bucket bits, or letting a waiting lookup read in the cycle after its
older write issues, makes an insert overwrite a slot in the hash table
model.

3 Counterexamples
=================

The hash table model was first written as the plan reads, without rules HT-1
and HT-2 of the interface specification, section 18. It found the two
counterexamples below, and each became a rule and a directed test. Setting
``BLOCK_WRITE_CYCLE`` or ``SAME_CYCLE_HAZARD`` to false in the model brings
back the first or the second of them.

.. list-table::
   :header-rows: 1
   :widths: 8 56 36

   * - Rule
     - Counterexample
     - Directed test
   * - HT-1
     - An insert into bucket 0 of a bank issues in cycle t, and a lookup of
       bucket 1 of the same bank issues in cycle t+2. The insert's slot write
       and the lookup's read then meet on one single-port macro. Found after
       1,558 states
     - Inserts and probes to two buckets of one bank issued two cycles
       apart, checked for every row found
   * - HT-2
     - An insert issues in the cycle a probe of its bucket enters the
       window. If the probe keeps a place bit for the insert, the place
       empties, the bit never clears and the window deadlocks (25,118
       states). If the probe takes no hazard, it reads its bucket one cycle
       before the insert's write and misses the row (572 states)
     - A build whose last insert and a probe of the same bucket reach the
       window in one cycle, for inner and outer joins

With rule HT-1 in place, the model also passes when the in-flight wait of
rule HT-2 lasts only one cycle and when an entry ignores writes already in
the bank pipeline, because the write cycle itself is blocked. The design
keeps the three-cycle wait of the registered write broadcast, which costs
nothing at the probe rate. The memory port model found no counterexample.

4 Decisions
===========

The models fix these points of the design:

* The memory port tells the jobs of a slot apart by epoch parity. A slot is
  released only when no request of the ending epoch's parity remains, so a
  response can never reach the job that next uses that parity. The model
  carries a ghost job number modulo 4 to check this.
* An ID is freed only when its response returns, also after an abort.
* Hazards are kept as one bit for each older window place holding a write of
  the same bucket, and as an in-flight wait once that write has issued.
* New entries take only places that were free at the start of the cycle, so
  the registered free count is exact.

5 Limits
========

The memory port model leaves out the window check, the reorder buffer's
space and banks, the chain engine's arrival-order client, the shadow job's
fetch clients, completion writes and reset. A write is one message, with its
W beats folded into the AW.

The hash table model has two slots a bucket instead of four and one job at a
time. The chain engine reads in zero time and sees a spilled node as soon as
it is written, which the rule that chain reads wait for the chain log writes
provides. The outer scan, bank groups, generations, never-match rows and
result backpressure are left out.
