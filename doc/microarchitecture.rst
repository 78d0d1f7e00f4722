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
register, 16 RS entries per bank, a ROB of 32 micro-ops, an instruction
queue of 16 and a memory-order queue of 32 entries per context.

Queue budgets
~~~~~~~~~~~~~

``make throughput`` prints one row for each per-context queue and pool of
the throughput loop (context 0): the instruction queue, the memory-order
queue, the ROB, the store data buffer, RS entries and read and write
trackers. Each row gives the average number held, the context's limit, the
cycles in which the queue or pool was full, and the cycles in which the FMA
pipes sat idle while it was full, counted in whole lane groups. RS entries
are averaged over the banks and trackers over the ports, and either counts
as full when one bank or port is. Read trackers count as full at the
early-load limit, 9 below the minimum plus the cap, because an early request
never takes the last 8 trackers of the minimum. A full queue whose idle FMA
cycles are near zero is a symptom of decode running ahead, not a cause.

The results guide gives the table of this release's throughput loop.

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
For an indexed access the data EMUL is LMUL, and the index EMUL (LMUL x
index EEW / SEW) may also be 1/2, where the indices fill half of one
register (``vluxei32.v`` at SEW 64 and LMUL 1).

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

A receiver drops the micro-op in the stage when the flush of its context
reaches the receiver in the same cycle. Its readiness still counts it in that
cycle, which only delays a grant by one cycle. The ROB also drops a micro-op
whose ``issue_ctu_alloc.epoch`` is not the context's current epoch (see
`Flush distribution`_).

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
the commit of the second frees the register of the first. Only the first
micro-op counts its body in the element-operation counter. The second
(``OpMerge`` or ``OpMergeInv``) has ``elem_ops`` 0, so a merge adds its body
to ELEMOPS once. In both micro-ops the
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

Copy micro-ops
~~~~~~~~~~~~~~

Rename moves a context's architectural state out of the shared register pool
and into its own free private registers with copy micro-ops. A copy renames
one architectural register onto a private register and moves the whole
register there, as ``vmv1r.v`` would. Its commit frees the shared register
to the shared list in the usual way, so an idle context returns its shared
registers and its share of the pool goes to the other contexts.

Architectural register ``v`` of context ``c`` is a copy candidate when its
speculative and committed mappings are the same shared register. Equal
mappings mean that no writer of ``v`` is in flight, a copy included. Rename
picks the lowest-numbered candidate of each context from its flops, a cycle
ahead of the copy, and drops that choice when the context's speculative map
changes in the same cycle.

A copy of context ``c`` is ready when all of the following hold:

* ``c`` is enabled (CTRL bit 0),
* ``c`` has no cracked micro-op waiting at rename,
* ``c`` has a free private register and a free ROB entry,
* every RS bank has an entry for ``c`` inside its minimum
  (``rs_issue_ready[g][c]`` set and ``rs_issue_shared[g][c]`` clear), and
* ``ctu_all_flush`` does not name ``c``.

Rename sends a ready copy in any cycle in which the arbiter grants no
cracked micro-op, and in every copy slot. A copy slot is one cycle in eight,
counted from reset. In a slot a ready copy goes ahead of the arbiter's
grant, which is not taken and costs its context no credit. A slot in which
no copy is ready is an ordinary rename cycle. When several contexts have a
copy ready, they take turns, starting after the context that sent the last
copy. A copy therefore never takes a shared register, a shared RS entry or a
shared store data slot, and copies take at most one rename cycle in eight
from cracked micro-ops. A context whose RS minimum is 0 in some bank sends
no copies.

A disabled context sends no copies, because its minimums are not reserved
and the sum check on the minimums counts only enabled contexts. An RS entry
inside a disabled context's own minimum can therefore be one that an enabled
context's unused minimum depends on. A disabled context keeps its shared
registers until it is enabled again.

