Sphene-VPU interface
====================

``sph_vpu`` is a vector unit shared by the scalar cores of one cluster. Each
core owns one context and talks to it through its own issue and completion
channels. The block is configured through one APB4 slave and reaches memory
through AXI4 masters on the same clock. Types and widths below are those of
``sph_pkg``. The large build has 4 contexts and 2 AXI ports, the small build
2 contexts and 1 port.

Clock and reset
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Description
   * - ``clk_i``
     - in
     - Single clock, 400 MHz target. Every port is sampled on its rising edge.
   * - ``rst_ni``
     - in
     - Active-low asynchronous reset. Deassertion must be synchronous to
       ``clk_i``.

While ``rst_ni`` is low, every ready and valid output is low, so no port
accepts or starts a transfer. Reset returns every context, queue, counter and
configuration register to its reset value: all instructions in flight are
discarded without a response, and transfers that were open on AXI are
abandoned. The environment must reset the AXI slaves and the cores together
with the block. Every port may start a transfer in the first cycle after
``rst_ni`` is high. After reset every context has vill set, vl 0 and
vstart 0, and its vector register contents are undefined.

Core issue channel
------------------

One channel per context ``c``, indexed by ``c`` in each packed array.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``core_vpu_issue_valid_i[c]``
     - in
     - An instruction is offered.
   * - ``core_vpu_issue_i[c]``
     - in
     - ``core_issue_t``: ``insn`` (32-bit instruction word), ``rs1``,
       ``rs2`` (64-bit integer operands), ``fscalar`` (64-bit FP operand,
       NaN-boxed for FP32), ``frm`` (dynamic rounding mode), ``tag``
       (8-bit core tag returned on completion).
   * - ``vpu_core_issue_ready_o[c]``
     - out
     - The context accepts the instruction in this cycle.
   * - ``vpu_core_vl_valid_o[c]``
     - out
     - Pulses for one cycle, in the cycle after a ``vsetvli``,
       ``vsetivli`` or ``vsetvl`` was accepted.
   * - ``vpu_core_vl_o[c]``
     - out
     - The new vl, zero-extended, valid with ``vpu_core_vl_valid_o``.

An instruction is accepted on a rising edge where valid and ready are both
high. The payload must be stable while valid is high and ready is low, and
valid may not be withdrawn before acceptance. The core sends only vector
instructions (OP-V, the vector loads and stores of LOAD-FP and STORE-FP, and
CSR instructions naming a vector CSR) and FENCE (MISC-MEM with funct3 000,
whatever its predecessor and successor sets). Operands are the values the scalar core
read when it issued the instruction: ``rs1`` is the base address of a memory
access, the scalar of a ``.vx`` form or the AVL of ``vsetvli``, ``rs2`` is the
stride of a strided access or the vtype of ``vsetvl``, and ``fscalar`` is the
scalar of a ``.vf`` form. ``frm`` is used when the instruction's rounding mode
is dynamic.

``vsetvl``, ``vsetvli`` and ``vsetivli`` take effect at acceptance. Their vl
follows on ``vpu_core_vl_o`` in the next cycle, so the core can write the
destination register without waiting for older vector work. vl is computed as
``min(AVL, VLMAX)``. A vtype the block does not support (SEW other than 32 or
64, reserved LMUL, fractional LMUL, a reserved bit set) sets vill and returns
vl 0. With ``rs1 = x0`` and ``rd != x0`` AVL is taken as VLMAX, and with both
``x0`` vl is kept. Software must not use the form with both ``x0`` to change
VLMAX, which RVV reserves. A CSR access neither uses nor clears vstart.

A context whose enable bit is clear keeps its ready low.

Completion channel
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``vpu_core_cmpl_valid_o[c]``
     - out
     - A completion response is offered.
   * - ``vpu_core_cmpl_o[c]``
     - out
     - ``core_cmpl_t``, fields below.
   * - ``core_vpu_cmpl_ready_i[c]``
     - in
     - The core takes the response in this cycle.
   * - ``core_vpu_trap_ack_i[c]``
     - in
     - One-cycle pulse after the core has taken a trap response.
   * - ``vpu_core_error_o[c]``
     - out
     - High while the context's imprecise store error status is set.
   * - ``vpu_irq_o``
     - out
     - High while any context has its error status and interrupt enable set.

