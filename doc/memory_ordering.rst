Memory ordering and the load path
=================================

The load-store queue keeps loads and stores of one context in program order
while AXI returns reads and write responses in any order. This guide
describes how loads find their lines and trackers, then the ordering rules
and the two Murphi models that check them at the smallest size at which
requests collide. The message model follows the messages of each
instruction (AR, R, AW with its W, B, commit and flush) and treats any
message that the receiving state does not expect as an error. The pipeline
model steps the queue's tables cycle by cycle. Both are in ``dv/murphi/``.

Load path
---------

Each context's address generation walks its memory-order entries in program
order, one entry at a time. Unit-stride loads are cut into bursts of up to
four lines inside one 256-byte chunk and go straight to the read ports.
Strided and indexed loads go through the sorter in groups of up to 16
element addresses, aligned to 16 element numbers of one micro-op, at one
group per cycle.

At the start of a strided load, address generation forms the first 15
multiples of the stride and the offset of the first group, one add each per
cycle, so no multiplier is needed. After that it adds the multiples to the
group's base address in one cycle and checks the window and alignment of
all 16 elements in the next.

The reservation station bank of every lane group sends the index rows of an
indexed micro-op to the load-store queue as ``XferIndex`` transfers. Each
step is sent when the row it reads is ready in that lane group, and the
steps of one context go out in dispatch order. The queue keeps the index
rows of up to ``IdxJobSlots`` micro-ops per context in the index RAMs of
each lane group, and a bank starts the rows of a micro-op only when the
queue has freed a slot for that context (``lsq_rs_idx_free``). The index reader picks
a context whose next group has all its rows, reads the group's 16 indices
in one cycle, adds the base to each index in the next cycle, and checks the
window and alignment in the cycle after. In the large build one row holds
the whole group, and a row of EEW 32 holds two groups. A small-build row
holds only 4 (EEW 64) or 8 (EEW 32) indices, so each lane group keeps its
rows in four RAMs by row number modulo 4, and the 4 or 2 rows of a group
are read from separate RAMs in the same cycle. A group can only start once
its last row has arrived, so a small-build gather whose rows are still
being sent takes a group every 4 cycles (EEW 64) or every 2 cycles
(EEW 32), which is the rate at which the lane groups send its indices.

A masked load never issues early. Its micro-ops wait for their mask bits
from the cross-lane unit, and masked-off elements are dropped from their
groups before the window check, so they neither fault nor take a line. A
masked unit-stride load is walked as a strided load with a stride of one
element. Whole-register loads are unit-stride loads of n x VLEN / EEW
elements, and a ``vlm.v`` is a unit-stride load of bytes from any address.
Index rows of stores travel the same transfer path but go to the store data
slots, and they take no index slot.

Elements are checked in ascending element order. The first element that
lies outside the window or is not aligned to its EEW cuts its group there,
and no later element of the instruction is requested. The element becomes
the instruction's fault, with vstart at that element, unless a lower one
has already faulted. An R response with SLVERR or DECERR is a fault at the
lowest element its line serves.

A unit-stride load knows its byte range when its descriptor arrives, and it
starts only when no older unfinished store or fence of its context meets
that range. A strided or indexed load starts at once, and each of its
sorted groups takes its range from the sorter's lowest and highest address.
The group records the older stores and fences that the range may meet:
unit-stride stores whose range overlaps it, every strided or indexed store
(its range is not known), and every fence. The group sends no request while
any of them is unfinished.

Behind the sorter, sorted load groups of every context wait in one RAM,
``SortBufDepth`` (32) groups per context. A group enters the sorter only
while the context's groups in the sorter and in this buffer number fewer
than 32, so the sorter never stalls. The depth covers the time from a
group's address generation to its last request, about 18 cycles, with room
to spare. Each cycle a context sends up to one
request per port from its oldest group: the lowest line of that port that
is still waiting, paired with the next line as a two-beat burst when that
line follows in the same chunk. A request lists the elements it serves and
the word of each element in its line.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
     - Where
   * - Group width
     - 16 element addresses, aligned to 16 element numbers
     - ``SorterWidth``
   * - Index slots per context
     - 4 micro-ops
     - ``IdxJobSlots``
   * - Index RAMs per lane group
     - 1 (large build), 4 by row number modulo 4 (small build)
     -
   * - Sorted groups per context
     - 32
     - ``SortBufDepth``
   * - Lines per request from a sorted group
     - 1, or 2 adjacent lines of one chunk
     -

