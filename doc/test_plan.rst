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
