Desenzano-TLB microarchitecture
===============================

Each core has a private ITLB and DTLB. A miss crosses the request network to one of the L2 slices,
chosen by a hash of the virtual page number. The slice looks the page up in its share of the L2 TLB
and, on a miss, walks the page tables through its own AXI4 master with one of its four walkers.
Fences enter on the cores' fence channels and are retired across the cluster by one shootdown
sequencer.

.. code-block:: text

    core 0..7                                                       memory
    I req/rsp  D req/rsp  ctx  fence  drain                       (AXI4 x4)
       |          |        |     |      |                              ^
    +--v---+  +---v--+  +--v-----v------v--+                           |
    | ITLB |  | DTLB |  | context/control  | <- APB                    |
    | 32   |  | 48   |  +------------------+                           |
    +--+---+  +--+---+     | shootdown sequencer ---+                  |
       | miss    | miss    |            |           |                  |
    +--v---------v---------v--+         |           |                  |
    | request network 16 -> 4 |         v           v                  |
    | credits, age arbitration|  +-----------------------------------+-+
    +-----------+-------------+  | L2 slice x4                         |
                +--------------> |  pipeline: 256x4 SRAM + superpages  |
    return buses (4 -> 16) <---- |  MSHR x16, walkers x4, walk caches  |
                                 |  sweep engine, memory port          |
                                 +-------------------------------------+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Instances
     - Job
   * - L1 TLB
     - ``dz_l1_tlb``
     - 2 per core
     - Fully associative lookup, miss slots, fill, invalidate by match.
   * - Request network
     - ``dz_req_net``
     - 1
     - Per-port credits, per-slice age arbitration, return-bus decode.
   * - L2 slice
     - ``dz_l2_slice``
     - 1 per slice
     - Pipeline, set-associative array in SRAM, superpage array, parity, miss handler.
   * - Walker engine
     - ``dz_walker``
     - 1 per slice
     - Four walk contexts on one datapath, checks of both stages, walk caches.
   * - Memory port
     - ``dz_mem_port``
     - 1 per slice
     - AXI4 reads, AtomicCompare writes, response routing, error mapping.
   * - Sweep engine
     - ``dz_sweep``
     - 1 per slice
     - Set sweeps and the pending-invalidation filter.
   * - Shootdown sequencer
     - ``dz_shootdown``
     - 1
     - Fence ordering, phased broadcast, acknowledge counting, drain.
   * - Fence hub
     - ``dz_fence_hub``
     - 1 per group of cores, 1 per group of slices
     - Registered descriptor fan-out, counted acknowledge gather, starvation flag.
   * - Context and control
     - ``dz_ctrl``
     - 1
     - Context registers, drain handshakes, APB registers and counters.

Shared widths, field layouts and encodings are in ``rtl/include/dz_defs.vh``. The L2 ways use
single-port SRAM macros behind ``dz_ram_sp``, and every other array is in flops. The eight way macros
of a slice sit in its L2 pipeline (``dz_l2_pipe``), so the path from their read data through the way
compare stays inside one layout unit.

Address widths and levels
-------------------------

Every unit holds pages at the width that Sv57 and Sv57x4 need, whatever mode a request uses. Sv57 and
Sv57x4 cost only tag width, so they are built on every configuration, and a build with ``HYP_EN=0``
has Sv57 alone. A virtual page is bits [58:12] of the address (``DZ_VPN_W``, 47 bits). A canonical
Sv57 address has bits 58:57 equal to bit 56, so the same 47 bits hold every canonical virtual page of
each mode and every guest-physical page of Sv57x4, whose guest-physical addresses are 59 bits with a
16 KiB root table and an 11-bit root index (GPA[58:48]). Walks carry guest-physical addresses at 59
bits (``DZ_GPA_W``), and the L1 widens them to the 64 bits of the response port (``DZ_RSP_GPA_W``).
Only the L1's own answers for an address out of the G-stage range give bits above bit 58, because
they report the whole virtual address.

.. list-table::
   :header-rows: 1

   * - Item
     - Width or range
   * - Page in the L1, network, MSHRs, fence descriptors and walk caches
     - 47 bits
   * - Guest-physical address inside the block
     - 59 bits
   * - Guest-physical address on the response port
     - 64 bits
   * - Page-table level (``DZ_LEVEL_W``)
     - 3 bits, level 0 holds 4 KiB leaves and level 4 is the Sv57 root
   * - Leaf sizes
     - 4 KiB, 64 KiB NAPOT, 2 MiB, 1 GiB, 512 GiB, 256 TiB (size code 5, a level-4 leaf)
   * - PTE reads of a full nested walk
     - 35, five VS-stage reads and six G-stage translations of five reads each
   * - L2 set-array tag
     - 37 bits at four slices
   * - L2 set-array word
     - 133 bits, 134 at two slices and 135 at one, in two macros per way

A 256 TiB leaf is misaligned when PPN[35:0] is not zero. Svnapot stays at level 0. The widened
compares (the L1 match, the superpage match, the MSHR merge search and the fence match) keep the
stage counts they had before Sv57.

L1 TLB
------

The ITLB has 32 entries and the DTLB 48, fully associative over 4 KiB, 64 KiB, 2 MiB, 1 GiB, 512 GiB
and 256 TiB pages. An entry holds the 47-bit VPN, page size, V, ASID, VMID, the global bit, the
stage-1 Bare bit, the page base PPN, the PBMT type, the stage-1 permissions (R, W, X, U, D), the
G-stage permissions (R, W, X, D) and, for V=1, the size of the VS-stage leaf. Every cached entry has
A set.

