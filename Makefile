# Cooperstown-GNSS build and test flow

SHELL := /bin/bash
.DEFAULT_GOAL := test

include tools/tools.mk
include tools/synth.mk
include tools/layout.mk
include tools/equiv.mk
include tools/netlist.mk
include $(sort $(wildcard dv/unit/*/tests.mk)) $(wildcard dv/tb/tests.mk)

PYTHON     ?= python3
JOBS       ?= $(shell nproc)
TESTS_ONLY ?=

# Shipped builds as top:file_list
BUILDS ?= cpg_top_l1:rtl/cpg_l1.f cpg_top_l1l5:rtl/cpg_l1l5.f

# Run folders; give each person working in one tree a folder of their own
TEST_OUT     ?= build/test
MUTANT_OUT   ?= build/mutants
COVERAGE_OUT ?= build/coverage
COVERAGE_TESTS ?= dv/coverage/tests.list
COVERAGE_ARGS  ?=
COVERAGE_UNIT_NICE ?= 5

CI_STEPS     := lint test elab coverage formal mutants
# Jobs that make ci runs at once, over all its steps
CI_SLOTS     ?= $(JOBS)
MANIFEST     := $(TEST_OUT)/manifest.tsv
MUTANT_TABLE ?= dv/mutants.tsv
MUTANT_UNITS ?= dv/mutants_units.list

# One manifest row per test: name, files, top, plusargs, seed, timeout, simulator
tab := $(shell printf '\t')
define newline


endef
test_row = $(strip $(1))$(tab)$(strip $($(1)_FILES))$(tab)$(strip $($(1)_TOP))$(tab)$(strip \
  $($(1)_ARGS))$(tab)$(strip $($(1)_SEED))$(tab)$(strip $($(1)_TIMEOUT))$(tab)$(strip $($(1)_SIM))

.PHONY: manifest test lint elab mutants coverage formal ci job-times sim-speed tool-versions \
        check-tools

# Steps that make ci runs side by side each write the manifest, so it is written
# under a name of its own and renamed, which a reader never sees half done
manifest:
	$(eval manifest_part := $(MANIFEST).$(shell echo $$PPID))
	$(shell mkdir -p $(dir $(MANIFEST)))$(file >$(manifest_part),$(foreach t,$(TESTS),$(call test_row,$(t))$(newline)))
	@mv -f $(manifest_part) $(MANIFEST)

test: manifest
	@$(PYTHON) scripts/run_tests.py --manifest $(MANIFEST) --out $(TEST_OUT) --jobs $(JOBS) \
	  --xfail dv/xfail.list --only "$(TESTS_ONLY)"

lint:
	@$(PYTHON) scripts/run_checks.py --step lint --tools "verilator slang" \
	  --builds "$(BUILDS)" --jobs $(JOBS)

elab:
	@$(PYTHON) scripts/run_checks.py --step elab --tools elab --builds "$(BUILDS)" --jobs $(JOBS)

mutants: manifest
	@$(PYTHON) scripts/mutants.py --table $(MUTANT_TABLE) --manifest $(MANIFEST) \
	  run --units-file $(MUTANT_UNITS) --out $(MUTANT_OUT) --jobs $(JOBS)

# Proofs of dv/formal/proofs.list, in parallel
FORMAL_JOBS    ?= 8
FORMAL_TIMEOUT ?= 1800

formal:
	@$(PYTHON) scripts/run_formal.py --list dv/formal/proofs.list --out build/formal \
	  --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

# Line and branch coverage of the RTL and the cover points, from the tests in
# dv/coverage/tests.list built with coverage. The unit tests are niced so that
# the top-level builds and runs, the longest path, keep their cores.
coverage: manifest
	@$(PYTHON) scripts/coverage.py --manifest $(MANIFEST) --tests $(COVERAGE_TESTS) \
	  --exclude dv/coverage/exclude.list --misses dv/coverage/misses.list \
	  --points dv/coverage/points.list --out $(COVERAGE_OUT) --jobs $(JOBS) \
	  --unit-nice $(COVERAGE_UNIT_NICE) $(COVERAGE_ARGS)

# Every step starts at once, and all their jobs share CI_SLOTS cores. A free core
# goes to the waiting job with the longest path ahead of it, from the measured
# times in dv/job_times.tsv, so the top-level coverage builds and the longest runs
# and proofs start first. Each step runs four times CI_SLOTS threads, which only
# wait for a core, so that every job that is ready takes part in that choice.
# The two top-level coverage builds start together. The testbench file of each
# takes about 3.5 GB to compile, well inside 24 GB with CI_SLOTS jobs in all.
# Each step prints its own summary when it ends, and make ci the step times.
CI_THREADS = $(shell echo $$(( 4 * $(CI_SLOTS) )))
CI_TIMES = lint=build/lint/times.tsv elab=build/elab/times.tsv test=$(TEST_OUT)/times.tsv \
           coverage=$(COVERAGE_OUT)/tests/times.tsv formal=build/formal/times.tsv \
           mutants=$(MUTANT_OUT)/times.tsv

ci:
	@$(PYTHON) scripts/run_ci.py --make "$(MAKE)" --steps "$(CI_STEPS)" --slots $(CI_SLOTS) \
	  --settings "JOBS=$(CI_THREADS) FORMAL_JOBS=$(CI_THREADS)" --times "$(CI_TIMES)"

# Table of measured job times, from the job times of the last make ci
job-times:
	@$(PYTHON) scripts/job_times.py write --from build/ci/times.tsv

# Simulator compile time and run rate on the synchronous FIFO testbench
sim-speed:
	@$(PYTHON) scripts/sim_speed.py --files dv/unit/lib/files.f --top tb_lib_fifo_sync

check-tools:
	@missing=""; for tool in $(FLOW_TOOLS); do \
	  command -v $$tool >/dev/null || missing+=" $$tool"; done; \
	if [ -n "$$missing" ]; then echo "missing tools:$$missing"; exit 1; fi; \
	echo "tools found: $(FLOW_TOOLS)"

tool-versions:
	@$(VERSION_CMDS)
