Test plan
=========

Desenzano-TLB is tested at two levels. Each unit that carries a hard protocol has a testbench of its
own in ``dv/unit/``, and the whole block is tested by ``dv/tb/tb_top.sv`` with core BFMs, an AXI
memory BFM, a PTE-editing agent and an APB BFM. Every response is checked by the scoreboard against
the reference model, and bound checkers carry the concurrent assertions of every unit.

You run a test with ``make test FILTER=name``, where the filter is a regular expression matched
against the start of the test names. A top-level test is named ``top_`` followed by its line name in
``dv/tb/tests.txt``, and a unit test ``unit_``, the unit and its line name in
``dv/unit/UNIT/tests.txt``. The ``+test`` plusarg of a top-level line selects the stimulus, so
``top_perf_fence_serial_c1s1`` and ``top_live_serial_asid_c2s2`` both run ``+test=perf_fence_serial``.
A line names one of the configurations of ``dv/tb/configs.txt``: ``default`` (eight cores, four
slices), ``c1s1`` (one core, one slice), ``c2s2`` (two cores, two slices), and ``no_hyp``,
``no_svadu``, ``no_napot`` and ``no_parity``, each with one build option removed at two cores and
two slices.

Each configuration's testbench contains only the tests that ``dv/tb/tests.txt``,
``dv/tb/regress.txt`` or ``dv/tb/perf_live.txt`` run on it, because every test compiles into a large
function of its own. ``scripts/test_defines.sh`` gives each of them a ``DZ_TEST_<name>`` define. A
test that is not compiled into a build fails there with the check "test NAME is not compiled into
this build". To run another test on a configuration, you add its line to one of the lists, or name it
to ``dv/tb/run_top.sh``, which compiles it in.

Unit tests
----------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Unit
     - Tests
   * - ``dv/unit/l1_tlb``
     - ``dz_l1_tlb``
     - ``unit_l1_tlb_seed1`` to ``seed3``. Each runs the directed cases (among them ``splinter``,
       ``huge_fill``, ``huge_fences`` and ``sv57_local``) and 20,000 random operations on an ITLB, a
       DTLB and a reduced instance at once. ``huge_fill`` fills one 256 TiB page twice in one cycle
       and expects one entry that every page of it hits, the top page of the 57-bit space included.
       ``huge_fences`` applies single-page and range fences to 256 TiB entries, at the top page and
       across it to page 0, and ``sv57_local`` checks the Sv57 canonical rule and the guest page
       faults that report the whole virtual address.

       The cases of answers in fence cycles run alone as ``unit_l1_tlb_fence_answer_uncovered``,
       ``fence_answer_mixed``, ``fence_answer_fresh``, ``fence_answer_probe``,
       ``fence_fill_victim`` and ``fence_burst``. ``fence_answer_uncovered`` lands an answer in the
       cycle before a single-page fence of another address space or of another page, and expects it
       answered in the fence cycle, filled and then hit. ``fence_answer_mixed`` lands an answer that
       predates a covering fence together with one that the fence does not reach, in either slot
       order, and expects the covered slot sent again and never answered and the other answered.
       ``fence_answer_fresh`` expects an answer taken after a covering fence answered and filled in
       that fence's cycle. ``fence_answer_probe`` does the same for the holding register's probe
       answer, which must be discarded, never answered, when it predates a fence that reaches its
       page. ``fence_fill_victim`` fills a page in the cycle of a fence of the entry that the fill
       replaces, and expects the new page found and the fenced one gone. ``fence_burst`` presents
       eight fences back to back while answers land one per cycle, and expects every answer that the
       reference model says no fence restarts answered in the cycle after it lands, the others sent
       again, and entries that a later fence of the burst clears gone.

       The probe cases also run alone as ``unit_l1_tlb_probe_hit``, ``probe_absent``,
       ``probe_fence``, ``probe_context``, ``probe_reset``, ``probe_meet``, ``probe_no_credit``,
       ``probe_ready``, ``probe_sweep`` and ``random_probe``. In each the
       testbench's slice answers the four slots' misses late, so a fifth miss waits in the holding
       register and probes, and it answers the probe from the L2 or absent as the case chooses
       (never for a probe with a fault or sent with nofill). ``probe_hit`` expects the held miss
       answered from the holding register within the slice latency plus six cycles while all four
       slots wait, and a hit on the page afterwards. ``probe_absent`` expects no answer from an absent
       probe, ready low, one more send of the held miss once a slot frees, no second probe and a fill.
       ``probe_fence`` lands a probe answer taken before a phase-2 fence after, with or before that
       fence, and expects it discarded and the held miss sent as a miss exactly when the reference
       model says the fence reaches its page, and kept for a fence of another ASID.
       ``probe_context`` changes satp while the probe is out and expects the answer returned but not
       filled, and filled when only vsatp or nothing changed. ``probe_reset`` resets the block with
       the probe out or its answer arriving and expects no later probe and the request of the first
       cycle after reset answered. ``probe_meet`` lands the probe answer and a slot's answer in one
       cycle, with a fence cycle one cycle before, with or after them, and expects one response and
       one send of the held miss. ``probe_no_credit`` withholds the credit of the probe's slice and
       frees a slot, and expects no probe, ready high again and one ordinary send. ``probe_ready``
       frees a slot while the probe is out and expects ready high, a hit answered the cycle after it
       is presented, a miss sent from the free slot and the probe still out. ``probe_sweep`` frees a
       slot in every cycle from the probe's send to two cycles after its answer, with the answer
       fresh and absent in turn and a miss presented behind the held one, and expects every request
       answered once and at most one probe for each of the two. ``random_probe`` runs random traffic with slice latencies of 8 to
       60 cycles and fails if no probe was sent. The bench checks at every probe that four slots and
       the holding register hold open misses and that no earlier probe is out, and at every
       fallback that a fence covers the discarded answer.
   * - ``dv/unit/req_net``
     - ``dz_req_net``
     - ``unit_req_net_seed1`` to ``seed3``. Each phase of the random traffic marks up to 40% of the
       misses as probes. Every pick must carry its entry's probe bit, and the behavioral slices
       release a probe like a hit and never refuse it, so every probe entry must leave at its first
       pick. At the end, a miss of port 0 and a probe of port 1 enter slice 0 in one cycle while
       every miss is refused and no MSHR frees. The miss must be picked first and wait, and the probe
       must be picked next, leave and return its credit.
   * - ``dv/unit/l2_slice``
     - ``dz_l2_slice``
     - ``unit_l2_slice_seed1`` to ``seed3``. Each runs the directed cases (among them
       ``merge_fault``, ``superpage_once``, ``fill_bypass``, ``fence_race``, ``parity``, ``sweep``,
       ``fence_range``, ``epoch_refill``, ``marked_replay``, ``fence_starve``, ``address_marks``,
       ``held_fences``, ``sweep_race``, ``refused_order`` and ``parity_ways``), a random phase and a
       reset. ``refused_order`` times fresh misses to reach the compare stage as each MSHR frees
       while one refused miss waits, and checks that none of them takes an MSHR first and that the
       refused miss is answered within the bound of the interface specification. ``parity_ways``
       corrupts two ways of one set and expects one event that reports two failing ways.

       ``unit_l2_slice_probe4`` runs the probe cases alone, on another seed, and the three seeds run
       them too. Every probe must be answered two cycles after it is taken, with the answer epoch of
       any lookup. An answer that is not absent must equal the reference model's translation, with
       fill set, and an absent one must carry fault NONE, fill clear and no translation.
       ``probe_hit`` fills a 4 KiB and a 2 MiB page with ordinary misses, and probes of both must hit
       without a read or an MSHR. ``probe_miss`` expects an absent answer, no walk and no MSHR for a
       page the slice never held, for a store to a read-only page and to a clean page that the slice
       holds, and for a nofill probe. A probe must hit once an ordinary miss has filled the page, and
       a probe store once a store walk has set D. ``probe_busy`` holds every MSHR with 300-cycle walks
       and has two misses refused, then probes a held and a fresh page. Both must be answered at once,
       the fresh one absent, with no refusal, no change to the refused list and no ``s_mshr_freed``
       pulse. ``probe_sweep`` probes a page in the set that an ASID sweep reads last, after the sweep
       fence is acknowledged, and expects an absent answer while the way is still valid.
       ``probe_parity`` corrupts the probed page's way and expects an absent answer, one parity event
       of one way, the way cleared, and then a walk without a second error. ``probe_same_page`` sends
       an ordinary miss and a probe of one page in consecutive cycles, in both orders, and expects the
       probe absent, one walk, one MSHR and no merge. ``probe_random`` mixes probes and ordinary
       misses of 16 pages with backpressure, reordered reads and single-page fences, and must see
       probes both hit and come back absent.
       ``sp_256t``, ``sp_random``, ``history_256t``, ``high_tag``, ``top_fences`` and
       ``high_merge`` test 47-bit pages and 256 TiB entries. ``sp_256t`` drives the superpage array
       alone against a model of its own, with 256 TiB fills, hits and overlaps at the top of the
       space and on the high VPN bits, fills in consecutive cycles, single-page, range and wrapping
       fences, and an HFENCE.VVMA that meets a combined entry at its 256 TiB VS-stage size.
       ``sp_random`` adds random fills, fences and lookups over pages that include the top of the
       space. ``history_256t`` has the fence history judge completions of 256 TiB and smaller leaves
       against fences at the top of the space, at the last page of a 256 TiB page and on the high
       VPN bits. ``high_tag`` fills 4 KiB pages with every VPN bit above bit 37 set beside a low page
       of the same set. A flip of a tag bit together with its parity bit must make the page miss
       without a parity error, and a flip of any bit of the 256x34 macro alone must give one parity
       error and a walk. ``top_fences`` applies single-page, range, wrapping and ASID fences at the
       top of the space to 4 KiB entries and superpages, and ``high_merge`` checks that misses to
       pages that differ only in VPN bit 40 walk separately and that equal pages merge.

       ``unit_l2_slice_fence_step`` runs the side-step cases, in which a single-page fence of a page
       that hashes to another slice shares stage 1 of slice 0 with a new request. Which fences may
       share is decided from the descriptor and the network hash, and every step is judged: a side
       step takes a waiting request unless a write cycle or a due sweep read stops it, every other
       step enters alone, and no step takes a completion. ``fence_step_hit`` streams hits to a 2 MiB
       page, maps it anew and fences one of its pages in another slice. The request beside the step
       must hit the old page with an answer epoch that counts no fence of its own and leave no later
       than the acknowledgement, and every request taken after the step must get the new page.
       ``fence_step_miss`` sends a miss zero to five cycles after a side step of a page in its own
       16-page block, so that it enters before, beside or after the step. It must fill nothing and
       leave the page to be walked again, and after a step of another ASID it must fill. ``fence_step_fill_ahead`` and ``fence_step_completion`` send a
       burst of four covering side steps at each of 24 offsets from a superpage walk's leaf read,
       memory at 10 cycles and at 3 to 9 cycles. They must meet a superpage fill ahead of a step and
       a completion waiting in a step's cycle, and after the acknowledgements the page must give its
       new mapping. ``fence_step_write_cycle`` meets a 4 KiB fill's write cycle with a side step of
       another ASID and expects the fill kept. ``fence_step_parity_shared`` puts a lookup with a
       parity error beside an HFENCE.VVMA side step that covers a splintered way. Both ways must be
       cleared and the parity event must count one way. ``fence_step_vvma_offsets`` meets a
       splintered fill with the same step at 24 offsets, its write cycle among them, and the page
       must walk again afterwards. ``fence_step_alone`` interleaves own-page steps, side steps,
       ranges, a sweep and a flush with streams of hits. Whether a fence covers a splintered page is
       taken from the reference model.
   * - ``dv/unit/walker``
     - ``dz_walker``
     - ``unit_walker_single``, ``malformed``, ``permissions``, ``napot``, ``updates``, ``nested``,
       ``guest``, ``caches``, ``marks``, ``reset``, ``random_1`` to ``random_3``, ``all_4``,
       ``concurrent``, ``cache_roots``, ``cache_fences``, ``fence_marks``, ``sv57``, ``sv57x4``,
       ``fence_ad_uncovered``, ``fence_ad_covered_4k``, ``fence_ad_covered_super``,
       ``gvma_ntlb_ad``, ``gvma_2m_other_page``, ``fence_ad_mark_before_compare``,
       ``fence_ad_mark_in_retry``, ``gvma256_lookup_cycle``, ``gvma256_table_record``,
       ``mxr_table_walk``, ``mxr_table_ntlb``, ``mxr_final_walk`` and ``mxr_final_ntlb``.

       ``sv57`` and ``sv57x4`` take their expected results from the translation rules of the RISC-V
       privileged architecture, applied to the tables that the testbench builds. ``sv57`` walks to a
       leaf at every level for every access, and a 4 KiB walk with no walk-cache entry must make five
       reads. It places a misaligned leaf at every superpage level and a 256 TiB leaf with PPN bit
       35 set, and makes the root PTE invalid and the root read fail with an AXI error. A walk under
       a cached level-4 entry must read four PTEs and one with another VPN[4] five, entries of an
       Sv39 walk on the same root and ASID must never serve an Sv57 walk, and a walk after its ASID's
       fence must read a new level-3 table. An SFENCE.VMA of another page of a 256 TiB leaf during
       that leaf's read must mark the walk, and one of the next 256 TiB page must not. The same holds
       for HFENCE.GVMA at a 256 TiB G-stage leaf, and at the 256 TiB G-stage leaf that holds every
       VS-stage table of a nested walk.

       ``sv57x4`` walks G-stage-only Sv57x4 leaves at every level with 59-bit guest-physical
       addresses. A walk under a cached level-4 G-stage entry must read four PTEs, a page in the
       nested TLB none and a page that differs in bit 58 five. It places a misaligned G-stage leaf at
       every superpage level, makes the G-stage root PTE invalid and the G-stage root read fail, and
       checks that entries of an Sv39x4 walk on the same root and VMID never serve an Sv57x4 walk. A
       nested Sv57 over Sv57x4 walk must make 35 reads, with at most 4 cycles of the walker's own
       between a read's data and the next read, and a warm walk one read. 256 TiB VS-stage leaves
       over a 256 TiB and a 4 KiB G-stage leaf must report the smaller size. A G-stage fault on each
       of the five VS-stage PTE reads, and on the leaf table's page when the stage-1 cache gives its
       address after its nested-TLB entry was fenced, must give a guest page fault with that PTE's
       guest-physical address and the implicit flag. A VS-stage table pointer above the Sv48x4
       range must give the whole guest-physical address.

       The seven fence tests run on 40-cycle memory and watch the slice's settle report while an
       AtomicCompare is in flight. ``fence_ad_uncovered``, ``fence_ad_covered_4k`` and
       ``fence_ad_covered_super`` fence, during a walk's A compare, the next page of the walk's
       16-page block, the walk's own 4 KiB page, and another page of its 2 MiB leaf in another block.
       An uncovered fence must settle within 3 cycles with the compare still in flight, and a covered
       one only after the compare's response and within 3 cycles of it. The walk must be marked when
       the reference model's leaf meets the fence's blocks, and must make one compare.
       ``gvma_ntlb_ad`` runs a store whose VS leaf table's guest page comes from the nested TLB, with
       a D compare in flight, and fences that page (covered) and an untranslated page of its block
       (marked, not covered) by HFENCE.GVMA. ``gvma_2m_other_page`` fences another 4 KiB page of the
       2 MiB G-stage leaf that holds the VS tables, outside every table's 16-page block, with the
       leaf taken from the nested TLB and again read from memory, and the fence must cover the walk.
       ``fence_ad_mark_before_compare`` fences a page during the leaf read of a walk that needs A,
       which must then make no compare, and then marks a walk whose compare waits while another
       walk's compare holds the channel. The slice must settle within 3 cycles, and the marked walk
       must never send its compare. ``fence_ad_mark_in_retry`` fences a walk while it checks its PTE
       again after a lost compare. The slice must settle with no compare in flight, and the walk
       must make no retry.

       The two ``gvma256`` tests run a nested Sv57 over Sv57x4 walk whose VS tables all lie in one
       256 TiB G-stage leaf, with the tables' pages in the nested TLB, and fence by HFENCE.GVMA a page
       of that leaf that lies outside the 512 GiB page of every table. Each first times the walk
       without a fence, from its start to its first read (the first VS table's PTE at the host
       address the nested TLB gives) and to its completion. ``gvma256_lookup_cycle`` remaps the
       leaf to a copy of the tables whose root leads to another data page, then fences at every
       cycle from the walk's start to its completion, one walk per cycle. A walk that is not marked
       must give the translation of the new mapping, and from the cycle of the root table's
       nested-TLB lookup (the cycle before the first read) every walk must be marked and must not
       fill. ``gvma256_table_record`` fences in the cycle after the walk has taken its first table's
       address and before that lookup, once for the VS root table and once for the leaf table taken
       from the stage-1 walk cache, and the walk must be marked. The same fence in the lookup cycle
       must also mark it, while a fence of the next 256 TiB guest page in the cycle before the
       lookup, or of the far page just before the walk starts, must not. Both tests fail when the
       largest G-stage leaf of Sv57x4 is taken as 512 GiB, and ``gvma256_table_record`` also fails
       when only the first table's page is recorded at 512 GiB.

       The four ``mxr`` tests take their expected results from the two-stage translation rules of
       the RISC-V privileged architecture. sstatus.MXR makes execute-only pages readable by explicit
       loads at both stages and vsstatus.MXR only at the VS stage. Neither bit applies to the G-stage
       check of a VS-stage PTE read, which is an implicit load. ``mxr_table_walk`` maps the guest
       page of one VS-stage table execute-only at the G stage, at each Sv39 level in turn, and walks
       a load under each pair of MXR bits, a fetch and a store, each after every walk cache is
       fenced. Each walk must give a guest page fault with the implicit flag and that PTE's
       guest-physical address, and must not read the table page. With the A bit of the table page's
       G-stage leaf also clear, the walk must make no AtomicCompare. ``mxr_table_ntlb`` puts the
       root table's page in the nested TLB by a G-stage-only load under sstatus.MXR, and in a second
       round by a fetch, and a second such access must read no PTE. A walk under each pair of MXR
       bits, each after an HFENCE.VVMA that empties the stage-1 walk cache and keeps the nested TLB,
       must then give the same fault, and the entry must still give a hit afterwards.
       ``mxr_final_walk`` and ``mxr_final_ntlb`` map the data page execute-only at the G stage. A
       load must translate when sstatus.MXR is set and give a guest page fault of that page when it
       is clear, whatever vsstatus.MXR is. In ``mxr_final_walk`` every load walks the G stage, and in
       ``mxr_final_ntlb`` the page comes from the nested TLB, so a load that translates reads only
       the VS-stage leaf.
   * - ``dv/unit/mem_port``
     - ``dz_mem_port``
     - ``unit_mem_port_seed1`` to ``seed3``
   * - ``dv/unit/sweep``
     - ``dz_sweep``
     - ``unit_sweep_seed1`` to ``seed3``
   * - ``dv/unit/shootdown``
     - ``dz_shootdown`` with the fence tree
     - ``unit_shootdown_seed1`` to ``seed3``. Among their cases, slice 0 holds its settle report
       while two fences pass. Phase 2 and the drain of both must complete, no done pulse may come
       while the settle is held, and the first fence's done must follow the release within 8
       cycles.
   * - ``dv/unit/ctrl``
     - ``dz_ctrl``
     - ``unit_ctrl_seed1`` to ``seed3``
   * - ``dv/unit/ref_model``
     - reference model
     - ``unit_ref_model_directed``. Its Sv57 and Sv57x4 cases write their tables word by word and
       give answers worked out by hand from the RISC-V privileged architecture: a leaf at every
       level, misaligned leaves, the canonical rule, the eleven-bit G-stage root index, a G-stage
       fault on each of the five VS-stage PTE reads, whole guest-physical addresses above each
       G-stage range, and fences of 256 TiB pages and of ranges that pass the top page.
   * - ``dv/unit/scoreboard``
     - scoreboard
     - ``unit_scoreboard_directed``, described under Random regression.
   * - ``dv/unit/regs``
     - C register header
     - ``unit_regs_header`` compares every offset, field, counter index and fixed value of the
       header with the register table of the interface specification.

