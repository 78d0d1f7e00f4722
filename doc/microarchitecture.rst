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
order, and so do the cases decode rejects: SEW other than 32 and 64, EEW
other than 32 and 64 (``vlm.v``, ``vsm.v`` and ``vs<n>r.v`` are EEW 8),
fractional or reserved LMUL, an EMUL (LMUL x EEW / SEW) outside 1 to 8, a
register group not aligned to its LMUL or EMUL, a masked operation whose vd
overlaps v0, any vector instruction but a whole-register load or store while
vill is set, and any FP instruction (``vfmv.v.f``, sign injection and
``vfclass.v`` included) while ``frm`` holds a reserved rounding mode (5 to
7). Encodings that RVV reserves, such as
``vmv.v.v`` or ``vid.v`` with a nonzero vs2 field, trap as well.

.. list-table::
   :header-rows: 1

   * - Class
     - Instructions
   * - Configuration
     - ``vsetvli``, ``vsetivli``, ``vsetvl``, CSR accesses to ``vstart``,
       ``vl``, ``vtype``, ``vlenb``
   * - Memory
     - Unit-stride ``vle32.v``, ``vle64.v``, ``vse32.v``, ``vse64.v``,
       strided ``vlse32.v``, ``vlse64.v``, ``vsse32.v``, ``vsse64.v``,
       indexed ``vluxei32.v``, ``vluxei64.v``, ``vloxei32.v``,
       ``vloxei64.v``, ``vsuxei32.v``, ``vsuxei64.v``, ``vsoxei32.v``,
       ``vsoxei64.v``, fault-only-first ``vle32ff.v``, ``vle64ff.v``, masked
       or not, the whole-register loads ``vl<n>re32.v``, ``vl<n>re64.v`` and
       stores ``vs1r.v``, ``vs2r.v``, ``vs4r.v``, ``vs8r.v``, and the mask
       loads and stores ``vlm.v``, ``vsm.v``
   * - Integer
     - ``vadd``, ``vsub``, ``vrsub``, ``vand``, ``vor``, ``vxor``, ``vsll``,
       ``vsrl``, ``vsra``, ``vminu``, ``vmin``, ``vmaxu``, ``vmax`` in the
       ``.vv``, ``.vx`` and ``.vi`` forms that RVV defines, masked or not
   * - Integer multiply
     - ``vmul``, ``vmulh``, ``vmulhu``, ``vmulhsu``, ``vmacc``, ``vnmsac``,
       ``vmadd``, ``vnmsub`` (``.vv``, ``.vx``), masked or not
   * - Integer compare
     - ``vmseq``, ``vmsne``, ``vmsleu``, ``vmsle`` (``.vv``, ``.vx``,
       ``.vi``), ``vmsltu``, ``vmslt`` (``.vv``, ``.vx``), ``vmsgtu``,
       ``vmsgt`` (``.vx``, ``.vi``), masked or not
   * - FP compare
     - ``vmfeq``, ``vmfne``, ``vmflt``, ``vmfle`` (``.vv``, ``.vf``),
       ``vmfgt``, ``vmfge`` (``.vf``), masked or not
   * - Reductions
     - ``vredsum``, ``vredand``, ``vredor``, ``vredxor``, ``vredminu``,
       ``vredmin``, ``vredmaxu``, ``vredmax``, ``vfredusum``,
       ``vfredosum``, ``vfredmin``, ``vfredmax`` (``.vs``), masked or not
   * - Mask
     - ``vmand.mm``, ``vmnand.mm``, ``vmandn.mm``, ``vmxor.mm``,
       ``vmor.mm``, ``vmnor.mm``, ``vmorn.mm``, ``vmxnor.mm``, and
       ``vcpop.m``, ``vfirst.m``, masked or not
   * - Moves
     - ``vmv.v.v``, ``vmv.v.x``, ``vmv.v.i``, ``vfmv.v.f``, which RVV
       defines unmasked only, ``vid.v``, masked or not, ``vmerge``
       (``.vvm``, ``.vxm``, ``.vim``), ``vfmerge.vfm``, ``vmv.s.x``,
       ``vfmv.s.f`` and ``vmv1r.v``, ``vmv2r.v``, ``vmv4r.v``,
       ``vmv8r.v``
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
     - ``vmv.x.s``, ``vfmv.f.s``, ``vrgather`` (``.vv``, ``.vx``, ``.vi``),
       masked or not, and ``vcompress.vm``

