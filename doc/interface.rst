=======================================
Morehead-JSE interface specification
=======================================

1 Design
========

Morehead-JSE is a hash-join and sort offload engine shared by several host
contexts. Each context owns a submission ring of job descriptors and a
completion ring in host memory. A job names a plan descriptor, the column
chunks it reads and the buffer it writes. The engine runs jobs of different
contexts at the same time in its plan slots, reads and writes host memory
through one AXI4 manager, and is programmed through a 32-bit AXI4-Lite
subordinate. Every job ends with one 32-byte completion entry.

Both builds come from one RTL, selected by the top-level parameter ``BUILD``.
The build figures that can be seen from outside are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15

   * - Figure
     - Large
     - Small
   * - Contexts (``CTXS``)
     - 16
     - 4
   * - Plan slots
     - 4
     - 2
   * - Lanes (probes, rows or records a cycle)
     - 4
     - 1
   * - AXI4 data width (``DW``), bits
     - 512
     - 256
   * - Read IDs / write IDs
     - 64 / 32
     - 32 / 16
   * - Hash banks of 1,024 rows
     - 16
     - 4
   * - Largest fan-out of a partitioned join
     - 256
     - 64
   * - Merge ways
     - 64
     - 16
   * - Scratch pages of 4 KiB
     - 16384
     - 4096

All data in memory is little-endian unless a field is said to be otherwise.

2 Clock and reset
=================

One clock (``i_clk``) runs the whole block, including both AXI ports, so the
block has no clock crossing and a single reset domain. The reset input
``i_rst_n`` is synchronous and active low, and it resets the whole block.

While ``i_rst_n`` is low, no port accepts a transfer. The AXI4-Lite ready and
valid outputs are low, the AXI4 valid outputs are low, ``o_axi_bready`` and
``o_axi_rready`` are low, and ``o_irq`` is low. Every register returns to the
reset value given in section 4. Every outstanding AXI4 transaction is
forgotten, so the interconnect and memory behind the AXI4 port must be reset
together with the engine. A response that arrives for a transaction issued
before the reset is outside this specification.

The AXI4-Lite ready and valid outputs are driven straight from registers, and
no path runs from ``i_rst_n`` to them. They go low at the first clock edge
that samples ``i_rst_n`` low and keep their earlier values up to that edge. The
AXI4-Lite manager must therefore be reset together with the engine and keep
its valid outputs low while ``i_rst_n`` is low, as AXI requires, because a
handshake at that edge is lost with the rest of the port state. A transfer
that was accepted before the reset and has no response yet gets none.

In the first cycle after ``i_rst_n`` rises the AXI4-Lite ready outputs are
still low. The port accepts a transfer from the second cycle on, so a
transfer presented in the first cycle waits one cycle and then completes
normally, and a read of it returns the reset value. The AXI4 port issues
nothing until a context is enabled and its doorbell is written. After reset
the hash banks are swept once (256 cycles), and a join granted in that time
waits for the sweep before its build starts. No register access waits for
the sweep.

3 Ports
=======

3.1 Host port
-------------

The AXI4-Lite subordinate has a 16-bit address and 32-bit data. Address bits
1:0 are ignored, and ``i_axil_awprot`` and ``i_axil_arprot`` are not used.
Write and read channels are independent. Each handles one transaction at a
time, and a write's AW and W may arrive in either order. Its ports are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_axil_awvalid``, ``o_axil_awready``
     - in, out
     - 1
     - Write address handshake
   * - ``i_axil_awaddr``
     - in
     - 16
     - Write byte address
   * - ``i_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``i_axil_wvalid``, ``o_axil_wready``
     - in, out
     - 1
     - Write data handshake
   * - ``i_axil_wdata``
     - in
     - 32
     - Write data
   * - ``i_axil_wstrb``
     - in
     - 4
     - Byte strobes. A byte lane is written only when its strobe is set
   * - ``o_axil_bvalid``, ``i_axil_bready``
     - out, in
     - 1
     - Write response handshake
   * - ``o_axil_bresp``
     - out
     - 2
     - OKAY, or SLVERR for an unmapped address
   * - ``i_axil_arvalid``, ``o_axil_arready``
     - in, out
     - 1
     - Read address handshake
   * - ``i_axil_araddr``
     - in
     - 16
     - Read byte address
   * - ``i_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``o_axil_rvalid``, ``i_axil_rready``
     - out, in
     - 1
     - Read data handshake
   * - ``o_axil_rdata``
     - out
     - 32
     - Read data, zero for SLVERR
   * - ``o_axil_rresp``
     - out
     - 2
     - OKAY, or SLVERR for an unmapped address

3.2 Memory port
---------------

The AXI4 manager has 64-bit addresses, 6-bit IDs and ``DW`` bits of data.
Its ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``o_axi_awvalid``, ``i_axi_awready``
     - out, in
     - 1
     - Write address handshake
   * - ``o_axi_awid``
     - out
     - 6
     - Write ID, 0 to write IDs minus 1
   * - ``o_axi_awaddr``
     - out
     - 64
     - Burst start, aligned to ``DW/8`` bytes
   * - ``o_axi_awlen``
     - out
     - 8
     - Beats minus one
   * - ``o_axi_awsize``
     - out
     - 3
     - Always log2(``DW/8``)
   * - ``o_axi_awburst``
     - out
     - 2
     - Always INCR (``2'b01``)
   * - ``o_axi_awcache``
     - out
     - 4
     - Always ``4'b0011``
   * - ``o_axi_awprot``
     - out
     - 3
     - Always ``3'b000``
   * - ``o_axi_wvalid``, ``i_axi_wready``
     - out, in
     - 1
     - Write data handshake
   * - ``o_axi_wdata``
     - out
     - ``DW``
     - Write data
   * - ``o_axi_wstrb``
     - out
     - ``DW/8``
     - Byte strobes. Partial beats carry partial strobes
   * - ``o_axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``i_axi_bvalid``, ``o_axi_bready``
     - in, out
     - 1
     - Write response handshake
   * - ``i_axi_bid``
     - in
     - 6
     - Write response ID
   * - ``i_axi_bresp``
     - in
     - 2
     - OKAY, SLVERR or DECERR
   * - ``o_axi_arvalid``, ``i_axi_arready``
     - out, in
     - 1
     - Read address handshake
   * - ``o_axi_arid``
     - out
     - 6
     - Read ID, 0 to read IDs minus 1
   * - ``o_axi_araddr``
     - out
     - 64
     - Burst start, aligned to ``DW/8`` bytes
   * - ``o_axi_arlen``
     - out
     - 8
     - Beats minus one
   * - ``o_axi_arsize``, ``o_axi_arburst``, ``o_axi_arcache``, ``o_axi_arprot``
     - out
     - 3, 2, 4, 3
     - As for the write address channel
   * - ``i_axi_rvalid``, ``o_axi_rready``
     - in, out
     - 1
     - Read data handshake
   * - ``i_axi_rid``
     - in
     - 6
     - Read data ID
   * - ``i_axi_rdata``
     - in
     - ``DW``
     - Read data
   * - ``i_axi_rresp``
     - in
     - 2
     - OKAY, SLVERR or DECERR
   * - ``i_axi_rlast``
     - in
     - 1
     - Last beat of a burst

3.3 Other ports
---------------

The remaining ports are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock, 400 MHz target
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``o_irq``
     - out
     - ``CTXS``
     - One level interrupt a context, registered

4 Registers
===========

4.1 Access rules
----------------

A read or write of an address that is not listed in this section returns
SLVERR and has no effect. This includes the register pages of contexts at or
above ``CTXS`` and the unlisted offsets inside a context page. Reads of
write-only or unused bits return 0. A write to a read-only register is
ignored with OKAY. A write to a register marked RW* is ignored with OKAY
while the context's ENABLE bit is 1. If a read and a write of one register
are accepted in the same cycle, the read returns the value from before the
write. A write takes effect at the clock edge that raises its write response,
one edge after its AW and W handshakes unless the response of an earlier
write still waits for ``i_axil_bready``. A field, and the side effect of
writing it, change only when the strobe of its byte is set. WIN_SIZE_HI and
the three scratch registers act on any accepted write.

4.2 Global registers
--------------------

The global registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 18 6 14 54

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x4D484A01
     - Block identifier
   * - 0x004
     - CONFIG
     - RO
     - 0x00104410 (large), 0x00041204 (small)
     - [7:0] contexts, [11:8] plan slots, [15:12] lanes, [23:16] hash banks
   * - 0x008
     - SCRATCH_BASE_LO
     - RW
     - 0
     - [31:12] scratch region base bits 31:12. Bits 11:0 read 0
   * - 0x00C
     - SCRATCH_BASE_HI
     - RW
     - 0
     - Scratch region base bits 63:32
   * - 0x010
     - SCRATCH_PAGES
     - RW
     - 0
     - [15:0] pages of 4 KiB in the scratch region
   * - 0x014
     - IRQ_SUMMARY
     - RO
     - 0
     - Bit c is ``o_irq[c]``
   * - 0x018
     - SLOT_STATUS
     - RO
     - 0
     - Bit s: slot s holds an active job. Bit 8+s: slot s holds a shadow job
   * - 0x01C
     - POOL_FREE
     - RO
     - 0
     - [14:0] scratch pages reserved by no job

The three scratch registers accept a write only while every context has
ENABLE at 0 and no slot holds a job. At other times the write is ignored with
OKAY. A SCRATCH_PAGES value above the build's scratch page count (16384 or
4096) reads back as written and acts as that count. An accepted write of any
of the three returns every page to the pool, so POOL_FREE then reads the
usable page count.