Read trackers
-------------

A read tracker is allocated in the cycle its AR issues. Each port picks a
context by weighted deficit arbitration with cost in beats, among contexts
whose oldest queued request fits within their minimum and cap
(``rdtrk_min``, ``rdtrk_cap``). A request counts as early when its micro-op
has not been dispatched at the time it reaches the head of its context's
queue, not when it was queued, and an early request never takes the last 8
trackers of its context's minimum. Requests of one context reach the ports
in program order, and rename is in order within a context, so a dispatched
request is never queued behind an early one of its own context.

A request that fits its own cap but finds too few free shared trackers
claims the shared pool, as rename does for its shared pools. While the claim
stands, no context with less credit takes a shared tracker on that port, so
trackers freed one at a time collect until the waiting burst fits. Requests
inside a context's own minimum are never held back. Without the claim,
single-beat gather lines take every freed tracker, and a 4-beat burst of a
context with more credit waits until the gathers stop.

Run ``early_dispatched_deadlock`` (every context) and
``early_dispatched_deadlock_two`` (two contexts) to check this. Each context
runs three rounds of an index load, a gather at LMUL 8 and two LMUL 8
unit-stride loads issued early, with read-tracker minimums of 8, caps that
let one context take the whole shared pool, and memory latency between 40
and 300 cycles. Every context must finish within 60,000 cycles.

Throughput
----------

``rate_gather_strided`` (``dv/tests/list_gather.txt``, run by
``make test-sim``) measures the sorter input with 40-cycle memory and
every ready high. Each access starts after the one before has completed. The
test counts the cycles in which the sorter takes a group, from each access's
first group to its last, and fails below 90%. A small-build gather takes a
group only as fast as its index rows arrive, so its rate stays near 25%,
and the test's ``gather_group_rate`` check is a listed known issue on the
small build.

.. list-table::
   :header-rows: 1

   * - Access
     - Groups
     - Cycles
     - Rate
   * - ``vluxei64.v`` at LMUL 8, two lines per group (large build)
     - 32
     - 32
     - 100%
   * - ``vlse64.v`` at LMUL 8, stride 8 (large build)
     - 32
     - 32
     - 100%
   * - ``vluxei64.v`` at LMUL 8, two lines per group (small build)
     - 8
     - 29
     - 27%
   * - ``vlse64.v`` (small build)
     - 8
     - 8
     - 100%

Running the models
------------------

You need the Debian package ``rumur`` and a C compiler. Run::

   dv/murphi/run.sh

The script generates each checker under ``build/murphi/``, compiles it with
``-O2 -mcx16``, runs it, and fails if a model reports an error or does not
finish within ``MODEL_TIMEOUT`` seconds (600 by default). Each checker's
output, with the trace of any error, is kept in ``build/murphi/<model>.log``.
``make model`` calls the script. It is not part of CI.

Rules checked
-------------

The rules below refine Memory ordering in the interface specification.

#. A load (early or dispatched) requests a line only when no older store or
   fence of its context is unfinished with an overlapping or unknown range.
   A store is finished when its last B response has returned, and a fence
   when it has completed.
#. A store writes memory only after it commits. Committed stores drain in
   commit order, and the groups of one store drain in element order.
#. A write burst waits while an earlier write of its context with
   overlapping bytes has no B response. This includes earlier groups of the
   same store, so the highest element wins across the whole instruction.
#. A fence completes only when every older load of its context has its data
   and every older store its last B response.
#. A flush clears the flushed context's uncommitted work only. Committed
   stores keep their order entries and holds and drain to their last B.
   Reads already on AXI complete and their data is dropped.
#. A read or write tracker and a store data slot belong to one context. No
   context holds more than its minimum plus its cap, and no allocation takes
   a resource that another context's unused minimum depends on.
#. An early load never takes a read tracker that would leave its context
   with fewer than the early-load reserve for dispatched requests. Within a
   context a dispatched request that can issue wins over an early one.