The ``.vi`` forms of the shifts take the immediate as unsigned, and every
other ``.vi`` form sign-extends it, the unsigned compares included.
``vrgather`` traps when vd overlaps vs2
or, for ``.vv``, vs1, as RVV reserves. ``vcompress.vm`` traps when vd
overlaps vs2 or the mask register vs1, when vstart is not 0, and in its
masked encoding (vm = 0), which RVV reserves. It keeps every element of vd
past the packed ones, up to VLMAX, undisturbed. Its ``.vi`` immediate and ``.vx``
scalar are unsigned indices, and an index at or past VLMAX gives 0.

Reductions, ``vcpop.m`` and ``vfirst.m`` trap as illegal instructions when
vstart is not 0, which RVV allows. A compare or a reduction may write any
register, v0 and its own sources included, masked or not, because every
source is read before its destination is renamed. The body of a mask
register operation is bits vstart to vl - 1 of row 0, and every other bit
keeps its old value. ``vmv<n>r.v`` moves n x VLEN / SEW elements whatever vl
is, needs vd and vs2 aligned to n and traps while vill is set.
``vlm.v`` and ``vsm.v`` move ceil(vl / 8) bytes, are unmasked only, and
trap while vill is set. The bytes of vd past them keep their old values, as
every tail does. ``vs<n>r.v`` stores n x VLEN / 8 bytes whatever vl and
vtype are, also while vill is set, and needs vs3 aligned to n. vstart counts
bytes for all three. ``vlm.v`` and ``vsm.v`` take any byte address.
``vmv.s.x`` and ``vfmv.s.f`` write element 0 only when vl is above 0 and
vstart is 0. ``vfredosum`` adds in element order. ``vfredusum``,
``vfredmin`` and ``vfredmax`` combine their elements in the tree order given
in the cross-lane unit section ("Unordered FP reductions"), which you must
follow to reproduce a ``vfredusum`` result bit for bit. FP reductions accrue
the flags of every add or compare into the instruction's completion
response.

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
   * - ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m``, ``vfirst.m``
     - unused
     - vs2
     - unused
   * - compare
     - vs1 (unused for ``.vx``, ``.vi``, ``.vf``)
     - vs2
     - old vd, when ``old_valid``
   * - reduction
     - vs1 (one register for every micro-op)
     - vs2
     - unused
   * - mask-register logic
     - vs1
     - vs2
     - old vd
   * - ``vmv<n>r.v``
     - source register (the vs2 field)
     - unused
     - old vd, when ``old_valid``
   * - ``vcompress.vm``
     - mask register (one register for every micro-op)
     - vs2
     - unused (the XLU reads ``old_vd``)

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
     - yes (load rows)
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
   * - compare
     - yes
     -
     - yes
     - every lane group, and the XLU for the last micro-op
   * - reduction
     -
     -
     - yes
     - the XLU
   * - ``vrgather``, ``vcompress.vm``, ``vmv.x.s`` and other XLU work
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
``op`` of its own class. The XLU treats a compare as a compare job and any
other micro-op with ``masked`` set and ``fu`` other than ``FuXlu`` as a mask
distribution job.

A compare or a reduction with LMUL ``m`` has one micro-op per source
register but one destination register. Only its last micro-op has
``vd_valid`` and takes a new physical register, so the earlier micro-ops
read their sources (and v0) through the old mapping, and the last reads its
own before the RAT is updated. Every micro-op carries the old destination in
``old_vd``, and commit of the last frees it. For ``vcpop.m`` and
``vfirst.m`` the ``scalar`` field holds vl, and for mask-register logic it
holds ``{vstart, vl}`` (vl in bits ``VlW-1:0``).

A merge is cracked into two micro-ops per register, both ``OpMv`` class
moves in the lanes, each renaming vd. The first moves vs2 into the body of
vd, unmasked. The second (``OpMerge``, masked) moves vs1 or the scalar into
the elements whose mask bit is set and keeps the rest from the first. When
vs1 is vd, the first moves vs1 and the second (``OpMergeInv``) moves vs2
where the mask bit is clear, because the XLU sends it the inverted mask
bits. Either way no micro-op reads a source after vd has been renamed, and
the commit of the second frees the register of the first. Both micro-ops
count their body in the element-operation counter. In both micro-ops the
register that is moved travels in the micro-op's ``vs1`` field, whichever
architectural source it is, and ``vfmerge.vfm`` is the same pair with the FP
scalar.

