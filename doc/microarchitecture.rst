Sphene-VPU microarchitecture
============================

Sphene-VPU renames vector instructions per context, cracks them into one
micro-op per vector register, and executes the micro-ops out of order on the
lane groups, the cross-lane unit (XLU) and the load-store queue (LSQ). A
reorder buffer per context commits them in order. This guide describes the
units and the channels between them. Every type named here is in ``sph_pkg``,
and every port in the unit modules uses the name
``source_destination_meaning``.

Builds
------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large
     - Small
   * - Contexts (``NumCtx``)
     - 4
     - 2
   * - Lane groups x lanes (``NumLg`` x ``LanesPerLg``)
     - 4 x 4
     - 2 x 2
   * - VLEN
     - 4096
     - 1024
   * - Physical registers
     - 4 x 40 private + 32 shared
     - 2 x 40 private + 32 shared
   * - AXI ports, read and write trackers per port
     - 2, 128, 64
     - 1, 64, 32
   * - Store data slots (one register each)
     - 32
     - 8

The build is chosen by the file list: ``rtl/sph_vpu_small.f`` defines
``SPH_BUILD_SMALL`` before the package. Both builds have 4 rows per vector
register, 16 RS entries per bank, a ROB of 32 micro-ops and an instruction
queue of 16 per context.

Physical registers ``40c`` to ``40c+39`` are context ``c``'s private
registers, and ``SharedBase`` (``40 x NumCtx``) to ``SharedBase+31`` are
shared. At reset architectural register ``v`` of context ``c`` maps to
physical register ``40c+v``.

Instruction subset
------------------

The subset below runs in this release, at SEW 32 and 64 and LMUL 1 to 8.
Every other instruction traps as an illegal instruction at commit, in program
order, and so do the cases decode rejects: SEW or EEW other than 32 and 64,
fractional or reserved LMUL, an EMUL (LMUL x EEW / SEW) outside 1 to 8, a
register group not aligned to its LMUL or EMUL, a masked operation whose vd
overlaps v0, any vector instruction while vill is set, and any FP instruction
(``vfmv.v.f``, sign injection and ``vfclass.v`` included) while ``frm`` holds
a reserved rounding mode (5 to 7). Encodings that RVV reserves, such as
``vmv.v.v`` or ``vid.v`` with a nonzero vs2 field, trap as well.

.. list-table::
   :header-rows: 1

   * - Class
     - Instructions
   * - Configuration
     - ``vsetvli``, ``vsetivli``, ``vsetvl``, CSR accesses to ``vstart``,
       ``vl``, ``vtype``, ``vlenb``
   * - Memory
     - ``vle32.v``, ``vle64.v``, ``vse32.v``, ``vse64.v``, ``vlse32.v``,
       ``vlse64.v``, unmasked
   * - Integer
     - ``vadd``, ``vsub``, ``vrsub``, ``vand``, ``vor``, ``vxor``, ``vsll``,
       ``vsrl``, ``vsra``, ``vminu``, ``vmin``, ``vmaxu``, ``vmax`` in the
       ``.vv``, ``.vx`` and ``.vi`` forms that RVV defines, masked or not
   * - Integer multiply
     - ``vmul``, ``vmulh``, ``vmulhu``, ``vmulhsu``, ``vmacc``, ``vnmsac``,
       ``vmadd``, ``vnmsub`` (``.vv``, ``.vx``), masked or not
   * - Moves
     - ``vmv.v.v``, ``vmv.v.x``, ``vmv.v.i``, ``vfmv.v.f``, which RVV
       defines unmasked only, and ``vid.v``, masked or not
   * - Floating point
     - ``vfadd``, ``vfsub``, ``vfmul``, ``vfmacc``, ``vfnmacc``, ``vfmsac``,
       ``vfnmsac``, ``vfmadd``, ``vfnmadd``, ``vfmsub``, ``vfnmsub``,
       ``vfmin``, ``vfmax``, ``vfsgnj``, ``vfsgnjn``, ``vfsgnjx`` (``.vv``,
       ``.vf``), ``vfrsub.vf``, masked or not
   * - Floating point, unary
     - ``vfclass.v``, ``vfcvt.xu.f.v``, ``vfcvt.x.f.v``,
       ``vfcvt.rtz.xu.f.v``, ``vfcvt.rtz.x.f.v``, ``vfcvt.f.xu.v``,
       ``vfcvt.f.x.v``, masked or not
   * - Cross-lane
     - ``vmv.x.s``