4.3 Context registers
---------------------

The registers of context c start at 0x1000 + 0x100 × c and are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 16 8 8 60

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - CTRL
     - RW
     - 0
     - Bit 0 ENABLE. Bit 1 ABORT, write 1 to abort, reads 0
   * - 0x04
     - STATUS
     - RO
     - 0
     - Bit 0 BUSY: the context holds a pending completion entry (section
       5.2). Bit 1 FAULT: ring fault, context stopped. Bit 2 CPL_WAIT: a
       completion waits for ring space
   * - 0x08
     - SQ_BASE_LO
     - RW*
     - 0
     - [31:6] submission ring base bits 31:6. Bits 5:0 read 0
   * - 0x0C
     - SQ_BASE_HI
     - RW*
     - 0
     - Submission ring base bits 63:32
   * - 0x10
     - CQ_BASE_LO
     - RW*
     - 0
     - [31:5] completion ring base bits 31:5. Bits 4:0 read 0
   * - 0x14
     - CQ_BASE_HI
     - RW*
     - 0
     - Completion ring base bits 63:32
   * - 0x18
     - RING_LOG2
     - RW*
     - 0
     - [3:0] log2 of the entries of both rings. A write also sets SQ_HEAD,
       SQ_TAIL, CQ_HEAD and CQ_TAIL to 0
   * - 0x1C
     - SQ_TAIL
     - RW
     - 0
     - [15:0] doorbell, free-running count of descriptors written
   * - 0x20
     - SQ_HEAD
     - RO
     - 0
     - [15:0] free-running count of descriptors fetched
   * - 0x24
     - CQ_TAIL
     - RO
     - 0
     - [15:0] free-running count of completions written
   * - 0x28
     - CQ_HEAD
     - RW
     - 0
     - [15:0] free-running count of completions consumed by the host
   * - 0x2C
     - WEIGHT
     - RW
     - 1
     - [3:0] scheduling weight. 0 acts as 1
   * - 0x30
     - QUOTA
     - RW
     - 0
     - [15:0] scratch pages a job of the context may reserve
   * - 0x34
     - IRQ_STATUS
     - W1C
     - 0
     - Bit 0 DONE, bit 1 ERROR, bit 2 FAULT. Writing 1 clears a bit
   * - 0x38
     - IRQ_ENABLE
     - RW
     - 0
     - [2:0] enables of the IRQ_STATUS bits
   * - 0x3C
     - PAGES
     - RO
     - 0
     - [14:0] scratch pages reserved by the context's jobs. [30:16] pages of
       that reservation drawn so far
   * - 0x40
     - WIN_BASE_LO
     - RW
     - 0
     - Staged. [31:12] window base bits 31:12. Bits 11:0 read 0
   * - 0x44
     - WIN_BASE_HI
     - RW
     - 0
     - Staged. Window base bits 63:32
   * - 0x48
     - WIN_SIZE_LO
     - RW
     - 0
     - Staged. [31:12] window size bits 31:12. Bits 11:0 read 0
   * - 0x4C
     - WIN_SIZE_HI
     - RW
     - 0
     - Staged. Window size bits 63:32. A write moves all four staged words
       to the live window

4.4 Control
-----------

A write of CTRL with bit 0 set and bit 1 clear enables the context and clears
STATUS.FAULT. A write with bit 0 clear disables it. Jobs that are already
granted run to their end and write their completions, and no new job is
granted. A write with bit 1 set aborts the context (section 15) and leaves
ENABLE at 0, whatever bit 0 holds.

4.5 Memory window
-----------------

The live window of a context is the byte range [base, base + size), computed
without wrap-around. A size of 0 makes the window empty, which is its reset
state. Reads of the WIN registers return the staged words. A write to
WIN_SIZE_HI copies WIN_BASE_LO, WIN_BASE_HI, WIN_SIZE_LO and the newly written
WIN_SIZE_HI into the live window in one cycle, whatever its byte strobes. The
other three WIN registers change only the staged words. Software therefore
writes WIN_SIZE_HI last, and a grant can never see a half-written window.

4.6 Writes while a job runs
---------------------------

A granted job keeps copies of its context's live window and weight taken in
its grant cycle, and its context's QUOTA is read at its commit. The effect of
each context register write while a job of the context is granted is listed
below.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Effect on granted jobs
   * - CTRL.ENABLE to 0
     - None. They run to their end and complete
   * - CTRL.ABORT
     - Ends them (section 15)
   * - RW* registers
     - Ignored while ENABLE is 1. With ENABLE at 0 the write takes effect,
       and a completion is written to the ring as it is configured when that
       completion is written. Software waits for STATUS.BUSY to read 0
       before changing ring registers
   * - SQ_TAIL
     - None. New descriptors are fetched at later grants
   * - CQ_HEAD
     - Frees completion ring space at once
   * - WEIGHT
     - None. The context's turn under way keeps its length, and the new
       weight applies from its next turn (section 12.2)
   * - QUOTA
     - None on a committed job. A job that commits later reads the new value
   * - WIN_SIZE_HI
     - None on the job's own traffic. Later grants copy the new live window,
       and completion writes of the context are checked against it
   * - IRQ_STATUS, IRQ_ENABLE
     - None

5 Rings and completions
=======================

5.1 Submission ring
-------------------

Both rings of a context hold 2^RING_LOG2 entries. Descriptor n lies at
SQ_BASE + 64 × (n mod 2^RING_LOG2). The host writes descriptors and then
writes SQ_TAIL with the new free-running count. Jobs pending are
(SQ_TAIL − SQ_HEAD) mod 2^16. A write of SQ_TAIL that leaves more than
2^RING_LOG2 jobs pending is a ring fault, and SQ_TAIL keeps the written
value.

SQ_HEAD advances by one with the last beat of a descriptor read, whether the
read succeeds or faults. An error on any beat is kept with the read, and its
ring fault is raised with the last beat, so a read advances SQ_HEAD once and
raises at most one fault. A read that the window check refuses is answered
with an error on every beat it names (section 14.3), so its fault and its
advance also come with its last beat. A read
that is waiting in the memory port or on the AR channel has not advanced
SQ_HEAD, so a slot that SQ_HEAD has passed is never read again and the host
can write it at once. A read of a ring that has since been set up again does
not advance SQ_HEAD (section 5.4).

A context has at most one descriptor read outstanding. Reads of different
contexts are outstanding together, one for each plan slot that loads a shadow
job, and the host client's cap covers one read a slot (section 14.2), so a
context's read never waits for another context's read to return. Each read's SQ_HEAD advance and fault come with its own
last beat, whatever the order of the reads of other contexts.

5.2 Completion ring
-------------------

The host interface holds two pending completion entries for each context,
one for each job the context can have granted (its active and its shadow
job). An entry is reserved in the cycle a job of the context is granted. It
takes the job's completion when the job ends and is freed when the response
to that completion's write returns, whether OKAY or an error. A job whose
descriptor fetch returns an error (section 5.4) has no completion, and its
entry is freed when the fetch ends. STATUS.BUSY reads 1 while the context
holds an entry and 0 otherwise, also in the cycles in which a job whose fetch
failed is still leaving its plan slot. Because the entry was reserved at the grant, a job that ends
never waits for ring space, and its resources and plan slot are released
whatever the state of its completion ring (section 15.5).

The completion of a job is written at CQ_BASE + 32 × (CQ_TAIL mod
2^RING_LOG2) as one write with byte strobes. CQ_TAIL advances when that
write's OKAY response returns, so an entry counted in CQ_TAIL is in memory.
A completion is written only while (CQ_TAIL − CQ_HEAD) mod 2^16 is below
2^RING_LOG2. Otherwise STATUS.CPL_WAIT is set and the completion waits in
its entry. A context whose two entries are both held is not granted (section
12.1), so a full completion ring stalls only its own context. CQ_HEAD must
not pass CQ_TAIL.

