Protocol models
===============

The fence, fill and drain protocol is checked by two Murphi models before and beside the RTL. They
run under Rumur at two cores, except two probe configurations at one core. The message model uses
two slices in the configurations with two pages and in two others, and one slice in the rest, and
the pipeline model holds the pipeline of one slice (section Configurations and results says why).
Both models are in ``model/``, and ``make model`` runs every configuration listed below through
``model/run.sh``. The run is not part of CI.

``dz_fence_protocol.m`` is a message model. It holds the ordered fence stream with its three phases
and counted acknowledgements, the L1 miss slots with their fence records, discard and resend, the L1
holding register with its probe and the request port that a free slot opens while the probe is out,
slice lookups and fills, MSHR merging and replay, walks with marking and completion, A/D updates by
AtomicCompare with separate read data and write response, the settle pulse, the sweep filter,
pipelined drains, a second agent that edits PTEs, and context switches with ASID reuse. Each rule is
one atomic step of one unit. A message that reaches a state that does not expect it stops the run
with an error.

The page tables of the message model make the leaf and non-leaf distinction that the fence rules
depend on. Two 4 KiB pages, P0 and P1, hash to slices 0 and 1 and lie in one 2 MiB region. The
region's top-level PTE is either a pointer to a leaf table with one leaf per page, or a superpage
leaf that maps both pages. A superpage can therefore be cached in both slices, and an address fence
can name the page a translation covers or the other one. A walk reads the top-level PTE and then the
leaf, or takes the pointer from its slice's stage-1 non-leaf cache. A PTE read takes its value from
memory when it is issued, which is the earliest point the AXI read allows, so an edit and a fence
can both fall between the issue of a read and its data. The two-stage configurations give each V=1
walk a VS-stage leaf in a VS table on guest-physical page G0, which maps a data page on G1. The walk
translates G0, reads the VS-stage leaf and translates G1, and each G-stage translation takes the
nested TLB or one G-stage leaf read. The G-stage leaf is either one 4 KiB leaf per page or one
superpage over both.

Fences are address fences (SFENCE.VMA, or HFENCE.VVMA in the two-stage configurations), fences of
all addresses of the address space, fences of another address space, which cover nothing the model
holds but count as fences everywhere, and HFENCE.GVMA by address or for the whole VMID. The model
carries these rules of the fence design.

.. list-table::
   :header-rows: 1

   * - Rule
     - In the model
   * - A miss held in a slice without a walk is refused a fill only for the fences that entered
       after its L1's epoch and cover it. An address HFENCE.GVMA never makes it stale. A miss older
       than the slice's fence history is stale.
     - Every such fence is recorded against the miss, when the miss is sent for fences already in
       its slice, and when the fence enters for the rest, also while the miss's own walk runs, as
       the RTL judges every MSHR entry. A fence of all addresses makes the miss nofill at once. An
       address fence is kept and judged against the leaf page when the walk completes. Every fence
       is counted where the fence budget exceeds ``HISTORY``, and a miss that has counted more
       fences than ``HISTORY`` is nofill.
   * - An address SFENCE.VMA or HFENCE.VVMA marks a walk by its leaf.
     - A walk that holds its leaf (waiting for an A/D update, waiting to enter, or in a later
       G-stage translation) is marked if the leaf overlaps the fence's page at the leaf size. A
       fence that enters while a stage-1 read is outstanding is recorded, and the walk is marked if
       that read returns an overlapping leaf. A fence that enters at any other time does not mark.
   * - An address HFENCE.GVMA marks a walk that started the G-stage translation of a page in its
       range, at the G-leaf size.
     - The walk records each guest-physical page when its translation starts, at the nested TLB
       lookup. A translation whose leaf has returned, or that hit the nested TLB, is compared at its
       leaf size. One whose leaf read is outstanding is compared at the largest size (see the
       findings below).
   * - Address fences leave the non-leaf walk caches in place.
     - Fences of all addresses clear the stage-1 non-leaf cache, address fences keep it. The nested
       TLB is cleared by HFENCE.GVMA at the G-leaf size, or for the whole VMID.
   * - L1 miss slots are restarted only by fences that cover the page they receive.
     - A fence of all addresses and every HFENCE.GVMA (by VMID) restart the slot. An address fence
       is recorded, and restarts the slot only if the answer's page, at its size, overlaps it.
   * - The holding register's miss may probe its slice while every slot is taken. A probe takes
       no MSHR, and its answer is judged like a slot's. An absent or stale answer turns it back
       into an ordinary held miss that never probes again. A slot that frees while the probe is
       out opens the request port to a new request.
     - The probe is sent with the nofill flag of a slot's send and judged in its slice like any
       request. It is answered from the L2 when the lookup would hit, and absent otherwise. The L1
       records the fences it applies while the probe is out as it does for a slot. The held miss
       takes a free slot only while no probe is out. While the probe is out and the slot is free,
       a new request hits in the L1, or misses, takes the slot and is sent, and the held miss keeps
       waiting for its probe's answer. A held miss that falls back then waits for the next free
       slot. At any other time the core's requests wait while the register is full.

``dz_slice_pipe.m`` is a cycle-by-cycle model of one slice pipeline. Each clock rule is one cycle in
which at most one operation enters stage A, which arbitrates and reads the set, together with at
most one side step (below). Stage B compares the ways and searches the superpage array, and stage C
writes the valid bits, the superpage flops and, for a 4 KiB fill, the SRAM word, so a 4 KiB fill's
stage C is its write cycle. Stage C also sends the answers and the phase-1 acknowledgements in
pipeline order. The model holds the valid bits and tags of the set array, the superpage array, the
fence head register in front of stage A, the three stage registers, one walk, the filter entry and
both sweep pointers, the fence count and the count of acknowledgements sent, and it has exactly the
bypasses and stalls that the architecture states.

A fence reaches the head register from the slice's fence queue, and the step, the walk marks and the
fence count all come from that register in the cycle the step enters stage A. While the register is
valid nothing else enters stage A. A single-page fence reads its set in stage A like a lookup and so
waits out a fill's write cycle, compares the words it read with its set's valid bits in stage B,
seeing a fill in stage C by the bypass that lookups use, and in stage C clears only the ways whose
entry it covers. A range fence clears every way of every set of the model in one step without a read,
and an address-space fence installs the filter entry, or flushes the array when the filter is full.
These two read nothing and may enter in a write cycle or wait it out, which covers a slice that
holds every fence there and one that holds only the reading ones. The walk's leaf lies in the walk's
set, so a single-page fence marks the walk only when it names that set, and a range or address-space
fence marks it by ASID.

The superpage array holds superpages of one region, which covers every set of the model and pages
that hash to other slices. A walk's leaf is either a 4 KiB page of its set or that superpage, and a
superpage completion reads no set, so it may enter in a write cycle. Every fence covers the
superpages of its ASID, marks a superpage walk by ASID, and clears the superpage entries of its ASID
by match in stage C. The match reads the flops before that cycle's fill writes them.

