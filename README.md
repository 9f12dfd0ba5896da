# Desenzano-TLB

Desenzano-TLB is the address-translation subsystem of an eight-core RISC-V cluster whose hypervisors
and guests run Sv48. Each core has a private ITLB and DTLB. Misses go to a 4,096-entry L2 TLB in four
hashed slices, each with four nested page walkers, walk caches and its own AXI4 master that sets A/D
bits by AtomicCompare. A hardware shootdown network retires SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA
across the cluster in bounded time.

```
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
```

## Release

The last release is 1.0, whose RTL is that of commit 98e8c0d. Since then the RTL has gained Sv57
and Sv57x4, the fence precision under A/D updates described in the architecture document, a lookup
of the L1 holding register's miss as a probe, a side step that lets requests pass single-page fence
steps in the slices the page does not hash to, L1 answers in the cycle of a fence that cannot
restart them, a fix to the order in which the two stages' Svpbmt types apply, and a fix that
applies sstatus.MXR at the G stage to the explicit access only, never to the G-stage check of a
VS-stage PTE read. These changes are
not yet a release, so the VERSION register (offset 0x004) still reads 0x00010000, major version 1
and minor version 0, as rtl/include/dz_defs.vh and the register header sw/dz_tlb_regs.h give. The
measured results below say which figures come from the release 1.0 RTL and which from the current
RTL, and name the commit of each. The known issues list every figure that is missed, with its best
value, and every sign-off run that has not been made on the current RTL.

## Features

| feature | what is built |
| --- | --- |
| L1 TLBs | per core a 32-entry ITLB and a 48-entry DTLB, fully associative over 4 KiB, 64 KiB NAPOT, 2 MiB, 1 GiB, 512 GiB and 256 TiB pages, one-cycle hits back to back, four misses outstanding plus a holding register whose miss is looked up in the L2 once as a probe while the four wait, hit-under-miss, one-cycle invalidate by match, and a returned miss answered in a fence cycle unless that fence restarts it |
| request network | 16 ports to 4 slices, hashed slice select, two credited ingress entries per port and slice, oldest-first arbitration by age matrix |
| L2 TLB | per slice 256 sets by 4 ways in single-port SRAM macros behind a wrapper (a 256x128 and a 256x34 macro per way), a 32-entry superpage array, parity that invalidates and forces a rewalk |
| miss handler | 16 MSHRs per slice, merging across cores within an ASID domain, replay however a walk ends |
| walkers | four per slice on one datapath, Sv39, Sv48 and Sv57, and Sv39x4, Sv48x4 and Sv57x4 with the full nested walk of up to 35 PTE reads, Svnapot, Svpbmt, Svadu by AtomicCompare with retry |
| walk caches | per slice a 32-entry stage-1 non-leaf cache, a 32-entry G-stage non-leaf cache and a 64-entry nested TLB, keyed by the roots they were read under |
| shootdown | SFENCE.VMA, HFENCE.VVMA and HFENCE.GVMA by address, range, ASID, VMID or all, sent as an ordered stream in three phases (slices, L1s, drain) over a registered hub tree, with A/D settle that waits only for the AtomicCompares of walks a fence covers, a starvation guard, walks in flight stopped from filling by per-walk marks, single-page fences that clear only the L2 ways and L1 entries they cover and let a new request pass beside their step in the slices the page does not hash to, and ranges of up to 16 pages cleared in one step |
| sweeps | per-slice set sweeps with a four-entry pending-invalidation filter |
| control | per-core context registers with ASID domains, APB4 registers, counters, parity log, register header in sw/ |
| build options | `HYP_EN`, `SVADU_EN`, `SVNAPOT_EN` and `PARITY_EN`, each removable |

## Documents

| document | content |
| --- | --- |
| doc/interface.rst | ports, protocols, registers, error cases and ordering rules |
| doc/architecture.rst | units, pipelines and budgets |
| doc/design_review.rst | failing cases found in the architecture before design work, their fixes and the tests that cover them |
| doc/protocol_models.rst | the Rumur models of the fence, fill and drain protocol |
| doc/test_plan.rst | tests, cover points, formal properties, gate-level runs and mutants |
| sw/dz_tlb_regs.h | register header for software |

## Repository

