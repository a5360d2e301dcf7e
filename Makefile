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
# Lanes of make ci, each a niceness, its steps and settings. The jobs add up to
# about 1.4 times JOBS. Every step has wall-clock limits, so no lane is niced:
# a niced lane starved by the others ran its proofs and tests into their limits.
ci_jobs       = $(shell n=$$(( $(JOBS) * $(1) / 8 )); echo $$(( n > 0 ? n : 1 )))
CI_LANES     ?= 0 coverage JOBS=$(call ci_jobs,4), 0 formal FORMAL_JOBS=$(call ci_jobs,2), \
                0 mutants JOBS=$(call ci_jobs,2), 0 lint elab test JOBS=$(call ci_jobs,3)
MANIFEST     := $(TEST_OUT)/manifest.tsv
MUTANT_TABLE ?= dv/mutants.tsv
MUTANT_UNITS ?= dv/mutants_units.list

# One manifest row per test: name, files, top, plusargs, seed, timeout, simulator
tab := $(shell printf '\t')
define newline


endef
test_row = $(strip $(1))$(tab)$(strip $($(1)_FILES))$(tab)$(strip $($(1)_TOP))$(tab)$(strip \
  $($(1)_ARGS))$(tab)$(strip $($(1)_SEED))$(tab)$(strip $($(1)_TIMEOUT))$(tab)$(strip $($(1)_SIM))

.PHONY: manifest test lint elab mutants coverage formal ci sim-speed tool-versions check-tools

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

# Every step runs, in lanes side by side. Coverage holds the longest path and
# keeps normal priority, and so does formal, whose proofs have a time limit
# and use few cores. The other lanes are niced and fill the cores those leave.
# Coverage and test have the most work and get three quarters of JOBS each,
# formal and the mutants half. Giving every lane all of JOBS would put the
# Verilator builds of coverage and test, which start together, at risk of the
# machine's 24 GB. Each step prints its own summary when it ends.
ci:
	@$(PYTHON) scripts/run_ci.py --make "$(MAKE)" --steps "$(CI_STEPS)" --lanes "$(CI_LANES)"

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