A single-page fence of a page that hashes to another slice takes a side step in this slice. It
reads no set and covers no 4 KiB entry, but it counts, marks walks and clears the superpage array
like any fence. Its step may enter stage A alone, in a write cycle or not, or together with one
lookup outside a write cycle, and never with a walk completion, a sweep read or another fence. The
lookup is ordered before the step. Its answer epoch does not count the step, it sees the superpage
array before the step's clear, and its answer leaves stage C ahead of the step's acknowledgement in
the same cycle. A probe is looked up exactly like a new request, so the pipeline model's lookups stand
for probes as well. The answer epoch of every lookup is checked in stage C, where a hit answers and a
probe that finds nothing answers absent.

Running the models
------------------

``model/run.sh`` copies a model, sets its constants for one configuration, generates the checker
with ``rumur --deadlock-detection off --pack-state off`` and compiles it with
``gcc -std=c11 -O2 -mcx16``. Deadlock is checked by the liveness properties instead of Rumur's
stutter test, because the cores can always hit in their L1s. A configuration passes when Rumur
reports no error within the time limit (``MODEL_TIME_LIMIT``, 300 s by default). Rumur reports a
cover that no state reached as an error, so a passing configuration has reached every cover, and the
script names each cover that was missed. The configurations that reproduce a counterexample pass
only when Rumur reports that counterexample. A setting that names no constant of the model fails the
configuration. ``MODEL_THREADS`` sets the checker threads (one by default), ``BUILD_DIR`` the output
folder (``build/model`` by default), and ``MODEL_FILTER`` a regular expression that selects
configurations by name (all of them by default). The script prints one line per configuration and
closes with ``model: N passed, M failed``.

Properties
----------

.. list-table::
   :header-rows: 1

   * - Kind
     - Property
     - How it is checked
   * - Data
     - After a fence is done, no core is answered with a translation built from a PTE that the fence
       orders, in a version older than the one in memory when the fence was accepted. An address
       fence orders the leaf PTE of its page, which for a superpage is the top-level PTE. A fence of
       all addresses orders every PTE of its address space, non-leaf PTEs included. An HFENCE.GVMA
       orders the G-stage leaves of its range at their size, and with them every translation that
       used one, including the translation of the VS table's page.
     - Each PTE carries a version, and every translation records the versions it was built from.
       Done raises the required version of every PTE the fence orders to its version at
       acceptance. Every answer, from an L1 hit or a miss, is compared with it.
   * - Data
     - After an ASID is recycled and fenced, no core is answered from the old page tables.
     - Every translation records the page-table root it was walked from, and every answer must come
       from the root of its own request.
   * - Data
     - No A/D write of a leaf that a walk read before a fence was accepted, and that the fence
       covers, completes after that fence is done.
     - Leaf reads and AtomicCompares record the fences accepted while they were in flight. Done
       fails if such a write response is still outstanding.
   * - Data
     - A lookup younger than a fence never hits a way or superpage entry the fence covered
       (pipeline model).
     - Ways, superpage entries and in-flight fills covered by a fence record it, and lookups record
       the fences older than themselves.
   * - Order
     - Every answer's epoch equals the number of phase-1 acknowledgements the slice sent before the
       answer (pipeline model).
     - The answer epoch of every lookup and fill is compared with the acknowledgement count when it
       leaves stage C.
   * - Ownership
     - Every request is answered exactly once and every slot and MSHR is freed.
     - Each request is held in exactly one place (invariant), and every miss slot can always return
       to idle (liveness).
   * - Ownership
     - No translation is held twice in a set or in the superpage array (pipeline model).
     - Invariants over the ways of each set and over the superpage entries.
   * - Ownership
     - A probe answer reaches only a holding register that waits for it.
     - The L1 stops the run when a probe answer arrives for a holding register that holds no
       probing miss.
   * - Ownership
     - Every request that an L1 accepts waits in exactly one place, its miss slot or its holding
       register, until the core is answered.
     - Each L1 counts the requests it has accepted and not yet answered, and an invariant compares
       the count with the number of its busy slots and holding registers.
   * - Ownership
     - No set read, a single-page fence's included, enters stage A in a fill's write cycle (pipeline
       model).
     - Invariant over the stage registers.
   * - Progress
     - The fence head register waits out at most two write cycles (pipeline model).
     - The model counts the cycles in which a write cycle holds the register, and an invariant
       bounds the count. The ``one_write_cycle`` configuration shows that two can occur.
   * - Order
     - Phase 2 follows phase 1 and the drain follows phase 2 for every fence, acknowledgements never
       pass the stream, and done comes in stream order.
     - Invariants over the counters, and done is only possible for the oldest fence.
   * - Deadlock
     - Every held fence, every miss slot and every held miss can always complete.
     - Two liveness properties: from every reachable state a state with no fence held, and one with
       every slot and every holding register idle, is reachable.
   * - Progress
     - The starvation guard bounds how often one slot is restarted.
     - A slot that discards more answers than the starvation limit plus the number of cores is an
       error.
   * - Reach
     - Every probe configuration reaches a core hit and a core miss that takes a slot freed while the
       probe is out, and ``probe_free_slot`` reaches an answer from the L2 and an absent answer of
       the probe while such a request holds the slot.
     - Rumur cover statements. A configuration without probes counts them as reached. The last two
       need a mark on the slot that adds states, so only ``probe_free_slot`` sets it
       (``TRACK_OPENED``), and the others count them as reached too.

Decisions taken while writing the models
-----------------------------------------

