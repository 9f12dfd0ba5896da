Desenzano-TLB interface specification
=====================================

Desenzano-TLB translates virtual addresses for up to eight RISC-V cores that run hypervisors and
guests. Each core has an instruction side (I) and a data side (D), each with its own request and
response channel. You also give each core a context channel, a fence channel and a drain handshake.
The block reads page tables in memory through one AXI4 master per L2 slice, and you configure and
observe it through one APB4 slave.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``NUM_CORES``
     - 8
     - Cores served: 1, 2, 4 or 8.
   * - ``NUM_SLICES``
     - 4
     - L2 slices, each with its own AXI4 master: 1, 2 or 4.
   * - ``HYP_EN``
     - 1
     - Two-stage translation (Sv39x4, Sv48x4, Sv57x4, V=1 requests, HFENCE.VVMA and HFENCE.GVMA).
   * - ``SVADU_EN``
     - 1
     - Hardware A/D updates by AtomicCompare.
   * - ``SVNAPOT_EN``
     - 1
     - 64 KiB NAPOT pages.
   * - ``PARITY_EN``
     - 1
     - Parity on the L2 set-associative array.
   * - ``TAG_W``
     - 6
     - Width of the request tag.
   * - ``ITLB_ENTRIES``, ``DTLB_ENTRIES``
     - 32, 48
     - L1 entries per side.
   * - ``SET_BITS``
     - 8
     - log2 of the L2 sets per slice (four ways each), at most 8 (the width of the ``PARITY_LOG``
       set field). A larger value does not elaborate.
   * - ``SP_ENTRIES``
     - 32
     - Superpage entries per slice.
   * - ``MSHR_ENTRIES``
     - 16
     - Miss handler entries per slice: 1 to 255. Elaboration stops on a value outside that range.
   * - ``S1WC_ENTRIES``, ``GWC_ENTRIES``, ``NTLB_ENTRIES``
     - 32, 32, 64
     - Stage-1 non-leaf cache, G-stage non-leaf cache and nested TLB entries per slice.
   * - ``FILTER_ENTRIES``
     - 4
     - Pending-invalidation filter entries per slice.
   * - ``FENCE_HUB_CORES``, ``FENCE_HUB_SLICES``
     - 2, 2
     - Cores and slices served by one hub of the fence broadcast tree: 1, 2, 4 or 8.

Every parameter other than the build options changes only capacity and timing. It never changes what a
port returns.

Clock and reset
---------------

The block has one clock, ``clk``, and one synchronous, active-high reset, ``rst``. It has a single
clock domain, so a reset always resets the whole block. While ``rst`` is high, every ready and valid
output is low, ``s_apb_pready`` is low, and no port accepts a transfer. Every TLB entry, miss slot,
miss handler entry, walk, credit, filter entry and fence is discarded. Requests and fences in flight
when reset is asserted get no response and no done pulse. The context registers return to zero (every
stage Bare), the ASID domain registers return to their core index and the counters to zero. Memory and
the cores are expected to share the reset. In the first cycle after ``rst`` falls every channel is
ready and works normally.

Each channel meets a reset in mid-transfer as the table gives.

.. list-table::
   :header-rows: 1

   * - Channel
     - Transfer under way when ``rst`` rises
   * - Request, context, fence
     - A request, update or fence that you hold valid through reset is accepted in the first cycle
       after it, as a new transfer. A context update presented while ``rst`` is high is ignored.
   * - Response, fence done, drain request
     - Nothing is sent for work accepted before reset.
   * - Drain acknowledge
     - Acknowledges given while ``rst`` is high are ignored. A core must not acknowledge after reset
       a drain request sent before it. Such an acknowledge is ignored while no drain request is
       outstanding, but it would answer the oldest drain request sent after reset.
   * - AXI AR, AW and W
     - Valid drops at once and the transaction is abandoned, including an AtomicCompare whose AW or
       W beats were only partly accepted. Memory must drop every transaction of the block when the
       block is reset and must never return an R beat or B response for one of them after reset,
       because the block would take it for a new transaction on the same ID.
   * - AXI R and B
     - RREADY and BREADY are low, so no beat is taken.
   * - APB
     - ``s_apb_pready`` is low, so a transfer in its access phase does not complete. If you hold it
       until ``rst`` falls, it completes in the first cycle after reset with ``s_apb_pslverr`` low,
       whatever its address. Reset clears the read data and error that the block sampled in the
       setup phase, and a setup phase during reset is not sampled, so a held read returns zero. A
       held write to a writable register takes effect. Start a new transfer after reset instead.

Translation requests
--------------------

Each core has an I-side request channel (``s_ireq_*``) and a D-side request channel (``s_dreq_*``)
with identical fields. Multi-core ports are flattened vectors with core ``c`` in slice ``c`` of each
vector.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
     - Meaning
   * - ``s_?req_valid``
     - 1
     - in
     - Request valid.
   * - ``s_?req_ready``
     - 1
     - out
     - Request accepted when valid and ready are both high.
   * - ``s_?req_va``
     - 64
     - in
     - Virtual address (a guest virtual address at V=1).
   * - ``s_?req_access``
     - 2
     - in
     - 0 fetch, 1 load, 2 store, 3 AMO.
   * - ``s_?req_priv``
     - 2
     - in
     - Effective privilege: 0 U, 1 S, 3 M.
   * - ``s_?req_virt``
     - 1
     - in
     - V bit (the access is made by a guest).
   * - ``s_?req_tag``
     - ``TAG_W``
     - in
     - Tag returned with the response.

``s_?req_ready`` depends only on registered state. It can be low for one cycle while the side answers
a miss or moves a waiting fifth miss into a freed miss slot, and it stays low while the side has four
misses outstanding and a fifth waiting. You can present a request in any cycle and hold it until it
is accepted. The payload must stay stable while valid is high and ready is low.