Directed top-level tests
------------------------

These tests cover normal translation, the registers and the cases of the design review. Each checks
every response with the scoreboard and compares the results it expects with the reference model.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - What it does and checks
     - Configurations
   * - ``top_basic``
     - Sv39 and Sv48 at V=0 with every page size on both sides, then the same requests again as L1
       hits.
     - default, c1s1, no_hyp, no_svadu, no_parity
   * - ``top_bare_modes``
     - Every combination of Bare, M mode and paged stages.
     - default, c1s1, no_hyp
   * - ``top_two_stage``
     - Nested translation with every pairing of VS-stage and G-stage leaf sizes. On a build without
       two-stage translation a V=1 request must get an access fault.
     - default, c1s1, no_hyp
   * - ``top_faults``
     - Every fault cause at V=0 and, with two-stage translation, the faults of the two-stage walk.
     - default, c1s1, no_hyp, no_svadu
   * - ``top_napot``
     - Svnapot 64 KiB pages.
     - default, c1s1, no_napot
   * - ``top_pbmt``
     - Svpbmt types at one and two stages.
     - default, c1s1
   * - ``top_ad``
     - Hardware A/D updates, and AtomicCompares that lose to the PTE agent, which sets A itself or
       clears W under a store's D update.
     - default, c1s1, no_svadu
   * - ``top_ad_compare_error``
     - An SLVERR or DECERR on the AtomicCompare alone, on B or on its read beat, at V=0 for a store
       and a load, at V=1 on the VS-stage update, on the G-stage D update of the VS leaf's page and
       of the data page, and on the G-stage PTE read that an update makes. Each must give an access
       fault and cache nothing, and the access must succeed once the error is removed.
     - c1s1
   * - ``top_sweep_filter_full``
     - Eight address spaces are filled and remapped, and eight ASID-wide fences of distinct ASIDs
       follow back to back from every core. Each space must show its new mapping once its fence is
       done.
     - c1s1, c2s2
   * - ``top_sweep_filter_install_full``
     - Eight address spaces of 16 pages each, which reach every slice, are filled from the I and D
       sides with memory answering in 50 to 70 cycles. In each of three rounds every page is
       remapped, every port runs a load on its core's space, and every core queues ASID-wide fences
       at once (two per core at eight cores, eight in all at fewer), so more sweeps reach each slice
       than its filter holds. Every fenced space must show its new mapping on the issuing core right
       after its own fence. Where that core runs another space (only at fewer than eight cores), it
       holds its load, switches its context to the fenced space for the reads and then back, and the
       reads of one core take turns. Every space must show its new mapping again from both sides
       after the round. Every fence must complete within 300 cycles beyond the slowest drain,
       counted from the first cycle its core could present it, which is the done cycle of the core's
       previous fence when the fence was queued behind it, and the scoreboard checks every response.
       A probe on each sweep engine counts the sweep installs that meet a full filter, which the
       slice turns into a flush. The test fails if any slice has none, or if an entry is installed
       into a full filter.
     - default, c1s1, c2s2
   * - ``top_merge``
     - Misses of one core's two sides that meet on one page, with faulting primaries.
     - default, c1s1
   * - ``top_sum_mxr``
     - SUM and MXR changes apply to entries already cached, without a fence.
     - default, c1s1
   * - ``top_mxr_implicit``
     - A V=1 load whose VS-stage table pages are execute-only at the G stage takes a guest page
       fault on the root PTE read under every pair of sstatus.MXR and vsstatus.MXR, also when the
       G-stage translation of the table page was first cached in the nested TLB by a fetch or an
       explicit load. An explicit load of an execute-only G-stage page translates only with
       sstatus.MXR set. Each answer is checked against the specification's fault and the model.
     - default, c1s1
   * - ``top_ctx_switch``
     - Context switches with requests in flight.
     - default, c1s1
   * - ``top_apb``
     - ``DOMAIN`` writes with byte strobes, read-only and unmapped addresses, and the lookup, hit
       and walk counters.
     - every configuration except c2s2
   * - ``top_reset``
     - A reset in mid-traffic, then a request in the first cycle after reset.
     - default, c1s1
   * - ``top_reset_first_cycle``
     - Six resets in random traffic with fences and PTE edits, each asserted while an AtomicCompare,
       a fence or PTE reads are outstanding, with random transfers on every input from the second
       reset cycle on. The memory model is reset with the block, as the interface specification
       expects, so it answers no transaction from before a reset. In every reset cycle each ready
       and valid output must be low, and in the first cycle after it every channel must be ready. In
       that cycle each core presents a context update and a request on each side, which must get the
       Bare answer at hit latency counted from presentation, and fences and an APB transfer start
       there. Because the context is Bare after reset, each core presents its translated requests
       (V=0 on both sides, then V=1) in the next two cycles. Each core translated these pages just
       before the reset, and they are mapped again under the same ASID and VMID while reset is held,
       so each request must read its new leaf PTE and return the new page. Every done pulse must
       follow one drain acknowledge of every core per fence. From each reset on, a core's k-th drain
       request must come after the k-th fence accepted since that reset, so no core gets more drain
       requests than fences accepted since reset. ``DOMAIN``, ``CTRL`` and ``VERSION`` must read
       their reset values. The fence counter must read exactly the fences accepted since reset
       whose count events the read can see, one event per cycle from the cycle after acceptance
       and visible from the read whose setup phase is two cycles after the event.
     - default, c1s1, no_hyp
   * - ``top_drain_ack_unrequested``
     - Ten cycles after reset, with no fence ever presented, core 0 raises its drain acknowledge for
       one cycle while the loads of every core walk. Core 0 then presents an SFENCE.VMA of all
       addresses and ASIDs while every core loads the remapped pages, and core 0 answers its drain
       request 40 cycles after it, later than every other core. Each core must get exactly one drain
       request, the done pulse must come no earlier than every core's answer, a load during the fence
       must return the old or the new page, and every core must see the new mapping after done.
     - default, c1s1
   * - ``top_apb_held_reset``
     - Reads of ``ID`` and of an unmapped address and writes to ``ID`` and ``DOMAIN`` are each held
       through a reset of three cycles, once with the setup phase in the cycle before the reset and
       once in its first cycle. Each must wait in its access phase through the reset and complete in
       the first cycle after it with ``s_apb_pslverr`` low. A read must return zero, and the write to
       ``DOMAIN`` must take effect while the other ``DOMAIN`` registers keep their reset values.
     - default, c1s1, no_hyp
   * - ``top_fences``
     - SFENCE.VMA by address, by ranges of 12 and 40 pages, by ASID and for all, and with two-stage
       translation HFENCE.VVMA and HFENCE.GVMA by address, by ASID or VMID and for all. Each
       fence follows a remap, and every core must then see the new mapping.
     - default, c1s1
   * - ``top_fence_splinter``
     - A 2 MiB guest page on 4 KiB G-stage pages is read in two 4 KiB parts per slice from every
       core's D side, remapped and fenced by an HFENCE.VVMA of the superpage base, once for one
       ASID and once for all ASIDs. After done every part is read from the I side, which never held
       it and so reads the L2, then from the D side, and some untouched parts are read too. Every
       answer must be the new mapping.
     - default, c1s1
   * - ``top_asid_reuse_inflight``
     - satp changes its root under the same ASID while a miss is in flight, followed by an
       SFENCE.VMA of the ASID.
     - default, c1s1
   * - ``top_asid_domains``
     - Two cores use one ASID for two roots in their default ASID domains.
     - default
   * - ``top_vsatp_bare_to_paged``
     - vsatp changes from Bare to Sv48 with ASID 0, and the G-stage-only entry must not be used.
     - default, c1s1
   * - ``top_vsatp_bare_to_paged_sv57x4``
     - The same with Sv57 over Sv57x4 (``+stage_modes=sv57``).
     - default, c1s1
   * - ``top_fence_waits_ad_update``
     - An AtomicCompare is delayed 200 cycles while an HFENCE.GVMA runs, and done must follow it.
     - default, c1s1
   * - ``top_fence_meets_done``
     - Memory answers in 40 cycles and takes a read's data at its address. Core 0 walks a page, the
       second agent remaps its leaf after the read, and a fence that covers the page is accepted at
       every offset from 8 cycles before to 8 after the one that puts its step in the cycle the
       walk's completion is offered to the slice. The fence is a single-page, a 5-page and an
       ASID-wide SFENCE.VMA in turn, and with four cores or more all three at once from three cores.
       The three fences of such a burst must be accepted in one cycle. A probe of each slice's
       pipeline ports logs the offered completions and the fence steps. A completion that was
       offered and not taken during a step must be taken marked and without fill, and its request
       must be answered with the new page by a walk that reads the leaf after the fence. No
       completion may be taken in a step cycle, no answer after done may be the old page, and both
       sides of core 0 and the issuing core must see the new page after done. Each fence form must
       meet a waiting completion at one offset at least. No cover point counts this yet. A walker
       cover point on a completion offered with ready low in a mark cycle would fit.
     - default, c1s1
   * - ``top_fence_ad_uncovered``
     - Reads take 20 cycles, and an AtomicCompare executes 40 cycles after its data, with its B
       response 150 cycles after that. A load walks page P+1 of a 16-page block to a leaf with A
       clear, and while its AtomicCompare is in flight P is remapped and fenced by a single-page
       SFENCE.VMA. Done must come before the compare's R beat and B response and within 32 cycles
       plus drain, the load must get its mapping, and every core must get P's new mapping after
       done.
     - default, c2s2
   * - ``top_fence_ad_covered_4k``
     - The same timing. Once the compare has set A, the walk's own 4 KiB page is remapped and
       fenced. Done must follow the compare's R beat and B response, and come no later than 32
       cycles plus drain after acceptance or 8 cycles after that response, whichever is later. A
       response after done, and both sides of every core after done, must get the new mapping.
     - default, c2s2
   * - ``top_fence_ad_covered_super``
     - As ``top_fence_ad_covered_4k`` with a 2 MiB leaf, fenced at a 4 KiB page of it in another
       16-page block and, where there are two slices or more, another slice.
     - default, c2s2
   * - ``top_gvma_ntlb_ad``
     - VMID 9 with ADUE set. A load warms the nested TLB with G1, the guest page that holds a VS leaf
       table. A store then walks to a VS leaf in G1 with D clear, and must take G1 from the nested
       TLB (no read of G1's G-stage leaf). While its AtomicCompare is held as above, G-stage W of G1
       is cleared and G1 fenced by a single-page HFENCE.GVMA. Done must follow the compare's R beat
       and B response. After done a store from every core to another page whose VS leaf in G1 has D
       clear must take a guest page fault with that PTE's guest-physical address, and no
       AtomicCompare of that leaf may be sent.
     - default, c2s2
   * - ``top_gvma_2m_other_page``
     - A 2 MiB G-stage leaf holds a walk's VS leaf table G1, and two host blocks hold copies of the
       table that name different data pages. A neighbour warms the walk caches and the nested TLB.
       The walk must then take G1 from the nested TLB, and its VS leaf read takes 100 cycles. 1, 30
       and 70 cycles after that read's address, the 2 MiB leaf is moved to the other host block and
       another 4 KiB page of it is fenced by HFENCE.GVMA. A response after done must be the new
       mapping, and both sides of every core must get it after done.
     - default, c2s2
   * - ``top_fence_ad_mark_before_compare``
     - Reads take 40 cycles, and compares execute 10 cycles after their data. A calibration walk
       gives the cycles from a leaf read's address to its R beat and from that beat to the
       AtomicCompare. Each later walk loads a new page with A clear, and a single-page SFENCE.VMA of
       it is accepted at every offset from 12 cycles before the leaf's R beat to 3 cycles after the
       calibrated compare, checked against the AXI log and retried with the timing corrected. Every
       compare of the walk that read the leaf before the fence must be sent before the fence's
       drain request and answered before done, and the load must be answered by a walk that reads
       the leaf after the fence. At some offset the fence must stop the compare that a fence one
       cycle later lets out, which places the mark between the leaf's data and the compare. The
       sweep runs on a 4 KiB leaf and again on a 2 MiB leaf fenced at another 4 KiB page of it in
       another 16-page block.
     - default, c2s2
   * - ``top_fence_ad_mark_in_retry``
     - As ``top_fence_ad_mark_before_compare``, but the PTE agent changes the leaf's page as the
       first AtomicCompare is accepted, so it loses and the walk retries with the new PTE. The sweep
       is timed from the first compare's R beat. Done must follow the first compare and any retry
       of the fenced walk, the load must get the new page, and at some offset the fence must stop
       the retry that a fence one cycle later lets out, with done within 32 cycles plus drain.
     - default, c2s2
   * - ``top_fence_step_superpage_fill_race``
     - Memory answers in 40 cycles and takes a read's data at its address. Core 0 walks a 2 MiB
       page from a page that hashes to slice A, the second agent remaps the superpage after the
       leaf read, and a single-page SFENCE.VMA of another page of it, which hashes to slice B, is
       accepted so that its step in slice A falls at every offset from 15 cycles before to 15 after
       the cycle in which the walk's completion is first offered there. The same sweep runs on a
       1 GiB page. A probe of each slice logs the fence steps and the offered completions. No
       completion may be taken in a step cycle, and one taken after the step in its slice must be
       marked and fill nothing. The sweep must meet a completion that fills the old superpage
       ahead of the step and one offered in the step cycle. After done, pages of the superpage in
       slice A, slice B and, at four slices, a third slice must give the new page on both sides of
       every core, which share one ASID domain, and the walk's own answer may be the old page only
       before done.
     - default, c2s2
   * - ``top_fence_step_hits_in_burst``
     - Every port misses its L1 once per 20 cycles on 64 pages that the other side of its core has
       put in the L2, all in slices other than slice 0. In turn, every core presents a single-page
       SFENCE.VMA in the same cycle, of pages that hash to slice 0 or of pages spread over the
       slices, 96 / ``NUM_CORES`` times for each kind (12 at eight cores). The fences of a burst
       must be accepted in one cycle. The L2 hits presented from a burst's acceptance to its last
       done pulse must be answered within 14 cycles from presentation at the 99th percentile, for
       each kind of burst. The test prints
       both figures, the figure of the hits presented up to the last step, how many requests each
       slice took in fence step cycles, and for every hit above 14 cycles its cycles before its
       slice took it, in the slice and after its answer left the slice.
     - default, c2s2
   * - ``top_fence_step_same_cycle_lookup``
     - Core 0 puts a 2 MiB page in slice A, and the page is remapped. A single-page SFENCE.VMA of
       another page of it that hashes to slice B is accepted, and an I-side lookup of the
       superpage from another core, which hits the L2, is presented so that it is offered to
       slice A at every offset from 8 cycles before to 8 after the fence's step there. The lookup
       may return the old page only if it is answered before done, and requests presented after
       done must get the new page on both sides of every core. The test prints how many lookups
       slice A took in the step cycle.
     - default, c2s2
   * - ``top_fence_step_hvvma_splinter``
     - A 2 MiB guest page on 4 KiB G-stage pages is put in the L2 in parts of every slice from the
       D sides, its VS leaf is moved to another guest-physical block, and an HFENCE.VVMA of one
       page is presented while the I side of every core reads its own parts, one every 3 cycles.
       Requests of the load must be offered to every slice within two cycles of its step, and the
       slice of the fenced page must take none in its own step cycle. No answer from done on may be
       old, and after done every part, the fenced page and two untouched pages must give the new
       page. The test runs once for each slice as the fenced page's slice.
     - default, c2s2
   * - ``top_fence_step_miss_same_cycle``
     - As ``top_fence_step_same_cycle_lookup`` with memory answering in 40 cycles and the
       superpage not in the L2, so the lookup misses when it is offered to slice A between 6
       cycles before and 6 after the step. The remap comes before the lookup in one sweep. In a
       second sweep core 0 first walks the lookup's page and the remap follows that walk's leaf
       read, so the lookup meets a walk of the old leaf. Each answer may be the old page only
       before done, and requests after done must get the new page on every core.
     - default, c2s2
   * - ``top_probe_hit_behind_walks``
     - Every core is given ASID domain 0. Four loads on the D side of core 0 miss to pages that no
       TLB holds while memory answers each read in 300 cycles (``+probe_latency``). Once the slices
       have had time to look the misses up (8 cycles plus two for each miss a slice takes), a fifth
       load follows to a page that core 1 has just walked into the L2 (the I side of core 0 at one
       core). The fifth load must be answered from the L2, with no read of its leaf PTE, within 14
       cycles of its presentation, and the four misses must be outstanding when it is accepted and
       must each be walked. The figure is reported as ``probe_hit_behind_walks_fifth_latency_max``.
     - default, c1s1, no_hyp
   * - ``top_probe_miss_then_walk``
     - As ``top_probe_hit_behind_walks``, but no TLB holds the fifth page, and 40 loads of a page in
       the side's own L1 are queued behind it. The fifth load must be answered after a read of its
       leaf PTE that begins only once one of the four misses has been answered, and no sooner than
       one read takes. A watch of the side's ready counts the cycles in which the side has five
       misses outstanding. Ready must be low in each of them, and low in other cycles no more often
       than the side answers a miss. Every queued load must be an L1 hit answered in the cycle after
       its acceptance, and some must be accepted while the fifth load walks.
     - default, c1s1
   * - ``top_probe_fenced``
     - Reads take 100 cycles. Behind four walks, the fifth load goes to a page the L2 holds, which
       the second agent remaps one cycle before core 1 (core 0 at one core) presents a single-page
       SFENCE.VMA of it. The fence is presented at each offset from 10 cycles before the fifth load
       to 10 after (``+probe_span``), one run per offset. An answer from the done pulse on must be
       the new page, and an earlier one the old or the new page. A load from core 0 right after
       done, while the walks still hold its slots, must get the new page, and so must both sides of
       core 0, the warming port and the issuing core once the walks end. A second sweep times the
       walks first and then presents the fifth load so that an L2 hit would return from 4 cycles
       before to 4 cycles after the first walk answer, in steps of two, with the fence at -2, 0, 2
       and 4 cycles from the fifth load, so that its answer reaches the L1 together with the walks'
       answers. The same checks apply. The scoreboard runs with ``+sb_window=fence``.
     - default, c1s1
   * - ``top_probe_ctx_switch``
     - Reads take 100 cycles. A context update gives core 0 a satp with a new ASID and new tables,
       which map the fifth page elsewhere, from 0 to 10 cycles after the fifth load, one run per
       gap. The fifth load must get the translation of the context it was accepted with. A load and
       a fetch of its address in the new context must get the page of the new tables, and a load
       after the switch back the old page.
     - default, c1s1
   * - ``top_probe_reset``
     - Reset is held for three cycles from each offset of 0 to 16 cycles after the fifth load's
       presentation, one run per offset. A load and a fetch presented in the first cycle after reset
       must be accepted in that cycle and get the Bare answer in the next. Once the domains and the
       context are set again, the five pages must translate from core 0 and the warmed page from the
       warming port. Tag allocation resumes after reset where it stood, so a response with the tag
       of a request outstanding at reset is recognized, and none may come. At least one reset must
       meet the fifth load outstanding.
     - default, c1s1, no_hyp
   * - ``top_probe_two_stage``
     - ``top_probe_hit_behind_walks`` at V=1, with Sv48 over Sv48x4 and then Sv57 over Sv57x4, and
       reads of 200 cycles. Each page has a guest-physical page of its own.
     - default, c1s1
   * - ``top_probe_all_ports``
     - Every port at once, each with four walks spread over the slices and a fifth load or fetch
       warmed by the same side of the next core (the other side at one core). The fifth pages are
       spread evenly over the slices. The fifth requests of all ports are presented in one cycle,
       and each must be answered from the L2 within 14 cycles of presentation.
     - default, c1s1
   * - ``top_probe_ready_slot_free``
     - Reads take 100 cycles. The walks are timed first, and then the fifth load, an L1 hit and a
       load of a page the L2 holds are presented one after another, with the fifth load from 0 to 14
       cycles ahead of the first walk answer, one run per lead. The ready watch of
       ``top_probe_miss_then_walk`` applies to every run. Where a miss slot is answered at least
       four cycles before the fifth load, the side has four misses outstanding, not five, so ready
       may be low only in the cycles in which it answers a miss. The hit must be accepted within
       one cycle plus the miss answers that fall between the slot's answer and its acceptance, and
       the load behind it likewise after the hit. That case must arise at one lead at least.
     - default, c1s1

The five ``top_fence_step_`` tests need a slice that the fenced page does not hash to, so they run
at two slices and more. At one slice no side step exists.

Corner cases
------------

Each corner case of the requirements has a directed top-level test. Every response is also checked by
the scoreboard, and the tests that expect a result compare it with the reference model as well. Each
runs at the ``default`` and ``c1s1`` configurations.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Corner case
     - What the test does and checks
     - Test
   * - A fence lands between a walk's last PTE read and its fill.
     - The page is remapped and fenced at every cycle offset from the request's acceptance to past
       the return of its leaf read. A request after the done pulse must see the new mapping.
     - ``top_fence_race``
   * - A G-stage fault on a VS-stage non-leaf read.
     - For Sv48 over Sv48x4 and Sv39 over Sv39x4, at every VS-stage level, and for a fetch, a load
       and a store, the G-stage leaf of the guest page that holds the PTE is made invalid, or loses U,
       or loses R. The response must be a guest page fault with the PTE's guest-physical address and
       the implicit flag, and a second access must fault again.
     - ``top_corner_gfault``, ``top_faults`` (leaf table only)
   * - A misaligned superpage.
     - Every superpage level of Sv48 and Sv39 at V=0 and at the VS stage gives a page fault. Every
       superpage level of Sv48x4 and Sv39x4 gives a guest page fault, with the full guest-physical
       address under the final address (nested and with vsatp Bare) and with the PTE's address and
       the implicit flag under the VS root table. Each level is tried with the lowest and the highest
       misaligned PPN bit, for a load, a fetch and a store.
     - ``top_corner_misaligned``, ``top_faults`` (2 MiB and 1 GiB at V=0)
   * - An A/D compare that loses to the other agent.
     - The PTE agent replaces the PTE as the walker's AtomicCompare is accepted. The AXI log must show
       a second AtomicCompare whose compare value is the PTE the first one returned, when the new PTE
       still needs the update, and no second one when the agent set the bit itself or removed the
       permission. The final PTE, the retry counter and the response are checked, the response
       against the reference model on memory at the response. Single-stage and VS-stage leaves are
       tested for A and for D, and a G-stage D update of the guest page that holds a VS-stage PTE
       loses and is retried before the VS-stage update.
     - ``top_corner_ad_race``, ``top_ad``
   * - A context switch with requests in flight.
     - With misses in flight on the I and D sides, satp, vsatp and then hgatp change. One request of
       each side is accepted in the update's cycle, and more follow to the same pages. Requests
       accepted up to the update's cycle must return the old context's translation, later ones the
       new context's. Both contexts are then translated again from the TLBs.
     - ``top_corner_ctx_inflight``, ``top_ctx_switch``, ``top_asid_reuse_inflight``

``top_fence_leaf_race`` is a second test of the first corner case. Memory answers in a fixed 20
cycles. A neighbouring page is walked first to warm the walk caches, so at one slice each walk ends
in one leaf read, while at four slices the neighbour can hash to another slice and the walk reads
every level. The memory model's log gives the cycle of the last read's R beat (the G-stage leaf of
the data's guest-physical address in the guest variants, of the old or the new address after a VS
leaf remap). The leaf is remapped and the fence accepted at every offset from 24 cycles before that
beat to 24 cycles after it, checked against the log, and a fence that lands off its offset is
retried with the timing corrected. The test runs for SFENCE.VMA by address and by ASID, for
HFENCE.VVMA by address after a VS leaf remap and for HFENCE.GVMA by address after a G-stage leaf
remap, each on new tables under its own ASID and VMID. The request in flight must get exactly one
response with either mapping, and requests on both sides of the requesting core and on the issuing
core after done must get the new one.

Sv57 and Sv57x4
---------------

These tests cover the five-level modes. Each compares the results it expects from its own page
tables with the reference model, and the scoreboard checks every response. A test counts page-table
reads from the AXI log of every slice, so "without a read" means that no AR was issued while the
request was open.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Test
     - What it does and checks
     - Configurations
   * - ``top_sv57_walk``
     - Sv57 at V=0 with a leaf at every level, 256 TiB included, at the top of both halves of the
       57-bit space and at a negative address. The first 4 KiB walk must make five reads and the
       256 TiB walk one. Each page must then hit the D-side L1 in the next cycle without a read, and
       the L2 within 8 cycles without a read from the I side and from core 1 in the same ASID
       domain. A fence cannot clean an L1 alone, so these two paths stand in for an L2 hit after an
       L1 invalidate.
     - default, c1s1, c2s2, no_hyp
   * - ``top_sv57x4_full_walk``
     - An Sv57 walk of five reads and, with two-stage translation, an Sv57 over Sv57x4 walk whose
       five VS tables and page each lie in their own 256 TiB of guest memory, so that it makes all
       35 reads. Memory answers in 20 cycles. The largest gap from a read's R beat to the next AR of
       the same walk must be at most 4 cycles, and the test prints it with the mean.
     - default, c1s1, no_hyp
   * - ``top_sv57x4_gfault_levels``
     - A G-stage fault (invalid G leaf, G leaf without U, G leaf without R) on the guest page of each
       of the five VS-stage PTE reads of an Sv57 over Sv57x4 walk, with the VS tables above bit 50
       of guest memory, for every access type. Each must give a guest page fault with that PTE's
       guest-physical address and the implicit flag, again when repeated.
     - default, c1s1
   * - ``top_gpa_above_range``
     - V=1 with vsatp Bare and a VA with bits above the range of Sv39x4, Sv48x4 and Sv57x4 (bit 59
       and bit 63 included), whose in-range bits are mapped: a guest page fault with the whole VA,
       implicit clear, in the next cycle without a read. At Sv48x4 a VS leaf and a VS non-leaf PTE
       that point above bit 50, with the truncated address mapped: a guest page fault with the whole
       address. At Sv57x4 no PTE can point above the range, because a 44-bit PPN reaches 56 bits, so
       the test uses the highest reachable addresses, mapped and unmapped.
     - default, c1s1, no_hyp
   * - ``top_sv57x4_bare_key``
     - One VMID holds a G-stage-only entry and a VS-stage entry with ASID 0 for the same page
       number, one low and one above bit 48, filled in both orders. Neither may serve the other from
       the L1 or the L2, on either side or from core 1 of the same ASID domain.
     - default, c1s1, c2s2
   * - ``top_sv57_misaligned_256t``
     - 256 TiB leaves with PPN bit 0 or bit 35 set at V=0, at the VS stage (page fault) and at the G
       stage (guest page fault with the guest-physical address, also with vsatp Bare), beside aligned
       ones that must translate with size 256 TiB, or the smaller size of the two stages.
     - default, c1s1, no_hyp
   * - ``top_sv57_noncanonical``
     - Sv57 addresses whose bit 56 differs from one of bits 63:57, at V=0 and V=1: a page fault in
       the next cycle without a read, while canonical addresses above the Sv48 range walk. With
       vsatp Bare and Sv57x4 a guest-physical address with bit 58 set walks and one with bit 59 or
       bit 63 set gets a guest page fault with the whole VA in the next cycle without a read.
     - default, c1s1, no_hyp
   * - ``top_sv57_ctx_switch``
     - Context switches from Sv48 to Sv57 and back, and from Sv48 over Sv48x4 to Sv57 over Sv57x4
       and back, with three misses in flight on each side, a request on each side in the update's
       cycle and more after it. Each must complete under the context it was accepted with.
     - default, c1s1, c2s2
   * - ``top_sv57_fences``
     - Single-page and range SFENCE.VMAs inside a 256 TiB page, at its last 4 KiB page, across its
       end, at the top page of the 57-bit space, over the two top pages and over the top page and
       page 0, which the range reaches by wrapping, each at three offsets into a walk of a covered
       page that is in flight (from core 1 where there is one) beside an unrelated walk. The covered
       leaves are remapped before the fence. After done every covered
       page must return its new mapping on both sides, the unrelated walk its own page, and the
       pages the interface specification keeps (section What a fence of a few pages removes) must
       still hit the L1 in the next cycle without a read. With two-stage translation a VS 256 TiB
       leaf is remapped and fenced by an HFENCE.VVMA of another page inside it, and the top page of
       the 59-bit guest-physical space by a single-page HFENCE.GVMA, and both sides must see the new
       mapping after done.
     - default, c1s1, c2s2, no_hyp
   * - ``top_sv57_walk_cache``
     - A second Sv57 walk under the same level-4 prefix as the first, and walks sharing levels 4 and
       3 and levels 4 to 2, must read fewer PTEs than the first walk's five. The same for the
       guest-physical prefix of a G-stage-only Sv57x4 walk and for a nested walk.
     - default, c1s1, no_hyp

Protocol model counterexamples
------------------------------

The tests below retell the counterexamples of the protocol models as directed top-level tests, from
the stimulus given in the protocol models document (section Findings). The first five need two
cores and two slices, so they run at the ``default`` configuration only, except the sweep race,
which also runs at ``c1s1``. The five tests of the fence precision findings run at ``default`` and
``c1s1``. At one core, core 0 both misses and fences, and at one slice the fenced page of a
superpage shares the walk's slice. The three tests of the fence head register findings also run at
``default`` and ``c1s1``. Two more findings of the fence precision rules are covered by the
fence precision tests below.
The G-stage page recorded when its leaf is consumed is retold by ``top_fence_gvma_leaf_inflight``,
and the nested TLB cleared at 4 KiB by ``top_fence_gvma_superpage``.
``make rule-faults`` applies each one-line fault of ``dv/mutants/rule_faults.tsv``, which removes one
fence precision rule, to a copy of the RTL and passes only when the test named in its row fails.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Finding
     - What the test does and checks
     - Test
   * - Abandoned walk answers its core.
     - A leaf with A clear is read with 50 cycles of latency. Core 0 fences the page 0 to 60 cycles
       after core 1's walk has issued the leaf read, while two other cores issue ASID-wide fences.
       Core 1 must get exactly one response, the valid translation, and memory must hold A (and D
       for a store) before it.
     - ``top_model_abandoned``
   * - Request held in the slice refills a recycled ASID.
     - Six cores fill every MSHR of one slice with 200-cycle walks. Core 0 misses on page P under
       ASID 5 and leaves the address space, and core 1, in the same ASID domain, recycles ASID 5 with
       new tables and fences it. Core 1's load of P must return the new tables' page. Once the held
       request is answered, from its own tables, fetches and loads of P from both cores must still
       return the new page.
     - ``top_model_held_refill``
   * - Walk context released before the A/D write completes.
     - The AtomicCompare's read data returns at once and its write response 100 cycles later. As soon
       as core 1's store or load is answered, core 0 fences the page. The done pulse must come after
       the write response, for single-stage and VS-stage leaves.
     - ``top_model_released_ctx``
   * - Sweep read compared with the filter too early.
     - A probe bound to each sweep engine logs its reads. While an ASID-wide sweep for ASID 1 runs, the
       page of ASID 2 in set X is moved and ASID 2 is fenced at each of 16 cycle offsets after the
       sweep read of set X-4. After each done pulse a fetch and a load of the page must return the
       new mapping.
     - ``top_model_sweep_race``
   * - Fill without bypass holds a translation twice.
     - Two misses to one fresh 2 MiB page complete together, and later lookups must each hit one
       entry.
     - ``top_merge``
   * - Slot marked without limit.
     - An ASID-wide fence of the miss's address space arrives every 375 cycles for as long as one
       miss on 150-cycle memory is outstanding, so every walk of it is longer than the gap between
       fences. A second miss then gets the same fences back to back, each presented as soon as the
       previous one is done, so that many fences land on each walk. Each miss must be answered
       within twice the time of a four-read walk for each restart the guard allows (eight plus one
       per core). The memory model's log gives each walk of the miss by the read of its root PTE,
       and the test checks that the miss was restarted at most eight times plus once per core, that
       the guard is seen at the fence port once it was restarted eight times, and that the guard is
       not seen before its seventh walk began, because the guard counts restarts and not fences. A
       fence can mark a walk between its allocation and its root read, which restarts it without a
       read in the log, so the eighth restart can come before the eighth root read. The
       guard is seen at the port when a core presents a fence while none of its own is in the block
       and ``s_fence_ready`` stays low. ``top_model_starve`` keeps one SFENCE.VMA of another page of
       the miss's ASID queued on every other core, each presented once the previous one is done, for
       as long as the miss on 150-cycle memory is outstanding, and checks the restart bound in the same
       way and that the guard is not seen before the eighth walk began.
     - ``top_starve_guard``, ``top_model_starve``
   * - Fence not recorded while a stage-1 read is outstanding.
     - A 4 KiB leaf with A and D clear is read with 100 cycles of latency, and each AtomicCompare's
       write response comes 100 cycles after its read data. Core 0 fences the page 1, 40 and 80
       cycles after the address of core 1's leaf read. Every AtomicCompare of the leaf that follows
       a leaf read from before the fence must answer before done. If there is none, core 1 must be
       answered after a leaf read that began after the fence. Memory must hold A before the answer.
     - ``top_model_no_outstanding_mark``
   * - Fences judged only while a miss has no walk.
     - With 200 cycles of memory latency, core 0 misses on page P under ASID 40 and leaves the
       address space while the leaf read of its walk is outstanding. Core 1, in the same ASID
       domain, fences all addresses of ASID 40. The held miss must be answered from its own tables
       by a walk that reads the leaf after the fence. Core 1 and then core 0 switch to new tables
       under ASID 40, and a load and a fetch of P from each must return the new page, core 1's load
       by a walk of the new tables.
     - ``top_model_held_only_judged``
   * - Superpage leaf compared at 4 KiB.
     - A load and a store each walk to a 2 MiB leaf with A and D clear. The AtomicCompare's read
       data comes after 50 cycles and its write response 100 cycles after that. Once the compare is
       issued, core 0 fences a 4 KiB page of the superpage outside the walk's 16-page block, in
       another slice where there is one. Done must come after the write response, a leaf read after
       the fence must come before core 1's answer, and memory must hold A (and D) before it. Both
       pages must then return the superpage.
     - ``top_model_leaf_size_4k``
   * - Held miss judged by the newest fence only.
     - The held miss of ``top_model_held_only_judged`` is kept from a walker, and after the fence
       of all addresses every core issues SFENCE.VMA of single pages of ASID 99, 40 in all, eight
       more than the fence history holds. The miss waits once in its ingress entry while six cores
       keep every MSHR of the slice busy with 200-cycle walks, and once in an MSHR while four
       600-cycle walks from core 0's I side hold every walker. Its first PTE read must come after
       the last of those fences is done, and the checks of ``top_model_held_only_judged`` follow.
       At ``c1s1`` only the second case runs, since one core cannot fill the MSHRs of a slice.
     - ``top_model_history_forgets``
   * - G-stage translation of unknown size compared at 4 KiB.
     - A guest's VS leaf table lies at guest-physical 0x8000_0000 in a 2 MiB G-stage leaf, and
       memory answers in 100 cycles, taking a read's data when it accepts the address. Core 0 moves
       the table to a second host block, where it names another data page, and fences
       guest-physical 0x8010_0000 by HFENCE.GVMA 1 and 60 cycles after the address of core 1's
       G-stage leaf read. A walk after the fence must read the G-stage leaf again before core 1 is
       answered, core 1's answer must be the new translation if it comes after done, and a load
       from core 0 and a fetch from core 1 afterwards must return the new page.
     - ``top_model_gpa_size_4k``
   * - Walk marks one cycle after the fence step.
     - Memory answers in 20 cycles and takes a read's data at its address. A walk's leaf is remapped
       after its read and the page is fenced at every offset from 8 cycles before the R beat to 8
       after it. The walk completions, mark pulses and fence steps are seen at the ports of the
       slice's pipeline and fence queue. At least one offset must put the page's completion into
       stage 1 in the cycle after the step. Marks must come in the step cycle, a completion after
       the step must be marked and one before it must not, and no step may fall in a write cycle.
       After done the page must return the new mapping on every side, and walk again from a side
       that never held it unless a walk of the page that began after the fence could have refilled
       the L2.
     - ``top_model_marks_after_step``
   * - Single-page fence without the fill bypass.
     - The stimulus and checks of ``top_model_marks_after_step``, with at least one offset at which
       the page's completion, an unmarked fill of the old page, enters stage 1 one cycle before the
       step.
     - ``top_model_fence_without_bypass``
   * - Head register waits out two write cycles.
     - Under the load of ``top_perf_fence``, two ports walk two pages of one slice and a held page of
       that slice is remapped and fenced at every offset from 10 cycles before the second leaf read's
       R beat to 6 after it, twice, after four baseline fences. At least one fence must wait out two
       write cycles of fills taken in consecutive cycles. No wait may fall outside a write cycle and
       none may exceed two, the counted fences must spend two cycles more than the baseline in phase
       1 in the slice and at least two more in all, and every fence must be done within 32 cycles
       beyond the slowest drain. The held page must then walk again and return its new mapping.
     - ``top_model_one_write_cycle``

Fence precision
---------------

An address fence orders only the leaf PTEs of its range, and a fence that does not cover a miss must
not cost it a walk. Each of these directed top-level tests checks one rule of the interface
specification (section Fences) and runs at the ``default`` and ``c1s1`` configurations. Memory
answers in a fixed time, and where a test says so it takes a read's data when it accepts the
read's address, as a memory whose read passed a later store would, so a page remapped while its
PTE read is in flight is returned in its old form. Expected translations come from the reference
model, on memory as it stood at the request's acceptance or at the fence's acceptance, and the
memory model's log gives every PTE read with its address and cycles.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Rule
     - What the test does and checks
     - Test
   * - A single-page HFENCE.GVMA restarts a walk that has started the G-stage translation of a page
       in its range.
     - A guest page's G-stage leaf is read with 100 cycles of latency, taking its data when the
       address is accepted. The leaf is remapped and the page fenced 1, 50 and 90 cycles after that
       read's address, while it is in flight, and 6 cycles after its R beat. The page is the data
       page, whose leaf the walk reads last, or the page that holds the walk's VS leaf table, whose
       new host page holds a copy of the table that names another guest page. A response after
       done must be the new mapping, one before it either mapping, and later requests from the I
       side and from the issuing core must get the new one.
     - ``top_fence_gvma_leaf_inflight``
   * - An address HFENCE.GVMA compares its range at the size of the G-stage leaf.
     - A 2 MiB G-stage leaf holds a VS leaf table and data pages, and two host blocks hold copies of
       the table that name different data pages. After every core has read two pages through the
       block, it is moved to the other host block and fenced by an address in it that neither page
       uses, then moved back and fenced by another such address. Every core and side must then get
       the model's answer, which differs from the old one, no PTE read after done may address the old
       host block, and the VS leaf table must be read in the new one.
     - ``top_fence_gvma_superpage``
   * - An L1 miss slot or a walk is restarted only when the fence overlaps the page it returns.
     - A 2 MiB leaf is read with 100 cycles of latency, taking its data when the address is
       accepted, at V=0 under SFENCE.VMA and at V=1 (a VS-stage 2 MiB leaf over G-stage 2 MiB
       leaves) under HFENCE.VVMA. A calibration walk gives the cycle of the walk's last R beat, and
       the fence is accepted from 150 cycles before it to 8 after it. A fence of another 4 KiB page
       inside the 2 MiB page, after that page was remapped, must give the new mapping to a response
       after done, and when the walk's leaf read began before the remap, that response needs a
       second read of the leaf PTE. A fence of a page in the next 2 MiB
       page must leave the answer (one read of the leaf PTE), and a fetch of the page afterwards
       must hit the L2, within 8 cycles and with no PTE read.
     - ``top_fence_slot_superpage``
   * - A miss held in the slice across a fence is refused a fill only when that fence covers it.
     - With 60 cycles of memory latency, a walk spans a fence that does not cover it: an ASID-wide
       SFENCE.VMA of another ASID, an SFENCE.VMA of another page of its ASID at its leaf read, an
       HFENCE.VVMA of another page at its VS leaf read, an HFENCE.VVMA of another ASID and an
       HFENCE.GVMA of another VMID. Once every sweep has ended, the page is fetched from the I side
       and, on a build with two cores or more, loaded by core 1 in the same ASID domain. Both must
       hit the L2, within 8 cycles and with no PTE read.
     - ``top_fence_unrelated_fill``
   * - Address fences of other pages never restart a nested walk.
     - A cold Sv48 over Sv48x4 walk on 100-cycle memory runs while an HFENCE.VVMA of another page of
       its address space is presented 150 cycles after each previous one, at least five of them
       during the walk. It must read memory as often as the same walk of a twin guest with the
       same table layout and no fences, and read each of its four VS-stage PTEs once. No core with
       no fence in the block may see ``s_fence_ready`` low (the cycle after a done pulse excepted),
       and every fence must be accepted at most one cycle after it is presented.
     - ``top_fence_nested_no_restart``
   * - On a build without two-stage translation, HFENCE.VVMA and HFENCE.GVMA invalidate nothing.
     - This test runs at the ``no_hyp`` configuration only. Core 0 loads 56 pages of one Sv48 address
       space from its D side. It then presents, one at a time, an HFENCE.VVMA of one of those pages,
       an HFENCE.VVMA of their ASID, an HFENCE.GVMA of four of them, six HFENCE.GVMA of one VMID
       from both cores at once, an HFENCE.GVMA of every VMID and an HFENCE.VVMA of every ASID. After
       each fence its I side fetches eight pages it has not fetched before. Every fetch must hit
       the L2 with the loaded translation, and the walk and PTE-read counters (2 and 3) must not
       move. A fetch of the same pages before any fence checks that the L2 serves them, and an
       SFENCE.VMA of a remapped page afterwards must give the new mapping.
     - ``top_hfence_no_hyp``

Exact invalidation
------------------

A single-page SFENCE.VMA or HFENCE.VVMA removes only the translations it covers, in the L1s at each
entry's page size and in the L2 among the four ways of its set, while an HFENCE.GVMA still removes
every V=1 translation of its VMID. These directed top-level tests check those rules of the interface
specification (section Fences). Each runs at the ``default`` and ``c1s1`` configurations. Every core
is given ASID domain 0, memory answers in 20 cycles, and the memory model's log gives every PTE read
with its address and cycles. A retention check needs an L2 hit (at most 8 cycles and no PTE read
while the request is open) or an L1 hit (the cycle after acceptance), and every answer is compared
with the reference model. The pages of one L2 set are derived from the slice select and set index
of the microarchitecture, and each test that relies on them first fills five such pages and checks
that at least one of them is walked again when all five are read back.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Rule
     - What the test does and checks
     - Test
   * - A single-page fence clears only the ways of its set that it covers.
     - Core 0 fills the four ways of one set of one slice with the fenced page, another page of its
       ASID, the fenced address under another ASID and a global page. The fenced page is remapped
       and fenced by an SFENCE.VMA of its ASID. The other three must then hit the L2 from core 0's I
       side and, with two cores or more, from core 1's D side, and the fenced page must be walked
       again and return its new mapping.
     - ``top_exact_set_ways``
   * - A fence never misses a fill that meets its set step, in the same set or in another set of
       the slice.
     - A walk's leaf is remapped and the page fenced by a single-page SFENCE.VMA accepted at every
       offset from 16 cycles before the leaf's R beat to 16 after it (``+exact_span=N``), checked
       against the log and retried with the timing corrected when missed. After done both sides of
       core 0 and the issuing core must see the new mapping. The same sweep is run with the walk
       filling another set of the same slice while a held page of that slice is remapped and
       fenced, so that the fence step can meet the fill's write cycle. After each done the held page
       must be walked again and return its new mapping.
     - ``top_exact_fill_offsets``
   * - A way whose parity check fails during a single-page fence is dropped, counted and walked
       again.
     - Four pages fill one set and one parity-covered bit of one way is flipped in the RAM model, as
       the slice unit test does, once for each way in a new set. The fenced page is remapped and
       fenced. ``PARITY_COUNT`` must have risen by one at done and ``PARITY_LOG`` must name the
       slice, set and way, unless the way held the fenced page. Every page must then return the
       model's answer, the fenced page and at most one other page must be walked again, the others
       must hit the L2, and the error must not be counted a second time. When the way held the
       fenced page, the error is counted once or not at all, and ``PARITY_LOG`` must hold an entry,
       naming that way, exactly when it was counted. Over the four rounds exactly three must drop
       another page. A first round corrupts every way of a set that holds one page and checks that a
       lookup walks the page again and counts one error, which shows that the injection reaches the
       array. Over the whole test ``PARITY_COUNT`` must rise by exactly what these checks saw, at
       most five.
     - ``top_exact_parity``
   * - A single-page fence removes from the L1s only the translations that contain its page, and a
       range of 2 to 16 pages keeps every page outside its two 16-page blocks.
     - Every core holds 16 pages of one aligned block on both sides, and a 2 MiB page of another
       ASID over them. One page and the 2 MiB page are remapped and the page is fenced for every
       ASID. The other 15 must still hit every L1, and the page and the 2 MiB page must return their
       new mappings. After a flush every core holds pages of four consecutive blocks, and a range of
       three pages across the boundary of the middle two is remapped and fenced. The pages of the
       outer two blocks must still hit every L1 and the three pages must return their new mappings.
     - ``top_exact_l1_block``
   * - A single-page HFENCE.GVMA removes every V=1 translation of its VMID.
     - A guest page at GVA 0x1000 on GPA 0x8000_0000, and a page at GVA 0x8000_0000 on another GPA,
       are held on both sides of every core. The hypervisor moves GPA 0x8000_0000 to a new host page
       and fences it by address. Every core and side must then get the new host page for GVA 0x1000.
     - ``top_exact_gvma_gpa``

Random regression
-----------------

The random test (``+test=random``) runs every core at once against a set of address spaces that are
larger than the L1 and the L2, while a second agent edits page tables, the APB port is written and
the block is reset in the middle of the traffic. After each reset every core issues again the
requests that the reset discarded, so each core still makes its full count. The scoreboard checks
every response against the reference model. A translation must equal a walk of the page tables whose PTE reads each see their
word as it stood at the end of their own cycle, with cycles that never decrease in walk order. Every
read lies in the translation's window, which ends with the response and starts at the end of the
latest reset or at the acceptance of the latest completed fence that covers the translation
(``+sb_window=fence``). A walk over entries that nothing edits while it runs is therefore a walk of
the tables at one cycle. A walk over edited entries can combine the older value of an entry it read
first with the newer value of one it read later, but never the newer value of the first with the
older value of the second. A fault must equal a walk whose reads all follow the request's acceptance.
The scoreboard's windows are narrower than those of the interface specification (section Walk
results), which starts the window of a walk's non-leaf PTEs only at a fence of all addresses, starts
the window of a stage's PTEs at V=1 only at a fence that orders that stage, and lets the entries
before a fault come from the walk caches. A result that uses a walk-cache entry whose PTE was edited
before the start of the scoreboard's window therefore fails the scoreboard, although the
specification allows it.
An address HFENCE.GVMA covers a V=1 translation when its range meets the guest-physical page of the
data or of any VS-stage table that the walk read, each taken at the size of the G-stage leaf that
mapped it. Every accepted request must get exactly one response, and a request in flight at a reset
must get none.