Take an enabled context that holds ``S`` shared registers as architectural
state, has no micro-op waiting at rename, and commits its last micro-op in
flight in cycle ``T``. Its RS minimum is at least 1 in every bank. While the
other contexts keep rename busy with micro-ops that use no lane group
(``vset*``, and instructions at vl 0 whose micro-ops are all dropped), all
``S`` of its shared registers are back in the shared free list by cycle
``T + 8 x S + 64``. When several contexts send copies at once, ``S`` is the
sum of the shared registers that they hold. While other contexts also have
rows in the lane groups, each copy waits in addition for its rows to be
selected by weight in every RS bank, and this bound does not apply.

The copy is an ordinary micro-op on ``issue_all_uop``:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``op``, ``fu``
     - ``OpMv``, ``FuAlu``
   * - ``sew64``, ``masked``
     - 1, 0
   * - ``vs1``
     - the shared register, ``vs1_valid`` set
   * - ``vs2``, ``vs3``
     - unused
   * - ``vd``
     - the lowest free private register of the context
   * - ``old_vd``
     - the shared register, ``old_valid`` clear
   * - ``body_start``, ``body_end``
     - 0 and VLEN / 64, the whole register
   * - receivers
     - every RS bank, and the CTU waits for every lane group

Its ROB entry has ``vd_valid`` set with ``arch_vd = v``, and ``first`` set
with ``last``, ``trap``, ``vstart_write``, ``store`` and ``mem`` clear. The
copy therefore sends no completion response and leaves vstart alone. It adds
0 to the context's element-operation counter (``elem_ops`` is 0) and does
not count in DSTALL.

A flush treats a copy as any younger micro-op. The receivers drop it by its
epoch, and rename rebuilds the RAT and free lists from the committed maps,
which still name the shared register. The private register of a copy in
flight, in the dispatch stage or renamed in the flush cycle itself, is not
owned in the committed state and returns to the private list with the
rebuild. A copy that has committed before the flush has already freed its
shared register and owns its private one. Every physical register therefore
keeps exactly one owner. This holds equally when rename sees the flush one
cycle after the CTU decides it, because the rebuild does not depend on which
micro-ops were renamed in between.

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

Rename registers the credit, ``lsq_issue_sdb_shared`` and
``lsq_issue_sdb_wait`` before it uses them, so it decides on the values of
the previous cycle. These already count the store that was then in the
dispatch stage. Rename takes the slots of the store now in its dispatch stage
off every context's credit, because they can come out of the shared part, and
treats that store's context as past its minimum. In the cycle after a write
changes any context's ``enable``, ``sdb_min`` or ``sdb_cap``, every credit
reads as 0. A store can therefore wait one cycle longer than the LSQ's credit
alone would require, but rename never sends a store that the LSQ's current
credit does not cover.

A ``vlm.v`` or ``vsm.v`` descriptor (``MemMask``) counts bytes in ``vl``
and ``vstart``, so the window is checked per byte and a fault is reported at
the first faulting byte. A ``vs<n>r.v`` descriptor (``MemWhole``) counts
32-bit words, with the body rounded out to whole words, and ``stride`` holds
vstart in bytes. Its window is checked per byte, from the byte vstart to the
last byte of the group, and the LSQ reports a fault at the first byte that
lies outside the window. The store drain starts a ``vs<n>r.v`` at the byte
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