Completions of one context are written in ring order, which is the order of
their descriptors, with at most one write of the context outstanding.
Completions of different contexts are written in any order.

5.3 Interrupts
--------------

IRQ_STATUS.DONE is set when a completion's write response returns OKAY, and
IRQ_STATUS.ERROR is set with it when the completion's status is not ST_OK.
IRQ_STATUS.FAULT is set by a ring fault. ``o_irq[c]`` is high while any
IRQ_STATUS bit of context c is set together with its IRQ_ENABLE bit. It is
registered, so it follows a change of either register by one cycle. If a write of 1 to an IRQ_STATUS bit meets an
event that sets the same bit in the same cycle, the bit stays set.

5.4 Ring faults
---------------

A ring fault sets STATUS.FAULT and IRQ_STATUS.FAULT and clears CTRL.ENABLE.
Its causes are:

* a doorbell that leaves more jobs pending than the ring holds,
* a descriptor read outside the granted job's window copy, or a completion
  write outside the live window,
* an SLVERR or DECERR response to a descriptor read or completion write.

A descriptor read that faults starts no job and writes no completion, and
SQ_HEAD advances past it when the fault is raised. A completion write that faults is dropped,
its pending entry is freed and CQ_TAIL does not advance. The context is not
granted again until the host writes CTRL.ENABLE, which clears STATUS.FAULT.

A fault frees no pending entry by itself. The state of each entry of the
context when the fault is raised decides what happens to it, as listed
below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Entry when the fault is raised
     - Outcome
   * - Reserved, descriptor read not yet checked
     - The fetch returns without a read and without a further fault. The
       entry is freed when the fetch ends, the job writes no completion, and
       SQ_HEAD does not advance, so the descriptor runs after the context is
       enabled again
   * - Reserved, descriptor read checked
     - The read goes on. SQ_HEAD advances when its data returns, and the job
       runs to its end and fills the entry, which is then held
   * - Filled, write not yet requested from the memory port
     - Held
   * - Write requested from the memory port
     - Completes. An OKAY response advances CQ_TAIL, an error response
       drops the entry

No completion write of the context is requested while FAULT is set. Held
completions keep STATUS.BUSY at 1 and are written in ring order once FAULT
clears, to the ring as it is configured at that time. Software that sets up
the ring again after a fault therefore waits for STATUS.BUSY to read 0 only
where no completion is held. Otherwise it rewrites the ring registers with
ENABLE at 0, and the held completions go to the new ring when it writes
CTRL.ENABLE.

A completion write already requested from the memory port when RING_LOG2 is
rewritten carries the address of the old ring. Its response frees the entry
and is otherwise ignored: CQ_TAIL of the new ring does not advance, and
neither an error response nor an OKAY raises a fault or an interrupt. The new
ring therefore never counts an entry that was written elsewhere.

A write of RING_LOG2 also sets up the submission ring again, and a descriptor
fetch that has passed its check of FAULT and of an empty ring belongs to the
old ring. The outcome for each state of such a fetch when RING_LOG2 is
rewritten is listed below. A fetch that has not reached its check reads the
ring as it is configured at the check, like a fetch granted after the write.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Fetch when RING_LOG2 is rewritten
     - Outcome
   * - Checked, read not yet accepted by the memory port
     - The read is issued at the old address, because a request is never
       withdrawn
   * - Read issued, data not yet returned
     - Nothing changes until the data returns
   * - Either of the above, when the data returns
     - The descriptor is discarded and the job starts nothing. SQ_HEAD of
       the new ring does not advance. The fetch ends as failed, its entry is
       freed and no completion is written. An error response raises no
       fault

The new ring therefore starts at SQ_HEAD 0 with its first descriptor, and no
job runs from a descriptor that the host may already have overwritten.

6 Memory layouts
================

6.1 Job descriptor
------------------

A job descriptor is 64 bytes, laid out as below. Every address in it is a
host address checked against the job's window. Bits 5:0 of the plan and
chunk table addresses are ignored, so each of these tables is read as one
64-byte request.

.. list-table::
   :header-rows: 1
   :widths: 10 8 82

   * - Offset
     - Bytes
     - Field
   * - 0x00
     - 8
     - Plan descriptor address, 64-byte aligned
   * - 0x08
     - 8
     - Build chunk table address (input chunk table of a sort), 64-byte
       aligned
   * - 0x10
     - 8
     - Probe chunk table address, 64-byte aligned. Joins only
   * - 0x18
     - 8
     - Output buffer address, 64-byte aligned
   * - 0x20
     - 8
     - Output buffer size in bytes
   * - 0x28
     - 4
     - Build rows (input rows of a sort)
   * - 0x2C
     - 4
     - Probe rows. Joins only
   * - 0x30
     - 4
     - Build row-id base
   * - 0x34
     - 4
     - Probe row-id base
   * - 0x38
     - 4
     - Cookie, copied into the completion
   * - 0x3C
     - 4
     - Reserved

The row id of row i of a side is the side's row-id base plus i, modulo 2^32.
Row id 0xFFFFFFFF marks a missing side in join output, so software must not
give it to a row.

6.2 Plan descriptor
-------------------

A plan descriptor is 64 bytes, laid out as below. Bytes not listed are
reserved and ignored. Column i uses bytes 0x08 + 4i to 0x0B + 4i.

.. list-table::
   :header-rows: 1
   :widths: 12 8 80

   * - Offset
     - Bytes
     - Field
   * - 0x00
     - 1
     - Operation: 0 join, 1 sort
   * - 0x01
     - 1
     - Join type: 0 inner, 1 left outer, 2 right outer, 3 full outer, 4 semi,
       5 anti
   * - 0x02
     - 1
     - Key columns, 1 to 4
   * - 0x04
     - 2
     - Fan-out: 0 or 1 for an on-chip join, else a power of two from 2 to
       the build's largest fan-out
   * - 0x08 + 4i
     - 1
     - Column i type: 0 unsigned, 1 signed, 2 IEEE 754 float
   * - 0x09 + 4i
     - 1
     - Column i width in bytes: 1, 2, 4 or 8 (float 4 or 8)
   * - 0x0A + 4i
     - 1
     - Column i flags: bit 0 nullable, bit 1 descending (sort only), bits 7:2
       zero

A plan is valid when all of the following hold. Fields of columns at or
above the key column count are ignored, and so are the join type and fan-out
of a sort and the descending flag of a join.

* The operation is 0 or 1, and a join's type is at most 5.
* The key column count is 1 to 4.
* Every key column has type at most 2, width 1, 2, 4 or 8, width 4 or 8 if
  it is a float, and flag bits 7:2 zero.
* A join's key widths add up to at most 16 bytes, and its fan-out is 0, 1 or
  a power of two no larger than the build's largest fan-out.
* A sort's key widths plus one byte for each nullable column add up to at
  most 12 bytes.

6.3 Chunk table and columns
---------------------------

A chunk table is 64 bytes and holds four entries of 16 bytes. Entry i
describes key column i and holds the column data address (bytes 0 to 7) and
the validity bitmap address (bytes 8 to 15). Entries at or above the key
column count are ignored.

Column data may start at any byte address. Row r of a column of width w is
the w bytes at data + r × w, little-endian. Row r is valid when bit (r mod 8)
of the byte at validity + ⌊r / 8⌋ is 1. A validity address of 0 means that
every row is valid, and no bitmap is read. The engine reads only the bytes of
rows 0 to rows − 1, rounded out to whole data beats.

6.4 Completion entry
--------------------

A completion entry is 32 bytes, laid out as below.

.. list-table::
   :header-rows: 1
   :widths: 10 8 82

   * - Offset
     - Bytes
     - Field
   * - 0x00
     - 4
     - Cookie of the descriptor
   * - 0x04
     - 2
     - Status (section 7)
   * - 0x06
     - 1
     - Bit 0 phase, bits 7:1 zero
   * - 0x07
     - 1
     - Context number
   * - 0x08
     - 8
     - Rows written: join pairs or sort records
   * - 0x10
     - 2
     - Submission ring index, the free-running index n of the descriptor
       (SQ_HEAD before its fetch)
   * - 0x12
     - 14
     - Zero

The phase bit is the inverse of bit RING_LOG2 of CQ_TAIL before the entry is
counted. It is 1 on the first pass over the ring and flips on every pass.

6.5 Output records
------------------

A join writes 8-byte pairs at out_addr + 8n, with the probe row id in bytes 0
to 3 and the build row id in bytes 4 to 7. A missing side is 0xFFFFFFFF. The
order of pairs in the buffer is free.