The ``.vi`` forms of the shifts take the immediate as unsigned, and every
other ``.vi`` form sign-extends it. The remaining instructions of the
requirements' subset (compares, ``vmerge``, ``vfmerge``, reductions and the
rest) are legal RVV and are added by later releases. Until then they trap as
illegal instructions.

Register layout
---------------

Byte ``b`` of a vector register is held in row ``b / (8 x NumLanes)`` and
lane ``(b / 8) mod NumLanes``. Lane ``l`` belongs to lane group
``l / LanesPerLg``. A lane group's slice of one row is ``LgRowW`` bits, lane
0 of the group in the low word. Within a slice, 32-bit half ``h`` is bit
range ``[32h +: 32]``, which is lane ``h / 2``'s low (even ``h``) or high
(odd ``h``) half. ``lg_halves_t`` has one bit per half. An element of SEW 64
covers two halves, and an element of SEW 32 covers one.

For SEW 64, element ``i`` of register ``u`` of a group is element
``i + u x VLEN / 64`` of the instruction, and it sits in row
``i / NumLanes``, lane ``i mod NumLanes``. For SEW 32 element ``i`` sits in
row ``i / (2 x NumLanes)``, lane ``(i / 2) mod NumLanes``, half ``i mod 2``.
Mask bit ``i`` of v0 is bit ``i mod 8`` of byte ``i / 8``, so the mask of any
micro-op lies in row 0 of v0.

Micro-ops
---------

An instruction with LMUL ``m`` is cracked into ``m`` micro-ops (``uop_t``),
one per destination register, numbered by ``uop_idx``. ``uop_last`` marks the
last. Each carries the physical registers it reads (``vs1``, ``vs2``,
``vs3``, each with a valid bit), its destination ``vd``, and the old
destination ``old_vd`` when some element of the new register may be left
unwritten (tail, prestart, masked-off or faulting elements). ``body_start``
and ``body_end`` give the body as element numbers within this register,
``[body_start, body_end)``, after vstart and vl are applied. ``scalar`` is the
``.vx``, ``.vi`` or ``.vf`` operand, sign-extended as the instruction needs.

Operand roles:

.. list-table::
   :header-rows: 1

   * - Class
     - ``vs1``
     - ``vs2``
     - ``vs3``
   * - ``.vv`` arithmetic
     - vs1
     - vs2
     - old vd, when ``old_valid``
   * - ``.vx``, ``.vi``, ``.vf`` arithmetic
     - unused
     - vs2
     - old vd, when ``old_valid``
   * - multiply-add and FMA
     - vs1 (unused for ``.vx``/``.vf``)
     - vs2
     - vd (accumulator, also the old vd)
   * - unit-stride and strided load
     - unused
     - unused
     - old vd, when ``old_valid``
   * - store
     - unused
     - unused
     - store data register
   * - unary FP (``vfclass``, ``vfcvt``)
     - unused
     - source
     - old vd, when ``old_valid``
   * - moves (``vmv.v.*``, ``vfmv.v.f``)
     - source register, else the scalar
     - unused
     - old vd, when ``old_valid``
   * - ``vid.v``
     - unused
     - unused
     - old vd, when ``old_valid``
   * - ``vmv.x.s``, ``vfmv.f.s``
     - unused
     - vs2
     - unused

Dispatch
--------

Rename grants at most one micro-op per cycle and writes it into the dispatch
stage, a register between rename and its receivers. In the next cycle the
stage drives ``issue_all_uop`` with one valid per receiver:
``issue_rs_valid`` (every RS bank), ``issue_lsq_valid`` and
``issue_xlu_valid``. In that same cycle ``issue_ctu_alloc`` writes the ROB
entry at the tail that rename read when it granted, and ``issue_lg_alloc``
clears every row-ready bit of the new ``vd`` in every lane group.

Rename grants a micro-op only when every receiver it needs is ready for that
context, so the receivers never refuse a valid. Because a grant and the
arrival of the previous micro-op fall in the same cycle, each receiver counts
the micro-op on its dispatch inputs as already taken:

