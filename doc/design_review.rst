Design review
=============

The architecture was reviewed against the requirements before design work, by working concrete
cases through it. A second review and the protocol models added further cases, and a review of the
RTL against the interface specification added the last seven. Every case of the first table is
fixed in the architecture. The last column names the ``make test`` test (``top_`` for the top
level, ``unit_`` for a unit testbench), the ``make model`` configuration or the flow target that
covers the case.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - Two cores with one ASID miss on one page and the second waits on the first's MSHR. The first
       walk faults (permission, invalid PTE or AXI error) and fills nothing, so the waiter is never
       woken and its MSHR and slot leak.
     - High
     - Waiters replay when the walk ends, however it ends. A valid leaf with A set fills even when
       the primary's own check failed.
     - ``top_merge``
   * - Two misses to one fresh 2 MiB page walk separately and their fills search the superpage
       array one cycle apart, so both allocate. Four slices answering one L1 in one cycle do the same
       in the L1.
     - High
     - A fill's match covers fills still in the pipeline in both arrays. The L1 answers and fills at
       most one returned miss per cycle.
     - ``top_merge`` (back-to-back superpage misses), ``make model`` ``pipe_one_asid``
   * - A fill enters the slice pipeline one cycle before or after a fence and sets its valid bit
       after the fence's clear. A lookup one stage ahead of a sweep read passes a set the sweep is
       about to clear.
     - High
     - The fence marks walks and waiting completions when it enters. Clears take effect where fills
       set valid bits, with bypass to younger lookups. The sweep pointer and the filter check sit at
       that stage.
     - ``top_fence_race``, ``make model`` ``pipe_one_fence``
   * - A fill reads a set and writes a way two cycles later, while the operation issued then reads
       all four single-port macros.
     - Medium
     - The arbiter keeps each fill's write cycle free of set reads, and budgets count a fill as two
       SRAM cycles.
     - ``a_no_read_in_write_cycle`` of the L2 pipeline checker, ``make model`` ``pipe_one_fence``
   * - A guest runs with V=1, vsatp Bare and hgatp Sv48x4, and the L1 answers with the identity
       translation, which gives the guest host memory.
     - High
     - The L1 answers by itself only when no stage translates. With only vsatp Bare it checks the
       guest-physical range and sends a G-stage-only miss.
     - ``top_bare_modes``, ``top_two_stage``
   * - A guest 2 MiB VS-stage leaf is backed by 4 KiB G-stage pages. An address HFENCE.VVMA of the
       superpage base leaves the 4 KiB entry of another page of it alive in the L1 and the L2.
     - High
     - V=1 entries record the VS-stage leaf size, and address VVMA matches on it. The set array
       keeps a splinter flag per way, and an address VVMA clears every splintered way.
     - ``unit_l1_tlb_seed1`` (``splinter``), ``top_fence_splinter``
   * - A hypervisor makes the guest page holding a VS leaf table G-stage read-only, and the walker
       still writes A into that PTE.
     - High
     - A VS-stage A/D update is an implicit G-stage store. It needs G-stage W and D, or it is a guest
       page fault with the PTE's guest-physical address and the implicit flag.
     - ``top_ad``, ``top_corner_ad_race``, ``unit_walker_updates``
   * - With requests admitted only while an MSHR is free, long walks hold all 16 MSHRs and requests
       that would hit wait behind them, past the 14-cycle 99th percentile.
     - High
     - Lookups need no MSHR. A miss that finds none stays in its ingress entry and retries when one
       frees, while other entries pass it.
     - ``top_perf_l2_load``
   * - One fence at a time with its drain: a second core's single-address fence waits a whole fence
       behind the first, past 32 cycles plus drain.
     - High
     - Fences form an ordered stream of descriptors, one per cycle, with counted in-order
       acknowledgements per phase and pipelined drains.
     - ``unit_shootdown_seed1`` (eight fences in one cycle), ``top_perf_fence``
   * - Five ASID-wide fences in quick succession fill the four-entry filter, and the fifth waits a
       whole sweep lap, past 300 cycles plus drain.
     - High
     - Phase 1 never waits for the filter. A sweep fence that finds it full clears every valid bit of
       the set array and retires every entry.
     - ``top_perf_fence``, ``unit_sweep_seed1``
   * - The two-core, two-slice build at full sizes is far larger than one layout run can route.
     - High
     - Array, MSHR, walk-cache and filter sizes are parameters. The layout build
       (``rtl/builds/pnr.f``) uses reduced sizes and is laid out unit by unit.
     - ``make pnr`` (only the sweep engine is routed so far), ``make synth``
   * - A port with four slow misses outstanding drops ready, so hits stop where hit-under-miss is
       required.
     - Medium
     - A holding register takes a fifth miss, and ready drops only when it is full.
     - ``top_perf_hit_under_miss``
   * - A miss sent before a context switch is marked by the fence of a recycled ASID and resent,
       and its walk refills the recycled ASID from the old page tables after the fence.
     - High
     - A slot whose context snapshot differs from the core's current context sends and resends with
       nofill, which never hits, merges or fills.
     - ``top_asid_reuse_inflight``, ``make model`` ``asid_reuse``
   * - Two cores use one ASID value for different page tables and share L2 entries and merged
       walks.
     - High
     - Each core has an ASID domain, compared in the L2, the walk caches and MSHR merging.
     - ``top_asid_domains``
   * - Entries made while vsatp was Bare still hit after the guest turns paging on, which needs no
       fence.
     - High
     - Entries carry an s1bare bit, compared on lookup and fill.
     - ``top_vsatp_bare_to_paged``
   * - A walker's A/D write reaches memory after the fence that covers its walk is done.
     - High
     - Each slice sends one settle pulse per fence once every AtomicCompare of a walk marked by it
       has returned, and done waits for every settle.
     - ``top_fence_waits_ad_update``, ``unit_shootdown_seed1``, ``make model`` ``ad_updates``
   * - A steady stream of fences marks one miss slot again and again, so the miss is never answered.
     - Medium
     - After eight restarts of one miss, its L1 slot or slice MSHR entry raises ``fence_starve``, and
       no new fence is accepted until the miss is answered.
     - ``top_starve_guard``, ``unit_shootdown_seed1``, ``make model`` ``starvation``
   * - In the protocol model, a marked walk with no complete leaf answers its primary, and the L1
       answers its core before phase 2 of the fence reaches it.
     - High
     - A marked walk answers nobody. Its primary replays as a nofill request and is answered once.
     - ``top_model_abandoned``, ``unit_l2_slice_seed1`` (``marked_replay``), ``make model``
       ``abandoned_answer``
   * - In the protocol model, a request waiting in the slice without a walk when a fence recycles its
       ASID later walks unmarked and refills the recycled ASID from the old page tables.
     - High
     - Every miss carries the fence epoch of its L1, and the slice judges it against the fences that
       entered after that epoch. A miss that one of them covers is answered from a walk that fills
       nothing. The later review below narrows the rule to covering fences.
     - ``top_model_held_refill``, ``unit_l2_slice_seed1`` (``epoch_refill``), ``make model``
       ``held_request_fill``
   * - In the protocol model, a walk frees its context on the AtomicCompare read data, so a later
       fence cannot mark it and is done before the write response.
     - High
     - A walk context stays allocated, and can be marked, until both read data and write response
       have returned.
     - ``top_model_released_ctx``, ``unit_mem_port_seed1`` (atomic answered after both R and B),
       ``unit_walker_marks``, ``make model`` ``released_context``
   * - In the pipeline model, a sweep read compares with the filter one stage before the pointer
       advances and misses an entry installed in between, so its set counts as swept for that entry.
     - High
     - Sweep reads compare and clear in the stage where the pointer advances and the filter is
       installed.
     - ``top_model_sweep_race``, ``unit_l2_slice_seed1`` (``sweep_race``), ``make model``
       ``sweep_compare_at_b``
   * - In the pipeline model, two fills of one translation one cycle apart both take a way when the
       younger does not see the older.
     - High
     - None needed, because the architecture already bypasses fills in flight. The run confirms it.
     - ``make model`` ``fill_without_bypass``, ``top_merge``
   * - In the protocol model, without the starvation guard, one slot is marked without bound.
     - Medium
     - None needed, because the guard bounds the marks. The run confirms it.
     - ``make model`` ``no_starvation_guard``, ``top_starve_guard``, ``top_model_starve``
   * - In the broadcast tree, the hubs register each L1's starvation flag, so the sequencer sees it
       one cycle late and can accept one more fence, which marks the slot once more.
     - Low
     - None needed. Every fence accepted in that cycle is one of the at most ``NUM_CORES`` fences
       held, so a slot is still marked at most the limit plus ``NUM_CORES`` times. The protocol
       models do not contain the hubs and were not rerun.
     - ``unit_shootdown_seed1`` (no accept in the cycle after a raised flag), ``top_model_starve``
   * - In the broadcast tree, children of one hub acknowledge the same descriptor in different
       cycles, so a hub that ORed the pulses would pass up an acknowledgement before its slowest
       child.
     - High
     - Each hub counts every child's pulses and passes one up only when every child has
       acknowledged the next descriptor.
     - ``unit_shootdown_seed1`` (children acknowledging at 4%), ``count_never_underflows`` of the
       fence hub checker