.. list-table:: ``core_cmpl_t`` fields
   :header-rows: 1

   * - Field
     - Meaning
   * - ``tag``
     - The core tag of the instruction.
   * - ``trap``
     - The instruction trapped. ``cause`` and ``vstart`` are valid.
   * - ``cause``
     - 2 illegal instruction, 4 load address misaligned, 5 load access
       fault, 6 store address misaligned, 7 store access fault.
   * - ``vstart``
     - Element at which a memory access trapped, in bytes for ``vs<n>r.v``.
       0 for other traps. It is log2(VLEN) bits wide (12 on the large build,
       10 on the small build).
   * - ``scalar``
     - Result of ``vmv.x.s``, ``vfmv.f.s``, ``vcpop.m``, ``vfirst.m`` and of
       a vector CSR read. 0 otherwise.
   * - ``vl_valid``, ``vl``
     - New vl of a fault-only-first load that trimmed it.
   * - ``fflags``
     - FP exception flags accrued by the instruction (NV, DZ, OF, UF, NX).
   * - ``store_err``
     - An imprecise store error was raised for this context since the
       previous response (see Memory ordering for the cycle that decides).

Every accepted instruction gets exactly one response, in program order, when
it commits or traps. This includes ``vsetvl`` forms and CSR accesses. The
response holds valid and payload until it is taken.

When an instruction traps, its response carries ``trap``, and every younger
instruction of the context that was already accepted is discarded without a
response. Elements below ``vstart`` of a trapping load or store have been
written, later elements are untouched, and the destination registers keep
their old values there. The context then holds its issue ready low until it
sees ``core_vpu_trap_ack_i``. Between the trap response and the
acknowledge, the core may withdraw an offer that was not accepted, and it must
do so before it raises the acknowledge if it resumes from the trapping
instruction. The core resumes by reissuing from the trapping
instruction, with the vector CSRs as the trap left them.

A load or store trap sets vstart to the faulting element. The elements of
``vlm.v``, ``vsm.v`` and ``vs<n>r.v`` are bytes. A ``vlm.v`` or ``vsm.v``
may start at any byte address and traps at its first byte outside the
window, and a ``vlm.v`` also at the first byte of its body that a failing
read beat serves. An illegal
instruction leaves vstart as the last committed CSR write or trap set it, or
0 once a vector instruction after that write has committed. A ``csrr`` of
vstart after the acknowledge returns this value, and the next vector
instruction starts from it.

After accepting a fault-only-first load (``vle32ff.v``, ``vle64ff.v``), the
context holds its issue ready low until every line of the load has returned
or been cut by the window check. Other contexts keep accepting. The load then
takes the lowest element that faults, on the window, on alignment or by a
read error at the lowest active element of the failing beat:

.. list-table::
   :header-rows: 1

   * - Lowest faulting element
     - Outcome
   * - None below vl
     - The load completes and vl is unchanged. ``vl_valid`` is 0.
   * - Element ``f`` above 0
     - The load completes without a trap. Elements below ``f`` are loaded,
       and elements from ``f`` on keep their old values. vl becomes ``f``,
       and the response carries ``vl_valid`` and ``vl = f``. Every younger
       instruction runs with the new vl.
   * - Element 0
     - The load traps with vstart 0 as any load does, and vl is unchanged.

A load that starts at a vstart above 0 and faults at that element sets vl
to vstart. Lines past a read error may have been read before the error
returned, but none of their data is written. The load counts in ELEMOPS with
the elements of the vl it was issued with.

Vector CSRs
-----------

``csrrw``, ``csrrs``, ``csrrc`` and their immediate forms naming ``vstart``
(0x008), ``vl`` (0xC20), ``vtype`` (0xC21) and ``vlenb`` (0xC22) are sent on
the issue channel. The old value returns in ``scalar``. Only ``vstart`` is
writable, and it keeps the low log2(VLEN) bits of the written value, enough
for any byte of a whole-register group. The fixed-point CSRs ``vxsat``, ``vxrm`` and ``vcsr`` are not
implemented and trap as illegal instructions. Writes to read-only CSRs trap
as illegal instructions.