These points were open when the models were written. The models take the choice in the right-hand
column, and the specification states it.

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
     - Nobody in the RTL. The model also lets a marked walk that holds a complete result answer its
       primary without filling, which covers the RTL's rule. A marked walk without a result answers
       nobody, and its primary replays its lookup with the fence records of its request, like a
       waiter. The model does not make the replay nofill, which covers an RTL that does.
   * - Which walks phase 1 marks
     - Fences of all addresses and HFENCE.GVMA of the VMID mark every walk and completion of the
       address space. Address fences mark by leaf as the rules above state.
   * - Which held requests a fence makes stale
     - Requests that the slice holds (in an ingress entry, pending for a walker, merged, waiting to
       replay, or walking) are judged by every fence that entered the slice after their L1's epoch,
       as the rules above state. A fence that enters while a request's walk runs is judged too, so
       the primary of a marked walk replays with the record of the fence that marked it. Judging
       only requests without a walk is not safe (``held_only_judged`` below).
   * - When a PTE read takes its value
     - When it is issued. A later value is never older, so this choice finds every stale read that a
       later one would.
   * - A G-stage translation whose leaf size is not yet known
     - It is compared with an address HFENCE.GVMA at the largest G-leaf size, so such a fence marks
       every walk of the VMID with a G-stage leaf read outstanding. Recording the fence and judging
       it when the leaf returns (``G_JUDGE_AT_RETURN``) is also safe. A 4 KiB compare is not (see
       the findings below).
   * - Key of the stage-1 non-leaf cache
     - The address space only, as in the RTL, so after an ASID is recycled a walk can take a table
       of the old root. The model lets it, and the check on the root catches any answer that results.
   * - Walks that are nofill or marked
     - Neither use nor fill the stage-1 non-leaf cache or the nested TLB.
   * - Merging onto a nofill or marked walk
     - Allowed. The waiter replays when the walk ends and misses, because nothing was filled.
   * - Where a sweep read compares with the filter
     - In stage C, where it clears, where the sweep pointer advances and where the filter entry is
       installed and checked by lookups.
   * - A sweep fence that finds the filter full
     - Clears every valid bit of the set array and retires every entry, as the architecture states.
   * - Arbitration order in the pipeline model
     - Any order, which includes the priority order of the arbiter, except that no set read enters the
       cycle in which a fill writes, and that nothing else enters stage A while the fence head
       register is valid. A stage A left empty is always allowed, so the model also covers a fence
       that waits longer than it must.
   * - Where the fence step's marks and count take effect in the pipeline model
     - In the cycle the step enters stage A from the head register. Ways of the array, fills in
       stages B and C and the walk running in that cycle hold translations that the fence covers,
       and the model records them as such.
   * - What a single-page fence reads in a write cycle (``fence_read_in_write`` only)
     - The words of the set being written, since the single-port macros take the write address. A
       way whose word there is invalid is taken as a mismatch.
   * - Where a fence clears the superpage array in the pipeline model
     - In stage C, by match on the flops before that cycle's fill writes them. A fill one or two
       stages ahead is then cleared, and a fill in the fence's own stage is not, which is why no
       walk completion shares a side step's cycle.
   * - How the lookup beside a side step is ordered
     - Before the step in every respect. Its answer epoch does not count the step, it searches the
       superpage array before the step's clear, and its answer leaves stage C in the cycle of the
       step's acknowledgement, ahead of it. Its miss is judged against the step as a fence that
       entered after it, which the message model checks, since there a lookup and a fence that
       enters the slice after it are two steps in that order.
   * - Whether a superpage completion reads a set
     - No. It may enter stage A in a write cycle while the head register is empty, and it never
       shares a side step's cycle.
   * - How a probe is judged in its slice
     - Like any request. It carries the nofill flag that a slot's send would, a fence of all
       addresses that entered after its L1's epoch makes it nofill, and a nofill probe is answered
       absent.
   * - When a fresh probe answer fills the L1
     - When the probe was sent without nofill and the context still matches the held miss's
       snapshot when the answer is taken.
   * - Core requests while the holding register is full
     - None is accepted, L1 hits included, because ready is low, except while the probe is out and
       a slot is free. A held miss that has fallen back waits there for the next free slot.
   * - When a free slot opens the port during a probe
     - From the probe's send until the L1 takes its answer, as in the RTL, which closes the port in
       the cycle after the answer arrives. A fresh answer then waits for the picker in the RTL. The
       model takes it and answers the core in one step, so that wait is not a state of the model.

Configurations and results
--------------------------

The model with every feature enabled runs past five minutes, so it runs in the configurations below.
Each configuration enables one group of features, and all but two have two cores. Configurations
with one page run with one slice, except ``abandoned_answer`` and ``released_context``, which keep
both slices. The second slice would hold no translation and only delay phase 2, which the model may
delay anyway, so it adds states but no behavior. Configurations with two pages run with two slices.
A superpage with non-leaf edits and both fence kinds at two pages and two fences ran past five
minutes (it was stopped at 7.9 million states with its queue still growing), so non-leaf edits run
at one page, and two pages run with one fence. The probe with two fences ran past five minutes (it
was stopped at 7.3 million states, with 1.2 million still queued), so the probe configurations at
one page run with one fence. The probe at two pages and two cores ran past five minutes with one
fence of either kind and edits of one page (it was stopped at 17.4 million states) and with address
fences only (stopped at 18.2 million states), so ``probe_two_pages`` and ``probe_superpage`` run
with one core. That core's own fences stand for another core's, because a fence acts on every L1 and
slice alike, whichever core issued it. With one core no miss merges onto another core's walk, and at
most one fence is held at a time, so these two configurations afford two fences. ``probe_free_slot``
marks each slot that a request takes while the probe is out, for the covers of the probe answers,
and the mark adds states. With it ``probes`` reached 2.3 million states, half again as many, so
``probe_free_slot`` runs with address fences only.

The pipeline model with two ASIDs and two fences ran past five minutes (it was stopped after ten
minutes at 23.5 million states, with 3.3 million still queued), so it runs with one of the two. With
the superpage array and side steps, two ASIDs ran past five minutes even with one fence (stopped at
18.7 million states) and with one fence of side steps only (stopped at 6.9 million states). So
``pipe_one_fence`` runs without superpages and side steps, and two ASIDs meet the superpage array
and side steps in ``pipe_side``, at one set and with single-page fences only.

The counts and times below are those of one ``make model`` run with two checker threads
(``MODEL_THREADS=2``) on a shared eight-core machine under heavy load, and the times are wall-clock
times that include the liveness proofs.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Features
     - States
     - Rules fired
     - Time
     - Result
   * - ``edits``
     - One page, PTE edits by a second agent, address fences and fences of all addresses, two
       fences, one slice
     - 560,046
     - 2,369,520
     - 22 s
     - no error
   * - ``ad_updates``
     - A/D updates, one MSHR per slice (merging off, MSHR-full retry on), two fences, one slice
     - 421,462
     - 2,031,772
     - 17 s
     - no error
   * - ``ad_retry``
     - A/D updates that lose to a PTE edit and retry, one fence, one slice
     - 104,248
     - 428,224
     - 3 s
     - no error
   * - ``asid_reuse``
     - Context switches and an ASID recycled with its fence, two fences, one slice
     - 697,288
     - 3,190,882
     - 28 s
     - no error
   * - ``starvation``
     - Starvation guard with a limit of one restart, four address fences, one slice
     - 155,960
     - 545,295
     - 6 s
     - no error
   * - ``leaf_marking``
     - Two-level tables with the stage-1 non-leaf cache, leaf edits, two fences of either kind, one
       slice
     - 681,235
     - 2,873,276
     - 28 s
     - no error
   * - ``split``
     - A superpage split into a leaf table or a leaf table merged into a superpage (a non-leaf
       edit), leaf edits, the stage-1 non-leaf cache, one fence of either kind, one slice
     - 79,259
     - 283,546
     - 4 s
     - no error
   * - ``two_pages``
     - Two pages in two slices with 4 KiB leaves, edits of P0, one fence of either kind, naming
       either page
     - 758,796
     - 3,663,422
     - 32 s
     - no error
   * - ``superpage``
     - A superpage cached in both slices and remapped, one address fence naming either page
     - 58,405
     - 200,800
     - 2 s
     - no error
   * - ``ad_superpage``
     - A/D updates of a superpage leaf in both slices, one address fence naming either page
     - 280,679
     - 1,316,088
     - 12 s
     - no error
   * - ``held_precise``
     - An ASID recycled while misses are held, fences of another address space, a fence history of
       one, two fences, one slice
     - 1,574,221
     - 7,153,484
     - 67 s
     - no error
   * - ``gstage_super``
     - V=1 walks, a G-stage superpage over the VS table's page and the data page, remapped,
       VS-stage leaf edits, one HFENCE.VVMA by address or HFENCE.GVMA by address or for the VMID,
       one slice
     - 312,204
     - 1,182,127
     - 11 s
     - no error
   * - ``gstage_small``
     - The same with one 4 KiB G-stage leaf per page
     - 2,019,435
     - 8,109,998
     - 75 s
     - no error
   * - ``gstage_return``
     - ``gstage_super`` with address HFENCE.GVMA fences judged when the G-stage leaf returns
     - 312,324
     - 1,182,451
     - 12 s
     - no error
   * - ``probes``
     - The holding register's probe, with new requests taken while the probe is out and the slot
       is free, PTE edits by a second agent, one address fence or fence of all addresses, one slice
     - 1,537,326
     - 7,810,953
     - 69 s
     - no error
   * - ``probe_free_slot``
     - ``probes`` with address fences only, and a mark on each slot that a request takes while
       the probe is out, for the covers of both probe answers beside it
     - 558,846
     - 2,629,988
     - 28 s
     - no error
   * - ``probe_reuse``
     - The probe with context switches and an ASID recycled with its fence, which is the only
       fence, one slice
     - 579,511
     - 2,698,452
     - 21 s
     - no error
   * - ``probe_two_pages``
     - The probe at two pages in two slices with 4 KiB leaves, edits of P0, two fences of
       either kind naming either page, one core
     - 1,473,918
     - 6,213,388
     - 42 s
     - no error
   * - ``probe_superpage``
     - The probe at two pages with a superpage over both, cached in both slices and
       remapped, two fences of either kind naming either page, one core
     - 899,096
     - 3,766,693
     - 27 s
     - no error
   * - ``pipe_one_asid``
     - Pipeline with the fence head register, the superpage array and side steps, one ASID, two
       fences of any kind (back-to-back fences, the filter full path)
     - 3,131,351
     - 12,799,476
     - 33 s
     - no error
   * - ``pipe_one_fence``
     - Pipeline with the fence head register, two ASIDs, one fence of any kind but a side step,
       no superpages (a single-page fence in a set that holds a translation it does not cover)
     - 3,391,497
     - 15,740,089
     - 39 s
     - no error
   * - ``pipe_side``
     - Pipeline at one set with the superpage array, two ASIDs, two single-page fences of this
       slice or of another (side steps beside lookups of either ASID)
     - 3,557,747
     - 14,974,945
     - 33 s
     - no error