The scoreboard first tries walks at single cycles (the window's ends, the fence points in it and the
edits of the words read, at most 512), which match nearly every response. It then searches read
plans. A plan fixes the cycles of a walk's first reads, and each later read takes the cycle of the
read before it. A plan leads to plans that move one later read to a cycle where its word takes a new
value, or the first read to a fence point, so every ordered walk in the window is matched by a plan
that reads the same values. The search stops after 4,096 plans. A response that no plan matches
fails, and so does one whose search was stopped, with the count in its message. A translation also
needs the A/D updates of its walk, so a walk matches it only if each PTE that the walk updates holds
the bits that the update sets at some cycle between the read before the update and the response.
For a NAPOT PTE any PTE of its 64 KiB group may hold them, because Svnapot lets a translation come
from any of them.

The scoreboard checks every AtomicCompare that the block sends. It pairs each AW address of a slice
with the next two W beats, the compare value and the swap value, and accepts the AtomicCompare only
if a walk of a request that is still outstanding makes exactly that update. The walk's reads follow
the rule above in the request's window and end in the cycle before the AtomicCompare was sent. The
reference model makes an update where the interface specification (section Walk results) and Svadu
call for one. The leaf must be valid and well formed, pass its permission check and need A, or D
for a store or AMO, with the ADUE bit of its stage set. The compare value is the PTE as the walk read
it, and the swap value sets A, and D for a store or AMO. A VS-stage update is an implicit store at
the G stage, so the G-stage leaf of the PTE's page needs W and D, and with menvcfg.ADUE set the walk
sets that D bit first. Its G-stage translation is judged by G-stage reads after the VS-stage leaf
read, like the walk's other reads, or by the G-stage leaf that mapped the VS-stage leaf's table for
its read, as a nested-TLB hit gives it. An AtomicCompare that lost is retried by the walk that reads
the PTE again once the other agent has changed it, so the retry's compare value is the new PTE. Any
outstanding request may account for an AtomicCompare, so a walk that serves merged requests passes
as the walk of any of them, and a nofill or restarted walk as one more walk of its request. A
covering fence done before the AtomicCompare was sent moves the window of the walk as it moves a
response's, because a walk that the fence marks starts no update after it. A reset discards every
request, so an AtomicCompare after it needs a request accepted since. An AtomicCompare that no walk
makes fails, so the block's own writes enter the memory history only where the model predicts them.