Instruction subset
------------------

SEW is 32 or 64 and LMUL 1, 2, 4 or 8. Tail and mask policy are undisturbed
whatever ``vta`` and ``vma`` say. The supported instructions are listed in
the microarchitecture guide. Everything else traps as an illegal instruction
at commit, in program order.

Configuration port
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Description
   * - ``apb_vpu_req_i``
     - in
     - ``apb_req_t``: ``psel``, ``penable``, ``pwrite``, ``paddr`` (12 bits),
       ``pwdata``, ``pstrb``, ``pprot``.
   * - ``vpu_apb_rsp_o``
     - out
     - ``apb_rsp_t``: ``pready``, ``prdata``, ``pslverr``.

The slave follows APB4 and answers every access after exactly one wait state.
``pready`` is low in the first cycle of the access phase and high in the
second, together with ``prdata`` and ``pslverr``. A write is checked in the
first cycle and takes effect at the end of the second. ``pready`` is low
during reset and outside an access phase. Byte strobes are honoured on every writable
register, ``paddr[1:0]`` and ``pprot`` are ignored, and writes to read-only
registers are ignored without an error. An access to an unmapped address
reads 0, ignores writes and sets ``pslverr``. The register map is in
`Registers`_.

Memory ports
------------

Port ``p`` of ``NumPorts`` is one AXI4 master with 48-bit addresses and
512-bit data, indexed by ``p`` in each packed array.

.. list-table::
   :header-rows: 1

   * - Ports
     - Type
     - Notes
   * - ``vpu_mem_ar_valid_o``, ``vpu_mem_ar_o``, ``mem_vpu_ar_ready_i``
     - ``axi_ar_t``
     - ``id`` is ``$clog2(read trackers)`` bits: 7 in the large build,
       6 in the small build.
   * - ``mem_vpu_r_valid_i``, ``mem_vpu_r_i``, ``vpu_mem_r_ready_o``
     - ``axi_r_t``
     - ``resp`` OKAY, SLVERR or DECERR.
   * - ``vpu_mem_aw_valid_o``, ``vpu_mem_aw_o``, ``mem_vpu_aw_ready_i``
     - ``axi_aw_t``
     - ``id`` is ``$clog2(write trackers)`` bits: 6 in the large build,
       5 in the small build.
   * - ``vpu_mem_w_valid_o``, ``vpu_mem_w_o``, ``mem_vpu_w_ready_i``
     - ``axi_w_t``
     - W beats follow AW in AW order.
   * - ``mem_vpu_b_valid_i``, ``mem_vpu_b_i``, ``vpu_mem_b_ready_o``
     - ``axi_b_t``
     -

Every transaction is an INCR burst of 64-byte beats (``size`` 6) of 1 to 4
beats, aligned to 64 bytes, that stays inside one 256-byte chunk. A 64-byte
line at address ``a`` always goes to port ``(a / 256) mod NumPorts``.
``cache`` is 0b0011 and ``prot`` is 0b010 (non-secure, unprivileged, data).
Read responses may return in any order across IDs, and R beats of different
IDs may interleave. IDs in flight are unique per port and channel, so the
slave may reorder freely. W beats may be presented before their AW is
accepted, by at most two bursts per port, so a slave must accept AW without
waiting for W. The block issues no
exclusive or locked accesses. Write strobes name exactly the bytes written,
and an all-masked store produces no transaction. The block always accepts R
and B beats, but a slave must not rely on it.

Memory ordering
---------------

Within one context, vector loads and stores take effect in program order: a
load returns the data of every older store of its context to the same bytes,
and a store overwrites every older access of its context. Within one store
instruction the highest-numbered element wins where two elements write the
same bytes. Stores write memory only after they commit. A fence completes
when every older load of its context has its data and every older store its
last B response, whether that response is OKAY or an error. Between contexts the order is free: the block adds no
ordering between accesses of different contexts, and a request never carries
bytes of two contexts.