You must not reuse a tag that is still outstanding on the same side. A tag is free again in the cycle
its response is valid, so you can present a request with it in that cycle. Responses can return in
any order and you match them by tag. Every accepted request gets exactly one response.

Translation responses
---------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``m_?rsp_valid``
     - 1
     - Response valid for one cycle. There is no ready, because you reserve room for every request.
   * - ``m_?rsp_tag``
     - ``TAG_W``
     - Tag of the request.
   * - ``m_?rsp_fault``
     - 2
     - 0 none, 1 page fault, 2 access fault, 3 guest page fault.
   * - ``m_?rsp_ppn``
     - 44
     - PPN of the 4 KiB granule that holds the address. Zero on a fault.
   * - ``m_?rsp_size``
     - 3
     - Page size: 0 4 KiB, 1 64 KiB, 2 2 MiB, 3 1 GiB, 4 512 GiB, 5 256 TiB. 4 KiB on a fault.
   * - ``m_?rsp_pbmt``
     - 2
     - Svpbmt memory type: 0 PMA, 1 NC, 2 IO. Zero on a fault.
   * - ``m_?rsp_gpa``
     - 64
     - Guest-physical address for htval on a guest page fault, zero otherwise.
   * - ``m_?rsp_implicit``
     - 1
     - The guest page fault was taken on an implicit access (a VS-stage PTE read or A/D update).

The physical address of the access is ``{m_?rsp_ppn, va[11:0]}``. At V=1 the page size is the smaller
of the VS-stage and G-stage leaf sizes. The memory type is the leaf's PBMT field. At V=1 the two stages apply in
turn, as Svpbmt specifies: a non-zero G-stage PBMT overrides the PMA, and a non-zero VS-stage PBMT
then overrides the result. On a guest page fault on the explicit
access, ``m_?rsp_gpa`` is the full guest-physical address of the access, offset included. On an
implicit access it is the guest-physical address of the PTE that was being read or updated. Every bit
of the address is given, including bits above the range of the hgatp mode, so htval can be written
as ``m_?rsp_gpa`` shifted right by two.

Latency
~~~~~~~

Latency counts from the first cycle in which a request is presented, so a wait for ready is part of
it. An L1 hit is answered in the cycle after the request is accepted, and a side accepts and answers
one hit per cycle while its ready is high (the request channel above says when it is low). Local
answers (below) have the same latency. An L1 miss that hits the L2 is answered within 8 cycles on an
unloaded block. With all sixteen ports each missing their L1 once per 20
cycles on random pages, 99% of the misses that hit the L2 are answered within 14 cycles. A walk
adds at most 4 cycles per PTE read to the memory's read latency, from the R beat of one read to the
AR of the next read of the same walk, in single-stage and nested walks alike. Misses and walks have
no fixed latency otherwise. The measured figures are in the project overview (section Measured results).

Context channel
---------------

Each core has one context channel. It carries the translation state of the hart, in order with that
core's requests.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_ctx_valid``, ``s_ctx_ready``
     - 1, 1
     - Update handshake. ``s_ctx_ready`` is high except in reset.
   * - ``s_ctx_satp``
     - 64
     - satp (MODE, ASID, PPN).
   * - ``s_ctx_vsatp``
     - 64
     - vsatp (MODE, ASID, PPN).
   * - ``s_ctx_hgatp``
     - 64
     - hgatp (MODE, VMID in bits 57:44, PPN).
   * - ``s_ctx_sum``, ``s_ctx_mxr``
     - 1, 1
     - sstatus.SUM and sstatus.MXR.
   * - ``s_ctx_vsum``, ``s_ctx_vmxr``
     - 1, 1
     - vsstatus.SUM and vsstatus.MXR.
   * - ``s_ctx_madue``, ``s_ctx_mpbmte``
     - 1, 1
     - menvcfg.ADUE and menvcfg.PBMTE.
   * - ``s_ctx_hadue``, ``s_ctx_hpbmte``
     - 1, 1
     - henvcfg.ADUE and henvcfg.PBMTE.

An update accepted in cycle t applies to every request accepted from cycle t+1 on, on both sides of
that core. A request accepted in cycle t or earlier, including every miss already in flight, completes
under the context it was accepted with. Supported modes are Bare, Sv39 (8), Sv48 (9) and Sv57 (10)
for satp and vsatp, and Bare, Sv39x4 (8), Sv48x4 (9) and Sv57x4 (10) for hgatp. Every build supports
them all, and a build with ``HYP_EN=0`` translates with satp alone. ``BUILD`` lists the modes.

The MXR and SUM rules follow the RISC-V privileged architecture. At V=1 the VS stage uses vsstatus.SUM
and the OR of vsstatus.MXR and sstatus.MXR. The G stage uses sstatus.MXR for the explicit access
only, so the G-stage leaf that maps a VS-stage PTE needs R for the read of that PTE. At V=0 and for
the G stage, A/D updates are enabled by menvcfg.ADUE and PBMT by menvcfg.PBMTE. For the VS stage they
are enabled by henvcfg.ADUE and henvcfg.PBMTE as given. RISC-V makes those two bits read as zero
while the matching menvcfg bit is clear, so you must not present henvcfg.ADUE or henvcfg.PBMTE set
with the menvcfg bit clear. On a build without two-stage translation the block ignores vsatp, hgatp,
the vsstatus bits and henvcfg. On a build without Svadu it ignores both ADUE bits.

Caching rules that follow from the context
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The block caches translations tagged by V, ASID, VMID, the global bit, and two further fields that you
do not see directly.