Later review: fence precision under load
----------------------------------------

In the live fence runs the stated load collapsed under single fences issued one at a time, because
each fence disturbed far more than the pages it covers. The change that limits every fence to what
it covers (non-leaf walk caches kept on address fences, a precise HFENCE.GVMA, and L1 miss slots
judged by address) was reviewed in the same way before it was built.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - A single-page HFENCE.GVMA arrives while a walk's G-stage leaf read for that page is in flight,
       just after the leaf was remapped. If the fence marks only walks that have consumed a G-stage
       leaf in its range, this walk is not marked, and it answers the old mapping after done.
     - High
     - A walk records a guest-physical page when its G-stage translation starts (a nested-TLB
       lookup, a G-stage walk, or a stage-1 walk-cache hit that uses a table's guest-physical
       address), and the fence marks the walk on that record.
     - ``top_fence_gvma_leaf_inflight``
   * - A 2 MiB G-stage leaf holds a VS-stage table and a data page. It is remapped and fenced by an
       HFENCE.GVMA that names another address inside it. A 4 KiB compare keeps the stage-1
       walk-cache entry and the nested-TLB entry, and later walks read through the old host page.
     - High
     - Every guest-physical tag keeps the size of its G-stage leaf, and the fence's range is
       compared at that size.
     - ``top_fence_gvma_superpage``, ``top_model_gpa_size_4k``
   * - A nested walk spends about a thousand cycles in its upper levels while address fences of
       other pages of its address space arrive every 150 cycles. Each fence marks the walk by the
       reach it still has, so it restarts until the starvation guard engages, and fences then miss
       their 32 cycles.
     - High
     - Address fences order only leaf PTEs, so a walk is marked by its leaf. The slice records the
       address fences that enter while a PTE read is outstanding and marks the walk only when that
       read returns a leaf (the VS-stage leaf at V=1) that overlaps one of them. An L1 miss slot
       is restarted only when the fence overlaps the page it receives.
     - ``top_fence_nested_no_restart``, ``top_fence_slot_superpage``,
       ``top_model_no_outstanding_mark``, ``top_model_leaf_size_4k``, the guard's engagement count in
       every ``make perf-live`` run
   * - The request epoch makes every miss that waited across any fence, and every walk that spans
       any fence, fill nothing, whatever the fence covers. At one fence per 80 cycles nothing fills,
       the working set erodes and walks go to the root.
     - High
     - Each slice keeps its recent fence descriptors, with a saturating count. A miss is refused a
       fill only for the fences that cover it, which are the fences of all addresses of its address
       space and the address fences that overlap its leaf page.
     - ``top_fence_unrelated_fill``, ``top_model_held_only_judged``, ``top_model_history_forgets``,
       the slice unit test ``unit_l2_slice_seed1``, the serial runs of ``make perf-live``
   * - Every MSHR of a slice is busy and one miss is refused. Each time an MSHR frees, a newer miss
       picked in the freed pulse's cycle takes it, and the refused entry becomes eligible one cycle
       later, so it can lose every freed MSHR and the specification's wait bound does not hold.
     - High
     - The miss handler keeps the refused entries in order of refusal. While any is held, a free
       MSHR goes only to the first, and every other miss is refused and joins the end.
     - ``unit_l2_slice_seed1`` (refused miss against timed fresh misses), the miss handler checker
       in every simulation
   * - A build with ``MSHR_ENTRIES`` not a power of two writes its thirteenth walk start past the
       end of the start queue, so a miss never walks.
     - Medium
     - The queue is sized by the MSHR index width, and elaboration stops outside the stated range.
     - Elaboration of the miss handler at 12 and at 256 entries
   * - With ``SET_BITS`` above 8 the set index loses its top bit and no tag bit covers it, so two
       pages share one L2 entry.
     - Medium
     - ``SET_BITS`` is at most 8, the width of the set field of ``PARITY_LOG``, and elaboration
       stops above it.
     - Elaboration of the L2 lookup at ``SET_BITS=9``
   * - On the build without two-stage translation an HFENCE.GVMA of all VMIDs clears the whole set
       array, an address HFENCE.VVMA clears every way of its set, and VMID fences fill the sweep
       filter, although such fences must invalidate nothing there.
     - Medium
     - On that build the slice takes an HFENCE as one step that clears nothing and installs no
       filter entry, and is still acknowledged in order.
     - ``top_hfence_no_hyp``
   * - Two ways of one set fail parity in one lookup, and ``PARITY_COUNT`` rises by one.
     - Low
     - The slice reports the number of failing ways with the event, and the count adds it.
     - ``unit_l2_slice_seed1`` (two corrupted ways of one set), ``unit_ctrl_seed1``
   * - Software reads ``COUNTER_LO``, then ``COUNTER_HI`` twice, while the low word wraps, and takes
       a value about 2\ :sup:`32` too large.
     - Low
     - The interface specification gives the order high, low, high.
     - ``top_apb``
   * - A marked walk waiting for the write channel still sends the AtomicCompare it had queued,
       while the microarchitecture said a marked walk issues no A/D update.
     - Low
     - None needed, because a compare that software made stale fails and writes nothing, and the
       done pulse waits for the answer. The microarchitecture now says so.
     - ``top_fence_waits_ad_update``