Each memory-order queue has two walkers. The load walker takes loads and
fences in program order and posts rows, and the store walker takes stores in
program order and reports each store micro-op once its data is in the store
data buffer. A load is therefore posted while an older store of its context
still waits for data, which may come from an FMA that waits for that load.
The load walker posts row 0 of a micro-op in the cycle it takes the
micro-op, so a micro-op whose lines have returned takes one cycle a row. The
LSQ sends one report a cycle, chosen round robin among contexts, and a
context's report carries a store completion beside a load post of row 0, 1
or 2, which completes nothing.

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
context's committed vtype, vl and vill and the new vstart, empties the
context's ROB and increments the context's epoch on ``ctu_all_epoch`` in the
same edge. The other units receive the flush one cycle later, as the next
section describes. Every unit then drops the context's work whose epoch
differs from the current one, and rename restores the RAT and free lists from
the committed copy. Nothing of another context is touched.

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
they hold anything of the context (a row in a pipeline, a job, a load
group in the sorter, a write to the VRF or a report) whose epoch is not the context's
current one in their own flush stage. The CTU registers these inputs and
takes no trap of a context while any of them is raised, nor in the two
cycles after it flushed that context, which is how long the flush and the
stale indication take to come back to it. A trap that is ready waits at the
head, and the ROB keeps accepting younger micro-ops, which the flush then
discards. At most two epochs of one context are therefore in flight, and a
stale report can never match the current epoch, however many traps follow
one another. The CTU checker asserts that every report of a context's current
epoch names a ROB entry between head and tail that still waits for that unit.

Flush distribution
------------------

The CTU's flush and epochs reach every other unit through a flush stage
(``sph_flush_stage``), one register at the input of each receiving unit: the
issue unit (decode and rename), every RS bank and lane group, the XLU, the
sorter and the LSQ. Commits reach the issue unit and the LSQ through a
commit stage (``sph_commit_stage``) of the same depth. Every unit therefore sees a flush, the new epoch
and a commit in the same cycle, exactly one cycle after the CTU decides them.
When the CTU flushes a context in cycle ``T``, the other units act on the
flush in cycle ``T+1``, and "the flush" in this guide means this distributed
flush unless the CTU's own cycle is named. The CTU itself empties the ROB and
increments the epoch in cycle ``T``.

.. list-table:: CTU outputs and their delay to the units
   :header-rows: 1

   * - Channel
     - Receivers
     - Cycles after the CTU
   * - ``ctu_all_flush``
     - issue, RS banks, lane groups, XLU, sorter, LSQ
     - 1
   * - ``ctu_all_epoch``
     - issue, RS banks, lane groups, XLU, sorter, LSQ
     - 1
   * - ``ctu_all_commit``
     - issue, LSQ
     - 1

Between the CTU's decision and the flush, the units go on working for the
context for one cycle, and some of that work is held in a boundary register
when the flush arrives. Every transfer between units therefore carries the
epoch of its micro-op, every receiver drops a transfer whose epoch is not the
current one of its own flush stage, and the flush returns the registers,
trackers and memory-order entries of every micro-op of the old epoch, whether
or not the CTU saw it:

.. list-table:: Work of the old epoch around a flush
   :header-rows: 1

   * - Work
     - Outcome
   * - The dispatch stage holds a micro-op in cycle ``T`` (granted in
       ``T-1``).
     - The ROB drops its allocation on the CTU's flush. The RS banks, the
       XLU and the LSQ build entries from it, which the flush in ``T+1``
       clears with the context's other entries.
   * - Rename grants a micro-op of the context in cycle ``T``.
     - The micro-op reaches the dispatch stage in ``T+1`` with the old
       epoch. The RS banks, the XLU and the LSQ drop it because the flush
       reaches them in that cycle, and the ROB drops it by its epoch.
   * - Either micro-op took a physical register, RS entries or store data
       slots.
     - Rename rebuilds the RAT and both free lists from the committed copies
       in ``T+1``, so every register taken by an uncommitted micro-op
       returns. RS entries and store data slots return with the entries that
       the flush clears.
   * - Decode sends a memory descriptor of the context in cycle ``T``.
     - The LSQ allocates its memory-order entry, and the flush in ``T+1``
       clears it with the context's other uncommitted entries. A read that
       an early load started for it is marked dropped like every read
       tracker of the context.
   * - A unit sends a report of the old epoch in ``T+1`` or later.
     - The CTU ignores it.
   * - A committed store of the context is draining: drain reads, store
       groups in the sorter, the store group buffer, offer queues and write
       staging.
     - Kept and written to memory. This traffic is exempt from the epoch
       rule. No receiver drops it on an epoch check, it does not count in
       ``*_ctu_stale``, and its memory-order entry survives the flush, so
       the store finishes with its last B response and the context's next
       trap does not wait for it.