Every element must lie wholly inside its context's window
``[base, bound)`` and be aligned to its EEW. An element that does not makes
the instruction trap at that element, and no element at or past it is
requested. A read response with SLVERR or DECERR makes the load trap at the
lowest element served by that beat. A B response with SLVERR or DECERR on a
committed store sets the context's imprecise error status and address and
raises ``vpu_core_error_o[c]``. ERR_STATUS, ERR_ADDR, ``vpu_core_error_o``
and ``vpu_irq_o`` change two cycles after the B handshake. ERR_ADDR holds
the start address of the failing write burst, that of the lower port when
both ports fail for the context in one cycle. ``store_err`` is set on the
response of the first instruction of the context that commits or traps in
the cycle after the B handshake or later, so at the latest on the response
of the first instruction accepted after that B handshake. Errors of several
ports in one cycle are all taken.

Progress within the minimums
----------------------------

A context whose micro-ops stay inside its minimums keeps committing while the
other contexts saturate the block. Take a micro-op of context ``v`` without
memory access that is the oldest uncommitted micro-op of its context, has its
sources ready, and needs no shared resource. With ``N`` contexts, ``w[c]``
the weight and ``B[c]`` the burst credit of context ``c``, and ``L`` the
lane-group latency of its operation (at most 10 cycles), it commits within

``T = R + 1 + X + S + L + 2`` cycles,

where ``R`` bounds the wait at rename, ``X`` the wait for its mask in the
cross-lane unit and ``S`` the selection of its four rows in a bank:

* ``R = N - 1 + sum over c != v of C[c]``. ``C[c]`` is the rename credit of
  context ``c``, at most ``max(B[c], 4 w[c]) + 4 w[c]`` while context ``c``
  claims no shared pool, and at most 1023 in any case.
* ``X = 0`` for an unmasked micro-op. For a masked one, ``X = 2 G + 6``
  with ``G = N + sum over c != v of (max(B[c], 4 w[c]) + 4 w[c])``.
* ``S = 4 N + sum over c != v of (max(B[c], 4 w[c]) + 4 w[c])``, plus any
  cycles in which the lane group refuses a step.

``G`` counts the read grants of the cross-lane unit up to and including the
mask read of ``v``. That unit grants one row read a cycle by weighted deficit
with a cost of one row, and no context waits there on a shared pool, so the
credit of a context never exceeds ``max(B[c], 4 w[c])``. The unit refills
only when no requester has credit, and it passes the grant round robin among
the requesters with credit after every grant. Before ``v`` is granted, every
other context spends at most the credit it held, and then at most its refill
of ``4 w[c]``. The rename and select bounds count the other contexts in the
same way. The round robin in fact lets each of them take only one grant of
its refill before ``v``, so ``G`` is not tight. Each grant is counted as two
cycles to cover a copy write or a load write that holds the lane groups for a
cycle between two reads. The job offers its mask read within 2 cycles of
dispatch, and the bits reach the RS banks 4 cycles after the grant, which
gives the 6. Longer refusals by the lane groups add to ``X`` as they add to
``S``.

With the reset values (weight 1, burst credit 32) and three other contexts,
``R`` is at most 111 and ``S`` at most 124, so ``T`` is at most 248 cycles for
an unmasked micro-op. ``G`` is then 112 and ``X`` 230, so a masked micro-op
commits within 478 cycles. If every other context has waited long on a shared
pool, ``R`` grows to at most 3072, and ``T`` to at most 3209 unmasked and
3439 masked. A load or store adds the tracker arbitration of its port, which
uses the same rule with a cost of one beat, and the latency of the memory.
No interleaving of the other contexts can take a resource inside ``v``'s
minimums. The bound follows from the arbiters. The formal proof of the
arbiter covers the wait of one held request (``make formal``), and
``iso_min_share_xlu`` checks the masked case against ``T`` beside three
contexts running register gathers, whose shared-register caps are set to 0
so that none claims a shared pool.

Take an instruction accepted on the issue channel in cycle ``a``, whose
context has nothing older in flight and whose sources were written by
instructions that have completed. Its first micro-op is written into the ROB
at the end of cycle ``a + 3``, so ``T`` starts in cycle ``a + 4``. The first
micro-op of a reduction heads its context's queue in the cross-lane unit in
cycle ``a + 4`` as well, which starts the bound of the microarchitecture
guide (Latency beside an ordered sum).