- ASID domain. The meaning of an ASID is local to a hart, so each core has an ASID domain number in the
  ``DOMAIN`` registers, reset to its core index. Shared translations, merged misses and walk-cache
  entries are only used between cores with the same domain, global entries included. If you give
  several cores one domain, you promise that equal ASIDs (and VMIDs) name equal page tables on them.
  A ``DOMAIN`` write applies to the requests of that core accepted from the cycle after its access
  phase. A miss accepted earlier completes, and fills, under the old domain, and the core's L1
  entries carry no domain. After you change a core's domain, issue a fence that covers the old and
  new address spaces before you rely on the new value.
- Stage-1 Bare. A translation made at V=1 with vsatp Bare is only used while vsatp is Bare, and a
  translation made with vsatp in a paged mode is only used while it is not Bare. A change of vsatp
  between Bare and a paged mode therefore takes effect at once, without a fence, as RISC-V requires.
- Stale snapshot. A miss whose translation registers (satp at V=0, vsatp and hgatp at V=1) differ from
  its core's current values when the miss is sent to the L2 (or sent again after a fence) is answered
  from a walk of its own snapshot but fills no TLB or walk cache. An ASID recycled after a context
  switch is therefore never refilled from the old page tables.

Any other change to satp, vsatp or hgatp (a new root for the same ASID, a new mode of hgatp) needs the
fence that RISC-V prescribes before later requests are guaranteed to see it. So does a change of ADUE
or PBMTE, and until that fence a cached translation can follow the old value.

Answers that need no walk
-------------------------

The block answers these requests at hit latency, without a walk and without caching. They are listed
in priority order. A local answer without a fault has page size 4 KiB and memory type PMA.

.. list-table::
   :header-rows: 1

   * - Condition
     - Answer
   * - V=1 on a build with ``HYP_EN=0``
     - Access fault.
   * - Privilege M (the V bit is ignored)
     - No translation: PA = VA. Access fault if VA[63:56] is not zero.
   * - V=0 and satp Bare
     - No translation, as for M.
   * - V=1, vsatp Bare and hgatp Bare
     - No translation, as for M.
   * - Mode of the stage that translates first (satp at V=0, vsatp at V=1, hgatp at V=1 when vsatp is
       Bare) is not one of the supported modes
     - Access fault.
   * - Stage-1 translation with a non-canonical VA (Sv39: VA[63:39] not all equal to VA[38]; Sv48:
       VA[63:48] not all equal to VA[47]; Sv57: VA[63:57] not all equal to VA[56])
     - Page fault.
   * - V=1, vsatp Bare, and VA[63:41] not zero with hgatp Sv39x4, VA[63:50] not zero with hgatp
       Sv48x4, or VA[63:59] not zero with hgatp Sv57x4
     - Guest page fault, ``gpa`` = the whole 64-bit VA, ``implicit`` = 0.

V=1 with vsatp Bare and hgatp in a paged mode is a G-stage-only walk. V=1 with vsatp paged and hgatp
Bare is a VS-stage walk whose guest-physical addresses are host-physical. An hgatp mode that is not
supported, met at V=1 when vsatp is paged, gives an access fault, unless the VA is non-canonical for
vsatp, which gives the page fault first.

Walk results
------------

Every other request is translated as the RISC-V privileged architecture specifies for Sv39, Sv48,
Sv57, Sv39x4, Sv48x4 and Sv57x4, with Svnapot, Svpbmt and Svadu. The table lists the results you can
see.

.. list-table::
   :header-rows: 1

   * - Case
     - Result
   * - Stage-1 PTE with V=0, or W=1 with R=0, or reserved bits 60:54 not zero
     - Page fault at V=0 or at the VS stage. Guest page fault at the G stage.
   * - Non-leaf PTE with D, A or U set, with N set, or with PBMT not zero
     - As above.
   * - Non-leaf PTE at the last level
     - As above.
   * - Misaligned superpage (PPN bits below the leaf's level not zero, which is PPN[35:0] for a
       256 TiB leaf at level 4)
     - As above.
   * - N set on a leaf other than a 4 KiB leaf with PPN[3:0] = 1000, or N set on a build without
       Svnapot
     - As above.
   * - PBMT = 3, or PBMT not zero while the stage's PBMTE is clear
     - As above.
   * - Leaf permission fails (R, W, X, U with SUM and MXR)
     - As above. G-stage leaves are checked as user-mode accesses and need U=1.
   * - Leaf with A clear, or a store or AMO to a leaf with D clear, and A/D updates enabled for the
       stage
     - The block sets A (and D) by AtomicCompare and returns the translation.
   * - The same, A/D updates disabled for the stage or ``SVADU_EN=0``
     - Page fault (guest page fault at the G stage).
   * - G-stage fault while translating the address of any VS-stage PTE, non-leaf or leaf (five
       reads in an Sv57 walk)
     - Guest page fault, ``gpa`` = the PTE's guest-physical address, ``implicit`` = 1. The fault
       kind follows the original access type.
   * - VS-stage A/D update to a PTE whose G-stage leaf lacks W, or has D clear with G-stage A/D
       updates disabled
     - Guest page fault, ``gpa`` = the PTE's guest-physical address, ``implicit`` = 1. With G-stage
       updates enabled, the G-stage D bit is set first. The update translates the PTE's
       guest-physical address again after the VS-stage leaf read, from the nested TLB or by G-stage
       PTE reads, and that translation decides.
   * - Guest-physical address beyond the hgatp mode's range (41 bits for Sv39x4, 50 bits for Sv48x4,
       59 bits for Sv57x4), including a VS-stage PTE whose PPN points above the range
     - Guest page fault with that whole address.
   * - AXI SLVERR or DECERR on any PTE read or AtomicCompare
     - Access fault. Nothing is cached.
   * - AtomicCompare whose returned value differs from the compare value
     - The returned PTE is checked again from the start of that level's checks. The update is retried
       or the fault that the new PTE calls for is returned. The lost AtomicCompare is counted
       unless its R beat or B response carries an error.

Faults are never cached. A leaf that is valid and has A set may be cached even when the requester's
own permission check failed, so that other requesters can hit it.