Rename grants nothing of a flushed context in the cycle of its flush, and
decode sends no descriptor of it, so the issue unit starts the new epoch in
``T+2``. The completion response of the trap leaves the CTU in ``T+1`` at
the earliest and the trap acknowledge comes after the core has taken it, so
the issue unit always sees the flush before the acknowledge.

A commit and the flush of one context never reach a unit in the same cycle.
The CTU commits nothing of a context in the cycle it flushes that context: a
memory fault commits its micro-op, with the elements below vstart written,
and traps in the next cycle, and an illegal instruction commits nothing.
Commits and flushes travel through the same stage, so every unit sees the
faulting micro-op's commit, its register update and its store slot one cycle
before the flush that it caused. Should a commit reach a unit together with
the flush of its context, the commit is applied first: rename folds the
commit of the flush cycle into its committed copies before it restores from
them. The CTU checker asserts that the CTU never shows a commit and a flush of
one context in the same cycle, and the LSQ relies on this, because its flush
clears store data slots and memory-order entries by the committed state of
the cycle before.

Every other channel between units starts or ends at a flop, so no timing
path crosses the logic of two units. The channels whose register is not the
sender's own output register are listed under `Boundary registers`_.

Boundary registers
------------------

A register placed on a channel between units for timing adds latency to that
channel only. Each one is listed here with the cycles it adds.

.. list-table::
   :header-rows: 1

   * - Channel
     - Register at
     - Added cycles
     - Effect
   * - ``ctu_all_flush``, ``ctu_all_epoch``, ``ctu_all_commit``
     - each receiving unit's flush and commit stages
     - 1
     - Every unit sees a flush and a commit one cycle after the CTU.
   * - ``lg_ctu_stale``, ``lsq_ctu_stale``, ``xlu_ctu_stale``
     - the CTU's input
     - 1
     - A trap after an earlier one of its context waits one cycle more.
   * - AXI R of each port (``mem_vpu_r_i``)
     - the LSQ's read port
     - 1
     - A line reaches its tracker and the line RAM one cycle after its R
       beat. R is never stalled, so ``vpu_mem_r_ready_o`` is unchanged.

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
       every row of every micro-op. The drain of an unordered FP reduction
       also starts the final chain and waits for it.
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
       on ``xlu_ctu_done`` if the micro-op waits for the XLU, and pop. A
       micro-op of ``vfredusum``, ``vfredmin`` or ``vfredmax`` other than
       the last waits only until its rows have been handed to the tree.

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
accumulator in the next cycle. At vl 0 a reduction writes nothing. SEW 32
elements are sign-extended (zero extended for ``vredminu`` and
``vredmaxu``), so one 64-bit datapath serves both SEWs.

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

which is never empty, and element 0 of vd takes ``R``. At vl 0 a reduction
writes nothing. With no active element at a vl above 0, ``R`` is vs1[0]
with its bits unchanged in every rounding mode, and no flag is raised.
Otherwise every active element takes part in at least one ``op``, so a
signaling NaN among them raises the invalid flag and a NaN result is the
canonical NaN. ``vfredmin`` and ``vfredmax`` follow the RVV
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
nodes. The area cost of the tree is large, however. With FMA nodes the
large build's XLU grows from 34,000 to 77,600 um2 in synthesis
(``make synth-unit-sph_xlu``, run on the first version of the tree). A
node's FMA keeps its multiplier array, a sum window of three significands
and the matching shifter and leading-zero count, although one multiplicand
is the constant 1.0. A dedicated adder of two significands is expected to
need about half of that and is the intended node, but it has not been built
or synthesized, so the nodes remain FMAs.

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