Registers
---------

Global registers sit at offsets below 0x100. Context ``c`` has a block of
registers at ``0x100 + 0x80 * c``. All registers are 32 bits.

.. list-table:: Global registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - ID
     - RO
     - 0x53504856
     - Block identifier.
   * - 0x004
     - BUILD
     - RO
     - build
     - [3:0] contexts, [7:4] lane groups, [11:8] lanes per group,
       [15:12] AXI ports, [31:16] VLEN.
   * - 0x008
     - IRQ_STATUS
     - RO
     - 0
     - Bit ``c`` is context ``c``'s error status and interrupt enable.

.. list-table:: Context registers, offset within the context's block
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x00
     - CTRL
     - RW
     - 0
     - [0] enable, [1] interrupt enable.
   * - 0x04
     - ARB
     - RW
     - 0x0000_2001
     - [3:0] weight (0 reads as 1), [15:8] burst credit.
   * - 0x08
     - WIN_BASE_LO
     - RW
     - 0
     - Window base [31:0], staged.
   * - 0x0C
     - WIN_BASE_HI
     - RW
     - 0
     - Window base [47:32] in [15:0], staged.
   * - 0x10
     - WIN_BOUND_LO
     - RW
     - 0
     - Window bound [31:0] (exclusive), staged.
   * - 0x14
     - WIN_BOUND_HI
     - RW
     - 0
     - Window bound [47:32] in [15:0]. The write moves the staged window
       into use.
   * - 0x18
     - PREG
     - RW
     - 16 (large), 32 (small)
     - [5:0] cap on shared physical registers.
   * - 0x1C
     - RS
     - RW
     - min 2, cap 8 (large), min 2, cap 12 (small)
     - [4:0] minimum RS entries per bank, [12:8] cap on shared entries.
   * - 0x20
     - RDTRK
     - RW
     - min 8, cap 96 (large), min 8, cap 48 (small)
     - [7:0] minimum read trackers per port, [15:8] cap on shared ones.
   * - 0x24
     - WRTRK
     - RW
     - min 4, cap 48 (large), min 4, cap 24 (small)
     - [6:0] minimum write trackers per port, [14:8] cap.
   * - 0x28
     - SDB
     - RW
     - min 3, cap 29 (large), min 3, cap 5 (small)
     - [4:0] minimum store data slots, [12:8] cap.
   * - 0x30
     - ELEMOPS_LO
     - RO
     - 0
     - Committed element-operations [31:0].
   * - 0x34
     - ELEMOPS_HI
     - RO
     - 0
     - Committed element-operations [63:32].
   * - 0x38
     - DSTALL
     - RO
     - 0
     - Cycles with a micro-op waiting at rename and none dispatched.
   * - 0x3C
     - MSTALL
     - RO
     - 0
     - Cycles with a memory request of the context waiting for a tracker.
   * - 0x40
     - ERR_STATUS
     - RW1C
     - 0
     - [0] imprecise store error.
   * - 0x44
     - ERR_ADDR_LO
     - RO
     - 0
     - Address [31:0] of the first failing write after the status was clear.
   * - 0x48
     - ERR_ADDR_HI
     - RO
     - 0
     - Address [47:32] in [15:0].
   * - 0x4C
     - STATUS
     - RO
     - 0
     - [0] memory busy.

A context that runs alone can take every shared entry, and needs to for the
full rate of a streaming loop. Leave its minimums at their reset values and
set its RS cap to 14 and its read-tracker cap to 120 (56 on the small build).
Set the caps back when other contexts are enabled, or the lone context can
hold the whole shared pool while they wait at their minimums.

Minimums are reserved. Entries, slots and trackers below an enabled
context's minimum are never given to another context, even while the owner
is idle. A context holds at most its minimum plus its cap of each resource
(RS entries per bank, store data slots, read and write trackers per port) and
at most its cap of shared physical registers beyond its 40 private ones. The
weight sets the context's share at rename (one micro-op), at each RS bank's
select (one row) and at tracker allocation (one beat). The burst credit is
the credit an idle context keeps for a burst when it wakes.