Each model checks these properties in every reachable state:

.. list-table::
   :header-rows: 1

   * - Property
     - Message model
     - Pipeline model
   * - A load returns the latest older store of its context to its bytes
     - yes
     - yes
   * - After all instructions finish, memory holds the last write of each
       byte (highest element of the last store)
     - yes
     - yes
   * - No load is on AXI while an older write of its context to the same
       bytes has no B (computed from the real addresses, not the queue's
       ranges)
     - through the data check
     - yes
   * - Two writes of a context to the same bytes are never in flight together
     - through the data check
     - yes
   * - A fence completes only after its older loads and stores
     - yes
     - not modelled
   * - A flush leaves the other context's state and trackers unchanged
     - yes
     - not modelled
   * - A write request carries the bytes of one context
     - yes
     - not modelled
   * - A tracker or slot is owned by exactly the request that uses it, and
       minimums are respected
     - read IDs only
     - yes
   * - Every instruction completes (no deadlock)
     - yes
     - yes

A deadlock is a reachable state other than the finished one from which no
rule makes a change. Every change in either model moves a request forward
or spends one of a bounded number of flushes and errors, so the state graph
has no other cycle and this check also covers livelock. It does not cover
starvation by an unfair arbiter.

Message model
-------------

Context 0 runs every program of three instructions drawn from the list
below (343 programs). Context 1 runs a fixed program, a store of two bytes,
an illegal instruction and an early load. Each context owns two bytes of one
shared line, so the contexts' requests meet on the same line and the same
read IDs.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Behaviour
   * - Early load of byte 0
     - May send its AR before rename, data waits until dispatch
   * - Early load of byte 1
     - Same, with no overlap against a store of byte 0
   * - Dispatched load of both bytes
     - Sends its AR after rename
   * - Store, two groups to byte 0
     - Element 1 must win, the second burst holds on the first
   * - Store, one group to bytes 0 and 1
     - One burst
   * - Fence
     - Completes on older data and B responses
   * - Illegal instruction
     - Traps at commit and flushes the younger instructions, which are
       then decoded again

The memory may return any outstanding R or B in any order, and performs a
read at its R and a write at its B, which covers every order of overlapping
requests in flight. One R or B in the whole run may carry SLVERR. An R error
makes the load trap at commit. A B error sets the context's error flag and
leaves memory unwritten, and the data check then skips the bytes of that
store. There are three read IDs, shared by both contexts.

Pipeline model
--------------

Context 0 runs a scatter, a gather and an early unit-stride load of line 0.
Context 1 runs a unit-stride store to line 1 and an early load of line 1.
The scatter and the gather have two sorter groups of one element each, and
every assignment of their elements to two lines is checked (16 start
states). Each cycle the memory may return one R and one B, and rename may
take one micro-op of either context or none.

.. list-table::
   :header-rows: 1

   * - Table
     - Size in the model
   * - Read trackers
     - 3 (minimum 1 a context, cap 1, early-load reserve 1)
   * - Write trackers
     - 2 (minimum 1 a context, cap 0)
   * - Store data slots
     - 4 (minimum 2 a context, cap 0, a scatter takes 2)
   * - Sorter
     - 2 stages, one group a cycle
   * - Load and store buffers behind the sorter
     - 1 group each, per context
   * - Write staging
     - 2 one-beat buffers
   * - Memory-order entries
     - per instruction, with the scatter's range unknown until both its
       groups are sorted, then its lowest and highest line

A request takes its tracker in the cycle its AR or AW issues. A burst is
checked against the holds before it takes a write tracker, and takes a
staging buffer after its AW, so staging holds only bursts that can drain.
W beats follow AW order. The return crossbar moves one returned line a cycle
whose micro-op has been dispatched. Every decision in a cycle reads the
registers as they were at the start of the cycle, so nothing freed in a
cycle is taken again in the same cycle.

Decisions where the architecture is silent
------------------------------------------