Because a micro-op other than the last pops as soon as its rows are in the
tree, the rows of one instruction stream into the tree at up to one per
cycle, and only the last micro-op's drain step waits for the tree, the fold
node and the final chain.

Without another context's cross-lane work, a ``vfredusum``, ``vfredmin`` or
``vfredmax`` at LMUL 8 and VLMAX completes, its result written to vd and its
completion reported, within 200 cycles of the later of two events: the last
source row being ready in every lane group, and the instruction's first
micro-op reaching the head of its context's queue with no older job of its
context in the XLU. An older job of the same context, such as a long
``vfredosum``, therefore delays the start of the count and is not part of it.
VLMAX at LMUL 8 is 512 elements at SEW 64 and 1,024 at SEW 32 in the large
build, and 128 and 256 in the small build, which has the same bound.
``xlu_fredusum_latency`` measures it at the top level on both builds, with
every source ready before the reduction is issued, with the sources loaded
just ahead of it, and behind an older ``vfredosum``.

The mask step of a masked lane micro-op is a read step like any other, so it
waits behind the read grants of every context that requests the port. The
commit bound of a context inside its minimums therefore carries a cross-lane
term for masked work, worked out in the interface guide (section "Progress
within the minimums").

Sorter
------

Sorted groups wait behind the sorter in a load buffer and a store buffer per
context. A group enters the sorter only with its place in its own context's
buffer reserved, counting the groups already in the sorter. A load group
that must wait for an older store or fence of its context waits in its own
load buffer, never in the sorter. The sorter therefore never stalls on one
context's lines, byte holds or ordering, and a store's drain can pass a load
group of the same context that waits for that store.

Three stages of the indexed path are shared by all contexts, and each
takes one group of 16 addresses a cycle. Each picks a context by weighted
deficit arbitration at a cost of one group (``sph_wdrr_arb``, the context's
``weight`` and ``burst_credit``), so a weight-4 context gathering beside a
weight-1 one gets four times its groups.

.. list-table::
   :header-rows: 1

   * - Stage
     - A context requests it when
   * - Index reader
     - its indexed load micro-op has the index rows of its next group, its
       mask if it is masked, and room in its load buffer
   * - Sorter intake
     - it has a strided load group from address generation, an indexed
       load group at the index reader's output, or a store group from its
       drain
   * - Window check of indexed stores
     - the oldest indexed store micro-op it has waiting for the check holds
       its index rows and mask (see the memory ordering guide)

Within a context the sorter intake takes the store group, the indexed load
group and the strided load group in turn, skipping the kinds that are not
waiting. An indexed load group waits at the index reader's output until its
context wins the intake, and the index reader holds its pipeline meanwhile.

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
cycle in which its output is free. The output leaves 13 cycles after the
intake (the input register, 10 sort layers, the merge stage and the output
register). A flush
drops the flushed context's load groups in every stage, but never a store
group, because a store group belongs to a committed store.

The LSQ registers a load group as it leaves the sorter and writes it into the
load buffer in the next cycle, so a group waits one cycle between the sorter
output and the buffer. A flush of its context drops it in that register too.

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
only the 9 x 9 partial products (8 x 8 at FP32) and the exponent difference,
and the second stage reduces them with the aligned addend to two rows. The
third stage adds the two rows in slices of 32 bits with carry-in 0 and 1 and
resolves the carry into each slice for both. The fourth stage takes the sign
of the sum from the top slice, counts the leading zeros of the four values
of every slice (either carry-in, plain or complemented) in parallel with a
tree counter (``sph_lzc``), picks the magnitude and each slice's count, and
takes the count of the highest slice that holds a one. The fifth stage
normalizes and the sixth rounds. Every stage thus holds at most one short
carry chain or one small multiply. The FP reduction nodes of the XLU use the
same FMA.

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