.. list-table::
   :header-rows: 1

   * - Output
     - Counts the micro-op in the stage as
   * - ``rs_issue_ready[g][ctx]``
     - one more entry of its context in bank ``g``
   * - ``xlu_issue_ready[ctx]``
     - one more job in the context's queue
   * - ``lsq_issue_sdb_credit[ctx]``
     - one store data slot of its context fewer, for a store
   * - ``ctu_issue_rob_tail[ctx]``, ``ctu_issue_rob_full[ctx]``
     - one more ROB entry of its context

A receiver drops the micro-op in the stage when ``ctu_all_flush`` names its
context in the same cycle. Its readiness still counts it in that cycle, which
only delays a grant by one cycle.

An RS entry built from the stage takes the scoreboard and the row events of
its own cycle. Events of the cycle between the grant and the entry are
already in the scoreboard by then. Masks and posts for the micro-op cannot
come earlier, because the XLU and the LSQ receive it in the same cycle as the
RS banks.

.. list-table:: Receivers by micro-op class
   :header-rows: 1

   * - Class
     - RS banks
     - LSQ
     - XLU
     - CTU waits for
   * - element-wise arithmetic, unmasked
     - yes
     -
     -
     - every lane group
   * - element-wise arithmetic, masked
     - yes
     -
     - yes (``OpMaskDist`` job)
     - every lane group
   * - load
     - yes (copy rows)
     - yes
     - when masked
     - every lane group and the LSQ
   * - store
     - yes (transfer rows)
     - yes
     - when masked
     - the LSQ
   * - fence
     -
     - yes
     -
     - the LSQ
   * - ``vmv.x.s`` and other XLU work
     -
     -
     - yes
     - the XLU
   * - ``vset*``, CSR, illegal, dropped
     -
     -
     -
     - nothing, complete at allocation

A masked micro-op sent to both the RS banks and the XLU carries
``op`` of its own class. The XLU treats any micro-op with ``masked`` set and
``fu`` other than ``FuXlu`` as a mask distribution job.

Rename arbitration
------------------

Rename picks one context per cycle by weighted deficit round robin with a
cost of one micro-op. A context requests when its head micro-op has every
resource it needs. A context whose head waits only on shared pools (a shared
physical register, a shared RS entry in a bank where the context has reached
its minimum, or a shared store data slot) still counts as a requester, gains
credit and claims those pools. While a claim stands, no context with less
credit takes a shared register, RS entry or slot from a claimed pool, so the
next one freed goes to the claiming context with the most credit. A claim is dropped when
the context dispatches, or when its head no longer waits only on shared
pools. Allocations inside a context's own minimum (private registers, RS
entries and store data slots below the minimum) are never held back. Each
bank reports on ``rs_issue_shared[g][ctx]`` that the context's next entry
would be a shared one and on ``rs_issue_wait[g][ctx]`` that it waits only
for the shared part. The LSQ reports the same for store data slots on
``lsq_issue_sdb_shared[ctx]`` and ``lsq_issue_sdb_wait[ctx]``.

A context without a request keeps its credit but gains nothing past its burst
credit (``ARB[15:8]``). Credits are held in 10 bits and saturate at 1023.

Memory descriptors
------------------

Decode sends every vector memory instruction and fence to the LSQ on
``issue_lsq_desc[ctx]`` (``mem_desc_t``) in program order, before rename.
The LSQ allocates a memory-order queue entry and returns its index on
``lsq_issue_moq_tail[ctx]`` in the same cycle; decode copies it into every
micro-op of the instruction as ``moq``. ``early`` is set for unmasked
unit-stride and strided loads, which the LSQ may start at once. Their data
waits in the read trackers until the micro-ops are dispatched.
``lsq_issue_sdb_credit[ctx]`` is the number of store data slots (0 to 7,
saturated) the context can take now, and rename sends a store only when the
credit covers it (1 slot, or 2 or 3 for an indexed store).

Row steps and wake-up
---------------------

Each lane group holds a scoreboard of one ready bit per physical register and
row, output on ``lg_all_ready``. ``issue_lg_alloc`` clears the four bits of a
new destination. A ``row_evt_t`` on ``lg_rs_evt`` sets one bit in the cycle
after it is shown. Events are raised only by the lane group: when an
arithmetic row, a load's copy row or an XLU write lands in the VRF. A lane
group's events and scoreboard cover its own slice only.