The scoreboard also checks that a fence's done pulse follows the R beat and the B response of every
AtomicCompare of a walk that the fence covers (interface specification, section Fences). It follows
the transactions of every AXI ID and takes the start of the transaction before an AtomicCompare on
its ID as the point from which the compare's walk was in flight. Each walk context owns one ID and
has one transaction outstanding, so that transaction is the same walk's. A fence accepted at or after
that point reaches the slice while the walk is in flight, so when it covers the walk its done pulse
must come after both responses, and it must not be done before the compare is sent. Coverage is
judged by the reference model on the walk that makes the compare: its stage-1 or VS-stage leaf at the
leaf's size, with ASID and VMID as the fence type requires, and for HFENCE.GVMA every
guest-physical page whose G-stage translation the walk started or used, at its G-stage leaf's size.
For this rule a walk with vsatp Bare is covered by an HFENCE.VVMA of its VMID and ASID, although its
translation is not, and a walk with hgatp Bare by an HFENCE.GVMA of its VMID.
A fence accepted before that point is not judged, because the walk may have begun after the fence
reached the slice. Two cases cannot be placed and are counted in the final report instead: an
AtomicCompare with no transaction on its ID since its request was accepted, and an HFENCE.VVMA
against a G-stage update made before the walk has its VS-stage leaf. A compare also counts as
answered once its ID starts another transaction. The final report gives how many compares were
placed and how many covered compares answered before a done pulse of a fence accepted while they
were in flight, so a run shows how often the rule was exercised.