A sort writes 16-byte records at out_addr + 16n in ascending order. Bytes 0 to
3 hold the row id, and bytes 4 to 15 hold the 12-byte sort key (section 8.3)
as a little-endian number whose most significant byte is key byte 0. Read as
one 128-bit little-endian number, a record is key × 2^32 + row id, and the
records are in ascending order of that number.

The job never writes outside [out_addr, out_addr + out_size). The records
counted in the completion's rows lie whole at the start of the buffer. A
record that would not fit whole ends the job with ST_OUT_OVERFLOW, it is not
counted, and its bytes inside the buffer may or may not be written.

7 Status codes
==============

The status codes of a completion are listed below.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Value
     - Name
     - Meaning
   * - 0
     - ST_OK
     - The job finished and its output is complete
   * - 1
     - ST_PLAN_INVALID
     - The plan broke a rule of section 6.2
   * - 2
     - ST_WINDOW
     - A request of the job fell outside its window
   * - 3
     - ST_MEM_ERROR
     - A read or write of the job got SLVERR or DECERR
   * - 4
     - ST_NULL_KEY
     - A null in a key column that the plan does not mark nullable
   * - 5
     - ST_QUOTA
     - The job's scratch page bound exceeds its context's quota
   * - 6
     - ST_OUT_OVERFLOW
     - The output did not fit the output buffer
   * - 7
     - ST_ABORTED
     - The host aborted the job
   * - 8
     - ST_BUCKET_FULL
     - Not used. The code is kept so that software of earlier revisions
       decodes it
   * - 9
     - ST_SCRATCH_SIZE
     - The job's scratch page bound exceeds the whole scratch region
   * - 10
     - ST_UNSUPPORTED
     - Not used. The code is kept so that software of earlier revisions
       decodes it

8 Keys
======

8.1 Column normalization
------------------------

Each key column value is normalized to w bytes, most significant byte first,
so that unsigned comparison of the bytes orders the values. The transforms
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - Type
     - Normalized bytes
   * - Unsigned
     - The value, big-endian
   * - Signed
     - The value with its sign bit inverted, big-endian
   * - Float
     - -0.0 is replaced by +0.0 and every NaN by the quiet NaN (0x7FC00000 or
       0x7FF8000000000000). Then all bits are inverted if the sign bit is
       set, else the sign bit alone is inverted. Big-endian

A row is never-match when any of its key columns is null, or any float key
column holds a NaN.

8.2 Join key
------------

The join key is 16 bytes. It is the normalized columns concatenated in
column order and padded with zero bytes. It has no null byte and no
direction. Two rows match when neither is never-match and their join keys are
equal.

8.3 Sort key
------------

The sort key is 12 bytes, built column by column in order. A nullable column
first contributes an indicator byte (0x00 for a value, 0x01 for null) and
then its w value bytes, which are all zero for a null. The value bytes of a
descending column are inverted, except those of a null, which stay zero in
either direction. After that, the value bytes of a NaN are forced to all
ones. A null's value bytes stay zero, whatever its data holds. The key is
padded with zero bytes. Nulls therefore sort
after every value in either direction, and NaN sorts after every number and
before null. The indicator byte is never inverted.

8.4 Null keys
-------------

A null in a key column whose nullable flag is clear ends the job with
ST_NULL_KEY, in joins and sorts, on either side of a join.

8.5 Examples
------------

The examples below show normalized values.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Column and value
     - Normalized bytes
   * - unsigned, 8 bytes, 1
     - 00 00 00 00 00 00 00 01
   * - signed, 4 bytes, -1
     - 7F FF FF FF
   * - signed, 2 bytes, 5
     - 80 05
   * - float, 4 bytes, 1.0
     - BF 80 00 00
   * - float, 4 bytes, -1.0
     - 40 7F FF FF
   * - float, 4 bytes, -0.0 or +0.0
     - 80 00 00 00
   * - float, 4 bytes, NaN
     - FF C0 00 00 (never-match in a join)

A sort plan with an unsigned nullable 2-byte column followed by a descending
4-byte float column gives the sort keys below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Row
     - Sort key
   * - 0x1234, 1.0
     - 00 12 34 40 7F FF FF 00 00 00 00 00
   * - 0x1234, -0.0
     - 00 12 34 7F FF FF FF 00 00 00 00 00
   * - 0x1234, NaN
     - 00 12 34 FF FF FF FF 00 00 00 00 00
   * - null, 1.0
     - 01 00 00 40 7F FF FF 00 00 00 00 00

9 Hash
======

The hash h of a join key is computed in three steps:

1. c = CRC-32C of key bytes 0 to 15 in order (reflected polynomial
   0x82F63B78, initial value 0xFFFFFFFF, final inversion). The check value of
   the ASCII string ``123456789`` is 0xE3069283.
2. p = c × 0x9E3779B1 mod 2^32.
3. h = p XOR (p >> 16).

The bits of h are used as below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Bits
     - Use
   * - h[7:0]
     - Bucket within a bank
   * - h[11:8] AND (group banks − 1)
     - Bank within the job's bank group
   * - h[19:12]
     - Chain filter bit
   * - h[31:32−log2(fan-out)]
     - Partition of a partitioned join

For one unsigned 8-byte key column holding 1, the key is
``00 00 00 00 00 00 00 01`` followed by eight zero bytes. Then c is
0xB64E4CA2, p is 0x81298E02 and h is 0x81290F2B, so the row goes to bucket
0x2B and, at fan-out 16, to partition 8.

9.1 Partitions in scratch
-------------------------

A partitioned join writes each side's rows into scratch pages, one set of
pages a partition. A row belongs to partition h[31:32−log2(fan-out)]. It is
stored as a 32-byte record, laid out as below.

.. list-table::
   :header-rows: 1
   :widths: 10 8 82

   * - Offset
     - Bytes
     - Field
   * - 0x00
     - 16
     - Normalized join key, key byte 0 first (section 8.2)
   * - 0x10
     - 4
     - Row id, little-endian
   * - 0x14
     - 4
     - Hash h, little-endian
   * - 0x18
     - 1
     - Bit 0 set when the row never matches (section 8.4), bits 7:1 zero
   * - 0x19
     - 7
     - Zero

A record page (list 1 of the job) holds 128 records of one partition. A
partition's records are stored in the order its rows arrived, filling each
page from offset 0 before the next page is started, so only its last page
can be partly filled, with records mod 128 records, or 128. Bytes past the
last record are undefined.

Each partition of a side that holds at least one record has a chain of
index pages (list 2 of the job). An index page holds 1,024 entries of 4
bytes, little-endian. Entries 0 to 1,022 are the record page numbers of the
partition in fill order. Entry 1,023 holds the partition's next index page
with bit 31 set, and only an index page that is full has it. A partition of n
pages therefore has ⌈n / 1,023⌉ index pages. Entries past the partition's
last page are undefined. A page number p names the page at scratch byte
address scratch base + 4,096 × p, where the scratch base is set by
SCRATCH_BASE_LO and SCRATCH_BASE_HI.

An empty partition has no record page and no index page. Every record and
index entry of a side is written, and every write has its response, before
any partition of that side is read back.

10 Joins
========

10.1 Results
------------

For each probe row p and build row b, neither never-match, p matches b when
their join keys are equal. The result of each join type is the multiset
below, where NONE is 0xFFFFFFFF.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Type
     - Pairs written
   * - Inner
     - (p, b) for every match
   * - Left outer
     - Every match, and (p, NONE) for each probe row with no match, including
       never-match probe rows
   * - Right outer
     - Every match, and (NONE, b) for each build row with no match, including
       never-match build rows
   * - Full outer
     - Every match, and the extra pairs of both left and right outer
   * - Semi
     - (p, NONE) once for each probe row with at least one match
   * - Anti
     - (p, NONE) for each probe row with no match, including never-match
       probe rows

A join of ST_OK status writes exactly this multiset in any order, and rows
is its size. Never-match build rows of a right or full outer join may be
written as soon as they are read.

10.2 Bank groups
----------------

An on-chip join is given an aligned group of g banks, where g is the smallest
power of two with 512 × g at least the build rows, limited to the build's
bank count. A partitioned join sizes its group from ⌈build rows / fan-out⌉
in the same way and holds the group until it ends. Every partition is built
into empty buckets and an empty chain log, so a row never meets a row of
another partition. A partition from which no pair of section 10.1 can come
is skipped, for example one whose build side is empty in an inner join. A
bucket holds four rows.
The fifth insert into a bucket moves its four rows to an overflow chain node
in the job's chain log in scratch memory, so a build of any size runs. Inserts
into a bucket take its slots in build row order.

11 Sorts
========

A sort reads the build rows of the build chunk table and writes one record a
row, ordered by sort key and then by row id. Rows with equal keys therefore
keep their input order. A sort of zero rows writes nothing and completes with
ST_OK and rows 0. The join type and fan-out of the plan are ignored.