Each counterexample configuration turns one rule off and passes only when Rumur reports the
counterexample that the findings below describe.

.. list-table::
   :header-rows: 1

   * - Configuration
     - Features
     - States
     - Rules fired
     - Time
     - Result
   * - ``abandoned_answer``
     - A marked walk without a result answers its core
     - 2,039
     - 5,058
     - 0 s
     - counterexample found
   * - ``held_request_fill``
     - Held requests are not judged by fences
     - 26,851
     - 85,782
     - 1 s
     - counterexample found
   * - ``released_context``
     - The walk context is freed before the A/D write response
     - 39,397
     - 153,287
     - 1 s
     - counterexample found
   * - ``no_starvation_guard``
     - The starvation guard is off
     - 148,259
     - 518,927
     - 2 s
     - counterexample found
   * - ``no_outstanding_mark``
     - A fence that enters during a stage-1 read is not recorded (with A/D updates)
     - 15,797
     - 48,929
     - 0 s
     - counterexample found
   * - ``leaf_size_4k``
     - A walk's superpage leaf is compared at 4 KiB (with A/D updates)
     - 73,541
     - 273,442
     - 1 s
     - counterexample found
   * - ``held_only_judged``
     - Requests are judged only while they have no walk
     - 764,445
     - 3,211,918
     - 10 s
     - counterexample found
   * - ``history_forgets``
     - A held request is judged by the newest fence only, with a history of one
     - 313,621
     - 1,254,197
     - 4 s
     - counterexample found
   * - ``gpa_at_leaf``
     - A guest-physical page is recorded when its G-stage leaf is consumed
     - 12,057
     - 34,434
     - 0 s
     - counterexample found
   * - ``gpa_size_4k``
     - A G-stage translation of unknown leaf size is compared at 4 KiB
     - 13,507
     - 38,221
     - 0 s
     - counterexample found
   * - ``nested_tlb_4k``
     - The nested TLB is cleared at 4 KiB
     - 5,619
     - 14,498
     - 1 s
     - counterexample found
   * - ``probe_leaves_hold``
     - A held miss moves into a free slot while its probe is out
     - 6,872
     - 19,081
     - 0 s
     - counterexample found
   * - ``probe_unjudged``
     - A probe answer is not judged by the fences applied since it was sent
     - 116,393
     - 454,774
     - 1 s
     - counterexample found
   * - ``probe_ready_full``
     - The request port opens while the probe is out although no slot is free
     - 51
     - 92
     - 0 s
     - counterexample found
   * - ``sweep_compare_at_b``
     - Pipeline, a sweep read compares with the filter in stage B
     - 1,268,995
     - 4,622,227
     - 10 s
     - counterexample found
   * - ``fill_without_bypass``
     - Pipeline, a fill does not see the fill ahead of it
     - 611,979
     - 2,068,892
     - 4 s
     - counterexample found
   * - ``fence_read_in_write``
     - Pipeline, a single-page fence may read its set in a fill's write cycle
     - 754,930
     - 2,575,376
     - 6 s
     - counterexample found
   * - ``marks_after_step``
     - Pipeline, the walk marks come one cycle after the fence step
     - 1,237
     - 2,137
     - 0 s
     - counterexample found
   * - ``fence_without_bypass``
     - Pipeline, a single-page fence does not see the fill ahead of it
     - 41,853
     - 128,586
     - 0 s
     - counterexample found
   * - ``one_write_cycle``
     - Pipeline, the head register may wait out only one write cycle
     - 23,825
     - 71,019
     - 0 s
     - counterexample found
   * - ``side_after_fence``
     - Pipeline, the lookup beside a side step is ordered after it
     - 22,260
     - 64,875
     - 1 s
     - counterexample found
   * - ``side_epoch_counts``
     - Pipeline, the answer epoch of the lookup beside a side step counts the step
     - 586
     - 805
     - 0 s
     - counterexample found
   * - ``side_with_completion``
     - Pipeline, a walk completion may share a side step's cycle
     - 19,425
     - 55,811
     - 0 s
     - counterexample found

The run ended with ``model: 45 passed, 0 failed`` and took 1,094 s, builds included. The
counterexample configurations stop at their first error, and with two checker threads the states
they explore before it differ from run to run.

What the models leave out
-------------------------

* There are two 4 KiB pages in one 2 MiB region, one per slice, in the configurations that name two
  pages. The others hold one page, which hashes to slice 0, and most of them run with one slice.
  That leaves out nothing, because a second slice without translations only delays phase 2, and the
  model may delay phase 2 anyway.
* Each L1 has one miss slot, one holding register and one entry, each slice one walk context.
  Stage-1 tables have at most two levels, and the stage-1 non-leaf cache one entry per slice. V=1
  walks have one VS-stage level, so the stage-1 walk cache is not used at V=1, and one G-stage
  level, so G-stage non-leaf PTEs never change and neither the G-stage non-leaf cache nor the
  clearing of stage-1 cache entries whose table came through a fenced G-stage leaf is modeled.
  Faults and AXI errors are absent, and every walk ends in a valid leaf.