.. list-table::
   :header-rows: 1

   * - Question
     - Rule taken
   * - How a flush drops reads still on AXI
     - The tracker stays allocated and is marked dropped. The R frees it
       and its data is discarded. The epoch is not compared at the R (see
       `Counterexamples`_).
   * - What "has its data" means for a fence
     - The R of every line has returned into its tracker. Delivery to the
       lane groups is not waited for.
   * - Drain order
     - Committed stores drain in commit order, and groups of one store in
       element order. A group is not sent before the earlier groups of its
       store have been sent.
   * - Where sorted groups wait
     - Each context has a load buffer and a store buffer behind the
       sorter. A group enters the sorter only when its buffer has room,
       counting groups already in the sorter, so the sorter never stalls
       and a scatter's drain passes a gather that waits on that scatter.
   * - Sorter arbitration
     - When a drain group and a load group both wait, the sorter takes
       them in turn.
   * - Range of a scatter
     - Unknown until every group of the store has been sorted, then the
       lowest to the highest address. Loads of the context wait while it is
       unknown.
   * - Early-load reserve
     - An early request is sent only if the context can still obtain the
       reserve afterwards within its minimum and cap. A dispatched request
       wins only in a cycle where it can issue.
   * - A held burst
     - It waits in its store buffer without a tracker or staging buffer.
   * - A B error
     - Memory is treated as unwritten. Loads of those bytes are not
       checked, because the architecture gives their value no guarantee.

Counterexamples
---------------

.. list-table::
   :header-rows: 1

   * - Model
     - Trace
     - Rule for the design
   * - Message
     - Context 0 runs an illegal instruction, a second illegal instruction
       and an early load. The early load sends its AR. Both illegal
       instructions commit and flush, and each flush toggles the one-bit
       epoch back to the value the AR was sent with. The old R then returns
       with a current epoch while the decoded-again load has sent no AR,
       and is taken as its data.
     - A flush marks every read of the context still on AXI as dropped in
       its tracker, and an R for a dropped tracker frees the tracker and is
       discarded. Any compare of epochs at the R aliases once a read
       outlives as many flushes as the epoch has values, because the number
       of flushes during one read has no bound.
   * - Pipeline
     - With the sorter admission check removed, a gather's second group
       leaves the sorter while its first still waits in the load buffer for
       the scatter ahead of it.
     - A group enters the sorter only when its context's buffer for that
       kind of group has room, counting groups in the sorter. With a sorter
       output that stalls instead, the scatter's drain could not pass and
       the context would deadlock.

No other counterexample was found with the rules above.

Tests
-----

Each counterexample is a case that the testbench must run.

.. list-table::
   :header-rows: 1

   * - Stimulus
     - Expected outcome
     - Test
   * - Core 0 issues an illegal instruction followed by ``vle64.v`` of
       line A, which goes out early. The memory model holds that R. After
       the trap-acknowledge the core writes a new value to A with
       ``vse64.v``, issues another illegal instruction, and after the second
       acknowledge issues ``vle64.v`` of A again. The held R is released
       after the second flush, before the new R.
     - The last load returns the stored value. The held R is dropped, its
       tracker is freed, and every read ID in flight stays unique.
     - ``stale_read_two_flushes``
   * - Core 0 issues ``vsoxei64.v`` with at least two sorter groups and a
       duplicate index across groups, then ``vluxei64.v`` of the same
       table, with B responses delayed and returned out of order. Core 1
       runs strided loads at the same time.
     - The test finishes under the watchdog. The gather returns the
       scatter's data with the highest element winning on the duplicate,
       and core 1's loads are not held by core 0's scatter.
     - Not run yet, because indexed accesses are not built.

Sizes and run times
-------------------

Measured with ``dv/murphi/run.sh`` on an 8-thread host. Generating and
compiling both checkers adds about 25 seconds.

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
   * - Message
     - 14,129,874
     - 57,705,893
     - 76 s
   * - Pipeline
     - 463,052
     - 1,996,629
     - 44 s

What the models leave out
-------------------------

The message model leaves out:

* tracker minimums, caps and the early-load reserve (the pipeline model
  has them)
* more than one line or port, loads of more than one line, and the W
  channel
* stores that fault on the window part way through, fault-only-first loads
  and masks
* the sorter, so duplicates inside one group are taken as merged by it

The pipeline model leaves out:

* flushes, traps and R and B errors (the message model has them)
* fences
* rename stalls on registers, RS entries and the ROB, so the deadlock that
  the early-load reserve prevents cannot form, and only the reserve's
  ownership rules are checked
* weighted deficit arbitration, replaced by alternating turns
* sorter traffic of context 1, multi-beat bursts and the W-before-AW
  allowance of the AXI ports
* the transfer rows of a store, whose data is taken as copied at rename

Store path
----------

A store writes memory only after it commits. Until then its data waits in
the store data buffer, and after commit each context drains its own stores
through its own drain engine, so that a context whose writes wait never holds
up the stores of another context.

Store data slots
~~~~~~~~~~~~~~~~

A slot holds one vector register. Every lane group writes its row slices of
a slot through transfer rows (``XferStore``) before commit. The data sits in
one RAM per lane group behind ``sph_ram_1r1w``, with a read latency of one
cycle. Rename takes slots as listed below, and every enabled context must
have a minimum (``sdb_min``) of at least 3 slots, so that its oldest indexed
store always fits.

.. list-table::
   :header-rows: 1

   * - Micro-op
     - Slots
     - What fills them
   * - Unit-stride, strided, whole-register or mask store
     - 1
     - 4 data rows from every lane group
   * - Indexed store, index group of 2 or 4 rows
     - 2
     - data rows and index rows
   * - Indexed store, index group of 8 rows (index EEW 64 at SEW 32)
     - 3
     - data rows, and 4 index rows into each index slot

Rename dispatches a store only when the context's slot credit covers every
slot of the micro-op. The store on the registered dispatch stage counts as
held and its slots as taken, and it takes nothing if its context is flushed
in that cycle. The lane groups send index rows before data rows, but the
buffer tells the two kinds apart, so their order does not matter. Index rows
(``XferIndex``) of one micro-op are placed in the order in which each lane
group sends them, so the RS bank must send them in ascending row order. A masked store also waits for its mask bits on ``xlu_all_mask``. A
micro-op is reported complete when its data rows, its index rows and its
mask have all arrived and its window check has passed or found its fault. A
flush frees the slots of every uncommitted store of the context at once.
Committed stores keep their slots until they have drained.

Window check of stores
~~~~~~~~~~~~~~~~~~~~~~

Stores follow the window and alignment rule of loads. Elements are checked in
ascending order, masked-off, prestart and tail elements never fault, and the
lowest faulting element of the instruction becomes its fault. Every store
micro-op is checked before it is reported complete:

* A unit-stride store is checked from its descriptor, as a unit-stride load
  is.
* A strided store is walked by its context's address generation in program
  order, 16 elements a cycle, exactly as a strided load, except that its
  groups stop after the check and never reach the sorter. A strided store
  micro-op is reported only once address generation has passed it.