12 Scheduling
=============

12.1 Eligibility
----------------

A context is eligible for a grant when all of the following hold:

* ENABLE is 1 and FAULT is 0,
* its submission ring holds a descriptor beyond the one whose read is
  outstanding, if any,
* it holds fewer than two pending completion entries (section 5.2),
* it has fewer than two granted jobs, and none in a slot other than the one
  it already uses.

A context whose completion waits for ring space can therefore be granted
one more job, whose completion takes its second entry.

A context with no granted job takes the lowest idle slot, or if none is idle
the lowest slot without a shadow job. A context with an active job in slot s
can take only the shadow of slot s, so its jobs run in ring order. A slot is
available to a context when such a place exists. At most one grant is made a
cycle.

12.2 Weighted round robin
-------------------------

A round-robin pointer names one context. When the pointer's context is
eligible, a slot is available to it and it has had fewer consecutive grants
than its weight, it is granted again. Otherwise the pointer moves to the next
context in index order that is eligible and has a slot available, and that
context is granted. The order of grants within this rule is not part of the
interface, but its bound is: a context that stays eligible, and has a slot
available whenever another context is granted, is granted before the other
contexts receive more grants than the sum of their weights.

A grant is decided on eligibility as it stood in the cycle before the grant,
so a slot that becomes available in the cycle of another context's grant
counts from the next grant. Verification applies the bound to pending work.
A context's wait starts at a grant to another context while the context is
enabled, has no fault, holds a descriptor beyond any read outstanding, holds
a free completion entry and had a slot available in the cycle before. The wait ends
when the context is granted, in any cycle in which one of the first four
conditions does not hold, and at a grant to another context when no slot was
available to it in the cycle before. Each other context counts with the
largest weight it holds during the wait, and the context whose turn is under
way at the start with its turn limit.

A turn is the run of consecutive grants to the pointer's context. Its length
limit is the context's WEIGHT read at the turn's first grant (0 acts as 1). A
WEIGHT write during a turn never cuts the turn short or lengthens it. The new
weight applies from the context's next turn. A write that lands in the cycle
of a turn's first grant applies from the turn after it.

12.3 Shadow load and commit
---------------------------

A granted job first becomes its slot's shadow job. Its descriptor, plan
descriptor and chunk tables are read while the slot's active job runs. When
the active job has ended and released the slot, the shadow job commits and
becomes active. Its outputs depend only on its own descriptor, plan and
window copy.

13 Resources at commit
======================

13.1 Commit checks
------------------

At commit a job is checked in the order below. The first failing check ends
the job with the status shown, before any column read and with rows 0.

.. list-table::
   :header-rows: 1
   :widths: 8 62 30

   * - Order
     - Check
     - Status
   * - 1
     - The job was aborted while it was a shadow
     - ST_ABORTED
   * - 2
     - A read of its plan or chunk tables was refused by the window or got
       an error response
     - ST_WINDOW or ST_MEM_ERROR
   * - 3
     - The plan is valid (section 6.2)
     - ST_PLAN_INVALID
   * - 4
     - The page bound is at most the scratch page count
     - ST_SCRATCH_SIZE
   * - 5
     - The page bound is at most the context's QUOTA
     - ST_QUOTA

13.2 Scratch page bound
-----------------------

The page bound is the most scratch pages the job can hold, computed from its
descriptor and plan. It uses B build rows, P probe rows, fan-out F and merge
ways M, with division rounded down. Its parts are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Job
     - Page bound
   * - On-chip join
     - B / 128 + 1, the pages of the chain log of 128-byte nodes
   * - Partitioned join
     - D(B) + X(B) + D(P) + X(P) + B / 128 + 1, where D(R) = R / 128 + F is
       the pages of one side's 32-byte partition records, X(R) = D(R) /
       1024 + F is the pages of their 4-byte page indexes, and B / 128 + 1 is
       the pages of the chain log of 128-byte nodes. The log's pages return
       to the reservation after each partition, so one log term covers all
       of them
   * - Sort of 0 rows
     - 0
   * - Sort of N rows with R = ⌈N / 16⌉ runs, R ≤ M
     - ⌈N / 256⌉ + ⌈R / 256⌉
   * - Sort of N rows with R > M
     - 2 × ⌈N / 256⌉ + 2 × ⌈R / 256⌉

A job whose checks pass waits until enough unreserved pages are free, holding
none, and then reserves its whole bound. Pages it draws later come from that
reservation, so no allocation of a running job fails.

13.3 Waits for banks and pages
------------------------------

Jobs that wait for banks are served oldest first, and so are jobs that wait
for pages. Age is the order of the requests, with the lower slot first for
requests made in one cycle. While a job waits, no later request takes the
resource it waits for, even if enough of it is free for the later request. A
bank group is the lowest aligned group whose banks are all free and swept.

14 Memory traffic
=================

14.1 Transactions
-----------------

Every request is aligned to the data beat and never crosses a 4 KiB boundary.
Reads and writes are at most 1 KiB. Partial data is
written with byte strobes. Every outstanding transaction has its own ID, so
the memory may return read data and write responses of different IDs in any
order. W beats follow AW order and may be presented before their AW, as
AXI4 allows. The manager holds at most the build's read IDs and write IDs
outstanding.

14.2 ID floors and caps
-----------------------

Each read client and each write client of the memory port has a floor and a
cap on the requests it holds, and the port keeps two counts a client: the
requests held in its floor and those held in the shared part. A request is
held from the cycle the port accepts it until its last read beat is delivered
or discarded, its write response is taken or discarded, or its refusal by the
window check is settled. A kill therefore frees none of the requests it
leaves in the port (section 15.2). The shared part of a direction is its ID
count less the sum of its floors.

A request carries the ``above_floor`` bit. The result writer, the chain log
and the match bytes give each slot a floor of their own, and they set the
bit on a request of a slot that already holds its slot floor. Every other
request, and every read, is sent with the bit at 0, and the port reads the bit only
from the result writer, the chain log and the match bytes. The port accepts a request in one of two ways:

* in the floor, when ``above_floor`` is 0 and the client's floor count is
  below its floor, or
* in the shared part, when the client's shared count is below its cap less
  its floor and the shared count of the direction, plus the part of the
  other clients' reserves that they do not hold, is below the shared part.

A request that neither rule accepts waits, and the client keeps presenting it
until it is accepted, except that a request with ``above_floor`` at 1 may be
withdrawn while it waits. Note that such a request can wait for as long as
other clients hold the shared part, and that the client's later requests
wait behind it unless it is withdrawn. The port records with each ID which count the request
was accepted into, and it lowers that count when the request is no longer
held. The requests held in one direction therefore never exceed its IDs, so
a request accepted in the floor never waits for another client to free an
ID. While the address channel accepts, a write request with ``above_floor``
at 0 from a client below its floor is accepted within 8 cycles of being
raised, whatever the other clients hold. A read client below its floor is
accepted within the same 8 cycles while the reorder blocks its read needs
are free and, for a stream read, no other read holds the block turn.

A read of a client that takes its data in request order (host interface,
scheduler, column reader and partition reader) needs one reorder block for
every 128 bytes it carries. The port reserves the blocks when it accepts the
read, and it accepts such a read only while that many blocks are free and not
reserved by an earlier read.

The blocks form two pools. The control pool holds one block for every read
that the host interface and the scheduler may hold at once (their caps below,
16 blocks on the large build and 8 on the small build), and their reads, of
64 bytes each, reserve only from it. The stream pool holds 128 blocks on the
large build and 64 on the small build for the column reader and the
partition reader. A descriptor, plan or chunk table read therefore never
takes a block that another context's column read needs, and the rules below
on blocks that are short, passing reservations and the block turn apply to
each pool alone. A control read waits for a block only while a block of a
control read that was delivered has not yet been made ready again.

A read that is short of blocks is not accepted and holds no other client's
read, so reads of the chain engine and the merge tree, which take no blocks,
and smaller reads that fit go ahead of it. Blocks freed by delivered reads
become free for reservation at one a cycle in each pool.

A stream read that is short of blocks lets at most 4 block reservations of
the other stream client pass. It then takes the block turn, and until it is
accepted no other stream read reserves blocks. A read holds the turn only
while its client may take another ID, so a read that waits for an ID holds
back no other read. Reads waiting for the turn take it in round-robin order
of their clients. A stream read short of blocks is therefore accepted at the
latest once it has seen 4 reservations pass, one turn of the other stream
client, and the return of the blocks held by reads accepted before its turn.
Control reads never ask for the turn, are never held by it, and do not count
as passing reservations.