* Each PTE has two versions (one edit), and runs accept one or two fences in all (four for the
  starvation guard). All translations use one ASID with no global bit, one VMID and no ASID
  domains. Other address spaces appear only as fences that cover nothing the model holds. V=0 and
  V=1 requests never meet in one configuration, and A/D updates are modeled at V=0 only.
* The model records every fence against a held request, so it never loses one. ``HISTORY`` set to
  one checks that the overflow rule is safe, and the ``history_forgets`` configuration shows what
  forgetting an older fence does. The depth of the RTL's history is not a parameter of the model.
* The message model does not model the answer epoch. An L1 discards every answer that a covering
  fence finds, held or still to come, a probe answer included, and never keeps one that the slice
  took after the fence. This restarts more misses than the RTL, so the models do not check that the
  L1's epoch comparison keeps only safe answers. Simulation asserts it. The pipeline model checks
  only that each answer epoch equals the number of acknowledgements sent before the answer.
* The probe configurations at one page run with one fence, and those at two pages with one core. A
  probe in its slice is judged by fences of all addresses only, which is exact while no fence leaves
  the history. The probe's network credit and ingress entry, and a reset with a probe in flight, are
  not modeled. Neither model has a reset.
* With one miss slot, at most one request at a time is taken under a probe, and the probe is
  always sent behind that one slot. The RTL can take a request into each of several slots that free
  while the probe is out, and a held miss that falls back then waits for whichever frees first. The
  cycle in which ready is low while a returned slot waits to be answered is not modeled, so the
  model also accepts requests then, and it takes a fresh probe answer and answers the core in one
  step.
* The slices' restart counts and the slice starvation flag are not modeled. The starvation bound is
  checked for the L1 slot's count only, which counts its discarded answers.
* The drain is one step. The memory accesses that cores drain are not modeled.
* Liveness in Rumur has no fairness. It shows that nothing is stuck, not that a slot is answered
  under an endless stream of fences, which is why the starvation guard has its own bound.
* The pipeline model has two sets of two ways, one filter entry, one walk and one tag per set, and
  a superpage array of two entries over one region. The superpage array has no page sizes, and every
  fence clears it by ASID. The model leaves out parity, MSHRs and their replays, the permission stage
  and the one-in-four guarantee for sweep reads. Its walk's leaf is its set or the superpage, so the
  leaf size and the outstanding-read record of the fence rules are checked in the message model only.
  A lookup's miss takes no MSHR, and walks start by a rule of their own, so the judging of a miss
  against the fence history is checked in the message model only.
* The pipeline model's fence head register is loaded by a rule of its own, which stands for the
  fence queue behind it. The queue's depth, the fence history entry and the walk-cache invalidates
  are not modeled. A single-page fence either names a set of the model or is a side step of a page
  that hashes to another slice, so the model stands for the owning slice and for the others. The
  model checks that the step, the marks and the count share one cycle, and the history and the walk
  caches are taken from that cycle by the architecture's rule.