``vmv.s.x`` and ``vfmv.s.f`` reach the lanes as an unmasked ``OpMv`` of the
scalar with vl 1, so only element 0 is written and the rest of vd is tail.
Decode never produces the op codes ``OpMvSx``, ``OpFmerge`` and ``OpFmvSf``,
and the lane group's result for them is not specified.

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
Every weighted arbiter (rename, RS select, the XLU's read port, the store data
buffer's read port, and tracker allocation and the return crossbar on each
port) refills credit only in a cycle in which some context requests and none
of the requesting contexts has the credit for it. A context that only waits
on a pool is not a requester, so it neither starts nor blocks a refill.
Waiting contexts gain their weight with each such
refill, but a cycle in which every context only waits is not a round. This
keeps the waiting contexts' credits apart, because credits that all reach the
limit would leave the grants in plain turn.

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

A ``vlm.v`` or ``vsm.v`` descriptor (``MemMask``) counts bytes in ``vl``
and ``vstart``, so the window is checked per byte and a fault is reported at
the first faulting byte. A ``vs<n>r.v`` descriptor (``MemWhole``) counts
32-bit words, with the body rounded out to whole words, and ``stride`` holds
vstart in bytes. Its window is checked per word, and the LSQ reports a fault
at the first byte of the faulting word, or at the byte vstart when that word
is the first of the body. The store drain starts a ``vs<n>r.v`` at the byte
vstart.

A ``vlm.v`` is cut into lines like any unit-stride load, from the line that
holds its byte vstart to the line that holds its last byte. Because the
address need not be a multiple of 4, a register word can take its bytes from
two lines. The read port therefore rotates each line of a ``vlm.v`` up by
``(-base) mod 4`` bytes as it leaves the line buffer, in the stage that
reads the buffer, so that the rotated line's words fall on register words.
The row slice then carries a byte mask (``keep_bytes``) for the words at the
two ends of the line. A read error marks the first body byte that the line
serves. The lane groups cut a ``vlm.v`` to its body, as the next section
describes.

Fault-only-first loads
~~~~~~~~~~~~~~~~~~~~~~

Decode sends a ``vle32ff.v`` or ``vle64ff.v`` to the LSQ with ``fof`` set in
its descriptor and then holds its context's issue ready low until the LSQ
answers on ``lsq_issue_fof`` (``fof_done_t``). The load is cracked, renamed
and dispatched like any other unit-stride load in the meantime, and an
unmasked one starts early. Other contexts are not held.

The LSQ walks the load's micro-ops in order, as it does for every load. A
window or alignment fault stops address generation at its element, and a
read error marks the lowest active element of the failing line. Rows are
posted as their lines arrive, as for any load, and a row posted before the
lowest fault is known lies wholly below it. When the walker leaves the last
micro-op, every line of the load has returned or been cut, so the lowest of
these elements (``f``) is final, and the LSQ sends the result:

.. list-table::
   :header-rows: 1

   * - Lowest fault
     - Load micro-ops
     - ``fof_done_t``
   * - none, or ``f >= vl``
     - complete normally
     - ``vl`` is the load's vl
   * - ``0 < f < vl``
     - complete without a fault, with elements ``f`` and above posted as
       not delivered, so they keep ``old_vd``
     - ``vl = f``
   * - ``f = 0``
     - the micro-op of element 0 traps as for any load
     - ``trap`` set

A load that starts at a vstart above 0 and faults at that element therefore
trims vl to vstart. On a result without ``trap``, decode sets its vl to the
new value, appends a ``vset`` entry with the load's tag to its instruction
queue and accepts again. The queue has room for that entry, because the
load has left it before its result can come. On a result with ``trap``,
decode stays held until the flush, which restores the committed vl. Lines
past a read error may already be on AXI when the error returns. Their data
is dropped like that of any cut element.

Row steps and wake-up
---------------------

Each lane group holds a scoreboard of one ready bit per physical register and
row, output on ``lg_all_ready``. ``issue_lg_alloc`` clears the four bits of a
new destination. A ``row_evt_t`` on ``lg_rs_evt`` sets one bit in the cycle
after it is shown. Events are raised only by the lane group: when an
arithmetic row, a load row or an XLU write lands in the VRF. A lane
group's events and scoreboard cover its own slice only.

An RS bank takes every micro-op dispatched with ``issue_rs_valid``. At
dispatch it takes its ready bits from ``lg_rs_ready`` and from the events
shown in the same cycle. It then issues the micro-op's four rows in order,
each when exactly the rows it reads are ready:

* arithmetic: row ``r`` of every valid source, and the mask bits, once
  delivered on ``xlu_all_mask`` for a masked micro-op;
* load row ``r``: the LSQ's ``row_post_t`` for row ``r`` and, only when
  the post did not deliver every half, row ``r`` of ``old_vd``;
* store transfer row ``r``: row ``r`` of ``vs3``.