A request is matched in the cycle it is accepted and answered from a register in the next cycle. A
hit whose permission or dirty check fails is sent as a miss, so that the walker produces the fault
with its exact cause and guest-physical address.

The lookup path is one compare, one one-hot select and the permission check. Every entry compares
its tag against the V=0 key (satp ASID) and the V=1 key (vsatp ASID, VMID and the stage-1 Bare bit)
at once, and the request's V bit picks between the two results. Beside the compare, every entry
merges the request's page offset bits into its PPN by its own page size, so the select delivers the
granule PPN directly. The hit bit goes only into registers. An accepted request writes its miss
slot or the holding register whether it hits or not, and in the next cycle a registered miss bit
turns that slot into a waiting slot. The slot can be sent in that same cycle, so a miss loses no
cycle, and the ready output still depends on registered state only.

A miss takes one of four miss slots and records the context snapshot. A fifth miss waits in a holding
register, so hits continue while four misses are outstanding. The ready output is low while the
holding register is full, and for one cycle whenever a returned miss waits to be answered. Up to one
response per slice can land in the slots in one cycle, and the L1 answers and fills at most one of
them per cycle. A fill first invalidates every valid entry that overlaps the new page in the same
address space, so no lookup can hit two entries. Victims are chosen invalid first, then not recently
used.

While every slot is taken, the miss in the holding register is sent to its slice once as a probe
(``m_miss_probe`` set, ``m_miss_slot`` zero), so that an L2 hit does not wait behind four walks. The
probe goes through the miss register, a network credit and an ingress entry like any miss. It takes
the miss register only in a cycle in which no waiting slot can be sent, so it never delays a slot,
and the slots' round robin is not changed by it. The slice answers a probe from an L2 hit or returns
it absent (``s_ret_absent``), and the answer lands in the holding register, which stays reserved
for it. While the probe is out and while its answer waits, the held miss does not move into a slot
that frees. A slot that is free while the probe is out raises ready, and a new request takes that
slot on the ordinary path, so hits and misses are accepted as they would be with three slots busy. A
probe answer that waits to be picked holds ready low like a returned slot.

.. list-table::
   :header-rows: 1

   * - Probe state
     - Held miss
     - Leaves on
   * - idle
     - not probed yet
     - a free slot (the miss moves into it) or the probe send
   * - out
     - probe in flight
     - its answer: absent or stale to done, fresh to answered
   * - answered
     - fresh answer held
     - a covering fence it predates (to done) or the answer to the core
   * - done
     - probed and fallen back
     - a free slot

A probe answer is judged against the fences applied since the probe was sent exactly as a slot's
answer is, by its epoch and page class, on arrival and again in every fence cycle while it waits.
The answer picker takes the holding register only while no slot holds an answer, and in a fence
cycle it answers the holding register unless that fence discards the probe answer. A
fresh answer is returned to the core and fills the array, unless the probe was sent with nofill or
the snapshot's address-translation fields differ from the current ones in the cycle it is answered.
An absent answer, or one that a fence makes stale, turns the held miss back into an ordinary held
miss. It moves into the next free slot, is sent as a miss and never probes again, so a probe is
never restarted and adds nothing to the starvation count. Reset clears the probe with the holding
register. The ready output still depends on registered state only, and no return bus reaches the
miss register or the ready output in the cycle it arrives.

The snapshot holds only the fields that the miss's translation reads, and the L1 builds it from the
core's context when it accepts the request. The stage-1 fields come from satp at V=0 and from vsatp at
V=1. The G-stage fields come from hgatp at V=1 and are zero at V=0. The status bits are folded by V the
way the walk reads them, so the stage-1 MXR bit is the OR of vsstatus.MXR and sstatus.MXR at V=1. The
layout is defined once in ``rtl/include/dz_defs.vh`` as the ``DZ_SNAP_`` fields, and the same 134 bits
travel through the request network, the MSHRs and the walk contexts.

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Source at V=0
     - Source at V=1
   * - ``S1_ATP``
     - 64
     - satp (mode, ASID, root PPN)
     - vsatp (mode, ASID, root PPN)
   * - ``G_ROOT``
     - 42
     - zero
     - hgatp PPN[43:2], the 16 KiB-aligned root
   * - ``G_VMID``
     - 14
     - zero
     - hgatp VMID
   * - ``G_MODE``
     - 4
     - zero
     - hgatp MODE
   * - ``S1_SUM``
     - 1
     - sstatus.SUM
     - vsstatus.SUM
   * - ``S1_MXR``
     - 1
     - sstatus.MXR
     - vsstatus.MXR or sstatus.MXR
   * - ``G_MXR``
     - 1
     - zero
     - sstatus.MXR
   * - ``S1_ADUE``, ``S1_PBMTE``
     - 2
     - menvcfg.ADUE, menvcfg.PBMTE
     - henvcfg.ADUE, henvcfg.PBMTE
   * - ``G_ADUE``, ``G_PBMTE``
     - 2
     - zero
     - menvcfg.ADUE, menvcfg.PBMTE
   * - ``DOMAIN``
     - 3
     - ASID domain of the core
     - ASID domain of the core

A slot compares the address-translation fields of its snapshot (``S1_ATP``, ``G_ROOT``, ``G_VMID``
and ``G_MODE``) with the same fields built from the core's current context for the slot's V, each time
it sends its miss. If they differ, it sends the miss with the nofill flag, and the whole path answers
from a private walk that fills nothing. A change to an address-translation register that the miss does
not use (vsatp or hgatp for a V=0 miss, satp for a V=1 miss) leaves the miss free to fill, since no
field that tags or walks its translation has changed.

