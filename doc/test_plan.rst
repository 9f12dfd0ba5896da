Test plan
=========

Desenzano-TLB is tested at two levels. Each unit that carries a hard protocol has a testbench of its
own in ``dv/unit/``, and the whole block is tested by ``dv/tb/tb_top.sv`` with core BFMs, an AXI
memory BFM, a PTE-editing agent and an APB BFM. Every response is checked by the scoreboard against
the reference model, and bound checkers carry the concurrent assertions of every unit. You run a test
with ``make test FILTER=name``.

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
     - ``top_corner_ctx_inflight``, ``top_ctx_switch``, ``top_review_a``

Protocol model counterexamples
------------------------------

Each counterexample found by the protocol models is retold as a directed top-level test, from the
stimulus given in the protocol models document. The tests need two cores and two slices, so they run
at the ``default`` configuration only, except the sweep race, which also runs at ``c1s1``.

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
     - Fences arrive every 375 cycles while one slow miss is outstanding. The miss must be answered.
     - ``top_review_e``

Random regression
-----------------

Measurements
------------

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
``dv/cover/goals.txt`` holds for the check.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Goal per bin
     - Sampled in
   * - ``cg_walk_leaf.size_by_stage_by_access``
     - leaf page size (4 KiB, 64 KiB, 2 MiB, 1 GiB, 512 GiB) by stage (single-stage, VS, G) by access
       (fetch, load, store or AMO), 45 bins
     - 1
     - ``dz_walker``, at a walk step that completes without a fault
   * - ``cg_walk_fault.kind_by_level_by_stage``
     - page fault at stage 1, access fault at stage 1 or G, guest-page fault at G, each at levels 0 to
       3, 16 bins
     - 1
     - ``dz_walker``, at a walk step that completes with a fault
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
   * - ``cg_sweep_filter.install_when_full``
     - an install while the filter is full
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

Verilator does not return covergroup figures to the simulation, so the check reads them from the
merged coverage file.

Formal properties
-----------------