Later review: fence marks from a register and exact single-page invalidates
---------------------------------------------------------------------------

Three changes were reviewed in the same way before they were built: the head of each slice's fence
queue registered before stage 1, a single-page fence that reads its set and clears only the ways it
covers, and an L1 that matches a single-page fence on the exact page.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - A fill to set S2 writes its way in the cycle a single-page fence of set S1 enters stage 1.
       Fences have top priority, so the fence's read takes the SRAM address of the write, compares the
       words of S2 with the valid bits of S1 and misses the fenced way. The fence is acknowledged,
       and a later lookup of the page hits the old entry.
     - High
     - The fence step is a set read and never enters a fill's write cycle. The head register waits
       as a whole, so the step, the walk marks, the history entry, the fence count and the
       walk-cache invalidates stay in one cycle.
     - ``top_exact_fill_offsets`` (a fence against a fill in another set at every offset, the write
       cycle included), ``a_no_read_in_write_cycle`` and ``a_mark_is_stage1`` in the L2 pipeline
       checker, ``unit_l2_slice_seed1`` (cases ``fence_fill_offsets``, ``fence_exact_ways``,
       ``fence_exact_vvma`` and ``fence_parity``),
       ``make model`` ``pipe_one_fence``, ``fence_read_in_write`` and ``marks_after_step``
   * - Two cores each issue a 2-page range that crosses a 16-page block and a third a single-page
       fence in the same cycle. A range takes one stage-1 step per set, eight per crossing range at
       four slices and sixteen at two, so the single-page fence waits sixteen steps and misses its 32
       cycles plus drain.
     - Medium
     - A range of 2 to 16 pages clears every way of all its sets in one step, without a read, so
       every fence is one pipeline operation.
     - ``top_perf_fence_crossing``, ``top_perf_fence_crossing_c2s2``, ``unit_l2_slice_seed1``
       (case ``fence_range_blocks``)
   * - A guest page at guest virtual address 0x1000 maps to guest-physical 0x8000_0000. The
       hypervisor remaps the guest-physical page and issues a single-page HFENCE.GVMA of
       0x8000_0000. An L1 that matches every single-page fence on the exact page compares the
       guest-physical page with the guest virtual one, keeps the entry and returns the old host
       page after done.
     - High
     - The exact-page match applies to SFENCE.VMA and HFENCE.VVMA only. An HFENCE.GVMA of any
       range matches every V=1 entry of its VMID in the L1.
     - ``top_exact_gvma_gpa``, ``unit_l1_tlb_seed1`` (cases ``exact_page``, ``exact_superpage``,
       ``exact_leaf``, ``exact_gvma`` and ``range_blocks``)