Every returned translation equals a walk of the page tables as they stood at some cycle of its
window. The window ends with the response. It starts at reset, or at the acceptance of the last
completed fence that covers the translation if that is later. For the non-leaf PTEs of its walk, the
window starts at reset or at the acceptance of the last completed fence of all addresses that covers
the translation. At V=1 only a fence that orders the PTEs of a stage (section Fences) starts the
window of those PTEs. A translation that is cached can therefore be older than the request, as RISC-V
allows until a fence. A fault is never cached, so the PTE read, AtomicCompare or address check that
faults is always made between the request's acceptance and its response. The entries before it can
come from the walk caches, within their own windows.

A walk reads its page-table entries one after another, and each read returns the value its word held
at the cycle of the read. When another agent edits two entries that one walk reads while the walk
runs, with no fence between, the walk can therefore combine the older value of one entry with the
newer value of the other, which no single cycle held. RISC-V orders the implicit reads of different
entries only through fences, so this is what any walker returns there. The rule above holds for
every walk whose entries are not edited during it, and an A/D update is atomic with its own entry.

Fences
------

Each core has one fence channel. It carries SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA semantics.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_fence_valid``, ``s_fence_ready``
     - 1, 1
     - Fence handshake.
   * - ``s_fence_type``
     - 2
     - 0 SFENCE.VMA, 1 HFENCE.VVMA, 2 HFENCE.GVMA. Type 3 is reserved and must not be used.
   * - ``s_fence_addr``, ``s_fence_addr_all``
     - 64, 1
     - Byte address of the first page (a virtual address, or the guest-physical address for
       HFENCE.GVMA), or all addresses.
   * - ``s_fence_pages``
     - 16
     - Number of 4 KiB pages from ``s_fence_addr``. Zero counts as one.
   * - ``s_fence_asid``, ``s_fence_asid_all``
     - 16, 1
     - ASID, or all ASIDs.
   * - ``s_fence_vmid``, ``s_fence_vmid_all``
     - 14, 1
     - VMID, or all VMIDs.
   * - ``s_fence_done``
     - 1
     - Pulse to the issuer when the fence has completed.

The block takes the fence's first page from bits [58:12] of ``s_fence_addr`` and ignores bits 63:59,
so a canonical virtual address of any mode and a guest-physical address of up to 59 bits name their
page exactly. A range is counted modulo 2\ :sup:`47` pages, so a range that passes the top page
(``s_fence_addr`` 0xFFFF_FFFF_FFFF_F000 for Sv57) goes on at page 0.

The fence covers these translations, in every ASID domain.

.. list-table::
   :header-rows: 1

   * - Type
     - Covers
   * - SFENCE.VMA
     - V=0 translations of the ASID (or of every ASID) in the address range (or at every address). An
       ASID-specific fence does not cover global translations. VMID is ignored.
   * - HFENCE.VVMA
     - V=1 translations of the VMID given in ``s_fence_vmid``, of the ASID (or every ASID), whose
       guest virtual address is in the range (or every address). ``s_fence_vmid_all`` is ignored. An
       ASID-specific fence does not cover global translations. A translation made with vsatp Bare is
       not covered.
   * - HFENCE.GVMA
     - V=1 translations of the VMID (or of every VMID) whose guest-physical address is in the range
       (or at every address). The ASID is ignored.

An HFENCE.VVMA orders only the VS-stage PTEs of the translations it covers, and an HFENCE.GVMA only
their G-stage PTEs. A V=1 translation that such a fence covers can therefore still use a PTE of the
other stage that was cached before the fence.

A fence of all addresses also removes the cached non-leaf entries of the address spaces it names:
the stage-1 non-leaf entries for SFENCE.VMA and HFENCE.VVMA, and for HFENCE.GVMA the G-stage
non-leaf entries, the nested-TLB entries and the stage-1 non-leaf entries of the VMID. A fence of an
address range orders only the leaf page-table entries of that range. The RISC-V Instruction Set
Manual, Volume II: Privileged Architecture states this for SFENCE.VMA with rs1 other than x0, and
asks software that changes a non-leaf entry to fence with rs1 = x0 (section Supervisor
Memory-Management Fence Instruction). The block applies the same rule to HFENCE.VVMA and
HFENCE.GVMA, whose function section Hypervisor Memory-Management Fence Instructions describes as
similar for each stage. A fence of a range therefore leaves the cached non-leaf entries in place, and
you must fence all addresses of an address space after you change one of its non-leaf entries. An
HFENCE.GVMA of a range also removes the nested-TLB entries whose guest-physical page, taken at the
size of its G-stage leaf, overlaps the range. Combined V=1 translations carry no guest-physical
address, so every HFENCE.GVMA removes all of them of its VMID from the L1 TLBs and the L2. The block
may invalidate more than a fence covers, never less.

A core holds at most one fence in the block. ``s_fence_ready`` is low while that core's fence is
pending, in the cycle of its done pulse, and while the starvation guard (below) holds fences off, so
the core's next fence is accepted from the cycle after the done pulse at the earliest. Ready does not
depend on valid. The block reads the fence's fields only in the cycle it accepts the fence, so you
can change or withdraw a fence that has not been accepted. The issuer must make its page-table stores
visible in memory before it presents the fence.

When ``s_fence_done`` pulses:

- no port returns a translation that the fence covers and that took a PTE the fence orders from the
  page tables before the fence was accepted, including translations from walks that were in flight
  when it arrived;
- every core has acknowledged a drain request sent after every L1 and slice was clean;
- every A/D update that a covered walk had issued has completed in memory, which means that both its
  R beat and its B response have returned.