| folder | content |
| --- | --- |
| rtl/ | Verilog-2005 RTL, one module per file, and the file lists (rtl/dz_top.f, rtl/builds/*.f) |
| dv/ | bound checkers, unit testbenches, reference model, BFMs, top-level testbench, cover modules, formal harnesses, gate-level testbench, mutant table, test inputs |
| model/ | Rumur protocol models |
| syn/ | synthesis and layout configuration for ASAP7 |
| scripts/ | build, test, coverage, mutant and flow-report scripts |
| sw/ | register header for software |

## Building and testing

You need Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys and Python 3 on your PATH. The
test scripts use ccache in build/ccache when it is installed. `make isa` also needs
gcc-riscv64-unknown-elf, device-tree-compiler and the PyPI package `spike`, which ships a simulator
binary and stands in for Spike because Debian does not package it. `make model` needs the Debian
package rumur. `make synth`, `make pnr` and `make gate` need the OpenROAD flow scripts with the ASAP7
platform (`ORFS` for syn/Makefile and `FLOW_HOME` for `make gate`, both defaulting to /opt/orfs/flow),
and `make gate` also needs Icarus Verilog.

| command | what it does | in CI |
| --- | --- | --- |
| `make lint` | Verilator `-Wall` and slang on the default build, on each build with one option removed and on the reduced layout build | yes |
| `make test` | every unit test and every top-level test of dv/tb/tests.txt, ending with `test: N passed, M failed` | no, CI runs `make coverage` instead |
| `make coverage` | the same tests on coverage builds, then line, branch and cover-point coverage of rtl/ against dv/cover/goals.txt | yes |
| `make elab` | Yosys elaboration of the default build and of the reduced layout build, which must find no latch, combinational loop, undriven or multiply driven net | yes |
| `make isa` | the reference model against Spike on 553 single-stage and two-stage cases, Sv57, Sv57x4 and MXR at both stages included | yes |
| `make formal` | the bounded SymbiYosys proofs of the L1 TLB and one L2 slice with their reachability covers | yes |
| `make mutants` | the 30 rows of dv/mutants/mutants.tsv, for every unit whose unit tests passed in the last test run | yes |
| `make rule-faults` | the deliberate one-line faults of dv/mutants/rule_faults.tsv, each removing one fence rule, applied alone to a copy of rtl/ and run against the top-level test that must fail on it (`ID=R001` runs one row) | no |
| `make formal-mutants` | each proof of `make formal` against the deliberate bug it must catch | no |
| `make formal-deep`, `make formal-deep-mutants` | the deep slice fence proof and the exact clear proof with their covers, and their deliberate bugs | no |
| `make regress` | the seeds of dv/tb/regress.txt | no |
| `make perf-live` | the live fence measurements of dv/tb/perf_live.txt at eight cores and four slices, each a few hundred thousand to a few million cycles | no |
| `make model` | the Rumur protocol models, 22 configurations that must pass and 23 deliberate counterexamples | no |
| `make synth` | synthesis of the full block with the unit hierarchy kept, then timing before placement at the slow and fast corners and a table of each unit's cells and worst paths | no |
| `make pnr` | layout of the reduced build unit by unit, described below | no |
| `make -C syn synth-pnr`, `make -C syn synth-slice`, `make -C syn synth-unit UNIT=... PARAMS=...` | timing before placement of the reduced build, of one full-size slice and of one unit | no |
| `make -C syn pnr-unit UNIT=... PARAMS=...`, `make -C syn pnr-check` | layout of one unit from the same configuration and SDC, and the check of every unit of `make pnr` | no |
| `make gate` | gate-level runs of the synthesized reduced build, ending with `gate: N passed, M failed` | no |

`make test FILTER=regex` runs the tests whose names start with a match. `JOBS` sets how many tests
run at once and `BUILD_CORES` how many compile jobs the builds share, both defaulting to the number
of cores. Top-level tests run at eight cores and four slices (`default`), at one core and one slice
(`c1s1`), at two cores and two slices (`c2s2`), and with each build option removed at two cores and
two slices, as dv/tb/configs.txt lists with the C++ optimization level of each.

Each top-level build compiles only the tests that dv/tb/tests.txt, dv/tb/regress.txt or
dv/tb/perf_live.txt run on its configuration, and a test that is not compiled in fails. To run
another test on a configuration, you add its line to one of the lists or name it to
dv/tb/run_top.sh. Every build keeps tasks and functions as calls, and every RTL task and function
takes what it reads as its arguments, for the reason the test plan gives (section Simulation
builds). No lint rule checks this, so it holds by reading.

`bash .ci/run` runs what CI runs on a clean clone. It starts `make coverage` and `make formal` at
normal priority and `make lint`, `make elab` and `make isa` beside them at a lower priority, then
`make mutants` once every unit test has a result. Each stage's log is printed whole when the stage
ends, with its time, and the last lines give every stage's status. A failed stage fails the run.
A test listed with its reason in dv/known_failing.txt is reported as known failing and does not
fail its stage.

`make pnr` lays out the reduced two-core, two-slice build of rtl/builds/pnr.f unit by unit, because
that build is 356,537 cells before placement (commit 7cf6408). That build also reduces each L1 TLB to 8 entries and,
per slice, the superpage array to 4 entries, the MSHRs to 4, the two non-leaf walk caches to 4
entries each, the nested TLB to 8 and the filter to 2. The units are the L2 pipeline with its eight
set-array macros (four on the release 1.0 RTL), the walker with its walk caches, the request network, the L1 TLB, the MSHR file,
the fence tree with the sequencer, the memory port, the control block and the sweep engine, each at
its size in that build. All of them use syn/config.mk and syn/constraints.sdc, and
scripts/flow_check.py checks each one. Three units are laid out at once (`PNR_JOBS`), each with one
OpenROAD thread. Detailed routing of an L2 pipeline takes about 20 GB, so on a machine of 24 GB the
pipelines are laid out one at a time with nothing else beside them, as `make -C syn
pnr-unit-dz_l2_pipe_0 INCLUDE_UNITS=1` after `make pnr` has written the unit list.

scripts/flow_check.py checks each synthesis or layout run and prints a table of its figures, which
`make pnr` keeps in build/syn/pnr_figures.txt. Besides cells and slack, the table counts the paths
from an input port through a unit to an output port. Such a path gets only 40% of the period inside
the unit, because each port gives 30% to the logic outside, and in the assembled block it chains
with the paths of the units around it. `io paths` is the number of input and output port bit pairs
joined by a timed path, other than from the reset, and `io WC` and `io BC` are the worst setup slack
of those paths at each corner (`-` when there are none). `rst paths` counts the outputs that the
reset reaches, which is by design, because no port accepts a transfer while the logic behind it is
in reset. The timing report lists the 50 worst pairs of buses and the 50 worst bit pairs, each
marked `logic`, `buffers` (buffers and inverters only) or `wire`, and such paths count whether or
not they pass through logic. A port path does not fail the check by itself, since a negative slack
already fails the setup figure, but a missing or unreadable port path section does. Before placement
the reset net is not buffered, so the slack of its paths is not a sign-off figure there.

`make gate` remakes the reduced build's netlist with `make -C syn synth-pnr` when the netlist is
missing or older than rtl/. `GATE_JOBS` sets its C++ compile jobs (default 4), and `GATE_CPUS`, when
set, the cores it runs on.

## Verification

Every unit has a testbench of its own in dv/unit/ (the fence hubs are tested in the shootdown
testbench). At the top level, dv/tb/tb_top.sv drives the block with task-driven core BFMs, an AXI
memory BFM with AtomicCompare, a PTE-editing second agent and an APB BFM. Expected values come from
one transaction-level reference model (dv/model/dz_ref_pkg.sv), and a scoreboard checks every
response against a walk of the page tables, every AtomicCompare, exactly one response per request
and the fence contract. Bound checkers in dv/checkers/ carry the concurrent assertions of every unit
and are bound in every RTL simulation.

CI runs directed tests of normal translation, the registers, every corner case of the
requirements, the cases of the design review that a directed test covers (the others are covered by
`make perf-live`, `make synth` or a formal proof, as the review says) and the counterexamples of the protocol models, the
latency measurements and shortened live fence runs at two cores and two slices. It also runs random
tests at the default build, at one core and one slice and on each build with an option removed. The
random test draws requests over ten address spaces, Sv57 and Sv57x4 among them, with every page size in both stages, AXI
errors, PTE edits racing AtomicCompares, APB traffic, fences and resets in mid-traffic. `make
regress` runs more seeds, and `make perf-live` the full live fence runs at eight cores. The test plan
lists every test, its knobs and its cover points.

`make formal` proves at small sizes, on the L1 TLB and on one L2 slice, that no response carries a
translation covered by an acknowledged fence, including one from a walk in flight, that every
response answers exactly one open request, and that a request is answered within a stated bound
(for the slice, on walks of one read with no merged miss, as the known issues say).
Every proof is bounded and states its depth, and each has reachability covers and a deliberate bug
that must make it fail. Two deeper slice proofs on cut harnesses run in `make formal-deep`. The same
properties run as concurrent SVA in every top-level RTL simulation. The test plan (section Formal
properties) gives each proof's engine, depth, assumptions and reach.

`make isa` checks the reference model's results and fault causes against Spike on the same
page-table images. The Rumur models check the fence, fill and drain protocol at two cores, and the
protocol models document says what they found and what they leave out. `make gate` checks the
synthesized netlist of the reduced build in Icarus from unknown state and with nine top-level tests
in Verilator, and dv/mutants/mutants.tsv holds the 30 one-line RTL mutants of `make mutants`. The
test plan (sections Gate-level runs and Mutants) describes both.

## Measured results

Simulation figures come from seed 1, and layout figures from the ASAP7 flow at 450 MHz (2,222 ps).
Each row names the make target that measured it, and its RTL column says whether it was measured on
the release 1.0 RTL or on the current RTL, by the commit. The release 1.0 rows were measured on
commit 98e8c0d or on a later commit with the same RTL (321ab00, 5ac8045, d7b1021, efdc543, d9a9509,
c0cbb15, 7fdc633), or on the earlier commits that the text below the table names. The current RTL
is that of commit 7cf6408, and the later commits named in the table change only the tests, the
documents and this file, so their figures are figures of the current RTL. The `make test`, `make
coverage` and `bash .ci/run` rows of the current RTL come from one run of `bash .ci/run` on commit
53fb4d4, whose coverage stage ran every test of dv/tb/tests.txt on coverage builds. A
pre-placement path with less than 300 ps of setup slack at the slow corner is counted as failing,
because wires and buffers are not in that figure.

| figure | target | measured | RTL | make target |
| --- | --- | --- | --- | --- |
| L1 hit latency | the cycle after the request | 1 cycle | 53fb4d4 | `make test FILTER=top_perf_l1` |
| 32 back-to-back L1 hits, I and D | 32 cycles | 32 cycles | 53fb4d4 | `make test FILTER=top_perf_l1` |
| L1 hit with four misses outstanding | 1 cycle | 1 cycle | 53fb4d4 | `make test FILTER=top_perf_hit_under_miss` |
| L2 hit, unloaded | at most 8 cycles | 7 cycles | 53fb4d4 | `make test FILTER=top_perf_l2` |
| L2 hit, 16 ports missing once per 20 cycles, no fences, 99th percentile | at most 14 cycles | 8 cycles | 53fb4d4 | `make test FILTER=top_perf_l2_load` |
| walker overhead per PTE read, single-stage and nested | at most 4 cycles | 4 cycles, also over the five reads of an Sv57 walk and the 35 reads of a nested Sv57x4 walk | 53fb4d4 | `make test FILTER=top_perf_walk`, `make test FILTER=top_sv57x4_full_walk` |
| fences matching no live state, eight cores at once, beyond drain | 32 and 300 cycles | 27 cycles | 53fb4d4 | `make test FILTER=top_perf_fence` |
| a single-page fence presented with 2-page ranges across 16-page block boundaries, 16 rounds under load, beyond drain, maximum | at most 32 cycles | 22 cycles at eight cores and four slices, 20 at two cores and two slices | 53fb4d4 | `make test FILTER=top_perf_fence_crossing` |
| single-address fences of live pages, eight cores at once under the stated L2-hit load, beyond drain with the acceptance wait, maximum and 99th percentile over 104 | at most 32 cycles | 26 / 26 cycles | 3fcc571 | `make perf-live FILTER=top_perf_fence_burst_single` |
| single-page HFENCE.GVMA of the guest's pages, eight cores at once, same load, over 104 | at most 32 cycles | 27 / 27 cycles | 3fcc571 | `make perf-live FILTER=top_perf_fence_burst_gpa` |
| single-address fences of live pages, one at a time, same load, over 100 | at most 32 cycles | 20 / 19 cycles | 3fcc571 | `make perf-live FILTER=top_perf_fence_serial_single` |
| single-address fences of live pages, one at a time, same load with A/D updates (`+live_ad=25`), over 100 | at most 32 cycles | 20 / 20 cycles | 3fcc571 | `make perf-live FILTER=top_perf_fence_serial_ad` |
| single-page HFENCE.GVMA of the guest's pages, one at a time, same load, over 100 | at most 32 cycles | 20 / 20 cycles | 3fcc571 | `make perf-live FILTER=top_perf_fence_serial_gpa` |
| ASID-wide, VMID-wide and all-VMID HFENCE.GVMA fences of the live address spaces, eight cores at once, same load, over 104 of each | at most 300 cycles | 27 / 27 cycles for ASID-wide, 27 / 26 for VMID-wide and 27 / 27 for all-VMID HFENCE.GVMA | 3fcc571 | `make perf-live FILTER=top_perf_fence_burst_asid`, `..._vmid`, `..._gvma` |
| ASID-wide, VMID-wide and all-VMID HFENCE.GVMA fences of the live address spaces, one at a time, same load, over 100 of each | at most 300 cycles | 20 / 20 cycles for ASID-wide, 20 / 20 for VMID-wide and 20 / 20 for all-VMID HFENCE.GVMA | 3fcc571 | `make perf-live FILTER=top_perf_fence_serial_asid`, `..._vmid`, `..._gvma` |
| back-to-back ASID-wide fences from every core, same load, over 128 | at most 300 cycles | 27 / 27 cycles | 3fcc571 | `make perf-live FILTER=top_perf_fence_b2b` |
| back-to-back ASID-wide fences at one core and one slice, maximum | at most 300 cycles | 20 cycles | 53fb4d4 | `make test FILTER=top_perf_fence_b2b_c1s1` |
| L2 hit under the stated load after single-address fences one at a time, 99th percentile | at most 14 cycles | 9 cycles from presentation (9 from acceptance) | 3fcc571 | `make perf-live FILTER=top_perf_fence_serial_single` |
| L2 hit under the stated load after single-address fences from eight cores at once, 99th percentile | at most 14 cycles | 13 cycles from presentation (10 from acceptance) | 3fcc571 | `make perf-live FILTER=top_perf_fence_burst_single` |
| L2 hit under the stated load with A/D updates (`+live_ad=25`), before the first fence and after single-address fences one at a time, 99th percentile | at most 14 cycles | 9 and 9 cycles from presentation, 9 and 9 from acceptance | 3fcc571 | `make perf-live FILTER=top_perf_fence_serial_ad` |
| L2 hit after HFENCE.GVMA and wide fences, 99th percentile, and the working set's refill time (median) | reported, no target | from presentation, with the figure from acceptance after it, and the refill time in parentheses. Single-page HFENCE.GVMA one at a time 577 / 300 cycles (9), eight at once 304 / 217 (53). One at a time, ASID-wide 88 / 15 (2,766), VMID-wide 182 / 48 (8,755) and all-VMID HFENCE.GVMA 555 / 329 (10,884). Eight at once, ASID-wide 271 / 151 (4,711), VMID-wide 230 / 105 (11,350) and all-VMID HFENCE.GVMA 283 / 121 (10,305). Back-to-back ASID-wide 189 / 115 (4,596) | 3fcc571 | `make perf-live` |
| starvation guard engagements in the live runs | none under the stated load | none in all 13 runs | 3fcc571 | `make perf-live` |
| longest response in the live runs | within the bound of the interface specification (7,506,486 cycles at eight cores) and the scoreboard's time-out of 20,000 cycles | 11,172 cycles (a cold page of the host during VMID-wide fences from eight cores at once), 963 with single-address fences and 1,025 with single-address fences and A/D updates. No request was open at the end of any run, and none passed the scoreboard's time-out | 3fcc571 | `make perf-live` |
| seeds of dv/tb/regress.txt | every seed passes | 100 passed, 0 failed: 50 at the default build and ten each at c1s1, no_hyp, no_svadu, no_napot and no_parity, in 2,916 s with the builds (1,955 s of tests) at three tests at a time beside `make perf-live` and `bash .ci/run`, on commit 53fb4d4 | 53fb4d4 | `make regress` |
| Rumur protocol models | 22 configurations pass and each of 23 deliberate counterexamples is found | 45 passed, 0 failed (`model: 45 passed, 0 failed`), 1,094 s with the builds and two checker threads, beside two other flow runs, on commit 37b70b8, whose model/ is that of the current commit | 37b70b8 | `make model` |
| full block (eight cores, four slices), pre-placement, slow / fast corner | at least 300 ps setup margin, no negative hold | setup +405.3 / +813.0 ps, hold +25.5 / +4.2 ps, 2,331,660 cells and 32 macros, 2 paths from input to output ports (APB `psel` and `penable` to `pslverr`, worst +786.1 ps), 40 minutes of flow steps on commit 7cf6408 | 7cf6408 | `make synth` |
| one full-size slice, pre-placement, slow / fast corner | at least 300 ps setup margin, no negative hold | setup +422.8 / +778.8 ps, hold +33.5 / +10.2 ps, 204,074 cells, 36 minutes | 1.0 | `make -C syn synth-slice` |
| reduced build (rtl/builds/pnr.f), pre-placement, slow / fast corner | at least 300 ps setup margin, no negative hold | setup +497.2 / +809.0 ps, hold +21.4 / +2.8 ps, 356,537 cells and 16 macros, 2 paths from input to output ports (APB `psel` and `penable` to `pslverr`, worst +776.4 ps), 2.4 minutes of flow steps on commit 7cf6408, made by `make gate` | 7cf6408 | `make -C syn synth-pnr` |
| 48-entry DTLB, pre-placement, slow / fast corner | at least 300 ps setup margin, no negative hold | setup +430.1 / +982.1 ps, hold +30.1 / +10.6 ps, 61,428 cells, 28 minutes | 1.0 | `make -C syn synth-unit UNIT=dz_l1_tlb PARAMS="ENTRIES 48 TAG_W 6 NUM_SLICES 4 HYP_EN 1 SVNAPOT_EN 1"` |
| 48-entry DTLB after the clock tree and global routing | no negative slack | setup +140.9 ps (slow), hold +22.0 ps (fast), no hold repair needed after the clock tree; detailed routing not run to its end | 1.0 | `make -C syn pnr-unit UNIT=dz_l1_tlb PARAMS="ENTRIES 48 TAG_W 6 NUM_SLICES 4 HYP_EN 1 SVNAPOT_EN 1"` on an earlier release |
| `bash .ci/run` on a clean clone with an empty HOME | about half an hour | 1,124 s on eight cores with nothing beside it on commit 69704f8, every stage passing. 1,677 s on commit 53fb4d4, beside `make regress` (three runs at a time), every stage passing (coverage 1,099 s with 316 of 316 tests passing, mutants 667 s with 30 of 30 killed, formal 191 s with every proof and cover passing, lint 194 s, elab 374 s, isa 189 s with 553 of 553 cases). On release 1.0, 1,045 s on commit c0cbb15 beside two single-thread layout runs, and on two cores 2,427 s under `taskset -c 0,1` on commit ab73ed6, before release 1.0, which ran fewer tests, with a layout on the other six cores | 53fb4d4 | `bash .ci/run` |
| line coverage of rtl/ over the CI tests | at least 90% | 99.9% (2,495 of 2,497) on commit 53fb4d4 | 53fb4d4 | `make coverage` |
| branch coverage of rtl/ over the CI tests | at least 90% | 99.7% (700 of 702) on commit 53fb4d4 | 53fb4d4 | `make coverage` |
| cover points of the test plan | every bin at its goal | 25 of 25 cover points complete on commit 53fb4d4, none listed short | 53fb4d4 | `make coverage` |
| sweep engine of the reduced build, routed | no negative slack, no DRC violation | setup +243.8 / +567.0 ps, hold +52.6 / +26.6 ps, 1,182 cells, 0 DRC, 0 unrouted nets, 172 port-to-port paths (worst +243.8 ps, `check_set` to `check_way_match`) and 1 from reset, 5 minutes, 1.1 GB, on commit 5ac8045 | 1.0 | `make pnr` (unit `dz_sweep`) |
| memory port of the reduced build, routed | no negative slack, no DRC violation | setup +541.4 / +706.5 ps, hold +32.8 / +20.2 ps, 3,133 cells, 0 DRC, 0 unrouted nets, 1 port-to-port path (`m_axi_arready` to `s_rd_ready`, +688.2 ps) and 9 from reset, 11 minutes, 1.5 GB, on commit 5ac8045 | 1.0 | `make pnr` (unit `dz_mem_port`) |
| L1 TLB of the reduced build (eight entries), routed | no negative slack, no DRC violation | setup +176.6 / +635.8 ps, hold +32.6 / +16.6 ps, 22,311 cells, 0 DRC, 0 unrouted nets, no port-to-port path and 7 from reset, 32 minutes with three OpenROAD threads, 8.2 GB, on commit 5ac8045 | 1.0 | `make pnr` (unit `dz_l1_tlb`) |
| walker with its walk caches of the reduced build, routed | no negative slack, no DRC violation | setup +42.3 / +498.5 ps, hold +28.5 / +12.6 ps, 44,790 cells, 0 DRC, 0 unrouted nets, 70 port-to-port paths (all to the event outputs, worst +125.8 ps) and 7 from reset, 140 minutes, 16.5 GB | 1.0 | `make pnr` (unit `dz_walker`) on commit 135fe48, resumed once from global routing (below) |
| walker with its walk caches of the reduced build, routed | no negative slack, no DRC violation | setup +11.2 / +508.3 ps, hold +43.8 / +22.9 ps, 51,864 cells, 0 DRC, 0 unrouted nets, 70 port-to-port paths (all to the event outputs, worst +159.2 ps, `s_amorsp_id` to `event_ad_retry`) and 7 from reset, 91 minutes with three OpenROAD threads, 18.5 GB, on commit 7cf6408. The worst path runs from the fence mark input `s_mark_last` to a held walk result's page number | 7cf6408 | `make -C syn pnr-unit-dz_walker INCLUDE_UNITS=1 OPENROAD_THREADS=3` after the unit list of `make pnr` |
| L2 pipeline of each slice of the reduced build with its four set-array macros, routed | no negative slack, no DRC violation | slice 0: setup +48.7 / +509.8 ps, hold +2.0 / +2.6 ps, 42,131 cells and 4 macros, 0 DRC, 0 unrouted nets, 40 port-to-port paths (worst +132.6 ps, `check_way_match` to `alloc_valid`) and 13 from reset, 60 minutes, 19.8 GB. Slice 1: setup +102.5 / +530.0 ps, hold +3.2 / +3.0 ps, 41,522 cells and 4 macros, 0 DRC, 0 unrouted nets, 40 port-to-port paths (worst +177.5 ps, `check_way_match` to `requeue_valid`) and 13 from reset, 61 minutes, 18.3 GB. Both on commit 5ac8045, one after the other, with four OpenROAD threads and no other layout beside them | 1.0 | `make pnr` (units `dz_l2_pipe_0` and `dz_l2_pipe_1`) |
| request network of the reduced build, routed | no negative slack, no DRC violation | setup +575.8 / +741.4 ps, hold +53.9 / +26.6 ps, 13,321 cells, 0 DRC, 0 unrouted nets, 40 port-to-port paths (worst +679.4 ps, `s_ret_port` to `m_ret_valid`) and 18 from reset, 56 minutes, 5.4 GB, on commit 5ac8045 | 1.0 | `make pnr` (unit `dz_req_net`) |
| MSHR file of the reduced build, routed | no negative slack, no DRC violation | setup +310.9 / +548.1 ps, hold +41.7 / +22.9 ps, 9,175 cells, 0 DRC, 0 unrouted nets, 655 port-to-port paths (worst +310.9 ps, `search_vmid` to `search_merge_index`) and 4 from reset, 38 minutes, 3.2 GB, on commit 5ac8045 | 1.0 | `make pnr` (unit `dz_mshr`) |
| control block of the reduced build, routed | no negative slack, no DRC violation | setup +465.0 / +669.0 ps, hold +8.8 / +10.1 ps, 6,433 cells, 0 DRC, 0 unrouted nets, 2 port-to-port paths (APB `psel` and `penable` to `pslverr`, worst +689.6 ps) and 39 from reset, 26 minutes, 3.1 GB, on commit 5ac8045 | 1.0 | `make pnr` (unit `dz_ctrl`) |
| fence tree and sequencer of the reduced build, routed | no negative slack, no DRC violation | setup +504.6 / +689.1 ps, hold +32.4 / +20.9 ps, 2,667 cells, 0 DRC, 0 unrouted nets, no port-to-port path and 12 from reset, 9 minutes, 1.4 GB, on commit 5ac8045 | 1.0 | `make pnr` (unit `dz_fence_tree`) |
| reduced build's synthesized netlist, gate level | every run passes | `gate: 15 passed, 0 failed` on commit 7cf6408. `basic` 61 passed, 0 failed (60 requests, each checked by the scoreboard), `two_stage` 37, `faults` 39, `ad` 13, `fences` 160, `fence_race` 119, `apb` 22, `reset` 10 and `random` 457 passed, each with 0 failed. Reset from unknown state 80 passed, 0 failed with data inputs unknown and at zero, and 65 failed without reset, as it must. 68 cell types proven equal to their models, and the model of the 256x128 SRAM macro 531 passed, 0 failed. The planted netlist fault was caught by the reset run (15 failed) and by `basic` (199,968 failed checks). Icarus build 27 s, netlist conversion 61 s, Verilator build 455 s, `random` 24 s, about 34 minutes in all with the synthesis | 7cf6408 | `make gate` |

The walker was laid out on commit 135fe48 with three OpenROAD threads up to global routing (41
minutes of steps). Its first detailed routing was stopped after 27 minutes to free memory, and the
run was resumed from the global routing result with four threads (99 minutes). The 140 minutes of its
row add the steps of the completed run and leave out the stopped attempt, and its sign-off was run
once more to add the port path report. The slice-0 pipeline's detailed routing ran beside that
stopped route (8.4 GB) and simulation builds, and the kernel ended it at 14.9 GB in its first pass,
so a pipeline must be routed with no other layout beside it.

The live fence rows were measured with `make perf-live` at eight cores and four slices, seed 1, on
commit 3fcc571, whose RTL is the current one, three runs at a time beside `make regress` and `bash
.ci/run`, in 1,604 s with the build (619 s). Every figure equals the one measured on commit a9510e7,
before the MXR fix, because no live run sets sstatus.MXR. Memory answers in 50 to 70 cycles, and 5% of the
requests go to cold pages and walk. With single-address fences from eight cores at once, 313 of the
5,584 requests walked or waited on a walk, and with A/D updates 672 of 10,501. All 13 runs ended and
all pass. The L2-hit figures count latency from presentation, as the interface specification does,
and the figure from acceptance is given beside them.

The full-block row comes from `make synth` on commit 7cf6408, whose RTL is the current one, three
ABC processes at a time beside `make gate` and a layout. Its worst path runs from the fence
descriptor of an L1 hub to the ASID of the array entry that a fill in a fence cycle writes
(+405.3 ps). The L1's RTL is the same as on commit a9510e7, where that path had +472.2 ps, so the
difference comes from synthesis alone. Each slice's walker has +417.8 ps, from the walk step's
registered G-stage tag to the held walk result's page size (+416.0 ps on commit a9510e7), and the L2
pipeline, which carries the probe and the side step, +591.9 ps. On commit b0e0a9e,
before the probe, the side step and the L1 answers of fence cycles, the walker path had +449.2 ps
with 2,278,846 cells, and on release 1.0 (commit 5f3071e) +458.1 ps with 2,070,350 cells and 16
macros. The reduced-build row comes from the `make -C syn synth-pnr` that `make gate` ran on commit 7cf6408. Its worst path runs inside the walker, from a walk context's phase register to the next guest-physical address of the walk step (+497.2 ps), and the L2 pipeline has +673.7 ps. On commits 1e8b5ee and 3680ad5 the same walker path had +519.1 and +494.1 ps. The
DTLB pre-placement row comes from the release before 1.0, before the L1's exact-page fence match (commit 7af86aa), so it is not a figure of the release 1.0 L1 RTL, and the DTLB layout row and the slice row come from earlier
releases, whose L1 and slice RTL release 1.0 has changed, the layout row with an earlier copy of syn/constraints.sdc whose minimum output delay was
-20 ps instead of -25 ps.

The coverage rows come from the same run of `bash .ci/run` on commit 53fb4d4. The sweep filter's
cover point `cg_sweep_filter.sweep_meets_full` counts a sweep fence that meets a full filter and is
turned into a flush; the slice never installs an entry into a full filter, so no bin counts that. The gate-level row comes from one run of `make gate` on commit 7cf6408, beside `make synth`. It made its netlist with `make -C syn synth-pnr`, so the netlist
holds both macros of each way, and the 256x34 macro's model runs inside the netlist runs. The SRAM
model check runs the 256x128 model alone.

## Known issues

| issue | reason |
| --- | --- |
| after HFENCE.GVMA and wide fences the L2-hit 99th percentile of the stated load is 88 to 577 cycles counted from presentation and 15 to 329 from acceptance (`make perf-live`, commit 3fcc571), and the specification sets no target there | every HFENCE.GVMA removes all combined translations of its VMID from the L1s and the L2, and a wide fence all translations of its address space, so the working set refills by walks, which take 2,766 to 11,350 cycles (median) after wide fences. Requests to pages still held probably wait behind those walks for miss slots and ingress entries, which has not been confirmed. The refill time is measured against the hit rate just before each fence, which the previous single-page HFENCE.GVMA has already lowered, so its figure of 9 cycles does not show a full refill. Tagging the L2's combined entries with their guest-physical page would let a single-page HFENCE.GVMA clear fewer. It is not built |
| `top_perf_fence_serial_c1s1` passes its check that most misses of the stated load hit the L2 by a narrow margin, 710 of 1,400 on commit 53fb4d4, so a change of timing can make it fail | each single-address fence follows an ASID-wide one as soon as 90% of the working set is back, so at one core and one slice much of the load is measured while the working set refills. The fences meet their targets (20 cycles beyond drain). The L2-hit 99th percentile is 23 cycles from presentation (9 from acceptance) after the single-address fences and 81 (10) after the ASID-wide ones, reported without a target at one core |
| a translation held in an L1 or the L2 can be older than the request that returns it, and so can a walk-cache entry that a walk starts from, so the rule that every returned translation equals a walk of the tables as they stood between request and response holds only for the PTEs read for that request | the interface specification (section Walk results) starts a translation's window at reset or at the acceptance of the last completed fence that covers it, and the window of its walk's non-leaf PTEs at the last such fence of all addresses, because any TLB and walk cache returns what it cached until a fence removes it, as RISC-V allows. A fault is never cached, so the PTE read, AtomicCompare or address check that faults meets the rule as written, but the entries of its walk before it can come from the walk caches. The scoreboard checks a narrower window than the specification (test plan, section Random regression), so a result that uses a walk-cache entry whose PTE was edited before the start of that window fails it |
| a walk over PTEs that another agent edits while it runs, with no fence between, can combine older and newer values that the tables never held at one cycle, so the rule of the customer's requirements that every translation equals a walk of the tables at one point does not hold there (`top_random_3` meets it: an old VS-stage leaf and a G-stage leaf that had since lost W give a guest page fault) | each PTE read returns its word's value at the cycle of the read, and RISC-V orders implicit reads of different entries only through fences, so no walker can meet the rule there. The interface specification (section Walk results) states what holds instead, and the scoreboard checks that: each read sees its word at its own cycle, and the cycles never decrease in walk order |
| the scoreboard accepts an AtomicCompare that the walk of any outstanding request can make, not only the walk that sent it | so an update that is legal only for another outstanding request to the same page, such as D set by a load's walk while a store to that page waits for its own walk, passes the scoreboard. An AtomicCompare whose compare value the PTE held earlier in the window but no longer holds, such as a repeated update, passes too, although it loses and writes nothing. In the runs with `+sb_window=fence` that window starts at the last covering fence. The scoreboard checks that a fence's done pulse follows the R beat and B response of every AtomicCompare of a walk that the fence covers, but only for fences accepted after the transaction before that AtomicCompare on its AXI ID, because the start of a walk is not seen at the ports. It cannot place an AtomicCompare with no transaction on its ID since its request was accepted (5 of the 652 of `top_perf_fence_serial_ad`), nor judge an HFENCE.VVMA against a G-stage AtomicCompare made before the walk's VS-stage leaf is known, and it counts both in its report. The directed tests that read the AXI log and memory back after updates (`top_ad`, `top_corner_ad_race`) check each update of their single requests |
| the live fence runs make A/D updates only with `+live_ad`, and at eight cores only `top_perf_fence_serial_ad` of `make perf-live` uses it | without the option every leaf is built with A and D set, so the other measured rows of `make perf-live` make no AtomicCompare. `top_live_serial_ad_c2s2` builds 25% of the leaves with A or D clear, makes a quarter of the D-side requests stores and has the second agent clear A or D around each fence and race a quarter of the AtomicCompares. At eight cores and seed 1 on commit 3fcc571, `top_perf_fence_serial_ad` made 432 AtomicCompares under the measured load, 100 of them lost (652 in the run, 149 lost, each checked by the scoreboard, and the block's counter reports the same 149), and meets its targets: 20 cycles beyond drain at most and an L2-hit 99th percentile of 9 cycles from presentation before the first fence and after the fences. On release 1.0 these figures were 53, 17 and 19 cycles, and the hit probe breakdown of that RTL put most slow hits behind a full holding register whose miss slots held walks, the cause that the holding register's probe was built against |
| an APB transfer whose setup phase was cut by a reset of the block completes, in the first cycle after the reset, with OKAY and read data of zero, and a held write to a read-only or unmapped address is not flagged | `pready` is low in every reset cycle, so no transfer completes in reset, as the requirements ask. Reset clears the read data and error registers, so the held access phase completes with them. The interface specification (section Clock and reset) states this outcome. Registering that a setup phase was seen since reset, and flagging an access phase without one with `pslverr`, would report such a transfer as an error without adding a path from `paddr` to `prdata`; it is not built, because the APB requester normally shares the block's reset |
| in a fence cycle an L1 answers no returned miss when the fence restarts the slot that its picker chose, even if another returned slot could be answered | the picker chooses from registered state only, so the fence compare reaches only the answer's valid bit and the fill enable and stays off the answer and fill data paths. A restart in a single-page burst is rare, and `make perf-live` meets the L2-hit target after such bursts at 13 cycles, so choosing among the slots that the fence leaves is not built |
| an L1 keeps an answer only if its answer epoch is at or after the index of every covering fence applied since the miss was sent, compared modulo 32 | the compare is correct only while the sequencer holds at most eight fences and an answer reaches its slot within a few fences of leaving its slice; assertions in the L1 checker check both in every simulation, and no proof covers the top-level case |
| `make pnr` has routed each of its ten units clean (the L2 pipeline is laid out once per slice), but `make -C syn pnr-check` has not passed over all ten in one folder: on commit 5ac8045 it gives 9 passed and 1 failed, the walker, which was not laid out there | every unit except the walker was laid out on commit 5ac8045, and each passes. The walker was laid out on commit 135fe48 and passed, and its RTL is unchanged since, but that folder was not kept. Laying out all ten one after another takes about six hours on this machine of 24 GB, because each pipeline needs 18 to 20 GB and the walker 16.5 GB in detailed routing, so none of the three can run beside another. Each pipeline needed 18 to 20 GB in detailed routing, so on a machine of 24 GB it must be laid out with no other layout beside it. The release 1.0 pipeline holds its four set-array macros, so the RAM read data does not enter it as a port. The routed sign-off of slice 0 finds 40 paths from input to output ports, the worst from `check_way_match` back from the sweep filter to `alloc_valid` (+132.6 ps at the slow corner), and six through buffers only (`search_merge_index` to `alloc_link` and `requeue_link`, `s_done_mshr` to `done_index`). Before placement the sweep engine has 172 such paths (worst +309.8 ps, `check_set` to `check_way_match`) and the memory port one (`m_axi_arready` to `s_rd_ready`, +763.2 ps). The walker's 70 run from its inputs to its event outputs. Reset reaches the valid and ready outputs of every unit by design. Each such path is timed in its unit's layout with 30% of the period outside at each end, and across units only before placement by `make synth` |
| paths run from an input port through logic to an output port in seven laid-out units: 40 in the L2 pipeline (worst +132.6 ps routed, from the sweep filter's `check_way_match` to `alloc_valid`), 70 in the walker (to its event outputs, worst +125.8 ps routed), 172 in the sweep engine (worst +243.8 ps routed, `check_set` to `check_way_match`), 1 in the memory port (`m_axi_arready` to `s_rd_ready`, +688.2 ps routed), 2 in the control block (APB `psel` and `penable` to `pslverr`, +689.6 ps routed), 655 in the MSHR file (worst +310.9 ps routed, `search_vmid` to `search_merge_index`) and 40 in the request network (worst +679.4 ps routed, `s_ret_port` to `m_ret_valid`) | each such path is timed in its unit's layout with 30% of the period outside the unit at each end, and every one has positive slack there, but across units it is timed only before placement, by `make synth` and `make -C syn synth-pnr`, whose worst paths are inside the walker and the pipeline, not across units. Registering them would add a cycle to a lookup's allocation, an MSHR search, a walk's events and a sweep's check, and change units whose layouts this release reports; it is not built |
| the 48-entry DTLB has not finished detailed routing, so it has no routed DRC count or sign-off figure | the run reached global routing with positive slack after 2 h 31 min on a loaded machine and was stopped there. A second run, on the release before this one, was stopped at clock-tree synthesis after two hours on the same loaded machine |
| the formal proofs are bounded: 12 cycles for the L1 fence and response properties, 24 for the L1 bound, 16 for the slice fence and response properties and 24 for the slice bound (`make formal`), 23 for the deep slice proof and 27 and 36 for the exact clear proof (`make formal-deep`) | abc pdr closed none of them (ten minutes for each L1 proof, 15 for the slice fence proof); at 16 cycles the slice fence proof reaches walks in flight but not a fill, a fence and a later lookup (about 22 cycles). The deep proof reaches that lookup for superpages only and the exact clear proof for 4 KiB pages of one set, with Sv39 loads, one fence and no parity; a 64 KiB page, HFENCE.VVMA's clear of splintered ways and the clear of a way whose parity fails are checked only by the simulation twin and the scoreboard |
| the slice proofs run without two-stage translation, at V=0, without A/D updates and without probes (their harnesses hold the probe input low), only the slice fence proof of `make formal` lets a fence's page hash to another slice and so reach the side step, the slice bound covers one-read walks with no merged miss, and no response bound is proven at the top level | deeper or nested traces do not fit the run time of `make formal` |
| the protocol models do not contain the broadcast tree's hubs, the one-cycle delay of the starvation flag, the L1's answer-epoch compare, the slices' restart counts, the RTL's fence history depth or the fence history of a lookup that shares stage 1 with a single-page fence step; with one miss slot per L1 they take at most one new request while a probe is out, the probe runs at two pages with one core only, and V=1 walks have one VS-stage and one G-stage level | the protocol models document (section What the models leave out) says what each configuration leaves out and why; the answer epoch's check in the L1 is asserted in every simulation instead |
| the layout runs (`make pnr`) have not been made on the current RTL, so every routed row but the walker's comes from the release 1.0 RTL | Sv57 widens every unit, the L2 set-array word now takes a 256x128 and a 256x34 macro in each way (eight macros a slice), the walker, the walk context and the slice pipeline changed for fence precision, the walk step and the walk lookup changed for MXR, and the L1, the request network and the slice pipeline changed for the probe and the side step. The current RTL has been synthesized and timed before placement, the full block by `make synth` and the reduced build by `make gate` on commit 7cf6408, and the reduced build's netlist passes `make gate` there. The walker was laid out alone on commit 7cf6408 and routed clean, with +11.2 ps of setup slack at the slow corner on a path from its fence mark input, against +42.3 ps on release 1.0. The layout of the other changed units belongs to the next release's sign-off, and each L2 pipeline needs about 20 GB alone in detailed routing |
| the live fence runs load only Sv48 and Sv48x4 address spaces, so no Sv57x4 walk of up to 35 PTE reads is measured under the stated load | the directed test `top_sv57x4_full_walk` measures the walker's overhead per read on an unloaded block, and the random test draws Sv57 and Sv57x4 spaces, but the L2-hit and fence figures under load do not include five-level walks that hold miss slots longer |
| a fence covers some walks by their address space alone when it decides whether the done pulse waits for their AtomicCompare: V=1 walks with vsatp Bare under HFENCE.VVMA, walks with hgatp Bare under HFENCE.GVMA, and G-stage translations that start in the fence's own cycle | this can only make a done pulse wait longer than the fence needs, never shorter. No run has measured how often it happens |
| two HFENCE.GVMA records of a walk cannot change whether a fence's done pulse waits for an AtomicCompare, so their coverage part has no test: a G-stage translation compared in the cycle of the fence, and the page of the VS-stage table that a walk starts from. A fence in the cycle in which a walk takes that table from the stage-1 walk cache or the root is not compared with it, and no test sends one there | no walk has a compare in flight in the cycle of its own translate step, and the start record is replaced by the walk's next step before any compare. The marking part of both records has the walker unit tests `gvma256_lookup_cycle` and `gvma256_table_record`, which fail when the 256 TiB span of either is cut to 512 GiB on a copy of the RTL. The uncompared cycle is safe by the reasoning of the architecture document (section Shootdown sequencer), which no test checks |
| the slice property checker takes a request's epoch when the slice first accepts it, so for a miss whose ingress entry waited through `INGRESS_LIMIT` fences it can date the request after a later fence than its true one | this can only drop fences from its stale-fill checks for such misses, never fail a correct run. The slice marks such a miss stale so that it fills nothing, and the L2 pipeline checker asserts that mark for every miss beside a side step whose distance has wrapped. That rule in turn relies on a miss being sent at most `NUM_CORES` fences behind its slice's count, which the L1 checker's answer-epoch assertions check only at the L1 |
| the control block checker checks that `s_apb_paddr` and `s_apb_pwrite` stay stable in an access phase, but not `s_apb_pwdata`, `s_apb_pstrb` or `s_apb_pprot` | the block samples them only in the cycle that completes the transfer, and the APB BFM holds them for the whole transfer |
| the unit test of the control block counts every drain acknowledge as answering a request, and its stimulus sends none without a request, and no check sees a core acknowledge after a reset a drain request sent before it | the ignored acknowledge is tested at the top level by `top_drain_ack_unrequested`, where the control block checker compares the drain unit's acceptance with the acknowledges that answer a request. An acknowledge of a request from before a reset cannot be told from the ports, and the interface specification forbids it |
| a simulation run with `+verilator+error+limit` raised continues after a failed assertion and can exit 0 with a clean closing line | the test scripts and CI leave the limit at one, so the first failed assertion stops the run and fails it. A raised limit is for finding more failures in one debugging run |
| the reference model does not force bits 1:0 of the hgatp root PPN to zero for the x4 modes, as RISC-V specifies | no test sets those bits, so no result depends on it |