Later review: walk completion marks from a register
---------------------------------------------------

The walker used to present a waiting completion's mark as its registered flag or the mark of a fence
entering in the same cycle. That term ran from the fence inputs through the guest-physical page
compare to the completion outputs, a path from input to output port of the walker that missed setup
at the slow corner in the walker's layout. The change to present the registered flag alone was
reviewed against the slice's stage-1 arbitration before it was built.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - A walk of page P has completed and waits to enter stage 1 when a single-page fence of P
       steps into stage 1. If the slice took the completion in the fence's own cycle, its mark
       would not yet be registered, so it would enter unmarked and fill the translation the fence
       covers.
     - High
     - None needed, because a fence step takes stage 1 alone and the slice offers no completion
       ready in that cycle. The completion enters a later cycle with its mark registered. The
       walker checker asserts that no completion is taken in a mark cycle.
     - The walker checker in every top-level simulation, ``unit_walker_fence_marks`` and
       ``unit_walker_all_4`` (the unit testbench keeps the slice's rule), ``make formal``
       ``slice_fence``

Later review: fence precision under A/D updates
-----------------------------------------------

With A/D updates in the load, a one-page fence waited for the AtomicCompares of every walk of its
aligned 16-page block, because a slice reported settle only once every walk the fence marked had
left its AtomicCompare phase. The current RTL lets the settle report wait only for walks the fence
covers, stops a marked walk from issuing a new AtomicCompare and holds only the done pulse on the
settle report. The plan was reviewed against the requirements before it was built.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - VMID 9 with ADUE set. A walk takes guest page G1 from the nested TLB (G-stage W and D set)
       and reads a VS-stage leaf with D clear. The hypervisor clears G-stage W for G1 and issues an
       HFENCE.GVMA of G1. A rule that covers only G-stage leaves read or updated by the walk leaves
       it uncovered, the settle report goes, and its AtomicCompare sets D after done under the
       revoked permission. In a variant G1 lies in a 2 MiB G-stage leaf and the fence names another
       4 KiB page of it, which a 4 KiB match misses for marking too.
     - High
     - For HFENCE.GVMA a walk is covered by every guest-physical page whose G-stage translation it
       started or used, from memory or from the nested TLB, at the size of that page's G-stage
       leaf. Nested-TLB entries already held their leaf size in release 1.0, and marking used it,
       so the variant was marked on the 1.0 RTL. Each recorded page now also keeps its 4 KiB
       offset, and the same size-aware match decides coverage.
     - ``top_gvma_ntlb_ad``, ``top_gvma_2m_other_page``, ``unit_walker_gvma_ntlb_ad`` (the page
       of the VS leaf table, covered, and an untranslated page of its block, marked but not
       covered), ``unit_walker_gvma_2m_other_page``, which passed on the 1.0 RTL as well
   * - A walk is marked while it checks a PTE again after a lost compare, with nothing
       outstanding, so the settle report goes and the walk issues its retry after done. Likewise a
       walk marked before its leaf returns, judged on its own page as uncovered, reads a 2 MiB leaf
       holding the fenced page and issues its first compare after done.
     - High
     - Once marked, a walk issues no new AtomicCompare, first or retry. A compare already
       presented to the memory port is sent, because a request holds until accepted, and the
       walk waits for it and restarts. One not yet presented is dropped and the walk restarts at
       once. Coverage is decided for walks with a compare in flight, whose leaf is known.
     - ``top_fence_ad_mark_before_compare``, ``top_fence_ad_mark_in_retry``,
       ``unit_walker_fence_ad_mark_before_compare``, ``unit_walker_fence_ad_mark_in_retry``, the
       walker checker's assertion that a marked walk presents no new atomic
   * - A covered compare in flight at a memory latency of 40 cycles holds the settle report about
       43 cycles after the fence reaches the slice. If the drain waited behind the settle report,
       done would come at about 50 cycles plus drain against 32 plus drain.
     - Medium
     - The settle report holds only the done pulse. The sequencer already sent phase 2 on the
       acknowledgements and the drain on the L1 acknowledgements alone, so only the settle rule
       changed. A single-address fence is done at the later of 19 cycles plus drain and the
       response of a covered compare in flight when it reached the slice.
     - ``unit_shootdown_seed1`` to ``seed3`` (a held settle with phase 2 and the drain of two
       fences completing), ``top_fence_ad_uncovered``, ``top_fence_ad_covered_4k``,
       ``top_fence_ad_covered_super``, ``unit_walker_fence_ad_uncovered``,
       ``unit_walker_fence_ad_covered_4k``, ``unit_walker_fence_ad_covered_super``,
       ``make perf-live FILTER=top_perf_fence_serial_ad``

Later review: Sv57 and Sv57x4
-----------------------------

The plan for Sv57 and Sv57x4 was reviewed in the same way before it was built. Two cases below are
fixed and one needs no change. The slow L2 hits behind full miss slots were not fixed by this change. The later review of L2 hits
past walks and fence bursts below takes them up.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - Sv57x4 walks of 35 reads hold all four miss slots of an L1 port, and a later request that
       would hit the L2 waits in the holding register for hundreds of cycles. With one miss in ten
       walking, a port has all four slots held by walks about a quarter of the time.
     - Medium
     - None built. The slow hits are traced first. The candidate sends a miss that waits in the
       holding register to the L2 as a probe that takes no MSHR and starts no walk, and writes its
       answer into the holding register, so L2 hits pass walks while the L1 keeps four miss slots.
     - ``make perf-live FILTER=top_perf_fence_burst_single`` and
       ``make perf-live FILTER=top_perf_fence_serial_ad`` (the L2-hit figures counted from
       presentation, after bursts of fences and with A/D updates), and the same runs with
       ``+hit_probe``, which name what the four slots held. The live load uses Sv48 and Sv48x4, so
       it has no Sv57x4 walk.
   * - V=1 with vsatp Bare, hgatp Sv57x4 (or Sv48x4) and VA 0x0800_0000_0000_3000. A guest page
       fault that reports only bits 58:0 of the guest-physical address (49:0 in release 1.0) gives
       htval an in-range address that is wrong. A VS-stage PTE whose PPN points above the G-stage
       range is reported the same way.
     - Medium
     - The response carries the whole 64-bit guest-physical address. At Sv57x4 no PTE can point
       above the range, because a 44-bit PPN reaches only 56 bits.
     - ``top_gpa_above_range`` at Sv39x4, Sv48x4 and Sv57x4, ``unit_l1_tlb_seed1`` (case
       ``sv57_local``), ``unit_walker_sv57x4`` (a VS table above the Sv48x4 range), and the
       ``make isa`` cases above each G-stage range, whose htval Spike reports
   * - The plan named a G-stage fault on any of the five VS-stage non-leaf reads, but a five-level
       walk makes four non-leaf reads and one leaf read.
     - Low
     - The rule names all five VS-stage PTE reads. Each gives a guest page fault with that PTE's
       guest-physical address and the implicit flag.
     - ``top_sv57x4_gfault_levels``, ``unit_walker_sv57x4``, the ``make isa`` cases with a G-stage
       fault on each VS-stage read, and the cover point ``cg_walk_vs_guest_fault.level``
   * - A G-stage-only entry of guest-physical page 0x80002 and a VS-stage entry of VA 0x8000_2000
       with ASID 0 in the same VMID appear to share one key.
     - None
     - None needed. Entries already carry the stage-1 Bare bit and the ASID domain in their key and
       in MSHR merging, and the word budget of the set array includes that bit.
     - ``top_sv57x4_bare_key``, ``top_vsatp_bare_to_paged_sv57x4``

Later review: L2 hits past walks and fence bursts
-------------------------------------------------

Two changes were reviewed in the same way before they were built: a miss that waits in the holding
register is sent to its slice as a probe that is answered only from the L2, and a single-page fence
step shares stage 1 with one new request in every slice that the page does not hash to.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - All four slots of a port hold walks and miss H waits in the holding register. Its probe
       answer lands in the cycle that slot 2 receives its answer. The picker takes slot 2 first, or
       a fence cycle holds both, and slot 2 frees while the probe answer still waits. The probe is
       no longer out, so the held miss moves into slot 2 and is sent, and H gets two responses. In
       a variant the probe is sent in the cycle a slot frees and the move takes that slot as well.
     - High
     - The holding register has three states (held, probe out, probe answered) and moves into a
       slot only when held. A probe is never sent in a cycle in which the held miss moves.
     - ``unit_l1_tlb_probe_meet`` (the probe answer and a slot answer land in one cycle, beside a
       fence cycle), the L1 checker's ``a_held_tag_in_no_slot`` in every run, and the protocol
       model's deliberate counterexample ``probe_leaves_hold``
   * - Slots 0 and 1 of a port are refused in slice 2 and hold both of its ingress entries there.
       H hashes to slice 2 and is chosen as a probe without a credit. Slot 3 frees, but H stays as
       a probe, so ready stays low and the side's L1 hits wait until an MSHR of slice 2 frees.
     - Medium
     - A probe exists only from the cycle its miss is sent with a credit. Until then the held miss
       moves into a freed slot as before.
     - ``unit_l1_tlb_probe_no_credit``
   * - While a probe is out and a slot is free, ready stays low for the whole round trip of at least
       6 cycles, although only three misses are outstanding. An L1 hit presented then is late against
       the request channel rules of the interface specification.
     - Low
     - Ready rises while a slot is free. A new request takes the free slot, and a held miss whose
       probe fails waits for the next one.
     - ``top_probe_ready_slot_free``, ``unit_l1_tlb_probe_ready``
   * - An HFENCE.VVMA of one page hashes to slice 0. In slice 1 its step shares stage 1 with a
       lookup whose set has a parity error in way 2, and way X of another set is splintered. Both
       operations clear valid bits in one cycle. A write that takes one operation per cycle leaves
       X valid after done, or leaves way 2 valid so that the next lookup counts its error again.
     - High
     - In a shared cycle the valid bits and their bypass take the lookup's parity clear together
       with the step's splinter and superpage clears. The parity count comes from the lookup alone.
     - ``unit_l2_slice_fence_step`` (case ``fence_step_parity_shared``) and the pipeline
       checker's ``a_fence_clears_exactly`` and ``a_fence_parity_logged``
   * - A walk of a 2 MiB page holding page P fills slice 1, which P does not hash to, and its write
       cycle is the cycle in which the single-page fence of P enters stage 1 there. No reader of the
       superpage array or the valid bits entered stage 1 in a write cycle before. A superpage match
       or splinter mask taken in stage 1 misses the entry written at the end of that cycle, and the
       covered page stays valid after done.
     - Medium
     - Every match of a step in a slice that the page does not hash to is made at the compare stage
       or later, where the fill is in the flops or on the existing bypass.
     - ``top_fence_step_superpage_fill_race`` (the fill from 15 cycles ahead of the step to 15
       after it, the write cycle included), ``unit_l2_slice_fence_step`` (cases
       ``fence_step_fill_ahead`` and ``fence_step_vvma_offsets``) and the protocol model's
       ``pipe_side`` configuration
   * - A step that may enter in a write cycle, together with a new request, would let that request
       read the macros at the write address and hit on a word of another set.
     - Low
     - In a write cycle the step enters alone, as the arbiter already keeps every write cycle free
       of set reads.
     - The pipeline checker's ``a_no_read_in_write_cycle`` and ``a_side_step_shared_with_request``
       in every run, ``unit_l2_slice_fence_step`` (case ``fence_step_write_cycle``)
   * - A probe answer taken before fence F could land in the holding register in the cycle in which
       F is applied to the L1.
     - None
     - None needed. The answer leaves its slice no later than F's phase-1 acknowledgement and lands
       in the next cycle, and phase 2 reaches the L1 at least four cycles after that, so the answer
       is judged against F in the holding register like a slot's.
     - ``top_probe_fenced``, ``unit_l1_tlb_probe_fence`` and the protocol model's ``probes``
       configuration
   * - A lookup shares stage 1 with the step of page P in a slice that P does not hash to and hits
       the 2 MiB entry holding P, which the step clears.
     - None
     - None needed. The lookup reads the entry before the clear, and its answer epoch leaves the
       fence out, so an L1 slot that still holds the answer at phase 2 discards it, and an L1 entry
       filled from it is invalidated by phase 2.
     - ``top_fence_step_same_cycle_lookup``, ``unit_l2_slice_fence_step`` (case
       ``fence_step_hit``), the pipeline checker's ``a_side_answer_excludes_fence`` and the protocol
       model's deliberate counterexamples ``side_after_fence`` and ``side_epoch_counts``
   * - A lookup shares stage 1 with a step, misses and takes an MSHR whose walk starts after the
       fence entered the slice.
     - None
     - None needed. The walk reads the tables as the fence found them, and the MSHR is judged
       against the fence as one that entered after it, which can only refuse a fill.
     - ``top_fence_step_miss_same_cycle``, ``unit_l2_slice_fence_step`` (case ``fence_step_miss``)

Later review: L1 answers in fence cycles
----------------------------------------

Under bursts of single-page fences from eight cores, an L1 answered no returned miss in a cycle in
which it applied a phase-2 fence, so a returned answer waited through every fence of a burst. The
L1 now answers such a miss in the fence cycle unless that fence restarts it. These cases were worked
through when that change was built, not before it, and each has its test or run.

.. list-table::
   :header-rows: 1
   :widths: 40 10 30 20

   * - Failing case
     - Severity
     - Fix, or reason for none
     - Test or run
   * - Eight single-page fences reach an L1 back to back while four returned slots wait. No answer
       leaves for eight cycles, and the L2-hit latency at the 99th percentile reaches 15 cycles
       against the target of 14.
     - Medium
     - The picker answers a returned slot in a fence cycle unless that fence restarts it, and the
       holding register likewise.
     - ``unit_l1_tlb_fence_burst``, ``unit_l1_tlb_fence_answer_uncovered``,
       ``top_fence_step_hits_in_burst`` and ``top_perf_fence_burst_single`` of ``make perf-live``
   * - Slot 0 holds an answer for page P taken before fence F, which covers P. Slot 0 is picked in
       the cycle F is applied, answered and filled, and the entry outlives F's done pulse.
     - High
     - A slot that the fence restarts is never answered or filled in that cycle. The picker's
       choice is cancelled instead, and no other slot is answered then.
     - ``unit_l1_tlb_fence_answer_mixed``, ``unit_l1_tlb_fence_answer_probe``, the L1 checker's
       ``a_fence_answer_not_restarted`` and ``a_fence_beats_fill``
   * - F covers P, but the slice took the answer for P after F entered it. Cancelling every
       covered answer in the fence cycle would restart a fresh answer for nothing.
     - Low
     - A covered answer whose epoch includes F is answered and filled in the fence cycle.
     - ``unit_l1_tlb_fence_answer_fresh``
   * - Every entry is valid and the victim of a fill in a fence cycle is an entry that the fence
       matches. A clear applied after the fill would remove the new entry, and one computed from
       the cleared bits would pick another victim and evict a second entry.
     - Medium
     - The fence clear is applied first and the fill writes its victim over it. The victim and the
       overlap clear read the valid bits from before the fence.
     - ``unit_l1_tlb_fence_fill_victim``, the L1 checker's ``a_fence_clears_by_rule`` with the fill
       of the same cycle
   * - Choosing among the slots that the fence does not restart would put the page class compare in
       front of the priority pick and the answer mux, on the path to the fill data and the response
       register.
     - Medium
     - The choice reads registered state only. The fence reaches the answer valid bit and the fill
       enable through the chosen slot's class select and a few gates. The array forms its recently
       used bits for a fill and for a lookup apart and picks one by the fill enable last.
     - ``make synth`` on the changed RTL: the L1 TLBs keep +472.2 ps of setup slack at the slow
       corner before placement, on the path from the fence descriptor to a filled entry
