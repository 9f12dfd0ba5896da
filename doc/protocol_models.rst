Protocol models
===============

The fence, fill and drain protocol is checked by two Murphi models before and beside the RTL. They
run under Rumur at two cores and two slices, the smallest size at which two misses meet on one page
while a fence is in flight. Both models live in ``model/``, and ``make model`` runs every
configuration listed below through ``model/run.sh``. The run is not part of CI.

``dz_fence_protocol.m`` is a message model. It holds the ordered fence stream with its three phases
and counted acknowledgements, the L1 miss slots with marking, discard and resend, slice lookups and
fills, MSHR merging and replay, walks with marking and completion, A/D updates by AtomicCompare with
separate read data and write response, the settle pulse, the sweep filter, pipelined drains, a second
agent that edits PTEs, and context switches with ASID reuse. Each rule is one atomic step of one unit.
A message that reaches a state that does not expect it stops the run with an error.

``dz_slice_pipe.m`` is a cycle-by-cycle model of one slice pipeline. Each rule is one clock cycle in
which one operation enters stage A. It holds the valid bits and tags of the set array, the three
stage registers, one walk, the filter entry and both sweep pointers, and it has exactly the bypasses
and the stall that the architecture states.

Running the models
------------------

``model/run.sh`` copies a model, sets its constants for one configuration, generates the checker
with ``rumur --deadlock-detection off --pack-state off`` and compiles it with
``gcc -std=c11 -O2 -mcx16``. Deadlock is checked by the liveness properties instead of Rumur's
stutter test, because the cores can always hit in their L1s. A configuration passes when Rumur
reports no error within the time limit (``MODEL_TIME_LIMIT``, 300 s by default). The configurations
that reproduce a counterexample pass only when Rumur reports that counterexample. ``MODEL_THREADS`` sets the checker threads (one by default) and
``BUILD_DIR`` the output folder (``build/model`` by default). The script prints one line per
configuration and closes with ``model: N passed, M failed``.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Kind
     - Property
     - How it is checked
   * - Data
     - After a fence is done, no core is answered with a translation older than the page tables as
       they stood when the fence was accepted.
     - Each PTE carries a version. Done raises the required version of every PTE the fence covered
       to its version at acceptance. Every answer, from an L1 hit or a miss, is compared with it.
   * - Data
     - After an ASID is recycled and fenced, no core is answered from the old page tables.
     - Every translation records the page-table root it was walked from, and every answer must come
       from the root of its own request.
   * - Data
     - No A/D write of a walk that was in flight when a fence was accepted completes after that
       fence is done.
     - Walks and AtomicCompares record the fences accepted while they were in flight. Done fails if
       such a write response is still outstanding.
   * - Data
     - A lookup younger than a fence never hits a way the fence covered (pipeline model).
     - Ways and in-flight fills covered by a fence record it, and lookups record the fences older
       than themselves.
   * - Ownership
     - Every request is answered exactly once and every slot and MSHR is freed.
     - Each request is held in exactly one place (invariant), and every miss slot can always return
       to idle (liveness).
   * - Ownership
     - No translation is held twice in a set (pipeline model).
     - Invariant over the ways of each set.
   * - Order
     - Phase 2 follows phase 1 and the drain follows phase 2 for every fence, acknowledgements never
       pass the stream, and done comes in stream order.
     - Invariants over the counters, and done is only possible for the oldest fence.
   * - Deadlock
     - Every held fence and every miss slot can always complete.
     - Two liveness properties: from every reachable state a state with no fence held, and one with
       every slot idle, is reachable.
   * - Progress
     - The starvation guard bounds how often one slot is marked.
     - A slot marked more than the starvation limit plus the number of cores is an error.

Decisions taken while writing the models
-----------------------------------------

These points were open when the models were written. The models take the choice in the right-hand column, and the
specification states it.

.. list-table::
   :header-rows: 1

   * - Point
     - Choice
   * - When an AtomicCompare becomes visible
     - At its write response. The read data can arrive first, and the walk continues on it, so the
       write response is what the settle pulse waits for.
   * - When a slice may settle a fence
     - Only after its fence operation has entered the pipeline, because marking happens there.
       Before that, no walk is marked by the fence.
   * - What a marked walk answers
     - Nobody, whether or not it has a complete leaf. Its primary replays as a nofill request, like
       a waiter, and walks privately. The RTL takes this simpler rule, which the model's rule
       covers.
   * - Which requests phase 1 marks
     - Every walk and completion. Requests that the slice holds without a walk (in an ingress
       entry, pending for a walker, merged, or waiting to replay) are covered by the fence epoch:
       each miss carries the number of phase-2 fences its L1 had applied, and a completion whose
       epoch is older than the slice's count of phase-1 operations fills nothing. This covers every
       address space, which over-invalidates.
   * - Merging onto a nofill or marked walk
     - Allowed. The waiter replays when the walk ends and misses, because nothing was filled.
   * - Where a sweep read compares with the filter
     - In stage C, where it clears, where the sweep pointer advances and where the filter entry is
       installed and checked by lookups.
   * - A sweep fence that finds the filter full
     - Clears every valid bit of the set array and retires every entry, as the architecture states.
   * - Arbitration order in the pipeline model
     - Any order, which includes the priority order of the arbiter, except that no set read enters the
       cycle in which a fill writes.