A fence descriptor is applied in one cycle by match on address, ASID, VMID and V as its type requires.
A single-page SFENCE.VMA or HFENCE.VVMA matches an entry only when the entry's page, at the entry's own
size, holds the fenced page. A V=1 entry is compared at its VS-stage leaf size instead, because a guest
may name any address in its superpage. A range of 2 to 16 pages matches every entry that overlaps the
two aligned 16-page blocks holding its first and last page, and a larger range matches the whole
address space. An HFENCE.GVMA of any range matches every V=1 entry of its VMID, because an entry
carries no guest-physical page, and a compare of the fence's guest-physical page with the entry's
guest virtual page would keep an entry that the fence covers.

The fence also judges every miss slot that has not answered its core, but only where it can reach
the page the slot receives. The address-space match uses the same V, ASID and VMID terms as the entry
match (``dz_fence_space``), with the global bit taken as clear. An address-specific SFENCE.VMA or
HFENCE.VVMA of at most 16 pages then reaches the answer only if one of the two aligned 16-page blocks
that the array compares overlaps the answer's page, which is the page that holds the slot's address
at the answer's size, or at the VS-stage leaf size for a V=1 answer. HFENCE.GVMA, whose guest-physical
page the slot does not know, a fence of all addresses or of more than 16 pages, and any fence judged
against a fault reach every page of the address space. Every slice answer carries an answer epoch,
the slice's fence count at the point where the translation was taken. A slot whose miss is out does
not know its answer's size yet, so it records the fence's stream index, the L1's fence count including
that fence, once per page class: the 16-page block (which holds 4 KiB and 64 KiB pages), 2 MiB, 1 GiB,
512 GiB, 256 TiB and the whole address space. A fence that reaches the page of one class reaches the larger
page of every class above it, so it records its index in that class and every larger one. When the
answer arrives, the slot keeps it if its epoch is at or after the index recorded for the answer's
class, and otherwise returns to waiting and sends the miss again. A slot that already holds its
answer is judged in the fence cycle against its known page. It keeps the answer if the fence does not
reach that page or if the stored epoch is at or after the fence's own index, and otherwise sends the
miss again. A fence that reaches no page of a slot neither restarts it nor counts toward its restarts.
The answer picker chooses the lowest slot that holds an answer, from registered state only, so the
answer mux and the fill data never wait for a fence compare. In a fence cycle the chosen answer
goes to the core and fills the array unless this fence restarts its slot, that is, unless the fence
reaches the answer's page and the answer predates it. A slot that the fence restarts is never
answered, and no other slot is answered in that cycle. The fence compare therefore reaches only the
answer's valid bit and the fill enable, through the chosen slot's page class select and a few gates.
The array applies the fill enable as the last select of its valid and recently used bits, and it
applies the fence clear before the fill. The fill takes its victim even when the fence matches the
entry there, and it clears every other entry that its page overlaps, as in any cycle. An answer
that the fence cannot restart was taken after the fence or lies outside its reach, so an entry
filled from it needs no clear by that fence. The page compares read the slots' registered addresses
and the fence descriptor only, so they add nothing to the lookup path.

Epochs are five bits wide and compared by the sign of their difference modulo 32, so the comparison is
exact while the two epochs lie less than 16 apart. A slice runs at most eight fences ahead of the L1s,
because the sequencer holds at most eight fences, and an answer reaches its slot a few cycles after it
is taken, before a fence that entered the slice later can reach phase 2. An answer epoch is therefore
at least the L1's count when it arrives and at most eight above it. The slot keeps its recorded index
at most seven fences behind the L1's count by moving it up with every further fence. That could only
discard an answer whose epoch is below the L1's count when it arrives, and no such answer arrives.
Each slot counts its restarts, the answers it discarded, and at eight it raises the starvation guard
until it has answered. Fences that leave the answer in place are not counted.

Request network
---------------

Each slice has two ingress entries for each of the 16 ports, and each port has a credit counter for
each slice. A credit returns when its entry leaves, which is when the request has been answered from
the L2, has taken an MSHR or, for a probe, has been answered absent. Each slice picks the oldest eligible entry with an age matrix. An entry
that the slice refused an MSHR is not eligible until the slice reports that an MSHR may be open to it
(``s_mshr_freed``). The slice is selected by
VPN[1:0] XOR VPN[11:10] XOR VPN[13:12] of the 4 KiB page (fewer bits for fewer slices), and the set
index is the eight VPN bits above the slice bits. A superpage can therefore be cached in every slice.
Each slice owns one return bus to all 16 L1s. A response names its port and miss slot and is written
straight into that slot. The return path has no backpressure.

A probe of the holding register travels as an ordinary miss with one more bit, ``probe``, kept in
its ingress entry and passed to the slice with the request. It takes a credit and an entry like any
miss and is picked by age with the others. The slice never refuses a probe an MSHR, so its entry
leaves at its first pass and the credit returns then, as for a hit. The return bus carries the
``probe`` and ``absent`` bits of the answer to every L1, like ``fill``.

L2 slice
--------

The set-associative array has 256 sets of four ways. A way is two single-port 256-deep SRAM macros
side by side, the platform's 256x128 and 256x34 RAMs, written and read together behind one
``dz_ram_sp`` wrapper, so no write needs a mask. They hold the 37-bit tag, the translation and two
parity bits in one word of 133 bits (134 at two slices and 135 at one, because fewer slice bits
leave more VPN bits to the tag). Valid bits and a splinter flag per way are
flops, so an invalidation never writes the SRAM and a full flush takes one cycle. The splinter flag is
set for a V=1 entry that is smaller than its VS-stage leaf. The 32-entry superpage array holds 64 KiB,
2 MiB, 1 GiB, 512 GiB and 256 TiB pages in flops and is searched in parallel with the set read.