A floor stays reserved while its client raises no request with
``above_floor`` at 0, for example because every job it serves has been
killed, and no other client can use it. While a set of clients of one
direction keep requesting with the bit at 0 and the others hold nothing, the
most requests held at once is the sum of their floors plus the smaller of the
shared part and the sum of their caps less their floors. Where the set
leaves out a client with a reserve, that reserve is taken from the shared
part first.

The floors and caps of the read clients are listed below. The shared part
holds 53 read IDs on the large build and 23 on the small build.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Read client
     - Large floor
     - Large cap
     - Small floor
     - Small cap
   * - Host interface
     - 1
     - 4
     - 1
     - 2
   * - Scheduler (plans, chunk tables)
     - 1
     - 12
     - 1
     - 6
   * - Column reader
     - 4
     - 48
     - 3
     - 24
   * - Chain engine
     - 3
     - 52
     - 2
     - 20
   * - Merge tree
     - 1
     - 54
     - 1
     - 24
   * - Partition reader
     - 1
     - 16
     - 1
     - 8
   * - Sum of floors
     - 11
     -
     - 9
     -

The host interface reads only descriptors, at most one a plan slot, and its
cap is one read a slot, so a descriptor read never waits for the return of
another slot's descriptor read. The scheduler's cap is three reads a slot,
the plan and both chunk tables, so the table reads of one slot's shadow load
never wait for an ID that another slot's load holds.

The floors and caps of the write clients are listed below. The floor of the
result writer, the chain log and the match bytes is the sum of their slot
floors, one a slot. The shared part holds 16 write IDs on the large build and
7 on the small build. Of these, the result writer has a reserve of 2 on the
large build and 1 on the small build, and no other client has a reserve.
Every other write client can therefore hold at most 14 (6) requests in the
shared part between them, and the result writer can take its whole cap.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Write client
     - Large floor
     - Large cap
     - Small floor
     - Small cap
   * - Host interface
     - 1
     - 4
     - 1
     - 4
   * - Result writer
     - 4
     - 20
     - 2
     - 9
   * - Chain log
     - 4
     - 11
     - 2
     - 5
   * - Match bytes
     - 4
     - 7
     - 2
     - 5
   * - Run writer
     - 1
     - 16
     - 1
     - 8
   * - Partitioner
     - 2
     - 18
     - 1
     - 8
   * - Sum of floors
     - 16
     -
     - 9
     -

The write IDs are spent mostly on output. A 1 KiB output burst holds its ID
for about 218 cycles (its 16 W beats, the 200 cycles after the last of them
and the port's stages), so a sort at 3.5 records a cycle keeps about 12
output writes in flight. The result writer's cap is its floor plus the
whole shared part for that reason.

The result writer divides its requests among the slots in the way the port
divides its IDs among the clients. Each slot has a floor of one request that
no other slot uses and a slot cap of the client cap less the other slots'
floors, 17 on the large build and 8 on the small build. A slot that holds no
floor request sends its next burst as its floor request, with
``above_floor`` at 0. A slot that holds its floor request sends a burst only
while it holds fewer requests than its slot cap and the writer's requests
above the floors number fewer than the client cap less its port floor (16
on the large build and 7 on the small build), and that request carries
``above_floor`` at 1. The user field carries the bit back with the
response. A request counts against its slot from its acceptance by the port
until its write response reaches the writer. The port discards the response
of a killed job, so its request stays counted until the slot clear, which
restarts the counts of the slot and comes only once the port holds none of
the slot's requests (section 15.1).

The writer offers one request at a time. Its write data follow the order in
which the port accepts its requests, so a request takes its place in the
data order only when it is accepted, and a request that waits holds no
place. A request with ``above_floor`` at 0 is held on the port until it is
accepted. A request with ``above_floor`` at 1 is withdrawn in the first
cycle in which another slot has a floor request ready, its job is no longer
live, or its own slot's floor request has returned. Floor requests are
offered ahead of requests above the floors, and the slots take turns in
round-robin order within each kind. The bursts of one slot are sent in
address order. A request above a floor can therefore wait at the port for as
long as other clients hold the shared part, but the floor request of every
other slot goes ahead of it. A slot whose floor request is ready has it
accepted once at most the floor requests of the other slots have been
accepted before it, each within the 8 cycles stated above.

The writer also gives each slot room for its results. The writer's demand
above the floors is summed over the slots. A slot adds its requests above
its floor, its closed bursts not yet accepted and its open burst, less one
while it holds no floor request and has a burst, because that burst will
take the floor. A slot has room while the sum leaves ``ROOM_BURSTS`` (5 on
the large build and 4 on the small build) of the writer's 16 (7) requests
above the floors, so while the sum is at most 11 on the large build and 3 on
the small build. The room of a slot whose job is a sort leaves
``SORT_ROOM_BURSTS`` (3 on both builds) instead, so the sum may reach 13 on
the large build and 4 on the small build while it runs. A slot also has room
while it holds no request and no closed burst, or while it holds no live
job. The room is a register that follows these counts one cycle later.

A join slot that has held requests for 1,024 cycles (``ANSWER_WINDOW``)
since its last write response has room only while, in addition, its own
demand above the floors is below ``JOIN_SHARE``. Cycles in which the slot
holds no request are not counted. That share is the join limit divided by
the number of slots and rounded up, 3 on the large build and 2 on the small
build. With every other slot held at its share the join limit therefore
still leaves the last slot 2 requests on the large build and 1 on the small
build. A response of the slot
lifts the share in the next cycle, because a join at the probe rate keeps
more writes in flight than the share allows, and the share returns once the
window has passed without a response. The slot clear sets the count to the
window, so every job starts with the share until its first response
returns. A sort slot has no share of its own, because only one sort runs at
a time and it needs about 12 writes in flight.

A slot without room takes no further beats into the hash table and no
further record beats from the merge tree, and the outer scan issues no
lookup for it. The chain engine steps no chain node that would emit a pair
of a slot without room, and it grants such a slot no log scan burst. The
node is read again once the room returns, and a node that emits nothing is
stepped as usual. The results of a join slot that are already past those
points number at most 361 result units on the large build and 157 on the
small build. These are two input beats, the dispatch window, the result
credits of every port, the stages between the table and the burst buffer,
and 33 chain pairs (the node stepped as the room falls, five nodes and one
pair in the chain engine's serializer, and the table's queue of eight chain
pairs). They fill at most ``ROOM_BURSTS`` bursts. The records of a sort
slot that are past the multiplexer's gate number at most 104 result units
on the large build and 32 on the small build (the multiplexer's record
buffer, the packer's input queue and split register, and the packer's
partial beats), and they fill at most ``SORT_ROOM_BURSTS`` bursts.

A slot's demand above the floors can therefore grow by its own figure after
its room falls, which the sum leaves free. A slot whose responses are held
reaches at most the writer's requests above the floors, and each burst it
closes is accepted once the requests of the other slots return, so it holds
no segment of the burst buffer beyond its open burst and bursts on their way
out. A slot that has room only because it holds nothing takes results until
its first burst closes, and those results leave through its floor request,
one burst for each write response. A job whose output writes wait for their
responses therefore holds back only its own results and bursts, and every
other slot keeps at least its floor of the writer's requests. A join whose
responses are held from its start stops at its share, so beside such slots
the other slots keep room while the sum stays within the limit. A join whose
responses stop after it has run with the lifted share can keep up to the
limit, and the other slots are then held to their floors as before. The results
of several join slots share the table's stages, so slots whose rooms fall
together add about one burst more each than one slot's ``ROOM_BURSTS``, and
the room counts the writer's requests above the floors, not the port's
shared part (known issues, section 6.2).

A join slot needs more than its floor for output alone. A join at the probe
target closes about one burst every 170 cycles, and each burst holds its ID
for about 218 cycles, so the slot keeps its floor request and one request
above it in flight. The partitioner and the run writer can otherwise fill
the shared part between them, and their requests return only a memory round
trip later. Without the reserve, whether a join slot's request above its
floor waits for one of those returns depends on the cycle in which the
slot's burst closes, and an event of a third context that moves that cycle
by a few cycles moves the burst by up to a round trip. With the reserve,
two of the result writer's requests above its slot floors (one on the small
build) find IDs whatever the scratch writers hold.

No cap exceeds its floor plus the shared part. With these figures the merge
tree alone can hold 54 reads, the sort target's need, and the chain engine
and column reader together can hold 60, the probe target's 47 node reads and
13 column reads of 8-byte keys.