Shared physical registers that hold a context's architectural state are
moved back into its free private registers by copy micro-ops, also while
the context is idle, so an idle context ends up holding no shared register
once its private registers can take its state. Copies take at most one
rename cycle in eight from other work, and they add nothing to ELEMOPS or
DSTALL. A disabled context sends no copies and keeps its shared registers.
The microarchitecture guide gives the bound on the return (see Copy
micro-ops).

A write that would make the sum of enabled contexts' minimums exceed a
resource, or sets a read-tracker minimum below 8 or a store-slot minimum below
3 on an enabled context, is refused with ``pslverr`` and leaves the register
unchanged. A CTRL write that enables a context is refused in the same way
when the context's own minimums are below those floors or would overflow a
resource. The counters are 64 bits (ELEMOPS) and 32 bits (DSTALL, MSTALL),
saturate at all ones, and lag the counted event by one cycle. Reading
ELEMOPS_LO latches the high half, which ELEMOPS_HI then returns, so the pair
reads as one value. A store error in the cycle that ERR_STATUS is cleared
sets the status again and records its own address.

ELEMOPS adds each committed instruction's body, elements vstart to vl - 1
with masked-off elements included (a masked ``vadd.vv`` at vl 37 adds 37).
vset forms, CSR accesses, fences, illegal instructions and instructions
whose body is empty (vl 0, or vstart at or past vl) add 0. The classes
below differ.

.. list-table::
   :header-rows: 1

   * - Instruction
     - ELEMOPS adds
   * - ``vl<n>re<eew>.v``
     - n x VLEN / EEW, less vstart (``vl2re64.v`` adds 128 in the large
       build)
   * - ``vs<n>r.v``
     - n x VLEN / 32, the words moved, less vstart in words
   * - ``vlm.v``, ``vsm.v``
     - the bytes moved, ceil(vl / 8), less vstart
   * - ``vmv<n>r.v``
     - n x VLEN / SEW, less vstart
   * - Mask-register logic (``vmand.mm`` and the other seven)
     - VLEN / SEW at any vl above vstart
   * - ``vmv.x.s``, ``vfmv.f.s``
     - 1, also at vl 0
   * - ``vcpop.m``, ``vfirst.m``
     - 1, and 0 at vl 0
   * - ``vmv.s.x``, ``vfmv.s.f``
     - 1 when vl is above 0 and vstart is 0
   * - A load or store that traps at an element
     - the bodies of its micro-ops (one register each) up to and including
       the one that holds the element

A changed weight, burst credit, minimum or cap never cancels work in flight.
It applies to allocations at most two cycles after the access completes.
A context already above a new limit allocates no more until it is below it,
and its entries are freed as its micro-ops issue and commit.
Changing a window while the context has memory work in flight is allowed. A
load element is checked against the window in force when its address is
generated, and a store element against the window in force when its store's
check before commit reaches it. Every store is checked once. A store that has
committed writes exactly the elements that passed the check, even where the
window no longer covers them when the store drains, and this raises no store
error. If a store must stay inside the smaller window, write the window before
the store is issued.

Window writes are staged. A write to WIN_BASE_LO, WIN_BASE_HI or
WIN_BOUND_LO changes only the staged window, and a write to WIN_BOUND_HI
moves all four staged words into use in one cycle. The four registers read
the staged window, so you read back what you wrote before the move. A
context's window therefore changes exactly at the WIN_BOUND_HI write, and you
must write WIN_BOUND_HI last. Instructions in flight at that write may see
either window, element by element, but every element is checked against one
whole window and never against the new base with the old bound.

STATUS bit 0 (busy) is set while the context has memory work in flight:

* a load or store micro-op that has been decoded and is not yet committed or
  flushed,
* a committed store whose last B response has not returned,
* a read burst whose R beats have not all returned, including reads of a
  flushed context that the block drops.

The bit follows this state one cycle late. When the last of this work is a
committed store or a dropped read, the bit clears within 16 cycles of its
last B response or R beat. Before you reuse memory that only the old window
covered, for example to give it to another context, write WIN_BOUND_HI and
then wait until a later STATUS read returns busy clear. A running context
sets the bit again with every new load or store, even though that work is
checked against the new window, so for a context that keeps running you
clear CTRL enable first and then wait for the bit to clear.
