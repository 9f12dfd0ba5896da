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

.. list-table::
   :header-rows: 1

   * - Test
     - Corner case
     - Stimulus and check
   * - ``fence_leaf_race``
     - A fence lands between a walk's last PTE read and its fill.
     - The walk caches are warmed so that each walk ends in one leaf read at a fixed memory latency
       of 20 cycles. The memory model's log gives the cycle of the leaf's R beat, and the leaf is
       remapped and the fence accepted at every offset from 24 cycles before that beat to 24 cycles
       after it, checked against the log. It runs for SFENCE.VMA by address and by ASID, for
       HFENCE.VVMA by address after a VS leaf remap and for HFENCE.GVMA by address after a G-stage
       leaf remap. The in-flight request must get exactly one response with either mapping, and
       requests on both sides of the requesting core and on the issuing core after done must get the
       new one.
   * - ``fence_splinter``
     - An address HFENCE.VVMA clears every splintered way of a 2 MiB VS-stage page.
     - A 2 MiB guest page on 4 KiB G-stage pages is read in two 4 KiB parts per slice from every
       core's D side, remapped and fenced by the superpage base, once for one ASID and once for all
       ASIDs. After done every part is read from the I side, which never held it and so reads the
       L2, then from the D side, and some untouched parts are read too. Every answer must be the new
       mapping.

Protocol model counterexamples
------------------------------

Each counterexample found by the protocol models is retold as a directed top-level test.

Random regression
-----------------

Measurements
------------

The fence figures are taken on live state. Half of the cores run ASID 1 on 1,024 host pages and the
other half a guest with VMID 5 on 512 pages, every port misses once per 20 cycles on a random page,
and memory answers in 50 to 70 cycles, so walks are in flight when fences arrive. Before each fence
the pages it names are remapped, and they are read again after done. Drain times are 4 to 18 cycles.
A figure is the done cycle minus the cycle the issuing core could first present the fence, minus
the slowest drain time, and the scoreboard checks every response in the same run.

.. list-table::
   :header-rows: 1

   * - Test
     - Fences
     - Target beyond drain
   * - ``perf_fence_burst``
     - Every core at once, 13 rounds of each kind: single address (SFENCE.VMA of a host page and
       HFENCE.VVMA of a guest page), HFENCE.GVMA of one guest-physical page, ASID-wide SFENCE.VMA of
       ASID 1, HFENCE.GVMA of VMID 5 and HFENCE.GVMA of every VMID.
     - 32 cycles for single-address fences, 300 for the others, at the maximum and the 99th
       percentile
   * - ``perf_fence_serial``
     - One at a time from each core in turn, 100 of each of the same kinds.
     - As above
   * - ``perf_fence_b2b``
     - Four ASID-wide fences queued on every core at once, in four rounds, so that the sweep filters
       fill and their full-filter path runs under load.
     - 300 cycles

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

``make formal`` runs the SymbiYosys proofs of the L1 TLB (``dz_l1_tlb``) and their reachability
covers. It prints one line per run and closes with ``formal: N passed, M failed``. A failed,
undecided or timed-out run counts as failed. ``make formal-mutants`` applies each deliberate bug of
``dv/formal/mutants.txt`` to a copy of ``rtl/`` and passes only when the proof named in its row fails.

Each proof takes the L1 TLB at two entries, a two-bit tag, one slice and its four miss slots, in the
harness ``dv/formal/l1_tlb/dz_l1_tlb_fv.sv``. The harness drives every input of the unit freely
within the assumptions below. The slice side is an unconstrained responder that obeys the
return-bus rules, and the fence side sends any legal phase-2 descriptor in any cycle.

.. list-table::
   :header-rows: 1

   * - Property
     - Unit and sizes
     - Engine
     - Depth
     - Result
   * - ``a_no_stale_after_fence``: no response after the cycle in which a fence is acknowledged
       carries a translation that the fence covers and that the slice returned for a miss sent
       before the fence, whether the L1 answers it from its array or from a miss slot
     - ``dz_l1_tlb``, 2 entries, 1 slice, 2-bit tag
     - abc bmc3
     - 12 cycles, bounded
     - passes
   * - ``a_response_has_request``: every response answers an accepted request that has no answer
       yet, so no request is answered twice
     - ``dz_l1_tlb``, 2 entries, 1 slice, 2-bit tag
     - abc bmc3
     - 12 cycles, bounded
     - passes
   * - ``a_response_in_bound``: with no fence in its life, a request is answered within
       ``2 * (CREDIT_BOUND + RET_BOUND + 4 + 2) + 4`` cycles of its acceptance, which is 18 cycles
       with the slice answering the cycle after each miss and a credit always available
     - ``dz_l1_tlb``, 2 entries, 1 slice, 2-bit tag
     - abc bmc3
     - 24 cycles, bounded
     - passes