Every cached entry is tagged with V, ASID, VMID, the global bit, the stage-1 Bare bit and the ASID
domain of the requesting core. The domain is compared on every lookup, global entries included, so
cores whose ASIDs mean different page tables never share an entry. A nofill request never hits.

The pipeline takes one operation per cycle from, in priority order, fence operations, walker
completions, MSHR replays, new requests and sweep reads. Its stages are arbitration and set read, way
compare with parity and filter check, and permission check with response. Fence operations come from
the fence head register, which holds the next descriptor of the slice's fence queue in front of stage
1. While the register is valid it has top priority and takes stage 1 alone, with one exception. A
single-page SFENCE.VMA or HFENCE.VVMA in a slice that its page does not hash to is a side step, which
lets one new request enter beside it (see Fence head register). A single-page fence in the slice
that owns its page reads its set in stage 1 like a lookup, so the register waits while a fill's write
cycle holds the macros, and stage 1 stays empty in that cycle. Stage 1 reads the set's valid
bits together with the SRAM words. A clear or fill that stage 2 makes to the same set in that cycle is
merged into the bits read, and a way that a fill in stage 2 will overwrite is taken from the fill's word
instead of the SRAM, so no operation sees a stale valid bit or word. Each way's permissions are checked
in parallel with its compare. The superpage array likewise checks every entry's permissions beside its
compare and reads the hit entry's fields through the match lines, because at most one entry matches.
A 4 KiB completion counts as a set read whether or not it fills. A fill reads the set, then writes the way that already holds the same translation, or else a
victim. It uses two SRAM cycles, and the arbiter keeps its write cycle free of set reads, the read of
a single-page fence included. The single-port macros take the write address in that cycle, so a read
issued then would return the words of the set being written. The fill's match also covers fills still
in the pipeline, in both arrays, so no translation is held twice. Sweep
reads get at least one in four of the SRAM read cycles that fences leave while a sweep is pending, so
each queued single-page fence can hold a sweep back by one read. A way with a parity error is
treated as invalid. Its valid bit is cleared and the error is counted and logged, so the lookup misses
and the page is walked again. The slice sends the number of failing ways with the event, and the
register file adds it to ``PARITY_COUNT``.

A probe is looked up exactly like a new request, in the same stages and with the same answer epoch.
When the lookup would answer it from the arrays, which is a hit that passes its permission and dirty
check and that no sweep filter entry blocks, the answer goes out as for any hit, with ``probe`` set.
In every other case the slice answers the probe two cycles after taking it, with ``probe`` and
``absent`` set, fault NONE, fill clear and every translation field zero, and releases its ingress
entry. These cases are a miss, a page that an MSHR is already walking, a failed permission or dirty
check, a parity error, a way that the sweep filter blocks and a nofill probe. A parity error that a
probe meets clears its way and is counted as for any lookup. The lookup result reaches the absent
bit only through the last gate in front of the response register, and the translation fields of an
absent answer are cleared after that register, so the compare path does not change.

.. list-table:: Unloaded L2 hit
   :header-rows: 1

   * - Step
     - Cycles
   * - L1 lookup misses, slot written
     - 1
   * - Slot to network ingress entry
     - 1
   * - Arbitration and set read
     - 1
   * - Compare, parity, filter
     - 1
   * - Permission check, response register onto the return bus
     - 1
   * - L1 slot written, response register to the core
     - 2
   * - Total (target 8)
     - 7

Miss handler
------------

Each slice has 16 MSHRs, taken only by requests that miss. A miss to a 4 KiB page that another MSHR is
already walking, with the same V, VMID, stage-1 Bare bit and ASID domain, starts no walk. It waits on
that MSHR and replays its lookup when that walk ends, however it ends. The replay hits when the filled
entry serves it, because the ASID matches or the entry is global, and otherwise it walks. A walk
completion enters the pipeline as one fill-and-respond operation for its primary requester. A valid
leaf with A set is filled even when the primary's own permission check failed, so that merged
requesters can hit. A walk that ends in an invalid PTE or an access fault fills nothing.

A probe never enters the miss handler. Its pass through the compare stage takes no MSHR, waits on no
walk and starts none, and it is never listed as refused, so it neither joins the refused list nor
wakes it. An MSHR that is free when a probe passes stays free for the next miss.

A miss that finds no MSHR open is refused, and its ingress entry waits in the network. The miss
handler lists the ingress entries of refused misses in the order of their first refusal, one slot
per entry of the slice. While the list holds an entry, a free MSHR is open only to the first of
them, and a miss that has not been refused is refused too and joins the end. Without this, a newer
miss picked in the cycle in which an MSHR frees, before the waiting entries are eligible again, takes
that MSHR, and a waiting miss can lose every one. The network picks the oldest eligible entry, so
first refusals come in age order and the list is oldest first. An entry leaves the list when a later
pass of its miss hits or takes an MSHR. The slice pulses ``s_mshr_freed`` when an MSHR frees, and also
when the first listed entry leaves while an MSHR stays free, so that the next one is woken. The
compares read the list and the compare stage's entry number from registers, and the lookup result
only gates the update.

Each MSHR entry counts its restarts, the times its request is replayed because a fence marked the
walk it depended on. A primary whose walk ends marked and every waiter on that walk count one
restart each, however many fences marked the walk. The count clears when the entry is taken for a
new miss. While any live entry has counted ``STARVE_LIMIT`` restarts (a slice parameter, eight by
default), the slice raises its starvation flag ``fence_starve``, from the second cycle after that
entry's last marked completion leaves the compare stage. The flag falls in the cycle after the
entry's answer leaves the slice. The counter is wide enough for ``STARVE_LIMIT`` plus ``NUM_CORES``
restarts and saturates above that.

