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

Formal properties
-----------------