* A single-page fence's clear of a way that fails parity, the splinter clear of an address
  HFENCE.VVMA (a side step's included) and the parity clear of the lookup beside a side step are not
  modeled. All of them only clear more. A range fence covers every set of the model, so a range over
  some of the sets only is not checked apart from the single-page fence.
* Nothing but the fence enters stage A while the head register is valid, except one lookup beside
  a side step, as the architecture states. An arbiter that let a superpage completion, which reads
  no set, pass a waiting fence is not checked, and ``side_with_completion`` shows that one beside a
  side step is unsafe.
* The fence broadcast tree is not modeled, nor is the one-cycle delay of the starvation flag through
  its hubs. In the message model a descriptor reaches each destination in one atomic step, and the
  sequencer counts each slice's and each L1's acknowledgements itself. The section below says why
  the results still hold for the RTL.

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
can apply. The first four changed the protocol, and their fixes are part of the specification. The
next two confirm rules the architecture already had. The last seven come from the fence precision
rules. One of them (a G-stage leaf of unknown size) shows a choice that the rules leave open and
that must be made one way, and the other six confirm a rule by turning it off. The two subsections
that follow hold the findings of the fence head register and of the side step and the probe. Each
entry names the directed test that applies its stimulus, where one does.

Abandoned walk answers its core
  A walk is marked while it is still reading, then finds a leaf with A clear. It may no longer issue
  the A/D update, so it has no valid result, yet it answers its primary. Phase 2 of the marking
  fence waits for every slice, so the answer can reach the L1 first, and the L1 answers its core
  with a translation that no walk produced. The fix is that a marked walk answers nobody and its
  primary replays as a nofill request.

  To reproduce it, enable menvcfg.ADUE and make a leaf PTE with A clear. Give the memory model a PTE
  read latency of about 50 cycles. Core 1 loads from the page. Once its walk has issued the leaf
  read, core 0 issues SFENCE.VMA for that address and ASID. Keep a second slice busy (for example
  with ASID-wide sweeps from other fences) so that its phase-1 acknowledgement comes late. Core 1
  must get exactly one response, which is the valid translation, and memory must show A set before
  it. The top-level test ``top_model_abandoned`` applies this stimulus at five fence offsets.

Request held in the slice refills a recycled ASID
  A miss is sent with nofill=0 before its core leaves the address space. It waits in the slice (for
  an MSHR, or for a walker) while the operating system recycles the ASID for new page tables and
  fences it. Phase 1 marks walks only, so the walk that starts later is unmarked and fills the L2
  with a translation of the old page tables under the recycled ASID. After the fence is done, the
  new process hits it. The fix is that every miss carries its L1's fence epoch, and a completion whose epoch is
  older than the slice's count of phase-1 operations fills nothing. The precise rule that replaced
  this one still catches the case, because the recycling fence covers all addresses of the ASID, and
  ``held_request_fill`` still finds it when held requests are not judged at all.

  To reproduce it, set the memory latency to 200 cycles and keep all 16 MSHRs of slice S busy with
  misses from cores 2 to 7 on other pages. Core 0 runs ASID 5 with root R0 and loads from page P,
  which hashes to slice S, so the miss waits in its ingress entry. Core 0 then switches to another
  ASID. Core 1 builds new tables R1 that map P elsewhere, issues SFENCE.VMA for ASID 5 and waits for
  done. Core 1 then switches to ASID 5 with root R1 and loads from P. The response must carry the
  PPN from R1. The top-level test ``top_model_held_refill`` applies this stimulus with cores 0 and 1
  in one ASID domain, and checks P again from both cores once the held request is answered.

Walk context released before the A/D write completes
  A walk receives the read data of its AtomicCompare, completes and frees its context while the
  write response is still outstanding. A fence that enters next finds no walk to mark, so its
  settle does not wait, and the fence is done before the write completes. The fix is that the walk context
  stays allocated, and can be marked, until both the read data and the write response have
  returned.

  To reproduce it, make the memory model return the AtomicCompare read data at once and the write
  response 100 cycles later. Core 1 stores to a page whose leaf has D clear. As soon as core 1 is
  answered, core 0 issues SFENCE.VMA for that page. The fence's done must come after the write
  response. The top-level test ``top_model_released_ctx`` applies this stimulus to A and D updates
  of single-stage and VS-stage leaves.

Sweep read compared with the filter too early (pipeline model)
  A sweep read compares its ways with the filter in stage B, but the sweep pointer advances in stage
  C. A fence that installs its filter entry in stage C in the same cycle is missed by the read, yet
  the read advances the pointer past its set, which then counts as swept for the new entry. Stale
  entries of that set survive the whole lap, and lookups to it are not blocked. The fix is that a sweep read
  compares and clears in stage C.

  To reproduce it, fill a translation of ASID 2 in set X. Start an ASID-wide fence for ASID 1 so
  that a sweep is running. Issue an ASID-wide fence for ASID 2 at each cycle offset from 0 to 7
  after a sweep read of set X enters the pipeline, and after each fence is done load from the ASID 2
  page. Every load must miss in the L2 and return a fresh walk. The top-level test
  ``top_model_sweep_race`` applies this stimulus. It sees the sweep reads through a probe bound to
  the sweep engine's ports, and it fences at 16 cycle offsets after the read of set X-4, since the
  fence's own entry into the pipeline cannot be seen at the ports. It moves the page before each
  fence, so a stale hit returns the old page.

Fill without bypass holds a translation twice (pipeline model)
  Two fills of one translation one cycle apart both miss each other in stage B and take two ways.
  This confirms the architecture's rule that a fill's match covers fills still in the pipeline, in the valid
  bits and in the tags, since the tags that stage B compares were read in stage A, before the older
  fill's write. It is the same case as the superpage fill of the design review.

  To reproduce it, load from two 4 KiB pages of one fresh 2 MiB page from two cores so that both
  walks complete in adjacent cycles. Then check that a lookup of the page matches one entry only.
  The top-level test ``top_merge`` issues the two loads from the two sides of one core.

Slot marked without limit (starvation guard off)
  Without the guard, fences accepted one after another mark the same slot again before its resend
  returns, without bound. With the guard, a slot is marked at most the limit plus the fences already
  accepted. This confirms the starvation guard.

  To reproduce it, let one core miss on slow memory while the other seven issue address fences back
  to back. The missing core must be answered, and no fence may be accepted while fence_starve is
  high. The top-level test ``top_model_starve`` applies this stimulus. Since fence_starve is not a
  port, it counts the walks of the miss in the memory model's log by the read of its root PTE and
  checks that the miss is restarted at most eight times plus once per core. It sees the guard at the
  fence ports, as a core that presents a fence with none of its own in the block and is not ready,
  and checks that the guard rises once the miss has been restarted eight times and not before its
  eighth walk.

G-stage translation of unknown size compared at 4 KiB
  A V=1 walk starts the G-stage translation of G0, the guest-physical page that holds its VS table,
  records G0 and issues the G-stage leaf read. The read returns the old leaf, a superpage over G0 and
  G1. While it is outstanding, the hypervisor remaps that superpage and issues HFENCE.GVMA for G1,
  another address inside it. The walk's leaf size is not yet known, so a 4 KiB compare of G0 with G1
  leaves it unmarked. It reads its VS-stage leaf through the old host page, fills the L2 and the
  nested TLB, and after done the other core hits the L2 with that translation. The rules say to
  compare at the G-leaf size, which a walk cannot know until the leaf returns. The fix is to compare a
  G-stage translation whose leaf has not returned at the largest G-leaf size it can still find,
  which is the reach of the G-stage level it has reached (the model takes the largest size), or to
  record the address HFENCE.GVMA fences that enter while its G-stage read is outstanding and judge
  them at the size of the leaf that returns, as stage-1 reads are judged. The model shows both safe
  (``gstage_super`` and ``gstage_return``), and a 4 KiB compare unsafe (``gpa_size_4k``). The
  microarchitecture (section Shootdown sequencer) states the reach rule that the walker uses.

  To reproduce it, set hgatp to Sv48x4 with a 2 MiB G-stage leaf that maps guest-physical
  0x8000_0000 to host page H0 and holds the guest's VS-stage leaf table at 0x8000_0000. Make G-stage
  leaf reads take about 100 cycles. Core 1 (V=1) loads from a guest virtual page whose VS-stage leaf
  lies in that table. While the G-stage leaf read of 0x8000_0000 is outstanding, core 0 copies the
  table to host page H1 with that VS-stage leaf pointing to another guest page, rewrites the 2 MiB
  G-stage leaf to H1 and issues HFENCE.GVMA for guest-physical 0x8010_0000 with a page count of one.
  After done, core 0 (V=1, same VMID and ASID) loads from the same guest virtual page. Its response,
  and core 1's if it comes after done, must carry the translation through H1. The top-level test
  ``top_model_gpa_size_4k`` applies this stimulus with the fence 1 and 60 cycles after the G-stage
  leaf read's address, and each read takes its data when its address is accepted, so the read in
  flight returns the old leaf. It also checks that a walk after the fence reads the G-stage leaf
  again before core 1 is answered, and that core 1's I side gets the translation through H1 after
  done.

Fence not recorded while a stage-1 read is outstanding
  A walk issues its leaf read, and an address SFENCE.VMA for the page enters the slice while the read
  is outstanding. If the fence is not recorded there, the walk holds no leaf yet and is not marked.
  The fence record of the miss still refuses the fill, but the leaf has A clear, so the unmarked walk
  issues its AtomicCompare. The settle report does not wait for an unmarked walk, and the fence is
  done before the write response. This confirms the rule that a fence which enters while a stage-1
  read is outstanding marks the walk when the read returns an overlapping leaf
  (``no_outstanding_mark``). Without A/D updates the fence records alone keep the data correct.

  To reproduce it, enable menvcfg.ADUE and make P's 4 KiB leaf have A clear. Give the memory model a
  PTE read latency of about 100 cycles and an AtomicCompare write response 100 cycles after its read
  data. Core 1 loads from P. Once its walk has issued the leaf read, core 0 issues SFENCE.VMA for P.
  The fence's done must come after the write response, or the walk must issue no AtomicCompare and
  core 1 must be answered by a walk that starts after the fence. The top-level test
  ``top_model_no_outstanding_mark`` applies this stimulus with the fence 1, 40 and 80 cycles after
  the leaf read's address. It pairs each AtomicCompare of the leaf in the memory model's log with
  the leaf read it follows. When that read began before the fence, done must come after the write
  response, and otherwise a leaf read after the fence must come before core 1's answer. Memory must
  hold A before that answer.

Fences judged only while a miss has no walk
  A miss from the old address space takes a walker before its ASID is recycled. The recycling fence
  marks the walk, and its primary replays its lookup. If the slice judged only the requests that had
  no walk when the fence entered, the replay carries no record of that fence, walks the old root and
  fills the L2 under the recycled ASID, and after done the new process hits it. This confirms the
  rule that every MSHR entry is judged against every fence since its request epoch, walking or not
  (``held_only_judged``). Replaying the primary as a nofill request, as the architecture states for
  a marked walk, also closes the case.

  To reproduce it, apply the held-refill stimulus above, with free MSHRs and slow memory, so that
  core 0's miss has taken a walker and has its leaf read outstanding when the recycling fence
  enters. The top-level test ``top_model_held_only_judged`` applies this stimulus at 200 cycles of
  memory latency. The held miss must be answered once from its own tables, by a walk that reads the
  leaf after the fence. Then core 1 and core 0, under the recycled ASID, must each get the new page
  on a load and a fetch of P, and core 1's load must walk the new tables.

Superpage leaf compared at 4 KiB
  A walk of page P0 reads the top-level PTE, which is a superpage leaf over P0 and P1 with A clear,
  and issues its AtomicCompare. An address fence for P1 is accepted and enters slice 0 while the
  write is outstanding. A compare of P1 with the walk's own 4 KiB page leaves the walk and its
  AtomicCompare unmarked, so the settle report does not wait, and the fence is done before the write
  response. The fence records of the miss keep the superpage out of the L2, and the L1 compares its
  answer at the answer's size, so without A/D updates the data stay correct. This confirms the rule
  that a walk is marked by its leaf at the leaf's size (``leaf_size_4k``).

  To reproduce it, enable menvcfg.ADUE and map a 2 MiB leaf at 0x4000_0000 with A clear. Give the
  AtomicCompare write response a delay of about 100 cycles. Core 1 loads from 0x4000_0000. Once the
  walk has issued its AtomicCompare, core 0 issues SFENCE.VMA for 0x4010_0000, a page that hashes to
  another slice. The fence's done must come after the write response. The top-level test
  ``top_model_leaf_size_4k`` applies this stimulus to a load and to a store. The read data comes
  after 50 cycles and the write response 100 cycles after it, so the fence enters while the walk
  still holds its leaf. Besides done after the write response, a walk after the fence must read the
  leaf again before core 1 is answered, and both pages must then return the superpage.

Held miss judged by the newest fence only
  A miss is held in its slice while the operating system recycles its ASID with a fence of all
  addresses, and a fence of another address space follows. A slice whose history holds one fence and
  that judged the miss by the fences it still holds would let the walk fill from the old root. This
  confirms the rule that a miss older than the slice's fence history is stale
  (``history_forgets``).

  To reproduce it, apply the held-refill stimulus above, with more SFENCE.VMA fences of another ASID
  than the slice's fence history holds, issued after the recycling fence and before the held miss
  takes a walker. The top-level test ``top_model_history_forgets`` issues 40 such fences, eight
  more than the history holds, from every core. It runs once with the miss in its ingress entry
  while six cores fill every MSHR of the slice, and once with the miss in an MSHR while four slow
  walks from core 0's I side hold every walker. The memory model's log must show the held miss's
  first PTE read after the last of those fences is done, and the checks of
  ``top_model_held_only_judged`` follow.

G-stage page recorded when its leaf is consumed
  A walk's G-stage leaf read of G0 is outstanding when the hypervisor remaps G0 and an HFENCE.GVMA for
  G0 enters. A walk that records the guest-physical page only when it consumes the leaf is not
  marked, and it answers from the old mapping after done. This is the first case of the later
  review in the design review document (section Later review: fence precision under load), and it
  confirms the rule that the page is recorded when its translation starts
  (``gpa_at_leaf``).

  The top-level test ``top_fence_gvma_leaf_inflight`` applies the stimulus of that review case, with
  the G-stage leaf read in flight at the fence.

Nested TLB cleared at 4 KiB
  A walk fills the nested TLB with a G-stage superpage over G0 and G1. The hypervisor remaps the
  superpage and issues HFENCE.GVMA for G1. A 4 KiB compare with the page the entry was filled for
  (G0) keeps it, and the next walk reads its VS table through the old host page. This is the second
  case of that review and confirms the compare at the G-leaf size (``nested_tlb_4k``).

  The top-level test ``top_fence_gvma_superpage`` applies the stimulus of that review case, with a
  G-stage superpage fenced at another offset.

Findings of the fence head register and exact clears
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pipeline model with the fence head register and the set-read single-page fence found the four
cases below. The first three confirm a rule of the revised pipeline by turning it off. The fourth
shows that the head register can wait out two write cycles, which the phase-1 budget of the
microarchitecture (section Shootdown sequencer) counts.

Single-page fence reads in a fill's write cycle (pipeline model)
  A walk fills page P into way 0 of set S1. A second walk fills page Q, of another ASID, into way 0
  of set S2 one cycle later. A single-page fence of P reaches the head register, and its step enters
  stage 1 in the write cycle of Q's fill. The single-port macros take the write address, so the fence
  compares the words of S2 with the valid bits of S1, finds no way of its ASID and clears nothing. A
  later lookup of P hits the old entry. This is the first case of the latest review in the design
  review document (section Later review: fence marks from a register and exact single-page
  invalidates), and it confirms the rule that a fence's set read never enters a fill's write cycle
  (``fence_read_in_write``).

  To reproduce it, cache P in the L2 and let a walk of Q, a page of the same slice in another set,
  complete so that its fill writes its way in the cycle the fence's step reaches stage 1. Issue a
  single-page SFENCE.VMA of P at every offset around that write cycle and load P after each done.
  Every load must miss the L2 and walk. The top-level test ``top_exact_fill_offsets`` applies this
  stimulus at every offset, the write cycle included.

Walk marks one cycle after the fence step (pipeline model)
  A walk of page P runs when a single-page fence of P enters stage 1 from the head register. If the
  marks reach the walk one cycle after the step, the walk's completion can enter stage 1 in that
  cycle, behind the fence's clear and still unmarked, and fill the translation the fence covers. A
  later lookup of P hits it. This confirms the rule that the marks, the count and the step come from
  the head register in one cycle (``marks_after_step``).

  To reproduce it, apply the stimulus above with P's own walk completing in the cycle after the
  fence's step. The assertion of the L2 pipeline checker that a fence marks walks in its stage-1
  cycle checks the rule in every simulation. The top-level test ``top_model_marks_after_step``
  remaps P after its leaf read has taken the old PTE and fences P at every offset from 8 cycles
  before the read's R beat to 8 after it. The fence step is not visible at the block's ports, so the
  test watches the ports of the slice's pipeline (the walk completion handshake and the mark pulse)
  and of its fence queue (the step handshake). It counts the offsets at which P's completion enters
  stage 1 in the cycle after the step and fails if there are none. At every offset the mark pulse
  must come in the step cycle, a completion taken after the step must be marked and one taken
  before must not, and no step may fall in a write cycle. After done a load of P from a side that
  never held it must return the new mapping and walk again, unless a walk of P that began after the
  fence could have refilled the L2.

Single-page fence without the fill bypass (pipeline model)
  A fill of page P enters stage 1 one cycle ahead of a single-page fence of P. The fence reads its set
  before the fill writes it, so without the bypass that lookups use it finds no covered way and leaves
  the fill's entry valid, although the fill was built from the page tables before the fence. A later
  lookup of P hits it. This confirms the rule that a fence judges the fills ahead of it through the
  lookup bypass (``fence_without_bypass``).

  To reproduce it, apply the first stimulus with the fill of P itself one cycle ahead of the fence's
  step, after P's PTE has been changed. The top-level test ``top_model_fence_without_bypass``
  applies the stimulus of ``top_model_marks_after_step`` and counts instead the offsets at which P's
  completion, an unmarked fill of the old page, enters stage 1 one cycle before the step, so that
  its write cycle comes after the fence's set read. It fails if there are none, and makes the same
  checks after done.

Head register waits out two write cycles (pipeline model)
  Two walk completions enter stage 1 in consecutive cycles, and a fence reaches the head register in
  the next cycle. No fill enters while the register is valid, but both write cycles fall on it, so its
  step enters stage 1 two cycles late (``one_write_cycle``). With the register's own cycle, phase 1
  of a fence takes up to three cycles more than a step taken straight from the queue.

  To reproduce it, let two walks of one slice complete back to back under ``top_perf_fence`` and
  issue a single-address fence in the cycle after the second completion. The fence's time then
  includes both write cycles. The top-level test ``top_model_one_write_cycle`` runs the load of
  ``top_perf_fence`` (every port misses its L1 once per 20 cycles on pages held in the L2, and core
  c drains in 4 + 2c cycles). Two ports walk two pages of slice 0, and a single-page SFENCE.VMA of a
  page that slice holds is accepted at every offset from 10 cycles before the second leaf read's R
  beat to 6 after it, in two passes, after four fences without walks that give the baseline. The
  test watches the same unit ports as ``top_model_marks_after_step`` and the enables of the slice's
  way macros. It counts the fences whose head register waited two cycles, both write cycles, behind
  completions taken in consecutive cycles, and fails if there are none. Every wait must be a write
  cycle and no fence may wait more than two. For each counted fence, phase 1 in the slice (from the
  descriptor to the acknowledgement) must take the baseline plus two cycles, the fence's time from
  presentation to done must be at least the baseline plus two, and it must stay within 32 cycles
  beyond the slowest drain. The test reports the worst such time as
  ``two_write_cycles_single_fence_latency_minus_drain``.

Findings of the side step and the probe
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The pipeline model with side steps and the superpage array, and the message model with the probe of
the holding register, found the six cases below. Each confirms a rule of the side step or of the
probe by turning it off.

Lookup beside a side step ordered after it (pipeline model)
  A superpage of ASID A is in slice S's superpage array (in the trace its fill entered stage 1 one
  cycle ahead of the step), and a single-page fence of ASID A names a page inside it that hashes to
  another slice. In slice S the fence takes a side step, and a lookup of the superpage enters stage 1
  beside it. If the lookup were ordered after the step, its answer epoch would count the fence while
  it still searched the superpage array before the step's clear. It hits the superpage that the step
  clears, and the L1 keeps the answer as one that follows the fence. This confirms the rule that the
  request beside a side step is ordered before it in every respect (``side_after_fence``).

  To reproduce it, let core 0 put a 2 MiB page into the L2 from a page of slice S, remap it, and
  issue a single-page SFENCE.VMA of another page of it that hashes to another slice. Offer a lookup
  of the superpage to slice S at every offset around the step there. An answer may carry the old page
  only before done, and every request after done must get the new page. The top-level test
  ``top_fence_step_same_cycle_lookup`` applies this stimulus at offsets from 8 cycles before the
  step to 8 after, and ``top_fence_step_superpage_fill_race`` moves the superpage's fill around the
  step.