Configurations and results
--------------------------

The model with every feature enabled runs past five minutes (it was stopped after 26 million states
with its queue still growing), so it runs in the configurations below. Each configuration fixes the
two-core, two-slice size and enables one group of features. The counts and times are those of one
``model/run.sh`` run with two checker threads (``MODEL_THREADS=2``) on a shared eight-core machine,
and the times are wall-clock times that include the liveness proofs.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Features enabled
     - States
     - Time
     - Result
   * - ``edits``
     - PTE edits by a second agent, address and ASID-wide fences, two fences
     - 1,280,963
     - 51 s
     - no error
   * - ``ad_updates``
     - A/D updates, one MSHR per slice (merging off, MSHR-full retry on), two fences
     - 2,844,031
     - 183 s
     - no error
   * - ``ad_retry``
     - A/D updates that lose to a PTE edit and retry, one fence
     - 412,955
     - 34 s
     - no error
   * - ``asid_reuse``
     - Context switches and an ASID recycled with its fence, two fences
     - 1,463,939
     - 122 s
     - no error
   * - ``starvation``
     - Starvation guard with a limit of one mark, four fences
     - 1,651,737
     - 63 s
     - no error
   * - ``pipe_one_asid``
     - Pipeline, one ASID, two fences (filter full path)
     - 205,821
     - 1 s
     - no error
   * - ``pipe_one_fence``
     - Pipeline, two ASIDs, one fence
     - 2,456,457
     - 20 s
     - no error

The counterexample configurations (``abandoned_answer``, ``held_request_fill``,
``released_context``, ``no_starvation_guard``, ``sweep_compare_at_b`` and ``fill_without_bypass``)
turn one of these rules off, or turn the starvation guard off. Each reports its
counterexample within ten seconds.

What the models leave out
-------------------------

* There is one page, which hashes to slice 0. Slice 1 holds no translation and only runs fence
  operations, so phase 1 still completes at two slices at different times. Superpages cached in
  several slices and address fences to a page of another slice are not modeled.
* Each L1 has one miss slot, each slice one walk context. A walk is one leaf read, so nested walks,
  walk caches, faults and AXI errors are absent. Every walk ends in a valid leaf.
* Each PTE has two versions (one edit), runs accept one to four fences in all, and all translations
  use one ASID with no global bit, no V=1 entries, no VMID and no ASID domains. Every fence therefore
  covers every miss slot, as the L1 marks only the slots of the address spaces a fence covers.
* The drain is one step. The memory accesses that cores drain are not modeled.
* Liveness in Rumur has no fairness. It shows that nothing is stuck, not that a slot is answered
  under an endless stream of fences, which is why the starvation guard has its own bound.
* The pipeline model has two sets of two ways, one filter entry, one walk and one tag per set. It
  leaves out the superpage array (its fills follow the same bypass rule), parity, MSHR replays, the
  permission stage and the one-in-four guarantee for sweep reads.
* The fence broadcast tree is not modeled. In the message model a descriptor reaches each
  destination in one atomic step, and the sequencer counts each slice's and each L1's
  acknowledgements itself. The section below says why the results still hold for the RTL.

The broadcast tree and the models
---------------------------------

The RTL places a level of hubs between the sequencer and the slices and L1s. Each hub adds one
register to every descriptor and one to every acknowledgement, and it passes up the acknowledgement of
the n-th descriptor only after every child has sent its n-th. The count that the sequencer holds for a
hub is therefore the smallest count among that hub's children, one cycle late. Every rule of the
message model that reads acknowledgement counts (phase 2 after every slice, the drain after every L1,
done after every settle report) compares them with the stream through "every destination has reached
n", which is the smallest count, so a later view of it only delays each phase. The delays are the same
for every destination of a phase, and a delayed step is one the model already allows, because its
rules may fire in any order and at any later time. The hubs' counting and ordering are checked by
assertions of the hub checker and by the shootdown unit test, not by the models.

The starvation flag also passes through a hub, so the sequencer can accept a fence in the cycle after
an L1 raises it, where the model accepts none. The model's bound still holds. Every fence accepted in
that cycle is one of the at most ``NUM_CORES`` fences held, one of which is the fence that caused the
last restart, so the slot is marked at most ``NUM_CORES`` - 1 more times, within the limit plus the
number of cores that the model checks. The models were not changed for the tree.

Findings
--------

Each finding below is a counterexample trace, retold as a stimulus that a directed top-level test
can apply. The first three and the fourth change the protocol, and the fixes are part of the
specification. The last two confirm rules the architecture already had.