* An indexed store is checked on the index rows in its store data slots by
  the check engine of the store data buffer, which all contexts share. Each
  context queues its indexed store micro-ops for the check in dispatch
  order, and the head of the queue is ready once its slots hold every index
  row and, for a masked store, its mask. Every cycle the engine picks one
  ready context by weighted deficit arbitration (cost one part, the
  context's ``weight`` and ``burst_credit``) and reads one part of that
  context's next index row. It adds the base to each index in the next
  cycle and checks the window and alignment in the cycle after. A part is
  ``NumLanes`` indices, so a row of EEW 64 is one part and a row of EEW 32
  is two. Parts of one context follow each other without a gap, and the
  next micro-op of a context starts in the cycle after the last part of the
  one before it, so the engine checks one part a cycle while any context
  has a part ready. The engine reads its own copy of the slot RAMs, so the
  drains never wait for it.

A fault lowers the fault element in the instruction's memory-order entry. The
micro-op that holds the element reports the fault, commits, and traps with
vstart at the element. Its drain writes only the elements below the fault,
and the younger micro-ops are flushed with their slots, so no element at or
above the fault is written.

This check is the only one. The drain writes every active element below the
fault and does not read the window again, so a bound lowered after the check
neither drops an element nor raises an error. A window write therefore
applies to the store elements whose check starts after it, as it applies to
the load elements whose address is generated after it.

Drain
~~~~~

Each context drains its committed micro-ops in commit order through its own
drain. The slot RAMs hold three copies of every row, written together: one
for the window check, one for the drains' data reads and one for their index
reads. A drain read returns ``GroupRows`` consecutive rows of one slot, the
128 bytes of a group of 16 elements at SEW 64 (``GroupRows`` is 1 in the
large build and 4 in the small build). Every cycle the drains' read port is
granted to one context by weighted deficit arbitration (cost one read, the
context's weight and burst credit), and the grant reads a data span and an
index span together.

* Unit-stride, whole-register and mask stores go through the line cutter.
  It cuts the bytes of the micro-op into bursts of up to 4 lines that stay
  inside one 256-byte chunk, reads each row that the burst covers once and
  sets a strobe for every byte that is active (inside ``vstart`` to ``vl``
  and, for a masked store, with its mask bit set). The rows of one burst
  after another are read back to back. A ``vsm.v`` is active from its byte
  vstart to ceil(vl / 8), and a ``vs<n>r.v`` from its byte vstart to the
  end of its group, whatever vl is.
* Strided and indexed stores stream groups of 16 aligned element numbers.
  Each granted read forms one group: the drain takes the group's data and
  indices from the read in the next cycle, adds the base to each index (or
  takes the strided addresses, which step by 16 times the stride every
  group), and in the cycle after drops masked-off, prestart and tail
  elements and queues the group for the sorter in store mode. Groups of
  one micro-op and of the next strided or indexed micro-ops follow each
  other one a cycle. The drain never waits for a group's sorted output
  before it reads the next group.
* A burst without any strobe is not sent, and a group without any element
  is not sorted. An all-masked store therefore produces no AXI traffic.

Behind the sorter every context has a store group buffer of
``StGroupDepth`` (16) groups, and the drain keeps each group's data in a
data buffer of the same depth until the line poster takes the group. A
drain requests the read port for a group only while both of these hold:

* fewer than 16 of its groups have been read and not yet taken by the
  poster, so every group that enters the sorter has its place behind it and
  the sorter never waits for a drain;
* its groups in stages 1 and 2 and in its sorter queue number fewer than
  ``StQueueDepth`` (4), so stages 0 to 2 and the queue never hold more than
  4 groups together and the group being read always finds room in the
  queue.

A drain that rarely wins the sorter intake therefore stops reading once 4 of
its groups wait in front of the sorter, and it starts again in the cycle
after the intake takes one. No group is dropped and stages 1 and 2 never
stall.

.. list-table:: Drain stages of one group
   :header-rows: 1

   * - Cycle
     - Stage
   * - 0
     - Read grant, data and index span
   * - 1
     - Data and indices taken, base added (or strided addresses taken)
   * - 2
     - Active elements marked, group queued for the sorter (4 groups a
       context)
   * - 3 or later
     - Sorter intake, when the context wins it (see the sorter in the
       microarchitecture guide)
   * - intake + 13
     - Sorted group written to the store group buffer

The line poster of a context holds up to three sorted groups and works on
the oldest two. In each cycle it sends at most one line to each port's offer
queue: for each port, the lowest line of that port not yet sent, from the
oldest group that still has one. A line is one single-beat burst built from
the line's members, so duplicate addresses keep the highest element. A
group's place is freed when all its lines have been sent. A group that
falls in one or two lines of different ports therefore leaves in one cycle,
and a group of distinct lines keeps both ports busy, because a port that has
sent its lines of the oldest group goes on with the next group.

Each drain has an offer queue of three bursts per port. The port sees the
first two entries, so it grants a drain's bursts on consecutive cycles, in
queue order. Within a context the drain's writes reach each port in program
order: the lines of one group in ascending address, groups in element
order, and micro-ops in commit order. A burst of the line cutter waits
until every group of older micro-ops of its context has left the sorter and
the store group buffer, because the byte holds below see only writes that
already wait for their B.

A store stays unfinished from its commit until its last B response, with
no gap while its writes move from the drain to the write ports. The
memory-order queue of the context keeps two counts for every store entry:
its drained micro-ops and its bursts in flight. A burst is counted from the
cycle it enters an offer queue until its B response. A unit-stride,
whole-register or mask micro-op is counted as drained when the line cutter
has placed its last burst in an offer queue. A strided or indexed micro-op
is counted as drained only when every line of its last group has entered an
offer queue, which the line poster reports once it retires that group.
Its groups are therefore covered from their drain read, through the sorter
and the store group buffer, until their lines are counted as bursts. The
store is finished when all its micro-ops are drained and no burst of it is
in flight.

You can observe the rule at the ports. The range of a strided or indexed
store is unknown to the loads, so a younger load of the same context,
whatever its range, sends no AR until the B response of the store's last
write has returned, and a younger fence of the context completes only after
that B. With reads and B responses at the memory model's shortest latency,
a ``vsuxei64.v`` of one group to line X followed by a ``vle64.v`` of line X
must return the stored data. ``sph_lsq_drain_check`` asserts that a store
counted as finished has no group between its drain read and the offer
queues, and ``sph_lsq_drain_grp_check`` asserts that the sorter queue never
overflows and that no group is read without room for it.

A flush of the context leaves the drain alone, because everything in it
belongs to committed stores. The drain's reads, its groups in the sorter,
the store group buffer, the offer queues and write staging are never
dropped on an epoch check, and they do not raise ``lsq_ctu_stale``, so a
draining store neither loses elements nor holds off the context's next
trap (see Work of the old epoch around a flush in the microarchitecture
guide). The store
finishes with its last B response as it would without the flush.

Write ordering
~~~~~~~~~~~~~~

Each write tracker records the chunk of its burst and a mask of the 4-byte
words that the burst writes (64 bits for the 256-byte chunk). A burst is held
while any write tracker of its own context on the same port has its B
outstanding and shares a word with it. This covers earlier stores and also
earlier groups and micro-ops of the same store, so the last element wins
across the whole instruction. Because every element of the subset is 4 or 8
bytes and aligned, the word mask is exact for elements. The bytes of
``vsm.v`` are held per word, which only adds a wait. Writes of different
contexts are never held against each other. A held burst keeps its drain
waiting, and only that context's drain.

A store micro-op is finished when its last B response has returned, and a
fence completes when every older store of its context is finished. A B
response with SLVERR or DECERR raises the context's imprecise store error
with the start address of the burst.

Write trackers and staging
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port picks among the contexts whose head burst is not held by weighted
deficit arbitration with a cost of one per beat, the context's weight and
its burst credit. A context takes a tracker only while it holds fewer than
its ``wrtrk_min`` plus ``wrtrk_cap`` trackers on that port and the free
trackers still cover every other enabled context's unused minimum. A context
that waits only for a shared tracker keeps gaining credit. The tracker is
allocated in the cycle in which the port loads the AW register, before the
burst takes room in staging.

The hold check is worked out one cycle ahead for both entries of each
offer queue, against the trackers as they were at the start of that cycle.
When the port grants the head in a cycle, the next entry becomes the head
with its own hold, and it is also held if it shares a word with the burst
just granted, whose tracker is not yet in the check. A burst is granted
only after it has been in the queue for a cycle, so its hold is always
known.

Staging is one RAM of 8 beats per port behind ``sph_ram_1r1w``, used as a
ring in AW order. A granted burst takes as many beats as it has, so a 4-beat
burst fills while another drains on W (double buffering), and single-beat
bursts of a scatter can stand 8 deep. The burst is copied into the ring one
beat a cycle from a copy register, which frees the drain's offer at the
grant. W sends a beat once it has been copied and the AW of its burst has
been issued, one beat a cycle without a gap between bursts.

Store path tests
~~~~~~~~~~~~~~~~

The tests are in ``dv/tests/list_scatter.txt``. Strided, masked and indexed
stores run with the reference model's ``mem_extended_legal`` switch set.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``drain_independent``
     - Context 0 stores line A twice. The memory model holds the B of the
       first write for 300 cycles. Once that write is held, context 1 starts
       a load, three stores and a fence. Memory latency is 40 to 80 cycles.
     - Context 1's fence completes within 300 cycles of its start and before
       the held B is released. Line A sees exactly two writes, the second
       after the release, and context 0's fence completes after it.
   * - ``scatter_chunk_overlap``
     - ``vsoxei64.v`` of 16 elements to 16 distinct lines of four chunks in
       random order, then 16 equal indices.
     - More than one AW is outstanding on a port at once, the equal indices
       give exactly one write, and memory matches the reference (element 15
       wins).
   * - ``scatter_strided``
     - Strided stores at SEW 32 and 64, LMUL 1 to 4, random vl and strides
       (negative and zero included).
     - Memory matches the reference.
   * - ``scatter_masked``
     - Masked unit-stride, strided and indexed stores at both SEWs, then
       all-masked unit-stride, strided and indexed stores.
     - Memory matches the reference, and the all-masked stores give no AW.
   * - ``scatter_indexed``
     - Ordered and unordered indexed stores at SEW 32 and 64 with index EEW
       32 and 64, with repeated indices.
     - Memory matches the reference.

The drain's rates are measured in the testbench. ``sph_drain_rate_probe``
records every store group that the sorter takes, and the test counts them
from the first to the last group of each store. The W rate counts each
port's W beats from its first to its last beat. In these tests the stores
wait behind a load whose line the memory holds for 1,500 cycles, so their
data, indices and window checks are in before the first one commits and the
drain alone sets the rate. Reads take 40 cycles and B responses 20, so that
a context's write trackers (52 a port in the large build, 28 in the small
build) cover one single-beat burst a cycle.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``scatter_rate``
     - A ``vsuxei64.v`` and a ``vsoxei64.v`` at SEW 64 and LMUL 8, each
       group of 16 indices falling in one or two lines.
     - The sorter takes a group in at least 90% of the drain's cycles, and
       memory matches the reference.
   * - ``scatter_lines_rate``
     - A ``vsuxei64.v`` at SEW 64 and LMUL 8 to distinct lines.
     - Each port's W channel sends a beat in at least 90% of the drain's
       cycles, and memory matches the reference.
   * - ``strided_store_rate``
     - A ``vsse64.v`` at LMUL 8 with a stride of one line.
     - Each port's W channel sends a beat in at least 90% of the drain's
       cycles, and memory matches the reference.

The store path also has a testbench of its own (``dv/unit/store``), which
``make test-store`` runs on both builds in both simulators. It connects the
store data buffer, one drain, the sorter intake, the sorter and the write
ports, and sends 60 random stores: unit-stride, strided and ordered and
unordered indexed, at SEW 32 and 64 and index EEW 32 and 64, LMUL 1 and 2,
with random vl, vstart, masks (all-masked ones included), strides and
repeated indices. It sends the transfer rows and masks itself, commits each
micro-op once the buffer reports it complete, and answers writes with B
responses in random order, writing memory only at the B. Its reference
writes the active elements in ascending order. Memory must match the
reference byte for byte, and an all-masked store must produce no AW.

It then sends 16 indexed stores of 128 elements at SEW 32 (LMUL 4 in the
small build, LMUL 2 in the large build) from the drain's context at weight 1
and burst credit 1, while every other context offers a strided load group
to the intake in every cycle at weight 8. Each store is committed whole
before the drain may take it, so its 8 or 16 groups wait at once. After
every second of these stores is released, the testbench flushes the drain's
context in the cycle after the intake takes one of the store's groups, so
the flush meets groups in the drain, the sorter and the store group buffer.
The test fails if the sorter queue is never full, if the loads take fewer
than four times as many intake grants as the drain, or if memory differs
from the reference. ``sph_lsq_drain_grp_check`` runs throughout.
``sph_lsq_drain_check`` needs the memory-order queue, which this testbench
does not contain, so it runs in the top-level tests only. ``make
test-store`` gave these counts in the simulator with seed 1:

.. list-table::
   :header-rows: 1

   * - Build
     - Intake grants to the drain
     - Intake grants to loads
     - Cycles with the sorter queue full
     - Flushes
   * - Small
     - 126
     - 3,904
     - 36
     - 8
   * - Large
     - 252
     - 6,049
     - 6,005
     - 8

On both builds, in the simulator and in Verilator, ``drain_independent``
passes. In the large build context 1's fence completes 175 cycles after its
start (seed 1). The four other tests are listed in
``dv/tests/known_issues.txt`` until strided, masked and indexed stores
decode.