Answer epoch that counts a side step (pipeline model)
  A lookup enters stage 1 beside a side step and takes its answer epoch from the fence count after
  the step, while its answer still leaves ahead of the step's acknowledgement. The epoch then counts
  one acknowledgement more than the slice has sent. The L1 would keep an answer read before the
  fence's clears as one that follows the fence. This confirms the rule that the answer of the request
  beside a side step does not count the step (``side_epoch_counts``).

  The stimulus of ``side_after_fence`` reproduces it, and ``top_fence_step_same_cycle_lookup``
  applies it.

Walk completion beside a side step (pipeline model)
  A walk of a superpage that covers the fenced page completes in slice S when the side step of that
  fence enters stage 1 there. If the completion shared the step's cycle, the step's mark would not
  reach it, because the walker presents the mark from its register, and the step's superpage clear
  would not see it, because the match reads the flops before the fill writes them. The superpage is
  filled after the fence and a later lookup hits it. This confirms the rule that no walk completion
  shares a side step's cycle (``side_with_completion``).

  To reproduce it, let core 0 walk a 2 MiB page from a page of slice S, remap the superpage after
  the leaf read, and issue a single-page SFENCE.VMA of another page of it that hashes to another
  slice, so that the step in slice S falls at every offset around the cycle in which the walk's
  completion is offered. After done every request must get the new page. The top-level test
  ``top_fence_step_superpage_fill_race`` applies this stimulus from 15 cycles before that cycle to
  15 after, for a 2 MiB and a 1 GiB page.

