Test plan
=========

Desenzano-TLB is tested at two levels. Each unit that carries a hard protocol has a testbench of its
own in ``dv/unit/``, and the whole block is tested by ``dv/tb/tb_top.sv`` with core BFMs, an AXI
memory BFM, a PTE-editing agent and an APB BFM. Every response is checked by the scoreboard against
the reference model, and bound checkers carry the concurrent assertions of every unit. You run a test
with ``make test FILTER=name``.

Corner cases
------------

Each corner case of the requirements has a directed top-level test.

Protocol model counterexamples
------------------------------

Each counterexample found by the protocol models is retold as a directed top-level test.

Random regression
-----------------

The random test (``+test=random``) runs every core at once against a set of address spaces that are
larger than the L1 and the L2, while a second agent edits page tables, the APB port is written and
the block is reset in the middle of the traffic. The scoreboard checks every response against the
reference model. A translation must equal a walk of the page tables as they stood at some cycle of
its window, which ends with the response and starts at the end of the latest reset or at the
acceptance of the latest completed fence that covers the translation (``+sb_window=fence``). A fault
must equal a walk made after the request was accepted. Every accepted request must get exactly one
response, and a request in flight at a reset must get none.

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

A build without two-stage translation uses the first three spaces only. Requests go 40% to the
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

``make test`` runs the random lines of ``dv/tb/tests.txt``. These are ten seeds at the default
build (eight cores, four slices) with 600 operations per core, of which one starts from random
initial state, one has no fences, one has many fences, one has three resets and one has slow memory,
and two seeds each at ``c1s1`` and at every build with a feature removed, with the default 1,500
operations per core. ``make regress`` runs the longer list in ``dv/tb/regress.txt`` (50 seeds at the
default build and ten at each other build, all with 1,500 operations per core) outside CI. The
shorter CI seeds keep the conflict-set evictions in every slice, but only the longer seeds touch
more 4 KiB pages than the L2 holds. Seeds that fail because of a design fault are listed in
``dv/known_failing.txt``.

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