A fence covers a walk in flight when the fence's page or range meets the walk's translation in the
address space the fence names. For SFENCE.VMA and HFENCE.VVMA that is the stage-1 leaf (the VS-stage
leaf at V=1) at the leaf's size. An HFENCE.VVMA also covers a walk in flight with vsatp Bare, by its
address space, although it does not cover the translation that walk makes. For HFENCE.GVMA it is
every guest-physical page whose G-stage translation the walk started or used, read from memory or
taken from the nested TLB, at the size of that page's G-stage leaf, and a walk with hgatp Bare is
covered by its VMID. A fence of all addresses covers every walk of its address spaces.
A walk that the fence covers through a leaf it read, or for HFENCE.GVMA a translation it started,
before the fence reached the walk's slice issues no AtomicCompare from then on, neither a first one
nor a retry after a lost compare. It waits for a compare it has already issued and walks again from
the root. A walk that reads its leaf after that point sees the tables as the fence found them and
goes on as usual. The done pulse waits for every compare of a covered walk in flight when the fence
reached its slice, and for no AtomicCompare of a walk the fence does not cover. The L1 invalidations
and the drain requests never wait for an AtomicCompare, so you can see a fence's drain request while
a compare it covers is still in flight.

Several fences of different cores can be in flight at once. The block sends the fences it holds to
every L1 and slice as one stream, in an order it chooses, and every L1 and slice applies them in that
order. The order between fences held at the same time is free, so a fence accepted later can be
applied before one accepted earlier. The order of done pulses of different cores is free, and at most
one done pulse is given per cycle. A single-address fence completes within 32 cycles plus the slowest
core's drain time, and an ASID-wide or VMID-wide fence within 300 cycles plus that drain, under the
load that the test plan describes (section Measurements).

What a fence of a few pages removes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A fence of one page, or of 2 to 16 pages, leaves most of the cached translations in place, and you can
rely on the rules below to tell which ones stay. They apply to SFENCE.VMA and HFENCE.VVMA. Every
HFENCE.GVMA removes all combined V=1 translations of its VMID, as stated above, and a fence of more
than 16 pages may remove every translation of its address space. The rules hold at every page size,
from 4 KiB to 256 TiB, and anywhere in the address space, the top page included. A superpage entry
below is an entry of 64 KiB, 2 MiB, 1 GiB, 512 GiB or 256 TiB. In these rules an HFENCE.VVMA treats
a translation made with vsatp Bare as covered, by its VMID and vsatp ASID, so it can remove that
translation although it does not cover it.

.. list-table::
   :header-rows: 1

   * - Fence
     - Removed from the L1 TLBs
     - Removed from the L2
   * - One page
     - Only the translations of the address space the fence covers whose page, at the entry's size,
       holds the fenced page. At V=1 the size is that of the VS-stage leaf.
     - In the slice the page hashes to, only the covered 4 KiB entries of that page. The other ways
       of its set stay, except a way whose parity check fails during the fence. In every slice, the
       superpage entries that the L1 rule removes. An HFENCE.VVMA also removes every 4 KiB entry of
       a V=1 translation smaller than its VS-stage leaf, in every slice.
   * - 2 to 16 pages
     - The translations of the address space that overlap the two aligned 16-page blocks holding the
       first and last page of the range.
     - Any 4 KiB entry, of any address space, in a set whose index is that of a page of those two
       blocks, in every slice. In every slice, the superpage entries of the address space that
       overlap the range (at V=1 by the VS-stage leaf). An HFENCE.VVMA also removes every 4 KiB
       entry of a V=1 translation smaller than its VS-stage leaf.

A 4 KiB translation is held in the L2 in one slice and one set, both chosen from its virtual page
number (the guest virtual page at V=1).

.. list-table::
   :header-rows: 1

   * - ``NUM_SLICES``
     - Slice
     - Set (``SET_BITS`` = 8)
   * - 4
     - VPN[1:0] XOR VPN[11:10] XOR VPN[13:12]
     - VPN[9:2]
   * - 2
     - VPN[0] XOR VPN[10] XOR VPN[12]
     - VPN[8:1]
   * - 1
     - 0
     - VPN[7:0]

With a smaller ``SET_BITS``, the set is that many VPN bits just above the slice bits. Pages whose
VPNs differ only in bits 14 and above share their slice and their set, so four such pages fill the
four ways of one set.

Starvation guard
~~~~~~~~~~~~~~~~

For restarts, a fence covers a miss when its type, ASID and VMID match the miss's V, ASID and VMID,
whatever the global bit of the translation that answers it and whether vsatp is Bare, and its range
can reach the answer. An SFENCE.VMA or HFENCE.VVMA of at most 16 pages reaches an answer only if the
aligned 16-page blocks that hold the first and last page of its range overlap the page of the answer
(at V=1 the page of the VS-stage leaf). An HFENCE.GVMA, a fence of all addresses or of more than 16
pages, and any fence against an answer that is a fault reach every answer of the address space.
Every answer of a slice to an L1 carries the number of fences that had entered the slice before the
translation was taken. The L1 keeps the answer to a miss if that number includes every covering
fence that the L1 has applied since it sent the miss. Otherwise it discards the answer and sends the
miss again, which is a restart of the miss. A covering fence that leaves the answer in place,
because the slice took it after that fence, does not restart the miss and is not counted. If an L1
has restarted one miss ``STARVE_LIMIT`` times (eight), the block accepts no new fence from the
second cycle after that restart until the cycle after that miss's response. A fence presented in the
cycle right after the restart can still be accepted, because the guard reaches the sequencer through
the broadcast tree. Fences already accepted complete normally. A miss is therefore restarted at most
``STARVE_LIMIT`` times plus once for each fence held at that point, at most ``NUM_CORES``. This
bounds the time any request waits, whatever the fence rate. A fence presented while the guard holds
fences off waits for that response, so its time to completion includes the walk that the restarted
miss needs after the last fence.