The scoreboard's own test (``unit_scoreboard_directed``) drives its ports with hand-built page tables
and edits, and takes its expected results from those tables. Besides the single-stage cases it
checks nested walks that read the VS-stage leaf before the G-stage leaf of their data page. An old
VS-stage leaf with a G-stage leaf that has since lost W must pass as a guest page fault, as must an
old VS-stage leaf with a newer G-stage leaf. A newer VS-stage leaf with a G-stage leaf older than an
edit made before it must fail, as must a PPN that no leaf held and a VS-stage leaf from before the
request. After the page that holds the VS-stage leaf table is moved to a copy, the old copy's
translation must pass until an HFENCE.GVMA of that page in the walk's VMID is done, and fail after it.

The test also sends AtomicCompares on the slice's AW and W channels and writes memory as the memory
model does for one that wins. An update of a PTE that the walk never reads, of a non-leaf PTE it
reads, one that sets D for a load, one for an access that the leaf does not permit, one whose compare
value the PTE never held, one from before a covering fence, a VS-stage update whose table's G-stage
leaf lacks W, and one sent after a reset that discarded its request must fail, as must a store's
translation answered without its D update. An update that sets A for a load, a store's update, a
lost compare and its retry on the returned PTE, and a G-stage D update of the VS-stage leaf's page
followed by the VS-stage update must pass.

Each core switches among the spaces below, and each seed draws new permissions, A, D, G and PBMT
bits, conflict sets and timing.

.. list-table::
   :header-rows: 1

   * - Space
     - Stages
     - Pages
   * - ``sv48``
     - Sv48, ASID 1
     - 2,048 4 KiB pages, 10 pages in each of two sets of every slice, eight 64 KiB NAPOT pages,
       forty 2 MiB, six 1 GiB and two 512 GiB pages, and two 4 KiB pages whose leaf read returns
       SLVERR or DECERR.
   * - ``sv39``
     - Sv39, ASID 2
     - The same at the same addresses with other physical pages, half the 4 KiB pages and no
       512 GiB page.
   * - ``sv48_global``
     - Sv48, ASID 3
     - A smaller copy of ``sv48`` with 24 global pages in the upper half of the address space.
   * - ``sv57``
     - Sv57, ASID 5
     - The pages of ``sv48`` with a quarter of its 4 KiB pages, two 256 TiB pages, and a DECERR on
       a non-leaf read at each of the four upper levels.
   * - ``sv48_over_sv48x4``
     - Sv48 over Sv48x4, ASID 1, VMID 5
     - 1,024 VS 4 KiB pages over G 4 KiB pages, conflict sets, VS 4 KiB pages over G 2 MiB, 1 GiB
       and 512 GiB pages, VS 2 MiB pages over G 4 KiB pages, VS 1 GiB pages over G 2 MiB pages,
       VS 64 KiB NAPOT pages over G 4 KiB pages, VS 4 KiB pages over G 64 KiB NAPOT pages, and
       AXI errors on a VS leaf read, on the G leaf read of the data and on the G read that
       translates the address of a VS table.
   * - ``sv39_over_sv39x4``
     - Sv39 over Sv39x4, ASID 2, VMID 6
     - The same with 512 wide pages and no 512 GiB page.
   * - ``gstage_only``
     - vsatp Bare, Sv48x4, VMID 7
     - 256 G 4 KiB pages, four 64 KiB NAPOT, eight 2 MiB and two 1 GiB pages.
   * - ``vs_only``
     - Sv39, hgatp Bare, ASID 4
     - 128 4 KiB and four 2 MiB pages in host memory.
   * - ``sv57_over_sv57x4``
     - Sv57 over Sv57x4, ASID 5, VMID 8
     - The pages of ``sv48_over_sv48x4`` with an eighth of its 4 KiB pages, VS 4 KiB pages over a G
       256 TiB page, a VS 256 TiB page over G 512 GiB pages, and an SLVERR on a G-stage non-leaf
       read at each of the four upper levels.
   * - ``gstage_only_sv57x4``
     - vsatp Bare, Sv57x4, VMID 9
     - The pages of ``gstage_only`` and one 256 TiB page.

A build without two-stage translation uses the four V=0 spaces only. Requests go 40% to the
4 KiB pages, 25% to the conflict sets, 27% to superpages and the rest to the error and global
pages, and 30% of them repeat the previous page so that the L1 also hits. Now and then a request
changes privilege, uses M mode, flips the V bit or flips a high address bit. The conflict sets hold
more pages than an L2 set has ways, in every slice, and the 4 KiB pages of all spaces exceed the
4,096 entries of the L2, so entries are evicted in every slice. The memory model reorders
responses, applies backpressure on every channel and takes 2 to ``latency_max`` cycles per read.

Besides the scoreboard, the test checks these points.

- The request and the fence presented in the first cycle after each mid-traffic reset are accepted
  in that cycle, while the other cores present their contexts in the same cycle.
- A ``DOMAIN`` register written during traffic reads back its new value, ``ID`` reads its constant
  and an unmapped address reports an error.
- A run of at least 4,000 requests sees 4 KiB, 64 KiB (with Svnapot), 2 MiB, 1 GiB and 512 GiB
  translations, access faults and, with two-stage translation, guest page faults and V=1
  translations.

Knobs
~~~~~

Each knob is a plusarg of the random test, which you set in its line of ``dv/tb/tests.txt`` or
``dv/tb/regress.txt`` (for example ``+fence_pct=8``).

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - What it covers
   * - ``requests``
     - 1500
     - Operations per core (requests, context switches and fences).
   * - ``fence_pct``
     - 2
     - Percentage of operations that are fences: single address, ranges up to and above 16 pages,
       ASID-wide, all ASIDs, VMID-wide, HFENCE.GVMA by guest-physical address, and all.
   * - ``wide_pages``
     - 2048
     - 4 KiB pages of ``sv48``, for L2 capacity. The other spaces scale from it.
   * - ``hot_ways``
     - 10
     - Pages in each conflict set, with two sets per slice and space.
   * - ``error_pages``
     - 2
     - Pages per space and error kind whose PTE read returns an AXI error.
   * - ``race_pct``
     - 50
     - Chance that the second agent rewrites a PTE when an AtomicCompare to it is accepted, so the
       compare loses. The agent also edits a random leaf in 3% of cycles.
   * - ``apb_period``
     - 150
     - Mean cycles between APB accesses (``DOMAIN``, ``CTRL``, ``PARITY_LOG``, counters, unmapped
       addresses). Zero turns them off.
   * - ``resets``
     - 1
     - Resets in mid-traffic.
   * - ``latency_max``
     - 30
     - Longest memory read latency in cycles.

CI seeds
~~~~~~~~

``make test`` runs the random lines of ``dv/tb/tests.txt``. At the default build (eight cores, four
slices) these are ten seeds with 600 operations per core (``top_random_1`` to ``top_random_10``), of
which one starts from random initial state, one has no fences, one has many fences (8%), one has
three resets and one has slow memory (up to 80 cycles), and ``top_random_nofence_xinit``, which
runs 1,500 operations per core without fences from random initial state. At ``c1s1`` and at every
build with a feature removed there are two seeds with the default 1,500 operations per core, the
second with 6% fences. ``make regress`` runs the list in ``dv/tb/regress.txt`` outside CI, which
is 50 seeds at the default build and ten at each other build, all with 1,500 operations per core.
The 600-operation seeds keep the conflict-set evictions in every slice, but only the seeds with
1,500 operations per core touch more 4 KiB pages than the L2 holds. Seeds that fail because of a
design fault are listed in ``dv/known_failing.txt``.

Instruction-set cross-check
---------------------------

``make isa`` checks the reference model against Spike on the same page-table images. The generator
``dv/isa/gen_isa_cases.sv`` builds 553 single-stage and two-stage cases with the reference model and
writes their images and the model's answers, which must equal the committed copies in
``dv/tests/cases/`` (``dv/isa/run.sh --update`` rewrites them). A bare-metal program built with
gcc-riscv64-unknown-elf runs every case on Spike (``--isa=rv64gch_svadu_svnapot_svpbmt``) and prints
its trap. Each case must match the model in its trap cause, the data it reached and the trap value,
and for a guest page fault in the whole guest-physical address shifted right by two (htval) and the
implicit flag. A stale case file, a Spike exit other than zero and a case without a result each fail
the run, which closes with ``isa: N passed, M failed``.

The cases cover Sv39, Sv48 and Sv57 at V=0 and each of them over its x4 G stage. For Sv57 and
Sv57x4 they walk to a leaf of every size (4 KiB, 64 KiB NAPOT, 2 MiB, 1 GiB, 512 GiB and 256 TiB) at
both stages, place a misaligned leaf at each superpage level of both stages, make a PTE invalid at
each level of both stages, and take a G-stage fault on each of the five VS-stage PTE reads. They
also cover the Sv57 canonical rule, the last entry of the 16 KiB Sv57x4 root, and guest-physical
addresses above the range of each G-stage mode, which Spike reports whole in htval. For Sv39x4,
Sv48x4 and Sv57x4, 21 cases each check MXR under every pair of sstatus.MXR and vsstatus.MXR: loads
and a store whose VS-stage table page is execute-only at the G stage, which must take a guest page
fault on the PTE read whatever MXR is, and explicit loads of pages that are execute-only at the G
stage, at the VS stage or at both. Each format
also gets random leaves and accesses from a fixed sequence, at every leaf level of each stage. The program
runs each access in S or U mode from stubs that the case's own tables map, except for a G-stage
fault on the VS-stage root read. Those stubs need the root page, so that access runs in M mode with
mstatus.MPRV set, translated under MPP and MPV.

Measurements
------------

These top-level tests measure the latency targets of the interface specification (section Latency,
and section Fences for the fence targets) in ``make test``. The project overview gives their figures (section Measured results). A
request's latency runs from the first cycle in which its core presents it to the cycle of its
response, so any cycles it waits for ready count. Each test also prints the latency from acceptance
and the number of requests that waited for acceptance, with the longest wait.

.. list-table::
   :header-rows: 1

   * - Test
     - What it measures
     - Configurations
   * - ``top_perf_l1``
     - L1 hit latency and the back-to-back hit rate on the I and D sides. The back-to-back figure
       runs from the first hit's presentation to the last hit's acceptance.
     - default, c1s1
   * - ``top_perf_hit_under_miss``
     - Hit latency while four slow misses hold every miss slot of the side.
     - default
   * - ``top_perf_l2``
     - The unloaded L2 hit. The D side fills the L2, and the I side then misses its L1 and hits the
       L2.
     - default, c1s1
   * - ``top_perf_l2_load``
     - The 99th percentile of L2 hits with every port missing once per 20 cycles, without fences.
     - default
   * - ``top_perf_walk``
     - Walker overhead, the cycles from a PTE's R beat to the next AR of the same walk, in a
       single-stage walk of four reads and a nested walk of 24 reads.
     - default, c1s1
   * - ``top_perf_fence``
     - Three rounds of single-address, ASID-wide and VMID-wide fences from every core at once, of
       pages and address spaces the load does not use, under the L2 load, against 32 and 300 cycles
       beyond drain.
     - default
   * - ``top_perf_fence_crossing``
     - Under the L2 load of ``top_perf_fence`` with memory at 50 to 70 cycles, 16 rounds
       (``+crossing_rounds=N``) in which two cores (one at two cores) each present a 2-page range
       across a 16-page block boundary and another core a single-page fence in the same cycle, all
       on remapped pages of the working set, with the roles rotating among the cores. Each figure is
       the done cycle minus the presentation cycle minus the slowest drain, so it includes the
       acceptance wait. The single-page fences are measured against 32 cycles and the ranges against
       300, and every fenced page must return its new mapping after done.
     - default, c2s2

The fence figures of the live runs below are taken under the load that the interface specification
states for the loaded L2-hit latency (section Latency). Half of the cores run ASID 1 on a working
set of 384 host pages, and the other half run a guest with ASID 2 and VMID 5 on 384 guest pages.
Every core is given ASID domain 0, so each working set is held once in the L2 and is larger than the
L1s of the cores that share it. Each working set is contiguous, which spreads it evenly over the
slices and sets. Every port sends one request per 20 cycles. In 95% of them it picks a working-set
page that it has not used in its last requests (twice its L1 entries), so the request misses its L1
and hits the L2. The other 5% go to a cold page that has never been read, out of 4,096 per address
space, and walk. Memory answers in 50 to 70 cycles, so walks are in flight when fences arrive. Drain
times are 4 to 18 cycles.

Before the measurement starts every working-set page is read once. A page counts as held in the L2
once a request accepted after its last covering fence has been answered. Each fence, or each group
of fences that is issued together, waits until at least 90% of both working sets are held again, so
that a wide fence is measured on a warm L2 and not on the walk storm that the previous one left.
Before each fence the pages it names are remapped, and after done they are read again. A figure is
the done cycle minus the cycle the issuing core could first present the fence, minus the slowest
drain time. The log also gives the wait for acceptance and the time from acceptance to done. The
scoreboard checks every response in the same run.

The same runs report the L2-hit latency. A response counts as an L1 hit when it returns in the cycle
after acceptance, and as a walk when a read of its leaf PTE was in flight at some point between its
acceptance and its response, which includes a request that waited on another core's walk. Every other
response is an L2 hit. The figure is the 99th percentile of the L2 hits among the requests issued
while both working sets were held in the L2, which is the stated load, with each latency counted
from presentation as in the other measurements. The figure over every request, including those
issued during the walk storms after wide fences, is printed beside it. The run also checks that most
requests of the stated load hit the L2 and that at most 5% hit their L1.

The stated load is also split by the kind of the last group of fences presented before each request
was accepted, and each part is printed as ``stated load after KIND``. The 14-cycle target is checked
for the load before the first fence (``no_fence_yet``) and after single-address SFENCE.VMA and
HFENCE.VVMA, since such a fence costs the load about one page. After an HFENCE.GVMA or an ASID-wide
or VMID-wide fence the working set has to be walked again, so that figure is printed with the target
``none`` beside the refill time that explains it.