Abandoned walk answers its core
  A walk is marked while it is still reading, then finds a leaf with A clear. It may no longer issue
  the A/D update, so it has no valid result, yet it answers its primary. Phase 2 of the marking
  fence waits for every slice, so the answer can reach the L1 first, and the L1 answers its core
  with a translation that no walk produced. Fix: a marked walk answers nobody, and its primary
  replays as a nofill request.

  Stimulus: enable menvcfg.ADUE and make a leaf PTE with A clear. Give the memory model a PTE read
  latency of about 50 cycles. Core 1 loads from the page. Once its walk has issued the leaf read,
  core 0 issues SFENCE.VMA for that address and ASID. Keep a second slice busy (for example with
  ASID-wide sweeps from other fences) so that its phase-1 acknowledgement comes late. Core 1 must get
  exactly one response, which is the valid translation, and memory must show A set before it. The
  top-level test ``top_model_abandoned`` applies this stimulus at five fence offsets.

Request held in the slice refills a recycled ASID
  A miss is sent with nofill=0 before its core leaves the address space. It waits in the slice (for
  an MSHR, or for a walker) while the operating system recycles the ASID for new page tables and
  fences it. Phase 1 marks walks only, so the walk that starts later is unmarked and fills the L2
  with a translation of the old page tables under the recycled ASID. After the fence is done, the
  new process hits it. Fix: every miss carries its L1's fence epoch, and a completion whose epoch is
  older than the slice's count of phase-1 operations fills nothing.

  Stimulus: set the memory latency to 200 cycles and keep all 16 MSHRs of slice S busy with misses
  from cores 2 to 7 on other pages. Core 0 runs ASID 5 with root R0 and loads from page P, which
  hashes to slice S, so the miss waits in its ingress entry. Core 0 then switches to another ASID.
  Core 1 builds new tables R1 that map P elsewhere, issues SFENCE.VMA for ASID 5 and waits for done.
  Core 1 then switches to ASID 5 with root R1 and loads from P. The response must carry the PPN from
  R1. The top-level test ``top_model_held_refill`` applies this stimulus with cores 0 and 1 in one
  ASID domain, and checks P again from both cores once the held request is answered.

Walk context released before the A/D write completes
  A walk receives the read data of its AtomicCompare, completes and frees its context while the
  write response is still outstanding. A fence that enters next finds no walk to mark, so its
  settle does not wait, and the fence is done before the write completes. Fix: the walk context
  stays allocated, and can be marked, until both the read data and the write response have
  returned.

  Stimulus: make the memory model return the AtomicCompare read data at once and the write response
  100 cycles later. Core 1 stores to a page whose leaf has D clear. As soon as core 1 is answered,
  core 0 issues SFENCE.VMA for that page. The fence's done must come after the write response. The
  top-level test ``top_model_released_ctx`` applies this stimulus to A and D updates of single-stage
  and VS-stage leaves.

Sweep read compared with the filter too early (pipeline model)
  A sweep read compares its ways with the filter in stage B, but the sweep pointer advances in stage
  C. A fence that installs its filter entry in stage C in the same cycle is missed by the read, yet
  the read advances the pointer past its set, which then counts as swept for the new entry. Stale
  entries of that set survive the whole lap, and lookups to it are not blocked. Fix: a sweep read
  compares and clears in stage C.

  Stimulus: fill a translation of ASID 2 in set X. Start an ASID-wide fence for ASID 1 so that a
  sweep is running. Issue an ASID-wide fence for ASID 2 at each cycle offset from 0 to 7 after a
  sweep read of set X enters the pipeline, and after each fence is done load from the ASID 2 page.
  Every load must miss in the L2 and return a fresh walk. The top-level test ``top_model_sweep_race``
  applies this stimulus. It sees the sweep reads through a probe bound to the sweep engine's ports,
  and it fences at 16 cycle offsets after the read of set X-4, since the fence's own entry into the
  pipeline cannot be seen at the ports. It moves the page before each fence, so a stale hit returns
  the old page.

Fill without bypass holds a translation twice (pipeline model)
  Two fills of one translation one cycle apart both miss each other in stage B and take two ways.
  This confirms the architecture's rule that a fill's match covers fills still in the pipeline, in the valid
  bits and in the tags, since the tags that stage B compares were read in stage A, before the older
  fill's write. It is the same case as the design review's superpage finding.

  Stimulus: from two cores, load from two 4 KiB pages of one fresh 2 MiB page so that both walks
  complete in adjacent cycles. Then check that a lookup of the page matches one entry only. The
  top-level test ``top_merge`` issues the two loads from the two sides of one core.

Slot marked without limit (starvation guard off)
  Without the guard, fences accepted one after another mark the same slot again before its resend
  returns, without bound. With the guard, a slot is marked at most the limit plus the fences already
  accepted. This confirms the starvation guard.

  Stimulus: one core misses on slow memory while the other seven issue address fences back to back.
  The missing core must be answered, and no fence may be accepted while fence_starve is high. The
  top-level test ``top_model_starve`` applies this stimulus. Since fence_starve is not a port, it
  counts the walks of the miss in the memory model's log by the read of its root PTE and checks that
  the miss is restarted at most eight times plus once per core. It sees the guard at the fence ports,
  as a core that presents a fence with none of its own in the block and is not ready, and checks
  that the guard rises once the miss has been restarted eight times and not before its eighth walk.