A slice also restarts a miss when a fence marks the walk the miss depends on, and answers it from a
walk that starts after that fence. A fence of all addresses marks the walks of the address spaces it
covers. An SFENCE.VMA or HFENCE.VVMA of a range marks a walk only through a leaf: when it enters
while the walk's stage-1 PTE read is outstanding and that read returns a leaf whose page overlaps
the range, or when the walk already holds such a leaf. It marks a walk that ends in a fault, and a
V=1 walk with vsatp Bare, by address space. An HFENCE.GVMA of a range marks a walk only if the walk
has started the G-stage translation of a guest-physical address whose page, at the size of its
G-stage leaf, overlaps the range. Each of the slice's MSHR entries counts these restarts for its miss,
once per marked walk however many fences marked it, and counts a waiter on a marked walk the same as
its primary. If one entry has been restarted ``STARVE_LIMIT`` times, the block accepts no
new fence from the third cycle after the slice decides that restart until the second cycle after the
slice's answer for that miss. A fence restarts an entry at most once, because the walk that replaces
a marked one starts after the fence. The entry is therefore restarted at most ``STARVE_LIMIT`` times
plus once for each fence held when the guard takes hold, at most ``NUM_CORES``.

Response time under fences
~~~~~~~~~~~~~~~~~~~~~~~~~~

A fence restarts a request at most once, at its slice when it marks the walk that would answer it or
at its L1 when the answer predates it, because the walk or send that replaces it starts after the
fence. The guard limits the restarts of one miss to ``STARVE_LIMIT + NUM_CORES`` at the L1, and as
many at the slice for each send of the miss, so a request is walked at most R + 1 times with
R = (``STARVE_LIMIT`` + ``NUM_CORES`` + 1)\ :sup:`2` - 1. One walk takes at most W = 39 (L + 4)
cycles, where L is the largest latency of the memory's read and write responses: up to 35 PTE reads
(an Sv57x4 nested walk) and four AtomicCompares, each with at most four cycles of the walker's own.
Before its walk starts, a miss waits for at most Q = 9 walks of its slice, for an MSHR and then for a walker. The block
therefore answers every request within

   T = (R + 1) Q W cycles

of its acceptance, provided memory answers within L cycles and no other agent makes an A/D update
lose. At eight cores and a memory latency of at most 70 cycles, T is 7,506,486 cycles. The bound is
far above what the live fence runs measure, which report their longest response and check it against
T.

Drain handshake
---------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``m_drain_req``
     - out
     - One-cycle pulse: a drain request to the core.
   * - ``m_drain_ack``
     - in
     - One-cycle pulse: the core has drained. Acknowledge requests in the order they came.

The block sends one drain request to every core for every fence, after every L1 and slice has applied
it. Drain requests of later fences do not wait for the acknowledges of earlier ones, so several can be
outstanding to one core, at most one for each fence in flight and therefore at most ``NUM_CORES``.
Each cycle in which ``m_drain_ack`` is high acknowledges the oldest drain request of that core that
is still unacknowledged, including one sent in that same cycle. An acknowledge with no drain request
outstanding is ignored. A fence's done pulse waits until every core has acknowledged its drain
request, so a core that never acknowledges holds the done pulse of every fence from then on. What a
core does before it acknowledges is up to the core (typically it retires or replays the accesses that
used old translations). The block does not wait for a core's translation requests before it sends a
drain request.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Situation
     - Outcome
   * - Two requests of one side to one page
     - Both are answered. Their responses can come in either order.
   * - Requests of several cores, or of the I and D sides of one core, miss on one page with the same
       V, VMID and ASID domain
     - One walk serves them all where the resulting entry matches (same ASID, or a global leaf). Other
       requests walk on their own. Each gets exactly one response.
   * - A request and an L2 fill of the same set
     - The request sees the fill or misses and walks. It never sees half of it.
   * - Two walks that end in one page
     - The page is cached once.
   * - A request and a PTE edit by another agent, with no fence after the edit
     - The response equals a walk of the tables before or after the edit. Which one is free, and a
       cached translation from before the edit can be returned until a fence that orders the edited
       PTE covers it (section Fences).
   * - An A/D update and a PTE edit by another agent
     - The AtomicCompare loses, the new PTE is checked again, and the result follows the new PTE.
   * - Two walks that update one PTE, in one slice or in two
     - Each sends its own AtomicCompare. The first to reach memory wins. The other loses, checks the
       returned PTE again, and retries its update only if a bit it needs is still clear. A PTE read
       on another ID can return the value before or after an AtomicCompare in flight, because AXI
       does not order transactions with different IDs. Both outcomes are handled the same way.
   * - A request and a context update in the same cycle
     - The request uses the old context.
   * - A fence and a walk or fill in flight
     - When the fence covers the walk, its result is not cached, and a request that was waiting on it
       is walked again after the fence if its response had not yet reached the core. Otherwise its
       response stands. A walk that the fence does not cover completes and fills as usual.
   * - A fence and a miss that waits in a slice without a walk
     - The miss is answered. Its walk fills the TLBs only if no fence that entered the slice while it
       waited covers it, so a translation of a recycled ASID or VMID is never refilled from its old
       page tables.
   * - Fences from several cores
     - Every L1 and slice applies them in one order, which is free among the fences held at once
       (section Fences). The window of a translation starts at the fence's acceptance, whatever
       that order.
   * - A request and a fence in flight that covers it
     - A response before the fence's done pulse can carry the translation from before the fence or
       after it. From the done pulse on, the rule of section Fences holds, also for requests that
       were accepted before the fence.
   * - A fence and a context update, on one core or on different cores
     - A fence covers what its own fields name, in every core and ASID domain, whatever the context
       of any core. The context decides only whether a miss that the fence restarts may fill
       (section Caching rules that follow from the context).
   * - A context update with misses of that core in flight
     - Each miss completes under the context it was accepted with. It fills only if the translation
       registers it uses (satp at V=0, vsatp and hgatp at V=1) still equal the core's current ones
       when it is sent to the L2.
   * - All MSHRs of a slice busy
     - Misses wait in the network. Hits from other requests keep passing them. Once a miss has
       waited, every MSHR that frees goes to the waiting misses of that slice, oldest first, before
       any miss that has not waited takes one.