An RS bank takes every micro-op dispatched with ``issue_rs_valid``. At
dispatch it takes its ready bits from ``lg_rs_ready`` and from the events
shown in the same cycle. It then issues the micro-op's four rows in order,
each when exactly the rows it reads are ready:

* arithmetic: row ``r`` of every valid source, and the mask bits, once
  delivered on ``xlu_all_mask`` for a masked micro-op;
* load copy row ``r``: the LSQ's ``row_post_t`` for row ``r`` and row ``r``
  of ``old_vd`` when ``old_valid``;
* store transfer row ``r``: row ``r`` of ``vs3``.

Each cycle a bank offers one arithmetic step on ``rs_lg_op`` (``lg_op_t``)
and one transfer step on ``rs_lg_xfer`` (``lg_xfer_t``). A step moves when
the lane group's ready is high. A load copy row is an arithmetic step with
``op = OpCopy``, ``vs2`` equal to the new ``vd`` and ``vs3`` the old one.

``lg_op_t.active`` says which halves take the result. Every other half takes
``vs3`` (the old destination), so the lane group always writes whole words:
``out[h] = active[h] ? result[h] : vs3[h]``. ``rd_vs3`` is set whenever
``active`` is not all ones. For ``OpCopy`` the result is ``vs2`` and
``active`` is the set of halves the LSQ delivered. The bank computes
``active`` from the body range, the mask bits and, for copy rows, the
delivered set.

A row step with ``last`` set is the micro-op's fourth row in that lane
group. When its write lands, the lane group reports ``lg_ctu_done`` with the
FP flags accrued over the micro-op's four rows. Transfer rows report nothing
to the CTU.

Transfers and loads
-------------------

A transfer step reads row ``row`` of ``src`` and sends it on ``lg_lsq_xfer``
(``xfer_data_t``), with ``ctx``, ``rob``, ``kind`` and ``last`` copied. The
LSQ always accepts transfer data.

Load data reaches the VRF on ``lsq_lg_wr`` (``vrf_wr_t``), one row slice per
cycle per lane group, with a valid/ready handshake. Only the halves in
``half_en`` are written. The lane group merges a partial word by
read-modify-write. A write accepted in cycle ``t`` is seen by every read the
lane group starts after cycle ``t``. When every element of a row slice has
been delivered or cut (tail, mask, fault), the LSQ sends one ``row_post_t``
for that row to the lane group's RS bank, with ``delivered`` the halves it
wrote, and only after the last write of that row was accepted. The LSQ sends
exactly one post per load micro-op, row and lane group.

Completion, commit and flush
----------------------------

The CTU holds a ROB of 32 micro-ops per context. An entry waits for the
reports named by ``wait_lg`` (one ``lg_done_t`` from every lane group),
``wait_lsq`` (``lsq_done_t``) and ``wait_xlu`` (``xlu_done_t``). An entry
with none set is complete when allocated. Each context commits at most one
micro-op per cycle and shows it on ``ctu_all_commit[ctx]``. Rename then
updates its committed RAT and frees ``old_vd`` to the list it came from. The
completion response is sent when the instruction's ``last`` micro-op
commits.

An LSQ report with ``fault`` set makes the micro-op trap when it reaches the
head. A ROB entry allocated with ``trap`` set (illegal instruction) traps
likewise. The CTU then shows ``ctu_all_flush`` for one cycle with the
context's committed vtype, vl and vill and the new vstart, and increments the
context's epoch on ``ctu_all_epoch`` in the same edge. Every unit drops the
context's work whose epoch differs from the current one, and rename restores
the RAT and free lists from the committed copy. Nothing of another context is
touched.

The CTU keeps a committed vstart per context beside the committed vtype. Every
ROB entry carries ``vstart_write`` and ``vstart_next`` from decode. The commit
of a CSR write to vstart sets the committed copy to the written value, and the
commit of any vector instruction that decode let clear vstart sets it to 0.
The flush of a memory fault carries the faulting element, and the flush of an
illegal instruction carries the committed copy, so decode resumes with the
vstart that the last CSR write left. Either way the committed copy takes the
flushed value.

