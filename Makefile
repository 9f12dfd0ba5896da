# Desenzano-TLB

BUILDS := default no_hyp no_svadu no_napot no_parity pnr
ELAB_BUILDS := default pnr
SHELL := /bin/bash
export TMPDIR := /tmp

.PHONY: all lint test regress perf-live coverage elab model isa synth pnr gate mutants rule-faults clean

all: lint test elab

# Verilator -Wall and slang on every shipped build and the reduced layout build
lint:
	@scripts/lint.sh $(BUILDS)

# Unit and top-level tests
test:
	@scripts/run_tests.sh '$(FILTER)'

# More seeds of the top-level random tests (outside CI)
regress:
	@RESULTS_DIR=$(CURDIR)/build/regress scripts/run_tests.sh --top-list dv/tb/regress.txt --no-unit '$(FILTER)'

# Live fence measurements at the default build (outside CI)
perf-live:
	@TEST_SECONDS=7200 RESULTS_DIR=$(CURDIR)/build/perf_live scripts/run_tests.sh --top-list dv/tb/perf_live.txt --no-unit '$(FILTER)'

# Unit and top-level tests on coverage builds, then line, branch and cover-point coverage of rtl/
# against dv/cover/goals.txt; CI runs this in place of make test
coverage:
	@scripts/run_tests.sh --coverage '$(FILTER)'; tests=$$?; \
	count=$$(ls build/cov/data/*.dat 2>/dev/null | wc -l); \
	echo "coverage: merging $$count coverage files"; \
	if [ $$count -eq 0 ]; then echo "coverage: no coverage data"; echo "coverage: 0 passed, 1 failed"; exit 1; fi; \
	verilator_coverage -write build/cov/merged.dat build/cov/data/*.dat || \
	  { echo "coverage: merge failed"; echo "coverage: 0 passed, 1 failed"; exit 1; }; \
	python3 scripts/coverage.py build/cov/merged.dat build/cov/missed.txt; cover=$$?; \
	echo "coverage: missed lines and branches are listed in build/cov/missed.txt"; \
	[ $$tests -eq 0 ] && [ $$cover -eq 0 ]

# Yosys elaboration of the default and the reduced layout build: no latch, combinational loop,
# undriven or multiply driven net
elab:
	@mkdir -p build; passed=0; failed=0; for b in $(ELAB_BUILDS); do \
	  echo "elab $$b"; \
	  if yosys -q -l build/elab_$$b.log -p "read_slang -f rtl/builds/$$b.f syn/fakeram_256x128_blackbox.v syn/fakeram7_256x34_blackbox.v --top dz_top; hierarchy -top dz_top; proc; opt_clean; check -assert; select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"; then \
	    echo "elab $$b: passed"; passed=$$((passed + 1)); \
	  else \
	    echo "elab $$b: failed, see build/elab_$$b.log"; failed=$$((failed + 1)); \
	  fi; \
	done; echo "elab: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Protocol models (outside CI)
model:
	@model/run.sh

# Instruction-set cross-check
isa:
	@dv/isa/run.sh

clean:
	rm -rf build

# Synthesis of the full block and layout of the reduced build (outside CI)
synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# Gate-level runs of the synthesized reduced build (outside CI). The netlist is made again
# when it is missing or older than rtl/, and used even when synth-pnr fails its timing check.
GATE_NETLIST := build/syn/pnr/results/asap7/pnr/base/1_2_yosys.v
gate:
	@if [ ! -f $(GATE_NETLIST) ] || [ -n "$$(find rtl \( -name '*.v*' -o -name '*.f' \) -newer $(GATE_NETLIST) -print -quit)" ]; then \
	  $(MAKE) -C syn synth-pnr || test -f $(GATE_NETLIST); \
	fi
	@dv/gate/run_gate.sh $(GATE_NETLIST)

# Mutants of every unit whose own tests passed in the last `make test`
mutants:
	@units=""; for dir in dv/unit/*/; do unit=$$(basename $$dir); \
	  ls build/results/unit_$${unit}_*.res >/dev/null 2>&1 || continue; \
	  grep -L '^PASS' build/results/unit_$${unit}_*.res | grep -q . || units="$$units $$unit"; \
	done; echo "mutants: units with passing tests:$$units"; \
	if [ -z "$$units" ]; then echo "mutants: no unit has passing tests"; exit 1; fi; \
	python3 scripts/mutants.py run --jobs $$(nproc) --unit $$units

# Deliberate faults that each remove one fence rule, against the test of that rule (outside CI).
# ID=R001 runs one row, and JOBS sets the builds and runs at a time (default nproc).
rule-faults:
	@jobs=$${JOBS:-$$(nproc)}; \
	BUILD_CORES=$$jobs python3 scripts/mutants.py --table dv/mutants/rule_faults.tsv run --jobs $$jobs $(if $(ID),--id $(ID))

# SymbiYosys proofs at small sizes with their covers, and the deliberate bugs they must catch
.PHONY: formal formal-mutants formal-deep formal-deep-mutants
formal:
	@dv/formal/run.sh

formal-mutants:
	@dv/formal/run.sh --mutants

# Deeper slice fence proof on a cut harness, run outside CI
formal-deep:
	@dv/formal/run.sh --deep

formal-deep-mutants:
	@dv/formal/run.sh --deep --mutants