The refill time says how long the working set takes to return to the L2 after a group of fences
(one fence, or the fences that a burst or a back-to-back round issues together). It is measured on
the working-set requests of each address space that the group makes cold, taken in acceptance
order, with the L2 hit counted as above.

- The level before the group is the share of L2 hits among the last 50 such requests accepted
  before the group's first fence was presented.
- After the group's last done pulse, windows of 50 consecutive such requests are taken in order.
  The first window whose share of L2 hits is at most 5 points below the level before ends the
  refill, and the refill time is its first request's acceptance cycle minus that done cycle.
- Only a window whose first request is accepted before the next group is presented, or before the
  load stops, counts. A window may run on past that point. When no window counts, the refill is
  not back, and the log gives the time from done to the next group as a lower bound.

After the last group the load runs on until both working sets are held in the L2 again and then for
1,000 cycles more, so that the last group's refill can be measured too. In a run that interleaves
kinds, a window after a single-address fence can reach into the wide fence that follows it, and
that refill is then reported as not back. In the runs of one kind each, a window can only reach into
fences of the same kind.

Each run lists every group with its refill time (``refill_group``) and prints the count, the median
and the maximum for each kind (``refill``). The refill time is a report, not a check.

Every live run also reports how often the starvation guard engaged, as seen at the fence ports.
The interface specification keeps ``s_fence_ready`` low only while the core's own fence is pending
or while the guard holds fences off. A testbench observer therefore counts a cycle as guarded when
a core that has no fence of its own in the block, and is past the cycle after its last done pulse,
sees ``s_fence_ready`` low, whether or not it presents a fence. It watches every core in every
cycle, so it sees the guard whenever at least one core has no fence pending, which is most of the
time in the serial runs. The log lists each episode (a run of guarded cycles) and the episode
count, the total and the longest episode in cycles, with the number of cycles in which some core
could show the guard. It also gives the guarded cycles in which a core presented a fence, which the
fence tests count on their own, and the run checks that all of them lie inside the episodes. The
guard figures are a report, not a target.

Every live run checks the longest response time of any request against the interface
specification's bound on a request's response time under fences (section Response time under
fences). The bound is computed in one testbench function, ``response_bound``, as (R + 1) * Q * W cycles with
R = (STARVE_LIMIT + NUM_CORES + 1)^2 - 1, STARVE_LIMIT = 8, Q = 9 and W = 39 * (L + 4), where L is
the largest read latency given to the memory models in the run (70 cycles in these runs). That is
7,506,486 cycles at eight cores and 3,142,854 at two. The log names the slowest request's port,
address space and page, and a request still open at the end fails the check. A request left
unanswered for 20,000 cycles is still reported by the scoreboard as a hang, long before this bound.

.. list-table::
   :header-rows: 1

   * - Stimulus (``+test``)
     - Fences
     - Targets
   * - ``perf_fence_burst``
     - Every core at once, 13 rounds of each kind: single address (SFENCE.VMA of a host page and
       HFENCE.VVMA of a guest page), HFENCE.GVMA of one guest-physical page, ASID-wide SFENCE.VMA of
       ASID 1, HFENCE.GVMA of VMID 5 and HFENCE.GVMA of every VMID.
     - 32 cycles beyond drain for single-address fences and 300 for the others, at the maximum and
       the 99th percentile, 14 cycles for the L2 hit at the 99th percentile before the first fence
       and after single-address fences, and the response bound
   * - ``perf_fence_serial``
     - One at a time from each core in turn, 100 of each of the same kinds.
     - As above
   * - ``perf_fence_b2b``
     - Four ASID-wide fences queued on every core at once (25 on the one core of ``c1s1``), each
       presented as soon as the previous one is accepted, so that the sweep filters fill and their
       full-filter path runs under load. A figure starts when the previous fence of the core is done.
     - 300 cycles beyond drain, 14 cycles for the L2 hit before the first fence, and the response
       bound

At ``c1s1`` and on a build without two-stage translation only the host address space runs, and the
fence kinds are the single-address and ASID-wide SFENCE.VMA. ``+live_kind=NAME`` restricts
``perf_fence_burst`` and ``perf_fence_serial`` to one kind, named as in the log, and
``+live_fences=N`` sets the number of fences of each kind (100 by default, rounded up to whole
rounds in the burst and back-to-back runs). The run checks that at least that many were measured.
At the default build ``dv/tb/perf_live.txt`` runs each kind as its own line
(``perf_fence_burst_asid`` and so on), so that the long runs go in parallel. You run that list with
``make perf-live``, outside CI, because each of its runs takes a few hundred thousand to a few
million cycles of the eight-core, four-slice build. The same list holds ``perf_fence_b2b`` and
``fence_drain`` at the default build. CI runs ``top_perf_fence_serial_c1s1``,
``top_perf_fence_b2b_c1s1`` and ``top_fence_drain_c1s1``. The wide guest fences
are the slowest, because after each one the nested walks of the whole guest working set must refill
the L2 before the next is issued.

CI also runs a shortened serial run of every fence kind at two cores and two slices (configuration
``c2s2``), so that a fence that leaves a request waiting fails CI. Core 0 runs the host address
space and core 1 the guest, each port at the stated rate. Each run has 30 fences of its kind, one
at a time, with the same scoreboard, fence targets and response bound as the eight-core runs. They
report the L2-hit figures without checking them, because the interface specification states the
14-cycle target for all sixteen ports, which only the eight-core runs of ``make perf-live`` have.
``top_live_serial_ad_c2s2`` repeats the single-address run with A/D updates, as described below.
Each takes well under five minutes of one core.

.. list-table::
   :header-rows: 1

   * - Test
     - Fences, 30 of each
   * - ``top_live_serial_single_c2s2``
     - SFENCE.VMA of a host page and HFENCE.VVMA of a guest page, in turn
   * - ``top_live_serial_gpa_c2s2``
     - HFENCE.GVMA of one guest-physical page
   * - ``top_live_serial_asid_c2s2``
     - ASID-wide SFENCE.VMA of ASID 1
   * - ``top_live_serial_vmid_c2s2``
     - HFENCE.GVMA of VMID 5
   * - ``top_live_serial_gvma_c2s2``
     - HFENCE.GVMA of every VMID
   * - ``top_live_serial_ad_c2s2``
     - SFENCE.VMA of a host page and HFENCE.VVMA of a guest page, in turn, with ``+live_ad=25``

Without further options the live runs build every leaf with A and D set, so they make no A/D
update. ``+live_ad=PCT`` turns A/D updates on for ``perf_fence_burst``, ``perf_fence_serial``,
``perf_fence_b2b`` and ``fence_drain``, and the following changes apply.

- PCT percent of the leaves, drawn one by one, are built with A clear, D clear or both (one of the
  three at random). This covers the host leaves, the guest's VS-stage leaves and the G-stage leaves
  of the guest's data pages, of the working sets and the cold pages, and every remap before a
  fence. The G-stage leaves of the guest's page-table pages keep A and D set.
- 25% of the D-side requests of the load are stores, so that walks also set D.
- When each fence is pushed, the second agent is given the fenced page and two random working-set
  pages of each address space. For each of these pages it clears A, D or both in the host leaf, or
  in the guest's VS-stage leaf and G-stage leaf. Each clear lands at a random cycle within the next
  100 cycles and keeps the rest of the PTE as it stands then. The clears therefore race the fence,
  the refill walks and the re-reads of the remapped page.
- When an AtomicCompare to one of these leaves is accepted, the agent edits that PTE with a
  chance of 25% (``+live_ad_race=PCT`` changes it). It sets A and D, or clears both, whichever
  changes the word, so the compare loses and the walk must check the new PTE again.

The scoreboard checks every AtomicCompare against a walk of an outstanding request, as in every
test. Every live run prints the AtomicCompares that the memory models executed and those that lost,
over the run and under the measured load, with the count checked by the scoreboard and the block's
counter of lost and retried compares. A compare counts as lost when its compare value did not match
and neither its R beat nor its B response carried SLVERR or DECERR, which is how the block's counter
counts. With ``+live_ad`` the run fails when the measured load made no AtomicCompare, when none of
them lost or the agent made no racing edit while ``+live_ad_race`` is above zero, when the agent
cleared no A or D bit, when the scoreboard checked fewer or more AtomicCompares than the memory
models executed, and when the counter differs from the number of lost compares that the memory
models saw. The fence figures, the response bound and the L2-hit figures are measured and checked as
in the other runs. ``top_live_serial_ad_c2s2`` runs this in CI with 30 single-address fences, and
``perf_fence_serial_ad`` in ``dv/tb/perf_live.txt`` runs the same at the default build with 100
fences. Both have been run, and the project overview gives their figures (section Measured results). A PTE read in flight at a fence's
issue is counted from the AR and R channels, leaving out the R beat that returns an AtomicCompare's
original value.

Each run lists every measured fence with its issue, acceptance and done cycles and the drain time
it subtracts. ``scripts/fence_figures.py`` reads those logs (by default the logs of ``make
perf-live`` in ``build/perf_live``, or the logs you name, such as
``build/results/top_perf_fence_serial_c1s1.log``). For each fence kind of each run it computes the
count, the maximum and the 99th percentile of done minus issue minus the slowest drain again from
the fence lines, compares them with the summary line of the run, and prints them with the L2-hit
99th percentile of the load after that kind, the refill times and the targets. For each run it adds
up the guard episodes and compares them with the guard line, and it computes the response bound
again from the restart limit, core count and memory latency that the log gives and compares the
longest response with it. It reads the ``fence_drain`` log for its guard and response lines only.
It fails when a log, a summary line, the fence lines of a kind, an L2-hit line, a refill summary,
the guard line or the response line is missing, when a line with one of its markers cannot be
parsed, when its figures differ from the log's own totals, and when fewer fences of a kind were
measured than ``--min-fences`` (100 by default). Use ``--min-fences 30`` for the logs of the
``c2s2`` runs in ``build/results``. It names every missed target but does not fail on one.

Stress
------

``fence_drain`` (``top_fence_drain_c1s1`` in CI and ``top_fence_drain`` in ``make perf-live``) runs
the load on cold pages only. Every port sends one request per 20 cycles, each to a page that has not
been read before, with memory at 50 to 70 cycles, which offers more walks than the walkers serve, so
requests queue up to the tag limit of every port. It presents rounds of fence bursts without waiting
for them. In each round every core presents one fence of each kind that the build has, 60 to 160
cycles apart, and the rounds are 300 to 500 cycles apart (25 rounds by default, set by
``+rounds=N``, and four in the line of ``make perf-live``). It then stops the load. Once every port
has stopped, it bounds the drain of every request and fence still open. The bound is 5,000 cycles
plus the walker time that the busiest slice needs for every walk still owed, over its four walkers.
Each open request is owed one walk, or three when a fence that covers its address space was accepted
after it (its marked walk in flight, the slice's replay and the L1's resend), and two more for each
open fence that covers its address space, up to the guard's eight restarts plus one per core. Each
walk is counted as a full walk of its space (4 PTE reads for the host, 24 for the guest) at the
memory model's longest latency plus the walker's 4 cycles per read. The test prints how many
requests and fences are open every 1,000 cycles. If the bound passes, it lists the open requests of
every port with the oldest one, the open fences and the cycle of the last response, and says
deadlock when no response came for 3,000 cycles. The scoreboard checks every response with its usual
20,000-cycle time-out, and the remapped pages are read again at the end. The fence latencies of this
run are printed without a target, because the load is not the one the interface specification
states. The run reports the starvation guard's episodes and checks the longest response against the
response bound, as the measurement runs do.

``fence_storm`` (``top_fence_storm`` and ``top_fence_storm_no_hyp``) runs single-page fences beside
L2 hits until misses wait in their ingress entries through more fences than a 5-bit epoch distance
can count. Every core is given ASID domain 0 and one Sv39 address space with ASID 0x7000, in which
24 pages of one 64-page block, drawn by the seed, have leaves with V, R, W, X, A and D set. Memory
answers reads in 1 to 4 cycles, and each core acknowledges a drain request 1 or 2 cycles after it.
In every cycle each core tops up its D side to two outstanding loads of random pages of the 24, adds
with probability 1/3 an I-side fetch of the page of one of those loads, and, when it has no fence of
its own outstanding, remaps a random page of the 24 with probability 1/6 and presents a single-page
SFENCE.VMA of it for ASID 0x7000. The traffic runs for 5,000 cycles (``+storm_cycles=N``). Every
request must be answered once, and an answer from the done pulse of a fence of its page on must be
a mapping that the page held at or after that fence's acceptance. The scoreboard runs with
``+sb_window=fence``. A probe of each slice counts the misses that the slice refuses an MSHR, the
misses that take the miss handler's write port beside a side step, and those among them whose epoch
distance reads zero. Such a miss comes from an entry old enough for its distance to wrap, which the
L2 pipeline checker then requires to be marked stale. ``+storm_wrapped_min=N`` requires N such
misses, and the default line requires one. The test prints the latency of the loads and fetches
from presentation and that of the fences from acceptance to done. At two cores and two slices the
four L1 sides hold at most 16 misses, as many as a slice has MSHRs. No slice refused a miss an MSHR
in the run of the ``no_hyp`` line, so the case did not arise there, and that line requires none.

With ``+live_probe=N`` the live fence probes (``dv/tb/dz_l1_probe.sv``, ``dz_mshr_probe.sv``,
``dz_walk_probe.sv`` and ``dz_shootdown_probe.sv``) report every L1 miss slot, MSHR and walk that
stays open longer than ``+live_probe_age`` cycles (4,000 by default), and every N cycles the state
of the slots, MSHRs, walk contexts and the sequencer's stream. With ``+stuck_report=N``
the random test reports up to three requests that stay open N cycles, and the three slowest
answered ones at the end: their port, V, address space and acceptance cycle, the fences accepted
while they waited and which of those cover their address space, the cycles in which the guard was
seen at the fence ports, and their slice's memory reads in that time, including the reads of each
PTE of their own walk.

With ``+hit_probe`` the L2-hit probes (``dv/tb/dz_hit_l1_probe.sv`` and ``dz_hit_slice_probe.sv``)
follow every L1 miss slot from the cycle it is taken, through each send of its miss, the slice's
take, any retry for an MSHR and the return, to its answer, and note what each slice pipeline took in
every cycle. The live runs then break every L2 hit of the stated load that takes more than 14 cycles
from acceptance into nine segments: the holding register, the slot before its first send, resends
after an L1 restart, the ingress wait, MSHR retries, the slice pipeline with any MSHR wait, the
return path, the L1 answer and the response register. Each segment is compared with its shortest
length over all L2 hits of the run, and the segment that lost most is named as the cause
(``hit_slow`` and ``hit_cause``). For a request that waited in the holding register the run names
what the four slots held (``hit_held``), and for an ingress wait what the slice took instead
(``hit_ingress``). ``hit_time`` counts the slow hits by the time from their group's first fence to
their acceptance, and ``hit_fence_steps`` gives the fence steps that each slice took between a
group's first presentation and its last done. The run also counts the L2 hits that were presented
with ready low before acceptance, and checks that the wait the probe saw at each L2 hit's L1 port
equals the one the core model recorded. The breakdown itself only prints.

The live runs with ``+hit_probe`` also break down every L2 hit that takes more than 14 cycles
counted from presentation, which is how the figure counts. The probe splits each request's wait for
acceptance by what held ready low in each cycle: a full holding register, an answer cycle of the L1,
a fence in that cycle, or another reason. Those waits and each segment's loss against its shortest
length are added up, and the largest is named as the cause (``hit_present_slow`` and
``hit_present_cause``). For a request that waited for a full holding register the run names what
the four miss slots held when it was presented, and counts the occupants whose own requests saw an
AtomicCompare to their leaf (``hit_present_held_behind``). ``hit_present_ingress`` gives what the
slice took while those requests waited in ingress. This breakdown only prints as well.

Cover points
------------

``make coverage`` builds every configuration with Verilator line, branch and covergroup coverage,
runs the CI tests on those builds, merges the coverage files with ``verilator_coverage`` and checks
the result. Lines and branches count in ``rtl/`` only, and each must reach 90%. A line counts as run
when any line or branch point over it ran. Exclusions are listed with their reasons in
``dv/cover/exclusions.txt`` and applied by the check. The lines and branches that were missed are
written to ``build/cov/missed.txt``.