Memory interface
----------------

Each slice has one AXI4 master (``m_axi_*``, vectors with slice ``s`` in slice ``s`` of each vector)
with 56-bit addresses, 64-bit data and 2-bit IDs. Each of the slice's four walkers owns one ID and has
at most one transaction outstanding, so responses on different IDs can return in any order.
``m_axi_rready`` and ``m_axi_bready`` are always high outside reset.

.. list-table::
   :header-rows: 1

   * - Channel
     - Signals (width per slice)
     - Fixed values the block drives
   * - AR
     - ``arvalid``, ``arready``, ``arid`` (2), ``araddr`` (56), ``arlen`` (8), ``arsize`` (3),
       ``arburst`` (2), ``arcache`` (4), ``arprot`` (3)
     - ARLEN 0, ARSIZE 3, ARBURST INCR, ARCACHE 0b0011, ARPROT 0b011
   * - R
     - ``rvalid``, ``rready``, ``rid`` (2), ``rdata`` (64), ``rresp`` (2), ``rlast``
     - RREADY high outside reset
   * - AW
     - ``awvalid``, ``awready``, ``awid`` (2), ``awaddr`` (56), ``awlen`` (8), ``awsize`` (3),
       ``awburst`` (2), ``awcache`` (4), ``awprot`` (3), ``awatop`` (6)
     - AWLEN 1, AWSIZE 3, AWCACHE 0b0011, AWPROT 0b011, AWATOP 0b110001, AWBURST INCR when the
       address is 16-byte aligned and WRAP when it addresses the upper eight bytes
   * - W
     - ``wvalid``, ``wready``, ``wdata`` (64), ``wstrb`` (8), ``wlast``
     - WSTRB all ones, the compare value in the first beat and the swap value in the second
   * - B
     - ``bvalid``, ``bready``, ``bid`` (2), ``bresp`` (2)
     - BREADY high outside reset

.. list-table::
   :header-rows: 1

   * - Transaction
     - Form
   * - PTE read
     - AR with ARLEN 0, ARSIZE 3 (8 bytes), ARBURST INCR, an 8-byte-aligned address.
   * - A/D update
     - AMBA 5 AtomicCompare, AWATOP = 0b110001, 8-byte compare and swap values, so 16 bytes of
       outbound data in two beats of 64 bits (AWLEN 1, AWSIZE 3). The compare and swap values are
       placed as the AMBA AXI specification requires for the address. The original value returns as
       one R beat with RID = AWID, and a B response follows on the same ID.
   * - Error
     - RRESP or BRESP of SLVERR or DECERR turns the walk into an access fault. Nothing is cached.

The block holds each valid and its payload stable until the handshake, as AXI requires. A slice
presents at most one AR at a time and can present the next in the cycle after ARREADY. An
AtomicCompare presents AW and its first W beat in the same cycle, and neither waits for the other, so
you can accept W before AW. The slice presents its next AtomicCompare only after AW and both W beats
of the previous one have been accepted, while earlier ones can still await their responses on other
IDs.

The R beat and the B response of an AtomicCompare can return in either order, and the walk goes on
once both have returned. If either carries SLVERR or DECERR, the walk ends with an access fault
whatever the returned value, even though memory may have made the swap. OKAY and EXOKAY are treated
alike, and RLAST is not checked. You must not return an R beat or B response on an ID that has no
transaction outstanding.

Configuration registers
-----------------------

The APB4 slave has 12-bit addresses and 32-bit data, no wait states (``s_apb_pready`` is high outside
reset) and honours ``s_apb_pstrb`` on writable registers. ``s_apb_pprot`` is ignored. A read of an
unmapped address returns zero with ``s_apb_pslverr`` high. A write to an unmapped or read-only address
is ignored with ``s_apb_pslverr`` high. An address whose two low bits are not zero is unmapped. Read
data and ``s_apb_pslverr`` are sampled in the setup phase. ``CTRL`` and ``DOMAIN`` are written by
strobe byte 0, and the ``PARITY_LOG`` clear needs strobe byte 3. A write to a writable register whose
strobes miss a field's byte leaves that field unchanged and completes without error. A write takes
effect at the end of its access phase, so every later transfer sees it. No read has a side effect.
Bits that the register table does not name read as zero, and writes to them are ignored. A write to
``CTRL`` or ``DOMAIN`` never waits for, and never disturbs, the requests, walks, fences and sweeps in
flight, and it applies to them as the rules below and section Caching rules that follow from the
context give. The C header ``sw/dz_tlb_regs.h`` gives the same map.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Direction
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - 1 each
     - in
   * - ``s_apb_paddr``
     - 12
     - in
   * - ``s_apb_pwdata``
     - 32
     - in
   * - ``s_apb_pstrb``
     - 4
     - in
   * - ``s_apb_pprot``
     - 3
     - in (ignored)
   * - ``s_apb_prdata``
     - 32
     - out
   * - ``s_apb_pready``, ``s_apb_pslverr``
     - 1 each
     - out

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x445A544C
     - Block identifier.
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     - Major in [31:16], minor in [15:0].
   * - 0x008
     - ``BUILD``
     - RO
     - build
     - [3:0] NUM_CORES, [7:4] NUM_SLICES, [8] HYP_EN, [9] SVADU_EN, [10] SVNAPOT_EN, [11] PARITY_EN.
       Supported modes: [12] Sv39, [13] Sv48, [14] Sv57, [16] Sv39x4, [17] Sv48x4, [18] Sv57x4.
       Bits 14:12 read 1 on every build, and bits 18:16 equal ``HYP_EN``.
   * - 0x00C
     - ``SIZES``
     - RO
     - build
     - [7:0] DTLB entries, [15:8] ITLB entries, [23:16] superpage entries per slice, [31:24] MSHRs
       per slice.
   * - 0x010
     - ``CTRL``
     - RW
     - 0x1
     - [0] COUNT_EN: counters count. [1] COUNT_CLEAR: writing 1 clears every counter and
       ``PARITY_COUNT``, reads 0.
   * - 0x014
     - ``STATUS``
     - RO
     - 0x0
     - [0] FENCE_BUSY: the fence of some core has been accepted and has not had its done pulse. [7:4]
       SWEEP_ACTIVE: bit 4 + s is 1 while slice s runs a sweep. Bits of slices beyond ``NUM_SLICES``
       read 0. A read sees FENCE_BUSY set when its setup phase falls from the cycle after the
       fence's acceptance up to the cycle before its done pulse.
   * - 0x020 + 4c
     - ``DOMAIN[c]``
     - RW
     - c
     - [2:0] ASID domain of core c. Offsets of cores beyond ``NUM_CORES`` are unmapped.
   * - 0x040
     - ``PARITY_COUNT``
     - RO
     - 0x0
     - Parity errors found in the L2 arrays, saturating at 0xFFFFFFFF.
   * - 0x044
     - ``PARITY_LOG``
     - RW
     - 0x0
     - [7:0] set, [9:8] way, [13:12] slice of the first error since VALID was cleared. [31] VALID,
       write 1 to clear. The other fields are read-only.
   * - 0x100 + 8k
     - ``COUNTER_LO[k]``
     - RO
     - 0x0
     - Bits [31:0] of 64-bit counter k, for k from 0 to 6. Offsets of a larger k are unmapped.
   * - 0x104 + 8k
     - ``COUNTER_HI[k]``
     - RO
     - 0x0
     - Bits [63:32] of counter k.