Reports carry the epoch of their micro-op. The CTU ignores reports whose
epoch is not the context's current one.

The lane groups, the XLU and the LSQ each raise ``*_ctu_stale[ctx]`` while
they hold anything of the context (a row in a pipeline, a job, a sorter
group, a write to the VRF or a report) whose epoch is not the context's
current one. The CTU takes no trap of that context while any of them is
raised. A trap that is ready waits at the head, and the ROB keeps accepting
younger micro-ops, which the flush then discards. At most two epochs of one
context are therefore in flight, and a stale report can never match the
current epoch, however many traps follow one another. The CTU checker asserts
that every report of a context's current epoch names a ROB entry between head
and tail that still waits for that unit.

Cross-lane unit
---------------

The XLU reads a row slice from every lane group with ``xlu_lg_rd``, sent to
all lane groups at once when each shows ``lg_xlu_rd_ready``. Each lane
group returns the data on ``lg_xlu_rdata`` with ``lg_xlu_rdata_valid``, in
order, some fixed number of cycles later. The XLU reads a row only when it
is ready in every lane group's scoreboard. It writes with ``xlu_lg_wr`` and
a valid/ready handshake.

For a masked micro-op the XLU reads row 0 of ``v0`` and broadcasts the
micro-op's mask bits on ``xlu_all_mask`` (``ctx``, ``rob`` and the bits of
elements ``uop_idx x VLEN / SEW`` onward of the instruction, element 0 of the
register in bit 0). RS banks and the LSQ take their slice.

For ``vmv.x.s`` and ``vfmv.f.s`` the XLU reads row 0 of ``vs2`` and reports
element 0 (sign-extended at SEW 32 for ``vmv.x.s``, NaN-boxed for
``vfmv.f.s``) on ``xlu_ctu_done.scalar``.

Sorter
------

Sorted groups wait behind the sorter in a load buffer and a store buffer per
context. A group enters the sorter only when its buffer has room, counting
the groups already in the sorter, so the sorter never stalls, and a store's
drain can pass a load group of the same context that waits for that store.

The LSQ sends groups of up to 16 element addresses (``isc_in_t``) to the
sorter, one group per cycle with a valid/ready handshake. The sorter orders
them by address, ten compare-exchange layers deep, one per stage, and returns
``isc_out_t``: the valid elements in ascending address order in
``slots[0..]``, each with its element number. ``line_head`` marks the first
slot of every 64-byte line, and its ``line_members`` has one bit per slot of
that line. For a store group, a slot whose address equals a later slot's
address and whose element number is lower has ``dup_drop`` set and is left
out of ``line_members``. ``min_addr`` and ``max_addr`` are the lowest and
highest valid addresses. A group never mixes contexts.

Reads in flight at a flush
--------------------------

A flush marks every allocated read tracker of the context as dropped,
whether its read is still on AXI or has returned. The data of a dropped
tracker is discarded, and the tracker is freed when it reaches the head of
its context's delivery order, after its R has arrived. No epoch is compared
at R, because the number of flushes during one read has no bound.

A strided load's elements are sent to the sorter in aligned groups of 16
element numbers of one micro-op. One single-beat read serves every element
of a group that falls in its line, and the tracker records which elements
those are. The range of a strided load is treated as unknown for ordering.

Rules for later releases
------------------------

These rules hold for parts that are not built yet:

* A reduction or compare captures every source and mask tag of all its
  micro-ops before its destination is renamed, and frees the old destination
  when its last micro-op commits. Masked compares and reductions may write
  v0.
* A micro-op that returns a scalar is never dropped. ``vmv.x.s`` and
  ``vfmv.f.s`` ignore vl and vstart, ``vcpop.m`` returns 0 and ``vfirst.m``
  returns -1 when vl is 0.
* The cross-lane unit arbitrates between contexts every cycle. An ordered
  FP sum keeps its row and accumulator per context, so other contexts use the
  unit while one of its adds is in flight.
* When a context has free private registers while shared registers hold its
  architectural state, rename inserts copy micro-ops that move that state
  into private registers and return the shared ones, also while the context
  is idle.

Lane group latencies
--------------------

``LatAlu``, ``LatMul``, ``LatFma`` and ``LatFmisc`` in ``sph_pkg`` are the
nominal cycles from a step's acceptance to its VRF write.