Held miss leaves the holding register while its probe is out
  Every miss slot of a side holds a walk, and the held miss is sent as a probe. One walk answers and
  frees its slot while the probe is out. If the held miss moved into that slot, the holding register
  would be free when the probe's answer arrives, and the answer would land in a register that no
  longer waits for it, or be taken for the next miss held there. This confirms the rule that the held
  miss stays in the holding register while its probe is out (``probe_leaves_hold``).

  To reproduce it, hold the four slots of one side with walks, send a fifth miss that probes, and
  time the last PTE read of one walk so that its slot frees in each cycle from the probe's send to
  its answer. The fifth request must be answered exactly once, and a request held after it must get
  its own page. No top-level test applies this stimulus at every cycle of that window.

Probe answer not judged by fences
  A probe hits the L2 on page P. Before the L1 takes the answer, the second agent remaps P and an
  address fence of P passes phase 2. If the L1 did not judge the probe's answer against the fences
  applied since the probe was sent, the core would get the old page after done. This confirms the
  rule that a probe answer is judged exactly as a slot's answer (``probe_unjudged``).

  To reproduce it, hold the four slots of one side with walks, let the fifth miss probe a page held
  in the L2, and issue a single-page SFENCE.VMA of that page after a remap at offsets around the
  probe. An answer from done on must carry the new page. The top-level test ``top_probe_fenced``
  applies this stimulus with the fence from 10 cycles before the fifth load to 10 after.

Request port opened by the probe alone
  Every miss slot of a side is taken, and the held miss is sent as a probe. If the request port
  opened while the probe is out whether or not a slot is free, a new miss accepted with every slot
  taken would be written into the holding register over the held miss. The held miss would never be
  answered, and the probe's answer would go to the new request. This confirms the rule that only a
  slot that frees while the probe is out opens the port (``probe_ready_full``).

  To reproduce it, hold the four slots of one side with walks, send a fifth miss that probes, and
  present a sixth request that misses the L1 while the probe is out and no slot is free. Ready must
  stay low until a slot frees, and the fifth and sixth requests must each be answered exactly once,
  with their own pages. The ready watch of ``top_probe_miss_then_walk`` fails when ready is high
  while five misses are outstanding, and the L1 checker's ``a_ready_low_while_held`` asserts in
  every simulation that ready is low while the holding register is full, unless the probe is out
  and a slot is free.