The chain log and the match bytes each serve every join slot, and each
divides its cap among the slots in the way the port divides its IDs among
the clients. A slot has a floor of one write that no other slot uses, and the
client's port floor is the sum of its slots' floors. A slot's cap is the
client's cap less the floors of the other slots, which is 8 for the chain log
and 4 for the match bytes on the large build, and 4 for both on the small
build. A slot that does not hold its floor write sends its next write with
``above_floor`` = 0, and the port counts it in the client's floor. A slot that
holds its floor write sends its next one with ``above_floor`` = 1, and only
while the slot holds fewer writes than its cap and the client's writes sent
with ``above_floor`` = 1 number fewer than its cap less its port floor (7 for
the chain log and 3 for the match bytes on the large build, 3 for both on the
small build). The response carries back which of the two a write was.

A write is held by its slot from its acceptance by the port until its
response is taken or discarded at the port. The port discards the responses
of a killed job without passing them to the client, and a killed job's writes
therefore stay counted until the slot clear, which restarts the counts. The
slot clear comes only once the port holds no request of the job's tag
(section 15.1), when the counts agree again with what the port holds.

The writes of different slots are offered in no fixed order, and a write of
a slot at its share is not offered. A write sent with ``above_floor`` = 1 can
still wait at the port while the shared part is full. If the port has not
taken it after 8 cycles and another slot has a write below its floor ready,
it is withdrawn and offered again later, and the floor write goes first. A
join whose chain log or match byte writes wait for their responses, or are
killed while they wait, therefore holds back only its own writes of that
client, and every other slot keeps the floor of its writes.

The partitioner and the run writer each serve one job at a time. A job takes
either unit when it starts the phase that needs it and keeps it until the job
is released, which is after its last write response (section 15.1). Their
write requests are therefore those of one job. A job whose partition or run
writes wait keeps the unit, and a job of another slot waits to start its
partitioning or sort, but no running stream of another slot waits on these
writes.

14.3 Window check
-----------------

Every request is checked before it is issued, and a request that fails is
never issued. A request passes when every byte of it lies inside the window
that applies to it. Because windows are 4 KiB granular, a beat-aligned
request passes exactly when the bytes the job needs from it pass. The window
that applies to each request is listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Request
     - Window
   * - Descriptor, plan, chunk table, column, validity and output traffic
     - The granted job's window copy, outside the scratch region
   * - Completion write
     - The context's live window, outside the scratch region
   * - Scratch traffic (partitions, chains, runs)
     - Pages of the scratch region that the job holds

A failed check ends the job with ST_WINDOW, or for a descriptor read or
completion write raises a ring fault. A refused request still ends at its
client as an issued one would. A refused read delivers one beat for every beat
it names, each with the error flag set and zero data, and a refused write
takes its data and is answered with an error response. Like any response,
these are discarded once their job has ended (section 14.4).

14.4 Error responses
--------------------

An SLVERR or DECERR response to a job's read or write ends the job with
ST_MEM_ERROR after its outstanding responses have returned. A response of any
kind to a job that has already ended is discarded and changes nothing. Error
responses on ring traffic raise a ring fault (section 5.4).

15 Job end and abort
====================

15.1 Normal end
---------------

A job ends when its last output write has its response, or when it fails.
After its last phase the job flushes its output and then waits until its
slot is quiet. A slot is quiet when the memory port holds no request, read
data, write response or error event of the job's tag and every unit is idle
for the slot. The status and the rows of the completion are taken in the
first quiet cycle. An error of the job seen before then decides the status
(section 17), and no error of the job is raised after it.

Every unit that raises job errors reports them before it reports the slot
idle, so the quiet slot has seen the job's last error. The error sources are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 24 54

   * - Source
     - Status
     - Reported before quiet because
   * - Memory port
     - ST_WINDOW, ST_MEM_ERROR
     - The tag stays busy until its error event has left the port, also
       after the request that caused it is done
   * - Key normalizer
     - ST_NULL_KEY
     - The error is raised while the beat is still in the normalizer
   * - Result writer
     - ST_OUT_OVERFLOW
     - The slot stays busy until the error has left the writer
   * - Hash table
     - None
     - A failed node read, a failed log or match write and a refused
       scratch address are memory port errors of the tag. The chain engine
       drops the walk and raises nothing of its own

The completion is handed to the host interface only after every resource
the job held is free. Every resource is free within 512 cycles of the job's
last AXI response (section 15.5).

15.2 Abort
----------

A write of 1 to CTRL.ABORT clears ENABLE and ends every granted job of the
context with ST_ABORTED, in ring order:

* The active job stops issuing at once, except for result bursts the
  result writer has queued. Its bursts already issued finish, their
  responses are discarded, and its resources are freed. Its rows count the
  records handed to memory, which lie whole at the start of the buffer
  (section 15.4). They are taken when the slot is quiet.
* The shadow job never runs. It reads no column and writes no output. Its
  outstanding reads are drained, it commits when its slot is
  released and ends at once with rows 0. If its descriptor read has not yet
  returned, the completion waits for it and carries its cookie. A descriptor
  read that fails raises a ring fault instead, and that job has no
  completion. A read that meets a write of RING_LOG2 also leaves the job
  without a completion, but raises no fault (section 5.4).

Descriptors still in the ring (between SQ_HEAD and SQ_TAIL) are not touched.
They run when the context is enabled again, unless software writes
RING_LOG2 first. An abort of a context with no granted job only clears
ENABLE. An abort of one context never changes another context's output and
stalls no other context's stream for more than 32 cycles (section 19.1).

15.3 Abort against a normal end
-------------------------------

The status of the active job is fixed when its end request reaches the job
end controller. An abort that reaches the scheduler before that ends the job
with ST_ABORTED. An abort that arrives in the same cycle or later leaves the
job's own status, and it still ends the shadow job and clears ENABLE. A job
that has already met an error keeps its error status. Because the host cannot
see these cycles, a test that aborts near a job's end must accept either
outcome, with rows and output consistent with the status written.

15.4 Result bursts after a kill
-------------------------------

An abort, an error or a failed commit check kills the job. The result writer
closes the bursts of a job in address order and sends them in that order. A
closed burst whose request has been queued when the kill reaches the writer
is still sent whole. The writer queues a request only while fewer than two
queued bursts wait to be read from its burst buffer. Every later burst of the
job and the burst still open are dropped.

The records of a burst count in rows when the window check passes its
request (section 14.3). A burst that the window check refuses is not
written, and neither its records nor those of any later burst of the job
count, even where a later burst passes. The rows of a killed job are
therefore exactly the records of the bursts the memory port accepted before
its first refused burst, and they form a prefix of the job's output. An
output overflow is raised only after every record that fits has been handed
to the memory port, so its rows count every record that fits. With
ST_MEM_ERROR on an output write the bytes of that write are not defined.

15.5 Resource return
--------------------

Once the slot is quiet, the job end controller takes the end request at once,
whatever the state of the context's completion ring, and returns the job's
resources in a fixed sequence. It passes the fence (one slot a cycle),
clears the slot in every unit and releases the job's banks and scratch
pages. The page allocator returns each page list with one splice and the
unused reservation in one step, five cycles a slot. The slot is then
released and the completion goes to the pending entry reserved at the job's
grant (section 5.2). No step depends on the size of the job or waits for the
host, so every resource is free within 512 cycles of the job's last AXI
response. The pools returned
are listed below, and each is full whenever no job is active or shadow and
every unit is idle.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Pool
     - Returned
   * - Scratch pages (pool free count, per-context reserved and drawn pages)
     - Every list and the unused reservation, at the release
   * - Hash banks
     - At the slot clear, behind the fence
   * - Read reorder blocks, AXI IDs and client credits
     - As each response is taken or discarded
   * - Column reader blocks
     - As the job's stream passes each block, and the rest at the slot clear
   * - Chain engine entries
     - When the walk ends, or when the read of a killed walk returns
   * - Merge leaf blocks
     - When the leaf drains, or when the block read of a killed pass returns
   * - Result and run writer burst segments
     - When the burst is written, or at once for a dropped burst

16 Concurrent requests
======================

The outcome wherever two requests can meet on one address or resource is
listed below. "Free" means that any of the outcomes named is correct.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Requests that meet
     - Outcome
   * - Doorbell against a commit on the same context
     - The committing job is unaffected. The new descriptors are fetched at
       later grants in ring order and each runs on its own plan. Whether the
       next job is granted before or after the commit is free
   * - Register write against a grant or commit
     - A grant copies the window and weight from before any write accepted
       in its cycle, and a commit reads QUOTA the same way. A job granted
       after the write's response uses the new value
   * - Window update against a grant
     - A grant copies the live window, which changes only on a WIN_SIZE_HI
       write (section 4.5). A grant never copies a mix of old and new words
   * - Two lookups of one bucket
     - They take effect in stream order. The older write wins, an insert is
       placed after every older insert of its bucket, and a probe sees every
       older insert of its bucket. No insert and no match bit is lost
   * - Completions
     - In ring order within a context. Free across contexts
   * - Abort against a normal end
     - Section 15.3
   * - Abort of a context with a shadow job
     - The active and the shadow job both end ST_ABORTED, in ring order. The
       shadow job never runs
   * - Jobs waiting for banks or pages
     - Oldest first. No later request takes the resource while an older one
       waits (section 13.3)
   * - ENABLE and ABORT in one CTRL write
     - The abort wins and ENABLE ends at 0
   * - IRQ_STATUS clear against a new event on the same bit
     - The bit stays set
   * - Read and write of one register in one cycle
     - The read returns the value from before the write
   * - Completions of one context against a full completion ring
     - They wait (CPL_WAIT) in their pending entries and stall only their
       own context. The jobs' resources and slots are released