The cover points are covergroups in modules under ``dv/cover/``, bound to the RTL modules named
below, so they are sampled in every unit testbench and at the top level alike. Their bins are summed
over all instances and all runs. Every bin of a cover point must reach the goal in the table, which
``dv/cover/goals.txt`` holds for the check. A bin listed with its reason in
``dv/cover/known_short.txt`` is reported as short without failing the check, and a listed bin that
is no longer short fails it.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Goal per bin
     - Sampled in
   * - ``cg_walk_leaf.size_by_stage_by_access``
     - leaf page size (4 KiB, 64 KiB, 2 MiB, 1 GiB, 512 GiB, 256 TiB) by stage (single-stage, VS, G)
       by access (fetch, load, store or AMO), 54 bins
     - 1
     - ``dz_walker``, at a walk step that completes without a fault
   * - ``cg_walk_fault.kind_by_level_by_stage``
     - page fault at stage 1, access fault at stage 1 or G, guest-page fault at G, each at levels 0 to
       4, 20 bins
     - 1
     - ``dz_walk_step``, at a walk step that completes with a fault
   * - ``cg_fence_form.kind_by_form``
     - SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA by all addresses, one page, a range of up to 16 pages
       and a longer range, 12 bins
     - 1
     - ``dz_shootdown``, at each accepted fence
   * - ``cg_mshr_merge_replay.merge``
     - a miss merged into a walk in flight
     - 10
     - ``dz_mshr``
   * - ``cg_mshr_merge_replay.replay``
     - a replay into the pipeline
     - 10
     - ``dz_mshr``
   * - ``cg_mshr_merge_replay.marked_walk``
     - a walk marked by a fence that ends and is replayed
     - 1
     - ``dz_mshr``
   * - ``cg_mshr_merge_replay.requeue``
     - a replay that is queued again
     - 1
     - ``dz_mshr``
   * - ``cg_walk_cache.hit``
     - a walk that starts from the stage-1 non-leaf cache, the G-stage non-leaf cache or the nested
       TLB, 3 bins
     - 10
     - ``dz_walker``
   * - ``cg_walk_cache_level.level4``
     - a walk that starts from a level-4 entry of the stage-1 non-leaf cache or of the G-stage
       non-leaf cache, 2 bins
     - 1
     - ``dz_walker``
   * - ``cg_walk_reads.reads``
     - a completed walk that made 35 PTE reads, the full Sv57 over Sv57x4 walk
     - 1
     - ``dz_walker``, at each completed walk
   * - ``cg_walk_vs_guest_fault.level``
     - a G-stage fault on a VS-stage PTE read, by the level of that PTE, levels 0 to 4, 5 bins
     - 1
     - ``dz_walker``, at a walk step that completes with a guest page fault and the implicit flag
   * - ``cg_walk_axi_error.purpose``
     - an AXI error on a single-stage PTE read, a VS PTE read, a G-stage read for a VS PTE address,
       for an A/D update address or for the final address, and on an A/D update, 6 bins
     - 1
     - ``dz_walker``, at the read or atomic response
   * - ``cg_walk_ad_retry.retry``
     - an A/D update whose compare was lost and that is retried
     - 1
     - ``dz_walker``
   * - ``cg_sweep_filter.full``
     - the pending-invalidation filter full
     - 1
     - ``dz_sweep``
   * - ``cg_sweep_filter.sweep_meets_full``
     - a sweep fence that finds the filter full and is turned into a flush, seen as a flush while
       the filter is full
     - 1
     - ``dz_sweep``
   * - ``cg_sweep_filter.flush``
     - a flush while a sweep is active
     - 1
     - ``dz_sweep``
   * - ``cg_fence_starve.guard``
     - the starvation guard raised
     - 1
     - ``dz_shootdown``
   * - ``cg_fence_starve.fence_held_off``
     - a fence presented while the guard holds fences off
     - 1
     - ``dz_shootdown``
   * - ``cg_l1_hit.huge_page``
     - an L1 hit on a 256 TiB page
     - 1
     - ``dz_l1_tlb``, at each lookup that hits
   * - ``cg_l1_probe.outcome``
     - a probe answer returned to the core from the holding register (``hit_answered``), an absent
       probe answer (``absent_fallback``) and a probe answer discarded for a covering fence, on
       arrival or while it waits (``fence_stale``)
     - 1
     - ``dz_l1_tlb``, at each probe answer and each fallback
   * - ``cg_sp_array_hit.hit_256t``
     - a superpage array hit on a 256 TiB page
     - 1
     - ``dz_sp_array``
   * - ``cg_l2_side_step.with_request``
     - a side step that enters stage 1 with a new request
     - 1
     - ``dz_l2_pipe``
   * - ``cg_l2_side_step.in_write_cycle``
     - a side step that enters stage 1 alone in a fill's write cycle
     - 1
     - ``dz_l2_pipe``

Verilator does not return covergroup figures to the simulation, so the check reads them from the
merged coverage file.

Formal properties
-----------------

``make formal`` runs the SymbiYosys proofs of the L1 TLB (``dz_l1_tlb``) and of one L2 slice
(``dz_l2_slice``) with their reachability covers, two runs at a time (``FORMAL_JOBS``). It prints one
line per run and closes with ``formal: N passed, M failed``. A failed, undecided or timed-out run
counts as failed. ``make formal-mutants`` applies each deliberate bug of ``dv/formal/mutants.txt`` to a
copy of the tree and passes only when the proof named in its row fails. ``make formal-deep`` and
``make formal-deep-mutants`` do the same for the deep slice fence proof and the exact clear proof.
CI runs ``make formal`` only, so the deliberate bugs and the deep proofs run outside it.

Every proof is bounded, and a depth counts the reset cycle. A bounded proof shows that no trace of
that many cycles from reset breaks the property. It says nothing about longer traces.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit and sizes
     - Engine
     - Depth
     - Result
   * - ``a_no_stale_after_fence`` (L1): no response after the cycle in which a fence is acknowledged
       carries a translation that the fence covers and that the slice returned for a miss sent
       before the fence, whether the L1 answers it from its array or from a miss slot
     - ``dz_l1_tlb``, 2 entries, 1 slice, 2-bit tag
     - abc bmc3
     - 12 cycles
     - passes
   * - ``a_response_has_request`` (L1): every response answers an accepted request that has no
       answer yet, so no request is answered twice
     - ``dz_l1_tlb``, 2 entries, 1 slice, 3-bit tag
     - abc bmc3
     - 12 cycles
     - passes
   * - ``a_response_in_bound`` (L1): with no fence in its life, a request is answered within
       ``2 * (CREDIT_BOUND + RET_BOUND + 4 + 2) + 4`` cycles of its acceptance, which is 18 cycles
       with the slice answering the cycle after each miss and a credit always available
     - ``dz_l1_tlb``, 2 entries, 1 slice, 2-bit tag
     - abc bmc3
     - 24 cycles
     - passes
   * - ``a_no_stale_after_fence`` (slice): no answer whose answer epoch counts a fence carries a
       translation that the fence covers and that was read from memory before the fence arrived,
       including translations of walks in flight when it arrived. ``a_answer_epoch_acked`` (slice):
       the answer epoch equals the number of fences the slice acknowledged before the answer, so
       the first property holds for every fence acknowledged before the answer
     - ``dz_l2_slice``, slice 0 of 4, 4 sets, 2 superpage entries, 2 MSHRs, 4 walkers, one entry
       per walk cache, 1 filter entry, 4 history entries, ``HYP_EN=0``
     - abc bmc3
     - 16 cycles
     - passes
   * - ``a_answer_has_request``, ``a_release_has_request``, ``a_retry_has_request`` and
       ``a_disposition_in_bound`` (slice): every answer names a slot whose request was accepted,
       not handed back and not yet answered, and every accepted request is released or handed
       back exactly once, within three cycles. They run in the same proof as the slice fence
       property.
     - as above
     - abc bmc3
     - 16 cycles
     - passes
   * - The slice fence and response properties above, in the deep proof (``make formal-deep``) on
       the cut harness described below
     - as above, with 2 sets
     - abc bmc3
     - 23 cycles
     - passes
   * - The slice fence and response properties above, in the exact clear proof (``make
       formal-deep``) on the second cut harness described below
     - as above, with 2 sets, ``SVADU_EN=0``, ``SVNAPOT_EN=0`` and ``PARITY_EN=0``
     - abc bmc3
     - 27 cycles
     - passes
   * - The same, with the watched fence sent only after a 4 KiB translation that it covers has been
       answered (task ``late`` of the exact clear proof)
     - as above
     - abc bmc3
     - 36 cycles
     - passes
   * - ``a_answer_in_bound`` (slice): with no fence in its life, a request that is not handed back is
       answered within ``3 + 4 + LEVELS * (MEM_BOUND + 4) + 4`` cycles of its acceptance, which is
       16 cycles for one PTE read with memory answering in the cycle after each read address
     - as above
     - abc bmc3
     - 24 cycles
     - passes

The slice bound counts three pipeline stages to the miss, four cycles to issue the first read, each
PTE read at the memory latency plus the four cycles a walk step may take, and the fill through the
pipeline onto the return register, as the microarchitecture budgets them. At depth 24 it is checked
for requests accepted in the first six cycles after reset.

For the L1, abc pdr was run for ten minutes per property on a heavily loaded machine and did not
close, and deeper runs (20 cycles for the first two, 32 for the bound) did not finish within 15
minutes there. With two jobs, ``make formal`` took 115 s at a load average of about 13 and 396 s at
about 35, where each slice run spent about 50 s reading and flattening the design. The solver time
of the fence proof grew about 2.5 times per step beyond step 14, and an earlier version of the
harness had not finished step 17 after two minutes, so the fence proof stops at 16 cycles to stay
within five minutes. abc pdr on the slice fence proof ran for 15 minutes at low priority on the
loaded machine and did not close.

The deep slice proof runs the slice fence harness with cuts that shorten and narrow its traces, so
that a page can be filled, fenced and looked up again within the proven depth. It uses two sets,
memory that accepts every read address at once and answers it in the next cycle without error, and
walks that end at their first PTE, so every fill is a 1 GiB or 512 GiB page in the superpage array.
It presents one request at a time, at the current epoch and allowed to fill, and sends one fence at
a time. In its shortest trace a page is filled at step 13, the fence arrives at step 14 and is
acknowledged at step 18, and a request for the page accepted at step 19 gets its disposition at
step 21, the cycle in which a stale hit would be answered. At 23 cycles the proof took 155 s to
202 s, up to 142 s of them in the solver and 50 s in its last step, and its covers 95 s to 114 s,
at load averages of about 23 to 25. ``make formal-deep`` ran both in 155 s. Added to ``make formal``
with two jobs at 22 cycles, when the fence was acknowledged one cycle earlier, the two runs raised
the time of that target from 223 s to 548 s on the same machine, so the deep proof runs outside CI.

The cut harness leaves out fills of the set array, because a 4 KiB or 64 KiB leaf takes at least
three PTE reads, and with them walks of several levels, walk-cache hits and marked reads of old
tables. It also leaves out slow and failed reads, requests that overlap, merge or are handed back,
requests whose epoch misses a fence, requests that may not fill, and a fence queued behind another.
The slice fence proof covers those cases up to its depth of 16 cycles.

The exact clear proof cuts the slice fence harness in another way, so that 4 KiB pages are filled
into the set array, fenced and looked up again. It checks the single-page fence that reads its set
and clears only the ways it covers, and the fence of 2 to 16 pages that clears its sets in one step
(interface specification, section What a fence of a few pages removes). Requests are loads at
S-mode in Sv39, to pages of one set and one 2 MiB page (VPN bits 3 and 4 and ASID bit 0 are free),
sent in the first four cycles after reset or once the watched fence has arrived. They may overlap,
so two walks can fill two ways of the set before the fence. Memory accepts every read address at
once and answers it in the next cycle without error, every PTE is valid and every leaf has A set,
and walks have up to three levels. The watched fence is an address SFENCE.VMA of one page or of up
to 16 pages, and it is the only fence sent. A PTE with the marker is returned only before that fence
arrives, because a walk may keep using a non-leaf entry cached before an address fence, and the
leaf that such a walk reads afterwards is new. The build leaves out Svadu, Svnapot and parity, which
the exact clear does not depend on apart from the clear of a way whose parity check fails.

The first 4 KiB answer of this harness comes at step 23, after three PTE reads. Within 27 cycles
the proof therefore covers a 4 KiB page filled just before or just after the fence arrives, the
fence's clear of its way in the set, and lookups that follow the fence through the pipeline or are
accepted with its acknowledgement, up to step 26. It leaves out HFENCE, fences of all addresses, a
fence queued behind another, stores, invalid PTEs, 64 KiB pages and requests sent between the
fourth cycle and the fence, which the slice fence proof covers to its own depth. At 27 cycles the
proof took 568 s alone on a machine with a load average of about 17, 196 s of it in its last step,
and 374 s in a run of ``make formal-deep`` with one job at a load average of about 12. That run
passed all six of its runs in 684 s, the deep proof and its covers taking 74 s and 48 s.

Task ``late`` of the same proof adds one assumption: the watched fence is sent only after a 4 KiB
translation that it covers, carrying the marker, has been answered, so that page is in the set
array before the fence arrives. It leaves out the fences that race a walk, which the 27-cycle task
covers, and in return reaches 36 cycles, enough for a lookup accepted after the acknowledgement to
be answered from the set array or to start its walk (the exact clear traces below). It took 354 s
alone at a load average of about 12. With it, ``make formal-deep`` with one job passed all seven of
its runs in 1,119 s on commit e1ba69e at a load average of about 6, the exact clear proof taking
446 s, task ``late`` 416 s, and the deep proof and its covers 73 s and 38 s.

The fence properties are checked with a marked value. The harness picks a fence descriptor and a
marker, a value of PPN bits 43 to 27. Because those bits never come from the virtual address, a
response that carries the marker is a translation made from marked data.

- In the L1 proof the responder may put the marker only on a translation that the chosen fence
  covers, returned for a miss sent before that fence, with an answer epoch before the chosen fence's
  stream index (before the next index while that fence has not reached the L1). A response that
  carries the marker two cycles or more after the chosen fence is stale. The marker also needs a non-zero PBMT, because the L1
  answers some requests with the identity.
- In the slice proof the memory may return a PTE whose PPN holds the marker only in a cycle before
  the chosen fence arrives, or for a read whose address holds the marker. Page tables reached
  through an old non-leaf entry therefore still hold old data, so a walk that used a walk-cache
  entry older than the fence would also carry the marker. An answer that the chosen fence covers and
  that carries the marker after the slice acknowledged it is stale.

The fence coverage rules of the interface specification (section Fences) are written out once in
``dv/checkers/dz_fence_cover.svh``.

The proofs rest on these assumptions, stated in the harnesses.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Applies to
   * - Reset is high in the first cycle only.
     - all
   * - A request held while ready is low keeps its payload, and no tag is reused while it is open.
     - L1
   * - A return names a slot whose miss was sent to that slice and not yet answered, one return per
       send. Its page sizes are legal, a fill carries no fault, and a translation has no reserved
       PBMT. Its answer epoch lies between the epoch its miss carried and two fences beyond the
       fences the L1 has applied.
     - L1
   * - A fence descriptor has a type other than 3 and a range of at most 16 pages.
     - all
   * - Only the data bits that decide page, range and address space are free: VPN bits 5 to 0, 9,
       18 and 27, VA bit 63, the mode, ASID bit 0 and PPN bit 0 of satp, vsatp and hgatp (VMID bit
       0), the SUM, MXR, ADUE and PBMTE bits, one domain bit, PPN bits 43, 27 and 0 and GPA bit 12
       of a return, and ASID and VMID bit 0 of a fence. The other bits are zero, and registers
       without reset start at zero in those bits only.
     - L1
   * - The slice returns every miss within ``RET_BOUND`` (1) cycles of its send, a credit is never
       low for ``CREDIT_BOUND`` (0) cycles in a row, and no fence arrives.
     - L1 bound
   * - Requests come from one port. A request is presented only into a free ingress entry and for a
       slot that is not live, and it is held with its payload while ready is low. Its fence epoch is
       the number of fences the slice has acknowledged, or one fewer.
     - slice
   * - Requests are at V=0 with satp in Sv39 or Sv48, canonical, with ADUE clear, so no A/D update
       is made. The snapshot is chosen once, except for ASID bit 0 of each request. The free VPN
       bits are 2, 3, 4, 9, 18 and 27, which keeps every page in slice 0. In the slice fence proof a
       fence page may also set VPN bit 0, which hashes it to slice 1, so a single-page fence can be
       a side step.
     - slice
   * - Memory answers only open reads, one beat each, and never sends a write response. PTE bits 7
       to 0 and PPN bits 43 and 27 are free, the other bits are zero.
     - slice
   * - At most two fence descriptors are unacknowledged at once.
     - slice
   * - Memory accepts every read address at once and answers it within ``MEM_BOUND`` (1) cycles
       without error, every PTE ends the walk (``LEVELS`` 1), no request is sent to a page that a
       live request already names, so no request waits on another's walk, and no fence arrives.
     - slice bound
   * - Memory accepts every read address at once and answers it in the next cycle without error,
       and every PTE ends the walk.
     - slice deep
   * - A request is presented only while no slot is live and no ingress entry is held. Its epoch is
       the number of fences the slice has acknowledged, and its nofill bit is clear. A fence is sent
       only when the slice has acknowledged every earlier one.
     - slice deep
   * - Memory accepts every read address at once and answers it in the next cycle without error.
       Every PTE is valid, and every leaf has A set.
     - slice exact
   * - A request is a load at S-mode in Sv39, to a page in the set of the watched fence's page with
       VPN bits 9 and 18 clear, at the epoch of the fences acknowledged and with its nofill bit
       clear. It is presented in the first four cycles after reset or once the watched fence has
       arrived. The watched fence is an SFENCE.VMA of an address range, with VPN bits 9 and 18
       clear, and no other fence is sent. A PTE with the marker is returned only before it arrives.
     - slice exact

The covers below run with the assumptions of their proof and show that the interesting traces are
reachable. Each must be reached for its run to pass.