Every proof is bounded, and a depth counts the reset cycle. The bound property at depth 24 is
therefore checked for requests accepted in the first four cycles after reset. Unbounded proofs by
abc pdr were run for ten minutes each on a heavily loaded machine and did not close, and deeper
runs (20 cycles for the first two, 32 for the bound) did not finish within 15 minutes there, so
``make formal`` runs none of them.

The fence property is checked with a marked value. The harness picks a fence descriptor and a
marker, a value of PPN bits 43 to 27 with a non-zero PBMT. The responder may put the marker only on
a translation that the chosen fence covers, returned for a miss sent before that fence. The fence
coverage rules of the interface specification (section Fences) are written out once in
``dv/checkers/dz_fence_cover.svh``. Because PPN bits 43 to 27 never come from the virtual address, a
response that carries the marker two cycles or more after the chosen fence is a stale translation.
The bound property watches one request chosen by the harness and counts the cycles until its tag is
answered.

The proofs rest on these assumptions, stated in the harness.

.. list-table::
   :header-rows: 1

   * - Assumption
     - Applies to
   * - Reset is high in the first cycle only.
     - all
   * - A request held while ready is low keeps its payload, and no tag is reused while it is open.
     - all
   * - A return names a slot whose miss was sent to that slice and not yet answered, one return per
       send. Its page sizes are legal, a fill carries no fault, and a translation has no reserved
       PBMT.
     - all
   * - A fence descriptor has a type other than 3 and a range of at most 16 pages.
     - all
   * - Only the data bits that decide page, range and address space are free: VPN bits 5 to 0, 9,
       18 and 27, VA bit 63, the mode, ASID bit 0 and PPN bit 0 of satp, vsatp and hgatp (VMID bit
       0), the SUM, MXR, ADUE and PBMTE bits, one domain bit, PPN bits 43, 27 and 0 and GPA bit 12
       of a return, and ASID and VMID bit 0 of a fence. The other bits are zero, and registers
       without reset start at zero in those bits only.
     - all
   * - The slice returns every miss within ``RET_BOUND`` (1) cycles of its send, a credit is never
       low for ``CREDIT_BOUND`` (0) cycles in a row, and no fence arrives.
     - ``a_response_in_bound``

The covers below run with the assumptions of their proof and show that the interesting traces are
reachable. Each must be reached for its run to pass.

.. list-table::
   :header-rows: 1

   * - Cover
     - Proof
     - Trace shown
   * - ``c_marked_hit_before``
     - fence
     - a marked translation is filled and hit before the chosen fence
   * - ``c_marked_return_late``
     - fence
     - a marked translation returns after the chosen fence was acknowledged (a walk in flight)
   * - ``c_fence_then_hit``, ``c_fence_then_answer``
     - fence
     - hits and miss answers continue after the chosen fence
   * - ``c_four_misses``
     - fence, response
     - all four miss slots are outstanding
   * - ``c_answer_not_hit``, ``c_hold_full``
     - response
     - a response that is not an L1 hit, and a fifth miss waiting with ready low
   * - ``c_watch_missed``
     - bound
     - the watched request misses and is answered from its slot

``c_hold_full`` was not reached within the cover depth of 12 cycles, so the cover run of the
response proof fails until that depth is raised. Every other cover was reached, at step 10 or
earlier.

With the slice answering the cycle after each miss, at most two misses are outstanding at once, so
the bound proof never sees all four slots busy or a request waiting in the holding register. A run
with ``c_four_misses`` and an answer after eight cycles as covers of the bound proof reached neither
within 12 cycles. A bound proof with a slower slice needs a depth above 30 cycles, which did not
finish within 15 minutes on the development machine.

.. list-table:: Deliberate bugs, ``make formal-mutants``
   :header-rows: 1

   * - Bug
     - Proof
     - Result
   * - F1: a miss slot is not marked by a fence that arrives while its miss is out
     - ``a_no_stale_after_fence``
     - fails at step 7
   * - F2: the L1 array ignores a fence
     - ``a_no_stale_after_fence``
     - fails at step 9
   * - F3: a slot is never freed after it answers
     - ``a_response_has_request``
     - fails at step 7
   * - F4: a slot stays waiting after it sends its miss
     - ``a_response_in_bound``
     - fails at step 20

Each property also runs as concurrent SVA in simulation, in the checker
``dv/checkers/dz_l1_tlb_prop_chk.sv``, which is bound into every L1 TLB of the unit testbench and
of the top-level testbench. There the fence property keeps every translation returned by a slice
with the cycle of the first covering fence after its miss was sent, and fails a response whose every
candidate translation was removed by a fence acknowledged before it. The bound property uses
``RET_BOUND`` 16 and ``CREDIT_BOUND`` 8 and excuses a request that sees a slower slice, a longer
credit wait or a fence in its life.

The L2 slice pipeline with the marking of walks in flight, the starvation guard's bound on a request
that fences keep restarting, and a bound at the top level are not proven formally.