Walker engine and walk caches
-----------------------------

Each slice has four walk contexts on one shared datapath, since the slice's AXI read data returns at
most one beat per cycle. Each context owns one AXI ID. A step takes a PTE, checks it, computes the next
address, looks up the walk caches and issues the next read. The engine covers Sv39, Sv48, Sv57,
Sv39x4, Sv48x4 and Sv57x4, the nested walk of up to 35 PTE reads, and the implicit G-stage translation
of every VS-stage PTE address. A G-stage fault on any of the five VS-stage PTE reads of an Sv57x4
walk, the four non-leaf reads and the leaf, reports a guest page fault with that PTE's guest-physical
address.

A/D updates use AtomicCompare of the PTE just read. If the returned value differs, the walker checks
the returned PTE again and retries, or reports the fault the new PTE calls for. An update of a VS-stage
PTE is an implicit store at the G stage, so it needs G-stage write permission and a set G-stage D bit,
which is itself updated first when G-stage updates are enabled.

The stage-1 non-leaf cache (32 entries) maps V, VMID, ASID, domain, level and VPN prefix to the next
table, which is a guest-physical address at V=1. The G-stage non-leaf cache (32 entries) maps VMID,
domain, level and GPA prefix to the next G-stage table. Both hold entries up to level 4. The nested
TLB (64 entries) maps a 47-bit guest-physical page to its host-physical page with the G-stage permissions and the size of its G-stage
leaf. All three are in flops. Every key also holds the roots its entry was read under: the stage-1 root
and the G-stage mode and root for the stage-1 cache, and the G-stage root (with the mode for the nested
TLB) for the other two. A walk of an old snapshot under a recycled ASID or VMID therefore never hits an
entry of the new page tables, so every walk, nofill and replayed walks included, uses the entries of its
own roots. Only walks that may fill the L2 fill the walk caches, and marked walks fill nothing.

A fence of all addresses clears the entries of the address spaces it covers: the stage-1 entries for
SFENCE.VMA and HFENCE.VVMA, and all three caches for HFENCE.GVMA. A fence of a range orders only leaf
PTEs, so SFENCE.VMA and HFENCE.VVMA of a range clear nothing here, and HFENCE.GVMA of a range clears
only the nested-TLB entries of its VMID whose page, at the entry's own leaf size, meets one of the
fence's two aligned 16-page blocks. Each cache compares its entries with the fence in the cycle the
fence marks the walks, and the clear takes effect one cycle later. In that cycle the cache hides the
entries it is clearing from lookups through one registered bit per entry, which keeps the fence
decode and the key and range compares off the lookup path. A walk that looked up an entry in the
fence's own cycle is marked by that fence.
A fill takes the entry that holds its key, else the lowest free entry, else the entry that a round-robin
pointer names. The pointer moves on every fill that takes its entry, including a fill that a fence
mark drops in the same cycle, which leaves that entry invalid.

Memory port
-----------

Each walk context has at most one AXI transaction outstanding, so responses are routed by ID. PTE
reads are single 8-byte beats. An A/D update is an AtomicCompare with 16 bytes of outbound data in two
beats, whose original value returns on the read channel with the walk's ID. RREADY and BREADY are
always high. A SLVERR or DECERR becomes an access fault for the walk's requester.

Shootdown sequencer
-------------------

The sequencer holds one fence per core and sends them round robin as an ordered stream of
descriptors, at most one per cycle, over a registered broadcast tree. Every slice and every L1 applies
the descriptors in order and acknowledges each one, the hubs of the tree reduce those acknowledgements
by counting, and the sequencer counts what the hubs pass up to know how far each phase has reached.
Each fence passes three phases.

1. Slices. Each slice runs the fence as one pipeline operation, in order with lookups and fills. When
   it enters stage 1 from the fence head register, it marks every walk context and every walk
   completion still waiting to enter whose address space the fence covers. A fence of a range marks
   a walk only through the leaf it reads or the guest-physical pages it translated, as the next
   paragraphs describe. Its clears of valid bits
   take effect at the stage where fills set them, and younger lookups see them by bypass. It
   invalidates the superpage array and the walk caches by match (a fence of a range leaves the
   non-leaf caches in place), installs a sweep filter entry where a sweep is needed, counts the fence
   and acknowledges.
2. L1s. Once every slice has acknowledged, every L1 invalidates by match, records the fence in its
   unanswered miss slots whose page it can reach and acknowledges.
3. Drain. Once every L1 has acknowledged, a drain request goes to every core. When every core has
   acknowledged it, and every slice has reported that no A/D update of a walk the fence covers is
   still outstanding, the issuer gets its done pulse. The settle report holds only the done pulse,
   so phase 2 and the drain never wait for an A/D update.

An address-specific SFENCE.VMA or HFENCE.VVMA orders only leaf PTEs, so it marks a walk only
through the stage-1 leaf that the walk reads (the VS-stage leaf at V=1). When such a fence enters
while a walk has a stage-1 PTE read outstanding, the walk compares the fence's two aligned 16-page
blocks with the page that read returns if the PTE is a leaf, and keeps the result in one bit. That
page is known before the data returns, so one bit holds any number of fences exactly. When the PTE is
checked, the walk is marked if the bit is set and the PTE is a leaf or ends the walk with a fault, and
the bit is dropped otherwise. Once the walk holds its stage-1 leaf (G-stage reads of the final
address, A/D updates), the fence marks it if its blocks overlap the leaf page. A fence that enters
while no stage-1 read is outstanding and before the leaf is known does not mark the walk, because the
walk reads its next PTE after the fence. A G-stage-only walk (vsatp Bare) is marked by address space.