Each cycle a bank offers one arithmetic step on ``rs_lg_op`` (``lg_op_t``),
one transfer step on ``rs_lg_xfer`` (``lg_xfer_t``) and one load row on
``rs_lg_load`` (``lg_op_t`` with ``op = OpCopy``). Each path has its own
select, so a load row never takes the arithmetic slot. A step moves when the
lane group's ready for its path is high.

``lg_op_t.active`` says which halves take the result. Every other half takes
``vs3`` (the old destination), so the lane group always writes whole words:
``out[h] = active[h] ? result[h] : vs3[h]``. ``rd_vs3`` is set whenever
``active`` is not all ones. The bank computes ``active`` from the body range
and the mask bits, and for a load row it is the set of halves the LSQ
delivered.

A load row carries one enable per byte of the slice in ``scalar``: the
bytes of the delivered halves, and for a ``vlm.v`` only those inside the
byte bounds that decode places in the micro-op's ``scalar`` (first byte in
bits 31:16, end in bits 15:0, end 0 for every other load). The posts of a
``vlm.v`` carry the end of the delivered body in ``end_byte``, which is
lower than the end from decode when the load faults. The RS entry takes a
nonzero ``end_byte`` in place of its end, so a fault inside a word keeps the
old bytes from the faulting byte up. ``rd_vs3`` is set whenever a byte is
not enabled, and such a row waits for ``old_vd`` even when every half was
delivered.

A load row with every byte enabled reads nothing. The lane group raises
its row event once no accepted load write of that row is still pending. A
load row with ``rd_vs3`` set reads row ``r`` of the new ``vd`` and of
``old_vd`` through bank ports that the collector does not hold, and writes
the merged row back whole, byte by byte, before it raises the event. Tail, prestart and
masked-off elements therefore always keep the old destination's values,
also under the agnostic policies.

A row step with ``last`` set is the micro-op's fourth row in that lane
group. When its write lands, the lane group reports ``lg_ctu_done`` with the
FP flags accrued over the micro-op's four rows. The last load row reports
with no flags in the first cycle without an arithmetic report. Transfer rows report nothing
to the CTU.

Transfers and loads
-------------------

A transfer step reads row ``row`` of ``src`` and sends it on ``lg_lsq_xfer``
(``xfer_data_t``), with ``ctx``, ``rob``, ``kind`` and ``last`` copied. The
LSQ always accepts transfer data.

The index rows of an indexed load fill an index slot of their context in the
LSQ. Every RS bank keeps its own count of each context's free slots, which
starts at ``IdxJobSlots``. A bank takes one slot when it sends the first
index step of a micro-op, and sends no first step while the count is 0.
``lsq_rs_idx_free[c]`` is high for one cycle for each slot that the LSQ
frees, and every bank adds one for each such cycle. A slot is freed once the
index reader has used every index of its micro-op and every lane group has
sent the micro-op's last index row, and the slots of a context are freed in
the order in which they were filled. A flush of the context sets every
bank's count back to ``IdxJobSlots``, and the LSQ empties the context's slots
in the same cycle without raising ``lsq_rs_idx_free``. Index rows of stores
take no slot.

Load data reaches the VRF on ``lsq_lg_wr`` (``vrf_wr_t``), one row slice per
cycle per lane group, with a valid/ready handshake. A write of a context
that is being flushed, or of an older epoch, can be withdrawn before it is
taken, because the LSQ drops the writes of a flushed line from the flush
cycle on. Only the halves in ``half_en`` are written, and within them the
bytes set in ``keep_bytes`` keep their value. The lane group merges a
partial word by read-modify-write. A write accepted in cycle ``t`` is seen by every read the
lane group starts after cycle ``t``. When every element of a row slice has
been delivered or cut (tail, mask, fault), the LSQ sends one ``row_post_t``
for that row to the lane group's RS bank, with ``delivered`` the halves it
delivered, and only after the last write of that row was accepted. A write
of a unit-stride or strided line can also enable the halves of masked-off
elements in that line. They are not in ``delivered``, so the row is merged
from the old destination over them, as for the rows above a fault, and the
result never shows them. The LSQ sends
exactly one post per load micro-op, row and lane group.

Rows are posted as their lines arrive. Row ``r`` of load micro-op ``k`` is
posted once address generation has passed micro-op ``k``, every line that
writes an element of rows 0 to ``r`` of that micro-op has returned or been
cut, and every earlier micro-op of the load has had all its rows posted. Posts
therefore leave in order of micro-op and row, and an instruction that reads
the load can start on row 0 while later lines are still in flight. A masked
load also waits for its mask bits before its first post.

The LSQ keeps a count of pending lines for each micro-op and row of every
memory-order entry. A line is counted under the lowest row that it writes when
its request is formed, and taken off when its rows have been written or it
returned an error. A sorter group is counted under the row of its first
element until its last line has been sent. A unit-stride line that spans two
micro-ops is requested once for each of them and counted in both. The walker
posts a row when its count is zero.