.. list-table::
   :header-rows: 1

   * - Cover
     - Proof
     - Trace shown
   * - ``c_marked_hit_before``
     - L1 fence
     - a marked translation is filled and hit before the chosen fence
   * - ``c_marked_return_late``
     - L1 fence
     - a marked translation returns after the chosen fence was acknowledged (a walk in flight)
   * - ``c_fence_then_hit``, ``c_fence_then_answer``
     - L1 fence
     - hits and miss answers continue after the chosen fence
   * - ``c_fresh_return_after_fence``
     - L1 fence
     - a miss sent before the chosen fence gets an answer taken after it, after the L1 applied it
   * - ``c_kept_beside_fence``
     - L1 fence
     - a miss slot delivers an answer taken before an address fence of its address space whose range
       misses the answer's page, after the L1 applied that fence (reached at step 7)
   * - ``c_four_misses``
     - L1 fence, L1 response
     - all four miss slots are outstanding
   * - ``c_answer_not_hit``, ``c_hold_full``
     - L1 response
     - a response that is not an L1 hit, and a fifth miss waiting with ready low
   * - ``c_watch_missed``
     - L1 bound
     - the watched request misses and is answered from its slot
   * - ``c_marked_before``
     - slice fence, slice deep
     - a covered translation with the marker is answered before the chosen fence
   * - ``c_marked_read_late``
     - slice fence
     - a marked PTE is read from an old table after the chosen fence arrived
   * - ``c_answer_after_fence``, ``c_early_answered_late``
     - slice fence, slice deep
     - a covered translation is answered after the acknowledgement, also to a request accepted
       before the fence arrived
   * - ``c_answer_walked``
     - slice fence, slice deep
     - an answer from a walk
   * - ``c_retry``, ``c_two_walks``
     - slice fence
     - a request handed back with every MSHR busy, and two reads open
   * - ``c_side_step_shared``
     - slice fence
     - a side step enters stage 1 together with a new request (reached at step 3)
   * - ``c_fill_fence_lookup``
     - slice deep
     - a covered translation with the marker is answered from a walk that may fill, before the
       chosen fence arrives, and a request for the same page and ASID, accepted after the slice
       acknowledged that fence, gets its disposition
   * - ``c_watch_walked``
     - slice bound
     - a watched request is answered from a walk
   * - ``r_exact_keeps_way``
     - slice exact
     - two 4 KiB pages of one set are filled, one covered by a single-page fence and one not, before
       that fence arrives, and a lookup of the other page, accepted alone after the acknowledgement,
       hits its way with no PTE read (reached at step 32)
   * - ``r_exact_clears_way``
     - slice exact
     - a 4 KiB page is filled before a single-page fence that covers it, and a lookup of it, accepted
       alone after the acknowledgement, misses and reads a PTE (reached at step 36)
   * - ``r_range_clears_set``
     - slice exact
     - the same for a fence of 2 to 16 pages (reached at step 36)

The L1 response proof uses a three-bit tag. With two bits only four requests can be open, so a
fifth miss can never wait in the holding register and ``c_hold_full`` is unreachable. The L1 covers
are reached at step 10 or earlier. The slice fence covers are reached at step 13, which is the
shortest walk from reset to an answer. The deep proof reaches its other covers at step 13 and
``c_fill_fence_lookup`` at step 21, so its trace is 22 cycles long, one cycle inside the proven
depth. The covers run to the same depth, so a fence acknowledged two cycles later would leave the
cover unreached and fail the run.

The exact clear traces are longer than the exact clear proof, so each is checked by a run of its own
(tasks ``keeps``, ``clears`` and ``range`` of ``slice_exact.sby``) whose one assertion is the negated
trace, and the run passes only when abc bmc3 finds a counterexample. In these runs the watched fence
is sent only after the fenced page has been filled, and for ``r_exact_keeps_way`` after the other page
too, which shortens the search. A lookup counts as alone when no other request is live, no read is
open and no other request is accepted while it is live, so a PTE read in its life is its own walk. In
the shortest traces two walks of three reads each answer at steps 23 and 24, the fence arrives at step
24 or 25 and is acknowledged at step 28 or 29, the lookup that keeps its way is answered at step 32,
and the lookups that miss send their first read at step 35. The three runs took 75 s, 113 s and 89 s
alone, and 38 s, 55 s and 52 s in ``make formal-deep`` on commit e1ba69e.
These lookups lie beyond the 27 cycles of the exact clear proof and within the 36 cycles of its
task ``late``, whose fence assumption they also meet.

With the slice answering the cycle after each miss, at most two misses are outstanding at once, so
the L1 bound proof never sees all four slots busy or a request waiting in the holding register.

What the slice proofs reach at their depth is limited. A walk from reset to its answer takes 13
cycles, so within 16 cycles the fence proof covers walks in flight when the fence arrives, fills
that race the fence and lookups that pass the fence in the pipeline, but no lookup accepted after
the acknowledgement. The deep proof reaches that lookup for a superpage, and the exact clear proof
for a 4 KiB page in the set array. A 64 KiB page that is filled, fenced and then looked up again is
checked in simulation only, by the twin checker below and by the scoreboard.

.. list-table:: Deliberate bugs, ``make formal-mutants``
   :header-rows: 1

   * - Bug
     - Proof
     - Result
   * - F1: a miss slot does not record a fence that arrives while its miss is out, in the page class
       the fence reaches
     - L1 ``a_no_stale_after_fence``
     - fails at step 7
   * - F2: the L1 array ignores a fence
     - L1 ``a_no_stale_after_fence``
     - fails at step 9
   * - F3: a slot is never freed after it answers
     - L1 ``a_response_has_request``
     - fails at step 7
   * - F4: a slot stays waiting after it sends its miss
     - L1 ``a_response_in_bound``
     - fails at step 20
   * - F5: the slice receives every fence with the other ASID
     - slice ``a_no_stale_after_fence``
     - fails at step 14
   * - F6: the slice receives every fence as HFENCE.GVMA, which a build without two-stage
       translation ignores
     - slice ``a_no_stale_after_fence``
     - fails at step 14
   * - F7: the slice receives each request with slot bit 0 inverted
     - slice ``a_answer_has_request`` (in the fence proof)
     - fails at step 13
   * - F8: the slice never sees read data
     - slice ``a_answer_in_bound``
     - fails at step 18
   * - F9: the slice stamps each answer one fence ahead of its count
     - slice ``a_answer_epoch_acked`` (in the fence proof)
     - fails at step 13
   * - F10: a V=1 answer that arrives is judged at the size of the combined page instead of its
       VS-stage leaf
     - L1 ``a_no_stale_after_fence``
     - fails at step 7
   * - F11: a held V=1 answer is judged at the size of the combined page instead of its VS-stage leaf
     - L1 ``a_no_stale_after_fence``
     - fails at step 8
   * - F12: the superpage array ignores fences
     - slice deep ``a_no_stale_after_fence``
     - fails at step 16
   * - F13: F5 in the deep proof
     - slice deep ``a_no_stale_after_fence``
     - fails at step 14
   * - F14: F9 in the deep proof
     - slice deep ``a_answer_epoch_acked``
     - fails at step 13
   * - F15: F12 in the slice fence proof
     - slice ``a_no_stale_after_fence``
     - fails at step 15
   * - F16: the slice receives each fence of one page with VPN bit 3 inverted, so it clears the
       ways of another page in the same set, 16-page block and 64 KiB page
     - slice exact ``a_no_stale_after_fence``
     - fails at step 26
   * - F17: F16 in task ``late`` of the exact clear proof
     - slice exact ``a_no_stale_after_fence`` (task ``late``)
     - fails at step 29
   * - F18: the L1 answers a returned slot in a fence cycle even when that fence restarts it
     - L1 ``a_no_stale_after_fence``
     - fails at step 8

F5 to F8 are faults at the slice's ports, written into the copy of the harness, because the proofs
and their bugs are written from the specification and the module ports alone. F9 changes the stage-1
stamp in ``dz_l2_issue``. F12 to F14 run with ``make formal-deep-mutants``. F12 and F15 drop the
fence's clear in the superpage array. Both proofs catch it with a fill that races the fence and a
lookup that passes the fence in the pipeline before the acknowledgement, so no deliberate bug is
caught by the deep proof alone.

F16 is a fault at the slice's ports like F5 to F8, and runs with ``make formal-deep-mutants``. With
two sets, VPN bit 3 lies above the set index but inside the fence's 16-page block and 64 KiB page, so
the slice reads the right set for the fence and compares its ways with the wrong page. In the
counterexample a walk for a 4 KiB page reads its leaf at step 18, the fence arrives at step 20, the
walk fills the page and answers at step 23, the slice acknowledges the fence at step 24, and a
request for the page accepted in that cycle hits the old translation at step 26. The slice fence and
deep proofs fill no 4 KiB page within their depths, and both pass with F16 applied, so it is not
listed for them. ``make formal-deep-mutants`` with one job passed all five of its bugs in 521 s on
commit e1ba69e at a load average of about 6, F16 taking 399 s and F17 54 s. In the counterexample of
F17 the page is answered and filled at step 23, before
the fence arrives at step 24, so the fence's clear reads the way from the set array, and a lookup
accepted at step 27 hits the old translation at step 29 with an answer epoch that counts the fence.

Each property is also written as concurrent SVA for simulation. ``dv/checkers/dz_l1_tlb_prop_chk.sv``
is bound to every L1 TLB and ``dv/checkers/dz_l2_slice_prop_chk.sv`` to every slice in every top-level
test. Each prints its counts at the end of a run.

- The L1 fence property keeps every translation returned by a slice with the cycle of the first
  covering fence after its miss was sent whose stream index is after the answer's epoch, and fails a
  response whose every candidate translation was removed by a fence acknowledged before it. A copy
  of a translation that no fence has removed replaces a removed one. The L1 bound property uses ``RET_BOUND`` 16 and
  ``CREDIT_BOUND`` 8 and excuses a request that sees a slower slice, a longer credit wait or a fence
  in its life.
- The slice fence property records the PPN of every valid leaf PTE read from memory, for every page
  size it is aligned to. After a covering fence is acknowledged, an answer must lie in a leaf of its
  size or larger read since that fence arrived, because at V=1 the G-stage leaf can be larger than
  the page answered. A leaf read again for another walk can hide a stale hit, so this check can miss
  faults.
  HFENCE.VVMA is left out, because the G stage of a combined translation may come from a
  nested TLB entry older than that fence.
- The slice response property follows the ingress entries in acceptance order and every live slot.
- The slice bound uses four PTE reads and ``MEM_BOUND`` 12, so 150 cycles including one merged wait.
  It excuses a request at V=1, and one that sees a fence, an A/D update, a read address stall, a
  slower or failed read, or more than two live requests in its life.

The starvation guard's bound on a request that fences keep restarting, nested walks, A/D updates,
and a bound at the top level are not proven formally.

The invariant that no translation is held twice in one array is checked in simulation only, by
``a_no_duplicate_fill`` in the checkers of the L1 TLB, the L2 pipeline, the superpage array and
the walk cache. In every write cycle it compares the written entry with each other entry of its
array (in the set array, of its set) that stays valid after the write, so the invariant holds by
induction from the empty array after reset. Two entries count as one translation when one lookup
of that array can hit both, that is, when the fields the lookup compares are equal, the ASIDs are
equal or either entry is global, and the pages overlap at the larger size. A walk-cache or nested
TLB entry is a second copy only with the same tag, level and page, because a lookup picks one entry
per level. The macros of the set array sit behind the RAM wrapper, so the L2 pipeline checker keeps
its own copy of the tag half of every word, taken from the macro write port. The multiple-hit
checks at lookups (``a_single_match``, ``a_one_way_hits``, ``a_one_entry_hits``) stay in place.

Gate-level runs
---------------

``make gate`` checks the synthesized netlist of the reduced build (``rtl/builds/pnr.f``). It fails
when a file of ``rtl/`` is newer than the netlist it is given. It prints one line per run and closes
with ``gate: N passed, M failed``.

.. list-table::
   :header-rows: 1

   * - Run
     - What it checks
   * - ``gate_cells``
     - Yosys proves, for every cell type of the netlist, that its Liberty function equals the
       platform's Verilog model of the cell. The flip-flop models are user-defined primitives that
       Yosys cannot read, so each flip-flop is compared with a plain positive-edge register instead.
   * - ``gate_ram``
     - ``dv/gate/tb_gate_ram.v`` checks the SRAM macro model described below.
   * - ``gate_reset_unknown_data``, ``gate_reset_known_data``
     - In Icarus, with the platform's cell models, the netlist starts from unknown state with its
       data inputs unknown, and again at zero. Every ready, valid, done and drain request output
       and the AXI and APB handshake outputs must be low from the second reset cycle, every channel
       must be ready in the first cycle after reset, and all of them must stay known for 64 cycles.
   * - ``gate_reset_skipped``
     - The same run without reset must find unknown outputs.
   * - ``gate_basic``, ``gate_two_stage``, ``gate_faults``, ``gate_ad``, ``gate_fences``,
       ``gate_fence_race``, ``gate_apb``, ``gate_reset``, ``gate_random``
     - The top-level tests of the same names at seed 1 (``random`` with ``+sb_window=fence``), each
       checked by the scoreboard as in the RTL runs.
   * - ``gate_fault``
     - The reset run and ``basic`` on a copy of the netlist with a planted fault must both fail.

For the top-level tests, Yosys replaces every cell by its Liberty function, and Verilator builds the
top-level testbench on the result without the RTL and its bound checkers, with only these nine tests
compiled in. These runs have no delays, and all but the Icarus runs are two-state.

The SRAM macro has its own model (``syn/fakeram_256x128.v``), because the platform's model ORs each
write into the word. It follows the macro's Liberty file: one port without a write mask, a write of
the whole word at the clock edge, and the addressed word on the output after the clock edge of a
read. Its output is unknown after a write or an idle cycle, and an unknown enable, write enable or
address makes the whole array unknown.

The planted fault is a deliberate test bug, made by ``dv/gate/plant_fault.py`` in a copy of the
netlist. The AND gate that drives the L1 TLB's response valid from its register and the inverted
reset becomes a NAND gate, in the one L1 module that every ITLB and DTLB of the reduced build
shares, so the valid is high in reset and whenever the L1 has no response. A run counts as catching
the fault only with a closing line that counts failed checks, so a crash or a time-out is not a
catch. ``basic`` runs on the faulty copy with a watchdog of 50,000 cycles, because the netlist runs
about 100 cycles a second. The product netlist is never changed.

Mutants
-------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line RTL bugs, drawn once by ``scripts/mutants.py
draw`` with ``shuf`` from a fixed random source, half of them on lines of control logic. The script
picks each one's change from a fixed list of operators. They are test bugs, never part of the
design. Each row gives the unit, the file and line, the old text, the new text and the test that
must fail on it. Later draws only add rows (``draw --add N``).

``make mutants`` runs the rows of every unit whose unit tests all passed in the last test run. It
applies each row to a copy of ``rtl/`` and runs the test named in its row on that copy. A mutant is
killed when the test's closing line counts a failed check, an assertion fails or the cycle watchdog
stops the run. A build error, a wall-clock time-out (600 s), a row whose old text no longer matches
exactly one line and a row whose test is unknown are not kills, and each of them fails the run, as a
survivor does. At most two survivors may be waived, each with its reason, in
``dv/mutants/waivers.txt``, and none is. The run closes with ``mutants: N passed, M failed``.

Each copy is built with the Verilator arguments and C++ optimization of its testbench's coverage
build, with coverage on, so after ``make coverage`` the shared ccache in ``build/ccache`` serves
every object that the one-line change leaves alone. One copy of each testbench is built first, and
the others follow and take its unchanged objects from the cache. A change that alters the generated
class header compiles every object that includes it again. The coverage data of a copy's run is
written into its build folder and discarded.

Simulation builds
-----------------

Every Verilator build keeps tasks and functions as calls (``-fno-inline-funcs-eager``), which
halves the generated C++ of the top-level testbench. The C++ of the ``default`` and ``c2s2``
configurations is compiled at ``-O1``, and that of the other configurations and of the unit
testbenches at ``-O0``, because their tests are short. ``dv/tb/configs.txt`` gives the level of
each configuration, and a mutant copy is compiled at the level of its testbench.

Every RTL task and function must take what it reads as its arguments. An ``always @*`` block is
sensitive to the arguments of the tasks and functions it calls, but not to what their bodies read
(IEEE 1364-2005, section 9.7.5). A body that reads a module signal is therefore not evaluated again
when only that signal changes, in an event-driven simulator and in a call that Verilator keeps,
while synthesis builds the logic from everything the body reads. Simulation and the netlist would
then disagree.

No lint rule in ``make lint`` checks the rule, so it holds by reading.

The bound checkers in ``dv/checkers/`` follow the same rule. An ``always_comb`` block there calls
only functions that take what they read as arguments, the checker's own fence log and reference
arrays included. A rule that needs more of the module's state than it can pass is evaluated at the
clock edge instead, as the L1 checker's fence rule is. An ``always_comb`` block should also wake on
what its functions read, but a build that keeps the call as a call can evaluate the block before
such a signal has settled, so a check would use a value one change old.