An address-specific HFENCE.GVMA marks a walk only if the walk has started the G-stage translation of a
guest-physical page that the fence's blocks meet. A walk records each guest-physical address when its
translation starts (a nested-TLB lookup, a G-stage walk, or a stage-1 walk-cache hit that yields a
table's guest-physical address), in one of six slots, one for each of the five VS-stage table levels
of Sv57 and one for the final address, and keeps them until it completes. A slot is compared at
the size of its G-stage leaf once that leaf is read, and before then at the largest page the G stage
can still return. A nested-TLB hit is compared at the leaf size the entry holds. A translation that
starts in the cycle the fence enters is compared at once, at the largest G-stage leaf of the mode. A
table address taken from the stage-1 walk cache or the root is recorded in the cycle after, so a
fence in that cycle is not compared with it. That is safe, because an address HFENCE.GVMA leaves the
stage-1 walk cache in place and its nested-TLB clear comes before the G-stage translation of that
address starts. A walk whose G stage is Bare is marked by VMID. A fence of all addresses marks every walk of the address spaces it covers.

A walk completion waiting to enter is marked by an address SFENCE.VMA or HFENCE.VVMA when the fence's
blocks overlap its leaf page (its VS-stage leaf at V=1), and by an address HFENCE.GVMA when they meet
one of its recorded pages. A completion that carries a fault is marked by address space for
SFENCE.VMA and HFENCE.VVMA. A walk that the fence leaves unmarked completes normally, and its answer
carries an epoch that counts the fence, which is safe because the fence covers none of the pages the
walk has read through. Whether it fills still follows the epoch rule below. No completion enters
stage 1 together with a fence step, a side step included, so no completion enters in a mark cycle,
and the walker presents a completion's mark from its register, so no fence input reaches the
completion outputs in the same cycle.

A marked walk fills neither the L2, the L1 nor the walk caches and issues no new AtomicCompare,
neither a first one nor a retry after a lost compare. An AtomicCompare already presented to the
memory port is still sent, because a request holds until it is accepted, and the walk waits for its
answer. One that is queued but not yet presented is dropped, and the walk restarts at once. A
compare that software has made stale fails and writes nothing. The walk answers nobody. Its primary request replays its lookup as a nofill request, walks privately from the
root after the fence and is answered once, and its waiters replay as usual. A marked walk therefore
never answers, and every answer of a slice is either a lookup or a walk that no earlier fence of its
address space could mark. This covers a fence that lands between a walk's last PTE read and its fill.

A fence that marks a walk with an AtomicCompare in flight also decides whether it covers the walk,
and only a covered walk holds the slice's settle report. The walk's leaf is known by then, because a
compare follows the leaf. For SFENCE.VMA and HFENCE.VVMA a walk is covered when the fence's page or
range meets the stage-1 leaf (the VS-stage leaf at V=1) at the leaf's size, and an HFENCE.VVMA
covers a walk with no stage-1 walk (vsatp Bare) by address space, although the interface
specification does not count that walk's translation as covered. For HFENCE.GVMA a walk is covered
when the fence meets one of its recorded guest-physical pages at the size of that page's G-stage
leaf, from memory or from the nested TLB, and a walk whose G stage is Bare is covered by VMID. A
fence of all addresses covers every walk of the address spaces it names. Marking stays as broad as
the 16-page blocks make it, since a marked walk only restarts.

The slice sends the fence's pages with each mark, as two 16-bit masks of the pages it names in its
first and its last aligned 16-page block. The fence queue keeps the offset of the last page for this,
and a range in one block gives both masks its pages. A 4 KiB leaf is compared by its page against
the masks, and every larger leaf, a 64 KiB NAPOT leaf included, against the blocks, which is exact at
those sizes because every page of a block lies in the leaf. Each recorded guest-physical page keeps
its offset in its block and a flag set when its translation ended in a 4 KiB G-stage leaf, and is
compared the same way. A translation still in progress is compared at the largest leaf it can still
return.

Each walk context keeps a covered bit and the ordinal of the first fence that covered it, and the
slice's settle count passes a fence only when no covered context of that or an earlier ordinal still
has its AtomicCompare in flight. Settle reports therefore stay in fence order. A single-address
fence is done at the later of 19 cycles plus the drain and the response of a covered AtomicCompare
that was in flight when the fence reached the slice.

Every miss also carries a request epoch, the number of phase-2 descriptors its L1 had applied when it
sent the miss. Each slice counts the phase-1 operations that have entered its pipeline and keeps the
descriptors of the last ``FENCE_HISTORY`` of them (32 by default) in ``dz_fence_history``. A miss can
wait in the network, in an MSHR, as a merged waiter or for its replay while the fences after its
request epoch enter, and one of them may have given its ASID or VMID new page tables. The slice
therefore judges the miss against exactly those fences.

.. list-table:: Fences after the request epoch
   :header-rows: 1

   * - Fence
     - Effect on the miss
   * - Any type at all addresses, whose address space covers the miss by V, ASID and VMID, with the
       global bit taken as clear
     - Stale from that fence on. Its walk starts without fill and fills no walk cache, but uses the
       entries of its own roots.
   * - Address SFENCE.VMA or HFENCE.VVMA of its address space
     - Stale if one of the two aligned 16-page blocks of the range overlaps the completion's leaf
       page, the VS-stage leaf at V=1. An ASID-specific fence does not cover a global leaf.
   * - Address HFENCE.GVMA
     - None. RISC-V lets software recycle a root only after a fence of all addresses, and walks in
       flight are handled by walk marks.
   * - Fence of another address space
     - None.

A stale miss is answered from a walk of its own snapshot and fills neither the L2 nor the L1. A miss
merges onto a primary unless that primary is already known to be stale. If the primary ends stale, the
waiter replays and walks for itself. A request that waited while its ASID was given new page tables
and fenced thus never refills the old translation, and a miss that waited only across fences of other
pages or address spaces fills as usual.

Epochs are five bits wide, so the slice never compares them for equality after a long wait. When a
miss takes an MSHR, its distance, the number of fences that entered after its request epoch, is the
difference of the slice count and the request epoch modulo 32. That difference is exact while the
true distance is below 32. A miss is sent at most ``NUM_CORES`` fences behind the slice count, because
the sequencer holds one fence per core and an L1 applies a fence only after every slice has. For every
ingress entry the slice counts the fences that entered since the entry can last have been empty, which
is its release or a cycle in which the network offered no request while the entry had not been taken.
A miss whose entry count has reached 32 minus ``NUM_CORES`` may be older than its epoch shows and
counts as older than the history. Otherwise the distance is exact, and from then on the MSHR counts
the fences itself. A miss whose oldest counted fence has left the history is stale.

Every answer also carries an answer epoch, the slice's count of fence operations at the moment the
answer's operation entered stage 1 of the pipeline. A fence marks walks in the cycle it enters stage
1 and takes no completion in that cycle, so a walk completion taken into stage 1 can no longer be
marked, and a fence that enters after a lookup, or beside it as a side step, clears nothing that the
lookup reads. A mark one cycle after the step would let a completion that enters in that cycle fill a
translation the fence covers. For every fence that the epoch counts, the answer is therefore not a
covered translation read from the page tables before that fence reached the slice.
Answers and phase-1 acknowledgements leave the slice from the same register stage in pipeline order,
so the answer epoch equals the number of acknowledgements the slice has sent before the answer,
modulo 32. The answer of a request that entered beside a side step leaves in the cycle of that step's
acknowledgement and does not count it. The L1 uses the epoch to tell an answer that predates a
covering fence from one that does not.

Fence head register
~~~~~~~~~~~~~~~~~~~

Each slice registers the head of its fence queue before it enters stage 1. The walk marks, the fence
history entry, the fence count, the walk-cache compares and the stage-1 step all come from that one
register in the same cycle, so no mark compare starts at the queue's read mux, and the marks and the
step never come apart. The register waits as a whole while a fill's write cycle holds the macros, and
nothing else enters stage 1 while it waits, so a write cycle leaves stage 1 empty. A side step,
described below, is the one exception. The register loads in the cycle it is empty or its step
enters, so fences still enter one per cycle.

The register adds one cycle to phase 1, and every fill whose write cycle falls on it adds one more.
No fill enters stage 1 while the register is valid, but two fills can enter in the two cycles before
it loads, so it waits out at most two write cycles. A fence therefore takes one to three cycles more
in phase 1 than a step taken straight from the queue, three only when two fills precede it. A side
step never waits, so it adds exactly one cycle.

When the register loads a single-page SFENCE.VMA or HFENCE.VVMA whose page hashes to another slice,
it also sets a side-step flag, decoded from the queue head like the other step bits, so the stage-1
select reads one more flop and makes no compare. A side step reads no macro, so it never waits for a
write cycle. Outside a write cycle it lets the request that the network offers enter stage 1 with it,
unless a sweep read is due, and it takes no walk completion, replay or sweep read. In a write cycle
it enters alone, because no lookup may read the macros then. The owning slice's single-page step,
ranges, sweeps, flushes and every other step keep stage 1 alone and keep the write-cycle wait.

The request that shares the cycle is ordered before the fence, and every later operation after it,
because each piece of state that the step touches is read by the request before the step changes it.

.. list-table:: Side step and the request beside it
   :header-rows: 1

   * - State
     - Step
     - Request beside it
   * - Walk marks, walk-cache invalidates
     - made in the stage-1 cycle
     - takes an MSHR in stage 2 and starts its walk later, after the marks
   * - Fence count and answer epoch
     - counted at the end of the stage-1 cycle
     - stamped from the count in stage 1, without the fence
   * - Fence history entry
     - shifted in at the end of the stage-1 cycle
     - a miss is judged in stage 2, where the fence is in its distance, so its MSHR keeps the
       fence as one that entered after the miss
   * - Superpage array
     - cleared by match at the end of stage 2
     - searched in stage 2 against the flops before that clear
   * - Splinter clear (HFENCE.VVMA)
     - clears valid bits at the end of stage 2
     - read its set's valid bits in stage 1
   * - Acknowledgement
     - leaves the response register two cycles after stage 1
     - its answer leaves in the same cycle and does not count it

Every match of a side step is made at stage 2, so a fill that entered stage 1 ahead of it is already
in the flops, its write cycle included, and is cleared. A fill that enters after the step was marked
or is judged against it by the fence history.

Set-array clears
~~~~~~~~~~~~~~~~

A single-page SFENCE.VMA or HFENCE.VVMA reads its set in the slice that the page hashes to, in stage 1
like a lookup. In stage 2 it clears only the ways whose entry it covers, which are those whose page,
at the entry's size, holds the fenced page, whose ASID matches unless the entry is global, and whose
VMID and V match as the fence's type requires. It also clears any way whose parity check fails in
that read. A fill ahead of it in the pipeline is judged through the same bypass of the fill's valid
bit and word that a lookup uses, so a fill that entered stage 1 before the fence is cleared when the
fence covers it. Because it reads the macros, the fence never enters a fill's write cycle. The other
slices hold no 4 KiB entry of the page and leave their set arrays alone apart from the splinter clear
below. They take the fence as a side step (see Fence head register). When a lookup shares its cycle,
the valid-bit update of stage 2 takes both clears, the lookup's ways that fail parity in its own set
and the step's splintered ways, and the bypass into the next stage-1 read carries both. The parity
event counts the lookup's ways alone.

A range of 2 to 16 pages clears every way of all its sets in one step, without a read, because the
valid bits are flops. Every fence is therefore one pipeline operation. An address-specific
HFENCE.VVMA also clears every way whose splinter flag is set. ASID-wide and VMID-wide fences, ranges
above 16 pages, and every HFENCE.GVMA become sweeps.
A fence of all addresses and all address spaces clears every valid bit at once. On a build with
``HYP_EN=0`` an HFENCE.VVMA or HFENCE.GVMA takes one pipeline step that clears nothing, installs no
filter entry and is acknowledged in order, because the set array keeps no V bit per way and its
ordinary decode would remove V=0 entries. Each slice queues at most one phase-1 descriptor per core,
since a core holds at most one fence in the block.

Broadcast tree
~~~~~~~~~~~~~~

The cores and slices sit far apart on the die, so the sequencer does not drive every destination from
one register. ``dz_fence_tree`` places one level of hubs between the sequencer and its destinations. A
phase-2 hub serves ``FENCE_HUB_CORES`` cores (two by default, so four L1 TLBs), and a phase-1 hub
serves ``FENCE_HUB_SLICES`` slices (two by default). Both parameters must divide the core or slice
count, and a value above it is taken as the whole count. The default eight-core, four-slice build
therefore has four L1 hubs and two slice hubs, and the sequencer gathers six acknowledgement lines
instead of twenty.

Each hub registers the descriptor it receives and drives it to its children, so every destination of
one phase sees a descriptor in the same cycle, two cycles after the sequencer issued it. The
acknowledgements are counted pulses in stream order, one per descriptor from each child. A hub keeps
one counter per child and lane of the acknowledgements that child has sent and the hub has not yet
passed up. In any cycle where every counter is non-zero, or its child is acknowledging in that cycle,
the hub registers one acknowledgement for its parent and decrements every counter. A child that runs
ahead of its siblings thus banks its pulses in the hub and is never lost or merged. The counters hold
at most one pulse per fence in the stream, which is at most ``NUM_CORES``. Slice hubs carry two lanes,
the phase-1 acknowledgement and the A/D settle report, and L1 hubs carry one.

The starvation flags of the L1s are ORed in their hub and registered, so the sequencer sees a raised
flag one cycle later than the L1 raises it. A fence presented in that cycle can still be accepted. The
guard still bounds a miss, because every fence accepted by then is one of the at most ``NUM_CORES``
fences held, and each of them restarts the slot at most once, since the miss sent again after a fence
carries an epoch that includes it.

The slice hubs carry the slices' starvation flags the same way, ORed over the hub's slices and
registered, and the sequencer holds new fences off while any L1 or slice flag is raised. A fence
restarts a slice MSHR entry at most once, because the walk that replaces a marked one starts after the
fence entered the slice. An entry at ``STARVE_LIMIT`` is therefore restarted at most once more by
each of the at most ``NUM_CORES`` fences held when the guard takes hold.

The order of the phases is unchanged by the tree. The sequencer sends phase 2 of a fence only after
every slice hub has passed up its acknowledgement, which a hub does only after each of its slices has
acknowledged. The drain waits in the same way for every L1, and the done pulse for the drain and
every slice's settle report.

.. list-table:: Single-address fence, alone
   :header-rows: 1

   * - Step
     - Cycles
   * - Acceptance and issue
     - 1
   * - Phase 1: broadcast through the hub, slice operation, acknowledge through the hub
     - 10
   * - Phase 1: fence head register
     - 1
   * - Phase 1: write cycles of fills ahead of the head register
     - 0 to 2
   * - Phase 2: broadcast through the hub, L1 invalidate, acknowledge through the hub
     - 7
   * - Drain request and acknowledge, beyond the core's drain time
     - 2
   * - Done to the issuer
     - 1
   * - Total (target 32 plus drain)
     - 22 to 24

Each hub adds one cycle on the way out and one on the way back in each phase, which is four cycles in
all. An ASID-wide or VMID-wide fence differs only in its slice operation, which installs a filter
entry and acknowledges without waiting for the sweep, so it takes the same time. The shootdown
unit tests (``make test FILTER=unit_shootdown``) check the total against one-cycle responders, and
``make test FILTER=top_perf_fence`` measures it at the top level under load.

Sweep engine
------------

A sweep reads one set at a time, compares its ways with every active filter entry and clears the ways
that match, at the stage where the pipeline clears and sets valid bits. The filter has four entries
per slice. Each holds the fence's match criteria and the set where its sweep started, and retires when
the sweep pointer has gone once around. While an entry is active, a hit in a set not yet swept for it,
on a way that matches it, is blocked and handled as a miss. The slice acknowledges phase 1 when the
entry is installed, not when the sweep ends. A sweep fence that finds the filter full clears every
valid bit of the set-associative array and retires every entry.

Ordering and progress
---------------------

Requests flow from L1 to slice to memory, and every return path into a reserved slot has no
backpressure, so there is no cycle of waits. A miss that finds every MSHR busy stays in its ingress
entry, and hits from other entries pass it. It takes an MSHR before every miss of its slice that was
refused after it or not at all, so between its first refusal and its own MSHR at most one miss of
each other ingress entry of the slice takes one. Merged and marked requests replay through the ordinary
path. Fences make progress because their pipeline operation has top priority and never waits on the
filter. A miss makes progress because the starvation guard holds new fences off once one L1 slot or one
slice MSHR entry has been restarted eight times.