A read bus error marks the lowest active element of its line. Every line that
holds an element at or below a posted row has returned by the time of the
post, so a fault found later always lies above every posted row, and a posted
delivered set is final. The delivered set stops below the lowest faulting
element of the instruction, so the rows above it are merged from the old
destination, including halves whose data had already been written to the new
register.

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
head. A store micro-op is reported only after the window and alignment of its
elements have been checked, so a store that faults traps precisely, like a
load (see the memory ordering guide). A ROB entry allocated with ``trap`` set
(illegal instruction) traps likewise. The CTU then shows ``ctu_all_flush`` for one cycle with the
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

vstart is ``vstart_t`` (``VstartW``, log2 of VLEN) wherever it is carried:
decode's copy, ``vstart_next``, the committed copy, ``ctu_all_flush``, the
completion response and the fault element of ``lsq_done_t``. A ``vs8r.v``
counts it in bytes up to VLEN - 1. Memory descriptors keep ``vl_t`` element
indices, because decode sends no descriptor with an empty body, so their
vstart is below vl.

The micro-ops of a fault-only-first load carry ``fof`` in their ROB
entries and send no completion response, not even the ``last`` one. The
``vset`` entry that decode appends behind them, which also carries ``fof``,
commits the new vl into the committed copy and sends the instruction's
response. That response has ``vl_valid`` set exactly when the new vl differs
from the committed one. A load that traps at element 0 responds through its
trap, and no ``vset`` entry follows it.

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

The XLU takes every micro-op sent with ``issue_xlu_valid`` into a queue of
8 per context and works on the head of each context's queue, one job per
context. A job is a short list of steps, skipped where the micro-op does not
need them, in this order:

.. list-table::
   :header-rows: 1

   * - Step
     - Taken by
     - Action
   * - Mask
     - masked micro-ops, ``vcompress.vm``
     - Read row 0 of ``v0`` (of ``vs1`` for ``vcompress.vm``). A compare or
       an element-wise micro-op broadcasts its bits on ``xlu_all_mask``, and
       any other job keeps the row.
   * - Start value
     - first micro-op of a reduction
     - Read row 0 of ``vs1`` into the context's accumulator.
   * - Source rows
     - reductions (rows 0 to 3), scalar results (row 0)
     - Read row ``r`` of ``vs2`` and pass it to the reduction tree, the FP
       reduction buffer or the scalar datapath.
   * - Drain
     - last micro-op of a compare or reduction
     - Wait until every read of the context has returned, its rows have
       left the datapaths and, for a compare, every lane group has sent
       every row of every micro-op.
   * - Gather
     - ``vrgather``, ``vcompress.vm``
     - For each row ``r`` of the destination: read row ``r`` of ``vs1``
       (``vrgather.vv`` only), read each source row that an active index
       reaches or that holds a kept element of the row, read row ``r`` of
       ``old_vd`` and write row ``r`` of ``vd``.
   * - Old rows
     - last micro-op of a compare or reduction
     - Read rows 0 to 3 of ``old_vd`` and write them to ``vd``, row 0 with
       the packed compare bits or with element 0 replaced by the result.
   * - Destination
     - last micro-op of a compare or reduction, every gather micro-op
     - Wait until all four rows of ``vd`` are ready in every lane group.
   * - Finish
     - every job
     - Wait until the job's reads and datapath rows are done, then report
       on ``xlu_ctu_done`` if the micro-op waits for the XLU, and pop.