Each counter counts the events of the table below, and each event falls in the cycle the table gives.
The counters wrap at 2\ :sup:`64`.

.. list-table::
   :header-rows: 1

   * - k
     - Event
     - Cycle of the event
   * - 0
     - A request accepted that is not answered locally (section Answers that need no walk)
     - The cycle after its acceptance
   * - 1
     - Such a request that hits in its L1
     - The cycle after its acceptance, which is the cycle of its response
   * - 2
     - A walk started by a walker, including a walk again after a fence
     - When the walker takes the walk, before its first PTE read
   * - 3
     - A PTE read, one for each AR transaction
     - The cycle before the first cycle in which its AR is presented
   * - 4
     - An AtomicCompare that lost, unless its R beat or B response carries SLVERR or DECERR
     - The cycle after the later of its R and B handshakes at the earliest. A slice counts at most
       one per cycle, lowest ID first.
   * - 5
     - A fence accepted
     - The cycle after its acceptance. Fences accepted in one cycle, or while earlier ones still wait
       to be counted, count one per cycle in the cycles that follow.
   * - 6
     - A sweep started, once in every slice that starts one
     - While the slice applies the fence, before the fence's drain requests

An event in cycle t is visible to a read whose setup phase is in cycle t+2 or later, and to no earlier
read. A carry from ``COUNTER_LO`` into ``COUNTER_HI`` lands one cycle after ``COUNTER_LO`` wraps. The
pair is not read atomically, so read ``COUNTER_HI``, then ``COUNTER_LO``, then ``COUNTER_HI`` again,
and read the pair again when the two HI values differ. A ``COUNT_EN`` write applies to events from the
cycle after its access phase on. A ``COUNT_CLEAR`` drops every event up to and including the cycle of
its access phase, and events from the next cycle on count from zero. ``COUNT_CLEAR`` also clears
``PARITY_COUNT``, which ``COUNT_EN`` does not gate, and it leaves ``PARITY_LOG`` unchanged.

A parity error becomes visible in ``PARITY_COUNT`` and, when VALID is clear, in ``PARITY_LOG`` in
the same cycle, and ``COUNT_CLEAR`` drops it under the rule above. A ``PARITY_LOG`` clear whose access
phase is in cycle t removes only the error that a read with its setup phase in cycle t would see. The
first error that would be visible to a read with its setup phase in cycle t+1 or later is logged, so
no error after a clear is missed. While VALID is set, later errors are counted and not logged. When
several slices report a parity error in one cycle, the lowest slice is logged.

Parity errors
-------------

A parity error in a way of the L2 set-associative array makes that way invalid. The lookup misses and
the page is walked again, so the error is never seen in a response. The error is counted in
``PARITY_COUNT`` and logged in ``PARITY_LOG``. Each failing way counts once, so a lookup that finds
two ways of its set in error adds two. On a build with ``PARITY_EN=0`` no parity is stored or
checked.

Build options
-------------

.. list-table::
   :header-rows: 1

   * - Option at 0
     - What is removed
     - What the ports and registers then do
   * - ``HYP_EN``
     - G stage, V=1 translation, VMID tags, G-stage walk caches and nested TLB
     - A V=1 request gets an access fault. HFENCE.VVMA and HFENCE.GVMA complete with their drain and
       invalidate nothing. ``BUILD[8]`` and ``BUILD[18:16]`` read 0.
   * - ``SVADU_EN``
     - AtomicCompare A/D updates
     - A leaf that needs A or D set gives a page fault (guest page fault at the G stage). The AW and W
       channels stay idle. ``BUILD[9]`` reads 0.
   * - ``SVNAPOT_EN``
     - 64 KiB pages
     - A PTE with N set gives a page fault. ``BUILD[10]`` reads 0.
   * - ``PARITY_EN``
     - L2 parity
     - ``PARITY_COUNT`` and ``PARITY_LOG`` read 0. ``BUILD[11]`` reads 0.
