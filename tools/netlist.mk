# Poppy runs of the netlists of make synth, from x and without delays

NETLIST_OUT         ?= build/netlist
NETLIST_JOBS        ?= 2
NETLIST_TIMEOUT     ?= 14400
NETLIST_SIM_OPTS    ?= -nospecify
NETLIST_CELL_DIR     = $(SYN_PLATFORM)/verilog/stdcell
NETLIST_CELL_MODELS  = $(wildcard $(NETLIST_CELL_DIR)/*RVT*.v) $(NETLIST_CELL_DIR)/empty.v
NETLIST_TOPS        ?= cpg_top_l1 cpg_top_l1l5

# Tests of tb_top on each netlist, with their plusargs and, per build, the
# seed of the RTL test of the same name. track_short runs about 620,000 core
# cycles from a band port to one measurement record.
NETLIST_TOP_TESTS   ?= smoke track_short
NETLIST_ARGS_smoke        = +test=smoke +reset_sync_edges=2
NETLIST_ARGS_track_short  = +test=track_short +reset_sync_edges=2 +end_count=68000 +max_cycles=1000000
NETLIST_SEED_smoke_cpg_top_l1         = 1
NETLIST_SEED_smoke_cpg_top_l1l5       = 2
NETLIST_SEED_track_short_cpg_top_l1   = 97
NETLIST_SEED_track_short_cpg_top_l1l5 = 98

# Plusargs of the reset check
NETLIST_RESET_X_ARGS =

# File list of one build: $(call netlist_files,top,testbench list,out)
# The build's netlist and macro count must exist, or the list is not written.
define netlist_files
netlist=$(SYN_OUT)/top/$(1)/netlist.v; macros=$(SYN_OUT)/top/$(1)/macros.txt; \
if [ ! -s $$netlist ] || [ ! -f $$macros ]; then \
  echo "$(1): $$netlist or $$macros is missing, run make synth first"; exit 1; \
fi; \
for model in $(NETLIST_CELL_MODELS); do \
  [ -f $$model ] || { echo "$(1): cell model $$model is missing (FLOW_HOME)"; exit 1; }; \
done; \
[ -n "$(wildcard $(NETLIST_CELL_DIR)/*RVT*.v)" ] || { \
  echo "$(1): no cell models in $(NETLIST_CELL_DIR)"; exit 1; }; \
mkdir -p $(NETLIST_OUT)/$(1); \
{ $(if $(filter cpg_top_l1l5,$(1)),echo +define+CPG_L1L5;) \
  for model in $(NETLIST_CELL_MODELS); do echo $$model; done; \
  echo -F $(CURDIR)/dv/macros/files_models.f; \
  echo $(CURDIR)/$$netlist; \
  echo -F $(CURDIR)/dv/tb/$(2); } > $(3)
endef

# Manifest row: name, files, top, plusargs, seed, timeout
netlist_row = printf '%s\t%s\t%s\t%s\t%s\t%s\n' $(1) $(2) $(3) "$(4) +macro_models=$$(wc -l \
  < $(SYN_OUT)/top/$(5)/macros.txt) $(NETLIST_SIM_OPTS)" $(6) $(NETLIST_TIMEOUT)

.PHONY: netlist-test netlist-reset-x

# Top-level tests on each netlist
netlist-test:
	@mkdir -p $(NETLIST_OUT); : > $(NETLIST_OUT)/top.tsv; \
	$(foreach t,$(NETLIST_TOPS),$(call netlist_files,$(t),files_netlist.f,$(NETLIST_OUT)/$(t)/files_top.f); \
	  $(foreach n,$(NETLIST_TOP_TESTS),$(call netlist_row,netlist_$(n)_$(t),$(NETLIST_OUT)/$(t)/files_top.f,\
	    tb_top,$(NETLIST_ARGS_$(n)),$(t),$(NETLIST_SEED_$(n)_$(t))) >> $(NETLIST_OUT)/top.tsv;)) \
	$(PYTHON) scripts/run_tests.py --manifest $(NETLIST_OUT)/top.tsv --out $(NETLIST_OUT) \
	  --jobs $(NETLIST_JOBS) --xfail ""

# Reset from x on each netlist: every control output known after reset
netlist-reset-x:
	@mkdir -p $(NETLIST_OUT); : > $(NETLIST_OUT)/reset_x.tsv; seed=81; \
	$(foreach t,$(NETLIST_TOPS),$(call netlist_files,$(t),files_netlist_reset_x.f,$(NETLIST_OUT)/$(t)/files_reset_x.f); \
	  $(call netlist_row,netlist_reset_x_$(t),$(NETLIST_OUT)/$(t)/files_reset_x.f,tb_reset_x,\
	    $(NETLIST_RESET_X_ARGS),$(t),$$seed) >> $(NETLIST_OUT)/reset_x.tsv; seed=$$((seed + 1));) \
	$(PYTHON) scripts/run_tests.py --manifest $(NETLIST_OUT)/reset_x.tsv --out $(NETLIST_OUT) \
	  --jobs $(NETLIST_JOBS) --xfail ""