17 Errors
=========

Every job that fails writes a completion with its status and the rows written
so far, unless the failure is a ring fault. The outcome of each failure is
listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - Condition
     - Status
     - Outcome
   * - Plan or chunk table read refused or failed
     - ST_WINDOW, ST_MEM_ERROR
     - Ends at commit, rows 0
   * - Plan invalid
     - ST_PLAN_INVALID
     - Ends at commit, rows 0
   * - Page bound above the scratch page count
     - ST_SCRATCH_SIZE
     - Ends at commit, rows 0
   * - Page bound above the context's QUOTA
     - ST_QUOTA
     - Ends at commit, rows 0
   * - Address outside the window
     - ST_WINDOW
     - Request not issued, job ends. Rows count the output bursts accepted
       before the first refused one (section 15.4)
   * - SLVERR or DECERR on job traffic
     - ST_MEM_ERROR
     - Job ends after its outstanding responses return
   * - Null in a key column not marked nullable
     - ST_NULL_KEY
     - Job ends
   * - Output past the buffer
     - ST_OUT_OVERFLOW
     - Job ends, rows counts the records that fit
   * - Host abort
     - ST_ABORTED
     - Section 15.2
   * - Doorbell overrun, or window failure or error response on a descriptor
       read or completion write
     - None
     - Ring fault (section 5.4)

For a job that fails after it started, the records counted in rows lie at the
start of the output buffer. They are a sub-multiset of the join result, or
the first records of the sorted output. With ST_MEM_ERROR on an output write,
the bytes of that write are not defined.

18 Hash table ordering rules
============================

Two pipeline rules of the hash table come from model checking and are needed
for the bucket ordering of section 16. Each is covered by a directed test.

HT-1
   A bucket read is not issued to a bank in the cycle that bank takes a slot
   write (an insert or a match-bit write issued two cycles earlier), because
   every slot macro of the bank has one port.

HT-2
   A lookup that enters the dispatch window in the cycle an older write of
   its bucket issues waits for that write as for one already in flight.

19 Performance targets
======================

The testbench measures the targets below on the large build, with memory
latency of 200 cycles and no output backpressure unless stated. Read data
starts 200 cycles after its AR handshake, and a write response comes 200
cycles after the write's last W beat.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Target
     - Condition
   * - At least 3.0 probes a cycle
     - 64K probes against a 12K-row on-chip table, uniform keys, 25% matches
   * - At least 3.5 records a cycle at the merge root
     - Merging 64 runs, with random keys, with all keys equal and with
       presorted keys
   * - At most 32 cycles of stall
     - On any other context's stream, caused by one event of a context
       (section 19.1)
   * - All resources free within 512 cycles
     - After an aborted job's last AXI response

19.1 Isolation
--------------

An event of a context is a commit of one of its jobs with the end of the job
before it in the slot, the shadow load of one of its jobs, an abort or error
that ends its jobs, a restart between two partitions of its partitioned join,
the end of a merge pass of its sort, or a write of its window or weight. The
stall that one event causes on another context's stream is the number of
cycles in which that stream has work waiting inside the engine and moves no
beat past the last shared stage of its path while a shared stage is held by
the event or the delay is still in transit. The engine's hold signals give
these cycles (architecture, section 13), and the figure must not exceed 32
cycles for any event and any other context. At the ports the same stall is
measured as the delay of each beat of another context's stream against a run
without the event, charged from the event to 500 cycles after the completion
write of the event's job, and the 32-cycle limit binds this measure as well
as the hold count.

A job whose scratch or output writes wait for their responses is not an
event. It stops only its own streams, and the jobs of other contexts keep
moving their column reads and output writes beside it. If the held job keeps
the partitioner or the sort path, a job of another context that needs that
unit waits to start it (section 14.2). Scratch writes that fill the shared
part of the write IDs leave the result writer's reserve, so the output
bursts of other contexts' joins find IDs beside them (section 14.2). A join
whose chain walks fill the hash table's places for its slot is not an event either. The
table takes no more of that join's beats until a walk ends, and it keeps
taking those of other contexts. While one job is held in either way, the jobs of the other
contexts can still send one beat a cycle into each destination between them
(architecture, section 6). While several are held, every other job still
moves.

The column reader's block pools are shared by the slots in the same way.
Each slot keeps two blocks of each column, and while a pool has at most one
free block beyond the reservations, a freed block goes to the eligible stream
of that column that holds the fewest blocks (architecture, section 4). A
stream that holds few blocks, such as a sort's input beside a join and a
partitioned join that hold many, therefore gets its next block as soon as one
is freed, whatever the phase of the other streams.

A join's bank group is swept when a generation bump wraps it, at a grant or
at a partition restart. The job sends no build or partition read command
before its group is swept, so a sweep holds no lookup of another context.

Chain walks are not events, but the walks of every context share the hash
table's walk places and chain engine entries. A probe holds a walk place from
the time it enters the table until it is known not to walk or its walk enters
the chain engine. Each slot has a floor of both that no other slot uses and a
cap on all it holds (architecture, section 8.3), as listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15 15

   * - Resource
     - Large floor
     - Large cap
     - Small floor
     - Small cap
   * - Walk places (96 large, 24 small)
     - 8
     - 40
     - 4
     - 12
   * - Chain engine entries (64 large, 32 small)
     - 2
     - 58
     - 4
     - 28

A probe holds its place through its lookup whether it walks or not, so a
slot's lookups in flight hold places in proportion to their rate. A slot
that sends one probe beat a cycle holds at most 24 places on the large build
and 11 on the small build (hash table unit test ``iso_walk_rate``), which its
cap covers. The walk places are therefore as many as two caps and the floors
of the remaining slots. While one slot's walks hold its cap, another slot can
still take its whole cap, and its lookups enter the table at one beat a
cycle. A chain engine entry is taken only by a walk that enters the engine,
so lookups in flight hold no entry.

A context whose walks hold all that its slot may take stops only its own
lookups. The lookups and chain walks of other contexts keep entering the
hash table and the chain engine beside it.

A build whose keys fall into one bucket is not an event either. Its inserts
wait on each other in the hash table's dispatch window of 12 entries and
enter their bucket about one every three cycles. A lookup that waits on an
older write of its bucket is chained, and the table takes a slot's next beat
only while its chained lookups leave room for that beat within 4 entries
(architecture, section 8.2). A beat written with a chained lookup closes its
slot in the same cycle while its chained lookups are within two beats of
that bound. A slot therefore never holds more than 4 chained lookups, every
other slot keeps at least 8 entries, and the table takes the beats of other
contexts beside the build. The hash table unit tests
``iso_window_rate`` and ``chain_bound`` and the top-level test
``walk_beat_rate`` measure this.

The bucket scan of a right or full outer join shares the hash table's input
with the beats of other contexts and takes at most every other cycle of it
while beats wait. It reads only the groups of two buckets into which the
job's build inserted a row, in up to four banks a cycle on the large build
and one on the small build. It therefore takes the input on at most two
cycles for each build row of the job, and on at most 1,024 cycles for a
full table of 16 banks (architecture, section 8.4). The hash table unit test
``scan_marks`` counts these cycles.

The isolation tests raise the events listed below while other contexts
stream on-chip joins, partitioned joins, sorts and chain walks.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Raised as
   * - Commit
     - Jobs of every kind and join type committed back to back, jobs of zero
       rows, and doorbells timed to race the commit of the job ahead
   * - Shadow load
     - Grants into a slot whose active job streams
   * - Abort
     - Aborts of an active job alone and with a shadow job, in build, probe,
       chain walk, outer scan, partition spill, partition read-back, run
       generation and merge pass
   * - Error end
     - A window violation, an SLVERR on a column read and on an output
       write, a null key, an output overflow and failed commit checks
       (plan invalid, quota)
   * - Partition restart
     - A partitioned join of fan-out 256 with no empty partition, so that
       the generation of every bank of its group wraps once
   * - Merge pass end
     - Sorts of two and three passes
   * - Window or weight change
     - WIN and WEIGHT writes of a context while its job and other contexts
       stream