A read step is offered to arbitration only when its row is ready in every
lane group. Each cycle the XLU grants one read among the contexts by
weighted deficit arbitration (cost one row, the ``weight`` and
``burst_credit`` of the context's configuration) and sends it to every lane
group at once. The lane groups answer in order, all in the same cycle. A
returned row is registered with its tag, which names its context, use and
row, and is routed in the next cycle. At most 4 reads and copy writes are
outstanding together, a read counting until its registered row has been
routed, and a copy write goes to every lane group at once with all halves
enabled.

Compare bits arrive on ``lg_xlu_cmp`` (``cmp_bits_t``) in the cycle a
compare row would have been written back. The lane group writes nothing to
the VRF for a compare and raises no row event. Each message carries
``uop_idx``, ``row``, the halves ``active`` in the step and one bit per half
(bit 0 of the element's result, so only even halves count at SEW 64). The
XLU stores them per context, lane group, micro-op and row, and packs them in
element order when old row 0 returns: active bits are taken, every other bit
keeps its old value. Because these bits are collected per context, a
context's next compare is not accepted (``xlu_issue_ready`` low) until the
mask register of the one before is written.

Integer reductions pass each row through a tree of ``log2(RowHalves)``
stages, one 64-bit add or compare per stage, with inactive elements replaced
by the operation's identity, and fold the tree's result into the context's
accumulator in the next cycle. SEW 32 elements are sign-extended (zero
extended for ``vredminu`` and ``vredmaxu``), so one 64-bit datapath serves
both SEWs.

``vfredosum`` is sequential. A context's row waits in its own row buffer,
and each cycle one context whose previous add has returned sends its next
active element, in element order, to an FMA (``x * 1.0 + acc``, 6 cycles,
rounded by the micro-op's ``frm``). The operands are registered on the way,
so an add takes 7 cycles. The contexts take turns, so up to ``NumCtx``
ordered sums share the adder. The next row is read only after the buffer is
empty.

Unordered FP reductions
~~~~~~~~~~~~~~~~~~~~~~~

``vfredusum``, ``vfredmin`` and ``vfredmax`` take one source row per cycle
into a pipelined tree of FP nodes, fold each row's value into one of eight
partial values per context, and combine the partial values and the scalar
operand in a short chain once the last row is folded. A node is one FP64
adder and two FP32 adders (the lane group's FMA with the multiplicand 1.0)
beside one FP64 and two FP32 min/max datapaths (the lane group's FP misc
element), and it takes 6 cycles for every operation. The tree has
``NumLanes - 1`` nodes and one FP32 adder joining the even and odd halves,
and one more node each folds rows and runs the final chains.

The order below defines the result. ``op(x, y)`` is the IEEE 754 sum
rounded by the instruction's ``frm`` for ``vfredusum``, and the RVV
``vfmin`` or ``vfmax`` of two values for ``vfredmin`` and ``vfredmax``.
Every value below is either a number of the instruction's SEW or empty, and
two values are joined by this rule:

.. list-table::
   :header-rows: 1

   * - ``x``
     - ``y``
     - ``join(x, y)``
     - Flags accrued
   * - empty
     - empty
     - empty
     - none
   * - value
     - empty
     - ``x``, bits unchanged
     - none
   * - empty
     - value
     - ``y``, bits unchanged
     - none
   * - value
     - value
     - ``op(x, y)``
     - those of ``op(x, y)``

Every operation is commutative, so the order of the two operands of one
``op`` does not matter, and only the grouping below does.

A row holds ``E`` elements, ``E = NumLanes`` at SEW 64 and
``E = 2 x NumLanes`` at SEW 32 (16 and 32 in the large build, 4 and 8 in the
small build). Element ``i`` of the register group is position
``p = i mod E`` of source row ``q = i / E``, so row ``q`` is row ``q mod 4``
of register ``q / 4`` of the group and ``q`` runs from 0 to
``4 x LMUL - 1``. An element is active when ``i < vl`` and, for a masked
instruction, bit ``i`` of v0 is set. The leaf of an active element is its
value, and the leaf of an inactive element (masked off or tail) is empty.
The leaves of the micro-ops that rename drops are empty too.

The value ``s(q)`` of row ``q`` is formed from its leaves as follows:

* At SEW 64 the leaves of positions 0 to ``E - 1`` form a complete binary
  tree. Level 1 joins positions ``2k`` and ``2k + 1``, level 2 joins the
  results of ``2k`` and ``2k + 1`` of level 1, and so on, so that
  ``log2(E)`` levels give ``s(q)``.
* At SEW 32 the leaves of even positions form one such tree over
  ``NumLanes`` leaves, taken in the order of ``p / 2``, and the leaves of odd
  positions form another. ``s(q) = join(even, odd)``.

For example, at SEW 64 in the small build
``s(q) = join(join(x0, x1), join(x2, x3))``, and at SEW 32 in the small
build ``s(q) = join(join(join(x0, x2), join(x4, x6)), join(join(x1, x3),
join(x5, x7)))``, where ``xp`` is the leaf at position ``p``.

Each context keeps eight partial values ``P(0)`` to ``P(7)``. The first
micro-op of the instruction sets ``P(0)`` to the scalar operand vs1[0], bits
unchanged, and ``P(1)`` to ``P(7)`` to empty. The rows are then folded in
ascending ``q``: ``P(q mod 8) = join(P(q mod 8), s(q))``. Once every row is
folded, the result is

``R = join(...join(join(P(0), P(1)), P(2))..., P(7))``

which is never empty, and element 0 of vd takes ``R``. With no active element
``R`` is vs1[0] with its bits unchanged in every rounding mode, and no flag
is raised. Otherwise every active element takes part in at least one
``op``, so a signaling NaN among them raises the invalid flag and a NaN
result is the canonical NaN. ``vfredmin`` and ``vfredmax`` follow the RVV
rules of ``vfmin`` and ``vfmax`` at every ``op``: a quiet NaN is passed over
unless both operands are NaN, -0.0 is less than +0.0, and a signaling NaN
raises invalid. The completion response carries the OR of the flags of
every ``op`` of the instruction.

The same order holds for ``vfredmin`` and ``vfredmax``, where it cannot
change the value but does decide when vs1[0] is returned with its bits
unchanged.

Rows enter the tree in the cycle after they return from the lane groups,
one per cycle from any context, and leave it ``6 x (log2(NumLanes) + 1)``
cycles later. The fold node takes one row value per cycle, and the eight
partial values per context let a context's row ``q + 8`` arrive before row
``q`` is folded. The last micro-op's drain step starts the final chain once
its context has no row in the tree or the fold node. The chain runs seven
joins, each one operation on the final node when both operands hold a value,
and the final node takes one operation per cycle, from the contexts in turn.

The tree was chosen over folding rows in the lane groups' FMA and FP misc
pipes because that needs fold micro-ops in decode, the RS banks and the lane
groups, and takes lane cycles from the context's own element-wise work,
while saving only the fold and final nodes, two of the ``NumLanes + 1``
nodes.

A ``vrgather`` with LMUL ``m`` always has ``m`` micro-ops, one per
destination register, none dropped, because any index can reach any source
register. Each micro-op carries one register of the vs2 group in ``vs2``,
which the XLU keeps in a table per context, and the first micro-op starts
only when the last has arrived. The context then accepts no further
cross-lane micro-op until the last gather micro-op is done. Each destination
row keeps its decoded indices (in range, source row, position) and collects
the picked elements as the source rows return. Active elements past VLMAX
become 0, and inactive, prestart and tail elements keep the old value. A
gather micro-op reads at most 1 + 4m + 1 rows per destination row.

``vcompress.vm`` runs as a gather with the same table of source registers,
one micro-op per destination register. Each micro-op reads the mask register
(``vs1``) in its mask step. An element is kept when its mask bit is set and
it is below vl, which decode passes in ``scalar``. Destination row ``d`` of
the group (``d = 4 x uop_idx + r``) takes the kept elements of ranks
``d x E`` to ``d x E + E - 1``, where ``E`` is the number of elements in a
row (``2 x NumLanes`` at SEW 32, ``NumLanes`` at SEW 64). The context walks
the source rows in order, one row per cycle after one cycle of set-up for
each destination row, and keeps the rank of the first kept element of the
row under the walk. A row whose kept elements all rank
below the destination row is passed over without a read. The walk stops for
this destination row at the first row whose first rank lies past it, or at
the end of the group. A source row whose kept elements spill into the next
destination row is read again for that row. Each row read holds at least one
element of the destination row, so a destination row reads at most ``E``
source rows. The walk goes on from one micro-op to the next and restarts
when the last micro-op of the instruction leaves the queue or the context is
flushed. Destination elements that no kept element reaches keep the old
value of ``vd``. With vl = 0 decode completes the instruction without a
micro-op.

For ``vmv.x.s`` and ``vfmv.f.s`` the XLU reports element 0 of ``vs2``
(sign-extended at SEW 32 for ``vmv.x.s``, NaN-boxed for ``vfmv.f.s``) on
``xlu_ctu_done.scalar``, whatever vl and vstart are. ``vcpop.m`` reports the
number of set bits of ``vs2`` below vl that are active, and ``vfirst.m`` the
lowest such bit, or all ones when there is none. With vl = 0 decode answers
both without a micro-op (0 and -1).

A flush empties the context's queue, compare store, buffers and report, and
marks its reads in flight dead. Every datapath stage, read tag and copy
write carries the epoch and is dropped when it no longer matches, and
``xlu_ctu_stale[ctx]`` is raised while any of them holds an older epoch of
the context.

Latency beside an ordered sum
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A ``vfredosum`` of one context never holds the XLU for another context. It
requests the read port once per row, only after its row buffer has drained
and its previous read has returned (each active element takes at least 8
cycles), and its adds leave the issue slot free in the 7 cycles each add is
in flight. Every read step of another
context therefore waits at most one cycle for the ordered sum's read, on top
of the arbitration among the contexts that do request. An integer reduction
of ``m`` source registers needs ``4m + 5`` read steps (the start value, the
source rows and the four old rows), so beside a long ``vfredosum`` of
another context, with no third context, its latency grows by at most
``4m + 5`` cycles over its unloaded latency (``xlu_osum_neighbour`` measures
it).

The tree, the fold node and the final node are shared in the same way. A
source row of any FP reduction is one read step, granted by the same
weighted deficit arbitration as every other step, and a row never waits
inside the tree, so contexts share the tree in proportion to their weights
at row-step granularity. A ``vfredosum`` uses its own FMA and never holds a
row of another context's reduction in the tree. Each context's final chain
has at most one operation in flight, so it waits at most ``NumCtx - 1``
cycles per join for other contexts' chains.

Without another context's cross-lane work, a ``vfredusum``, ``vfredmin`` or
``vfredmax`` of 512 elements at SEW 64 and LMUL 8 in the large build (1,024
elements at SEW 32) completes, its result written to vd and its completion
reported, within 200 cycles of its last source row being ready in every lane
group. ``xlu_fredusum_latency`` measures this at the top level on both
builds.

The mask step of a masked lane micro-op is a read step like any other, so it
waits behind the read grants of every context that requests the port. The
commit bound of a context inside its minimums therefore carries a cross-lane
term for masked work, worked out in the interface guide (section "Progress
within the minimums").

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
highest valid addresses. A group never mixes contexts. The sorter's ready
is low in reset and in the first cycle after it, and high in every later
cycle in which its output is free.

Reads in flight at a flush
--------------------------

A flush marks every allocated read tracker of the context as dropped,
whether its read is still on AXI or has returned. The data of a dropped
tracker is discarded, and the tracker is freed when it reaches the head of
its context's delivery order, after its R has arrived. No epoch is compared
at R, because the number of flushes during one read has no bound.
Because a dropped tracker outlives the memory-order entry of its load, the
context's busy status (STATUS in the interface guide) is the OR of a
non-empty memory-order queue and any read tracker the context holds on
either port.

A strided load's elements are sent to the sorter in aligned groups of 16
element numbers of one micro-op. One single-beat read serves every element
of a group that falls in its line, and the tracker records which elements
those are. The range of a strided load is treated as unknown for ordering.

Rules for later releases
------------------------

These rules hold for parts that are not built yet:

* When a context has free private registers while shared registers hold its
  architectural state, rename inserts copy micro-ops that move that state
  into private registers and return the shared ones, also while the context
  is idle.

Lane group
----------

Each lane group keeps its slice of the VRF in eight banks per lane, each a
one-read one-write RAM of ``NumPregs x 4 / 8`` words. Row ``r`` of physical
register ``p`` sits in bank ``{p[0], r}`` at word ``p / 2``. The three
sources of a step therefore fall into at most two banks, and consecutive
rows of a micro-op use disjoint banks.

The operand collector holds up to four arithmetic steps in arrival order.
Every cycle the eight read ports are granted in this order: cross-lane
reads, the read of a half-word load write, the reads of a partial load row,
then the collector's slots oldest first and the store transfer row, which
goes ahead of the collector in the cycle after it lost a bank to it.
Operands of one slot that name the same register share a read. Only the
oldest slot may leave, once all its operands are read and the write-back
cycle of its unit is free, and each unit's write-back cycle is reserved as
it leaves. A three-source FMA step needs two cycles of one bank, but the
next step uses other banks, so back-to-back FMA rows leave at one row per
cycle while a store transfer reads and a load writes the same slice.

.. list-table:: Lane group rates per lane and cycle
   :header-rows: 1

   * - Port
     - Capacity
     - Used by the throughput loop
   * - Bank reads
     - 8
     - 3 FMA sources and 1 store row
   * - Bank writes
     - 8
     - 1 FMA result and 1 load row

The FMA pipe is six stages deep from its input register. The operation is
mapped onto ``a x b + c`` in the read data stage, so the first stage holds
only the 12 x 12 partial products and the exponent difference, and the
second stage reduces them with the aligned addend to two rows. The third
stage adds the two rows in slices of 32 bits with carry-in 0 and 1, and the
fourth selects the slices. Every stage thus holds at most one short carry
chain or one small multiply.

Every stage, slot and intake register carries its step's context and
epoch. A flush drops the flushed context's steps only, and the lane group
raises ``lg_ctu_stale[ctx]`` while any register still holds a step of an
older epoch. Bank reads are requested without the flush check, to keep the
flush off the read ports, so a flushed step can still read for a cycle or
two, but it never writes.

The RAM wrapper returns read data in the cycle after the read only. Every
reader in the lane group takes it in that cycle.

``LatAlu``, ``LatMul``, ``LatFma`` and ``LatFmisc`` in ``sph_pkg`` are the
nominal cycles from a step's acceptance to its VRF write, with no bank
conflict.
